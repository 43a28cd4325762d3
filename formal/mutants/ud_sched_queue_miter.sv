// Equivalence miter of the tenant queue and one mutant

module ud_sched_queue_miter
  import ud_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input ud_msg_t   [1:0]                lane_i,
    input ud_fvec_t  [1:0]                lane_vec_i,
    input ud_frame_t                      frame_i,
    input logic      [1:0]                reserve_i,
    input logic                           slot_i,
    input logic      [1:0][NumFields-1:0] features_i,
    input logic                           flush_i,
    input logic                           pop_i
);

  // Outputs of both copies
  logic gold_head_valid, mut_head_valid;
  ud_drop_cause_e gold_head_cause, mut_head_cause;
  logic gold_head_arrived, mut_head_arrived;
  logic gold_head_slot, mut_head_slot;
  logic [SeqW-1:0] gold_head_seq, mut_head_seq;
  logic [FrameTagW-1:0] gold_head_frame_tag, mut_head_frame_tag;
  logic [MsgNoW-1:0] gold_head_msg_no, mut_head_msg_no;
  ud_fvec_t gold_rdata, mut_rdata;
  logic gold_any, mut_any;
  logic gold_live, mut_live;
  logic [1:0] gold_slot_busy, mut_slot_busy;
  logic [1:0] gold_overflow, mut_overflow;

  ud_sched_queue u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (lane_i),
      .lane_vec_i      (lane_vec_i),
      .frame_i         (frame_i),
      .reserve_i       (reserve_i),
      .slot_i          (slot_i),
      .features_i      (features_i),
      .flush_i         (flush_i),
      .pop_i           (pop_i),
      .head_valid_o    (gold_head_valid),
      .head_cause_o    (gold_head_cause),
      .head_arrived_o  (gold_head_arrived),
      .head_slot_o     (gold_head_slot),
      .head_seq_o      (gold_head_seq),
      .head_frame_tag_o(gold_head_frame_tag),
      .head_msg_no_o   (gold_head_msg_no),
      .rdata_o         (gold_rdata),
      .any_o           (gold_any),
      .live_o          (gold_live),
      .slot_busy_o     (gold_slot_busy),
      .overflow_o      (gold_overflow)
  );

  ud_sched_queue_mut u_mut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (lane_i),
      .lane_vec_i      (lane_vec_i),
      .frame_i         (frame_i),
      .reserve_i       (reserve_i),
      .slot_i          (slot_i),
      .features_i      (features_i),
      .flush_i         (flush_i),
      .pop_i           (pop_i),
      .head_valid_o    (mut_head_valid),
      .head_cause_o    (mut_head_cause),
      .head_arrived_o  (mut_head_arrived),
      .head_slot_o     (mut_head_slot),
      .head_seq_o      (mut_head_seq),
      .head_frame_tag_o(mut_head_frame_tag),
      .head_msg_no_o   (mut_head_msg_no),
      .rdata_o         (mut_rdata),
      .any_o           (mut_any),
      .live_o          (mut_live),
      .slot_busy_o     (mut_slot_busy),
      .overflow_o      (mut_overflow)
  );

  // Start both copies in reset from the same state
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (u_gold.cause_q == u_mut.cause_q);
      assume (u_gold.slot_q == u_mut.slot_q);
      assume (u_gold.lane_q == u_mut.lane_q);
      assume (u_gold.seq_q == u_mut.seq_q);
      assume (u_gold.frame_tag_q == u_mut.frame_tag_q);
      assume (u_gold.msg_no_q == u_mut.msg_no_q);
      assume (u_gold.read_addr_q == u_mut.read_addr_q);
      assume (u_gold.write_index_q == u_mut.write_index_q);
    end

    // Outputs
    assert (gold_head_valid == mut_head_valid);
`ifdef CAUSE_UNDER_VALID
    // The tenant reads the head cause only when it takes a valid head
    assert (!gold_head_valid || (gold_head_cause == mut_head_cause));
`else
    assert (gold_head_cause == mut_head_cause);
`endif
    assert (gold_head_arrived == mut_head_arrived);
    assert (gold_head_slot == mut_head_slot);
    assert (gold_head_seq == mut_head_seq);
    assert (gold_head_frame_tag == mut_head_frame_tag);
    assert (gold_head_msg_no == mut_head_msg_no);
    assert (gold_rdata == mut_rdata);
    assert (gold_any == mut_any);
    assert (gold_live == mut_live);
    assert (gold_slot_busy == mut_slot_busy);
    assert (gold_overflow == mut_overflow);

    // State
    assert (u_gold.valid_q == u_mut.valid_q);
    assert (u_gold.arrived_q == u_mut.arrived_q);
    assert (u_gold.slot_q == u_mut.slot_q);
    assert (u_gold.lane_q == u_mut.lane_q);
    assert (u_gold.seq_q == u_mut.seq_q);
    assert (u_gold.frame_tag_q == u_mut.frame_tag_q);
    assert (u_gold.msg_no_q == u_mut.msg_no_q);
    assert (u_gold.head_q == u_mut.head_q);
    assert (u_gold.head_onehot_q == u_mut.head_onehot_q);
    assert (u_gold.read_addr_q == u_mut.read_addr_q);
    assert (u_gold.tail_q == u_mut.tail_q);
    assert (u_gold.count_q == u_mut.count_q);
    assert (u_gold.overflow_q == u_mut.overflow_q);
    assert (u_gold.write_q == u_mut.write_q);
    assert (u_gold.write_index_q == u_mut.write_index_q);
    assert (u_gold.read_lane_q == u_mut.read_lane_q);

    // Let the marks and causes differ only on empty entries. The induction also needs the
    // one-hot head to match its pointer, because the head cause reads every bit of it.
    assert (u_gold.head_onehot_q == QueueDepth'(1) << u_gold.head_q);
    for (int e = 0; e < QueueDepth; e++) begin
      assert (!u_gold.valid_q[e] || (u_gold.dropped_q[e] == u_mut.dropped_q[e]));
      assert (!u_gold.valid_q[e] || !u_gold.dropped_q[e] || (u_gold.cause_q[e] == u_mut.cause_q[e]));
    end
  end

  // RAM words and read registers
  for (genvar l = 0; l < 2; l++) begin : g_ram
    always_comb begin
      if (init_q) begin
        assume (u_gold.g_ram[l].u_ram.rdata_o == u_mut.g_ram[l].u_ram.rdata_o);
      end
      assert (u_gold.g_ram[l].u_ram.rdata_o == u_mut.g_ram[l].u_ram.rdata_o);
      for (int i = 0; i < QueueDepth; i++) begin
        if (init_q) begin
          assume (u_gold.g_ram[l].u_ram.g_model.mem_q[i] == u_mut.g_ram[l].u_ram.g_model.mem_q[i]);
        end
        assert (u_gold.g_ram[l].u_ram.g_model.mem_q[i] == u_mut.g_ram[l].u_ram.g_model.mem_q[i]);
      end
    end
  end

endmodule
