// Uppsala-DTE top level

module ud_top
  import ud_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Feed
    input logic                 feed_tvalid,
    input logic [   FeedW-1:0]  feed_tdata,
    input logic [FeedKeepW-1:0] feed_tkeep,
    input logic                 feed_tlast,
    input logic                 feed_tuser,

    // Decisions
    output logic                dec_tvalid,
    input  logic                dec_tready,
    output logic [    DecW-1:0] dec_tdata,
    output logic                dec_tlast,
    output logic [DecUserW-1:0] dec_tuser,
    output logic [DecDestW-1:0] dec_tdest,

    // Control
    input  logic                apb_psel,
    input  logic                apb_penable,
    input  logic                apb_pwrite,
    input  logic [ApbAddrW-1:0] apb_paddr,
    input  logic [ApbDataW-1:0] apb_pwdata,
    input  logic [         3:0] apb_pstrb,
    input  logic [         2:0] apb_pprot,
    output logic                apb_pready,
    output logic [ApbDataW-1:0] apb_prdata,
    output logic                apb_pslverr,

    // Table load
    input  logic                  load_awvalid,
    output logic                  load_awready,
    input  logic [  AxiAddrW-1:0] load_awaddr,
    input  logic [           7:0] load_awlen,
    input  logic [           2:0] load_awsize,
    input  logic [           1:0] load_awburst,
    input  logic [    AxiIdW-1:0] load_awid,
    input  logic                  load_wvalid,
    output logic                  load_wready,
    input  logic [  AxiDataW-1:0] load_wdata,
    input  logic [AxiDataW/8-1:0] load_wstrb,
    input  logic                  load_wlast,
    output logic                  load_bvalid,
    input  logic                  load_bready,
    output logic [           1:0] load_bresp,
    output logic [    AxiIdW-1:0] load_bid,

    output logic irq
);

  localparam int unsigned NumFaultSources = NumBanks + 2;

  // Configuration
  ud_field_row_t   fields          [NumTypes];
  logic [NumTypes-1:0] type_busy;
  ud_tenant_cfg_t  tenant_cfg      [NumTenants];
  ud_desc_t        desc            [NumTenants][2];
  ud_wheel_bank_t  wheel           [NumBanks];

  // Table writes
  ud_row_wr_t      row_wr;
  logic            row_wr_ready;
  ud_tree_wr_t     tree_wr;
  ud_leaf_wr_t     leaf_wr;
  logic            leaf_wr_ready;

  // Datapath
  ud_ing_t         ing;
  ud_port_evt_t    port_evt;
  ud_grant_t       grant           [NumBanks];
  logic [NumBanks-1:0] host_claim;
  ud_fvec_t        opvec           [NumTenants][2];
  ud_merge_t       merge           [NumBanks];
  ud_alloc_t       alloc           [NumTenants];
  ud_exit_req_t    exit_req        [NumBanks][NumSubBanks][LeafReads];
  ud_exit_rsp_t    exit_rsp        [NumBanks][NumSubBanks][LeafReads];
  ud_score_req_t   score_req       [NumTenants];
  logic [NumTenants-1:0] score_ready;
  ud_sums_t        sums;
  ud_dec_t         decision;
  ud_release_t     release_ctx;
  logic [NumTenants-1:0] out_credit;
  logic [NumTenants-1:0] backlogged;
  logic [NumTenants-1:0] queued;
  logic [NumTenants-1:0][1:0] slot_busy;

  // Status
  ud_fault_t       fault           [NumFaultSources];
  ud_fault_t       cmp_fault       [NumBanks];
  ud_sched_evt_t   sched_evt       [NumTenants];
  ud_egress_evt_t  egress_evt      [NumTenants];
  logic            msg_start;

  assign msg_start = (ing.lane[0].valid && ing.lane[0].start)
      || (ing.lane[1].valid && ing.lane[1].start);

  // Message parser
  ud_ingress #(
      .ing_t(ud_ing_t)
  ) u_ingress (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .feed_tvalid_i(feed_tvalid),
      .feed_tdata_i (feed_tdata),
      .feed_tkeep_i (feed_tkeep),
      .feed_tlast_i (feed_tlast),
      .feed_tuser_i (feed_tuser),
      .fields_i     (fields),
      .ing_o        (ing),
      .port_evt_o   (port_evt),
      .type_busy_o  (type_busy)
  );

  // Contexts and bank scheduling
  ud_sched #(
      .ing_t      (ud_ing_t),
      .grant_t    (ud_grant_t),
      .merge_t    (ud_merge_t),
      .score_req_t(ud_score_req_t)
  ) u_sched (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ing_i        (ing),
      .tenant_cfg_i (tenant_cfg),
      .desc_i       (desc),
      .wheel_i      (wheel),
      .row_wr_i     (row_wr),
      .row_wr_ready_i(row_wr_ready),
      .host_claim_i (host_claim),
      .grant_o      (grant),
      .opvec_o      (opvec),
      .merge_i      (merge),
      .alloc_o      (alloc),
      .score_req_o  (score_req),
      .score_ready_i(score_ready),
      .release_i    (release_ctx),
      .out_credit_i (out_credit),
      .backlogged_o (backlogged),
      .queued_o     (queued),
      .slot_busy_o  (slot_busy),
      .fault_o      (fault[NumBanks]),
      .evt_o        (sched_evt)
  );

  // Comparator banks
  ud_cmp #(
      .grant_t(ud_grant_t),
      .merge_t(ud_merge_t)
  ) u_cmp (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .grant_i       (grant),
      .opvec_i       (opvec),
      .tenant_cfg_i  (tenant_cfg),
      .desc_i        (desc),
      .row_wr_i      (row_wr),
      .row_wr_ready_o(row_wr_ready),
      .host_claim_o  (host_claim),
      .merge_o       (merge),
      .fault_o       (cmp_fault)
  );

  for (genvar b = 0; b < NumBanks; b++) begin : g_cmp_fault
    assign fault[b] = cmp_fault[b];
  end

  // Leaf vectors
  ud_leafvec #(
      .merge_t(ud_merge_t)
  ) u_leafvec (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .alloc_i   (alloc),
      .merge_i   (merge),
      .exit_req_i(exit_req),
      .exit_rsp_o(exit_rsp)
  );

  // Leaf fetch and class sums
  ud_score #(
      .score_req_t(ud_score_req_t),
      .sums_t     (ud_sums_t)
  ) u_score (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .score_req_i    (score_req),
      .score_ready_o  (score_ready),
      .tenant_cfg_i   (tenant_cfg),
      .desc_i         (desc),
      .frame_i        (ing.frame),
      .tree_wr_i      (tree_wr),
      .leaf_wr_i      (leaf_wr),
      .leaf_wr_ready_o(leaf_wr_ready),
      .exit_req_o     (exit_req),
      .exit_rsp_i     (exit_rsp),
      .sums_o         (sums),
      .fault_o        (fault[NumBanks+1])
  );

  // Top two and fire rule
  ud_decide #(
      .sums_t(ud_sums_t),
      .dec_t (ud_dec_t)
  ) u_decide (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .sums_i (sums),
      .desc_i (desc),
      .frame_i(ing.frame),
      .dec_o  (decision)
  );

  // Output queues and stream
  ud_egress #(
      .dec_t(ud_dec_t)
  ) u_egress (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dec_i       (decision),
      .frame_i     (ing.frame),
      .tenant_cfg_i(tenant_cfg),
      .release_o   (release_ctx),
      .out_credit_o(out_credit),
      .evt_o       (egress_evt),
      .tvalid_o    (dec_tvalid),
      .tready_i    (dec_tready),
      .tdata_o     (dec_tdata),
      .tlast_o     (dec_tlast),
      .tuser_o     (dec_tuser),
      .tdest_o     (dec_tdest)
  );

  // Registers and load port
  ud_regs #(
      .NumFaultSources(NumFaultSources)
  ) u_regs (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (apb_psel),
      .penable_i      (apb_penable),
      .pwrite_i       (apb_pwrite),
      .paddr_i        (apb_paddr),
      .pwdata_i       (apb_pwdata),
      .pstrb_i        (apb_pstrb),
      .pprot_i        (apb_pprot),
      .pready_o       (apb_pready),
      .prdata_o       (apb_prdata),
      .pslverr_o      (apb_pslverr),
      .awvalid_i      (load_awvalid),
      .awready_o      (load_awready),
      .awaddr_i       (load_awaddr),
      .awlen_i        (load_awlen),
      .awsize_i       (load_awsize),
      .awburst_i      (load_awburst),
      .awid_i         (load_awid),
      .wvalid_i       (load_wvalid),
      .wready_o       (load_wready),
      .wdata_i        (load_wdata),
      .wstrb_i        (load_wstrb),
      .wlast_i        (load_wlast),
      .bvalid_o       (load_bvalid),
      .bready_i       (load_bready),
      .bresp_o        (load_bresp),
      .bid_o          (load_bid),
      .irq_o          (irq),
      .fields_o       (fields),
      .type_busy_i    (type_busy),
      .msg_start_i    (msg_start),
      .tenant_cfg_o   (tenant_cfg),
      .desc_o         (desc),
      .wheel_o        (wheel),
      .slot_busy_i    (slot_busy),
      .row_wr_o       (row_wr),
      .row_wr_ready_i (row_wr_ready),
      .tree_wr_o      (tree_wr),
      .leaf_wr_o      (leaf_wr),
      .leaf_wr_ready_i(leaf_wr_ready),
      .fault_i        (fault),
      .port_evt_i     (port_evt),
      .sched_evt_i    (sched_evt),
      .egress_evt_i   (egress_evt)
  );

endmodule
