// Commit cover points

module ud_cover_regs_commit (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flip,
    input logic       valid_q,
    input logic       active_q,
    input logic [1:0] slot_busy_i
);

  logic checks_off;

  assign checks_off = !rst_ni;

  // The new model takes over while the old one still has messages in flight
  cp_commit_race :
  cover property (@(posedge clk_i) disable iff (checks_off)
      flip && valid_q && slot_busy_i[active_q]);

endmodule

bind ud_regs_commit ud_cover_regs_commit u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flip       (flip),
    .valid_q    (valid_q),
    .active_q   (active_q),
    .slot_busy_i(slot_busy_i)
);
