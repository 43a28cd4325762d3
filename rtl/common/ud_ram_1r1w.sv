// Two-port RAM wrapper, one read and one write port

module ud_ram_1r1w #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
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

  localparam bit Macro = Macros && (Depth <= 32);

`ifdef SYNTHESIS
`ifdef UD_RAM_MACROS
  // Map to ASAP7 fakeregfile columns
  // A read of the address written in the same cycle follows the macro model.
  if (Macro) begin : g_macro
    localparam int unsigned Columns = (Width + 45) / 46;
    logic [Columns*46-1:0] wdata_pad;
    logic [Columns*46-1:0] rdata_pad;

    assign wdata_pad = (Columns * 46)'(wdata_i);
    assign rdata_o   = rdata_pad[Width-1:0];

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (5'(raddr_i)),
          .rdata_out(rdata_pad[c*46+:46]),
          .wen_in   (we_i),
          .waddr_in (5'(waddr_i)),
          .wdata_in (wdata_pad[c*46+:46]),
          .wmask_in ('1)
      );
    end
  end
`endif
`endif

  // Keep the behavioural model in simulation, and as flops past 32 words in
  // synthesis, because the deeper fakeregfiles would waste more area than they save
  if (!Macro) begin : g_model
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the address written in the same cycle returns the old word.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
  else $error("ud_ram_1r1w: write address %0d out of range", waddr_i);

  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
  else $error("ud_ram_1r1w: read address %0d out of range", raddr_i);
`endif

endmodule
