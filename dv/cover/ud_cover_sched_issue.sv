// Issuing-context cover points

module ud_cover_sched_issue (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       next_valid,
    input logic [1:0] valid_next,
    input logic [1:0] port_busy,
    input logic       target
);

  logic checks_off;

  assign checks_off = !rst_ni;

  // A free port waits for its last grant to read the vector
  cp_port_switch :
  cover property (@(posedge clk_i) disable iff (checks_off)
      next_valid && !valid_next[target] && port_busy[target]);

endmodule

bind ud_sched_issue ud_cover_sched_issue u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .next_valid(next_valid),
    .valid_next(valid_next),
    .port_busy (port_busy),
    .target    (target)
);
