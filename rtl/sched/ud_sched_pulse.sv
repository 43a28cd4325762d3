// Event count to counter pulses

module ud_sched_pulse #(
    parameter int unsigned AddW   = 5,
    parameter int unsigned CountW = 6
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [AddW-1:0] add_i,
    output logic            pulse_o
);

  logic [CountW-1:0] count_q;
  logic [  AddW-1:0] add_q;

  // Hand out one event a cycle so that bursts of drops are never lost. The events are registered
  // first to keep the adder off the paths that find them.
  assign pulse_o = count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q   <= '0;
      count_q <= '0;
    end else begin
      add_q   <= add_i;
      count_q <= count_q + CountW'(add_q) - CountW'(pulse_o);
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (33'(count_q) + 33'(add_q)) < (33'(1) << CountW))
  else $error("ud_sched_pulse: event count overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
