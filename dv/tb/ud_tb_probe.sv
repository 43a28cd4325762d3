// Inter-unit net probe

module ud_tb_probe
  import ud_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input ud_grant_t                      grant        [NumBanks],
    input ud_merge_t                      merge        [NumBanks],
    input logic          [  NumBanks-1:0] host_claim,
    input logic          [NumTenants-1:0] queued,
    input logic          [NumTenants-1:0] backlogged,
    input ud_exit_req_t                   exit_req     [NumBanks][NumSubBanks][LeafReads],
    input ud_score_req_t                  score_req    [NumTenants],
    input logic          [NumTenants-1:0] score_ready,
    input ud_sums_t                       sums,
    input ud_row_wr_t                     row_wr,
    input logic                           row_wr_ready,
    input ud_leaf_wr_t                    leaf_wr,
    input logic                           leaf_wr_ready
);

  // Count edges from time zero, as the testbench does
  longint unsigned edges = 0;

  always @(posedge clk) begin
    ud_tb_probe_pkg::ud_probe_t sample;

    // Count prefix passes and their settled merges
    if (rst_n) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (grant[b].valid && grant[b].prefix) ud_tb_probe_pkg::prefix_grants++;
        if (grant[b].valid && !grant[b].prefix) ud_tb_probe_pkg::full_grants++;
        if (merge[b].valid && merge[b].prefix && merge[b].resolved)
          ud_tb_probe_pkg::prefix_resolved++;
      end
    end

    // Take the values that stood in this cycle
    if (ud_tb_probe_pkg::recording && rst_n) begin
      sample.cycle = edges;
      for (int b = 0; b < NumBanks; b++) begin
        sample.grant_valid[b]  = grant[b].valid;
        sample.grant_prefix[b] = grant[b].prefix;
        sample.grant_tenant[b] = grant[b].tenant;
        for (int h = 0; h < NumSubBanks; h++) begin
          for (int r = 0; r < LeafReads; r++) begin
            sample.exit_valid[b][h][r] = exit_req[b][h][r].valid;
            sample.exit_slot[b][h][r]  = exit_req[b][h][r].slot;
            sample.exit_ctx[b][h][r]   = exit_req[b][h][r].ctx;
          end
        end
      end
      sample.host_claim    = host_claim;
      sample.queued        = queued;
      sample.backlogged    = backlogged;
      for (int t = 0; t < NumTenants; t++) begin
        sample.admit[t]        = score_req[t].valid && score_ready[t];
        sample.admit_urgent[t] = score_req[t].urgent;
        sample.admit_ctx[t]    = score_req[t].tag.ctx;
        sample.admit_trees[t]  = score_req[t].trees;
      end
      sample.sums_valid    = sums.valid;
      sample.sums_tenant   = sums.tag.tenant;
      sample.sums_ctx      = sums.tag.ctx;
      sample.row_wr_valid  = row_wr.valid;
      sample.row_wr_ready  = row_wr_ready;
      sample.row_wr_bank   = row_wr.bank;
      sample.leaf_wr_valid = leaf_wr.valid;
      sample.leaf_wr_ready = leaf_wr_ready;
      sample.leaf_wr_bank  = leaf_wr.bank;
      sample.leaf_wr_sub   = leaf_wr.sub;
      ud_tb_probe_pkg::samples.push_back(sample);
    end
    edges <= edges + 1;
  end

endmodule

// Leave the probe out of the gate-level smoke test, whose netlist has no inter-unit nets
`ifndef UD_GATES
bind ud_top ud_tb_probe u_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .grant        (grant),
    .merge        (merge),
    .host_claim   (host_claim),
    .queued       (queued),
    .backlogged   (backlogged),
    .exit_req     (exit_req),
    .score_req    (score_req),
    .score_ready  (score_ready),
    .sums         (sums),
    .row_wr       (row_wr),
    .row_wr_ready (row_wr_ready),
    .leaf_wr      (leaf_wr),
    .leaf_wr_ready(leaf_wr_ready)
);
`endif
