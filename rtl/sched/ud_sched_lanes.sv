// Ingress lane vectors one cycle late

module ud_sched_lanes
  import ud_pkg::*;
(
    input  logic           clk_i,
    // Only the vectors are kept
    // verilator lint_off UNUSEDSIGNAL
    input  ud_msg_t  [1:0] lane_i,
    // verilator lint_on UNUSEDSIGNAL
    output ud_fvec_t [1:0] vec_o
);

  // Every tenant's queue writes its vectors a cycle after the message ends, from this one copy.
  // The copy is read only under the queues' reset write bits, so it is not reset.
  always_ff @(posedge clk_i) begin
    vec_o[0] <= lane_i[0].vec;
    vec_o[1] <= lane_i[1].vec;
  end

endmodule
