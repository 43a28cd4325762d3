// Comparator bank partition proof

module ud_formal_cmp
  import ud_pkg::*;
(
    input logic                                         clk_i,
    input ud_grant_t                                    grant_i,
    input ud_fvec_t   [2*NumTenants-1:0]                opvec_i,
    input ud_part_t   [  NumTenants-1:0]                part_i,
    input logic       [2*NumTenants-1:0][NumFields-1:0] feature_mask_i,
    input ud_row_wr_t                                   row_wr_i
);

  logic                         rst_n;
  logic                         started_q = 1'b0;
  logic                         row_wr_ready;
  logic                         host_claim;
  ud_merge_t                    merge;
  ud_fault_t                    fault;

  // Grants two cycles back
  logic      [1:0]              valid_q;
  logic      [1:0]              in_part_q;
  logic      [1:0][TenantW-1:0] tenant_q;
  logic      [1:0][   RowW-1:0] row_q;
  logic                         in_part;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  ud_cmp_bank #(
      .Bank(0)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .grant_i       (grant_i),
      .opvec_i       (opvec_i),
      .part_i        (part_i),
      .feature_mask_i(feature_mask_i),
      .row_wr_i      (row_wr_i),
      .row_wr_ready_o(row_wr_ready),
      .host_claim_o  (host_claim),
      .merge_o       (merge),
      .fault_o       (fault)
  );

  assign in_part = (grant_i.row >= part_i[grant_i.tenant].row_lo)
      && (grant_i.row <= part_i[grant_i.tenant].row_hi);

  // Follow grants to their merge
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], grant_i.valid};
    end
    in_part_q <= {in_part_q[0], in_part};
    tenant_q  <= {tenant_q[0], grant_i.tenant};
    row_q     <= {row_q[0], grant_i.row};
  end

  always_comb begin
    if (rst_n) begin
      // The node RAM reads only rows of the granted tenant's partition
      p_read_in_part : assert (!(u_dut.ram_en && !u_dut.ram_we) || (grant_i.valid && in_part));

      // A host write never takes a granted cycle
      p_write_free : assert (!row_wr_ready || !grant_i.valid);

      // Every grant merges two cycles later under its own tenant
      p_merge : assert (merge.valid == valid_q[1] && (!merge.valid || merge.tenant == tenant_q[1]));

      // A row outside the partition merges as a row fault that changes no leaf vector
      p_outside_faults :
      assert (!(valid_q[1] && !in_part_q[1]) || (merge.fault && fault.valid
          && fault.cause == FaultRow && fault.tenant == tenant_q[1]
          && fault.addr == 16'(row_q[1]) && merge.tree_valid == '0));
      p_clean_inside : assert (!(merge.valid && !merge.fault) || in_part_q[1]);
    end
  end

endmodule
