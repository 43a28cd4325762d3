// APB4 slave front end

module ud_regs_apb
  import ud_pkg::*;
#(
    parameter int unsigned WordW = ApbAddrW - 2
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
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // Decode of the setup-phase address
    output logic [   WordW-1:0] rd_addr_o,
    input  logic [ApbDataW-1:0] rd_data_i,
    input  logic                rd_hit_i,
    input  logic                rd_ro_i,
    input  logic                rd_lock_i,

    // Refusal decided in the access phase
    input logic refuse_i,

    // Register write
    output logic                wr_en_o,
    output logic [   WordW-1:0] wr_addr_o,
    output logic [ApbDataW-1:0] wr_data_o
);

  logic                setup;
  logic                access;
  logic                access_q;
  logic                write_q;
  logic                error_q;
  logic [   WordW-1:0] addr_q;
  logic [ApbDataW-1:0] rdata_q;
  logic                refused;

  assign setup     = psel_i && !penable_i;
  assign access    = psel_i && penable_i;
  assign rd_addr_o = paddr_i[ApbAddrW-1:2];

  // Decode in the setup phase
  // The access phase always follows its setup phase directly because the slave adds no wait
  // states, so the read mux and the error checks get a full cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      write_q  <= 1'b0;
      error_q  <= 1'b0;
    end else begin
      access_q <= setup;
      write_q  <= setup && pwrite_i;
      error_q  <= setup && (!rd_hit_i || (pwrite_i && (rd_ro_i || rd_lock_i || (pstrb_i != '1))));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q  <= '0;
      rdata_q <= '0;
    end else if (setup) begin
      addr_q  <= rd_addr_o;
      rdata_q <= pwrite_i ? '0 : rd_data_i;
    end
  end

  // Complete the access
  assign refused   = error_q || (write_q && refuse_i);

  // An access phase without a registered setup phase had its setup phase in reset, and is refused.
  assign pready_o  = rst_ni;
  assign prdata_o  = rdata_q;
  assign pslverr_o = access_q ? refused : access && rst_ni;

  assign wr_en_o   = access && access_q && write_q && !refused;
  assign wr_addr_o = addr_q;
  assign wr_data_o = pwdata_i;

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(setup) || !$past(rst_ni))
  else $error("ud_regs_apb: access phase without its setup phase");

  a_setup_to_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access)
  else $error("ud_regs_apb: setup phase not followed by its access phase");

  a_stable_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  )) && $stable(
      pstrb_i
  ))
  else $error("ud_regs_apb: request changed between setup and access");

  a_ready :
  assert property (@(posedge clk_i) access |-> pready_o == rst_ni)
  else $error("ud_regs_apb: pready low in an access phase");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
