// Output arbiter

module ud_egress_arbiter
  import ud_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [NumTenants-1:0]              urgent_i,
    input  logic [NumTenants-1:0]              weighted_i,
    input  logic [NumTenants-1:0][WeightW-1:0] weight_i,
    input  logic                               granted_i,
    output logic [NumTenants-1:0]              grant_o,
    output logic [   TenantW-1:0]              grant_tenant_o
);

  logic [TenantW-1:0] urgent_ptr_q;
  logic [TenantW-1:0] weighted_ptr_q;
  logic [WeightW-1:0] weighted_used_q;
  logic [WeightW-1:0] weighted_used;
  logic [WeightW-1:0] grant_weight;

  // Pick the urgent class while it has a request
  always_comb begin
    if (urgent_i != '0) begin
      grant_o = rotate_first(urgent_i, urgent_ptr_q);
    end else begin
      grant_o = rotate_first(weighted_i, weighted_ptr_q);
    end
    grant_tenant_o = '0;
    for (int t = 0; t < NumTenants; t++) begin
      if (grant_o[t]) begin
        grant_tenant_o = TenantW'(t);
      end
    end
  end

  assign grant_weight  = (weight_i[grant_tenant_o] == '0) ? WeightW'(1) : weight_i[grant_tenant_o];
  assign weighted_used = (grant_tenant_o == weighted_ptr_q) ? weighted_used_q + 1'b1 : WeightW'(1);

  // Move the pointer of the class that was served
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_ptr_q    <= '0;
      weighted_ptr_q  <= '0;
      weighted_used_q <= '0;
    end else if (granted_i) begin
      if (urgent_i != '0) begin
        urgent_ptr_q <= grant_tenant_o + 1'b1;
      end else if (weighted_used >= grant_weight) begin
        weighted_ptr_q  <= grant_tenant_o + 1'b1;
        weighted_used_q <= '0;
      end else begin
        weighted_ptr_q  <= grant_tenant_o;
        weighted_used_q <= weighted_used;
      end
    end
  end

  // First set bit at or after a start position, wrapping around
  function automatic logic [NumTenants-1:0] rotate_first(logic [NumTenants-1:0] set,
                                                         logic [TenantW-1:0] start);
    logic found;
    rotate_first = '0;
    found = 1'b0;
    for (int o = 0; o < NumTenants; o++) begin
      logic [TenantW-1:0] t;
      t = start + TenantW'(o);
      if (!found && set[t]) begin
        rotate_first[t] = 1'b1;
        found = 1'b1;
      end
    end
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  initial begin
    if (NumTenants != 2 ** TenantW)
      $fatal(1, "ud_egress_arbiter: tenant count must be a power of two");
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("ud_egress_arbiter: two tenants granted");

  a_grant_in_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_o & ~((urgent_i != '0) ? urgent_i : weighted_i)) == '0)
  else $error("ud_egress_arbiter: grant outside the class being served");

  a_grant_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (urgent_i | weighted_i) != '0 |-> grant_o != '0)
  else $error("ud_egress_arbiter: requests left without a grant");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
