// Compare-and-swap cell on candidate positions

module ud_decide_cas #(
    parameter int unsigned NumCands = 4,
    parameter int unsigned CandW    = 2
) (
    input  logic [NumCands-1:0][NumCands-1:0] beats_i,
    input  logic [   CandW-1:0]               x_i,
    input  logic [   CandW-1:0]               y_i,
    output logic [   CandW-1:0]               hi_o,
    output logic [   CandW-1:0]               lo_o
);

  logic swap;

  // Swap when y beats x
  assign swap = !beats_i[x_i][y_i];
  assign hi_o = swap ? y_i : x_i;
  assign lo_o = swap ? x_i : y_i;

`ifndef SYNTHESIS
  // Checks
  a_keeps_pair :
  assert final ({hi_o, lo_o} == {x_i, y_i} || {hi_o, lo_o} == {y_i, x_i})
  else $error("ud_decide_cas: output is not its input pair");
`endif

endmodule
