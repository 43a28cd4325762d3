// Single-port RAM wrapper

module ud_ram_sp #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 46
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // Behavioural model
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < Depth))
  else $error("ud_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
