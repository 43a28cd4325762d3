// Tenant context proof

module ud_formal_tenant
  import ud_pkg::*;
#(
    parameter bit Order = 1'b1
) (
    input logic                                                 clk_i,
    input ud_msg_t   [         1:0]                             lane_i,
    input ud_fvec_t  [         1:0]                             lane_vec_i,
    input ud_frame_t                                            frame_i,
    input logic                                                 enable_i,
    input logic                                                 faulted_i,
    input logic                                                 reserved_i,
    input logic                                                 model_valid_i,
    input logic                                                 model_slot_i,
    input ud_desc_t  [         1:0]                             desc_i,
    input logic      [NumBanks-1:0][NumRows-1:0][NumFields-1:0] table_i,
    input logic                                                 table_write_i,
    input logic      [NumBanks-1:0]                             granted_i,
    input logic      [NumBanks-1:0]                             granted_prefix_i,
    input logic      [NumBanks-1:0]                             issued_i,
    input logic      [NumBanks-1:0]                             issued_counts_i,
    input logic      [NumBanks-1:0][   CtxW-1:0]                issued_ctx_i,
    input logic      [NumBanks-1:0]                             issued_port_i,
    input logic      [NumBanks-1:0]                             merged_i,
    input logic      [NumBanks-1:0]                             merged_counts_i,
    input logic      [NumBanks-1:0]                             resolved_i,
    input logic      [NumBanks-1:0][   CtxW-1:0]                merged_ctx_i,
    input logic                                                 admit_i,
    input logic                                                 release_i,
    input logic      [    CtxW-1:0]                             release_ctx_i,
    input logic                                                 out_credit_i,
    input logic                                                 fault_ack_i
);

  localparam int unsigned Window = 4;

  logic                                       rst_n;
  logic                                       started_q = 1'b0;
  ud_desc_t                                   desc             [2];
  logic      [   NumBanks-1:0]                ready;
  logic      [   NumBanks-1:0]                prefix_ready;
  ud_alloc_t                                  alloc;
  logic                                       score_valid;
  ud_tag_t                                    score_tag;

  // Messages as the parser numbers them
  logic      [       SeqW-1:0]                next_seq_q;
  logic      [       SeqW-1:0]                next_seq;
  logic      [     Window-1:0]                open_q;
  logic      [     Window-1:0]                open_started;
  logic      [     Window-1:0]                open_d;
  logic      [            1:0]                start;
  logic      [            1:0]                done;
  logic      [            1:0][     SeqW-1:0] done_age;

  // Contexts in scoring and the last admission
  logic      [NumContexts-1:0]                scoring_q;
  logic                                       admitted_any_q;
  logic      [       SeqW-1:0]                admitted_seq_q;
  logic      [NumContexts-1:0][     SeqW-1:0] seq_q;
  logic      [NumContexts-1:0][FrameTagW-1:0] frame_tag_q;
  logic      [NumContexts-1:0][   MsgNoW-1:0] msg_no_q;
  logic      [NumContexts-1:0]                slot_q;
  logic      [NumContexts-1:0]                busy_q;
  ud_desc_t  [            1:0]                desc_q;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n   = started_q;

  assign desc[0] = desc_i[0];
  assign desc[1] = desc_i[1];

  ud_sched_tenant #(
      .Tenant(0)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lane_i          (lane_i),
      .lane_vec_i      (lane_vec_i),
      .frame_i         (frame_i),
      .enable_i        (enable_i),
      .faulted_i       (faulted_i),
      .reserved_i      (reserved_i),
      .model_valid_i   (model_valid_i),
      .model_slot_i    (model_slot_i),
      .desc_i          (desc),
      .table_i         (table_i),
      .table_write_i   (table_write_i),
      .granted_i       (granted_i),
      .granted_prefix_i(granted_prefix_i),
      .issued_i        (issued_i),
      .issued_counts_i (issued_counts_i),
      .issued_ctx_i    (issued_ctx_i),
      .issued_port_i   (issued_port_i),
      .merged_i        (merged_i),
      .merged_counts_i (merged_counts_i),
      .resolved_i      (resolved_i),
      .merged_ctx_i    (merged_ctx_i),
      .admit_i         (admit_i),
      .release_i       (release_i),
      .release_ctx_i   (release_ctx_i),
      .out_credit_i    (out_credit_i),
      .fault_ack_i     (fault_ack_i),
      .ready_o         (ready),
      .prefix_ready_o  (prefix_ready),
      .head_row_o      (),
      .issue_ctx_o     (),
      .issue_port_o    (),
      .issue_slot_o    (),
      .opvec_o         (),
      .alloc_o         (alloc),
      .score_valid_o   (score_valid),
      .score_tag_o     (score_tag),
      .backlogged_o    (),
      .slot_busy_o     (),
      .subscribed_o    (),
      .drop_overflow_o (),
      .drop_truncated_o(),
      .drop_void_o     (),
      .drop_fault_o    (),
      .fault_o         (),
      .fault_addr_o    ()
  );

  // Number the starts in order and track the open messages, newest in bit 0
  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign start[l] = lane_i[l].valid && lane_i[l].start;
    assign done[l] = lane_i[l].valid && lane_i[l].done;
    assign done_age[l] = next_seq - SeqW'(1) - lane_i[l].seq;
  end

  assign next_seq = next_seq_q + SeqW'(start[0]) + SeqW'(start[1]);

  always_comb begin
    open_started = open_q << (32'(start[0]) + 32'(start[1]));
    if (start[0] && start[1]) begin
      open_started[1:0] = 2'b11;
    end else if (start[0] || start[1]) begin
      open_started[0] = 1'b1;
    end
    open_d = open_started;
    for (int l = 0; l < 2; l++) begin
      if (done[l] && done_age[l] < SeqW'(Window)) begin
        open_d[done_age[l][1:0]] = 1'b0;
      end
    end
  end

  // Track admissions, releases and the identity each busy context held a cycle ago
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      next_seq_q     <= '0;
      open_q         <= '0;
      scoring_q      <= '0;
      admitted_any_q <= 1'b0;
      admitted_seq_q <= '0;
      busy_q         <= '0;
    end else begin
      next_seq_q <= next_seq;
      open_q     <= open_d;
      if (release_i) begin
        scoring_q[release_ctx_i] <= 1'b0;
      end
      if (admit_i) begin
        scoring_q[score_tag.ctx] <= 1'b1;
        admitted_any_q           <= 1'b1;
        admitted_seq_q           <= score_tag.seq;
      end
      busy_q <= u_dut.busy_q;
    end
    seq_q       <= u_dut.seq_q;
    frame_tag_q <= u_dut.frame_tag_q;
    msg_no_q    <= u_dut.msg_no_q;
    slot_q      <= u_dut.slot_q;
    desc_q      <= desc_i;
  end

  always_comb begin
    if (rst_n) begin
      // Parser contract: at most two open messages, each ended once
      assume (open_d[Window-1:2] == '0);
      for (int l = 0; l < 2; l++) begin
        assume (!start[l] || lane_i[l].seq == next_seq_q + SeqW'(l == 1 && start[0]));
        assume (!done[l] || (done_age[l] < SeqW'(Window) && open_started[done_age[l][1:0]]));
      end
      assume (!(done[0] && done[1]) || lane_i[0].seq != lane_i[1].seq);
      assume (!(start[0] && done[1]) || lane_i[0].seq != lane_i[1].seq);
      assume (!(start[1] && done[0]) || lane_i[0].seq != lane_i[1].seq);

      // A field that ends absent never landed
      for (int l = 0; l < 2; l++) begin
        assume (!done[l] || (lane_i[l].absent & lane_i[l].vec.landed) == '0);
        for (int k = 0; k < NumContexts; k++) begin
          assume (!(done[l] && u_dut.bypass_hit[l][k])
              || (lane_i[l].absent & u_dut.vec_q[k].landed) == '0);
        end
      end

      // The models do not change
      assume (!started_q || desc_i == desc_q);

      // Arbiter contract: grant a ready bank, issue and merge rows of busy contexts only
      for (int b = 0; b < NumBanks; b++) begin
        assume (!granted_i[b] || ready[b]);
        assume (!granted_prefix_i[b] || prefix_ready[b]);
        assume (!(granted_i[b] && granted_prefix_i[b]));
        assume (!issued_i[b] || u_dut.busy_q[issued_ctx_i[b]]);
      end
      for (int k = 0; k < NumContexts; k++) begin
        assume (32'(u_dut.outstanding_q[k]) + 32'(u_dut.inc[k]) >= 32'(u_dut.dec[k]));
        assume (32'(u_dut.deciding_q[k]) + 32'(u_dut.decide_inc[k]) >= 32'(u_dut.decide_dec[k]));
      end

      // Output contract: admit on request, release only a context in scoring, return credit
      assume (!admit_i || score_valid);
      assume (!release_i || scoring_q[release_ctx_i]);
      assume (!(release_i && admit_i && score_tag.ctx == release_ctx_i));
      assume (32'(u_dut.credit_q) + 32'(out_credit_i) <= OutDepth);

      // A context is bound only while free, and released only while busy
      p_bind_free : assert (!alloc.valid || !u_dut.busy_q[alloc.ctx]);
      p_release_busy : assert (!release_i || u_dut.busy_q[release_ctx_i]);
      p_scoring_busy : assert ((scoring_q & ~u_dut.busy_q) == '0);

      // Inductive strengthening: contexts in scoring are the admitted ones, never dropped, and
      // the completion flags follow the landed fields
      p_admitted : assert (scoring_q == u_dut.admitted_q);
      p_admitted_kept : assert ((u_dut.admitted_q & (~u_dut.busy_q | u_dut.drop_q)) == '0);
      for (int k = 0; k < NumContexts; k++) begin
        assert (!u_dut.busy_q[k] || u_dut.complete_q[k]
            == ((desc_i[u_dut.slot_q[k]].feature_mask & ~u_dut.vec_q[k].landed) == '0));
      end

      // A busy context keeps its message
      for (int k = 0; k < NumContexts; k++) begin
        assert (!(started_q && busy_q[k] && u_dut.busy_q[k])
            || (u_dut.seq_q[k] == seq_q[k] && u_dut.frame_tag_q[k] == frame_tag_q[k]
            && u_dut.msg_no_q[k] == msg_no_q[k] && u_dut.slot_q[k] == slot_q[k]));
      end

      // Messages reach scoring in the order they started
      if (Order) begin
        p_admit_order :
        assert (!(admit_i && admitted_any_q)
            || (score_tag.seq - admitted_seq_q != '0
            && next_seq_q - score_tag.seq < next_seq_q - admitted_seq_q));
      end
    end
  end

endmodule
