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
    output score_req_t                           score_req_o,
    input  logic                                 score_ready_i,
    // A dropped record frees its context like a written one
    // verilator lint_off UNUSEDSIGNAL
    input  ud_release_t                          release_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NumTenants-1:0]      out_credit_i,
    output logic           [NumTenants-1:0]      backlogged_o,
    output logic           [NumTenants-1:0][1:0] slot_busy_o,
    output ud_fault_t                            fault_o,
    output ud_sched_evt_t                        evt_o         [NumTenants]
);

  localparam int unsigned RowEvtW = $bits(evt_o[0].row);
  localparam int unsigned CompareEvtW = $bits(evt_o[0].compares);

  // Row table and late lane vectors
  logic [NumBanks-1:0][NumRows-1:0][NumFields-1:0] row_mask;
  ud_fvec_t [1:0] lane_vec;
  logic [NumBanks-1:0][NumRows-1:0][LaneW:0] row_lanes;

  // Tenant to bank
  logic [NumTenants-1:0][NumBanks-1:0] ready;
  logic [NumTenants-1:0][NumBanks-1:0][RowW-1:0] head_row;
  logic [NumTenants-1:0][NumBanks-1:0][CtxW-1:0] issue_ctx;
  logic [NumTenants-1:0][NumBanks-1:0] issue_port;
  logic [NumTenants-1:0][NumBanks-1:0] issue_slot;
  logic [NumTenants-1:0][WeightW-1:0] weight;

  // Bank to tenant
  logic [NumBanks-1:0] bank_grant;
  logic [NumBanks-1:0][TenantW-1:0] bank_tenant;
  logic [NumBanks-1:0] bank_prefix;
  logic [NumTenants-1:0][NumBanks-1:0] granted;
  logic [NumTenants-1:0][NumBanks-1:0] issued;
  logic [NumTenants-1:0][NumBanks-1:0] merged;
  logic [NumBanks-1:0][CtxW-1:0] issued_ctx;
  logic [NumBanks-1:0] issued_port;
  logic [NumBanks-1:0][CtxW-1:0] merged_ctx;
  grant_t grant_q[NumBanks];

  // Admission, faults and counters
  logic [NumTenants-1:0] score_valid;
  ud_tag_t score_tag[NumTenants];
  logic [NumTenants-1:0] admit;
  logic [NumTenants-1:0] tenant_fault;
  logic [NumTenants-1:0][15:0] tenant_fault_addr;
  logic [NumTenants-1:0] fault_ack;
  logic [NumTenants-1:0] subscribed;
  logic [NumTenants-1:0] drop_overflow;
  logic [NumTenants-1:0] drop_truncated;
  logic [NumTenants-1:0] drop_fault;
  logic [NumTenants-1:0] drop_void;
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
      assign granted[t][b] = bank_grant[b] && (bank_tenant[b] == TenantW'(t));
      assign issued[t][b]  = grant_q[b].valid && (grant_q[b].tenant == TenantW'(t));
      assign merged[t][b]  = merge_i[b].valid && (merge_i[b].tenant == TenantW'(t));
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
        .model_valid_i   (tenant_cfg_i[t].model_valid),
        .model_slot_i    (tenant_cfg_i[t].model_slot),
        .desc_i          (desc_i[t]),
        .table_i         (row_mask),
        .table_write_i   (row_wr_i.valid && row_wr_ready_i),
        .granted_i       (granted[t]),
        .issued_i        (issued[t]),
        .issued_ctx_i    (issued_ctx),
        .issued_port_i   (issued_port),
        .merged_i        (merged[t]),
        .merged_ctx_i    (merged_ctx),
        .admit_i         (admit[t]),
        .release_i       (release_i.valid && (release_i.tenant == TenantW'(t))),
        .release_ctx_i   (release_i.ctx),
        .out_credit_i    (out_credit_i[t]),
        .fault_ack_i     (fault_ack[t]),
        .ready_o         (ready[t]),
        .head_row_o      (head_row[t]),
        .issue_ctx_o     (issue_ctx[t]),
        .issue_port_o    (issue_port[t]),
        .issue_slot_o    (issue_slot[t]),
        .opvec_o         (opvec_o[t]),
        .alloc_o         (alloc_o[t]),
        .score_valid_o   (score_valid[t]),
        .score_tag_o     (score_tag[t]),
        .backlogged_o    (backlogged_o[t]),
        .slot_busy_o     (slot_busy_o[t]),
        .subscribed_o    (subscribed[t]),
        .drop_overflow_o (drop_overflow[t]),
        .drop_truncated_o(drop_truncated[t]),
        .drop_fault_o    (drop_fault[t]),
        .drop_void_o     (drop_void[t]),
        .fault_o         (tenant_fault[t]),
        .fault_addr_o    (tenant_fault_addr[t])
    );
  end

  // Bank arbiters and grant registers
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumTenants-1:0] bank_ready;
    logic [TenantW-1:0] winner;

    for (genvar t = 0; t < NumTenants; t++) begin : g_ready
      assign bank_ready[t] = ready[t][b];
    end

    // A host claim in the previous cycle keeps this cycle free of grants
    ud_sched_bank u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wheel_i       (wheel_i[b]),
        .ready_i       (bank_ready),
        .prefix_ready_i('0),
        .backlogged_i  (backlogged_o),
        .weight_i      (weight),
        .hold_i        (host_claim_i[b]),
        .grant_o       (bank_grant[b]),
        .grant_tenant_o(bank_tenant[b]),
        .grant_prefix_o(bank_prefix[b])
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

  // Scoring admission
  ud_sched_admit #(
      .score_req_t(score_req_t)
  ) u_admit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (score_valid),
      .tag_i       (score_tag),
      .backlogged_i(backlogged_o),
      .wheel_i     (wheel_i),
      .ready_i     (score_ready_i),
      .score_req_o (score_req_o),
      .take_o      (admit)
  );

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

  // Count rows and compares of the grants being presented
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
      evt_o[t]                = '0;
      evt_o[t].subscribed     = subscribed[t];
      evt_o[t].drop_overflow  = drop_overflow[t];
      evt_o[t].drop_truncated = drop_truncated[t];
      evt_o[t].drop_fault     = drop_fault[t];
      evt_o[t].drop_void      = drop_void[t];
      evt_o[t].row            = row_count_q[t];
      evt_o[t].compares       = compare_count_q[t];
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    a_claim_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) host_claim_i[b] |=> !grant_o[b].valid)
    else $error("ud_sched: grant on bank %0d in the cycle after a host claim", b);

    a_grant_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_grant[b] |-> ready[bank_tenant[b]][b])
    else $error("ud_sched: bank %0d granted a tenant without a ready row", b);
  end

  a_score_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      score_req_o.valid |-> score_valid[score_req_o.tag.tenant])
  else $error("ud_sched: score request without a finished context");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
