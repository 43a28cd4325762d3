// In-order scoring offer of one tenant

module ud_sched_retire
  import ud_pkg::*;
#(
    parameter int unsigned Tenant = 0
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  ud_frame_t                                         frame_i,
    input  logic                                              flush_i,
    input  logic           [NumContexts-1:0]                  busy_i,
    input  logic           [NumContexts-1:0]                  loading_i,
    input  logic           [NumContexts-1:0]                  issue_done_i,
    input  logic           [NumContexts-1:0]                  dropped_i,
    input  logic           [NumContexts-1:0]                  admitted_i,
    input  logic           [NumContexts-1:0]                  void_i,
    input  logic           [NumContexts-1:0]                  slot_i,
    input  logic           [NumContexts-1:0]                  complete_i,
    input  logic           [NumContexts-1:0]                  settled_i,
    input  logic           [NumContexts-1:0]                  decided_i,
    input  logic           [NumContexts-1:0][NumContexts-1:0] older_i,
    input  ud_drop_cause_e                                    cause_i      [NumContexts],
    input  logic           [NumContexts-1:0][       SeqW-1:0] seq_i,
    input  logic           [NumContexts-1:0][  FrameTagW-1:0] frame_tag_i,
    input  logic           [NumContexts-1:0][     MsgNoW-1:0] msg_no_i,
    input  logic           [NumContexts-1:0][     CountW-1:0] gap_i,
    input  logic                                              bind_i,
    input  logic           [            1:0]                  overflow_i,
    input  logic                                              admit_i,
    input  logic                                              out_credit_i,
    output logic                                              score_valid_o,
    output ud_tag_t                                           score_tag_o,
    output logic           [NumContexts-1:0]                  score_sel_o,
    output logic           [     CountW-1:0]                  hold_o,
    output logic                                              credit_full_o
);

  localparam int unsigned CreditW = $clog2(OutDepth + 1);

  logic [NumContexts-1:0] waiting;
  logic [NumContexts-1:0] record_ready;
  logic [NumContexts-1:0] token_ready;
  logic [CtxW-1:0] score_ctx;
  logic score_any;
  logic [CreditW-1:0] credit_q;
  logic [CountW-1:0] hold_q;

  // Offer the oldest unscored context, dropped or not, so that records and tokens keep their order
  assign waiting = busy_i & ~admitted_i;

  ud_sched_oldest u_oldest (
      .set_i  (waiting),
      .older_i(older_i),
      .index_o(score_ctx),
      .valid_o(score_any)
  );

  assign score_sel_o = score_any ? NumContexts'(1) << score_ctx : '0;

  // Score a record only once every field of its model has landed, so that a truncation drop
  // depends on the message and the model alone. A token waits for its passes in flight to merge.
  // The fault flag is an input and is applied last, to keep it off the context reduction.
  assign record_ready = score_sel_o & ~dropped_i & issue_done_i & decided_i & ~loading_i
      & complete_i;
  assign token_ready = score_sel_o & dropped_i & settled_i;
  assign score_valid_o = (credit_q != '0) && ((|token_ready) || ((|record_ready) && !flush_i));

  always_comb begin
    score_tag_o = '0;
    score_tag_o.tenant = TenantW'(Tenant);
    score_tag_o.ctx = score_ctx;
    score_tag_o.slot = slot_i[score_ctx];
    score_tag_o.seq = seq_i[score_ctx];
    score_tag_o.frame_tag = frame_tag_i[score_ctx];
    score_tag_o.msg_no = msg_no_i[score_ctx];
    score_tag_o.void_msg  = void_i[score_ctx]
        || (frame_i.valid && frame_i.bad && (frame_i.frame_tag == frame_tag_i[score_ctx]));
    score_tag_o.token = dropped_i[score_ctx];
    score_tag_o.cause = dropped_i[score_ctx] ? cause_i[score_ctx] : DropNone;
    score_tag_o.gap = gap_i[score_ctx];
  end

  // Output-queue credit, one per record or token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(OutDepth);
    end else begin
      credit_q <= credit_q - CreditW'(admit_i) + CreditW'(out_credit_i);
    end
  end

  assign credit_full_o = credit_q == CreditW'(OutDepth);

  // Hold the overflow drops ahead of the queue head. The queue reports each cycle's drops a
  // cycle late, so the hold register lags by those and the bind takes their registered sum.
  // A bind restarts the hold from the drops of its own cycle, which are younger than its entry.
  assign hold_o = hold_q + CountW'(overflow_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= bind_i ? '0 : hold_o;
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_admit_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> score_valid_o)
  else $error("ud_sched_retire %0d: admission without a request", Tenant);

  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(credit_q) + 32'(out_credit_i) - 32'(admit_i)) <= OutDepth)
  else $error("ud_sched_retire %0d: output credit above the queue depth", Tenant);

  a_age_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting == '0) || score_any)
  else $error("ud_sched_retire %0d: contexts %b have no oldest", Tenant, waiting);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
