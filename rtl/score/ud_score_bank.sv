// Leaf fetch and partial sums of one bank

module ud_score_bank
  import ud_pkg::*;
#(
    parameter int unsigned Bank    = 0,
    parameter int unsigned NumJobs = 4,
    parameter int unsigned JobW    = 2,
    parameter int unsigned PartW   = 20
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic         [NumSubBanks-1:0][ LeafReads-1:0]            fetch_valid_i,
    input  logic         [NumSubBanks-1:0][      JobW-1:0]            fetch_job_i,
    input  logic         [NumSubBanks-1:0][   TenantW-1:0]            fetch_tenant_i,
    input  ud_tree_t     [NumSubBanks-1:0][ LeafReads-1:0]            fetch_tree_i,
    input  logic         [NumSubBanks-1:0][ LeafReads-1:0]            fetch_counted_i,
    input  ud_exit_rsp_t [NumSubBanks-1:0][ LeafReads-1:0]            exit_rsp_i,
    input  logic         [ NumTenants-1:0][ LeafAddrW-1:0]            leaf_lo_i,
    input  logic         [ NumTenants-1:0][ LeafAddrW-1:0]            leaf_hi_i,
    input  logic         [    NumJobs-1:0]                            clear_i,
    input  ud_leaf_wr_t                                               leaf_wr_i,
    output logic                                                      leaf_wr_ready_o,
    output logic         [NumSubBanks-1:0]                            busy_o,
    output logic         [NumSubBanks-1:0][      JobW-1:0]            busy_job_o,
    output ud_fault_t    [NumSubBanks-1:0][ LeafReads-1:0]            fault_o,
    output logic         [    NumJobs-1:0][NumClasses-1:0][PartW-1:0] part_o
);

  localparam int unsigned AddrW = LeafAddrW + 1;
  localparam int unsigned NumReads = NumSubBanks * LeafReads;

  // Leaf on its way out of the RAM
  typedef struct packed {
    logic [JobW-1:0]   job;
    logic [ClassW-1:0] cls;
  } data_t;

  logic     [NumSubBanks-1:0][ LeafReads-1:0]                 answer_valid_q;
  logic     [NumSubBanks-1:0][      JobW-1:0]                 answer_job_q;
  logic     [NumSubBanks-1:0][   TenantW-1:0]                 answer_tenant_q;
  ud_tree_t [NumSubBanks-1:0][ LeafReads-1:0]                 answer_tree_q;
  logic     [NumSubBanks-1:0][ LeafReads-1:0]                 answer_counted_q;
  logic     [NumSubBanks-1:0][ LeafReads-1:0][     AddrW-1:0] leaf_addr;
  logic     [NumSubBanks-1:0][ LeafReads-1:0]                 in_range;
  logic     [NumSubBanks-1:0][ LeafReads-1:0]                 read_en;
  logic     [NumSubBanks-1:0]                                 write_hit;
  logic     [NumSubBanks-1:0]                                 write_en;
  logic     [NumSubBanks-1:0][ LeafReads-1:0]                 ram_en;
  logic     [NumSubBanks-1:0][ LeafReads-1:0][ LeafAddrW-1:0] ram_addr;
  logic     [NumSubBanks-1:0][ LeafReads-1:0][  LeafValW-1:0] ram_rdata;

  // Partial sums, reads numbered by sub-bank and then by read
  logic     [   NumReads-1:0]                                 summed;
  data_t    [   NumReads-1:0]                                 target;
  logic     [   NumReads-1:0][  NumReads-1:0]                 same_d;
  logic     [   NumReads-1:0]                                 data_valid_q;
  data_t    [   NumReads-1:0]                                 data_q;
  logic     [   NumReads-1:0][  NumReads-1:0]                 same_q;
  logic     [   NumReads-1:0][  LeafValW-1:0]                 leaf;
  logic     [   NumReads-1:0]                                 first;
  logic     [   NumReads-1:0][   NumJobs-1:0][NumClasses-1:0] hit;
  logic     [   NumReads-1:0][     PartW-1:0]                 part_old;
  logic     [   NumReads-1:0][     PartW-1:0]                 part_new;
  logic     [    NumJobs-1:0][NumClasses-1:0][     PartW-1:0] part_q;

  // Take the tree entries beside their exit requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= '0;
    end else begin
      answer_valid_q <= fetch_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumSubBanks; h++) begin
      if (fetch_valid_i[h] != '0) begin
        answer_job_q[h]    <= fetch_job_i[h];
        answer_tenant_q[h] <= fetch_tenant_i[h];
      end
      for (int r = 0; r < LeafReads; r++) begin
        if (fetch_valid_i[h][r]) begin
          answer_tree_q[h][r]    <= fetch_tree_i[h][r];
          answer_counted_q[h][r] <= fetch_counted_i[h][r];
        end
      end
    end
  end

  // Form and check the leaf address of every read
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      for (int r = 0; r < LeafReads; r++) begin
        logic [LeafW-1:0] offset;
        case (answer_tree_q[h][r].depth)
          3'd0:    offset = '0;
          3'd1:    offset = exit_rsp_i[h][r].leaf >> 5;
          3'd2:    offset = exit_rsp_i[h][r].leaf >> 4;
          3'd3:    offset = exit_rsp_i[h][r].leaf >> 3;
          3'd4:    offset = exit_rsp_i[h][r].leaf >> 2;
          3'd5:    offset = exit_rsp_i[h][r].leaf >> 1;
          default: offset = exit_rsp_i[h][r].leaf;
        endcase
        leaf_addr[h][r] = AddrW'(answer_tree_q[h][r].leaf_base) + AddrW'(offset);
        in_range[h][r] = !leaf_addr[h][r][AddrW-1]
            && (leaf_addr[h][r][LeafAddrW-1:0] >= leaf_lo_i[answer_tenant_q[h]])
            && (leaf_addr[h][r][LeafAddrW-1:0] <= leaf_hi_i[answer_tenant_q[h]]);
        read_en[h][r] = answer_valid_q[h][r] && in_range[h][r];
      end
    end
  end

  // Report a leaf outside the partition, addressed as bank, sub-bank and word
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      for (int r = 0; r < LeafReads; r++) begin
        fault_o[h][r]        = '0;
        fault_o[h][r].valid  = answer_valid_q[h][r] && !in_range[h][r];
        fault_o[h][r].tenant = answer_tenant_q[h];
        fault_o[h][r].cause  = FaultLeaf;
        fault_o[h][r].addr   = 16'((((Bank * NumSubBanks) + h) << AddrW) + 32'(leaf_addr[h][r]));
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      busy_o[h]     = (answer_valid_q[h] != '0);
      busy_job_o[h] = answer_job_q[h];
    end
  end

  // Let a host write use a sub-bank with no read this cycle, writing every copy
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      write_hit[h] = leaf_wr_i.valid && (32'(leaf_wr_i.bank) == Bank) && (32'(leaf_wr_i.sub) == h);
      write_en[h]  = write_hit[h] && (answer_valid_q[h] == '0);
      for (int r = 0; r < LeafReads; r++) begin
        ram_en[h][r]   = read_en[h][r] || write_en[h];
        ram_addr[h][r] = write_en[h] ? leaf_wr_i.addr : leaf_addr[h][r][LeafAddrW-1:0];
      end
    end
  end

  assign leaf_wr_ready_o = |write_en;

  // Leaf sub-banks, one copy for each read
  for (genvar h = 0; h < NumSubBanks; h++) begin : g_ram
    for (genvar r = 0; r < LeafReads; r++) begin : g_copy
      ud_ram_sp #(
          .Depth(LeafWords),
          .Width(LeafValW)
      ) u_leaf_ram (
          .clk_i  (clk_i),
          .en_i   (ram_en[h][r]),
          .we_i   (write_en[h]),
          .addr_i (ram_addr[h][r]),
          .wdata_i(leaf_wr_i.value),
          .rdata_o(ram_rdata[h][r])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums

  // Find the reads that go to one job and class. The match is registered beside the RAM read,
  // which keeps the compare off the path from the RAM data to the sums.
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      for (int r = 0; r < LeafReads; r++) begin
        summed[h*LeafReads+r]     = read_en[h][r] && answer_counted_q[h][r];
        target[h*LeafReads+r].job = answer_job_q[h];
        target[h*LeafReads+r].cls = answer_tree_q[h][r].cls;
      end
    end
    for (int i = 0; i < NumReads; i++) begin
      for (int k = 0; k < NumReads; k++) begin
        same_d[i][k] = (k > i) && summed[i] && summed[k] && (target[i] == target[k]);
      end
    end
  end

  // Follow each read to its data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
      same_q       <= '0;
    end else begin
      data_valid_q <= summed;
      same_q       <= same_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumReads; i++) begin
      if (summed[i]) begin
        data_q[i] <= target[i];
      end
    end
  end

  // Let the first read of each job and class add the later ones
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      for (int r = 0; r < LeafReads; r++) begin
        leaf[h*LeafReads+r] = ram_rdata[h][r];
      end
    end
    for (int i = 0; i < NumReads; i++) begin
      first[i] = data_valid_q[i];
      for (int k = 0; k < i; k++) begin
        if (same_q[k][i]) begin
          first[i] = 1'b0;
        end
      end
      part_old[i] = part_q[data_q[i].job][data_q[i].cls];
      part_new[i] = part_old[i] + PartW'(signed'(leaf[i]));
      for (int k = i + 1; k < NumReads; k++) begin
        part_new[i] = part_new[i] + (same_q[i][k] ? PartW'(signed'(leaf[k])) : '0);
      end
    end
  end

  // Accumulate per job and class
  always_comb begin
    for (int i = 0; i < NumReads; i++) begin
      hit[i] = '0;
      hit[i][data_q[i].job][data_q[i].cls] = first[i];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumJobs; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (clear_i[j]) begin
          part_q[j][c] <= '0;
        end else begin
          for (int i = 0; i < NumReads; i++) begin
            if (hit[i][j][c]) begin
              part_q[j][c] <= part_new[i];
            end
          end
        end
      end
    end
  end

  assign part_o = part_q;

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  for (genvar h = 0; h < NumSubBanks; h++) begin : g_check
    for (genvar r = 0; r < LeafReads; r++) begin : g_read
      a_exit_answered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          answer_valid_q[h][r] |-> exit_rsp_i[h][r].valid)
      else $error("ud_score_bank %0d: exit request %0d of sub-bank %0d not answered", Bank, r, h);

      a_write_idle :
      assert property (@(posedge clk_i) disable iff (!rst_ni) write_en[h] |-> !read_en[h][r])
      else $error("ud_score_bank %0d: leaf write and read %0d in sub-bank %0d", Bank, r, h);

      a_read_in_partition :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          read_en[h][r] |-> (ram_addr[h][r] >= leaf_lo_i[answer_tenant_q[h]])
          && (ram_addr[h][r] <= leaf_hi_i[answer_tenant_q[h]]))
      else $error("ud_score_bank %0d: leaf read outside the partition", Bank);
    end
  end

  for (genvar i = 0; i < NumReads; i++) begin : g_check_read
    a_clear_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_valid_q[i] |-> !clear_i[data_q[i].job])
    else $error("ud_score_bank %0d: job cleared with a leaf in flight", Bank);
  end

  // Take every leaf into one sum, and every job and class from one read
  logic [NumReads-1:0] merged;

  always_comb begin
    for (int i = 0; i < NumReads; i++) begin
      merged[i] = first[i];
      for (int k = 0; k < i; k++) begin
        merged[i] = merged[i] || (first[k] && same_q[k][i]);
      end
    end
  end

  a_every_leaf_summed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged == data_valid_q)
  else $error("ud_score_bank %0d: a leaf was not added to its partial sum", Bank);

  for (genvar i = 0; i < NumReads; i++) begin : g_check_first
    for (genvar k = i + 1; k < NumReads; k++) begin : g_later
      a_first_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          first[i] && first[k] |-> data_q[i] != data_q[k])
      else $error("ud_score_bank %0d: reads %0d and %0d wrote one partial sum", Bank, i, k);
    end
  end

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_en))
  else $error("ud_score_bank %0d: leaf write into two sub-banks", Bank);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
