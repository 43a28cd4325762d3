// Comparator bank

module ud_cmp_bank
  import ud_pkg::*;
#(
    parameter type         grant_t = ud_grant_t,
    parameter type         merge_t = ud_merge_t,
    parameter int unsigned Bank    = 0
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  grant_t                                       grant_i,
    input  ud_fvec_t   [2*NumTenants-1:0]                opvec_i,
    input  ud_part_t   [  NumTenants-1:0]                part_i,
    input  logic       [2*NumTenants-1:0][NumFields-1:0] feature_mask_i,
    // The row feature mask belongs to the scheduler
    // verilator lint_off UNUSEDSIGNAL
    input  ud_row_wr_t                                   row_wr_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                         row_wr_ready_o,
    output logic                                         host_claim_o,
    output merge_t                                       merge_o,
    output ud_fault_t                                    fault_o
);

  localparam int unsigned KeyBytes = KeyW / 8;
  localparam int unsigned WaitW = 8;
  localparam int unsigned SpacingW = 6;
  localparam logic [WaitW-1:0] WaitLimit = 8'd254;
  localparam logic [SpacingW-1:0] SpacingCycles = '1;

  // Row after the partition check
  typedef struct packed {
    logic               valid;
    logic [TenantW-1:0] tenant;
    logic [CtxW-1:0]    ctx;
    logic               prefix;
    logic [RowW-1:0]    row;
    logic               row_ok;
    logic               slot_ok;
  } stage_read_t;

  // Row after the compare
  typedef struct packed {
    logic               valid;
    logic [TenantW-1:0] tenant;
    logic [CtxW-1:0]    ctx;
    logic               prefix;
    logic [RowW-1:0]    row;
    logic               fault;
    ud_fault_cause_e    cause;
  } stage_cmp_t;

  // Lane after the compare
  typedef struct packed {
    logic                valid;
    logic                is_false;
    logic                resolved;
    logic [PosW-1:0]     pos;
    logic [TreeSelW-1:0] tree_sel;
  } lane_result_t;

  ud_row_hdr_t                                 hdr_q              [NumRows];
  ud_row_hdr_t                                 hdr_read;
  // Leaf ranges are checked at leaf fetch
  // verilator lint_off UNUSEDSIGNAL
  ud_part_t                                    part;
  // verilator lint_on UNUSEDSIGNAL
  logic                                        row_ok;
  logic                                        slot_ok;
  logic                                        read_en;

  logic                                        wr_pending;
  logic                                        wr_free;
  logic                                        wr_en;
  logic                                        wr_blocked;
  logic         [ SpacingW-1:0]                spacing_q;
  logic         [    WaitW-1:0]                wait_q;
  logic                                        claim_q;

  logic                                        ram_en;
  logic                                        ram_we;
  logic         [     RowW-1:0]                ram_addr;
  ud_node_t     [ NumLanes-1:0]                ram_rdata;

  ud_fvec_t                                    vec;
  logic         [NumFields-1:0]                feature_mask;
  logic         [NumFields-1:0][ KeyBytes-1:0] byte_known;

  stage_read_t                                 read_q;
  ud_row_hdr_t                                 read_hdr_q;
  logic         [NumFields-1:0][     KeyW-1:0] key_q;
  logic         [NumFields-1:0][ KeyBytes-1:0] byte_known_q;
  logic         [NumFields-1:0]                allowed_q;
  logic         [ RowTrees-1:0]                hdr_valid;
  logic         [ NumLanes-1:0]                lane_feature_fault;
  lane_result_t [ NumLanes-1:0]                lane_result;
  logic                                        feature_fault;
  stage_cmp_t                                  cmp_d;

  stage_cmp_t                                  cmp_q;
  ud_row_hdr_t                                 cmp_hdr_q;
  lane_result_t [ NumLanes-1:0]                lane_q;
  logic         [ NumLanes-1:0][NumLeaves-1:0] lane_clear;
  logic         [ RowTrees-1:0][NumLeaves-1:0] tree_clear;
  logic                                        row_resolved;

  // Cycle g: partition check, RAM read and operand select

  assign part = part_i[grant_i.tenant];
  assign hdr_read = hdr_q[grant_i.row];
  assign row_ok = (grant_i.row >= part.row_lo) && (grant_i.row <= part.row_hi);

  always_comb begin
    slot_ok = 1'b1;
    for (int k = 0; k < RowTrees; k++) begin
      if (hdr_read[k].valid
          && ((hdr_read[k].slot < part.slot_lo) || (hdr_read[k].slot > part.slot_hi))) begin
        slot_ok = 1'b0;
      end
    end
  end

  assign read_en = grant_i.valid && row_ok;

  // Host row write
  assign wr_pending = row_wr_i.valid && (32'(row_wr_i.bank) == Bank);
  assign wr_free = wr_pending && (spacing_q == '0);
  assign wr_en = wr_free && !grant_i.valid && !claim_q;
  assign wr_blocked = wr_free && grant_i.valid;
  assign row_wr_ready_o = wr_en;
  assign host_claim_o = claim_q;

  // Space host writes at least 64 cycles apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
    end else if (wr_en) begin
      spacing_q <= SpacingCycles;
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  // Claim the bank's next cycle for one cycle once 255 cycles are lost to grants. The arbiter
  // grants nothing while the claim is high, and its grant register empties the RAM a cycle later,
  // so the write loses at most 256 cycles and lands in the claimed cycle. The write skips a free
  // cycle under the claim itself to avoid leaving the claimed cycle unused.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      claim_q <= 1'b0;
    end else begin
      claim_q <= wr_blocked && !claim_q && (wait_q == WaitLimit);
      if (wr_en || !wr_pending) begin
        wait_q <= '0;
      end else if (wr_blocked && !claim_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Write the header beside the RAM
  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      hdr_q[row_wr_i.row] <= row_wr_i.hdr;
    end
  end

  // Node RAM, one macro per lane
  assign ram_en   = read_en || wr_en;
  assign ram_we   = wr_en;
  assign ram_addr = grant_i.valid ? grant_i.row : row_wr_i.row;

  for (genvar l = 0; l < NumLanes; l++) begin : g_ram
    ud_ram_sp #(
        .Depth(NumRows),
        .Width(NodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(row_wr_i.nodes[l]),
        .rdata_o(ram_rdata[l])
    );
  end

  // Register the grant and the check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= '{
          valid: grant_i.valid,
          tenant: grant_i.tenant,
          ctx: grant_i.ctx,
          prefix: grant_i.prefix,
          row: grant_i.row,
          row_ok: row_ok,
          slot_ok: slot_ok
      };
    end
  end

  // Select the granted vector and the model's feature mask beside the RAM read. The
  // scheduler grants a row only once its fields are in the vector, so the vector of
  // cycle g compares exactly as the one of cycle g+1 would.
  ud_cmp_mux #(
      .Ways (2 * NumTenants),
      .Width($bits(ud_fvec_t)),
      .SelW (TenantW + 1)
  ) u_vec_mux (
      .data_i(opvec_i),
      .sel_i ({grant_i.tenant, grant_i.port}),
      .data_o(vec)
  );

  ud_cmp_mux #(
      .Ways (2 * NumTenants),
      .Width(NumFields),
      .SelW (TenantW + 1)
  ) u_mask_mux (
      .data_i(feature_mask_i),
      .sel_i ({grant_i.tenant, grant_i.slot}),
      .data_o(feature_mask)
  );

  // Mark the bytes known from the top, a landed key counting as fully known
  for (genvar f = 0; f < NumFields; f++) begin : g_known
    for (genvar i = 0; i < KeyBytes; i++) begin : g_byte
      assign byte_known[f][i] = vec.landed[f] || (32'(vec.known[f]) >= KeyBytes - i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i.valid) begin
      read_hdr_q   <= hdr_read;
      key_q        <= vec.key;
      byte_known_q <= byte_known;
      allowed_q    <= feature_mask;
    end
  end

  // Cycle g+1: field select and compare

  for (genvar k = 0; k < RowTrees; k++) begin : g_hdr_valid
    assign hdr_valid[k] = read_hdr_q[k].valid;
  end

  // Compare every lane
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic lane_valid;
    logic lane_false;
    logic lane_resolved;

    ud_cmp_lane u_lane (
        .key_i          (key_q),
        .byte_known_i   (byte_known_q),
        .allowed_i      (allowed_q),
        .node_i         (ram_rdata[l]),
        .tree_valid_i   (hdr_valid),
        .valid_o        (lane_valid),
        .false_o        (lane_false),
        .resolved_o     (lane_resolved),
        .feature_fault_o(lane_feature_fault[l])
    );

    assign lane_result[l] = '{
            valid: lane_valid,
            is_false: lane_false,
            resolved: lane_resolved,
            pos: ram_rdata[l].pos,
            tree_sel: ram_rdata[l].tree_sel
        };
  end

  // Rank the faults, row first
  assign feature_fault = |lane_feature_fault;

  always_comb begin
    cmp_d = '{
        valid: read_q.valid,
        tenant: read_q.tenant,
        ctx: read_q.ctx,
        prefix: read_q.prefix,
        row: read_q.row,
        fault: 1'b1,
        cause: FaultNone
    };
    if (!read_q.row_ok) begin
      cmp_d.cause = FaultRow;
    end else if (!read_q.slot_ok) begin
      cmp_d.cause = FaultSlot;
    end else if (feature_fault) begin
      cmp_d.cause = FaultFeature;
    end else begin
      cmp_d.fault = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= '0;
    end else begin
      cmp_q <= cmp_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q.valid) begin
      cmp_hdr_q <= read_hdr_q;
      lane_q    <= lane_result;
    end
  end

  // Cycle g+2: clear masks and merge

  // Decode each false lane to its left subtree
  for (genvar l = 0; l < NumLanes; l++) begin : g_clear
    logic [NumLeaves-1:0] leaf_mask;

    ud_cmp_leaf_mask u_leaf_mask (
        .pos_i (lane_q[l].pos),
        .mask_o(leaf_mask)
    );

    assign lane_clear[l] = (lane_q[l].valid && lane_q[l].is_false) ? leaf_mask : '0;
  end

  // OR the masks of each header tree
  always_comb begin
    tree_clear = '0;
    for (int k = 0; k < RowTrees; k++) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (32'(lane_q[l].tree_sel) == k) begin
          tree_clear[k] = tree_clear[k] | lane_clear[l];
        end
      end
    end
  end

  always_comb begin
    row_resolved = 1'b1;
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_q[l].valid && !lane_q[l].resolved) begin
        row_resolved = 1'b0;
      end
    end
  end

  // A faulted row reports resolved and changes no vector
  always_comb begin
    merge_o          = '0;
    merge_o.valid    = cmp_q.valid;
    merge_o.tenant   = cmp_q.tenant;
    merge_o.ctx      = cmp_q.ctx;
    merge_o.prefix   = cmp_q.prefix;
    merge_o.fault    = cmp_q.fault;
    merge_o.resolved = cmp_q.fault || row_resolved;
    for (int k = 0; k < RowTrees; k++) begin
      merge_o.tree_slot[k] = cmp_hdr_q[k].slot;
      if (cmp_q.valid && !cmp_q.fault && cmp_hdr_q[k].valid) begin
        merge_o.tree_valid[k] = 1'b1;
        merge_o.clear[k]      = tree_clear[k];
      end
    end
  end

  // Report a fault once per row, addressed as bank * 32 + row
  always_comb begin
    fault_o        = '0;
    fault_o.valid  = cmp_q.valid && cmp_q.fault;
    fault_o.tenant = cmp_q.tenant;
    fault_o.cause  = cmp_q.cause;
    fault_o.addr   = 16'(Bank * NumRows + 32'(cmp_q.row));
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET

  logic [SpacingW:0] since_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_write_q <= '1;
    end else if (ram_we) begin
      since_write_q <= '0;
    end else if (since_write_q != '1) begin
      since_write_q <= since_write_q + 1'b1;
    end
  end

  a_read_in_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_en && !ram_we |-> grant_i.valid
      && (ram_addr >= part_i[grant_i.tenant].row_lo)
      && (ram_addr <= part_i[grant_i.tenant].row_hi))
  else $error("ud_cmp_bank %0d: RAM read of row %0d outside the partition", Bank, ram_addr);

  a_write_without_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we |-> !grant_i.valid)
  else $error("ud_cmp_bank %0d: host write in a granted cycle", Bank);

  a_write_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_we |-> 32'(since_write_q) >= 32'(SpacingCycles))
  else $error("ud_cmp_bank %0d: host writes closer than 64 cycles", Bank);

  a_claim_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_claim_o |=> !host_claim_o)
  else $error("ud_cmp_bank %0d: host claim longer than one cycle", Bank);

  a_claim_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_claim_o ##1 wr_pending && !grant_i.valid |-> ram_we)
  else $error("ud_cmp_bank %0d: claimed cycle without the host write", Bank);

  a_ready_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_wr_ready_o |-> wr_pending)
  else $error("ud_cmp_bank %0d: write ready without a request", Bank);

  a_merge_follows_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |-> ##2 merge_o.valid)
  else $error("ud_cmp_bank %0d: granted row did not merge", Bank);

  a_merge_has_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_o.valid |-> $past(grant_i.valid, 2))
  else $error("ud_cmp_bank %0d: merge without a grant", Bank);

  a_fault_no_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_o.fault |-> (merge_o.tree_valid == '0) && (merge_o.clear == '0))
  else $error("ud_cmp_bank %0d: faulted row changes leaf vectors", Bank);

  a_fault_cause_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_o.valid |-> merge_o.valid && (fault_o.cause inside {FaultRow, FaultSlot, FaultFeature}))
  else $error("ud_cmp_bank %0d: fault without a cause", Bank);

  for (genvar k = 0; k < RowTrees; k++) begin : g_check_tree
    a_last_slot_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !merge_o.clear[k][NumLeaves-1])
    else $error("ud_cmp_bank %0d: clear mask removes leaf slot 63", Bank);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_check_lane
    a_false_is_resolved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmp_q.valid && lane_q[l].is_false |-> lane_q[l].valid && lane_q[l].resolved)
    else $error("ud_cmp_bank %0d: lane %0d false but pending", Bank, l);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
