// Feature-vector queue proof

module ud_formal_queue
  import ud_pkg::*;
#(
    parameter bit Order = 1'b1
) (
    input logic                           clk_i,
    input ud_msg_t   [1:0]                lane_i,
    input ud_fvec_t  [1:0]                lane_vec_i,
    input ud_frame_t                      frame_i,
    input logic      [1:0]                reserve_i,
    input logic                           slot_i,
    input logic      [1:0][NumFields-1:0] features_i,
    input logic                           flush_i,
    input logic                           pop_i
);

  localparam int unsigned DropW = $clog2(QueueDepth + 3);
  localparam int unsigned LiveW = QueueW + 4;
  localparam int unsigned Window = 4;

  logic                                rst_n;
  logic                                started_q = 1'b0;
  logic                                head_valid;
  logic                                head_arrived;
  logic                                head_slot;
  logic     [      SeqW-1:0]           head_seq;
  logic     [ FrameTagW-1:0]           head_frame_tag;
  logic     [    MsgNoW-1:0]           head_msg_no;
  ud_fvec_t                            rdata;
  logic                                live;
  logic     [           1:0]           slot_busy;
  logic     [     DropW-1:0]           drop_overflow;
  logic     [     DropW-1:0]           drop_truncated;
  logic     [     DropW-1:0]           drop_void;
  logic     [     DropW-1:0]           drop_fault;

  // Messages as the parser numbers them
  logic     [      SeqW-1:0]           next_seq_q;
  logic     [      SeqW-1:0]           next_seq;
  logic     [    Window-1:0]           open_q;
  logic     [    Window-1:0]           open_started;
  logic     [    Window-1:0]           open_d;
  logic     [           1:0]           start;
  logic     [           1:0]           done;
  logic     [           1:0][SeqW-1:0] done_age;

  // Entries reserved and gone
  logic     [     LiveW-1:0]           live_q;
  logic     [     LiveW-1:0]           dropped_now;
  logic     [     LiveW-1:0]           live_now;
  logic     [           1:0]           reserve_count;
  logic     [      SeqW-1:0]           horizon_q;

  // Overflow of a queue with no other drops
  logic                                clean_q;
  logic                                clean;
  logic     [     LiveW-1:0]           room;
  logic     [     LiveW-1:0]           overflow;
  logic     [     LiveW-1:0]           overflow_q;
  logic     [    QueueW-1:0]           evicted_index;

  // Entries by place and age
  logic     [QueueDepth-1:0][QueueW:0] rank;
  logic     [QueueDepth-1:0][SeqW-1:0] entry_age;
  logic     [QueueDepth-1:0]           arriving;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    assign rank[e] = (QueueW + 1)'(QueueW'(QueueW'(e) - u_dut.head_q));
    assign entry_age[e] = next_seq_q - u_dut.seq_q[e];
    assign arriving[e] = u_dut.valid_q[e] && !u_dut.arrived_q[e];
  end

  // Age from the next start, which orders entries without wrapping
  function automatic logic [SeqW-1:0] age(logic [SeqW-1:0] seq);
    return next_seq_q - seq;
  endfunction

  // Stop at a queue deeper than the layout size, where the induction step does not finish
  if (QueueDepth > 8) begin : g_size
    $error("ud_formal_queue: needs the UD_LAYOUT configuration, found a queue of %0d", QueueDepth);
  end

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  ud_sched_queue u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lane_i          (lane_i),
      .lane_vec_i      (lane_vec_i),
      .frame_i         (frame_i),
      .reserve_i       (reserve_i),
      .slot_i          (slot_i),
      .features_i      (features_i),
      .flush_i         (flush_i),
      .pop_i           (pop_i),
      .head_valid_o    (head_valid),
      .head_arrived_o  (head_arrived),
      .head_slot_o     (head_slot),
      .head_seq_o      (head_seq),
      .head_frame_tag_o(head_frame_tag),
      .head_msg_no_o   (head_msg_no),
      .rdata_o         (rdata),
      .live_o          (live),
      .slot_busy_o     (slot_busy),
      .drop_overflow_o (drop_overflow),
      .drop_truncated_o(drop_truncated),
      .drop_void_o     (drop_void),
      .drop_fault_o    (drop_fault)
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

  // Count what is reserved, popped and dropped
  assign reserve_count = 2'(reserve_i[0]) + 2'(reserve_i[1]);
  assign dropped_now = LiveW'(drop_overflow) + LiveW'(drop_truncated) + LiveW'(drop_void)
      + LiveW'(drop_fault);
  assign live_now = live_q - dropped_now;

  // Only overflow drops while no frame closes bad, no message misses a field and no fault flushes
  assign clean = clean_q && !flush_i && !(frame_i.valid && frame_i.bad)
      && !(done[0] && lane_i[0].absent != '0) && !(done[1] && lane_i[1].absent != '0);
  assign room = live_now - LiveW'(pop_i) + LiveW'(reserve_count);
  assign overflow = (room > LiveW'(QueueDepth)) ? room - LiveW'(QueueDepth) : '0;
  assign evicted_index = u_dut.head_q + QueueW'(pop_i) + QueueW'(overflow) - QueueW'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      open_q     <= '0;
      live_q     <= '0;
      clean_q    <= 1'b1;
      overflow_q <= '0;
      horizon_q  <= '1;
    end else begin
      next_seq_q <= next_seq;
      open_q     <= open_d;
      live_q     <= live_now - LiveW'(pop_i) + LiveW'(reserve_count);
      // Move the horizon past every entry that has left
      if (u_dut.count_q == '0) begin
        horizon_q <= next_seq_q - SeqW'(1);
      end else if (clean && overflow != '0) begin
        horizon_q <= u_dut.seq_q[evicted_index];
      end else if (pop_i) begin
        horizon_q <= head_seq;
      end
      clean_q    <= clean;
      overflow_q <= clean ? overflow : '0;
    end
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

      // Each lane carries its own message, so a lane never ends the other lane's start
      assume (!(start[0] && done[1]) || lane_i[0].seq != lane_i[1].seq);
      assume (!(start[1] && done[0]) || lane_i[0].seq != lane_i[1].seq);

      // No entry waits while 2^30 later messages start
      assume (age(horizon_q) < SeqW'(1 << 30));

      // Tenant contract: reserve at a start, pop a live head, neither while flushing
      for (int l = 0; l < 2; l++) begin
        assume (!reserve_i[l] || (start[l] && !flush_i));
      end
      assume (!pop_i || (head_valid && !flush_i));

      // Every reserved entry leaves once, as a pop or as one counted drop
      p_live : assert (live == (live_now != '0));
      p_live_bound : assert (live_q >= dropped_now && live_now <= LiveW'(QueueDepth));

      // A full queue drops as many entries as overflow
      p_overflow_count : assert (!clean_q || LiveW'(drop_overflow) == overflow_q);

      // Entries leave in the order they were reserved, so a pop is newer than every entry that
      // left before it, overflow drops included, and older than the next start
      if (Order) begin
        p_pop_order : assert (!pop_i || (age(head_seq) != '0 && age(head_seq) < age(horizon_q)));
      end

      // Inductive strengthening: occupancy, ring order and the harness counts agree
      p_count : assert (int'(live_now) == $countones(u_dut.valid_q & ~u_dut.dropped_q));
      p_clean :
      assert (!clean_q || (u_dut.dropped_q == '0 && dropped_now == LiveW'(drop_overflow)));
      p_head : assert (u_dut.head_onehot_q == (QueueDepth'(1) << u_dut.head_q));
      p_tail :
      assert (u_dut.tail_q == u_dut.head_q + QueueW'(u_dut.count_q)
          && u_dut.count_q <= (QueueW + 1)'(QueueDepth));
      for (int e = 0; e < QueueDepth; e++) begin
        assert (u_dut.valid_q[e] == (rank[e] < u_dut.count_q));
        if (Order) begin
          assert (!u_dut.valid_q[e] || (entry_age[e] != '0 && entry_age[e] < age(horizon_q)));
          assert (!(rank[e] + 1'b1 < u_dut.count_q) || entry_age[(e+1)%QueueDepth] < entry_age[e]);
        end

        // Only the two newest entries can still be arriving, each an open message
        assert (!arriving[e] || (entry_age[e] == SeqW'(1) && open_q[0])
            || (entry_age[e] == SeqW'(2) && open_q[1]));
        assert (!arriving[e] || rank[e] + 2'd2 >= u_dut.count_q);
        assert (!(arriving[e] && rank[e] + 2'd2 == u_dut.count_q)
            || (entry_age[e] == SeqW'(2) && entry_age[(e+1)%QueueDepth] == SeqW'(1)));
      end
    end
  end

endmodule
