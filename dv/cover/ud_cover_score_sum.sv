// Class-sum cover points

module ud_cover_score_sum
  import ud_pkg::*;
#(
    parameter int unsigned WideW = SumW + 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input ud_frame_t                             frame_i,
    input logic                                  half_valid_q,
    input logic      [ FrameTagW-1:0]            half_tag,
    input logic      [NumClasses-1:0]            sat,
    input logic      [NumClasses-1:0][WideW-1:0] total
);

  logic checks_off;
  logic [NumClasses-1:0] high;
  logic [NumClasses-1:0] low;

  assign checks_off = !rst_ni;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    assign high[c] = sat[c] && !total[c][WideW-1];
    assign low[c]  = sat[c] && total[c][WideW-1];
  end

  cp_saturation_high :
  cover property (@(posedge clk_i) disable iff (checks_off) half_valid_q && (high != '0));

  cp_saturation_low :
  cover property (@(posedge clk_i) disable iff (checks_off) half_valid_q && (low != '0));

  cp_bad_frame_summing :
  cover property (@(posedge clk_i) disable iff (checks_off)
      half_valid_q && frame_i.valid && frame_i.bad && (half_tag == frame_i.frame_tag));

endmodule

bind ud_score_sum ud_cover_score_sum u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .frame_i     (frame_i),
    .half_valid_q(half_valid_q),
    .half_tag    (half_tag_q.frame_tag),
    .sat         (sat),
    .total       (total)
);
