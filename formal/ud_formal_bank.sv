// Bank arbiter proof

module ud_formal_bank
  import ud_pkg::*;
(
    input logic                                         clk_i,
    input ud_wheel_bank_t                               wheel_i,
    input logic           [NumTenants-1:0]              ready_i,
    input logic           [NumTenants-1:0]              prefix_ready_i,
    input logic           [NumTenants-1:0]              backlogged_i,
    input logic           [NumTenants-1:0]              queued_i,
    input logic           [NumTenants-1:0][WeightW-1:0] weight_i,
    input logic                                         hold_i
);

  localparam int unsigned WheelW = $clog2(WheelSlots);

  logic                       rst_n;
  logic                       started_q = 1'b0;
  logic                       grant;
  logic      [   TenantW-1:0] grant_tenant;
  logic                       grant_prefix;
  logic                       grant_backlogged;
  logic      [NumTenants-1:0] has_slot;

  // Wheel seen from the ports
  logic      [    WheelW-1:0] position_q;
  logic      [NumTenants-1:0] owned_q;
  logic      [NumTenants-1:0] owned;
  logic      [NumTenants-1:0] backlogged;
  ud_wheel_t                  slot;
  logic      [   TenantW-1:0] owner;
  logic                       owner_ready;
  logic                       owner_prefix;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  ud_sched_bank u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .wheel_i           (wheel_i),
      .ready_i           (ready_i),
      .prefix_ready_i    (prefix_ready_i),
      .backlogged_i      (backlogged_i),
      .queued_i          (queued_i),
      .weight_i          (weight_i),
      .hold_i            (hold_i),
      .grant_o           (grant),
      .grant_tenant_o    (grant_tenant),
      .grant_prefix_o    (grant_prefix),
      .grant_backlogged_o(grant_backlogged),
      .has_slot_o        (has_slot)
  );

  // Follow the wheel from slot 0 after reset
  always_comb begin
    owned = '0;
    for (int i = 0; i < WheelSlots; i++) begin
      if (wheel_i[i].valid) begin
        owned[wheel_i[i].tenant] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      position_q <= '0;
      owned_q    <= '0;
    end else begin
      position_q <= position_q + 1'b1;
      owned_q    <= owned;
    end
  end

  // A tenant without a slot in the bank counts as backlogged
  assign backlogged = backlogged_i | ~owned_q;
  assign slot = wheel_i[position_q];
  assign owner = slot.tenant;
  assign owner_ready = slot.valid && ready_i[owner];
  assign owner_prefix = slot.valid && !backlogged[owner] && !ready_i[owner]
      && prefix_ready_i[owner];

  always_comb begin
    if (rst_n) begin
      // One row, of a tenant with that row ready
      p_grant_ready :
      assert (!grant || (grant_prefix ? prefix_ready_i[grant_tenant] && !ready_i[grant_tenant] :
          ready_i[grant_tenant]));

      // The owner of the slot takes it with a ready row, and a host claim holds it only from a
      // backlogged owner
      assume ((queued_i & ~backlogged_i) == '0);
      p_owner :
      assert (!(owner_ready && (!backlogged[owner] || !hold_i || !queued_i[owner]))
          || (grant && grant_tenant == owner && !grant_prefix));

      // Otherwise its prefix pass, when it is inside its share
      p_prefix : assert (!owner_prefix || (grant && grant_tenant == owner && grant_prefix));

      // A tenant inside its share only in its own slots
      p_own_slot :
      assert (!grant || backlogged[grant_tenant] || (slot.valid && owner == grant_tenant));

      // Backlogged grants are flagged and held by a host claim
      p_backlogged_flag : assert (!grant || grant_backlogged == backlogged[grant_tenant]);
      p_hold :
      assert (!(hold_i && grant && grant_backlogged)
          || (slot.valid && grant_tenant == owner && !queued_i[owner]));

      // Nothing is granted on a claimed cycle while every tenant is backlogged
      p_claim_all_queued : assert (!(hold_i && queued_i == '1) || !grant);

      // Slot ownership as seen from the ports
      p_has_slot : assert (has_slot == owned_q);
    end
  end

endmodule
