// Contexts and issue state of one tenant

module ud_sched_tenant
  import ud_pkg::*;
#(
    parameter int unsigned Tenant = 0,
    parameter int unsigned TagW   = 4
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  ud_msg_t   [         1:0]                             lane_i,
    input  ud_fvec_t  [         1:0]                             lane_vec_i,
    input  ud_frame_t                                            frame_i,
    input  logic                                                 enable_i,
    input  logic                                                 faulted_i,
    input  logic                                                 reserved_i,
    input  logic                                                 model_valid_i,
    input  logic                                                 model_slot_i,
    input  ud_desc_t                                             desc_i          [2],
    input  logic      [NumBanks-1:0][NumRows-1:0][NumFields-1:0] table_i,
    input  logic                                                 table_write_i,
    input  logic      [NumBanks-1:0]                             granted_i,
    input  logic      [NumBanks-1:0]                             granted_prefix_i,
    input  logic      [NumBanks-1:0]                             issued_i,
    input  logic      [NumBanks-1:0]                             issued_counts_i,
    input  logic      [NumBanks-1:0][   CtxW-1:0]                issued_ctx_i,
    input  logic      [NumBanks-1:0]                             issued_port_i,
    input  logic      [NumBanks-1:0]                             merged_i,
    input  logic      [NumBanks-1:0]                             merged_counts_i,
    input  logic      [NumBanks-1:0]                             resolved_i,
    input  logic      [NumBanks-1:0][   CtxW-1:0]                merged_ctx_i,
    input  logic                                                 admit_i,
    input  logic                                                 release_i,
    input  logic      [    CtxW-1:0]                             release_ctx_i,
    input  logic                                                 out_credit_i,
    input  logic                                                 fault_ack_i,
    output logic      [NumBanks-1:0]                             ready_o,
    output logic      [NumBanks-1:0]                             prefix_ready_o,
    output logic      [NumBanks-1:0][   RowW-1:0]                head_row_o,
    output logic      [NumBanks-1:0][   CtxW-1:0]                issue_ctx_o,
    output logic      [NumBanks-1:0]                             issue_port_o,
    output logic      [NumBanks-1:0]                             issue_slot_o,
    output ud_fvec_t                                             opvec_o         [2],
    output ud_alloc_t                                            alloc_o,
    output logic                                                 score_valid_o,
    output ud_tag_t                                              score_tag_o,
    output logic                                                 backlogged_o,
    output logic                                                 queued_o,
    output logic      [         1:0]                             slot_busy_o,
    output logic                                                 subscribed_o,
    output logic                                                 drop_fault_o,
    output logic                                                 fault_o,
    output logic      [        15:0]                             fault_addr_o
);

  // Eight banks can each have three rows of one context between grant and merge
  localparam int unsigned OutstW = $clog2(3 * NumBanks + 1);
  localparam int unsigned PulseW = $clog2(QueueDepth + 3) + 2;

  typedef logic [NumContexts-1:0] ctx_mask_t;

  // Contexts
  ctx_mask_t busy;
  ctx_mask_t arrived;
  ctx_mask_t loading;
  ctx_mask_t issue_done;
  ctx_mask_t dropped;
  ctx_mask_t admitted;
  ctx_mask_t void_msg;
  ctx_mask_t slot;
  ctx_mask_t complete;
  ctx_mask_t settled;
  ctx_mask_t decided;
  logic [NumContexts-1:0][NumContexts-1:0] older;
  ud_drop_cause_e cause[NumContexts];
  logic [NumContexts-1:0][SeqW-1:0] seq;
  logic [NumContexts-1:0][FrameTagW-1:0] frame_tag;
  logic [NumContexts-1:0][MsgNoW-1:0] msg_no;
  logic [NumContexts-1:0][CountW-1:0] gap;
  ud_fvec_t vec[NumContexts];
  logic [1:0][NumFields-1:0] features;

  // Tenant state
  logic local_fault_q;
  logic fault_pending_q;
  logic [15:0] fault_addr_q;
  logic credit_full;
  logic outstanding;

  // Lanes
  logic [1:0] lane_start;
  logic [1:0] subscribe;
  logic [1:0] fault_now;
  logic [1:0] wanted;
  logic flush;
  logic [1:0][NumContexts-1:0] lane_hit;
  logic [1:0][NumContexts-1:0] bypass_hit;

  // Binding
  ctx_mask_t free;
  logic any_free;
  logic [CtxW-1:0] free_ctx;
  logic refill;
  logic [1:0] bind_lane;
  logic [1:0] reserve;
  logic bind_now;
  logic bind_live;
  logic bind_load;
  logic bind_slot;
  ud_drop_cause_e bind_cause;
  logic [SeqW-1:0] bind_seq;
  logic [FrameTagW-1:0] bind_frame_tag;
  logic [MsgNoW-1:0] bind_msg_no;
  logic [CountW-1:0] hold;

  // Queue
  logic q_head_valid;
  ud_drop_cause_e q_head_cause;
  logic q_head_arrived;
  logic q_head_slot;
  logic [SeqW-1:0] q_head_seq;
  logic [FrameTagW-1:0] q_head_frame_tag;
  logic [MsgNoW-1:0] q_head_msg_no;
  ud_fvec_t q_rdata;
  logic q_any;
  logic q_live;
  logic [1:0] q_slot_busy;
  logic [1:0] q_overflow;

  // Issue
  ctx_mask_t issue_cand;
  ctx_mask_t issue_done_now;
  logic [NumContexts-1:0][NumFields-1:0] ctx_landed;
  logic [NumContexts-1:0][NumFields-1:0] ctx_partial;
  logic [1:0][NumFields-1:0] lane_partial;
  logic [1:0][CtxW-1:0] port_ctx;
  logic rows_fault;
  logic [15:0] rows_fault_addr;

  // Admission
  ctx_mask_t score_sel;

  // Decode the lanes. A row fault stops the tenant from the next cycle, through the local fault
  // flag.
  assign flush = faulted_i || local_fault_q;
  assign features = {desc_i[1].feature_mask, desc_i[0].feature_mask};
  assign outstanding = (|busy) || q_any || !credit_full;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_start[l] = lane_i[l].valid && lane_i[l].start;
    // Subscribe at the message start
    assign wanted[l] = lane_start[l] && enable_i && model_valid_i
        && desc_i[model_slot_i].type_mask[lane_i[l].mtype];

    // A faulted tenant counts a message as dropped at once only with nothing older outstanding.
    // Otherwise the message takes its place in the queue or a context and leaves as a token.
    assign fault_now[l] = wanted[l] && flush && !outstanding;
    assign subscribe[l] = wanted[l] && !fault_now[l];

    // Match lanes to the contexts whose messages are arriving. At most two messages are open at
    // once and their sequence numbers are consecutive, so a few low bits tell them apart.
    for (genvar k = 0; k < NumContexts; k++) begin : g_ctx
      assign bypass_hit[l][k] = lane_i[l].valid && busy[k] && !arrived[k]
          && (seq[k][TagW-1:0] == lane_i[l].seq[TagW-1:0]);
      assign lane_hit[l][k] = (bind_now && (free_ctx == CtxW'(k)))
          ? (lane_i[l].valid && bind_live && (bind_seq[TagW-1:0] == lane_i[l].seq[TagW-1:0]))
          : bypass_hit[l][k];
    end
  end

  // Pick the lowest free context
  assign free = ~busy;
  assign any_free = |free;

  always_comb begin
    free_ctx = '0;
    for (int k = NumContexts - 1; k >= 0; k--) begin
      if (free[k]) begin
        free_ctx = CtxW'(k);
      end
    end
  end

  // Bind at most one message a cycle, the queue head first. Any queued entry, dropped or not,
  // keeps the lanes off the contexts, so that every message binds in sequence order.
  assign refill = q_head_valid && any_free;
  assign bind_lane[0] = subscribe[0] && any_free && !q_any;
  assign reserve[0] = subscribe[0] && !bind_lane[0];
  assign bind_lane[1] = subscribe[1] && !subscribe[0] && any_free && !q_any;
  assign reserve[1] = subscribe[1] && !bind_lane[1];
  assign bind_now = refill || (|bind_lane);

  // Bind a dropped entry as arrived and without its vector, because only its token is left
  always_comb begin
    if (refill) begin
      bind_live      = !q_head_arrived && (q_head_cause == DropNone);
      bind_load      = q_head_arrived && (q_head_cause == DropNone);
      bind_slot      = q_head_slot;
      bind_cause     = q_head_cause;
      bind_seq       = q_head_seq;
      bind_frame_tag = q_head_frame_tag;
      bind_msg_no    = q_head_msg_no;
    end else begin
      bind_live      = 1'b1;
      bind_load      = 1'b0;
      bind_slot      = model_slot_i;
      bind_cause     = DropNone;
      bind_seq       = bind_lane[1] ? lane_i[1].seq : lane_i[0].seq;
      bind_frame_tag = bind_lane[1] ? lane_i[1].frame_tag : lane_i[0].frame_tag;
      bind_msg_no    = bind_lane[1] ? lane_i[1].msg_no : lane_i[0].msg_no;
    end
  end

  always_comb begin
    alloc_o       = '0;
    alloc_o.valid = bind_now;
    alloc_o.ctx   = free_ctx;
    alloc_o.trees = desc_i[bind_slot].trees;
  end

  // Queue
  ud_sched_queue #(
      .TagW(TagW)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (lane_i),
      .lane_vec_i      (lane_vec_i),
      .frame_i         (frame_i),
      .reserve_i       (reserve),
      .slot_i          (model_slot_i),
      .features_i      (features),
      .flush_i         (flush),
      .pop_i           (refill),
      .head_valid_o    (q_head_valid),
      .head_cause_o    (q_head_cause),
      .head_arrived_o  (q_head_arrived),
      .head_slot_o     (q_head_slot),
      .head_seq_o      (q_head_seq),
      .head_frame_tag_o(q_head_frame_tag),
      .head_msg_no_o   (q_head_msg_no),
      .rdata_o         (q_rdata),
      .any_o           (q_any),
      .live_o          (q_live),
      .slot_busy_o     (q_slot_busy),
      .overflow_o      (q_overflow)
  );

  // Contexts
  ud_sched_context #(
      .Tenant(Tenant),
      .OutstW(OutstW)
  ) u_context (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (lane_i),
      .frame_i         (frame_i),
      .flush_i         (flush),
      .features_i      (features),
      .bind_i          (bind_now),
      .bind_ctx_i      (free_ctx),
      .bind_live_i     (bind_live),
      .bind_load_i     (bind_load),
      .bind_slot_i     (bind_slot),
      .bind_cause_i    (bind_cause),
      .bind_seq_i      (bind_seq),
      .bind_frame_tag_i(bind_frame_tag),
      .bind_msg_no_i   (bind_msg_no),
      .bind_gap_i      (hold),
      .lane_hit_i      (lane_hit),
      .queue_vec_i     (q_rdata),
      .issue_done_i    (issue_done_now),
      .issued_i        (issued_i),
      .issued_counts_i (issued_counts_i),
      .issued_ctx_i    (issued_ctx_i),
      .merged_i        (merged_i),
      .merged_counts_i (merged_counts_i),
      .merged_ctx_i    (merged_ctx_i),
      .admit_i         (admit_i),
      .admit_sel_i     (score_sel),
      .release_i       (release_i),
      .release_ctx_i   (release_ctx_i),
      .busy_o          (busy),
      .arrived_o       (arrived),
      .loading_o       (loading),
      .issue_done_o    (issue_done),
      .dropped_o       (dropped),
      .admitted_o      (admitted),
      .void_o          (void_msg),
      .slot_o          (slot),
      .complete_o      (complete),
      .settled_o       (settled),
      .decided_o       (decided),
      .older_o         (older),
      .cause_o         (cause),
      .seq_o           (seq),
      .frame_tag_o     (frame_tag),
      .msg_no_o        (msg_no),
      .gap_o           (gap),
      .vec_o           (vec)
  );

  // Issuing context
  assign issue_cand = busy & ~issue_done & ~dropped & ~void_msg;

  // Let a field landing in this update make its row ready
  for (genvar k = 0; k < NumContexts; k++) begin : g_landed
    assign ctx_landed[k] = vec[k].landed
        | (bypass_hit[0][k] ? lane_i[0].vec.landed : '0)
        | (bypass_hit[1][k] ? lane_i[1].vec.landed : '0);
  end

  // Fields with at least their leading bytes known
  for (genvar l = 0; l < 2; l++) begin : g_lane_partial
    for (genvar f = 0; f < NumFields; f++) begin : g_field
      assign lane_partial[l][f] = lane_i[l].vec.known[f] != '0;
    end
  end

  for (genvar k = 0; k < NumContexts; k++) begin : g_partial
    for (genvar f = 0; f < NumFields; f++) begin : g_field
      assign ctx_partial[k][f] = (vec[k].known[f] != '0)
          || (bypass_hit[0][k] && lane_partial[0][f])
          || (bypass_hit[1][k] && lane_partial[1][f]);
    end
  end

  // A message bound while the tenant is faulted is dropped in its bind cycle, so it gets no
  // prefetched issue
  ud_sched_issue #(
      .Tenant(Tenant)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_i          (issue_cand),
      .older_i         (older),
      .slot_i          (slot),
      .landed_i        (ctx_landed),
      .partial_i       (ctx_partial),
      .fresh_lane_i    (bind_lane & {2{!flush}}),
      .fresh_ctx_i     (free_ctx),
      .fresh_landed_i  ({lane_i[1].vec.landed, lane_i[0].vec.landed}),
      .fresh_partial_i (lane_partial),
      .open_i          (reserved_i && !backlogged_o),
      .enable_i        (enable_i),
      .model_valid_i   (model_valid_i),
      .model_slot_i    (model_slot_i),
      .desc_i          (desc_i),
      .table_i         (table_i),
      .table_write_i   (table_write_i),
      .granted_i       (granted_i),
      .granted_prefix_i(granted_prefix_i),
      .resolved_i      (resolved_i),
      .issued_i        (issued_i),
      .issued_ctx_i    (issued_ctx_i),
      .issued_port_i   (issued_port_i),
      .ready_o         (ready_o),
      .prefix_ready_o  (prefix_ready_o),
      .head_row_o      (head_row_o),
      .issue_ctx_o     (issue_ctx_o),
      .issue_port_o    (issue_port_o),
      .issue_slot_o    (issue_slot_o),
      .done_o          (issue_done_now),
      .port_ctx_o      (port_ctx),
      .fault_o         (rows_fault),
      .fault_addr_o    (rows_fault_addr)
  );

  assign opvec_o[0] = vec[port_ctx[0]];
  assign opvec_o[1] = vec[port_ctx[1]];

  // Scoring offer, output credit and overflow hold
  ud_sched_retire #(
      .Tenant(Tenant)
  ) u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_i      (frame_i),
      .flush_i      (flush),
      .busy_i       (busy),
      .loading_i    (loading),
      .issue_done_i (issue_done),
      .dropped_i    (dropped),
      .admitted_i   (admitted),
      .void_i       (void_msg),
      .slot_i       (slot),
      .complete_i   (complete),
      .settled_i    (settled),
      .decided_i    (decided),
      .older_i      (older),
      .cause_i      (cause),
      .seq_i        (seq),
      .frame_tag_i  (frame_tag),
      .msg_no_i     (msg_no),
      .gap_i        (gap),
      .bind_i       (bind_now),
      .overflow_i   (q_overflow),
      .admit_i      (admit_i),
      .out_credit_i (out_credit_i),
      .score_valid_o(score_valid_o),
      .score_tag_o  (score_tag_o),
      .score_sel_o  (score_sel),
      .hold_o       (hold),
      .credit_full_o(credit_full)
  );

  // Tenant status
  assign backlogged_o   = q_live || ($countones(busy & arrived & ~issue_done & ~dropped) >= 2);
  assign queued_o       = q_any;
  assign slot_busy_o[0] = (|(busy & ~slot)) || q_slot_busy[0];
  assign slot_busy_o[1] = (|(busy & slot)) || q_slot_busy[1];

  // Hold a row fault until it is reported, and keep the tenant stopped until the fault is latched
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_fault_q   <= 1'b0;
      fault_pending_q <= 1'b0;
      fault_addr_q    <= '0;
    end else begin
      if (rows_fault && !local_fault_q) begin
        local_fault_q   <= 1'b1;
        fault_pending_q <= 1'b1;
        fault_addr_q    <= rows_fault_addr;
      end else begin
        if (faulted_i && !fault_pending_q) begin
          local_fault_q <= 1'b0;
        end
        if (fault_ack_i) begin
          fault_pending_q <= 1'b0;
        end
      end
    end
  end

  assign fault_o      = fault_pending_q;
  assign fault_addr_o = fault_addr_q;

  // Counter pulses
  ud_sched_pulse #(
      .AddW  (2),
      .CountW(PulseW)
  ) u_subscribed (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  ({1'b0, wanted[0]} + {1'b0, wanted[1]}),
      .pulse_o(subscribed_o)
  );

  ud_sched_pulse #(
      .AddW  (2),
      .CountW(PulseW)
  ) u_drop_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  ({1'b0, fault_now[0]} + {1'b0, fault_now[1]}),
      .pulse_o(drop_fault_o)
  );

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_refill_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill |-> q_any && !(|bind_lane))
  else $error("ud_sched_tenant %0d: queue head bound beside a lane", Tenant);

  a_hold_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold != '0) |-> q_any)
  else $error("ud_sched_tenant %0d: overflow hold %0d with an empty queue", Tenant, hold);

  a_fault_now_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|fault_now) |-> !(|busy) && !q_any && credit_full && !(|reserve) && !bind_now)
  else $error("ud_sched_tenant %0d: drop counted at once beside older work", Tenant);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
