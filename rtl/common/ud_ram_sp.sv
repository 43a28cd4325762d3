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

  // Take the macros only with UD_RAM_MACROS, because plain -D SYNTHESIS
  // elaboration has no Liberty cells to resolve them.
`ifdef SYNTHESIS
`ifdef UD_RAM_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif
`else
  localparam bit Macros = 1'b0;
`endif

  localparam bit NodeMacro = Macros && (Depth <= 32);
  localparam bit LeafMacro = Macros && !NodeMacro && (Depth <= 512);

`ifdef SYNTHESIS
`ifdef UD_RAM_MACROS
  // Map to ASAP7 fakeram columns
  // Read data in the cycle after a write follows the macro, not the hold of
  // the behavioural model.
  if (NodeMacro) begin : g_node_macro
    localparam int unsigned Columns = (Width + 45) / 46;
    logic [Columns*46-1:0] wdata_pad;
    logic [Columns*46-1:0] rdata_pad;

    assign wdata_pad = (Columns * 46)'(wdata_i);
    assign rdata_o   = rdata_pad[Width-1:0];

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeram_32x46 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(5'(addr_i)),
          .wd_in  (wdata_pad[c*46+:46]),
          .rd_out (rdata_pad[c*46+:46])
      );
    end
  end else if (LeafMacro) begin : g_leaf_macro
    localparam int unsigned Columns = (Width + 7) / 8;
    logic [Columns*8-1:0] wdata_pad;
    logic [Columns*8-1:0] rdata_pad;

    assign wdata_pad = (Columns * 8)'(wdata_i);
    assign rdata_o   = rdata_pad[Width-1:0];

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(9'(addr_i)),
          .wd_in  (wdata_pad[c*8+:8]),
          .rd_out (rdata_pad[c*8+:8])
      );
    end
  end
`endif
`endif

  // Keep the behavioural model in simulation, and as flops past 512 words in
  // synthesis, because no fakeram is deeper with a matching port
  if (!NodeMacro && !LeafMacro) begin : g_model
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
  end

`ifndef SYNTHESIS
  // Checks
  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < Depth))
  else $error("ud_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
