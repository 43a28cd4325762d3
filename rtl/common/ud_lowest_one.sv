// Lowest set bit finder

module ud_lowest_one #(
    parameter int unsigned Width  = 64,
    parameter int unsigned IndexW = $clog2(Width)
) (
    input  logic [ Width-1:0] bits_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  // Build a tree of pairs in which each node keeps the lower half whenever it has a set bit.
  // Every level is an OR and a 2:1 mux, so no magnitude compare or carry chain is involved.
  for (genvar level = 1; level <= IndexW; level++) begin : g_level
    localparam int unsigned Nodes = Width >> level;

    logic [Nodes-1:0]            found;
    logic [Nodes-1:0][level-1:0] index;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (level == 1) begin : g_pair
        assign found[n] = bits_i[2*n] || bits_i[2*n+1];
        assign index[n] = !bits_i[2*n];
      end else begin : g_join
        logic             found_lower;
        logic             found_upper;
        logic [level-2:0] index_lower;
        logic [level-2:0] index_upper;

        assign found_lower = g_level[level-1].found[2*n];
        assign found_upper = g_level[level-1].found[2*n+1];
        assign index_lower = g_level[level-1].index[2*n];
        assign index_upper = g_level[level-1].index[2*n+1];

        assign found[n] = found_lower || found_upper;
        assign index[n] = found_lower ? {1'b0, index_lower} : {1'b1, index_upper};
      end
    end
  end

  assign found_o = g_level[IndexW].found[0];
  assign index_o = g_level[IndexW].index[0];

`ifndef SYNTHESIS
  // Checks
  always_comb begin
    a_found :
    assert final (found_o == (bits_i != '0))
    else $error("ud_lowest_one: found flag disagrees with the input");
    a_lowest :
    assert final (!found_o || (bits_i[index_o] && (bits_i & ((Width'(1) << index_o) - Width'(1))) == '0))
    else $error("ud_lowest_one: index is not the lowest set bit");
  end
`endif

endmodule
