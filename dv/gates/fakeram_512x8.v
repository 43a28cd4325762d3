// ASAP7 fakeram_512x8 simulation model

module fakeram_512x8 (
    input            clk,
    input            ce_in,
    input            we_in,
    input      [8:0] addr_in,
    input      [7:0] wd_in,
    output reg [7:0] rd_out
);

  reg [7:0] mem[0:511];

  // Write, or read the old word, and hold the output while disabled
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule
