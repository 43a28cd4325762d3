// Lowest set bit finder proof

module ud_formal_lowest_one #(
    parameter int unsigned Width  = 64,
    parameter int unsigned IndexW = $clog2(Width)
) (
    input logic [Width-1:0] bits_i
);

  logic              found;
  logic [IndexW-1:0] index;
  logic [ Width-1:0] below;

  ud_lowest_one #(
      .Width (Width),
      .IndexW(IndexW)
  ) u_dut (
      .bits_i (bits_i),
      .found_o(found),
      .index_o(index)
  );

  // Mask of the bits under the reported index
  assign below = (Width'(1) << index) - Width'(1);

  always_comb begin
    p_found : assert (found == (bits_i != '0));
    p_index_set : assert (!found || bits_i[index]);
    p_none_below : assert (!found || (bits_i & below) == '0);
  end

endmodule
