// Scheduler row table

module ud_sched_rowtab
  import ud_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Only the feature mask and the lane valid bits are kept here
    // verilator lint_off UNUSEDSIGNAL
    input  ud_row_wr_t                                            row_wr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  row_wr_ready_i,
    output logic       [NumBanks-1:0][NumRows-1:0][NumFields-1:0] mask_o,
    output logic       [NumBanks-1:0][NumRows-1:0][      LaneW:0] lanes_o
);

  logic           write;
  logic [LaneW:0] write_lanes;

  assign write = row_wr_i.valid && row_wr_ready_i;

  // Count the valid lanes of the written row
  always_comb begin
    write_lanes = '0;
    for (int l = 0; l < NumLanes; l++) begin
      write_lanes = write_lanes + (LaneW + 1)'(row_wr_i.nodes[l].valid);
    end
  end

  // Keep one table per bank so that no array needs a RAM macro. Every tenant reads every bank in
  // the same cycle, so the table cannot sit in a RAM. Like the node rows it is not reset.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumRows-1:0][NumFields-1:0] mask_q;
    logic [NumRows-1:0][      LaneW:0] lanes_q;

    always_ff @(posedge clk_i) begin
      if (write && (32'(row_wr_i.bank) == b)) begin
        mask_q[row_wr_i.row]  <= row_wr_i.feature_mask;
        lanes_q[row_wr_i.row] <= write_lanes;
      end
    end

    assign mask_o[b]  = mask_q;
    assign lanes_o[b] = lanes_q;
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_write_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> (32'(row_wr_i.bank) < NumBanks))
  else $error("ud_sched_rowtab: row write to bank %0d", row_wr_i.bank);

  a_write_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write && (write_lanes == '0) |-> (row_wr_i.feature_mask == '0))
  else $error("ud_sched_rowtab: empty row with a feature mask");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
