// Balanced mux tree

module ud_cmp_mux #(
    parameter int unsigned Ways  = 32,
    parameter int unsigned Width = 37,
    parameter int unsigned SelW  = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic [ Ways-1:0][Width-1:0] data_i,
    input  logic [ SelW-1:0]            sel_i,
    output logic [Width-1:0]            data_o
);

  localparam int unsigned Leaves = 2 ** SelW;

  // Heap of 2:1 muxes, root at 1, leaves at Leaves to 2*Leaves-1
  logic [2*Leaves-1:1][Width-1:0] node;

  // Pad unused ways with zeros
  for (genvar i = 0; i < Leaves; i++) begin : g_leaf
    if (i < Ways) begin : g_used
      assign node[Leaves+i] = data_i[i];
    end else begin : g_pad
      assign node[Leaves+i] = '0;
    end
  end

  // Select by the LSB at the leaves and the MSB at the root
  for (genvar depth = 0; depth < SelW; depth++) begin : g_level
    for (genvar i = 2 ** depth; i < 2 ** (depth + 1); i++) begin : g_node
      assign node[i] = sel_i[SelW-1-depth] ? node[2*i+1] : node[2*i];
    end
  end

  assign data_o = node[1];

endmodule
