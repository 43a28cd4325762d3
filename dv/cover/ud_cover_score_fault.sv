// Leaf fault cover points

module ud_cover_score_fault
  import ud_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NumTenants-1:0] arriving,
    input logic [NumTenants-1:0] held_q
);

  logic checks_off;

  assign checks_off = !rst_ni;

  // Leaf faults of two tenants in one cycle
  cp_leaf_fault_pair :
  cover property (@(posedge clk_i) disable iff (checks_off) $countones(arriving) >= 2);

  // A held leaf fault reported a cycle later
  cp_leaf_fault_held :
  cover property (@(posedge clk_i) disable iff (checks_off) held_q != '0);

endmodule

bind ud_score_fault ud_cover_score_fault u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .arriving(arriving),
    .held_q  (held_q)
);
