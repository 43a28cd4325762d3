// Leaf fault report

module ud_score_fault
  import ud_pkg::*;
#(
    parameter int unsigned NumSources = NumBanks * NumSubBanks * LeafReads
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ud_fault_t [NumSources-1:0] fault_i,
    output ud_fault_t                  fault_o
);

  logic      [NumTenants-1:0] arriving;
  ud_fault_t [NumTenants-1:0] first;
  logic      [NumTenants-1:0] held_q;
  ud_fault_t [NumTenants-1:0] held_fault_q;
  logic      [NumTenants-1:0] waiting;
  logic      [NumTenants-1:0] after_last;
  logic      [NumTenants-1:0] report;
  logic      [   TenantW-1:0] last_q;
  ud_fault_t                  fault_d;
  ud_fault_t                  fault_q;

  // Pick each tenant's new fault, lowest source first
  always_comb begin
    arriving = '0;
    first    = '0;
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = NumSources - 1; s >= 0; s--) begin
        if (fault_i[s].valid && (fault_i[s].tenant == TenantW'(t))) begin
          arriving[t] = 1'b1;
          first[t]    = fault_i[s];
        end
      end
    end
  end

  // Report one waiting tenant a cycle, round robin from the last one reported
  assign waiting = held_q | arriving;

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      after_last[t] = waiting[t] && (TenantW'(t) > last_q);
    end
  end

  always_comb begin
    report  = '0;
    fault_d = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (after_last != '0 ? after_last[t] : waiting[t]) begin
        report  = NumTenants'(1) << t;
        fault_d = held_q[t] ? held_fault_q[t] : first[t];
      end
    end
  end

  // Hold every fault that is not reported, keeping a tenant's oldest
  // A new fault of a tenant whose held fault is reported in the same cycle is not kept, because
  // the registers keep the first fault until the host clears it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_fault_q <= '0;
      last_q       <= '0;
      fault_q      <= '0;
    end else begin
      fault_q <= fault_d;
      if (fault_d.valid) begin
        last_q <= fault_d.tenant;
      end
      for (int t = 0; t < NumTenants; t++) begin
        if (report[t]) begin
          held_q[t] <= 1'b0;
        end else if (arriving[t] && !held_q[t]) begin
          held_q[t]       <= 1'b1;
          held_fault_q[t] <= first[t];
        end
      end
    end
  end

  assign fault_o = fault_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET

  // Report a new fault at once or hold it
  for (genvar t = 0; t < NumTenants; t++) begin : g_check
    a_fault_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) arriving[t] && !report[t] |=> held_q[t])
    else $error("ud_score_fault: tenant %0d lost a leaf fault", t);

    a_held_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q[t] |-> ##[0:NumTenants-1] report[t])
    else $error("ud_score_fault: tenant %0d held a leaf fault too long", t);
  end

  a_one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(report))
  else $error("ud_score_fault: more than one report in a cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
