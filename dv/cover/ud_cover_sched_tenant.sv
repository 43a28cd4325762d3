// Context cover points

module ud_cover_sched_tenant
  import ud_pkg::*;
#(
    parameter int unsigned CreditW = $clog2(OutDepth + 1)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input ud_frame_t                                  frame_i,
    input logic      [NumContexts-1:0]                busy_q,
    input logic      [NumContexts-1:0]                arrived_q,
    input logic      [NumContexts-1:0]                issue_done_q,
    input logic      [NumContexts-1:0]                drop_q,
    input logic      [NumContexts-1:0]                admitted_q,
    input logic      [NumContexts-1:0]                record_ready,
    input logic      [NumContexts-1:0]                token_ready,
    input logic      [NumContexts-1:0][FrameTagW-1:0] frame_tag_q,
    input logic                                       admit_i,
    input ud_tag_t                                    score_tag_o,
    input logic      [            1:0]                fault_now,
    input logic                                       flush,
    input logic      [    CreditW-1:0]                credit_q
);

  logic checks_off;
  logic [NumContexts-1:0] closing;
  logic held_back;

  assign checks_off = !rst_ni;

  // Find the contexts of a frame closing bad
  for (genvar k = 0; k < NumContexts; k++) begin : g_closing
    assign closing[k] = frame_i.valid && frame_i.bad && busy_q[k] && !admitted_q[k]
        && !drop_q[k] && (frame_tag_q[k] == frame_i.frame_tag);
  end

  // Scoring held by the output queue alone
  assign held_back = ((|token_ready) || ((|record_ready) && !flush)) && (credit_q == '0);

  cp_backpressure :
  cover property (@(posedge clk_i) disable iff (checks_off) held_back);

  // Records of a bad frame still in the scheduler
  cp_bad_frame_arriving :
  cover property (@(posedge clk_i) disable iff (checks_off) (closing & ~arrived_q) != '0);

  cp_bad_frame_issuing :
  cover property (@(posedge clk_i) disable iff (checks_off)
      (closing & arrived_q & ~issue_done_q) != '0);

  cp_bad_frame_waiting :
  cover property (@(posedge clk_i) disable iff (checks_off) (closing & issue_done_q) != '0);

  // Tokens and gaps leaving for scoring, and drops counted at once
  cp_token_truncated :
  cover property (@(posedge clk_i) disable iff (checks_off)
      admit_i && score_tag_o.token && (score_tag_o.cause == DropTruncated));

  cp_token_void :
  cover property (@(posedge clk_i) disable iff (checks_off)
      admit_i && score_tag_o.token && (score_tag_o.cause == DropVoid));

  cp_token_fault :
  cover property (@(posedge clk_i) disable iff (checks_off)
      admit_i && score_tag_o.token && (score_tag_o.cause == DropFault));

  cp_gap :
  cover property (@(posedge clk_i) disable iff (checks_off) admit_i && (score_tag_o.gap != '0));

  cp_fault_at_once :
  cover property (@(posedge clk_i) disable iff (checks_off) fault_now != '0);

endmodule

bind ud_sched_tenant ud_cover_sched_tenant u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .frame_i     (frame_i),
    .busy_q      (busy),
    .arrived_q   (arrived),
    .issue_done_q(issue_done),
    .drop_q      (dropped),
    .admitted_q  (admitted),
    .record_ready(u_retire.record_ready),
    .token_ready (u_retire.token_ready),
    .frame_tag_q (frame_tag),
    .admit_i     (admit_i),
    .score_tag_o (score_tag_o),
    .fault_now   (fault_now),
    .flush       (flush),
    .credit_q    (u_retire.credit_q)
);
