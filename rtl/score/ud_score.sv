// Leaf fetch and class sums

module ud_score
  import ud_pkg::*;
#(
    parameter type score_req_t = ud_score_req_t,
    parameter type sums_t      = ud_sums_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  score_req_t                      score_req_i    [NumTenants],
    output logic           [NumTenants-1:0] score_ready_o,
    // Only the leaf range of a partition and the outputs, base scores and tree set of a
    // descriptor are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  ud_tenant_cfg_t                  tenant_cfg_i   [NumTenants],
    input  ud_desc_t                        desc_i         [NumTenants][          2],
    // verilator lint_on UNUSEDSIGNAL
    input  ud_frame_t                       frame_i,
    input  ud_tree_wr_t                     tree_wr_i,
    input  ud_leaf_wr_t                     leaf_wr_i,
    output logic                            leaf_wr_ready_o,
    output ud_exit_req_t                    exit_req_o     [  NumBanks][NumSubBanks][LeafReads],
    input  ud_exit_rsp_t                    exit_rsp_i     [  NumBanks][NumSubBanks][LeafReads],
    output sums_t                           sums_o,
    output ud_fault_t                       fault_o
);

  localparam int unsigned TenantJobs = 2;
  localparam int unsigned NumJobs = TenantJobs * NumTenants;
  localparam int unsigned JobW = $clog2(NumJobs);
  localparam int unsigned OwnW = $clog2(TenantJobs);
  localparam int unsigned SubSlots = NumSlots / NumSubBanks;
  localparam int unsigned SubSlotW = $clog2(SubSlots);
  localparam int unsigned PartW = LeafValW + SlotW;
  localparam int unsigned ClaimSpacing = 64;
  localparam int unsigned SpacingW = $clog2(ClaimSpacing);
  // A claim frees the sub-bank two cycles later, so claiming after 254 lost cycles loses 256
  localparam int unsigned ClaimAfter = 254;
  localparam int unsigned WaitW = $clog2(ClaimAfter + 1);

  typedef logic [NumBanks-1:0][NumSubBanks-1:0][SubSlots-1:0] tree_set_t;
  typedef logic [NumBanks-1:0][NumSubBanks-1:0][SubSlotW-1:0] tree_index_t;

  // Scoring slots, called jobs here, numbered by tenant and then by the tenant's own job
  logic         [   NumJobs-1:0]                                              job_valid;
  logic         [   NumJobs-1:0]                                              job_urgent;
  logic         [   NumJobs-1:0]                                              job_fault_q;
  logic         [   NumJobs-1:0]                                              job_done_q;
  ud_tag_t      [   NumJobs-1:0]                                              job_tag_q;
  tree_set_t    [   NumJobs-1:0]                                              job_pending_q;
  logic         [   NumJobs-1:0][      NoutW-1:0]                             job_nout;
  logic         [   NumJobs-1:0][ NumClasses-1:0][       SumW-1:0]            job_base;

  logic         [   NumJobs-1:0]                                              job_fault_d;
  logic         [   NumJobs-1:0]                                              job_done_d;
  tree_set_t    [   NumJobs-1:0]                                              job_pending_d;

  // Admission
  tree_set_t    [NumTenants-1:0]                                              request_trees;
  logic         [NumTenants-1:0]                                              request_token;
  logic         [NumTenants-1:0]                                              request_void;
  logic         [NumTenants-1:0]                                              request_valid;
  logic         [NumTenants-1:0]                                              request_urgent;
  logic         [   NumJobs-1:0]                                              load;
  tree_set_t    [   NumJobs-1:0]                                              job_trees;
  logic         [   NumJobs-1:0][       CtxW-1:0]                             job_ctx;

  // Sub-bank service
  logic         [   NumJobs-1:0][    NumJobs-1:0]                             beats;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][    NumJobs-1:0]            need;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][    NumJobs-1:0]            win;
  logic         [  NumBanks-1:0][NumSubBanks-1:0]                             blocked;
  tree_set_t    [   NumJobs-1:0]                                              job_ends;
  tree_index_t  [   NumJobs-1:0]                                              low_tree;
  tree_index_t  [   NumJobs-1:0]                                              high_tree;
  logic         [   NumJobs-1:0][   NumBanks-1:0][NumSubBanks-1:0]            pair;
  tree_set_t    [   NumJobs-1:0]                                              taken;
  ud_exit_req_t [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            exit_req_d;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][       JobW-1:0]            exit_job_d;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            exit_valid_q;
  ud_exit_req_t [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            exit_req_q;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][       JobW-1:0]            exit_job_q;

  // Trees and leaf fetch
  ud_tree_t     [  NumBanks-1:0][   NumSlots-1:0]                             tree_q;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][    TenantW-1:0]            fetch_tenant;
  ud_tree_t     [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            fetch_tree;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            fetch_counted;
  ud_exit_rsp_t [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            exit_rsp;
  logic         [NumTenants-1:0][  LeafAddrW-1:0]                             leaf_lo;
  logic         [NumTenants-1:0][  LeafAddrW-1:0]                             leaf_hi;
  logic         [  NumBanks-1:0]                                              bank_wr_ready;
  logic         [  NumBanks-1:0][NumSubBanks-1:0]                             busy;
  logic         [  NumBanks-1:0][NumSubBanks-1:0][       JobW-1:0]            busy_job;
  ud_fault_t    [  NumBanks-1:0][NumSubBanks-1:0][  LeafReads-1:0]            bank_fault;
  logic         [  NumBanks-1:0][    NumJobs-1:0][ NumClasses-1:0][PartW-1:0] bank_part;

  // Completion
  logic         [   NumJobs-1:0]                                              in_exit;
  logic         [   NumJobs-1:0]                                              in_answer;
  logic         [   NumJobs-1:0]                                              leaving;
  logic         [      JobW-1:0]                                              finish_job;
  logic         [  NumBanks-1:0][ NumClasses-1:0][      PartW-1:0]            finish_part;
  logic         [     NoutW-1:0]                                              finish_nout;
  logic         [NumClasses-1:0][       SumW-1:0]                             finish_base;

  // Host leaf writes
  logic                                                                       claim;
  logic                                                                       target_any;
  logic                                                                       target_busy_next;
  logic         [  SpacingW-1:0]                                              spacing_q;
  logic         [     WaitW-1:0]                                              wait_q;

  // ---------------------------------------------------------------------------
  // Admission

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      request_valid[t]  = score_req_i[t].valid;
      request_urgent[t] = score_req_i[t].urgent;
      request_token[t]  = score_req_i[t].tag.token;
    end
  end

  // Split the model's trees by sub-bank, slot parity choosing the sub-bank. The tree set comes
  // with the request, to keep the descriptor lookup off the path to the job registers. A token
  // gets no trees, so it reads no leaf and is done in the cycle after its admission.
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int h = 0; h < NumSubBanks; h++) begin
          for (int k = 0; k < SubSlots; k++) begin
            request_trees[t][b][h][k] = score_req_i[t].trees[b][NumSubBanks*k+h]
                && !request_token[t];
          end
        end
      end
    end
  end

  // Void records only, a token keeps its tag as the scheduler sent it
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      request_void[t] = score_req_i[t].tag.void_msg || (!request_token[t] && frame_i.valid
          && frame_i.bad && (frame_i.frame_tag == score_req_i[t].tag.frame_tag));
    end
  end

  // Rank the jobs and pick the one that enters the cross-bank adder
  ud_score_jobs #(
      .TenantJobs(TenantJobs),
      .NumJobs   (NumJobs),
      .JobW      (JobW)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (request_valid),
      .req_urgent_i(request_urgent),
      .done_i      (job_done_q),
      .ready_o     (score_ready_o),
      .load_o      (load),
      .valid_o     (job_valid),
      .urgent_o    (job_urgent),
      .beats_o     (beats),
      .leave_o     (leaving),
      .leave_job_o (finish_job)
  );

  // Merge each job's pending trees with the request it loads, since an idle job has none
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < TenantJobs; s++) begin
        job_trees[t*TenantJobs+s] = job_pending_q[t*TenantJobs+s]
            | (load[t*TenantJobs+s] ? request_trees[t] : '0);
        job_ctx[t*TenantJobs+s] = load[t*TenantJobs+s] ? score_req_i[t].tag.ctx
            : job_tag_q[t*TenantJobs+s].ctx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-bank service, up to two trees of one job per sub-bank and cycle

  // Pick the winner of every sub-bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_pick
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_sub
      always_comb begin
        for (int j = 0; j < NumJobs; j++) begin
          need[b][h][j] = (job_trees[j][b][h] != '0);
        end
        for (int j = 0; j < NumJobs; j++) begin
          win[b][h][j] = need[b][h][j];
          for (int k = 0; k < NumJobs; k++) begin
            if ((k != j) && need[b][h][k] && !beats[j][k]) begin
              win[b][h][j] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Find every job's lowest and highest pending tree of each sub-bank beside the pick
  for (genvar j = 0; j < NumJobs; j++) begin : g_ends
    for (genvar b = 0; b < NumBanks; b++) begin : g_ends_bank
      for (genvar h = 0; h < NumSubBanks; h++) begin : g_ends_sub
        assign job_ends[j][b][h] = lowest_one(job_trees[j][b][h]) | highest_one(job_trees[j][b][h]);
        assign low_tree[j][b][h] = lowest(job_trees[j][b][h]);
        assign high_tree[j][b][h] = highest(job_trees[j][b][h]);
        assign pair[j][b][h] = ((job_trees[j][b][h] & (job_trees[j][b][h] - 1'b1)) != '0);
      end
    end
  end

  // Give the winner's lowest tree to read 0 and its highest to read 1 when they differ
  always_comb begin
    taken = '0;
    exit_req_d = '0;
    exit_job_d = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < NumSubBanks; h++) begin
        for (int j = 0; j < NumJobs; j++) begin
          if (win[b][h][j] && !blocked[b][h]) begin
            taken[j][b][h] = job_ends[j][b][h];
            exit_req_d[b][h][0].valid = 1'b1;
            exit_req_d[b][h][0].slot = exit_req_d[b][h][0].slot | {low_tree[j][b][h], 1'(h)};
            exit_req_d[b][h][1].valid = exit_req_d[b][h][1].valid | pair[j][b][h];
            exit_req_d[b][h][1].slot = exit_req_d[b][h][1].slot | {high_tree[j][b][h], 1'(h)};
            for (int r = 0; r < LeafReads; r++) begin
              exit_req_d[b][h][r].ctx = exit_req_d[b][h][r].ctx | job_ctx[j];
            end
            exit_job_d[b][h] = exit_job_d[b][h] | JobW'(j);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_valid_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int h = 0; h < NumSubBanks; h++) begin
          for (int r = 0; r < LeafReads; r++) begin
            exit_valid_q[b][h][r] <= exit_req_d[b][h][r].valid;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < NumSubBanks; h++) begin
        if (exit_req_d[b][h][0].valid) begin
          exit_job_q[b][h] <= exit_job_d[b][h];
        end
        for (int r = 0; r < LeafReads; r++) begin
          if (exit_req_d[b][h][r].valid) begin
            exit_req_q[b][h][r] <= exit_req_d[b][h][r];
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_exit
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_sub
      for (genvar r = 0; r < LeafReads; r++) begin : g_read
        always_comb begin
          exit_req_o[b][h][r]       = exit_req_q[b][h][r];
          exit_req_o[b][h][r].valid = exit_valid_q[b][h][r];
        end
        assign exit_rsp[b][h][r] = exit_rsp_i[b][h][r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job state

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      in_exit[j] = 1'b0;
      in_answer[j] = 1'b0;
      job_fault_d[j] = job_fault_q[j];
      for (int b = 0; b < NumBanks; b++) begin
        for (int h = 0; h < NumSubBanks; h++) begin
          if ((exit_valid_q[b][h] != '0) && (32'(exit_job_q[b][h]) == j)) begin
            in_exit[j] = 1'b1;
          end
          if (busy[b][h] && (32'(busy_job[b][h]) == j)) begin
            in_answer[j] = 1'b1;
          end
          for (int r = 0; r < LeafReads; r++) begin
            if (bank_fault[b][h][r].valid && (32'(busy_job[b][h]) == j)) begin
              job_fault_d[j] = 1'b1;
            end
          end
        end
      end
    end
  end

  // A job is done one cycle after its last leaf request has been answered, which is the
  // cycle its last leaf is summed.
  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      job_pending_d[j] = job_trees[j] & ~taken[j];
      if (load[j]) begin
        job_done_d[j] = (job_trees[j] == '0);
      end else begin
        job_done_d[j] = job_valid[j] && !leaving[j] && (job_pending_q[j] == '0) && !in_exit[j]
            && !in_answer[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_fault_q   <= '0;
      job_done_q    <= '0;
      job_pending_q <= '0;
    end else begin
      job_done_q    <= job_done_d;
      job_pending_q <= job_pending_d;
      for (int j = 0; j < NumJobs; j++) begin
        job_fault_q[j] <= load[j] ? 1'b0 : job_fault_d[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < TenantJobs; s++) begin
        if (load[t*TenantJobs+s]) begin
          job_tag_q[t*TenantJobs+s]          <= score_req_i[t].tag;
          job_tag_q[t*TenantJobs+s].void_msg <= request_void[t];
        end else if (!job_tag_q[t*TenantJobs+s].token && frame_i.valid && frame_i.bad
            && (frame_i.frame_tag == job_tag_q[t*TenantJobs+s].frame_tag)) begin
          job_tag_q[t*TenantJobs+s].void_msg <= 1'b1;
        end
      end
    end
  end

  // Read the outputs and base scores from the job's descriptor slot, which the registers keep
  // unchanged while the slot has messages in flight
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < TenantJobs; s++) begin
        job_nout[t*TenantJobs+s] = desc_i[t][job_tag_q[t*TenantJobs+s].slot].nout;
        job_base[t*TenantJobs+s] = desc_i[t][job_tag_q[t*TenantJobs+s].slot].base;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cross-bank adder entry

  // Select by AND-OR, because the leaving job is known late
  always_comb begin
    finish_part = '0;
    finish_nout = '0;
    finish_base = '0;
    for (int j = 0; j < NumJobs; j++) begin
      if (leaving[j]) begin
        for (int b = 0; b < NumBanks; b++) begin
          finish_part[b] = finish_part[b] | bank_part[b][j];
        end
        finish_nout = finish_nout | job_nout[j];
        finish_base = finish_base | job_base[j];
      end
    end
  end

  ud_score_sum #(
      .sums_t(sums_t),
      .PartW (PartW)
  ) u_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (|leaving),
      .urgent_i(job_urgent[finish_job]),
      .fault_i (job_fault_q[finish_job]),
      .tag_i   (job_tag_q[finish_job]),
      .nout_i  (finish_nout),
      .base_i  (finish_base),
      .part_i  (finish_part),
      .frame_i (frame_i),
      .sums_o  (sums_o)
  );

  // ---------------------------------------------------------------------------
  // Tree table

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (tree_wr_i.valid && (32'(tree_wr_i.bank) == b) && (32'(tree_wr_i.slot) == s)) begin
          tree_q[b][s] <= tree_wr_i.tree;
        end
      end
    end
  end

  // Look up the requested trees for the leaf address
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < NumSubBanks; h++) begin
        fetch_tenant[b][h] = TenantW'(exit_job_q[b][h] >> OwnW);
        for (int r = 0; r < LeafReads; r++) begin
          fetch_tree[b][h][r] = tree_q[b][exit_req_q[b][h][r].slot];
          fetch_counted[b][h][r] = (NoutW'(fetch_tree[b][h][r].cls) < job_nout[exit_job_q[b][h]]);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      leaf_lo[t] = tenant_cfg_i[t].part.leaf_lo;
      leaf_hi[t] = tenant_cfg_i[t].part.leaf_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    ud_score_bank #(
        .Bank   (b),
        .NumJobs(NumJobs),
        .JobW   (JobW),
        .PartW  (PartW)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .fetch_valid_i  (exit_valid_q[b]),
        .fetch_job_i    (exit_job_q[b]),
        .fetch_tenant_i (fetch_tenant[b]),
        .fetch_tree_i   (fetch_tree[b]),
        .fetch_counted_i(fetch_counted[b]),
        .exit_rsp_i     (exit_rsp[b]),
        .leaf_lo_i      (leaf_lo),
        .leaf_hi_i      (leaf_hi),
        .clear_i        (load),
        .leaf_wr_i      (leaf_wr_i),
        .leaf_wr_ready_o(bank_wr_ready[b]),
        .busy_o         (busy[b]),
        .busy_job_o     (busy_job[b]),
        .fault_o        (bank_fault[b]),
        .part_o         (bank_part[b])
    );
  end

  // Report leaf faults, one tenant a cycle
  ud_score_fault #(
      .NumSources(NumBanks * NumSubBanks * LeafReads)
  ) u_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .fault_i(bank_fault),
      .fault_o(fault_o)
  );

  // ---------------------------------------------------------------------------
  // Host leaf writes

  assign leaf_wr_ready_o = |bank_wr_ready;

  // Hold back the reads that the target sub-bank would serve, so that the write finds its RAM
  // copies idle two cycles later. The claim is taken after the write has lost 254 cycles to
  // reads, at most once in 64 cycles, and only when the RAMs are not already free in the next
  // cycle. It holds the reads whatever tenant wins them, because a bound on the write must not
  // depend on traffic.
  assign target_any = need[leaf_wr_i.bank][leaf_wr_i.sub] != '0;
  assign target_busy_next = (exit_valid_q[leaf_wr_i.bank][leaf_wr_i.sub] != '0);
  assign claim = leaf_wr_i.valid && !leaf_wr_ready_o && (spacing_q == '0)
      && (wait_q == WaitW'(ClaimAfter)) && target_busy_next && target_any;

  always_comb begin
    blocked = '0;
    blocked[leaf_wr_i.bank][leaf_wr_i.sub] = claim;
  end

  // Count down the claim spacing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
    end else if (claim) begin
      spacing_q <= SpacingW'(ClaimSpacing - 1);
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  // Count the cycles the write loses to reads once the spacing allows it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!leaf_wr_i.valid || leaf_wr_ready_o) begin
      wait_q <= '0;
    end else if ((spacing_q == '0) && (wait_q != WaitW'(ClaimAfter))) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lowest and highest set bit of a sub-bank tree set, as index or one-hot
  function automatic logic [SubSlotW-1:0] lowest(logic [SubSlots-1:0] set);
    lowest = '0;
    for (int k = SubSlots - 1; k >= 0; k--) begin
      if (set[k]) begin
        lowest = SubSlotW'(k);
      end
    end
  endfunction

  function automatic logic [SubSlotW-1:0] highest(logic [SubSlots-1:0] set);
    highest = '0;
    for (int k = 0; k < SubSlots; k++) begin
      if (set[k]) begin
        highest = SubSlotW'(k);
      end
    end
  endfunction

  function automatic logic [SubSlots-1:0] lowest_one(logic [SubSlots-1:0] set);
    return set & (~set + 1'b1);
  endfunction

  function automatic logic [SubSlots-1:0] highest_one(logic [SubSlots-1:0] set);
    logic above;
    above = 1'b0;
    for (int k = SubSlots - 1; k >= 0; k--) begin
      highest_one[k] = set[k] && !above;
      above = above || set[k];
    end
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET

  for (genvar t = 0; t < NumTenants; t++) begin : g_check_tenant
    a_request_tenant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        score_req_i[t].valid |-> score_req_i[t].tag.tenant == TenantW'(t))
    else $error("ud_score: request on port %0d carries another tenant", t);

    a_request_trees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        score_req_i[t].valid && !request_token[t]
        |-> score_req_i[t].trees == desc_i[t][score_req_i[t].tag.slot].trees)
    else $error("ud_score: request tree set of tenant %0d differs from its descriptor", t);

    for (genvar s = 0; s < TenantJobs; s++) begin : g_own
      a_job_tenant :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          job_valid[t*TenantJobs+s] |-> job_tag_q[t*TenantJobs+s].tenant == TenantW'(t))
      else $error("ud_score: job %0d of tenant %0d holds another tenant", t * TenantJobs + s, t);

      a_token_done :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          load[t*TenantJobs+s] && request_token[t] |=> job_done_q[t*TenantJobs+s])
      else $error("ud_score: token not done in the cycle after its admission");
    end
  end

  // Check the target's terms against every sub-bank's winner
  logic [NumBanks-1:0][NumSubBanks-1:0] winner_any;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < NumSubBanks; h++) begin
        winner_any[b][h] = (win[b][h] != '0);
      end
    end
  end

  a_claim_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_any == winner_any[leaf_wr_i.bank][leaf_wr_i.sub])
  else $error("ud_score: host write target terms differ from the sub-bank's winner");

  // Check that a claim holds every read of its target
  logic target_read_d;

  always_comb begin
    target_read_d = 1'b0;
    for (int r = 0; r < LeafReads; r++) begin
      target_read_d = target_read_d || exit_req_d[leaf_wr_i.bank][leaf_wr_i.sub][r].valid;
    end
  end

  a_claim_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> !target_read_d)
  else $error("ud_score: host write claim let a leaf read through");

  a_claim_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |=> !claim [* ClaimSpacing - 1])
  else $error("ud_score: two host write claims within %0d cycles", ClaimSpacing);

  a_claim_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> ##2 leaf_wr_ready_o && !busy[$past(
      leaf_wr_i.bank, 2
  )][$past(
      leaf_wr_i.sub, 2
  )])
  else $error("ud_score: claimed sub-bank not free for the write");

  a_claim_after_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_wr_i.valid && !leaf_wr_ready_o && (spacing_q == '0) && (wait_q == WaitW'(ClaimAfter))
      && target_busy_next && target_any |-> claim)
  else
    $error(
        "ud_score: host write waited past %0d lost cycles and a cycle it could take", ClaimAfter
    );

  a_claim_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> wait_q == WaitW'(ClaimAfter))
  else $error("ud_score: host write claimed before losing %0d cycles", ClaimAfter);

  for (genvar j = 0; j < NumJobs; j++) begin : g_check_job
    a_idle_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !job_valid[j] |-> (job_pending_q[j] == '0))
    else $error("ud_score: idle job %0d holds trees", j);

    a_done_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid[j] && job_done_q[j] |-> !in_exit[j] && !in_answer[j]
        && (job_pending_q[j] == '0))
    else $error("ud_score: job %0d done with trees in flight", j);

    a_token_tag_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid[j] && job_tag_q[j].token && !leaving[j] |=> $stable(
        job_tag_q[j]
    ))
    else $error("ud_score: tag of token job %0d changed", j);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_check_bank
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_check_sub
      a_exit_of_valid_job :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (exit_valid_q[b][h] != '0) |-> job_valid[exit_job_q[b][h]])
      else $error("ud_score: exit request of an idle job");

      a_token_no_read :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (exit_valid_q[b][h] != '0) |-> !job_tag_q[exit_job_q[b][h]].token)
      else $error("ud_score: exit request of a token");

      a_second_read_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          exit_valid_q[b][h][1] |-> exit_valid_q[b][h][0]
          && (exit_req_q[b][h][1].slot > exit_req_q[b][h][0].slot)
          && (exit_req_q[b][h][1].ctx == exit_req_q[b][h][0].ctx))
      else $error("ud_score: second leaf read of sub-bank %0d of bank %0d repeats the first", h, b);

      a_one_winner :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win[b][h]))
      else $error("ud_score: two jobs win leaf sub-bank %0d of bank %0d", h, b);
    end
  end
  // The lowest and highest pending trees fill exactly two reads
  if (LeafReads != 2) begin : g_reads_unsupported
    $error("ud_score: %0d leaf reads per sub-bank, the tree pick serves two", LeafReads);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
