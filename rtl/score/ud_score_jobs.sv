// Job admission, ranking and adder entry

module ud_score_jobs
  import ud_pkg::*;
#(
    parameter int unsigned TenantJobs = 2,
    parameter int unsigned NumJobs    = TenantJobs * NumTenants,
    parameter int unsigned JobW       = $clog2(NumJobs)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [NumTenants-1:0]              req_valid_i,
    input  logic [NumTenants-1:0]              req_urgent_i,
    input  logic [   NumJobs-1:0]              done_i,
    output logic [NumTenants-1:0]              ready_o,
    output logic [   NumJobs-1:0]              load_o,
    output logic [   NumJobs-1:0]              valid_o,
    output logic [   NumJobs-1:0]              urgent_o,
    output logic [   NumJobs-1:0][NumJobs-1:0] beats_o,
    output logic [   NumJobs-1:0]              leave_o,
    output logic [      JobW-1:0]              leave_job_o
);

  logic [   NumJobs-1:0]                 valid_q;
  logic [   NumJobs-1:0]                 urgent_q;
  logic [   NumJobs-1:0][   NumJobs-1:0] older_q;
  logic [   TenantW-1:0]                 last_q;

  logic [NumTenants-1:0]                 admit;
  logic [NumTenants-1:0]                 tenant_urgent;
  logic [   NumJobs-1:0]                 held_urgent;
  logic [   NumJobs-1:0]                 read_urgent;
  logic [NumTenants-1:0]                 after_last;
  logic [NumTenants-1:0][NumTenants-1:0] tie_first;
  logic [NumTenants-1:0]                 first;
  logic [   TenantW-1:0]                 first_index;
  logic [   NumJobs-1:0][   NumJobs-1:0] older_d;
  logic [   NumJobs-1:0][   NumJobs-1:0] beats_held;
  logic [   NumJobs-1:0]                 order_blocked;
  logic [   NumJobs-1:0]                 finish_ready;

  // ---------------------------------------------------------------------------
  // Admission into the tenant's own jobs

  // Offer a job while one of the tenant's own is idle. A job that leaves in this cycle is not
  // counted, to keep the ready flag a function of the tenant's job flops alone.
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      ready_o[t] = 1'b0;
      for (int s = 0; s < TenantJobs; s++) begin
        if (!valid_q[t*TenantJobs+s]) begin
          ready_o[t] = 1'b1;
        end
      end
    end
  end

  assign admit = req_valid_i & ready_o;

  // Load the lowest idle job of the tenant
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      logic found;
      found = 1'b0;
      for (int s = 0; s < TenantJobs; s++) begin
        load_o[t*TenantJobs+s] = admit[t] && !valid_q[t*TenantJobs+s] && !found;
        found = found || !valid_q[t*TenantJobs+s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ranking: urgent tenants first, then the oldest admission

  // Rank every job of a tenant urgent while any of them holds an urgent request, because the
  // older ones must leave first
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      tenant_urgent[t] = 1'b0;
      for (int s = 0; s < TenantJobs; s++) begin
        if (valid_q[t*TenantJobs+s] && urgent_q[t*TenantJobs+s]) begin
          tenant_urgent[t] = 1'b1;
        end
      end
      for (int s = 0; s < TenantJobs; s++) begin
        held_urgent[t*TenantJobs+s] = tenant_urgent[t];
        read_urgent[t*TenantJobs+s] = load_o[t*TenantJobs+s] ? req_urgent_i[t] : tenant_urgent[t];
      end
    end
  end

  // Order the tenants admitted in one cycle round robin, starting after the tenant that came
  // first in the last cycle with an admission
  assign after_last = {NumTenants{1'b1}} << (32'(last_q) + 1);

  always_comb begin
    for (int a = 0; a < NumTenants; a++) begin
      for (int c = 0; c < NumTenants; c++) begin
        tie_first[a][c] = (after_last[a] && !after_last[c])
            || ((after_last[a] == after_last[c]) && (a < c));
      end
    end
  end

  // Find the tenant admitted first in that order
  assign first = ((admit & after_last) != '0) ? lowest_one(admit & after_last) : lowest_one(admit);

  always_comb begin
    first_index = '0;
    for (int t = 0; t < NumTenants; t++) begin
      if (first[t]) begin
        first_index = TenantW'(t);
      end
    end
  end

  // Age every job loaded now below the others, and those loaded together by the round robin
  always_comb begin
    for (int ti = 0; ti < NumTenants; ti++) begin
      for (int si = 0; si < TenantJobs; si++) begin
        for (int tk = 0; tk < NumTenants; tk++) begin
          for (int sk = 0; sk < TenantJobs; sk++) begin
            int i;
            int k;
            i = ti * TenantJobs + si;
            k = tk * TenantJobs + sk;
            if (i == k) begin
              older_d[i][k] = 1'b0;
            end else if (load_o[i] && load_o[k]) begin
              older_d[i][k] = tie_first[ti][tk];
            end else if (load_o[i]) begin
              older_d[i][k] = 1'b0;
            end else if (load_o[k]) begin
              older_d[i][k] = 1'b1;
            end else begin
              older_d[i][k] = older_q[i][k];
            end
          end
        end
      end
    end
  end

  // Rank the jobs at the leaf reads, with the requests loaded in this cycle, and at the adder
  // entry, which sees the job flops alone
  always_comb begin
    for (int i = 0; i < NumJobs; i++) begin
      for (int k = 0; k < NumJobs; k++) begin
        beats_o[i][k] = (read_urgent[i] && !read_urgent[k])
            || ((read_urgent[i] == read_urgent[k]) && older_d[i][k]);
        beats_held[i][k] = (held_urgent[i] && !held_urgent[k])
            || ((held_urgent[i] == held_urgent[k]) && older_q[i][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder entry, one job a cycle and a tenant's jobs in admission order

  // Hold a job behind an older job of its tenant
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < TenantJobs; s++) begin
        order_blocked[t*TenantJobs+s] = 1'b0;
        for (int o = 0; o < TenantJobs; o++) begin
          if ((o != s) && valid_q[t*TenantJobs+o] && older_q[t*TenantJobs+o][t*TenantJobs+s]) begin
            order_blocked[t*TenantJobs+s] = 1'b1;
          end
        end
      end
    end
  end

  assign finish_ready = valid_q & done_i & ~order_blocked;

  // Let the highest ranked ready job enter
  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      leave_o[j] = finish_ready[j];
      for (int k = 0; k < NumJobs; k++) begin
        if ((k != j) && finish_ready[k] && !beats_held[j][k]) begin
          leave_o[j] = 1'b0;
        end
      end
    end
  end

  // Encode the leaving job
  always_comb begin
    leave_job_o = '0;
    for (int j = 0; j < NumJobs; j++) begin
      if (leave_o[j]) begin
        leave_job_o = leave_job_o | JobW'(j);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job flags

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      urgent_q <= '0;
      older_q  <= '0;
      last_q   <= TenantW'(NumTenants - 1);
    end else begin
      older_q <= older_d;
      for (int t = 0; t < NumTenants; t++) begin
        for (int s = 0; s < TenantJobs; s++) begin
          if (load_o[t*TenantJobs+s]) begin
            valid_q[t*TenantJobs+s]  <= 1'b1;
            urgent_q[t*TenantJobs+s] <= req_urgent_i[t];
          end else if (leave_o[t*TenantJobs+s]) begin
            valid_q[t*TenantJobs+s] <= 1'b0;
          end
        end
      end
      if (admit != '0) begin
        last_q <= first_index;
      end
    end
  end

  assign valid_o  = valid_q;
  assign urgent_o = urgent_q;

  // Lowest set bit of a tenant set
  function automatic logic [NumTenants-1:0] lowest_one(logic [NumTenants-1:0] set);
    return set & (~set + NumTenants'(1));
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET

  for (genvar t = 0; t < NumTenants; t++) begin : g_check_tenant
    a_load_own :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (load_o[t*TenantJobs+:TenantJobs] != '0) == (req_valid_i[t] && ready_o[t]))
    else $error("ud_score_jobs: request of tenant %0d not taken into its own job", t);

    a_load_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        load_o[t*TenantJobs+:TenantJobs]
    ))
    else $error("ud_score_jobs: tenant %0d loaded two jobs at once", t);

    a_ready_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_o[t] |-> !(&valid_q[t*TenantJobs+:TenantJobs]))
    else $error("ud_score_jobs: tenant %0d ready with every job busy", t);
  end

  for (genvar j = 0; j < NumJobs; j++) begin : g_check_job
    a_load_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_o[j] |-> !valid_q[j])
    else $error("ud_score_jobs: request loaded into busy job %0d", j);

    a_leave_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leave_o[j] |-> !order_blocked[j])
    else $error("ud_score_jobs: job %0d leaves ahead of an older job of its tenant", j);

    for (genvar k = 0; k < NumJobs; k++) begin : g_pair
      if (k != j) begin : g_other
        a_age_order :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            valid_q[j] && valid_q[k] |-> older_q[j][k] != older_q[k][j])
        else $error("ud_score_jobs: jobs %0d and %0d have no age order", j, k);
      end
    end
  end

  a_one_leaving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(leave_o))
  else $error("ud_score_jobs: two jobs enter the cross-bank adder");

  a_leave_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (finish_ready != '0) |-> (leave_o != '0))
  else $error("ud_score_jobs: no job enters the cross-bank adder while one is ready");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
