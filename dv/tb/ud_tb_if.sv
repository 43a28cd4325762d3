// Testbench port bundle

interface ud_tb_if
  import ud_pkg::*;
(
    input logic clk
);
  logic                             rst_n;
  longint unsigned                  cycle;

  // Feed
  logic                             feed_tvalid;
  logic            [     FeedW-1:0] feed_tdata;
  logic            [ FeedKeepW-1:0] feed_tkeep;
  logic                             feed_tlast;
  logic                             feed_tuser;

  // Decisions
  logic                             dec_tvalid;
  logic                             dec_tready;
  logic            [      DecW-1:0] dec_tdata;
  logic                             dec_tlast;
  logic            [  DecUserW-1:0] dec_tuser;
  logic            [  DecDestW-1:0] dec_tdest;

  // Control
  logic                             apb_psel;
  logic                             apb_penable;
  logic                             apb_pwrite;
  logic            [  ApbAddrW-1:0] apb_paddr;
  logic            [  ApbDataW-1:0] apb_pwdata;
  logic            [           3:0] apb_pstrb;
  logic            [           2:0] apb_pprot;
  logic                             apb_pready;
  logic            [  ApbDataW-1:0] apb_prdata;
  logic                             apb_pslverr;

  // Table load
  logic                             load_awvalid;
  logic                             load_awready;
  logic            [  AxiAddrW-1:0] load_awaddr;
  logic            [           7:0] load_awlen;
  logic            [           2:0] load_awsize;
  logic            [           1:0] load_awburst;
  logic            [    AxiIdW-1:0] load_awid;
  logic                             load_wvalid;
  logic                             load_wready;
  logic            [  AxiDataW-1:0] load_wdata;
  logic            [AxiDataW/8-1:0] load_wstrb;
  logic                             load_wlast;
  logic                             load_bvalid;
  logic                             load_bready;
  logic            [           1:0] load_bresp;
  logic            [    AxiIdW-1:0] load_bid;

  logic                             irq;

  // Outputs as they stood just before each edge
  clocking sampled @(posedge clk);
    input rst_n, dec_tvalid, dec_tdata, dec_tlast, dec_tuser, dec_tdest;
    input apb_pready, apb_prdata, apb_pslverr;
    input load_awready, load_wready, load_bvalid, load_bresp, load_bid;
    input irq;
  endclocking
endinterface
