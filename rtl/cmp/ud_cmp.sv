// Comparator array

module ud_cmp
  import ud_pkg::*;
#(
    parameter type grant_t = ud_grant_t,
    parameter type merge_t = ud_merge_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  grant_t                        grant_i       [  NumBanks],
    input  ud_fvec_t                      opvec_i       [NumTenants][2],
    input  ud_tenant_cfg_t                tenant_cfg_i  [NumTenants],
    input  ud_desc_t                      desc_i        [NumTenants][2],
    input  ud_row_wr_t                    row_wr_i,
    output logic                          row_wr_ready_o,
    output logic           [NumBanks-1:0] host_claim_o,
    output merge_t                        merge_o       [  NumBanks],
    output ud_fault_t                     fault_o       [  NumBanks]
);

  ud_fvec_t [2*NumTenants-1:0]                opvec;
  ud_part_t [  NumTenants-1:0]                part;
  logic     [2*NumTenants-1:0][NumFields-1:0] feature_mask;
  logic     [    NumBanks-1:0]                bank_wr_ready;

  // Flatten the tenant inputs, indexed by tenant then port or model slot
  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    assign part[t] = tenant_cfg_i[t].part;
    for (genvar s = 0; s < 2; s++) begin : g_slot
      assign opvec[2*t+s] = opvec_i[t][s];
      assign feature_mask[2*t+s] = desc_i[t][s].feature_mask;
    end
  end

  // Banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    ud_cmp_bank #(
        .grant_t(grant_t),
        .merge_t(merge_t),
        .Bank   (b)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .grant_i       (grant_i[b]),
        .opvec_i       (opvec),
        .part_i        (part),
        .feature_mask_i(feature_mask),
        .row_wr_i      (row_wr_i),
        .row_wr_ready_o(bank_wr_ready[b]),
        .host_claim_o  (host_claim_o[b]),
        .merge_o       (merge_o[b]),
        .fault_o       (fault_o[b])
    );
  end

  assign row_wr_ready_o = |bank_wr_ready;

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_one_bank_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_wr_ready))
  else $error("ud_cmp: row write accepted by more than one bank");

  a_one_claim_per_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(host_claim_o))
  else $error("ud_cmp: host claim on more than one bank");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
