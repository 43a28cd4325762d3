// Bank arbiter checks

module ud_sched_bank_sva
  import ud_pkg::*;
#(
    localparam int unsigned WheelW = $clog2(WheelSlots)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input ud_wheel_bank_t                  wheel_i,
    input logic           [NumTenants-1:0] ready_i,
    input logic           [NumTenants-1:0] prefix_ready_i,
    input logic           [NumTenants-1:0] backlogged_i,
    input logic                            hold_i,
    input logic                            wheel_hold_i,
    input logic                            grant_o,
    input logic           [   TenantW-1:0] grant_tenant_o,
    input logic                            grant_prefix_o,
    input logic           [    WheelW-1:0] wheel_pos_o,
    input logic           [NumTenants-1:0] has_slot_o
);

  logic      [    WheelW-1:0] position_q;
  logic      [NumTenants-1:0] owned_q;
  logic      [NumTenants-1:0] owned;
  logic      [NumTenants-1:0] backlogged;
  ud_wheel_t                  slot;

  // Follow the wheel from slot 0 after reset, standing still in cycles that any bank's claim takes
  always_comb begin
    owned = '0;
    for (int i = 0; i < WheelSlots; i++) begin
      if (wheel_i[i].valid) begin
        owned[wheel_i[i].tenant] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      owned_q    <= '0;
    end else begin
      if (!wheel_hold_i) begin
        position_q <= position_q + 1'b1;
      end
      owned_q <= owned;
    end
  end

  assign backlogged = backlogged_i | ~owned_q;
  assign slot = wheel_i[position_q];

  // verilator lint_off SYNCASYNCNET
  a_grant_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o |-> (grant_prefix_o ? prefix_ready_i[grant_tenant_o] && !ready_i[grant_tenant_o]
                                  : ready_i[grant_tenant_o]))
  else $error("ud_sched_bank_sva: grant to tenant %0d without a ready row", grant_tenant_o);

  a_owner_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_i && slot.valid && ready_i[slot.tenant]
      |-> grant_o && (grant_tenant_o == slot.tenant) && !grant_prefix_o)
  else $error("ud_sched_bank_sva: owner %0d of slot %0d lost it", slot.tenant, position_q);

  a_owner_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_i && slot.valid && !backlogged[slot.tenant] && !ready_i[slot.tenant]
      && prefix_ready_i[slot.tenant] |-> grant_o && (grant_tenant_o == slot.tenant)
      && grant_prefix_o)
  else
    $error(
        "ud_sched_bank_sva: owner %0d of slot %0d lost its prefix pass", slot.tenant, position_q
    );

  a_own_slot_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o && !backlogged[grant_tenant_o] |-> slot.valid && (slot.tenant == grant_tenant_o))
  else
    $error(
        "ud_sched_bank_sva: tenant %0d inside its share granted outside its slots", grant_tenant_o
    );

  a_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wheel_pos_o == position_q)
  else $error("ud_sched_bank_sva: position %0d reported for slot %0d", wheel_pos_o, position_q);

  a_claim_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !grant_o)
  else $error("ud_sched_bank_sva: grant in a claimed cycle");

  a_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 has_slot_o == $past(owned))
  else $error("ud_sched_bank_sva: slot owners out of step with the wheel");
  // verilator lint_on SYNCASYNCNET

endmodule

bind ud_sched_bank ud_sched_bank_sva u_sched_bank_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wheel_i       (wheel_i),
    .ready_i       (ready_i),
    .prefix_ready_i(prefix_ready_i),
    .backlogged_i  (backlogged_i),
    .hold_i        (hold_i),
    .wheel_hold_i  (wheel_hold_i),
    .grant_o       (grant_o),
    .grant_tenant_o(grant_tenant_o),
    .grant_prefix_o(grant_prefix_o),
    .wheel_pos_o   (wheel_pos_o),
    .has_slot_o    (has_slot_o)
);
