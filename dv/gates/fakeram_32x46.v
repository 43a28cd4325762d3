// ASAP7 fakeram_32x46 simulation model

module fakeram_32x46 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 4:0] addr_in,
    input      [45:0] wd_in,
    output reg [45:0] rd_out
);

  reg [45:0] mem[0:31];

  // Write, or read the old word, and hold the output while disabled
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule
