// Top two of four candidates

module ud_decide_top2
  import ud_pkg::*;
#(
    parameter int unsigned ValW = SumW + 1
) (
    input  logic [3:0][  ValW-1:0] val_i,
    input  logic [3:0][ClassW-1:0] cls_i,
    output logic [1:0]             top_o,
    output logic [1:0]             runner_o
);

  localparam int unsigned NumCands = 4;
  localparam int unsigned CandW = 2;

  logic [NumCands-1:0][NumCands-1:0] beats;
  logic [CandW-1:0] pair0_hi;
  logic [CandW-1:0] pair0_lo;
  logic [CandW-1:0] pair1_hi;
  logic [CandW-1:0] pair1_lo;
  logic [CandW-1:0] second_hi;
  logic [CandW-1:0] best_lo;
  // Only the larger of the lower pair halves and of the last pair matters
  // verilator lint_off UNUSEDSIGNAL
  logic [CandW-1:0] worst_lo;
  logic [CandW-1:0] third;
  // verilator lint_on UNUSEDSIGNAL

  // Compare every pair once, the lower class winning a tie. The network below moves only
  // positions, so every compare it makes is one of these.
  always_comb begin
    beats = '0;
    for (int i = 0; i < NumCands; i++) begin
      for (int k = i + 1; k < NumCands; k++) begin
        beats[i][k] = ($signed(val_i[i]) > $signed(val_i[k])) ||
            ((val_i[i] == val_i[k]) && (cls_i[i] < cls_i[k]));
        beats[k][i] = !beats[i][k];
      end
    end
  end

  // Sort the pairs
  ud_decide_cas #(
      .NumCands(NumCands),
      .CandW   (CandW)
  ) u_pair0 (
      .beats_i(beats),
      .x_i    (2'd0),
      .y_i    (2'd1),
      .hi_o   (pair0_hi),
      .lo_o   (pair0_lo)
  );

  ud_decide_cas #(
      .NumCands(NumCands),
      .CandW   (CandW)
  ) u_pair1 (
      .beats_i(beats),
      .x_i    (2'd2),
      .y_i    (2'd3),
      .hi_o   (pair1_hi),
      .lo_o   (pair1_lo)
  );

  // Merge the highs and the lows
  ud_decide_cas #(
      .NumCands(NumCands),
      .CandW   (CandW)
  ) u_highs (
      .beats_i(beats),
      .x_i    (pair0_hi),
      .y_i    (pair1_hi),
      .hi_o   (top_o),
      .lo_o   (second_hi)
  );

  ud_decide_cas #(
      .NumCands(NumCands),
      .CandW   (CandW)
  ) u_lows (
      .beats_i(beats),
      .x_i    (pair0_lo),
      .y_i    (pair1_lo),
      .hi_o   (best_lo),
      .lo_o   (worst_lo)
  );

  // Pick the runner-up
  ud_decide_cas #(
      .NumCands(NumCands),
      .CandW   (CandW)
  ) u_runner (
      .beats_i(beats),
      .x_i    (second_hi),
      .y_i    (best_lo),
      .hi_o   (runner_o),
      .lo_o   (third)
  );

`ifndef SYNTHESIS
  // Checks
  always_comb begin
    logic top_ok;
    logic runner_ok;
    top_ok = (top_o != runner_o);
    runner_ok = (top_o != runner_o);
    for (int k = 0; k < NumCands; k++) begin
      if ((32'(top_o) != k) && !beats[top_o][k]) begin
        top_ok = 1'b0;
      end
      if ((32'(runner_o) != k) && (32'(top_o) != k) && !beats[runner_o][k]) begin
        runner_ok = 1'b0;
      end
    end
    a_top_beats_all :
    assert final (top_ok)
    else $error("ud_decide_top2: winner loses a compare");
    a_runner_beats_rest :
    assert final (runner_ok)
    else $error("ud_decide_top2: runner-up loses to a third candidate");
  end
`endif

endmodule
