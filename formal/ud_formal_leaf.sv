// Host leaf write bound, token passage and adder order proof

module ud_formal_leaf
  import ud_pkg::*;
#(
    parameter int unsigned LostBound  = 256,
    parameter int unsigned Spacing    = 63,
    parameter int unsigned NewSpacing = Spacing - 3,
    parameter int unsigned WriteBound = NewSpacing + LostBound
) (
    input logic                                                            clk_i,
    input ud_score_req_t  [NumTenants-1:0]                                 score_req_i,
    input ud_tenant_cfg_t [NumTenants-1:0]                                 tenant_cfg_i,
    input ud_desc_t       [NumTenants-1:0][            1:0]                desc_i,
    input ud_frame_t                                                       frame_i,
    input ud_tree_wr_t                                                     tree_wr_i,
    input ud_leaf_wr_t                                                     leaf_wr_i,
    input ud_exit_rsp_t   [  NumBanks-1:0][NumSubBanks-1:0][LeafReads-1:0] exit_rsp_i
);

  localparam int unsigned TallyW = 10;
  localparam logic [7:0] ClaimAfter = 8'd254;
  localparam int unsigned SpacingW = 6;
  localparam int unsigned NumJobs = 2 * NumTenants;

  logic                            rst_n;
  logic                            started_q = 1'b0;
  ud_score_req_t                   score_req        [NumTenants];
  ud_tenant_cfg_t                  tenant_cfg       [NumTenants];
  ud_desc_t                        desc             [NumTenants] [          2];
  ud_exit_rsp_t                    exit_rsp         [  NumBanks] [NumSubBanks] [LeafReads];
  logic           [NumTenants-1:0] score_ready;
  logic                            leaf_wr_ready;
  ud_sums_t                        sums;
  ud_dec_t                         decision;
  ud_fault_t                       fault;

  // Host write waits
  logic                            pending;
  logic                            lost;
  logic                            claim_q;
  logic                            claimed_q;
  logic                            taken_q;
  logic           [    TallyW-1:0] pending_q;
  logic           [    TallyW-1:0] lost_q;
  ud_leaf_wr_t                     leaf_wr_q;
  logic                            target_busy;
  logic           [  SpacingW-1:0] spacing;

  // Tokens
  logic           [   NumJobs-1:0] token_load_q;
  logic           [   NumJobs-1:0] token_kept_q;
  ud_tag_t        [   NumJobs-1:0] job_tag_q;
  logic           [           3:0] token_leaving_q;
  ud_tag_t        [           3:0] leaving_tag_q;

  // Adder order
  logic           [NumTenants-1:0] elder_q;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    assign score_req[t] = score_req_i[t];
    assign tenant_cfg[t] = tenant_cfg_i[t];
    assign desc[t][0] = desc_i[t][0];
    assign desc[t][1] = desc_i[t][1];
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_sub
      for (genvar r = 0; r < LeafReads; r++) begin : g_read
        assign exit_rsp[b][h][r] = exit_rsp_i[b][h][r];
      end
    end
  end

  // Admissions, tokens, urgency, frames and leaf answers are all left free
  ud_score u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .score_req_i    (score_req),
      .score_ready_o  (score_ready),
      .tenant_cfg_i   (tenant_cfg),
      .desc_i         (desc),
      .frame_i        (frame_i),
      .tree_wr_i      (tree_wr_i),
      .leaf_wr_i      (leaf_wr_i),
      .leaf_wr_ready_o(leaf_wr_ready),
      .exit_req_o     (),
      .exit_rsp_i     (exit_rsp),
      .sums_o         (sums),
      .fault_o        (fault)
  );

  ud_decide u_decide (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .sums_i (sums),
      .desc_i (desc),
      .frame_i(frame_i),
      .dec_o  (decision)
  );

  // Lose a cycle when the spacing allows the write and a read holds its sub-bank
  assign pending = leaf_wr_i.valid;
  assign spacing = u_dut.spacing_q;
  assign lost = pending && !leaf_wr_ready && (spacing == '0);
  assign target_busy = (u_dut.exit_valid_q[leaf_wr_i.bank][leaf_wr_i.sub] != '0);

  // Count the cycles a host write waits, and those it loses
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      claim_q   <= 1'b0;
      claimed_q <= 1'b0;
      taken_q   <= 1'b0;
      pending_q <= '0;
      lost_q    <= '0;
    end else begin
      claim_q <= u_dut.claim;
      taken_q <= pending && leaf_wr_ready;
      if (!pending || leaf_wr_ready) begin
        claimed_q <= 1'b0;
        pending_q <= '0;
        lost_q    <= '0;
      end else begin
        claimed_q <= claimed_q || u_dut.claim;
        pending_q <= pending_q + 1'b1;
        if (lost) begin
          lost_q <= lost_q + 1'b1;
        end
      end
    end
    leaf_wr_q <= leaf_wr_i;
  end

  always_comb begin
    if (rst_n) begin
      // Hold a write request until it is taken
      assume (!(started_q && pending_q != '0) || leaf_wr_i == leaf_wr_q);

      // Leave one cycle between writes, as the load port does
      assume (!taken_q || !pending);

      // Lose at most 256 cycles to reads, and take a write within 316 cycles of its request
      p_lost : assert (lost_q <= TallyW'(LostBound));
      p_write_bound : assert (pending_q <= TallyW'(WriteBound));

      // Claim only after losing 254 cycles
      p_claim_late : assert (!claim_q || lost_q == TallyW'(ClaimAfter) + TallyW'(1));

      // Inductive strengthening: the wait counter follows the lost cycles, a write that starts
      // finds at most 60 cycles of spacing, and each step of the claim leaves the sub-bank free
      p_idle : assert (pending_q != '0 || (lost_q == '0 && !claimed_q));
      p_lost_within : assert (pending_q >= lost_q);
      p_lost_late : assert (lost_q == '0 || spacing == '0 || claimed_q);
      p_wait :
      assert ((lost_q <= TallyW'(ClaimAfter) && TallyW'(u_dut.wait_q) == lost_q)
          || (lost_q > TallyW'(ClaimAfter) && u_dut.wait_q == ClaimAfter));
      p_spacing :
      assert (claimed_q || pending_q == '0
          || pending_q - lost_q + TallyW'(spacing) <= TallyW'(NewSpacing));
      p_start : assert (!pending || pending_q != '0 || spacing <= SpacingW'(NewSpacing));
      p_claim_first :
      assert (spacing != SpacingW'(Spacing) || (claim_q && claimed_q && pending_q != '0
          && !leaf_wr_ready && !target_busy));
      p_claim_second :
      assert (spacing != SpacingW'(Spacing - 1) || (claimed_q && pending_q != '0 && leaf_wr_ready));
      p_claim_third : assert (spacing != SpacingW'(Spacing - 2) || taken_q);
      p_claimed :
      assert (!claimed_q || (spacing >= SpacingW'(Spacing - 1)
          && lost_q == TallyW'(ClaimAfter) + TallyW'(1)
          && pending_q - lost_q <= TallyW'(NewSpacing) + TallyW'(1)));
      p_unclaimed_last :
      assert (claimed_q || lost_q != TallyW'(ClaimAfter) + TallyW'(1) || !pending
          || leaf_wr_ready || !target_busy);
      p_unclaimed_end : assert (lost_q != TallyW'(LostBound) || !pending || leaf_wr_ready);
    end
  end

  // Tokens read no leaf, are done in the cycle after their admission and reach the record
  // register with their tag as admitted
  // Follow each token job's tag, and each tag that enters the cross-bank adder
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      token_load_q    <= '0;
      token_kept_q    <= '0;
      token_leaving_q <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        for (int s = 0; s < 2; s++) begin
          token_load_q[2*t+s] <= u_dut.load[2*t+s] && score_req_i[t].tag.token;
        end
      end
      for (int j = 0; j < NumJobs; j++) begin
        token_kept_q[j] <= u_dut.job_valid[j] && u_dut.job_tag_q[j].token && !u_dut.leaving[j];
      end
      token_leaving_q <= {
        token_leaving_q[2:0], (|u_dut.leaving) && u_dut.job_tag_q[u_dut.finish_job].token
      };
    end
    job_tag_q     <= u_dut.job_tag_q;
    leaving_tag_q <= {leaving_tag_q[2:0], u_dut.job_tag_q[u_dut.finish_job]};
  end

  always_comb begin
    if (rst_n) begin
      p_token_done : assert ((token_load_q & ~u_dut.job_done_q) == '0);
      p_token_summed : assert (!token_leaving_q[1] || (sums.valid && sums.tag == leaving_tag_q[1]));
      p_token_decided :
      assert (!token_leaving_q[3] || (decision.valid && decision.tag == leaving_tag_q[3]
          && !decision.rec.fire && !decision.fault));
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_token_bank
    for (genvar h = 0; h < NumSubBanks; h++) begin : g_sub
      always_comb begin
        if (rst_n) begin
          p_token_no_read :
          assert (u_dut.exit_valid_q[b][h] == '0 || (u_dut.job_valid[u_dut.exit_job_q[b][h]]
              && !u_dut.job_tag_q[u_dut.exit_job_q[b][h]].token));
        end
      end
    end
  end

  // Inductive strengthening: a token or an idle job has no trees, and a job in flight is never
  // done
  for (genvar j = 0; j < NumJobs; j++) begin : g_token_job
    always_comb begin
      if (rst_n) begin
        p_token_kept : assert (!token_kept_q[j] || u_dut.job_tag_q[j] == job_tag_q[j]);
        p_token_empty :
        assert (!u_dut.job_valid[j] || !u_dut.job_tag_q[j].token || u_dut.job_pending_q[j] == '0);
        p_idle_empty : assert (u_dut.job_valid[j] || u_dut.job_pending_q[j] == '0);
        p_done_drained :
        assert (!u_dut.job_valid[j] || !u_dut.job_done_q[j]
            || (!u_dut.in_exit[j] && u_dut.job_pending_q[j] == '0));
      end
    end
  end

  // Follow each tenant's elder job apart from the unit's age matrix
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      elder_q <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        for (int s = 0; s < 2; s++) begin
          if (u_dut.load[2*t+s]) begin
            elder_q[t] <= !1'(s);
          end
        end
      end
    end
  end

  // Admit a tenant only into its own idle job, and let one job a cycle enter the adder, every
  // tenant's in admission order, whenever one is ready
  for (genvar t = 0; t < NumTenants; t++) begin : g_order_tenant
    always_comb begin
      if (rst_n) begin
        p_ready_idle : assert (!score_ready[t] || !(&u_dut.job_valid[2*t+:2]));
        p_load_own :
        assert ((u_dut.load[2*t+:2] != '0) == (score_req_i[t].valid && score_ready[t]));
        p_leave_elder :
        assert (!(&u_dut.job_valid[2*t+:2]) || ((!u_dut.leaving[2*t] || !elder_q[t])
            && (!u_dut.leaving[2*t+1] || elder_q[t])));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      p_one_leaving : assert ((u_dut.leaving & (u_dut.leaving - 1'b1)) == '0);
      p_leave_ready : assert (u_dut.u_jobs.finish_ready == '0 || u_dut.leaving != '0);
    end
  end

  // Inductive strengthening: the age matrix orders every two busy jobs, the same way as the elder
  // of a tenant, and without a cycle
  for (genvar i = 0; i < NumJobs; i++) begin : g_age_first
    for (genvar k = 0; k < NumJobs; k++) begin : g_age_second
      if (i != k) begin : g_other
        always_comb begin
          if (rst_n) begin
            p_age_order :
            assert (!u_dut.job_valid[i] || !u_dut.job_valid[k]
                || (u_dut.u_jobs.older_q[i][k] != u_dut.u_jobs.older_q[k][i]));
          end
        end
        for (genvar m = 0; m < NumJobs; m++) begin : g_age_third
          if ((m != i) && (m != k)) begin : g_other
            always_comb begin
              if (rst_n) begin
                p_age_chain :
                assert (!u_dut.job_valid[i] || !u_dut.job_valid[k] || !u_dut.job_valid[m]
                    || !u_dut.u_jobs.older_q[i][k] || !u_dut.u_jobs.older_q[k][m]
                    || u_dut.u_jobs.older_q[i][m]);
              end
            end
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_age_tenant
    always_comb begin
      if (rst_n) begin
        p_age_elder :
        assert (!(&u_dut.job_valid[2*t+:2]) || (u_dut.u_jobs.older_q[2*t][2*t+1] == !elder_q[t]));
      end
    end
  end

endmodule
