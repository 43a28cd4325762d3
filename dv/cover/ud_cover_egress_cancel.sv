// Cancel cover points

module ud_cover_egress_cancel (
    input logic clk_i,
    input logic rst_ni,
    input logic close_bad_i,
    input logic open_used_q
);

  logic checks_off;

  assign checks_off = !rst_ni;

  // Records already sent when their frame closes bad
  cp_bad_frame_sent :
  cover property (@(posedge clk_i) disable iff (checks_off) close_bad_i && open_used_q);

endmodule

bind ud_egress_cancel ud_cover_egress_cancel u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .close_bad_i(close_bad_i),
    .open_used_q(open_used_q)
);
