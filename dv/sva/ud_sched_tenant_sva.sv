// Tenant context checks

module ud_sched_tenant_sva
  import ud_pkg::*;
#(
    parameter int unsigned Tenant = 0
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     alloc_valid_i,
    input logic    [       CtxW-1:0]                alloc_ctx_i,
    input logic                                     admit_i,
    input logic                                     release_i,
    input logic    [       CtxW-1:0]                release_ctx_i,
    input logic    [       CtxW-1:0]                score_ctx_i,
    input logic    [       SeqW-1:0]                score_seq_i,
    input logic    [     CountW-1:0]                score_gap_i,
    input ud_msg_t [            1:0]                lane_i,
    input logic    [            1:0]                wanted_i,
    input logic    [            1:0]                fault_now_i,
    input logic    [NumContexts-1:0]                busy_q,
    input logic    [NumContexts-1:0]                slot_q,
    input logic    [NumContexts-1:0][     SeqW-1:0] seq_q,
    input logic    [NumContexts-1:0][FrameTagW-1:0] frame_tag_q,
    input logic    [NumContexts-1:0][   MsgNoW-1:0] msg_no_q,
    input logic    [NumContexts-1:0]                admitted_q,
    input logic    [ QueueDepth-1:0]                entry_valid_q,
    input logic    [ QueueDepth-1:0][     SeqW-1:0] entry_seq_q
);

  logic [NumContexts-1:0] scoring_q;
  logic                   admitted_any_q;
  logic [       SeqW-1:0] admitted_seq_q;
  logic [       SeqW-1:0] seq_step;
  logic                   older_waiting;

  // Subscribed messages not yet retired, oldest first
  logic [       SeqW-1:0] pending_q      [$];
  logic                   retire_ok;
  int                     pending_count;
  int                     gap_index;
  logic [       SeqW-1:0] gap_seq;

  // Track the contexts in scoring and the last admission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scoring_q      <= '0;
      admitted_any_q <= 1'b0;
      admitted_seq_q <= '0;
    end else begin
      if (release_i) begin
        scoring_q[release_ctx_i] <= 1'b0;
      end
      if (admit_i) begin
        scoring_q[score_ctx_i] <= 1'b1;
        admitted_any_q         <= 1'b1;
        admitted_seq_q         <= score_seq_i;
      end
    end
  end

  // Sequence numbers wrap, so order them by the sign of the difference
  assign seq_step = score_seq_i - admitted_seq_q;

  // Find messages older than the one offered for scoring that are still in a context or queued.
  // A dropped message keeps its place and leaves as a token, so it counts as waiting too.
  always_comb begin
    older_waiting = 1'b0;
    for (int k = 0; k < NumContexts; k++) begin
      if (busy_q[k] && !admitted_q[k] && $signed(score_seq_i - seq_q[k]) > 0) begin
        older_waiting = 1'b1;
      end
    end
    for (int e = 0; e < QueueDepth; e++) begin
      if (entry_valid_q[e] && $signed(score_seq_i - entry_seq_q[e]) > 0) begin
        older_waiting = 1'b1;
      end
    end
  end

  // Check that an admission retires its gap of overflow drops and then its own message, and that
  // a drop counted at once retires the oldest message
  always_comb begin
    pending_count = pending_q.size();
    gap_index = int'(score_gap_i);
    gap_seq = '0;
    if (gap_index < pending_count) begin
      gap_seq = pending_q[gap_index];
    end
    retire_ok = 1'b1;
    if (admit_i) begin
      retire_ok = (gap_index < pending_count) && (gap_seq == score_seq_i);
    end else if (fault_now_i != '0) begin
      retire_ok = pending_count == 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q.delete();
    end else begin
      if (admit_i && retire_ok) begin
        for (longint i = 0; i <= longint'(score_gap_i); i++) begin
          void'(pending_q.pop_front());
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (wanted_i[l] && !fault_now_i[l]) begin
          pending_q.push_back(lane_i[l].seq);
        end
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_bind_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !busy_q[alloc_ctx_i])
  else $error("ud_sched_tenant_sva %0d: context %0d bound while busy", Tenant, alloc_ctx_i);

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> busy_q[release_ctx_i])
  else $error("ud_sched_tenant_sva %0d: context %0d released while free", Tenant, release_ctx_i);

  a_scoring_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (scoring_q & ~busy_q) == '0)
  else $error("ud_sched_tenant_sva %0d: contexts %b freed while in scoring", Tenant, scoring_q);

  a_admit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_i && admitted_any_q |-> seq_step != '0 && !seq_step[SeqW-1])
  else
    $error(
        "ud_sched_tenant_sva %0d: message %0d scored after message %0d",
        Tenant,
        score_seq_i,
        admitted_seq_q
    );

  a_admit_after_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> !older_waiting)
  else
    $error(
        "ud_sched_tenant_sva %0d: message %0d scored while an older message waits",
        Tenant,
        score_seq_i
    );

  a_retire_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ok)
  else
    $error(
        "ud_sched_tenant_sva %0d: retirement of message %0d with gap %0d out of order",
        Tenant,
        score_seq_i,
        score_gap_i
    );

  for (genvar k = 0; k < NumContexts; k++) begin : g_ctx
    a_identity :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[k] |=> !busy_q[k] || ($stable(
        seq_q[k]
    ) && $stable(
        frame_tag_q[k]
    ) && $stable(
        msg_no_q[k]
    ) && $stable(
        slot_q[k]
    )))
    else $error("ud_sched_tenant_sva %0d: context %0d changed its message while busy", Tenant, k);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

bind ud_sched_tenant ud_sched_tenant_sva #(
    .Tenant(Tenant)
) u_sched_tenant_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_o.valid),
    .alloc_ctx_i  (alloc_o.ctx),
    .admit_i      (admit_i),
    .release_i    (release_i),
    .release_ctx_i(release_ctx_i),
    .score_ctx_i  (score_tag_o.ctx),
    .score_seq_i  (score_tag_o.seq),
    .score_gap_i  (score_tag_o.gap),
    .lane_i       (lane_i),
    .wanted_i     (wanted),
    .fault_now_i  (fault_now),
    .busy_q       (busy),
    .slot_q       (slot),
    .seq_q        (seq),
    .frame_tag_q  (frame_tag),
    .msg_no_q     (msg_no),
    .admitted_q   (admitted),
    .entry_valid_q(u_queue.valid_q),
    .entry_seq_q  (u_queue.seq_q)
);
