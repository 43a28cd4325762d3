// Scoring admission arbiter

module ud_sched_admit
  import ud_pkg::*;
#(
    parameter type score_req_t = ud_score_req_t
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic       [NumTenants-1:0]                             valid_i,
    input  ud_tag_t                                                 tag_i      [NumTenants],
    input  logic       [NumTenants-1:0][NumBanks-1:0][NumSlots-1:0] trees_i,
    input  logic       [NumTenants-1:0]                             queued_i,
    input  logic       [NumTenants-1:0]                             reserved_i,
    input  logic                                                    ready_i,
    output score_req_t                                              score_req_o,
    output logic       [NumTenants-1:0]                             take_o
);

  logic [NumTenants-1:0] urgent;
  logic [NumTenants-1:0] pool;
  logic [TenantW-1:0] last_q;
  logic [NumTenants-1:0] after_last;
  logic [NumTenants-1:0] pick;
  logic [TenantW-1:0] pick_index;
  logic picked;

  // Serve tenants inside a reserved share first, which are those with nothing queued. A tenant
  // without wheel slots has no latency to protect, and putting it ahead would starve a queued
  // tenant of the contexts it frees. Tokens compete like records.
  assign urgent = valid_i & ~queued_i & reserved_i;
  assign pool = (urgent != '0) ? urgent : valid_i;

  // Round robin from the tenant after the last one served
  assign after_last = {NumTenants{1'b1}} << (32'(last_q) + 1);

  assign pick = ((pool & after_last) != '0) ? lowest_one(pool & after_last) : lowest_one(pool);
  assign picked = pool != '0;

  always_comb begin
    pick_index = '0;
    for (int t = 0; t < NumTenants; t++) begin
      if (pick[t]) begin
        pick_index = TenantW'(t);
      end
    end
  end

  // Select the request by AND-OR, because the pick arrives late and the tags early
  always_comb begin
    score_req_o        = '0;
    score_req_o.valid  = picked;
    score_req_o.urgent = (pick & ~queued_i & reserved_i) != '0;
    for (int t = 0; t < NumTenants; t++) begin
      score_req_o.tag   = score_req_o.tag | ({$bits(ud_tag_t) {pick[t]}} & tag_i[t]);
      score_req_o.trees = score_req_o.trees | ({$bits(trees_i[t]) {pick[t]}} & trees_i[t]);
    end
  end

  assign take_o = ready_i ? pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= TenantW'(NumTenants - 1);
    end else if (picked && ready_i) begin
      last_q <= pick_index;
    end
  end

  function automatic logic [NumTenants-1:0] lowest_one(logic [NumTenants-1:0] set);
    return set & (~set + NumTenants'(1));
  endfunction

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
