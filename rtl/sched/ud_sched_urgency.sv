// Scoring urgency and own-slot cycles

module ud_sched_urgency
  import ud_pkg::*;
#(
    parameter  int unsigned Delay  = 4,
    localparam int unsigned WheelW = $clog2(WheelSlots)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  ud_wheel_bank_t                            wheel_i,
    input  logic           [    WheelW-1:0]           wheel_pos_i,
    input  logic           [NumTenants-1:0]           reserved_i,
    input  logic           [NumTenants-1:0][     1:0] fit_i,
    input  logic           [NumTenants-1:0]           queued_i,
    input  logic           [NumTenants-1:0]           valid_i,
    input  logic           [NumTenants-1:0]           token_i,
    input  logic           [NumTenants-1:0]           slot_i,
    input  logic           [NumTenants-1:0][CtxW-1:0] ctx_i,
    input  logic           [NumTenants-1:0]           ready_i,
    input  logic                                      release_i,
    input  logic           [   TenantW-1:0]           release_tenant_i,
    input  logic           [      CtxW-1:0]           release_ctx_i,
    output logic           [NumTenants-1:0]           urgent_o,
    output logic           [NumTenants-1:0]           offer_o,
    output logic           [NumTenants-1:0]           admit_o
);

  ud_wheel_bank_t [WheelW:0] lead;
  ud_wheel_bank_t lead_q;
  ud_wheel_t lead_slot;
  logic [NumTenants-1:0] lead_owner;
  logic [Delay-1:0][NumTenants-1:0] owner_q;
  logic [NumTenants-1:0] aligned;
  logic [NumTenants-1:0][NumContexts-1:0] lax_q;

  // Give every free slot the owner of the nearest owned slot before it, wrapping. Each step looks
  // twice as far back, so five steps of two-way selects cover the wheel.
  assign lead[0] = wheel_i;

  for (genvar k = 0; k < WheelW; k++) begin : g_step
    for (genvar i = 0; i < WheelSlots; i++) begin : g_slot
      localparam int unsigned Before = (i + WheelSlots - (1 << k)) % WheelSlots;
      assign lead[k+1][i] = lead[k][i].valid ? lead[k][i] : lead[k][Before];
    end
  end

  // Register the table, so a wheel write takes one cycle to reach the offers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else begin
      lead_q <= lead[WheelW];
    end
  end

  assign lead_slot  = lead_q[wheel_pos_i];
  assign lead_owner = lead_slot.valid ? NumTenants'(1) << lead_slot.tenant : '0;

  // Delay the slot's owner to the cycle in which its grants' contexts can be offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      owner_q[0] <= lead_owner;
      for (int i = 1; i < Delay; i++) begin
        owner_q[i] <= owner_q[i-1];
      end
    end
  end

  assign aligned = owner_q[Delay-1];

  // A record is urgent while its tenant owns wheel slots, its model fits them and its queue is
  // empty, so that a tenant with an oversized model or a burst never goes ahead of one inside its
  // share. A token is never urgent. A record is not urgent either while an earlier record of its
  // tenant that was admitted without urgency is still on its way to the output, because the score
  // unit would raise that one to keep the tenant's order.
  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    assign urgent_o[t] = reserved_i[t] && fit_i[t][slot_i[t]] && !queued_i[t]
        && !token_i[t] && (lax_q[t] == '0);

    // Offer an urgent record only in cycles aligned for its tenant. A slot has one alignment owner,
    // so the urgent records of different tenants reach scoring in different cycles.
    assign offer_o[t] = valid_i[t] && (!urgent_o[t] || aligned[t]);
    assign admit_o[t] = offer_o[t] && ready_i[t];

    // Mark the contexts admitted without urgency until their records are written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lax_q[t] <= '0;
      end else begin
        if (release_i && (release_tenant_i == TenantW'(t))) begin
          lax_q[t][release_ctx_i] <= 1'b0;
        end
        if (admit_o[t] && !urgent_o[t] && !token_i[t]) begin
          lax_q[t][ctx_i[t]] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Follow the wheel one cycle late, as the table does, and the owner up to the offer
  ud_wheel_bank_t wheel_q;
  logic [NumTenants-1:0] nearest;
  logic [Delay-1:0][NumTenants-1:0] nearest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_q   <= '0;
      nearest_q <= '0;
    end else begin
      wheel_q   <= wheel_i;
      nearest_q <= {nearest_q[Delay-2:0], nearest};
    end
  end

  // Walk back from the slot to the first owned one
  always_comb begin
    nearest = '0;
    for (int k = WheelSlots - 1; k >= 0; k--) begin
      if (wheel_q[wheel_pos_i-WheelW'(k)].valid) begin
        nearest = NumTenants'(1) << wheel_q[wheel_pos_i-WheelW'(k)].tenant;
      end
    end
  end

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_owned_slot_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wheel_q[wheel_pos_i].valid |-> lead_owner == NumTenants'(1) << wheel_q[wheel_pos_i].tenant)
  else $error("ud_sched_urgency: slot %0d aligned for %b, not its owner", wheel_pos_i, lead_owner);

  a_free_slot_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wheel_q[wheel_pos_i].valid |-> lead_owner == nearest)
  else
    $error(
        "ud_sched_urgency: free slot %0d aligned for %b, nearest owner before it %b",
        wheel_pos_i,
        lead_owner,
        nearest
    );

  a_aligned_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aligned == nearest_q[Delay-1])
  else
    $error(
        "ud_sched_urgency: aligned %b, owner of the decision slot %b", aligned, nearest_q[Delay-1]
    );

  a_one_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(aligned))
  else $error("ud_sched_urgency: cycle %b aligned for more than one tenant", aligned);

  a_one_urgent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(offer_o & urgent_o))
  else $error("ud_sched_urgency: urgent offers of tenants %b in one cycle", offer_o & urgent_o);

  for (genvar t = 0; t < NumTenants; t++) begin : g_check
    a_lax_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni) admit_o[t] |-> !lax_q[t][ctx_i[t]])
    else $error("ud_sched_urgency: tenant %0d context %0d admitted twice", t, ctx_i[t]);

    a_token_not_urgent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_o[t] && token_i[t] |-> !urgent_o[t])
    else $error("ud_sched_urgency: urgent token of tenant %0d", t);

    a_urgent_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_o[t] && urgent_o[t] |-> aligned[t])
    else $error("ud_sched_urgency: urgent offer of tenant %0d outside its aligned cycles", t);

    a_plain_at_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[t] && !urgent_o[t] |-> offer_o[t])
    else $error("ud_sched_urgency: request of tenant %0d held without urgency", t);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
