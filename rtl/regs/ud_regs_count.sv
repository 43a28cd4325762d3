// Event counter

module ud_regs_count #(
    parameter int unsigned Width = 32,
    parameter int unsigned StepW = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [StepW-1:0] step_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] step;

  // Widen the step, which may be as wide as the count
  if (StepW < Width) begin : g_widen
    assign step = {(Width - StepW)'(0), step_i};
  end else begin : g_full
    assign step = step_i;
  end

  // Count and wrap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else if (step_i != '0) begin
      count_o <= count_o + step;
    end
  end

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == $past(
      count_o
  ) + $past(
      step
  ) || $past(
      !rst_ni
  ))
  else $error("ud_regs_count: count did not follow its step");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
