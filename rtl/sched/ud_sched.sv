// Context and bank scheduler

module ud_sched
  import ud_pkg::*;
#(
    parameter type ing_t       = ud_ing_t,
    parameter type grant_t     = ud_grant_t,
    parameter type merge_t     = ud_merge_t,
    parameter type score_req_t = ud_score_req_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ing_t                                 ing_i,
    // Partitions and egress settings belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input  ud_tenant_cfg_t                       tenant_cfg_i  [NumTenants],
    // verilator lint_on UNUSEDSIGNAL
    input  ud_desc_t                             desc_i        [NumTenants][2],
    input  ud_wheel_bank_t                       wheel_i       [  NumBanks],
    input  ud_row_wr_t                           row_wr_i,
    input  logic                                 row_wr_ready_i,
    input  logic           [  NumBanks-1:0]      host_claim_i,
    output grant_t                               grant_o       [  NumBanks],
    output ud_fvec_t                             opvec_o       [NumTenants][2],
    input  merge_t                               merge_i       [  NumBanks],
    output ud_alloc_t                            alloc_o       [NumTenants],
    output score_req_t                           score_req_o   [NumTenants],
    input  logic           [NumTenants-1:0]      score_ready_i,
    // A dropped record frees its context like a written one
    // verilator lint_off UNUSEDSIGNAL
    input  ud_release_t                          release_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NumTenants-1:0]      out_credit_i,
    output logic           [NumTenants-1:0]      backlogged_o,
    output logic           [NumTenants-1:0]      queued_o,
    output logic           [NumTenants-1:0][1:0] slot_busy_o,
    output ud_fault_t                            fault_o,
    output ud_sched_evt_t                        evt_o         [NumTenants]
);

  localparam int unsigned RowEvtW = $bits(evt_o[0].row);
  localparam int unsigned CompareEvtW = $bits(evt_o[0].compares);
  localparam int unsigned WheelW = $clog2(WheelSlots);

  // A grant decided in cycle n is registered in n+1, compared in n+2 and merged in n+3, so its
  // context can be offered to scoring from n+4
  localparam int unsigned OfferDelay = 4;

  // Grant in the compare or merge stage of a bank
  typedef struct packed {
    logic               valid;
    logic [TenantW-1:0] tenant;
    logic [CtxW-1:0]    ctx;
    logic [RowW-1:0]    row;
    logic               prefix;
  } pass_t;

  // Row table and late lane vectors
  logic [NumBanks-1:0][NumRows-1:0][NumFields-1:0] row_mask;
  ud_fvec_t [1:0] lane_vec;
  logic [NumBanks-1:0][NumRows-1:0][LaneW:0] row_lanes;

  // Tenant to bank
  logic [NumTenants-1:0][NumBanks-1:0] ready;
  logic [NumTenants-1:0][NumBanks-1:0] prefix_ready;
  logic [NumTenants-1:0][NumBanks-1:0][RowW-1:0] head_row;
  logic [NumTenants-1:0][NumBanks-1:0][CtxW-1:0] issue_ctx;
  logic [NumTenants-1:0][NumBanks-1:0] issue_port;
  logic [NumTenants-1:0][NumBanks-1:0] issue_slot;
  logic [NumTenants-1:0][WeightW-1:0] weight;

  // Bank to tenant
  logic [NumBanks-1:0] bank_grant;
  logic [NumBanks-1:0][TenantW-1:0] bank_tenant;
  logic [NumBanks-1:0] bank_prefix;
  logic [NumTenants-1:0] queued;
  logic [NumBanks-1:0][NumTenants-1:0] bank_has_slot;
  logic [NumTenants-1:0] reserved;
  logic [NumTenants-1:0][1:0] fit;
  logic [NumTenants-1:0] urgent;
  logic [NumTenants-1:0] offer;
  // Every bank's wheel stands at the same slot, so bank 0's position serves all of them
  // verilator lint_off UNUSEDSIGNAL
  logic [NumBanks-1:0][WheelW-1:0] wheel_pos;
  // verilator lint_on UNUSEDSIGNAL
  logic wheel_hold;
  logic [NumTenants-1:0][NumBanks-1:0] granted;
  logic [NumTenants-1:0][NumBanks-1:0] granted_prefix;
  logic [NumTenants-1:0][NumBanks-1:0] issued;
  logic [NumTenants-1:0][NumBanks-1:0] merged;
  logic [NumBanks-1:0][CtxW-1:0] issued_ctx;
  logic [NumBanks-1:0] issued_port;
  logic [NumBanks-1:0][CtxW-1:0] merged_ctx;
  grant_t grant_q[NumBanks];

  // Prefix passes and the full passes behind them
  pass_t [NumBanks-1:0] compare_q;
  pass_t [NumBanks-1:0] merge_q;
  pass_t [NumBanks-1:0] merged_q;
  logic [NumBanks-1:0] compare_counts_q;
  logic [NumBanks-1:0] merge_counts_q;
  logic [NumBanks-1:0] merged_resolved_q;
  logic [NumBanks-1:0] behind_compare_q;
  logic [NumBanks-1:0] behind_merge_q;
  logic [NumBanks-1:0] behind_merged_q;
  logic [NumBanks-1:0] issue_counts;
  logic [NumBanks-1:0] merge_counts;
  logic [NumBanks-1:0] merge_resolved;

  // Admission, faults and counters
  logic [NumTenants-1:0] score_valid;
  ud_tag_t score_tag[NumTenants];
  logic [NumTenants-1:0] score_token;
  logic [NumTenants-1:0] score_slot;
  logic [NumTenants-1:0][CtxW-1:0] score_ctx;
  logic [NumTenants-1:0] admit;
  logic [NumTenants-1:0] tenant_fault;
  logic [NumTenants-1:0][15:0] tenant_fault_addr;
  logic [NumTenants-1:0] fault_ack;
  logic [NumTenants-1:0] subscribed;
  logic [NumTenants-1:0] drop_fault;
  logic [NumTenants-1:0][RowEvtW-1:0] row_count_q, row_count_d;
  logic [NumTenants-1:0][CompareEvtW-1:0] compare_count_q, compare_count_d;

  ud_sched_rowtab u_rowtab (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .row_wr_i      (row_wr_i),
      .row_wr_ready_i(row_wr_ready_i),
      .mask_o        (row_mask),
      .lanes_o       (row_lanes)
  );

  ud_sched_lanes u_lanes (
      .clk_i (clk_i),
      .lane_i(ing_i.lane),
      .vec_o (lane_vec)
  );

  // Decode grants in flight and merges per tenant
  for (genvar b = 0; b < NumBanks; b++) begin : g_decode
    assign issued_ctx[b]  = grant_q[b].ctx;
    assign issued_port[b] = grant_q[b].port;
    assign merged_ctx[b]  = merge_i[b].ctx;
    for (genvar t = 0; t < NumTenants; t++) begin : g_bank_tenant
      assign granted[t][b] = bank_grant[b] && !bank_prefix[b] && (bank_tenant[b] == TenantW'(t));
      assign granted_prefix[t][b] = bank_grant[b] && bank_prefix[b]
          && (bank_tenant[b] == TenantW'(t));
      assign issued[t][b] = grant_q[b].valid && (grant_q[b].tenant == TenantW'(t));
      assign merged[t][b] = merge_i[b].valid && (merge_i[b].tenant == TenantW'(t));
    end
  end

  // Tenants
  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    assign weight[t] = tenant_cfg_i[t].weight;

    ud_sched_tenant #(
        .Tenant(t)
    ) u_tenant (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lane_i          (ing_i.lane),
        .lane_vec_i      (lane_vec),
        .frame_i         (ing_i.frame),
        .enable_i        (tenant_cfg_i[t].enable),
        .faulted_i       (tenant_cfg_i[t].faulted),
        .reserved_i      (reserved[t]),
        .model_valid_i   (tenant_cfg_i[t].model_valid),
        .model_slot_i    (tenant_cfg_i[t].model_slot),
        .desc_i          (desc_i[t]),
        .table_i         (row_mask),
        .table_write_i   (row_wr_i.valid && row_wr_ready_i),
        .granted_i       (granted[t]),
        .granted_prefix_i(granted_prefix[t]),
        .issued_i        (issued[t]),
        .issued_counts_i (issue_counts),
        .issued_ctx_i    (issued_ctx),
        .issued_port_i   (issued_port),
        .merged_i        (merged[t]),
        .merged_counts_i (merge_counts),
        .resolved_i      (merge_resolved),
        .merged_ctx_i    (merged_ctx),
        .admit_i         (admit[t]),
        .release_i       (release_i.valid && (release_i.tenant == TenantW'(t))),
        .release_ctx_i   (release_i.ctx),
        .out_credit_i    (out_credit_i[t]),
        .fault_ack_i     (fault_ack[t]),
        .ready_o         (ready[t]),
        .prefix_ready_o  (prefix_ready[t]),
        .head_row_o      (head_row[t]),
        .issue_ctx_o     (issue_ctx[t]),
        .issue_port_o    (issue_port[t]),
        .issue_slot_o    (issue_slot[t]),
        .opvec_o         (opvec_o[t]),
        .alloc_o         (alloc_o[t]),
        .score_valid_o   (score_valid[t]),
        .score_tag_o     (score_tag[t]),
        .backlogged_o    (backlogged_o[t]),
        .queued_o        (queued[t]),
        .slot_busy_o     (slot_busy_o[t]),
        .subscribed_o    (subscribed[t]),
        .drop_fault_o    (drop_fault[t]),
        .fault_o         (tenant_fault[t]),
        .fault_addr_o    (tenant_fault_addr[t])
    );
  end

  assign queued_o   = queued;

  // Bank arbiters and grant registers
  assign wheel_hold = host_claim_i != '0;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumTenants-1:0] bank_ready;
    logic [NumTenants-1:0] bank_prefix_ready;
    logic [TenantW-1:0] winner;

    for (genvar t = 0; t < NumTenants; t++) begin : g_ready
      assign bank_ready[t] = ready[t][b];
      assign bank_prefix_ready[t] = prefix_ready[t][b];
    end

    // A host claim takes the bank for one cycle and holds every wheel
    ud_sched_bank u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wheel_i       (wheel_i[b]),
        .ready_i       (bank_ready),
        .prefix_ready_i(bank_prefix_ready),
        .backlogged_i  (backlogged_o),
        .weight_i      (weight),
        .hold_i        (host_claim_i[b]),
        .wheel_hold_i  (wheel_hold),
        .grant_o       (bank_grant[b]),
        .grant_tenant_o(bank_tenant[b]),
        .grant_prefix_o(bank_prefix[b]),
        .wheel_pos_o   (wheel_pos[b]),
        .has_slot_o    (bank_has_slot[b])
    );

    assign winner = bank_tenant[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grant_q[b] <= '0;
      end else begin
        grant_q[b]        <= '0;
        grant_q[b].valid  <= bank_grant[b];
        grant_q[b].tenant <= winner;
        grant_q[b].ctx    <= issue_ctx[winner][b];
        grant_q[b].port   <= issue_port[winner][b];
        grant_q[b].slot   <= issue_slot[winner][b];
        grant_q[b].row    <= head_row[winner][b];
        grant_q[b].prefix <= bank_prefix[b];
      end
    end

    assign grant_o[b] = grant_q[b];
  end

  // Decide which passes count toward completion. A full pass granted while a prefix pass of its
  // row is in flight counts only if that prefix pass comes back unresolved, in which case the
  // prefix pass stops counting. The row compares are made in the grant cycle, against the stages
  // the passes will be in one cycle later, and registered, because the count gates scoring in the
  // cycle the pass is presented.
  for (genvar b = 0; b < NumBanks; b++) begin : g_passes
    pass_t                  issue_pass;
    logic  [NumTenants-1:0] match_issue;
    logic  [NumTenants-1:0] match_compare;
    logic  [NumTenants-1:0] match_merge;
    logic                   full_grant;
    logic                   merge_open;
    logic                   take_issue;
    logic                   take_compare;

    assign issue_pass = '{
            valid: grant_q[b].valid,
            tenant: grant_q[b].tenant,
            ctx: grant_q[b].ctx,
            row: grant_q[b].row,
            prefix: grant_q[b].prefix
        };

    // Match every tenant's head row to the prefix passes in flight, beside the arbiter
    for (genvar t = 0; t < NumTenants; t++) begin : g_match
      assign match_issue[t] = ahead_of(issue_pass, TenantW'(t), issue_ctx[t][b], head_row[t][b]);
      assign match_compare[t] = ahead_of(
          compare_q[b], TenantW'(t), issue_ctx[t][b], head_row[t][b]
      );
      assign match_merge[t] = ahead_of(merge_q[b], TenantW'(t), issue_ctx[t][b], head_row[t][b]);
    end

    assign full_grant = bank_grant[b] && !bank_prefix[b];
    assign issue_counts[b] = behind_merged_q[b] ? !merged_resolved_q[b]
                                                : !(behind_compare_q[b] || behind_merge_q[b]);

    // Hand the count of an unresolved prefix pass to the full pass behind it
    assign merge_open = merge_q[b].prefix && !merge_i[b].resolved;
    assign take_issue = merge_open && behind_merge_q[b];
    assign take_compare = merge_open && shadows(merge_q[b], compare_q[b]);
    assign merge_counts[b] = merge_counts_q[b] && !(take_issue || take_compare);
    assign merge_resolved[b] = merge_q[b].valid && merge_q[b].prefix && merge_i[b].resolved;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        compare_q[b]         <= '0;
        merge_q[b]           <= '0;
        merged_q[b]          <= '0;
        compare_counts_q[b]  <= 1'b0;
        merge_counts_q[b]    <= 1'b0;
        merged_resolved_q[b] <= 1'b0;
        behind_compare_q[b]  <= 1'b0;
        behind_merge_q[b]    <= 1'b0;
        behind_merged_q[b]   <= 1'b0;
      end else begin
        compare_q[b]         <= issue_pass;
        merge_q[b]           <= compare_q[b];
        merged_q[b]          <= merge_q[b];
        compare_counts_q[b]  <= issue_counts[b] || take_issue;
        merge_counts_q[b]    <= compare_counts_q[b] || take_compare;
        merged_resolved_q[b] <= merge_i[b].resolved;
        behind_compare_q[b]  <= full_grant && match_issue[bank_tenant[b]];
        behind_merge_q[b]    <= full_grant && match_compare[bank_tenant[b]];
        behind_merged_q[b]   <= full_grant && match_merge[bank_tenant[b]];
      end
    end
  end

  // Find the tenants that own a wheel slot in some bank
  always_comb begin
    reserved = '0;
    for (int b = 0; b < NumBanks; b++) begin
      reserved |= bank_has_slot[b];
    end
  end

  // Check which models fit their tenants' wheel slots
  ud_sched_fit u_fit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .wheel_i(wheel_i),
      .desc_i (desc_i),
      .fit_o  (fit)
  );

  // Offer every tenant's oldest finished context to scoring, an urgent one only in cycles aligned
  // for its tenant. An urgent tenant owns the same slots in every bank, so bank 0's wheel serves.
  // A free slot is aligned for the owner of the nearest owned slot before it, so a record whose
  // last row went there is not held for its tenant's next own slot.
  for (genvar t = 0; t < NumTenants; t++) begin : g_tag
    assign score_token[t] = score_tag[t].token;
    assign score_slot[t]  = score_tag[t].slot;
    assign score_ctx[t]   = score_tag[t].ctx;
  end

  ud_sched_urgency #(
      .Delay(OfferDelay)
  ) u_urgency (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wheel_i         (wheel_i[0]),
      .wheel_pos_i     (wheel_pos[0]),
      .reserved_i      (reserved),
      .fit_i           (fit),
      .queued_i        (queued),
      .valid_i         (score_valid),
      .token_i         (score_token),
      .slot_i          (score_slot),
      .ctx_i           (score_ctx),
      .ready_i         (score_ready_i),
      .release_i       (release_i.valid),
      .release_tenant_i(release_i.tenant),
      .release_ctx_i   (release_i.ctx),
      .urgent_o        (urgent),
      .offer_o         (offer),
      .admit_o         (admit)
  );

  for (genvar t = 0; t < NumTenants; t++) begin : g_score
    always_comb begin
      score_req_o[t]        = '0;
      score_req_o[t].valid  = offer[t];
      score_req_o[t].urgent = urgent[t];
      score_req_o[t].tag    = score_tag[t];
      score_req_o[t].trees  = desc_i[t][score_tag[t].slot].trees;
    end
  end

  // Report one row fault a cycle, lowest tenant first
  always_comb begin
    fault_o   = '0;
    fault_ack = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (tenant_fault[t]) begin
        fault_o.valid  = 1'b1;
        fault_o.tenant = TenantW'(t);
        fault_o.cause  = FaultFeature;
        fault_o.addr   = tenant_fault_addr[t];
        fault_ack      = NumTenants'(1) << t;
      end
    end
  end

  // Count rows and compares of every grant being presented, prefix passes included
  always_comb begin
    row_count_d     = '0;
    compare_count_d = '0;
    for (int t = 0; t < NumTenants; t++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (issued[t][b]) begin
          row_count_d[t]     = row_count_d[t] + RowEvtW'(1);
          compare_count_d[t] = compare_count_d[t] + CompareEvtW'(row_lanes[b][grant_q[b].row]);
        end
      end
    end
  end

  function automatic logic ahead_of(pass_t ahead, logic [TenantW-1:0] tenant, logic [CtxW-1:0] ctx,
                                    logic [RowW-1:0] row);
    return ahead.valid && ahead.prefix && (ahead.tenant == tenant) && (ahead.ctx == ctx)
        && (ahead.row == row);
  endfunction

  function automatic logic shadows(pass_t ahead, pass_t behind);
    return behind.valid && !behind.prefix && ahead_of(ahead, behind.tenant, behind.ctx, behind.row);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_count_q     <= '0;
      compare_count_q <= '0;
    end else begin
      row_count_q     <= row_count_d;
      compare_count_q <= compare_count_d;
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_evt
    always_comb begin
      evt_o[t]            = '0;
      evt_o[t].subscribed = subscribed[t];
      evt_o[t].drop_fault = drop_fault[t];
      evt_o[t].row        = row_count_q[t];
      evt_o[t].compares   = compare_count_q[t];
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    a_claim_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) host_claim_i[b] |-> !bank_grant[b])
    else $error("ud_sched: grant on bank %0d in a claimed cycle", b);

    a_grant_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_grant[b] |-> (bank_prefix[b] ? prefix_ready[bank_tenant[b]][b]
                                          : ready[bank_tenant[b]][b]))
    else $error("ud_sched: bank %0d granted a tenant without a ready row", b);

    a_shadow_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) behind_compare_q[b] == shadows(
        compare_q[b], g_passes[b].issue_pass
    ) && behind_merge_q[b] == shadows(
        merge_q[b], g_passes[b].issue_pass
    ) && behind_merged_q[b] == shadows(
        merged_q[b], g_passes[b].issue_pass
    ))
    else $error("ud_sched: registered prefix shadow on bank %0d differs from the stages", b);

    a_merge_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        merge_i[b].valid == merge_q[b].valid && (!merge_q[b].valid
        || (merge_i[b].tenant == merge_q[b].tenant && merge_i[b].ctx == merge_q[b].ctx
        && merge_i[b].prefix == merge_q[b].prefix)))
    else $error("ud_sched: merge on bank %0d out of step with its grant", b);
  end

  // Check that a granted row compares fields that were there when it was granted
  grant_t operand_q[NumBanks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBanks; b++) begin
        operand_q[b] <= '0;
      end
    end else begin
      operand_q <= grant_q;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_check_operand
    a_operand_landed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) operand_q[b].valid |-> operand_covers(
        row_mask[b][operand_q[b].row],
        opvec_o[operand_q[b].tenant][operand_q[b].port].landed,
        opvec_o[operand_q[b].tenant][operand_q[b].port].known,
        operand_q[b].prefix
    ))
    else $error("ud_sched: row on bank %0d compares a field that has not arrived", b);
  end

  function automatic logic operand_covers(logic [NumFields-1:0] mask, logic [NumFields-1:0] landed,
                                          logic [NumFields-1:0][KnownW-1:0] known, logic prefix);
    logic [NumFields-1:0] have;
    for (int f = 0; f < NumFields; f++) begin
      have[f] = landed[f] || (prefix && (known[f] != '0));
    end
    return (mask & ~have) == '0;
  endfunction

  for (genvar b = 1; b < NumBanks; b++) begin : g_check_phase
    a_wheels_in_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_bank[b].u_bank.wheel_pos_q == g_bank[0].u_bank.wheel_pos_q)
    else $error("ud_sched: wheel of bank %0d out of step with bank 0", b);
  end

  // Follow each pass's aligned-slot flag from the grant decision to its merge
  logic [NumTenants-1:0] decided_owner;
  logic [NumBanks-1:0] aligned_grant;
  logic [NumBanks-1:0] aligned_issue_q;
  logic [NumBanks-1:0] aligned_compare_q;
  logic [NumBanks-1:0] aligned_merge_q;
  logic [NumTenants-1:0][NumContexts-1:0] finish_q;
  logic [NumTenants-1:0][NumContexts-1:0] finish_aligned_q;
  logic [2:0] wheel_steady_q;
  ud_wheel_bank_t wheel_q[NumBanks];

  // Take the nearest owner before bank 0's slot from the urgency unit's plain walk
  assign decided_owner = u_urgency.nearest;

  for (genvar b = 0; b < NumBanks; b++) begin : g_check_own
    assign aligned_grant[b] = bank_grant[b] && decided_owner[bank_tenant[b]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_issue_q   <= '0;
      aligned_compare_q <= '0;
      aligned_merge_q   <= '0;
      finish_q          <= '0;
      finish_aligned_q  <= '0;
      wheel_steady_q    <= '0;
      for (int b = 0; b < NumBanks; b++) begin
        wheel_q[b] <= '0;
      end
    end else begin
      aligned_issue_q   <= aligned_grant;
      wheel_q           <= wheel_i;
      aligned_compare_q <= aligned_issue_q;
      aligned_merge_q   <= aligned_compare_q;

      // Mark the contexts with a counted merge, and those whose counted merges all went in
      // aligned slots
      finish_q          <= '0;
      finish_aligned_q  <= '1;
      for (int b = 0; b < NumBanks; b++) begin
        if (merge_i[b].valid && merge_counts[b]) begin
          finish_q[merge_i[b].tenant][merge_i[b].ctx] <= 1'b1;
          if (!aligned_merge_q[b]) begin
            finish_aligned_q[merge_i[b].tenant][merge_i[b].ctx] <= 1'b0;
          end
        end
      end

      // Count the cycles since the wheels last changed, up to seven
      if (wheels_moved(wheel_i, wheel_q)) begin
        wheel_steady_q <= '0;
      end else if (wheel_steady_q != '1) begin
        wheel_steady_q <= wheel_steady_q + 1'b1;
      end
    end
  end

  function automatic logic wheels_moved(ud_wheel_bank_t current[NumBanks],
                                        ud_wheel_bank_t previous[NumBanks]);
    for (int b = 0; b < NumBanks; b++) begin
      if (current[b] != previous[b]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  for (genvar t = 0; t < NumTenants; t++) begin : g_check_urgent
    a_urgent_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        score_req_o[t].valid && score_req_o[t].urgent |-> u_urgency.nearest_q[OfferDelay-1][t])
    else $error("ud_sched: urgent request of tenant %0d outside its aligned cycles", t);

    // A record whose last counted passes went in slots aligned for its tenant, owned or free, is
    // offered as soon as it is ready. Fit lags the wheels by two cycles, so the check waits for
    // steady wheels.
    a_aligned_finish_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        score_valid[t] && urgent[t] && finish_q[t][score_tag[t].ctx]
        && finish_aligned_q[t][score_tag[t].ctx] && (wheel_steady_q == '1) |-> score_req_o[t].valid)
    else
      $error(
          "ud_sched: tenant %0d context %0d finished in its aligned slots and held",
          t,
          score_tag[t].ctx
      );
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_check_score
    a_score_tenant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        score_req_o[t].valid |-> score_req_o[t].tag.tenant == TenantW'(t))
    else $error("ud_sched: score request %0d carries tenant %0d", t, score_req_o[t].tag.tenant);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
