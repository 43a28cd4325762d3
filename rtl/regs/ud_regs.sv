// Registers and table load port

module ud_regs
  import ud_pkg::*;
#(
    parameter int unsigned NumFaultSources = NumBanks + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    // Protection attributes are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [         2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // AXI load port
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [  AxiAddrW-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic [    AxiIdW-1:0] awid_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    input  logic [  AxiDataW-1:0] wdata_i,
    input  logic [AxiDataW/8-1:0] wstrb_i,
    input  logic                  wlast_i,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    output logic [           1:0] bresp_o,
    output logic [    AxiIdW-1:0] bid_o,

    output logic irq_o,

    // Configuration
    output ud_field_row_t                        fields_o    [  NumTypes],
    input  logic           [  NumTypes-1:0]      type_busy_i,
    input  logic                                 msg_start_i,
    output ud_tenant_cfg_t                       tenant_cfg_o[NumTenants],
    output ud_desc_t                             desc_o      [NumTenants][2],
    output ud_wheel_bank_t                       wheel_o     [  NumBanks],
    input  logic           [NumTenants-1:0][1:0] slot_busy_i,

    // Table writes
    output ud_row_wr_t  row_wr_o,
    input  logic        row_wr_ready_i,
    output ud_tree_wr_t tree_wr_o,
    output ud_leaf_wr_t leaf_wr_o,
    input  logic        leaf_wr_ready_i,

    // Status
    input ud_fault_t      fault_i     [NumFaultSources],
    input ud_port_evt_t   port_evt_i,
    input ud_sched_evt_t  sched_evt_i [     NumTenants],
    input ud_egress_evt_t egress_evt_i[     NumTenants]
);

  // Word address regions
  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned TenantSelW = 3;
  localparam int unsigned TenantBlocks = 1 << TenantSelW;
  localparam int unsigned TenantTagW = WordW - TenantSelW - OffsetW;
  localparam logic [TenantTagW-1:0] TenantTag = 3'b001;
  localparam int unsigned FieldTagW = WordW - TypeW - FeatW;
  localparam logic [WordW-1:0] FieldWord = 'h400;
  localparam logic [FieldTagW-1:0] FieldTag = FieldWord[WordW-1-:FieldTagW];

  logic [       WordW-1:0]                rd_addr;
  logic [    ApbDataW-1:0]                rd_data;
  logic                                   rd_hit;
  logic                                   rd_ro;
  logic                                   rd_lock;
  logic                                   refuse;
  logic                                   wr_en;
  logic [       WordW-1:0]                wr_addr;
  logic [    ApbDataW-1:0]                wr_data;

  logic                                   rd_tenant;
  logic [  TenantSelW-1:0]                rd_tenant_sel;
  logic                                   wr_tenant;
  logic [  TenantSelW-1:0]                wr_tenant_sel;
  logic                                   rd_field;
  logic                                   wr_field;

  logic [    ApbDataW-1:0]                global_rd_data;
  logic                                   global_rd_hit;
  logic                                   global_rd_ro;
  logic [    ApbDataW-1:0]                tenant_rd_data [TenantBlocks];
  logic [TenantBlocks-1:0]                tenant_rd_hit;
  logic [TenantBlocks-1:0]                tenant_rd_ro;
  logic [TenantBlocks-1:0]                tenant_rd_lock;

  logic [  NumTenants-1:0][          1:0] live;
  logic [  NumTenants-1:0]                irq_status;
  logic [    NumTypes-1:0]                type_locked;
  logic [    NumTypes-1:0][NumFields-1:0] field_valid;

  // APB front end
  ud_regs_apb #(
      .WordW(WordW)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pready_o (pready_o),
      .prdata_o (prdata_o),
      .pslverr_o(pslverr_o),
      .rd_addr_o(rd_addr),
      .rd_data_i(rd_data),
      .rd_hit_i (rd_hit),
      .rd_ro_i  (rd_ro),
      .rd_lock_i(rd_lock),
      .refuse_i (refuse),
      .wr_en_o  (wr_en),
      .wr_addr_o(wr_addr),
      .wr_data_o(wr_data)
  );

  // Split the regions
  assign rd_tenant = (rd_addr[WordW-1-:TenantTagW] == TenantTag);
  assign rd_tenant_sel = rd_addr[OffsetW+:TenantSelW];
  assign wr_tenant = (wr_addr[WordW-1-:TenantTagW] == TenantTag);
  assign wr_tenant_sel = wr_addr[OffsetW+:TenantSelW];
  assign rd_field = (rd_addr[WordW-1-:FieldTagW] == FieldTag);
  assign wr_field = (wr_addr[WordW-1-:FieldTagW] == FieldTag);

  // Global registers and tables
  ud_regs_global #(
      .WordW(WordW)
  ) u_global (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (wr_en && !wr_tenant),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (global_rd_data),
      .rd_hit_o    (global_rd_hit),
      .rd_ro_o     (global_rd_ro),
      .fields_o    (fields_o),
      .wheel_o     (wheel_o),
      .port_evt_i  (port_evt_i),
      .irq_status_i(irq_status),
      .irq_o       (irq_o)
  );

  // Tenant blocks
  for (genvar t = 0; t < TenantBlocks; t++) begin : g_tenant
    if (t < NumTenants) begin : g_block
      ud_regs_tenant #(
          .NumFaultSources(NumFaultSources),
          .Tenant         (t),
          .OffsetW        (OffsetW)
      ) u_tenant (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .wr_en_i      (wr_en && wr_tenant && (wr_tenant_sel == TenantSelW'(t))),
          .wr_offset_i  (wr_addr[OffsetW-1:0]),
          .wr_data_i    (wr_data),
          .rd_offset_i  (rd_addr[OffsetW-1:0]),
          .rd_data_o    (tenant_rd_data[t]),
          .rd_hit_o     (tenant_rd_hit[t]),
          .rd_ro_o      (tenant_rd_ro[t]),
          .rd_lock_o    (tenant_rd_lock[t]),
          .msg_start_i  (msg_start_i),
          .slot_busy_i  (slot_busy_i[t]),
          .field_valid_i(field_valid),
          .cfg_o        (tenant_cfg_o[t]),
          .desc_o       (desc_o[t]),
          .live_o       (live[t]),
          .irq_o        (irq_status[t]),
          .fault_i      (fault_i),
          .sched_evt_i  (sched_evt_i[t]),
          .egress_evt_i (egress_evt_i[t])
      );
    end else begin : g_no_block
      assign tenant_rd_data[t] = '0;
      assign tenant_rd_hit[t]  = 1'b0;
      assign tenant_rd_ro[t]   = 1'b0;
      assign tenant_rd_lock[t] = 1'b0;
    end
  end

  // Valid fields of every type
  for (genvar y = 0; y < NumTypes; y++) begin : g_type
    for (genvar f = 0; f < NumFields; f++) begin : g_field
      assign field_valid[y][f] = fields_o[y][f].valid;
    end
  end

  // Lock field types that a model in use subscribes to
  always_comb begin
    type_locked = '0;
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < 2; s++) begin
        if (live[t][s]) begin
          type_locked |= desc_o[t][s].type_mask;
        end
      end
    end
  end

  // Select the read response
  always_comb begin
    if (rd_tenant) begin
      rd_data = tenant_rd_data[rd_tenant_sel];
      rd_hit  = tenant_rd_hit[rd_tenant_sel];
      rd_ro   = tenant_rd_ro[rd_tenant_sel];
      rd_lock = tenant_rd_lock[rd_tenant_sel];
    end else begin
      rd_data = global_rd_data;
      rd_hit  = global_rd_hit;
      rd_ro   = global_rd_ro;
      rd_lock = rd_field && type_locked[rd_addr[FeatW+:TypeW]];
    end
  end

  // Refuse a field write while a message of its type is parsed
  assign refuse = wr_field && type_busy_i[wr_addr[FeatW+:TypeW]];

  // Table load port
  ud_regs_load u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .awvalid_i      (awvalid_i),
      .awready_o      (awready_o),
      .awaddr_i       (awaddr_i),
      .awlen_i        (awlen_i),
      .awsize_i       (awsize_i),
      .awburst_i      (awburst_i),
      .awid_i         (awid_i),
      .wvalid_i       (wvalid_i),
      .wready_o       (wready_o),
      .wdata_i        (wdata_i),
      .wstrb_i        (wstrb_i),
      .wlast_i        (wlast_i),
      .bvalid_o       (bvalid_o),
      .bready_i       (bready_i),
      .bresp_o        (bresp_o),
      .bid_o          (bid_o),
      .row_wr_o       (row_wr_o),
      .row_wr_ready_i (row_wr_ready_i),
      .tree_wr_o      (tree_wr_o),
      .leaf_wr_o      (leaf_wr_o),
      .leaf_wr_ready_i(leaf_wr_ready_i)
  );

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (NumTenants <= TenantBlocks)
    else $fatal(1, "ud_regs: more tenants than register blocks");
  end

  a_field_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en && wr_field |-> !type_busy_i[wr_addr[FeatW+:TypeW]]
      && !type_locked[wr_addr[FeatW+:TypeW]])
  else $error("ud_regs: field entry written while its type is in use");

  a_irq_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !irq_o && !pslverr_o && !pready_o)
  else $error("ud_regs: output active in reset");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
