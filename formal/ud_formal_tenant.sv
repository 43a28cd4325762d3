// Tenant context proof

module ud_formal_tenant
  import ud_pkg::*;
#(
    parameter bit Order = 1'b1,
    parameter int unsigned Drops = 0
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
    input logic                                                 fault_ack_i,
    input logic      [         1:0]                             watch_i
);

  localparam int unsigned Window = 4;
  localparam int unsigned TallyW = 6;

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
  logic      [            1:0]                done;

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

  // Watched message, followed from its start until it retires
  logic      [            1:0]                watch;
  logic                                       watch_lane;
  logic                                       watch_taken_q;
  logic                                       waiting_q;
  logic                                       queued_q;
  logic      [     QueueW-1:0]                entry_q;
  logic      [       CtxW-1:0]                ctx_q;
  logic      [       SeqW-1:0]                watched_seq_q;
  logic                                       popped;
  logic                                       scored;
  logic      [     TallyW-1:0]                ahead;

  // Messages retired in the scheduler's order, and those owed ahead of the watched message. An
  // admission retires its message and the overflow gap ahead of it.
  logic      [     TallyW-1:0]                subscribed_q;
  logic      [     TallyW-1:0]                outcomes_q;
  logic      [     TallyW-1:0]                outcomes;
  logic      [     TallyW-1:0]                ahead_q;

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
      .queued_o        (),
      .slot_busy_o     (),
      .subscribed_o    (),
      .drop_fault_o    (),
      .fault_o         (),
      .fault_addr_o    ()
  );

  ud_formal_lanes #(
      .Window(Window)
  ) u_lanes (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lane_i        (lane_i),
      .start_o       (),
      .done_o        (done),
      .done_age_o    (),
      .next_seq_o    (next_seq_q),
      .next_seq_d_o  (),
      .open_o        (),
      .open_started_o()
  );

  // Watch one subscribed message of the run
  assign watch = watch_i & u_dut.wanted & {2{!watch_taken_q}};
  assign watch_lane = !watch[0];
  assign popped = u_dut.refill && (u_dut.u_queue.head_q == entry_q);
  assign scored = admit_i && (score_tag.ctx == ctx_q);

  // Count subscribed starts and retirements: admissions with their gaps and drops counted at once
  assign ahead = subscribed_q + TallyW'(watch_lane && u_dut.wanted[0]);
  assign outcomes = outcomes_q + TallyW'(watch_lane && u_dut.fault_now[0]);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      subscribed_q <= '0;
      outcomes_q   <= '0;
    end else begin
      subscribed_q <= subscribed_q + TallyW'(u_dut.wanted[0]) + TallyW'(u_dut.wanted[1]);
      outcomes_q <= outcomes_q + (admit_i ? TallyW'(1) + TallyW'(score_tag.gap) : '0)
          + TallyW'(u_dut.fault_now[0]) + TallyW'(u_dut.fault_now[1]);
    end
  end

  // Follow the watched message into the queue and a context until it is admitted, pushed out of
  // the queue or counted at once
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_taken_q <= 1'b0;
      waiting_q     <= 1'b0;
    end else if (watch != '0) begin
      watch_taken_q <= 1'b1;
      watched_seq_q <= lane_i[watch_lane].seq;
      ahead_q       <= ahead;
      if (u_dut.bind_lane[watch_lane]) begin
        queued_q  <= 1'b0;
        ctx_q     <= u_dut.free_ctx;
        waiting_q <= 1'b1;
      end else begin
        queued_q  <= 1'b1;
        entry_q   <= u_dut.u_queue.reserve_index[watch_lane];
        waiting_q <= u_dut.reserve[watch_lane];
      end
    end else if (waiting_q && queued_q) begin
      if (popped) begin
        queued_q <= 1'b0;
        ctx_q    <= u_dut.free_ctx;
      end else if (u_dut.u_queue.popped[entry_q]) begin
        waiting_q <= 1'b0;
      end
    end else if (waiting_q) begin
      if (scored) begin
        waiting_q <= 1'b0;
      end
    end
  end

  // Track admissions, releases and the identity each busy context held a cycle ago
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      scoring_q      <= '0;
      admitted_any_q <= 1'b0;
      admitted_seq_q <= '0;
      busy_q         <= '0;
    end else begin
      if (release_i) begin
        scoring_q[release_ctx_i] <= 1'b0;
      end
      if (admit_i) begin
        scoring_q[score_tag.ctx] <= 1'b1;
        admitted_any_q           <= 1'b1;
        admitted_seq_q           <= score_tag.seq;
      end
      busy_q <= u_dut.busy;
    end
    seq_q       <= u_dut.seq;
    frame_tag_q <= u_dut.frame_tag;
    msg_no_q    <= u_dut.msg_no;
    slot_q      <= u_dut.slot;
    desc_q      <= desc_i;
  end

  always_comb begin
    if (rst_n) begin
      // A field that ends absent never landed
      for (int l = 0; l < 2; l++) begin
        assume (!done[l] || (lane_i[l].absent & lane_i[l].vec.landed) == '0);
        for (int k = 0; k < NumContexts; k++) begin
          assume (!(done[l] && u_dut.bypass_hit[l][k])
              || (lane_i[l].absent & u_dut.vec[k].landed) == '0);
        end
      end

      // The models do not change
      assume (!started_q || desc_i == desc_q);

      // Arbiter contract: grant a ready bank, issue and merge rows of busy contexts only
      for (int b = 0; b < NumBanks; b++) begin
        assume (!granted_i[b] || ready[b]);
        assume (!granted_prefix_i[b] || prefix_ready[b]);
        assume (!(granted_i[b] && granted_prefix_i[b]));
        assume (!issued_i[b] || u_dut.busy[issued_ctx_i[b]]);
      end
      for (int k = 0; k < NumContexts; k++) begin
        assume (32'(u_dut.u_context.outstanding_q[k]) + 32'(u_dut.u_context.inc[k])
            >= 32'(u_dut.u_context.dec[k]));
        assume (32'(u_dut.u_context.deciding_q[k]) + 32'(u_dut.u_context.decide_inc[k])
            >= 32'(u_dut.u_context.decide_dec[k]));
      end

      // Output contract: admit on request, release only a context in scoring, return credit
      assume (!admit_i || score_valid);
      assume (!release_i || scoring_q[release_ctx_i]);
      assume (!(release_i && admit_i && score_tag.ctx == release_ctx_i));
      assume (32'(u_dut.u_retire.credit_q) + 32'(out_credit_i) <= OutDepth);

      // A context is bound only while free, and released only while busy
      p_bind_free : assert (!alloc.valid || !u_dut.busy[alloc.ctx]);
      p_release_busy : assert (!release_i || u_dut.busy[release_ctx_i]);
      p_scoring_busy : assert ((scoring_q & ~u_dut.busy) == '0);

      // Inductive strengthening: contexts in scoring are the admitted ones, and the completion
      // flags follow the landed fields
      p_admitted : assert (scoring_q == u_dut.admitted);
      p_admitted_kept : assert ((u_dut.admitted & ~u_dut.busy) == '0);
      for (int k = 0; k < NumContexts; k++) begin
        assert (!u_dut.busy[k] || u_dut.complete[k]
            == ((desc_i[u_dut.slot[k]].feature_mask & ~u_dut.vec[k].landed) == '0));
      end

      // A busy context keeps its message
      for (int k = 0; k < NumContexts; k++) begin
        assert (!(started_q && busy_q[k] && u_dut.busy[k])
            || (u_dut.seq[k] == seq_q[k] && u_dut.frame_tag[k] == frame_tag_q[k]
            && u_dut.msg_no[k] == msg_no_q[k] && u_dut.slot[k] == slot_q[k]));
      end

      // Messages reach scoring in the order they started
      if (Order) begin
        p_admit_order :
        assert (!(admit_i && admitted_any_q)
            || (score_tag.seq - admitted_seq_q != '0
            && next_seq_q - score_tag.seq < next_seq_q - admitted_seq_q));
      end

      // A message retires, admitted as a record or token or counted at once, exactly when every
      // older subscribed message has retired once, counting the overflow gap it carries
      if (Drops == 2) begin
        p_counted_in_order :
        assert (!(waiting_q && !queued_q && scored)
            || outcomes_q + TallyW'(score_tag.gap) == ahead_q);
        p_fault_in_order :
        assert (!(watch != '0 && u_dut.fault_now[watch_lane]) || outcomes == ahead);

        // Overflow drops are held only while the queue holds an entry
        p_hold_queued : assert (u_dut.hold == '0 || u_dut.q_any);
      end

      if (Drops != 0) begin
        p_admit_after_drops :
        assert (!(admit_i && waiting_q && !(!queued_q && scored))
            || next_seq_q - score_tag.seq > next_seq_q - watched_seq_q);

        // The harness follows the watched message through the queue and the contexts
        p_watched_entry :
        assert (!(waiting_q && queued_q) || (u_dut.u_queue.valid_q[entry_q]
            && u_dut.u_queue.seq_q[entry_q] == watched_seq_q));
        p_watched_context :
        assert (!(waiting_q && !queued_q) || (u_dut.busy[ctx_q] && !u_dut.admitted[ctx_q]
            && u_dut.seq[ctx_q] == watched_seq_q));
      end
    end
  end

endmodule
