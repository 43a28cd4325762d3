// Ingress lane contract for the scheduler proofs

module ud_formal_lanes
  import ud_pkg::*;
#(
    parameter int unsigned Window = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  ud_msg_t [       1:0]           lane_i,
    output logic    [       1:0]           start_o,
    output logic    [       1:0]           done_o,
    output logic    [       1:0][SeqW-1:0] done_age_o,
    output logic    [  SeqW-1:0]           next_seq_o,
    output logic    [  SeqW-1:0]           next_seq_d_o,
    output logic    [Window-1:0]           open_o,
    output logic    [Window-1:0]           open_started_o
);

  logic [Window-1:0] open_d;

  // Number the starts in order and track the open messages, newest in bit 0
  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign start_o[l] = lane_i[l].valid && lane_i[l].start;
    assign done_o[l] = lane_i[l].valid && lane_i[l].done;
    assign done_age_o[l] = next_seq_d_o - SeqW'(1) - lane_i[l].seq;
  end

  assign next_seq_d_o = next_seq_o + SeqW'(start_o[0]) + SeqW'(start_o[1]);

  always_comb begin
    open_started_o = open_o << (32'(start_o[0]) + 32'(start_o[1]));
    if (start_o[0] && start_o[1]) begin
      open_started_o[1:0] = 2'b11;
    end else if (start_o[0] || start_o[1]) begin
      open_started_o[0] = 1'b1;
    end
    open_d = open_started_o;
    for (int l = 0; l < 2; l++) begin
      if (done_o[l] && done_age_o[l] < SeqW'(Window)) begin
        open_d[done_age_o[l][1:0]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_seq_o <= '0;
      open_o     <= '0;
    end else begin
      next_seq_o <= next_seq_d_o;
      open_o     <= open_d;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Parser contract: at most two open messages, each ended once
      assume (open_d[Window-1:2] == '0);
      for (int l = 0; l < 2; l++) begin
        assume (!start_o[l] || lane_i[l].seq == next_seq_o + SeqW'(l == 1 && start_o[0]));
        assume (!done_o[l] || (done_age_o[l] < SeqW'(Window)
            && open_started_o[done_age_o[l][1:0]]));
      end
      assume (!(done_o[0] && done_o[1]) || lane_i[0].seq != lane_i[1].seq);

      // Each lane carries its own message, so a lane never ends the other lane's start
      assume (!(start_o[0] && done_o[1]) || lane_i[0].seq != lane_i[1].seq);
      assume (!(start_o[1] && done_o[0]) || lane_i[0].seq != lane_i[1].seq);
    end
  end

endmodule
