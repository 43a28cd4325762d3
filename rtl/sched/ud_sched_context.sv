// Evaluation contexts of one tenant

module ud_sched_context
  import ud_pkg::*;
#(
    parameter int unsigned Tenant = 0,
    parameter int unsigned OutstW = 5
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  ud_msg_t        [            1:0]                  lane_i,
    input  ud_frame_t                                         frame_i,
    input  logic                                              flush_i,
    input  logic           [            1:0][  NumFields-1:0] features_i,
    input  logic                                              bind_i,
    input  logic           [       CtxW-1:0]                  bind_ctx_i,
    input  logic                                              bind_live_i,
    input  logic                                              bind_load_i,
    input  logic                                              bind_slot_i,
    input  ud_drop_cause_e                                    bind_cause_i,
    input  logic           [       SeqW-1:0]                  bind_seq_i,
    input  logic           [  FrameTagW-1:0]                  bind_frame_tag_i,
    input  logic           [     MsgNoW-1:0]                  bind_msg_no_i,
    input  logic           [     CountW-1:0]                  bind_gap_i,
    input  logic           [            1:0][NumContexts-1:0] lane_hit_i,
    input  ud_fvec_t                                          queue_vec_i,
    input  logic           [NumContexts-1:0]                  issue_done_i,
    input  logic           [   NumBanks-1:0]                  issued_i,
    input  logic           [   NumBanks-1:0]                  issued_counts_i,
    input  logic           [   NumBanks-1:0][       CtxW-1:0] issued_ctx_i,
    input  logic           [   NumBanks-1:0]                  merged_i,
    input  logic           [   NumBanks-1:0]                  merged_counts_i,
    input  logic           [   NumBanks-1:0][       CtxW-1:0] merged_ctx_i,
    input  logic                                              admit_i,
    input  logic           [NumContexts-1:0]                  admit_sel_i,
    input  logic                                              release_i,
    input  logic           [       CtxW-1:0]                  release_ctx_i,
    output logic           [NumContexts-1:0]                  busy_o,
    output logic           [NumContexts-1:0]                  arrived_o,
    output logic           [NumContexts-1:0]                  loading_o,
    output logic           [NumContexts-1:0]                  issue_done_o,
    output logic           [NumContexts-1:0]                  dropped_o,
    output logic           [NumContexts-1:0]                  admitted_o,
    output logic           [NumContexts-1:0]                  void_o,
    output logic           [NumContexts-1:0]                  slot_o,
    output logic           [NumContexts-1:0]                  complete_o,
    output logic           [NumContexts-1:0]                  settled_o,
    output logic           [NumContexts-1:0]                  decided_o,
    output logic           [NumContexts-1:0][NumContexts-1:0] older_o,
    output ud_drop_cause_e                                    cause_o         [NumContexts],
    output logic           [NumContexts-1:0][       SeqW-1:0] seq_o,
    output logic           [NumContexts-1:0][  FrameTagW-1:0] frame_tag_o,
    output logic           [NumContexts-1:0][     MsgNoW-1:0] msg_no_o,
    output logic           [NumContexts-1:0][     CountW-1:0] gap_o,
    output ud_fvec_t                                          vec_o           [NumContexts]
);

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
  ud_drop_cause_e cause_q[NumContexts], cause_d[NumContexts];
  logic [NumContexts-1:0][SeqW-1:0] seq_q, seq_d;
  logic [NumContexts-1:0][FrameTagW-1:0] frame_tag_q, frame_tag_d;
  logic [NumContexts-1:0][MsgNoW-1:0] msg_no_q, msg_no_d;
  logic [NumContexts-1:0][CountW-1:0] gap_q, gap_d;
  logic [NumContexts-1:0][OutstW-1:0] outstanding_q, outstanding_d;
  logic [NumContexts-1:0][OutstW-1:0] deciding_q, deciding_d;
  logic [NumContexts-1:0][NumContexts-1:0] older_q, older_d;
  ud_fvec_t vec_q[NumContexts], vec_d[NumContexts];

  // Passes in flight
  logic [NumContexts-1:0][OutstW-1:0] inc;
  logic [NumContexts-1:0][OutstW-1:0] dec;
  logic [NumContexts-1:0][OutstW-1:0] decide_inc;
  logic [NumContexts-1:0][OutstW-1:0] decide_dec;
  ctx_mask_t deciding_now;
  logic [NumContexts-1:0][NumBanks-1:0] issue_hit;
  logic [NumContexts-1:0][NumBanks-1:0] merge_hit;
  logic [NumContexts-1:0][NumBanks-1:0] decide_issue_hit;
  logic [NumContexts-1:0][NumBanks-1:0] decide_merge_hit;
  ctx_mask_t issuing_now;
  logic bad_frame;
  logic [1:0] lane_done;

  assign bad_frame = frame_i.valid && frame_i.bad;
  assign lane_done[0] = lane_i[0].valid && lane_i[0].done;
  assign lane_done[1] = lane_i[1].valid && lane_i[1].done;

  // Match passes to contexts
  always_comb begin
    for (int k = 0; k < NumContexts; k++) begin
      for (int b = 0; b < NumBanks; b++) begin
        issue_hit[k][b] = issued_i[b] && (issued_ctx_i[b] == CtxW'(k));
        merge_hit[k][b] = merged_i[b] && (merged_ctx_i[b] == CtxW'(k));
        decide_issue_hit[k][b] = issue_hit[k][b] && issued_counts_i[b];
        decide_merge_hit[k][b] = merge_hit[k][b] && merged_counts_i[b];
      end
    end
  end

  // Count rows in flight per context. Each count is a population count of its own bank hits,
  // because a chain of increments over the banks sat on the merge input's path.
  always_comb begin
    for (int k = 0; k < NumContexts; k++) begin
      inc[k] = OutstW'($countones(issue_hit[k]));
      dec[k] = OutstW'($countones(merge_hit[k]));
    end
  end

  // Flag a pass being presented, because the count is the longer path to the token offer
  for (genvar k = 0; k < NumContexts; k++) begin : g_settled
    assign issuing_now[k] = |issue_hit[k];
    assign settled_o[k]   = (outstanding_q[k] == '0) && !issuing_now[k];
  end

  // Count only the passes that decide a row. A full pass behind a resolved prefix pass of its row
  // is left out, so scoring need not wait for it, but it still holds the context until it merges.
  always_comb begin
    for (int k = 0; k < NumContexts; k++) begin
      decide_inc[k]   = OutstW'($countones(decide_issue_hit[k]));
      decide_dec[k]   = OutstW'($countones(decide_merge_hit[k]));
      deciding_now[k] = |decide_issue_hit[k];
    end
  end

  // Flag a deciding pass being presented, because the count is the longer path
  for (genvar k = 0; k < NumContexts; k++) begin : g_decided
    assign decided_o[k] = (deciding_q[k] == '0) && !deciding_now[k];
  end

  // Context updates
  always_comb begin
    busy_d        = busy_q;
    arrived_d     = arrived_q;
    loading_d     = loading_q;
    issue_done_d  = issue_done_q | issue_done_i;
    drop_d        = drop_q;
    admitted_d    = admitted_q;
    void_d        = void_q;
    slot_d        = slot_q;
    cause_d       = cause_q;
    seq_d         = seq_q;
    frame_tag_d   = frame_tag_q;
    msg_no_d      = msg_no_q;
    gap_d         = gap_q;
    outstanding_d = outstanding_q;
    deciding_d    = deciding_q;
    older_d       = older_q;

    for (int k = 0; k < NumContexts; k++) begin
      // Bind a new message, marked if it was dropped in the queue
      if (bind_i && (bind_ctx_i == CtxW'(k))) begin
        busy_d[k]       = 1'b1;
        arrived_d[k]    = !bind_live_i;
        loading_d[k]    = bind_load_i;
        issue_done_d[k] = 1'b0;
        drop_d[k]       = bind_cause_i != DropNone;
        cause_d[k]      = bind_cause_i;
        admitted_d[k]   = 1'b0;
        void_d[k]       = 1'b0;
        slot_d[k]       = bind_slot_i;
        seq_d[k]        = bind_seq_i;
        frame_tag_d[k]  = bind_frame_tag_i;
        msg_no_d[k]     = bind_msg_no_i;
        gap_d[k]        = bind_gap_i;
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
        if (lane_hit_i[l][k] && lane_done[l]) begin
          arrived_d[k] = 1'b1;
          if (((lane_i[l].absent & features_i[slot_d[k]]) != '0) && !drop_d[k] && !admitted_d[k])
          begin
            drop_d[k]  = 1'b1;
            cause_d[k] = DropTruncated;
          end
        end
      end

      // Void the messages of a bad frame and drop those with rows left
      if (bad_frame && busy_d[k] && !admitted_d[k] && (frame_tag_d[k] == frame_i.frame_tag)) begin
        void_d[k] = 1'b1;
        if (!issue_done_d[k] && !drop_d[k]) begin
          drop_d[k]  = 1'b1;
          cause_d[k] = DropVoid;
        end
      end

      // Drop the work of a faulted tenant, keeping a void that came first
      if (flush_i && busy_d[k] && !admitted_d[k] && !drop_d[k]) begin
        drop_d[k]  = 1'b1;
        cause_d[k] = void_d[k] ? DropVoid : DropFault;
      end

      // Hand the context to scoring, as a record or a token
      if (admit_i && admit_sel_i[k]) begin
        admitted_d[k] = 1'b1;
      end

      // Track rows between grant and merge
      outstanding_d[k] = outstanding_q[k] + inc[k] - dec[k];
      deciding_d[k]    = deciding_q[k] + decide_inc[k] - decide_dec[k];

      // Free the context once its record or token is written downstream
      if (release_i && (release_ctx_i == CtxW'(k))) begin
        busy_d[k]     = 1'b0;
        admitted_d[k] = 1'b0;
        drop_d[k]     = 1'b0;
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

  // Message identity, gap and vectors are qualified by the busy bits, and the cause by the drop bit
  always_ff @(posedge clk_i) begin
    cause_q     <= cause_d;
    seq_q       <= seq_d;
    frame_tag_q <= frame_tag_d;
    msg_no_q    <= msg_no_d;
    gap_q       <= gap_d;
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

    assign take_lane0 = lane_hit_i[0][k];
    assign take_lane1 = lane_hit_i[1][k];
    assign take_queue = loading_q[k];
    assign keep_key = !(take_lane0 || take_lane1 || take_queue);
    assign keep_state = keep_key && !(bind_i && (bind_ctx_i == CtxW'(k)));
    assign complete_d[k] = (features_i[slot_d[k]] & ~vec_d[k].landed) == '0;

    always_comb begin
      vec_d[k].key = ({$bits(vec_d[k].key) {take_lane0}} & lane_i[0].vec.key) |
          ({$bits(vec_d[k].key) {take_lane1}} & lane_i[1].vec.key) |
          ({$bits(vec_d[k].key) {take_queue}} & queue_vec_i.key) |
          ({$bits(vec_d[k].key) {keep_key}} & vec_q[k].key);
      vec_d[k].known = ({$bits(vec_d[k].known) {take_lane0}} & lane_i[0].vec.known) |
          ({$bits(vec_d[k].known) {take_lane1}} & lane_i[1].vec.known) |
          ({$bits(vec_d[k].known) {take_queue}} & queue_vec_i.known) |
          ({$bits(vec_d[k].known) {keep_state}} & vec_q[k].known);
      vec_d[k].landed = ({NumFields{take_lane0}} & lane_i[0].vec.landed)
          | ({NumFields{take_lane1}} & lane_i[1].vec.landed)
          | ({NumFields{take_queue}} & queue_vec_i.landed)
          | ({NumFields{keep_state}} & vec_q[k].landed);
    end
  end

  // Outputs
  assign busy_o       = busy_q;
  assign arrived_o    = arrived_q;
  assign loading_o    = loading_q;
  assign issue_done_o = issue_done_q;
  assign dropped_o    = drop_q;
  assign admitted_o   = admitted_q;
  assign void_o       = void_q;
  assign slot_o       = slot_q;
  assign complete_o   = complete_q;
  assign older_o      = older_q;
  assign cause_o      = cause_q;
  assign seq_o        = seq_q;
  assign frame_tag_o  = frame_tag_q;
  assign msg_no_o     = msg_no_q;
  assign gap_o        = gap_q;
  assign vec_o        = vec_q;

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_merge_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|(dec_mask(
      merged_i, merged_ctx_i
  ) & ~busy_q)) == 1'b0)
  else $error("ud_sched_context %0d: merge for a free context", Tenant);

  a_bind_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_i |-> !busy_q[bind_ctx_i] && (outstanding_q[bind_ctx_i] == '0) && (inc[bind_ctx_i] == '0))
  else $error("ud_sched_context %0d: context %0d bound with rows outstanding", Tenant, bind_ctx_i);

  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> busy_q[release_ctx_i] && admitted_q[release_ctx_i])
  else $error("ud_sched_context %0d: release of context %0d not in scoring", Tenant, release_ctx_i);

  a_drop_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_q & ~busy_q) == '0)
  else $error("ud_sched_context %0d: free context marked dropped", Tenant);

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|outstanding_underflow(
      outstanding_q, inc, dec
  )) == 1'b0)
  else $error("ud_sched_context %0d: more merges than grants", Tenant);

  a_deciding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|outstanding_underflow(
      outstanding_q, '0, deciding_q
  )) == 1'b0)
  else $error("ud_sched_context %0d: more deciding passes than passes in flight", Tenant);

  a_deciding_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|outstanding_underflow(
      deciding_q, decide_inc, decide_dec
  )) == 1'b0)
  else $error("ud_sched_context %0d: more deciding merges than deciding grants", Tenant);

  a_vec_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_sources_exclusive(
      lane_hit_i, loading_q
  ))
  else $error("ud_sched_context %0d: two vectors written into one context", Tenant);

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
