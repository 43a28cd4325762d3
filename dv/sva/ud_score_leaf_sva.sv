// Host leaf write progress checks

module ud_score_leaf_sva
  import ud_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       leaf_wr_valid_i,
    input logic       leaf_wr_ready_o,
    input logic [5:0] spacing_q
);

  localparam int unsigned TallyW = 10;
  localparam logic [TallyW-1:0] LostBound = TallyW'(256);
  localparam logic [TallyW-1:0] WriteBound = TallyW'(316);

  logic              lost;
  logic              taken_q;
  logic [TallyW-1:0] pending_q;
  logic [TallyW-1:0] lost_q;

  // Lose a cycle when the spacing allows the write and a read holds its sub-bank
  assign lost = leaf_wr_valid_i && !leaf_wr_ready_o && (spacing_q == '0);

  // Count the cycles a write waits and loses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= 1'b0;
      pending_q <= '0;
      lost_q    <= '0;
    end else begin
      taken_q <= leaf_wr_valid_i && leaf_wr_ready_o;
      if (!leaf_wr_valid_i || leaf_wr_ready_o) begin
        pending_q <= '0;
        lost_q    <= '0;
      end else begin
        if (pending_q != '1) begin
          pending_q <= pending_q + 1'b1;
        end
        if (lost && lost_q != '1) begin
          lost_q <= lost_q + 1'b1;
        end
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_leaf_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_q <= LostBound)
  else $error("ud_score_leaf_sva: host leaf write lost %0d cycles", lost_q);

  a_leaf_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= WriteBound)
  else $error("ud_score_leaf_sva: host leaf write waited %0d cycles", pending_q);

  // The bound counts on the load port leaving a cycle between two leaf writes
  a_leaf_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q |-> !leaf_wr_valid_i)
  else $error("ud_score_leaf_sva: leaf write presented right after the previous one was taken");
  // verilator lint_on SYNCASYNCNET

endmodule

bind ud_score ud_score_leaf_sva u_score_leaf_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .leaf_wr_valid_i(leaf_wr_i.valid),
    .leaf_wr_ready_o(leaf_wr_ready_o),
    .spacing_q      (spacing_q)
);
