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
    input logic      [NumContexts-1:0]                loading_q,
    input logic      [NumContexts-1:0]                complete_q,
    input logic      [NumContexts-1:0]                decided,
    input logic      [NumContexts-1:0]                score_sel,
    input logic      [NumContexts-1:0][FrameTagW-1:0] frame_tag_q,
    input logic                                       admit_i,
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
  assign held_back = (|(score_sel & issue_done_q & decided & ~loading_q & complete_q))
      && (credit_q == '0) && !flush;

  cp_backpressure :
  cover property (@(posedge clk_i) disable iff (checks_off) held_back);

  // Records of a bad frame still in the scheduler
  cp_bad_frame_arriving :
  cover property (@(posedge clk_i) disable iff (checks_off) (closing & ~arrived_q) != '0);

  cp_bad_frame_issuing :
  cover property (@(posedge clk_i) disable iff (checks_off)
      (closing & arrived_q & ~issue_done_q) != '0);

  cp_bad_frame_waiting :
  cover property (@(posedge clk_i) disable iff (checks_off)
      (closing & issue_done_q & ~(admit_i ? score_sel : '0)) != '0);

endmodule

bind ud_sched_tenant ud_cover_sched_tenant u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .frame_i     (frame_i),
    .busy_q      (busy_q),
    .arrived_q   (arrived_q),
    .issue_done_q(issue_done_q),
    .drop_q      (drop_q),
    .admitted_q  (admitted_q),
    .loading_q   (loading_q),
    .complete_q  (complete_q),
    .decided     (decided),
    .score_sel   (score_sel),
    .frame_tag_q (frame_tag_q),
    .admit_i     (admit_i),
    .flush       (flush),
    .credit_q    (credit_q)
);
