// Scoring admission arbiter

module ud_sched_admit
  import ud_pkg::*;
#(
    parameter type score_req_t = ud_score_req_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic       [NumTenants-1:0] valid_i,
    input  ud_tag_t                     tag_i       [NumTenants],
    input  logic       [NumTenants-1:0] backlogged_i,
    input  logic       [NumTenants-1:0] reserved_i,
    input  logic                        ready_i,
    output score_req_t                  score_req_o,
    output logic       [NumTenants-1:0] take_o
);

  logic [NumTenants-1:0] urgent;
  logic [NumTenants-1:0] pool;
  logic [TenantW-1:0] last_q;
  logic [TenantW-1:0] pick;
  logic picked;

  // Serve tenants inside a reserved share first. A tenant without wheel slots has no latency to
  // protect, and putting it ahead would starve a backlogged tenant of the contexts it frees.
  assign urgent = valid_i & ~backlogged_i & reserved_i;
  assign pool   = (urgent != '0) ? urgent : valid_i;

  // Round robin from the tenant after the last one served
  always_comb begin
    pick   = '0;
    picked = 1'b0;
    for (int i = NumTenants; i >= 1; i--) begin
      if (pool[TenantW'(32'(last_q)+i)]) begin
        pick   = TenantW'(32'(last_q) + i);
        picked = 1'b1;
      end
    end
  end

  always_comb begin
    score_req_o        = '0;
    score_req_o.valid  = picked;
    score_req_o.urgent = picked && !backlogged_i[pick];
    score_req_o.tag    = tag_i[pick];
  end

  assign take_o = (picked && ready_i) ? NumTenants'(1) << pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= TenantW'(NumTenants - 1);
    end else if (picked && ready_i) begin
      last_q <= pick;
    end
  end

  // Rotating by wrap-around of the tenant index needs a power-of-two tenant count
  if ((NumTenants & (NumTenants - 1)) != 0) begin : g_bad_count
    $error("ud_sched_admit: tenant count %0d is not a power of two", NumTenants);
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_o))
  else $error("ud_sched_admit: two admissions in one cycle");

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_o & ~valid_i) == '0)
  else $error("ud_sched_admit: admission without a request");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
