// Equivalence miter of the output unit and one mutant

module ud_egress_miter
  import ud_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input ud_dec_t                         dec_i,
    input ud_tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input ud_frame_t                       frame_i,
    input logic                            tready_i
);

  ud_tenant_cfg_t tenant_cfg[NumTenants];
  for (genvar t = 0; t < NumTenants; t++) begin : g_cfg
    assign tenant_cfg[t] = tenant_cfg_i[t];
  end

  // Outputs of both copies
  ud_release_t gold_release, mut_release;
  logic [NumTenants-1:0] gold_credit, mut_credit;
  ud_egress_evt_t gold_evt[NumTenants], mut_evt[NumTenants];
  logic gold_tvalid, mut_tvalid;
  logic [DecW-1:0] gold_tdata, mut_tdata;
  logic gold_tlast, mut_tlast;
  logic [DecUserW-1:0] gold_tuser, mut_tuser;
  logic [DecDestW-1:0] gold_tdest, mut_tdest;

  ud_egress u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dec_i       (dec_i),
      .tenant_cfg_i(tenant_cfg),
      .frame_i     (frame_i),
      .release_o   (gold_release),
      .out_credit_o(gold_credit),
      .evt_o       (gold_evt),
      .tvalid_o    (gold_tvalid),
      .tready_i    (tready_i),
      .tdata_o     (gold_tdata),
      .tlast_o     (gold_tlast),
      .tuser_o     (gold_tuser),
      .tdest_o     (gold_tdest)
  );

  ud_egress_mut u_mut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dec_i       (dec_i),
      .tenant_cfg_i(tenant_cfg),
      .frame_i     (frame_i),
      .release_o   (mut_release),
      .out_credit_o(mut_credit),
      .evt_o       (mut_evt),
      .tvalid_o    (mut_tvalid),
      .tready_i    (tready_i),
      .tdata_o     (mut_tdata),
      .tlast_o     (mut_tlast),
      .tuser_o     (mut_tuser),
      .tdest_o     (mut_tdest)
  );

  // Start both copies in reset from the same state, apart from the mutated register
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  // Bad-frame ring of the mutant, rotated onto the gold ring
  logic [1:0] ring_shift;
  assign ring_shift = u_mut.bad_ptr_q - u_gold.bad_ptr_q;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (u_gold.bad_ptr_q == '0);
      assume (u_gold.head_q == u_mut.head_q);
      assume (u_gold.store_q == u_mut.store_q);
      assume (u_gold.out_data_q == u_mut.out_data_q);
      assume (u_gold.out_user_q == u_mut.out_user_q);
      assume (u_gold.out_tenant_q == u_mut.out_tenant_q);
    end

    // Outputs
    assert (gold_release == mut_release);
    assert (gold_credit == mut_credit);
    assert (gold_tvalid == mut_tvalid);
    assert (gold_tlast == mut_tlast);
    assert (gold_tdata == mut_tdata);
    assert (gold_tuser == mut_tuser);
    assert (gold_tdest == mut_tdest);

    // State, equal or, for the bad-frame ring, equal under rotation
    assert (u_gold.head_valid_q == u_mut.head_valid_q);
    assert (u_gold.head_q == u_mut.head_q);
    assert (u_gold.store_q == u_mut.store_q);
    assert (u_gold.rd_ptr_q == u_mut.rd_ptr_q);
    assert (u_gold.wr_ptr_q == u_mut.wr_ptr_q);
    assert (u_gold.count_q == u_mut.count_q);
    assert (u_gold.open_tag_q == u_mut.open_tag_q);
    assert (u_gold.u_arbiter.urgent_ptr_q == u_mut.u_arbiter.urgent_ptr_q);
    assert (u_gold.u_arbiter.weighted_ptr_q == u_mut.u_arbiter.weighted_ptr_q);
    assert (u_gold.u_arbiter.weighted_used_q == u_mut.u_arbiter.weighted_used_q);
    assert (u_gold.level_q == u_mut.level_q);
    assert (u_gold.out_valid_q == u_mut.out_valid_q);
    assert (u_gold.out_data_q == u_mut.out_data_q);
    assert (u_gold.out_tenant_q == u_mut.out_tenant_q);
    assert (u_gold.credit_owed_q == u_mut.credit_owed_q);
    assert (u_gold.credit_q == u_mut.credit_q);
    assert (u_gold.evt_q == u_mut.evt_q);
    assert (u_gold.out_user_q == u_mut.out_user_q);
`ifdef RING_ROTATED
    for (int i = 0; i < 4; i++) begin
      assert (u_gold.bad_valid_q[i] == u_mut.bad_valid_q[2'(i)+ring_shift]);
      assert (!u_gold.bad_valid_q[i] || (u_gold.bad_tag_q[i] == u_mut.bad_tag_q[2'(i)+ring_shift]));
    end
`else
    assert (u_gold.bad_ptr_q == u_mut.bad_ptr_q);
    assert (u_gold.bad_valid_q == u_mut.bad_valid_q);
    assert (u_gold.bad_tag_q == u_mut.bad_tag_q);
`endif
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    always_comb begin
      if (init_q) begin
        assume (u_gold.g_cancel[t].u_cancel.open_base_q == u_mut.g_cancel[t].u_cancel.open_base_q);
        assume (u_gold.g_cancel[t].u_cancel.drain_base_q
                == u_mut.g_cancel[t].u_cancel.drain_base_q);
        assume (u_gold.g_cancel[t].u_cancel.slot_seq_q == u_mut.g_cancel[t].u_cancel.slot_seq_q);
      end
      assert (gold_evt[t] == mut_evt[t]);
      assert (32'(u_gold.rd_ptr_q[t]) < OutDepth - 1);
      assert (32'(u_gold.wr_ptr_q[t]) < OutDepth - 1);
      assert (u_gold.g_cancel[t].u_cancel.open_map_q == u_mut.g_cancel[t].u_cancel.open_map_q);
      assert (u_gold.g_cancel[t].u_cancel.open_used_q == u_mut.g_cancel[t].u_cancel.open_used_q);
      assert (u_gold.g_cancel[t].u_cancel.pending_q == u_mut.g_cancel[t].u_cancel.pending_q);
      assert (u_gold.g_cancel[t].u_cancel.drain_map_q == u_mut.g_cancel[t].u_cancel.drain_map_q);
      assert (u_gold.g_cancel[t].u_cancel.slot_valid_q == u_mut.g_cancel[t].u_cancel.slot_valid_q);
      assert (u_gold.g_cancel[t].u_cancel.open_base_q == u_mut.g_cancel[t].u_cancel.open_base_q);
      assert (u_gold.g_cancel[t].u_cancel.drain_base_q == u_mut.g_cancel[t].u_cancel.drain_base_q);
      assert (u_gold.g_cancel[t].u_cancel.slot_seq_q == u_mut.g_cancel[t].u_cancel.slot_seq_q);
    end
  end

endmodule
