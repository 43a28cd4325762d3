// Left-subtree leaf mask

module ud_cmp_leaf_mask
  import ud_pkg::*;
(
    input  logic [     PosW-1:0] pos_i,
    output logic [NumLeaves-1:0] mask_o
);

  logic [MaxDepth-1:0] at_depth;
  logic [MaxDepth-1:0][NumLeaves-1:0] depth_mask;

  // Find the depth from the leading one
  for (genvar depth = 0; depth < MaxDepth; depth++) begin : g_depth
    assign at_depth[depth] = (pos_i >> depth) == PosW'(1);
  end

  // Keep a slot whose top bits repeat the path below the root and whose next bit is zero
  for (genvar depth = 0; depth < MaxDepth; depth++) begin : g_mask_depth
    for (genvar slot = 0; slot < NumLeaves; slot++) begin : g_slot
      localparam int unsigned Path = slot >> (MaxDepth - depth);
      localparam bit Left = ((slot >> (MaxDepth - 1 - depth)) & 1) == 0;
      if (!Left) begin : g_right
        assign depth_mask[depth][slot] = 1'b0;
      end else if (depth == 0) begin : g_root
        assign depth_mask[depth][slot] = at_depth[depth];
      end else begin : g_inner
        assign depth_mask[depth][slot] = at_depth[depth] && (pos_i[depth-1:0] == Path[depth-1:0]);
      end
    end
  end

  // Merge the depths
  always_comb begin
    mask_o = '0;
    for (int depth = 0; depth < MaxDepth; depth++) begin
      mask_o = mask_o | depth_mask[depth];
    end
  end

endmodule
