// Decide cover points

module ud_cover_decide
  import ud_pkg::*;
#(
    parameter int unsigned ValW     = SumW + 1,
    parameter int unsigned NumCands = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input ud_frame_t                           frame_i,
    input logic                                sums_valid,
    input logic      [FrameTagW-1:0]           sums_tag,
    input logic                                first_valid_q,
    input logic      [FrameTagW-1:0]           first_tag,
    input logic      [ NumCands-1:0][ValW-1:0] cand_val_q,
    input logic      [          1:0]           top,
    input logic      [          1:0]           runner
);

  localparam logic [ValW-1:0] Excluded = {1'b1, {(ValW - 1) {1'b0}}};

  logic checks_off;
  logic closing_bad;

  assign checks_off  = !rst_ni;
  assign closing_bad = frame_i.valid && frame_i.bad;

  // Two classes sharing the top score
  cp_tie :
  cover property (@(posedge clk_i) disable iff (checks_off)
      first_valid_q && (cand_val_q[top] == cand_val_q[runner]) && (cand_val_q[runner] != Excluded));

  // Records of a bad frame between the sums and the record
  cp_bad_frame_sums :
  cover property (@(posedge clk_i) disable iff (checks_off)
      closing_bad && sums_valid && (sums_tag == frame_i.frame_tag));

  cp_bad_frame_deciding :
  cover property (@(posedge clk_i) disable iff (checks_off)
      closing_bad && first_valid_q && (first_tag == frame_i.frame_tag));

endmodule

bind ud_decide ud_cover_decide u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_i      (frame_i),
    .sums_valid   (sums_i.valid),
    .sums_tag     (sums_i.tag.frame_tag),
    .first_valid_q(first_valid_q),
    .first_tag    (first_tag_q.frame_tag),
    .cand_val_q   (cand_val_q),
    .top          (top),
    .runner       (runner)
);
