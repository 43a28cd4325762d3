// Bank arbiter

module ud_sched_bank
  import ud_pkg::*;
#(
    localparam int unsigned WheelW = $clog2(WheelSlots)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  ud_wheel_bank_t                               wheel_i,
    input  logic           [NumTenants-1:0]              ready_i,
    input  logic           [NumTenants-1:0]              prefix_ready_i,
    input  logic           [NumTenants-1:0]              backlogged_i,
    input  logic           [NumTenants-1:0][WeightW-1:0] weight_i,
    input  logic                                         hold_i,
    input  logic                                         wheel_hold_i,
    output logic                                         grant_o,
    output logic           [   TenantW-1:0]              grant_tenant_o,
    output logic                                         grant_prefix_o,
    output logic           [    WheelW-1:0]              wheel_pos_o,
    output logic           [NumTenants-1:0]              has_slot_o
);

  typedef enum logic [2:0] {
    GrantNone,
    GrantReserved,
    GrantPrefix,
    GrantOwner,
    GrantDeficit
  } grant_kind_e;

  logic        [    WheelW-1:0]              wheel_pos_q;
  logic        [NumTenants-1:0]              has_slot_q;
  logic        [NumTenants-1:0][WeightW-1:0] deficit_q;
  logic        [NumTenants-1:0][WeightW-1:0] deficit_d;
  logic        [   TenantW-1:0]              deficit_last_q;

  ud_wheel_t                                 wheel_slot;
  logic        [NumTenants-1:0]              has_slot;
  logic        [NumTenants-1:0]              owner;
  logic        [NumTenants-1:0]              backlogged;
  logic        [NumTenants-1:0]              full_cand;
  logic        [NumTenants-1:0]              owner_cand;
  logic        [NumTenants-1:0]              prefix_cand;
  logic        [NumTenants-1:0]              deficit_ready;
  logic        [NumTenants-1:0]              deficit_credit;
  logic        [NumTenants-1:0]              deficit_cand;
  logic                                      refill;
  logic        [   TenantW-1:0]              deficit_pick;
  grant_kind_e                               kind;
  logic        [NumTenants-1:0][WeightW-1:0] quantum;

  // Lowest requester above last, else the lowest requester
  function automatic logic [TenantW-1:0] round_robin(logic [NumTenants-1:0] request,
                                                     logic [TenantW-1:0] last);
    logic [NumTenants-1:0] above;
    logic [TenantW-1:0] pick_above;
    logic [TenantW-1:0] pick_any;
    for (int t = 0; t < NumTenants; t++) begin
      above[t] = request[t] && (t > 32'(last));
    end
    pick_above = '0;
    pick_any   = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (above[t]) begin
        pick_above = TenantW'(t);
      end
      if (request[t]) begin
        pick_any = TenantW'(t);
      end
    end
    return (above != '0) ? pick_above : pick_any;
  endfunction

  // Read the wheel
  assign wheel_slot = wheel_i[wheel_pos_q];

  always_comb begin
    has_slot = '0;
    for (int i = 0; i < WheelSlots; i++) begin
      if (wheel_i[i].valid) begin
        has_slot[wheel_i[i].tenant] = 1'b1;
      end
    end
  end

  // Classify the tenants
  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    assign owner[t] = wheel_slot.valid && (32'(wheel_slot.tenant) == t);
    assign backlogged[t] = backlogged_i[t] || !has_slot_q[t];
    assign quantum[t] = (weight_i[t] == '0) ? WeightW'(1) : weight_i[t];
  end

  // A tenant inside its share is served only in its own slots, so others never move its timing.
  // A backlogged owner still takes its own slot, and only the slots their owners leave go round.
  assign full_cand = ~backlogged & owner & ready_i;
  assign prefix_cand = ~backlogged & owner & prefix_ready_i & ~ready_i;
  assign owner_cand = backlogged & owner & ready_i;
  assign deficit_ready = backlogged & ready_i;

  for (genvar t = 0; t < NumTenants; t++) begin : g_credit
    assign deficit_credit[t] = deficit_ready[t] && (deficit_q[t] != '0);
  end

  // Start a new round when no ready tenant has credit left
  assign refill = (deficit_credit == '0);
  assign deficit_cand = refill ? deficit_ready : deficit_credit;
  assign deficit_pick = round_robin(deficit_cand, deficit_last_q);

  // A host claim takes the whole cycle, then the slot owner, its prefix pass and the backlogged
  always_comb begin
    kind           = GrantNone;
    grant_tenant_o = '0;
    if (hold_i) begin
      kind = GrantNone;
    end else if (full_cand != '0) begin
      kind           = GrantReserved;
      grant_tenant_o = wheel_slot.tenant;
    end else if (prefix_cand != '0) begin
      kind           = GrantPrefix;
      grant_tenant_o = wheel_slot.tenant;
    end else if (owner_cand != '0) begin
      kind           = GrantOwner;
      grant_tenant_o = wheel_slot.tenant;
    end else if (deficit_cand != '0) begin
      kind           = GrantDeficit;
      grant_tenant_o = deficit_pick;
    end
  end

  assign grant_o = kind != GrantNone;
  assign grant_prefix_o = kind == GrantPrefix;
  assign wheel_pos_o = wheel_pos_q;
  assign has_slot_o = has_slot_q;

  // Advance the wheel and track which tenants own slots. Every bank's wheel stands still in a
  // cycle that any bank gives to a host claim, so the wheels stay in step and every tenant's slots
  // move one cycle later together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_pos_q <= '0;
      has_slot_q  <= '0;
    end else begin
      if (!wheel_hold_i) begin
        wheel_pos_q <= wheel_pos_q + 1'b1;
      end
      has_slot_q <= has_slot;
    end
  end

  // Charge one row per deficit grant and refill at the end of a round, holding every deficit
  // in a claimed cycle
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      logic winner;
      winner = (kind == GrantDeficit) && (32'(grant_tenant_o) == t);
      deficit_d[t] = deficit_q[t];
      if (!backlogged[t]) begin
        deficit_d[t] = '0;
      end else if (kind == GrantDeficit && refill) begin
        deficit_d[t] = quantum[t] - WeightW'(winner);
      end else if (winner) begin
        deficit_d[t] = deficit_q[t] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_last_q <= '0;
      deficit_q      <= '0;
    end else begin
      if (kind == GrantDeficit) begin
        deficit_last_q <= grant_tenant_o;
      end
      if (!hold_i) begin
        deficit_q <= deficit_d;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_hold_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !grant_o)
  else $error("ud_sched_bank: grant in a claimed cycle");

  a_hold_keeps_deficits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |=> $stable(deficit_q))
  else $error("ud_sched_bank: deficits moved in a claimed cycle");

  a_hold_keeps_wheel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wheel_hold_i |=> $stable(wheel_pos_q))
  else $error("ud_sched_bank: wheel moved in a claimed cycle");

  a_hold_in_wheel_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> wheel_hold_i)
  else $error("ud_sched_bank: own claim without the wheel hold");

  a_owner_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_i && ((full_cand | owner_cand) != '0) |-> grant_o && owner[grant_tenant_o])
  else $error("ud_sched_bank: owner with a ready row lost its own slot");

  a_grant_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o |-> (grant_prefix_o ? prefix_ready_i[grant_tenant_o] : ready_i[grant_tenant_o]))
  else $error("ud_sched_bank: grant to tenant %0d without a ready row", grant_tenant_o);

  a_reserved_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o && !backlogged[grant_tenant_o] |-> owner[grant_tenant_o])
  else $error("ud_sched_bank: tenant %0d granted outside its own slot", grant_tenant_o);

  a_prefix_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_prefix_o |-> !backlogged[grant_tenant_o] && !ready_i[grant_tenant_o])
  else $error("ud_sched_bank: prefix grant to a backlogged tenant or one with a ready row");

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_i && ((full_cand | prefix_cand | deficit_ready) != '0) |-> grant_o)
  else $error("ud_sched_bank: eligible row left idle");

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(owner))
  else $error("ud_sched_bank: more than one owner of a wheel slot");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
