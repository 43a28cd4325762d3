// Bank arbiter proof

module ud_formal_bank
  import ud_pkg::*;
(
    input logic                                         clk_i,
    input ud_wheel_bank_t                               wheel_i,
    input logic           [NumTenants-1:0]              ready_i,
    input logic           [NumTenants-1:0]              prefix_ready_i,
    input logic           [NumTenants-1:0]              backlogged_i,
    input logic           [NumTenants-1:0][WeightW-1:0] weight_i,
    input logic                                         hold_i,
    input logic                                         wheel_hold_i
);

  localparam int unsigned WheelW = $clog2(WheelSlots);

  logic                                    rst_n;
  logic                                    started_q = 1'b0;
  logic                                    grant;
  logic      [   TenantW-1:0]              grant_tenant;
  logic                                    grant_prefix;
  logic      [    WheelW-1:0]              wheel_pos;
  logic      [NumTenants-1:0]              has_slot;

  // Wheel seen from the ports
  logic      [    WheelW-1:0]              position_q;
  logic      [NumTenants-1:0]              owned_q;
  logic      [NumTenants-1:0]              owned;
  logic      [NumTenants-1:0]              backlogged;
  ud_wheel_t                               slot;
  logic      [   TenantW-1:0]              owner;
  logic                                    owner_ready;
  logic                                    owner_prefix;

  // Claimed cycles
  logic                                    hold_q;
  logic      [NumTenants-1:0][WeightW-1:0] deficit_q;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  ud_sched_bank u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .wheel_i       (wheel_i),
      .ready_i       (ready_i),
      .prefix_ready_i(prefix_ready_i),
      .backlogged_i  (backlogged_i),
      .weight_i      (weight_i),
      .hold_i        (hold_i),
      .wheel_hold_i  (wheel_hold_i),
      .grant_o       (grant),
      .grant_tenant_o(grant_tenant),
      .grant_prefix_o(grant_prefix),
      .wheel_pos_o   (wheel_pos),
      .has_slot_o    (has_slot)
  );

  // Follow the wheel from slot 0 after reset, standing still in every bank's claimed cycles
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
      hold_q     <= 1'b0;
    end else begin
      if (!wheel_hold_i) begin
        position_q <= position_q + 1'b1;
      end
      owned_q <= owned;
      hold_q  <= hold_i;
    end
    deficit_q <= u_dut.deficit_q;
  end

  // A tenant without a slot in the bank counts as backlogged
  assign backlogged = backlogged_i | ~owned_q;
  assign slot = wheel_i[position_q];
  assign owner = slot.tenant;
  assign owner_ready = slot.valid && ready_i[owner];
  assign owner_prefix = slot.valid && !backlogged[owner] && !ready_i[owner]
      && prefix_ready_i[owner];

  // A claim of this bank also holds the wheel
  always_comb begin
    assume (!hold_i || wheel_hold_i);
  end

  always_comb begin
    if (rst_n) begin
      // One row, of a tenant with that row ready
      p_grant_ready :
      assert (!grant || (grant_prefix ? prefix_ready_i[grant_tenant] && !ready_i[grant_tenant] :
          ready_i[grant_tenant]));

      // Outside claimed cycles the owner of the slot takes it with a ready row
      p_owner :
      assert (hold_i || !owner_ready || (grant && grant_tenant == owner && !grant_prefix));

      // Otherwise its prefix pass, when it is inside its share
      p_prefix :
      assert (hold_i || !owner_prefix || (grant && grant_tenant == owner && grant_prefix));

      // A tenant inside its share only in its own slots
      p_own_slot :
      assert (!grant || backlogged[grant_tenant] || (slot.valid && owner == grant_tenant));

      // The slot the wheel stands at, for the scheduler's aligned cycles
      p_position : assert (wheel_pos == position_q);

      // A claimed cycle grants nothing and leaves every deficit as it was
      p_hold : assert (!hold_i || !grant);
      p_hold_deficits : assert (!hold_q || u_dut.deficit_q == deficit_q);

      // A ready backlogged tenant is granted outside claimed cycles
      p_work_conserving : assert (hold_i || (ready_i & backlogged) == '0 || grant);

      // Slot ownership as seen from the ports
      p_has_slot : assert (has_slot == owned_q);
    end
  end

endmodule
