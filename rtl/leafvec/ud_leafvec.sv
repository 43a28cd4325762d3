// Leaf vectors

module ud_leafvec
  import ud_pkg::*;
#(
    parameter type merge_t = ud_merge_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  ud_alloc_t    alloc_i   [NumTenants],
    // Tenant, prefix and resolved are for the scheduler
    // verilator lint_off UNUSEDSIGNAL
    input  merge_t       merge_i   [  NumBanks],
    // verilator lint_on UNUSEDSIGNAL
    input  ud_exit_req_t exit_req_i[  NumBanks][NumSubBanks][LeafReads],
    output ud_exit_rsp_t exit_rsp_o[  NumBanks][NumSubBanks][LeafReads]
);

  logic [NumLeaves-1:0] vec_q    [NumBanks][NumSlots][NumContexts];
  logic                 alloc_hit[NumBanks][NumSlots][NumContexts];
  logic                 merge_hit[NumBanks][NumSlots][NumContexts];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
        logic [NumLeaves-1:0] clear;

        // Match allocations of this context
        always_comb begin
          alloc_hit[b][s][c] = 1'b0;
          for (int t = 0; t < NumTenants; t++) begin
            if (alloc_i[t].valid && (32'(alloc_i[t].ctx) == c) && alloc_i[t].trees[b][s]) begin
              alloc_hit[b][s][c] = 1'b1;
            end
          end
        end

        // Gather the row's masks for this tree
        always_comb begin
          merge_hit[b][s][c] = 1'b0;
          clear = '0;
          for (int k = 0; k < RowTrees; k++) begin
            if (merge_i[b].valid && !merge_i[b].fault && merge_i[b].tree_valid[k]
                && (32'(merge_i[b].ctx) == c) && (32'(merge_i[b].tree_slot[k]) == s)) begin
              merge_hit[b][s][c] = 1'b1;
              clear = clear | merge_i[b].clear[k];
            end
          end
        end

        // Set on allocation, clear on merge
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            vec_q[b][s][c] <= '1;
          end else if (alloc_hit[b][s][c]) begin
            vec_q[b][s][c] <= '1;
          end else if (merge_hit[b][s][c]) begin
            vec_q[b][s][c] <= vec_q[b][s][c] & ~clear;
          end
        end
      end
    end

    // Find the exit leaf of each read
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_exit
      for (genvar r = 0; r < LeafReads; r++) begin : g_read
        logic [    SlotW-1:0] exit_slot;
        logic [NumLeaves-1:0] exit_vec;
        logic                 exit_found;
        logic [    LeafW-1:0] exit_leaf;

        // Sub-bank h only serves trees of slot parity h, so the mux covers half the slots.
        assign exit_slot = {exit_req_i[b][h][r].slot[SlotW-1:1], 1'(h)};
        assign exit_vec  = vec_q[b][exit_slot][exit_req_i[b][h][r].ctx];

        ud_lowest_one #(
            .Width(NumLeaves)
        ) u_lowest (
            .bits_i (exit_vec),
            .found_o(exit_found),
            .index_o(exit_leaf)
        );

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            exit_rsp_o[b][h][r] <= '0;
          end else begin
            exit_rsp_o[b][h][r].valid <= exit_req_i[b][h][r].valid;
            if (exit_req_i[b][h][r].valid) begin
              exit_rsp_o[b][h][r].leaf <= exit_leaf;
            end
          end
        end

`ifndef SYNTHESIS
        // Lint counts the reset in disable iff as a synchronous use of it.
        // verilator lint_off SYNCASYNCNET
        a_exit_found :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            exit_req_i[b][h][r].valid |-> exit_found)
        else $error("ud_leafvec: bank %0d exit request on an empty vector", b);
        // verilator lint_on SYNCASYNCNET
`endif
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  logic vec_empty;
  logic collision;
  logic last_slot_cleared;

  always_comb begin
    vec_empty = 1'b0;
    collision = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int c = 0; c < NumContexts; c++) begin
          vec_empty = vec_empty || (vec_q[b][s][c] == '0);
          collision = collision || (alloc_hit[b][s][c] && merge_hit[b][s][c]);
        end
      end
    end
  end

  always_comb begin
    last_slot_cleared = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < RowTrees; k++) begin
        last_slot_cleared = last_slot_cleared
            || (merge_i[b].valid && merge_i[b].tree_valid[k] && merge_i[b].clear[k][NumLeaves-1]);
      end
    end
  end

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_vec_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vec_empty)
  else $error("ud_leafvec: a leaf vector is empty");

  a_alloc_merge_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !collision)
  else $error("ud_leafvec: allocation and merge hit one vector in the same cycle");

  for (genvar b = 0; b < NumBanks; b++) begin : g_check_bank
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_check_sub
      for (genvar r = 0; r < LeafReads; r++) begin : g_check_read
        a_exit_parity :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            exit_req_i[b][h][r].valid |-> (32'(exit_req_i[b][h][r].slot[0]) == h))
        else
          $error(
              "ud_leafvec: exit request of bank %0d sub-bank %0d has the wrong slot parity", b, h
          );
      end
    end
  end

  a_last_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !last_slot_cleared)
  else $error("ud_leafvec: merge clears leaf slot 63");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
