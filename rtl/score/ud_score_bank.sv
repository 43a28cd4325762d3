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
    input  logic         [NumSubBanks-1:0]                            fetch_valid_i,
    input  logic         [NumSubBanks-1:0][      JobW-1:0]            fetch_job_i,
    input  logic         [NumSubBanks-1:0][   TenantW-1:0]            fetch_tenant_i,
    input  ud_tree_t     [NumSubBanks-1:0]                            fetch_tree_i,
    input  logic         [NumSubBanks-1:0]                            fetch_counted_i,
    input  ud_exit_rsp_t [NumSubBanks-1:0]                            exit_rsp_i,
    input  logic         [ NumTenants-1:0][ LeafAddrW-1:0]            leaf_lo_i,
    input  logic         [ NumTenants-1:0][ LeafAddrW-1:0]            leaf_hi_i,
    input  logic         [    NumJobs-1:0]                            clear_i,
    input  ud_leaf_wr_t                                               leaf_wr_i,
    output logic                                                      leaf_wr_ready_o,
    output logic         [NumSubBanks-1:0]                            busy_o,
    output logic         [NumSubBanks-1:0][      JobW-1:0]            busy_job_o,
    output ud_fault_t    [NumSubBanks-1:0]                            fault_o,
    output logic         [    NumJobs-1:0][NumClasses-1:0][PartW-1:0] part_o
);

  localparam int unsigned AddrW = LeafAddrW + 1;

  // Tree waiting for its exit leaf
  typedef struct packed {
    logic [JobW-1:0]    job;
    logic [TenantW-1:0] tenant;
    ud_tree_t           tree;
    logic               counted;
  } answer_t;

  // Leaf on its way out of the RAM
  typedef struct packed {
    logic [JobW-1:0]   job;
    logic [ClassW-1:0] cls;
  } data_t;

  logic    [NumSubBanks-1:0]                                 answer_valid_q;
  answer_t [NumSubBanks-1:0]                                 answer_q;
  logic    [NumSubBanks-1:0][     AddrW-1:0]                 leaf_addr;
  logic    [NumSubBanks-1:0]                                 in_range;
  logic    [NumSubBanks-1:0]                                 read_en;
  logic    [NumSubBanks-1:0]                                 write_hit;
  logic    [NumSubBanks-1:0]                                 write_en;
  logic    [NumSubBanks-1:0]                                 ram_en;
  logic    [NumSubBanks-1:0][ LeafAddrW-1:0]                 ram_addr;
  logic    [NumSubBanks-1:0][  LeafValW-1:0]                 ram_rdata;

  logic    [NumSubBanks-1:0]                                 data_valid_q;
  logic    [NumSubBanks-1:0][   NumJobs-1:0][NumClasses-1:0] hit;
  data_t   [NumSubBanks-1:0]                                 data_q;
  logic                                                      same_target;
  logic    [NumSubBanks-1:0][     PartW-1:0]                 part_old;
  logic    [NumSubBanks-1:0][     PartW-1:0]                 part_new;
  logic    [    NumJobs-1:0][NumClasses-1:0][     PartW-1:0] part_q;

  // Take the tree entry beside its exit request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= '0;
    end else begin
      answer_valid_q <= fetch_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumSubBanks; h++) begin
      if (fetch_valid_i[h]) begin
        answer_q[h].job     <= fetch_job_i[h];
        answer_q[h].tenant  <= fetch_tenant_i[h];
        answer_q[h].tree    <= fetch_tree_i[h];
        answer_q[h].counted <= fetch_counted_i[h];
      end
    end
  end

  // Form and check the leaf address
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      logic [LeafW-1:0] offset;
      case (answer_q[h].tree.depth)
        3'd0:    offset = '0;
        3'd1:    offset = exit_rsp_i[h].leaf >> 5;
        3'd2:    offset = exit_rsp_i[h].leaf >> 4;
        3'd3:    offset = exit_rsp_i[h].leaf >> 3;
        3'd4:    offset = exit_rsp_i[h].leaf >> 2;
        3'd5:    offset = exit_rsp_i[h].leaf >> 1;
        default: offset = exit_rsp_i[h].leaf;
      endcase
      leaf_addr[h] = AddrW'(answer_q[h].tree.leaf_base) + AddrW'(offset);
      in_range[h] = !leaf_addr[h][AddrW-1]
          && (leaf_addr[h][LeafAddrW-1:0] >= leaf_lo_i[answer_q[h].tenant])
          && (leaf_addr[h][LeafAddrW-1:0] <= leaf_hi_i[answer_q[h].tenant]);
      read_en[h] = answer_valid_q[h] && in_range[h];
    end
  end

  // Report a leaf outside the partition, addressed as bank, sub-bank and word
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      fault_o[h]        = '0;
      fault_o[h].valid  = answer_valid_q[h] && !in_range[h];
      fault_o[h].tenant = answer_q[h].tenant;
      fault_o[h].cause  = FaultLeaf;
      fault_o[h].addr   = 16'((((Bank * NumSubBanks) + h) << AddrW) + 32'(leaf_addr[h]));
    end
  end

  assign busy_o = answer_valid_q;

  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      busy_job_o[h] = answer_q[h].job;
    end
  end

  // Let a host write use a sub-bank with no read this cycle
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      write_hit[h] = leaf_wr_i.valid && (32'(leaf_wr_i.bank) == Bank) && (32'(leaf_wr_i.sub) == h);
      write_en[h] = write_hit[h] && !answer_valid_q[h];
      ram_en[h] = read_en[h] || write_en[h];
      ram_addr[h] = write_en[h] ? leaf_wr_i.addr : leaf_addr[h][LeafAddrW-1:0];
    end
  end

  assign leaf_wr_ready_o = |write_en;

  // Leaf sub-banks
  for (genvar h = 0; h < NumSubBanks; h++) begin : g_ram
    ud_ram_sp #(
        .Depth(LeafWords),
        .Width(LeafValW)
    ) u_leaf_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en[h]),
        .we_i   (write_en[h]),
        .addr_i (ram_addr[h]),
        .wdata_i(leaf_wr_i.value),
        .rdata_o(ram_rdata[h])
    );
  end

  // Follow each read to its data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
    end else begin
      for (int h = 0; h < NumSubBanks; h++) begin
        data_valid_q[h] <= read_en[h] && answer_q[h].counted;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumSubBanks; h++) begin
      if (read_en[h]) begin
        data_q[h].job <= answer_q[h].job;
        data_q[h].cls <= answer_q[h].tree.cls;
      end
    end
  end

  // Add both leaves into one sum when they share job and class
  assign same_target = data_valid_q[0] && data_valid_q[1] && (data_q[0] == data_q[1]);

  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      part_old[h] = part_q[data_q[h].job][data_q[h].cls];
    end
    part_new[0] = part_old[0] + PartW'(signed'(ram_rdata[0]))
        + (same_target ? PartW'(signed'(ram_rdata[1])) : '0);
    part_new[1] = part_old[1] + PartW'(signed'(ram_rdata[1]));
  end

  // Accumulate per job and class
  always_comb begin
    for (int h = 0; h < NumSubBanks; h++) begin
      hit[h] = '0;
      hit[h][data_q[h].job][data_q[h].cls] = data_valid_q[h];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumJobs; j++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (clear_i[j]) begin
          part_q[j][c] <= '0;
        end else if (hit[0][j][c]) begin
          part_q[j][c] <= part_new[0];
        end else if (hit[1][j][c] && !same_target) begin
          part_q[j][c] <= part_new[1];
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
    a_exit_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer_valid_q[h] |-> exit_rsp_i[h].valid)
    else $error("ud_score_bank %0d: exit request %0d not answered", Bank, h);

    a_write_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_en[h] |-> !read_en[h])
    else $error("ud_score_bank %0d: leaf write and read in sub-bank %0d", Bank, h);

    a_read_in_partition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_en[h] |-> (ram_addr[h] >= leaf_lo_i[answer_q[h].tenant])
        && (ram_addr[h] <= leaf_hi_i[answer_q[h].tenant]))
    else $error("ud_score_bank %0d: leaf read outside the partition", Bank);

    a_clear_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_valid_q[h] |-> !clear_i[data_q[h].job])
    else $error("ud_score_bank %0d: job cleared with a leaf in flight", Bank);
  end

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_en))
  else $error("ud_score_bank %0d: leaf write into two sub-banks", Bank);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
