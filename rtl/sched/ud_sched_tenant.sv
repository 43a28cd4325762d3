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
    output logic                                                 drop_overflow_o,
    output logic                                                 drop_truncated_o,
    output logic                                                 drop_fault_o,
    output logic                                                 drop_void_o,
    output logic                                                 fault_o,
    output logic      [        15:0]                             fault_addr_o
);

  // Eight banks can each have three rows of one context between grant and merge
  localparam int unsigned OutstW = $clog2(3 * NumBanks + 1);
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned DropW = $clog2(QueueDepth + 3);
  localparam int unsigned DropAddW = DropW + 1;
  localparam int unsigned DropCountW = DropAddW + 1;

  typedef enum logic [1:0] {
    DropTruncated = 2'd0,
    DropVoid      = 2'd1,
    DropFault     = 2'd2
  } drop_cause_e;

  typedef logic [NumContexts-1:0] ctx_mask_t;

  // Context state
  ctx_mask_t busy_q, busy_d;
  ctx_mask_t arrived_q, arrived_d;
  ctx_mask_t loading_q, loading_d;
  ctx_mask_t issue_done_q, issue_done_d;
  ctx_mask_t drop_q, drop_d;
  ctx_mask_t admitted_q, admitted_d;
  ctx_mask_t void_q, void_d;
  ctx_mask_t slot_q, slot_d;
  ctx_mask_t complete_q, complete_d;
  drop_cause_e cause_q[NumContexts], cause_d[NumContexts];
  logic [NumContexts-1:0][SeqW-1:0] seq_q, seq_d;
  logic [NumContexts-1:0][FrameTagW-1:0] frame_tag_q, frame_tag_d;
  logic [NumContexts-1:0][MsgNoW-1:0] msg_no_q, msg_no_d;
  logic [NumContexts-1:0][OutstW-1:0] outstanding_q, outstanding_d;
  logic [NumContexts-1:0][OutstW-1:0] deciding_q, deciding_d;
  logic [NumContexts-1:0][NumContexts-1:0] older_q, older_d;
  ud_fvec_t vec_q[NumContexts], vec_d[NumContexts];

  // Tenant state
  logic [CreditW-1:0] credit_q;
  logic local_fault_q;
  logic fault_pending_q;
  logic [15:0] fault_addr_q;

  // Lanes
  logic [1:0] lane_start;
  logic [1:0] lane_done;
  logic [1:0] subscribe;
  logic [1:0] fault_start;
  logic [1:0] wanted;
  logic flush;
  logic bad_frame;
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
  logic [SeqW-1:0] bind_seq;
  logic [FrameTagW-1:0] bind_frame_tag;
  logic [MsgNoW-1:0] bind_msg_no;

  // Queue
  logic q_head_valid;
  logic q_head_arrived;
  logic q_head_slot;
  logic [SeqW-1:0] q_head_seq;
  logic [FrameTagW-1:0] q_head_frame_tag;
  logic [MsgNoW-1:0] q_head_msg_no;
  ud_fvec_t q_rdata;
  logic q_live;
  logic [1:0] q_slot_busy;
  logic [DropW-1:0] q_drop_overflow;
  logic [DropW-1:0] q_drop_truncated;
  logic [DropW-1:0] q_drop_void;
  logic [DropW-1:0] q_drop_fault;

  // Issue
  ctx_mask_t issue_cand;
  ctx_mask_t issue_done_now;
  logic [NumContexts-1:0][NumFields-1:0] ctx_landed;
  logic [NumContexts-1:0][NumFields-1:0] ctx_partial;
  logic [1:0][NumFields-1:0] lane_partial;
  logic [1:0][CtxW-1:0] port_ctx;
  logic rows_fault;
  logic [15:0] rows_fault_addr;

  // Completion and admission
  logic [NumContexts-1:0][OutstW-1:0] inc;
  logic [NumContexts-1:0][OutstW-1:0] dec;
  logic [NumContexts-1:0][OutstW-1:0] decide_inc;
  logic [NumContexts-1:0][OutstW-1:0] decide_dec;
  ctx_mask_t settled;
  ctx_mask_t deciding_now;
  ctx_mask_t decided;
  ctx_mask_t score_sel;
  logic [CtxW-1:0] score_ctx;
  logic score_any;
  ctx_mask_t waiting;

  // Events
  logic [DropAddW-1:0] add_truncated;
  logic [DropAddW-1:0] add_void;
  logic [DropAddW-1:0] add_fault;

  // Decode the lanes
  assign bad_frame = frame_i.valid && frame_i.bad;
  // A row fault stops the tenant from the next cycle, through the local fault flag
  assign flush = faulted_i || local_fault_q;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_start[l] = lane_i[l].valid && lane_i[l].start;
    assign lane_done[l] = lane_i[l].valid && lane_i[l].done;
    // Subscribe at the message start
    assign wanted[l] = lane_start[l] && enable_i && model_valid_i
        && desc_i[model_slot_i].type_mask[lane_i[l].mtype];

    // A faulted tenant still counts the message as subscribed, and drops it
    assign subscribe[l] = wanted[l] && !flush;
    assign fault_start[l] = wanted[l] && flush;

    // Match lanes to the contexts whose messages are arriving. At most two messages are open at
    // once and their sequence numbers are consecutive, so a few low bits tell them apart.
    for (genvar k = 0; k < NumContexts; k++) begin : g_ctx
      assign bypass_hit[l][k] = lane_i[l].valid && busy_q[k] && !arrived_q[k]
          && (seq_q[k][TagW-1:0] == lane_i[l].seq[TagW-1:0]);
      assign lane_hit[l][k] = (bind_now && (free_ctx == CtxW'(k)))
          ? (lane_i[l].valid && bind_live && (bind_seq[TagW-1:0] == lane_i[l].seq[TagW-1:0]))
          : bypass_hit[l][k];
    end
  end

  // Pick the lowest free context
  assign free = ~busy_q;
  assign any_free = |free;

  always_comb begin
    free_ctx = '0;
    for (int k = NumContexts - 1; k >= 0; k--) begin
      if (free[k]) begin
        free_ctx = CtxW'(k);
      end
    end
  end

  // Bind at most one message a cycle, the queue head first. A live queue already keeps the lanes
  // off the contexts, so the lane binds leave out the pop to keep it off the readiness outputs.
  assign refill = q_head_valid && any_free && !flush;
  assign bind_lane[0] = subscribe[0] && any_free && !q_live;
  assign reserve[0] = subscribe[0] && !bind_lane[0];
  assign bind_lane[1] = subscribe[1] && !subscribe[0] && any_free && !q_live;
  assign reserve[1] = subscribe[1] && !bind_lane[1];
  assign bind_now = refill || (|bind_lane);

  always_comb begin
    if (refill) begin
      bind_live      = !q_head_arrived;
      bind_load      = q_head_arrived;
      bind_slot      = q_head_slot;
      bind_seq       = q_head_seq;
      bind_frame_tag = q_head_frame_tag;
      bind_msg_no    = q_head_msg_no;
    end else begin
      bind_live      = 1'b1;
      bind_load      = 1'b0;
      bind_slot      = model_slot_i;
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
      .TagW (TagW),
      .DropW(DropW)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (lane_i),
      .lane_vec_i      (lane_vec_i),
      .frame_i         (frame_i),
      .reserve_i       (reserve),
      .slot_i          (model_slot_i),
      .features_i      ({desc_i[1].feature_mask, desc_i[0].feature_mask}),
      .flush_i         (flush),
      .pop_i           (refill),
      .head_valid_o    (q_head_valid),
      .head_arrived_o  (q_head_arrived),
      .head_slot_o     (q_head_slot),
      .head_seq_o      (q_head_seq),
      .head_frame_tag_o(q_head_frame_tag),
      .head_msg_no_o   (q_head_msg_no),
      .rdata_o         (q_rdata),
      .live_o          (q_live),
      .slot_busy_o     (q_slot_busy),
      .drop_overflow_o (q_drop_overflow),
      .drop_truncated_o(q_drop_truncated),
      .drop_void_o     (q_drop_void),
      .drop_fault_o    (q_drop_fault)
  );

  // Count rows in flight per context
  always_comb begin
    inc = '0;
    dec = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (issued_i[b]) begin
        inc[issued_ctx_i[b]] = inc[issued_ctx_i[b]] + OutstW'(1);
      end
      if (merged_i[b]) begin
        dec[merged_ctx_i[b]] = dec[merged_ctx_i[b]] + OutstW'(1);
      end
    end
  end

  for (genvar k = 0; k < NumContexts; k++) begin : g_settled
    assign settled[k] = (outstanding_q[k] == '0) && (inc[k] == '0);
  end

  // Count only the passes that decide a row. A full pass behind a resolved prefix pass of its row
  // is left out, so scoring need not wait for it, but it still holds the context until it merges.
  always_comb begin
    decide_inc   = '0;
    decide_dec   = '0;
    deciding_now = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (issued_i[b] && issued_counts_i[b]) begin
        decide_inc[issued_ctx_i[b]]   = decide_inc[issued_ctx_i[b]] + OutstW'(1);
        deciding_now[issued_ctx_i[b]] = 1'b1;
      end
      if (merged_i[b] && merged_counts_i[b]) begin
        decide_dec[merged_ctx_i[b]] = decide_dec[merged_ctx_i[b]] + OutstW'(1);
      end
    end
  end

  // Flag a deciding pass being presented, because the count is the longer path
  for (genvar k = 0; k < NumContexts; k++) begin : g_decided
    assign decided[k] = (deciding_q[k] == '0) && !deciding_now[k];
  end

  // Issuing context
  assign issue_cand = busy_q & ~issue_done_q & ~drop_q & ~void_q;

  // Let a field landing in this update make its row ready
  for (genvar k = 0; k < NumContexts; k++) begin : g_landed
    assign ctx_landed[k] = vec_q[k].landed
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
      assign ctx_partial[k][f] = (vec_q[k].known[f] != '0)
          || (bypass_hit[0][k] && lane_partial[0][f])
          || (bypass_hit[1][k] && lane_partial[1][f]);
    end
  end

  ud_sched_issue #(
      .Tenant(Tenant)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_i          (issue_cand),
      .older_i         (older_q),
      .slot_i          (slot_q),
      .landed_i        (ctx_landed),
      .partial_i       (ctx_partial),
      .fresh_lane_i    (bind_lane),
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

  // Offer the oldest unscored context for scoring
  assign waiting = busy_q & ~admitted_q & ~drop_q;

  ud_sched_oldest u_score (
      .set_i  (waiting),
      .older_i(older_q),
      .index_o(score_ctx),
      .valid_o(score_any)
  );

  assign score_sel = score_any ? ctx_mask_t'(1) << score_ctx : '0;
  // Score a message only once every field of its model has landed, so that a truncation drop
  // depends on the message and the model alone
  assign score_valid_o = (|(score_sel & issue_done_q & decided & ~loading_q & complete_q))
      && (credit_q != '0) && !flush;

  always_comb begin
    score_tag_o = '0;
    score_tag_o.tenant = TenantW'(Tenant);
    score_tag_o.ctx = score_ctx;
    score_tag_o.slot = slot_q[score_ctx];
    score_tag_o.seq = seq_q[score_ctx];
    score_tag_o.frame_tag = frame_tag_q[score_ctx];
    score_tag_o.msg_no = msg_no_q[score_ctx];
    score_tag_o.void_msg  = void_q[score_ctx]
        || (bad_frame && (frame_i.frame_tag == frame_tag_q[score_ctx]));
  end

  // Context updates
  always_comb begin
    busy_d        = busy_q;
    arrived_d     = arrived_q;
    loading_d     = loading_q;
    issue_done_d  = issue_done_q | issue_done_now;
    drop_d        = drop_q;
    admitted_d    = admitted_q;
    void_d        = void_q;
    slot_d        = slot_q;
    cause_d       = cause_q;
    seq_d         = seq_q;
    frame_tag_d   = frame_tag_q;
    msg_no_d      = msg_no_q;
    outstanding_d = outstanding_q;
    deciding_d    = deciding_q;
    older_d       = older_q;
    add_truncated = DropAddW'(q_drop_truncated);
    add_void      = DropAddW'(q_drop_void);
    add_fault     = DropAddW'(q_drop_fault) + DropAddW'(fault_start[0]) + DropAddW'(fault_start[1]);

    for (int k = 0; k < NumContexts; k++) begin
      // Bind a new message
      if (bind_now && (free_ctx == CtxW'(k))) begin
        busy_d[k]       = 1'b1;
        arrived_d[k]    = !bind_live;
        loading_d[k]    = bind_load;
        issue_done_d[k] = 1'b0;
        drop_d[k]       = 1'b0;
        admitted_d[k]   = 1'b0;
        void_d[k]       = 1'b0;
        slot_d[k]       = bind_slot;
        seq_d[k]        = bind_seq;
        frame_tag_d[k]  = bind_frame_tag;
        msg_no_d[k]     = bind_msg_no;
        for (int j = 0; j < NumContexts; j++) begin
          older_d[k][j] = 1'b0;
          older_d[j][k] = j != k;
        end
      end

      // Take the vector read from the queue
      if (loading_q[k]) begin
        loading_d[k] = 1'b0;
      end

      // Follow the message as it arrives and drop it when a referenced field is missing
      for (int l = 0; l < 2; l++) begin
        if (lane_hit[l][k]) begin
          if (lane_done[l]) begin
            arrived_d[k] = 1'b1;
            if (((lane_i[l].absent & desc_i[slot_d[k]].feature_mask) != '0)
                && !drop_d[k] && !admitted_d[k]) begin
              drop_d[k]  = 1'b1;
              cause_d[k] = DropTruncated;
            end
          end
        end
      end

      // Void the messages of a bad frame and stop those with rows left
      if (bad_frame && busy_d[k] && !admitted_d[k] && (frame_tag_d[k] == frame_i.frame_tag)) begin
        void_d[k] = 1'b1;
        if (!issue_done_d[k] && !drop_d[k]) begin
          drop_d[k]  = 1'b1;
          cause_d[k] = DropVoid;
        end
      end

      // Drop the work of a faulted tenant
      if (flush && busy_d[k] && !admitted_d[k] && !drop_d[k]) begin
        drop_d[k]  = 1'b1;
        cause_d[k] = DropFault;
      end

      // Hand the context to scoring
      if (admit_i && score_sel[k]) begin
        admitted_d[k] = 1'b1;
      end

      // Track rows between grant and merge
      outstanding_d[k] = outstanding_q[k] + inc[k] - dec[k];
      deciding_d[k]    = deciding_q[k] + decide_inc[k] - decide_dec[k];

      // Free a dropped context once its last row has merged
      if (drop_q[k] && settled[k]) begin
        busy_d[k] = 1'b0;
        drop_d[k] = 1'b0;
        case (cause_q[k])
          DropTruncated: add_truncated = add_truncated + DropAddW'(1);
          DropVoid:      add_void = add_void + DropAddW'(1);
          default:       add_fault = add_fault + DropAddW'(1);
        endcase
      end

      // Free the context once its record is written or dropped downstream
      if (release_i && (release_ctx_i == CtxW'(k))) begin
        busy_d[k]     = 1'b0;
        admitted_d[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      arrived_q     <= '0;
      loading_q     <= '0;
      issue_done_q  <= '0;
      drop_q        <= '0;
      admitted_q    <= '0;
      void_q        <= '0;
      slot_q        <= '0;
      complete_q    <= '0;
      outstanding_q <= '0;
      deciding_q    <= '0;
      older_q       <= '0;
    end else begin
      busy_q        <= busy_d;
      arrived_q     <= arrived_d;
      loading_q     <= loading_d;
      issue_done_q  <= issue_done_d;
      drop_q        <= drop_d;
      admitted_q    <= admitted_d;
      void_q        <= void_d;
      slot_q        <= slot_d;
      complete_q    <= complete_d;
      outstanding_q <= outstanding_d;
      deciding_q    <= deciding_d;
      older_q       <= older_d;
    end
  end

  // Message identity and vectors are qualified by the busy bits, and the drop cause by the drop bit
  always_ff @(posedge clk_i) begin
    cause_q     <= cause_d;
    seq_q       <= seq_d;
    frame_tag_q <= frame_tag_d;
    msg_no_q    <= msg_no_d;
    vec_q       <= vec_d;
  end

  // Load each context's vector from the lane that carries its message or from the queue. The
  // sources never meet on one context, so they are merged by AND-OR. A bind clears only the
  // landed and known fields, because a key is never read before its field has landed.
  for (genvar k = 0; k < NumContexts; k++) begin : g_vec
    logic take_lane0;
    logic take_lane1;
    logic take_queue;
    logic keep_key;
    logic keep_state;

    assign take_lane0 = lane_hit[0][k];
    assign take_lane1 = lane_hit[1][k];
    assign take_queue = loading_q[k];
    assign keep_key = !(take_lane0 || take_lane1 || take_queue);
    assign keep_state = keep_key && !(bind_now && (free_ctx == CtxW'(k)));
    assign complete_d[k] = (desc_i[slot_d[k]].feature_mask & ~vec_d[k].landed) == '0;

    always_comb begin
      vec_d[k].key = ({$bits(vec_d[k].key) {take_lane0}} & lane_i[0].vec.key) |
          ({$bits(vec_d[k].key) {take_lane1}} & lane_i[1].vec.key) |
          ({$bits(vec_d[k].key) {take_queue}} & q_rdata.key) |
          ({$bits(vec_d[k].key) {keep_key}} & vec_q[k].key);
      vec_d[k].known = ({$bits(vec_d[k].known) {take_lane0}} & lane_i[0].vec.known) |
          ({$bits(vec_d[k].known) {take_lane1}} & lane_i[1].vec.known) |
          ({$bits(vec_d[k].known) {take_queue}} & q_rdata.known) |
          ({$bits(vec_d[k].known) {keep_state}} & vec_q[k].known);
      vec_d[k].landed = ({NumFields{take_lane0}} & lane_i[0].vec.landed)
          | ({NumFields{take_lane1}} & lane_i[1].vec.landed)
          | ({NumFields{take_queue}} & q_rdata.landed)
          | ({NumFields{keep_state}} & vec_q[k].landed);
    end
  end

  assign opvec_o[0] = vec_q[port_ctx[0]];
  assign opvec_o[1] = vec_q[port_ctx[1]];

  // Output-queue credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(OutDepth);
    end else begin
      credit_q <= credit_q - CreditW'(admit_i) + CreditW'(out_credit_i);
    end
  end

  // Tenant status
  assign backlogged_o   = q_live || ($countones(busy_q & arrived_q & ~issue_done_q & ~drop_q) >= 2);
  assign queued_o       = q_live;
  assign slot_busy_o[0] = (|(busy_q & ~slot_q)) || q_slot_busy[0];
  assign slot_busy_o[1] = (|(busy_q & slot_q)) || q_slot_busy[1];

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
      .CountW(DropCountW)
  ) u_subscribed (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  ({1'b0, wanted[0]} + {1'b0, wanted[1]}),
      .pulse_o(subscribed_o)
  );

  ud_sched_pulse #(
      .AddW  (DropW),
      .CountW(DropCountW)
  ) u_drop_overflow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  (q_drop_overflow),
      .pulse_o(drop_overflow_o)
  );

  ud_sched_pulse #(
      .AddW  (DropAddW),
      .CountW(DropCountW)
  ) u_drop_truncated (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  (add_truncated),
      .pulse_o(drop_truncated_o)
  );

  ud_sched_pulse #(
      .AddW  (DropAddW),
      .CountW(DropCountW)
  ) u_drop_void (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  (add_void),
      .pulse_o(drop_void_o)
  );

  ud_sched_pulse #(
      .AddW  (DropAddW),
      .CountW(DropCountW)
  ) u_drop_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .add_i  (add_fault),
      .pulse_o(drop_fault_o)
  );

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_merge_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|(dec_mask(
      merged_i, merged_ctx_i
  ) & ~busy_q)) == 1'b0)
  else $error("ud_sched_tenant %0d: merge for a free context", Tenant);

  a_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_o.valid |-> (outstanding_q[alloc_o.ctx] == '0) && (inc[alloc_o.ctx] == '0))
  else
    $error("ud_sched_tenant %0d: context %0d allocated with rows outstanding", Tenant, alloc_o.ctx);

  a_vec_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_sources_exclusive(
      lane_hit, loading_q
  ))
  else $error("ud_sched_tenant %0d: two vectors written into one context", Tenant);

  a_refill_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill |-> q_live && !(|bind_lane))
  else $error("ud_sched_tenant %0d: queue head bound beside a lane", Tenant);

  a_admit_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> score_valid_o)
  else $error("ud_sched_tenant %0d: admission without a request", Tenant);

  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(credit_q) + 32'(out_credit_i) - 32'(admit_i)) <= OutDepth)
  else $error("ud_sched_tenant %0d: output credit above the queue depth", Tenant);

  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> busy_q[release_ctx_i] && admitted_q[release_ctx_i])
  else $error("ud_sched_tenant %0d: release of context %0d not in scoring", Tenant, release_ctx_i);

  a_age_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting == '0) || score_any)
  else $error("ud_sched_tenant %0d: contexts %b have no oldest", Tenant, waiting);

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|outstanding_underflow(
      outstanding_q, inc, dec
  )) == 1'b0)
  else $error("ud_sched_tenant %0d: more merges than grants", Tenant);

  function automatic logic vec_sources_exclusive(logic [1:0][NumContexts-1:0] hit, ctx_mask_t load);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < NumContexts; k++) begin
      if (32'(hit[0][k]) + 32'(hit[1][k]) + 32'(load[k]) > 1) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_deciding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|outstanding_underflow(
      outstanding_q, '0, deciding_q
  )) == 1'b0)
  else $error("ud_sched_tenant %0d: more deciding passes than passes in flight", Tenant);

  a_deciding_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|outstanding_underflow(
      deciding_q, decide_inc, decide_dec
  )) == 1'b0)
  else $error("ud_sched_tenant %0d: more deciding merges than deciding grants", Tenant);

  function automatic ctx_mask_t dec_mask(logic [NumBanks-1:0] valid,
                                         logic [NumBanks-1:0][CtxW-1:0] ctx);
    ctx_mask_t mask;
    mask = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (valid[b]) begin
        mask[ctx[b]] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic ctx_mask_t outstanding_underflow(logic [NumContexts-1:0][OutstW-1:0] count,
                                                      logic [NumContexts-1:0][OutstW-1:0] up,
                                                      logic [NumContexts-1:0][OutstW-1:0] down);
    ctx_mask_t bad;
    for (int k = 0; k < NumContexts; k++) begin
      bad[k] = (32'(count[k]) + 32'(up[k])) < 32'(down[k]);
    end
    return bad;
  endfunction

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
