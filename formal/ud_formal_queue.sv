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
    input logic                           pop_i,
    input logic      [1:0]                watch_i
);

  localparam int unsigned LiveW = QueueW + 4;
  localparam int unsigned Window = 4;
  localparam int unsigned RankW = QueueW + 1;

  logic                           rst_n;
  logic                           started_q = 1'b0;
  logic                           head_valid;
  ud_drop_cause_e                 head_cause;
  logic                           head_arrived;
  logic                           head_slot;
  logic           [     SeqW-1:0] head_seq;
  logic           [FrameTagW-1:0] head_frame_tag;
  logic           [   MsgNoW-1:0] head_msg_no;
  ud_fvec_t                       rdata;
  logic                           any;
  logic                           live;
  logic           [          1:0] slot_busy;
  logic           [          1:0] drop_overflow;

  // Messages as the parser numbers them
  logic           [     SeqW-1:0] next_seq_q;
  logic           [     SeqW-1:0] next_seq;
  logic           [   Window-1:0] open_q;
  logic           [          1:0] start;
  logic           [          1:0] done;

  // Entries reserved and gone
  logic           [    LiveW-1:0] live_q;
  logic           [    LiveW-1:0] dropped_now;
  logic           [    LiveW-1:0] live_now;
  logic           [          1:0] reserve_count;

  // Overflow, the only way out besides a pop
  logic           [    LiveW-1:0] room;
  logic           [    LiveW-1:0] overflow;
  logic           [    LiveW-1:0] overflow_q;

  // Watched pair, the first picked reservation and one picked after it
  logic           [          1:0] watch;
  logic           [          1:0] pick_older;
  logic           [          1:0] pick_younger;
  logic                           older_live_q;
  logic           [   QueueW-1:0] older_index_q;
  logic           [     SeqW-1:0] older_seq_q;
  logic           [    RankW-1:0] newer_q;
  logic                           younger_live_q;
  logic           [   QueueW-1:0] younger_index_q;
  logic           [     SeqW-1:0] younger_seq_q;
  logic                           older_left;
  logic                           younger_left;
  logic           [    RankW-1:0] older_rank;
  logic           [    RankW-1:0] younger_rank;

  // Head entry marked dropped
  logic                           head_seen_dropped;

  assign head_seen_dropped = |(u_dut.head_onehot_q & u_dut.dropped_q);

  // Entries by place and age
  logic [QueueDepth-1:0][QueueW:0] rank;
  logic [QueueDepth-1:0][SeqW-1:0] entry_age;
  logic [QueueDepth-1:0]           arriving;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    assign rank[e] = (QueueW + 1)'(QueueW'(QueueW'(e) - u_dut.head_q));
    assign entry_age[e] = next_seq_q - u_dut.seq_q[e];
    assign arriving[e] = u_dut.valid_q[e] && !u_dut.arrived_q[e];
  end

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
      .head_cause_o    (head_cause),
      .head_arrived_o  (head_arrived),
      .head_slot_o     (head_slot),
      .head_seq_o      (head_seq),
      .head_frame_tag_o(head_frame_tag),
      .head_msg_no_o   (head_msg_no),
      .rdata_o         (rdata),
      .any_o           (any),
      .live_o          (live),
      .slot_busy_o     (slot_busy),
      .overflow_o      (drop_overflow)
  );

  ud_formal_lanes #(
      .Window(Window)
  ) u_lanes (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lane_i        (lane_i),
      .start_o       (start),
      .done_o        (done),
      .done_age_o    (),
      .next_seq_o    (next_seq_q),
      .next_seq_d_o  (next_seq),
      .open_o        (open_q),
      .open_started_o()
  );

  // Count what is reserved, popped and pushed out. A dropped entry stays until it is popped.
  assign reserve_count = 2'(reserve_i[0]) + 2'(reserve_i[1]);
  assign dropped_now = LiveW'(drop_overflow);
  assign live_now = live_q - dropped_now;
  assign room = live_now - LiveW'(pop_i) + LiveW'(reserve_count);
  assign overflow = (room > LiveW'(QueueDepth)) ? room - LiveW'(QueueDepth) : '0;

  // Pick the older entry first, then a younger one while the older is queued
  assign watch = watch_i & reserve_i;

  always_comb begin
    pick_older   = '0;
    pick_younger = '0;
    if (!older_live_q && !younger_live_q) begin
      if (watch[0]) begin
        pick_older[0]   = 1'b1;
        pick_younger[1] = watch[1];
      end else begin
        pick_older[1] = watch[1];
      end
    end else if (older_live_q && !younger_live_q) begin
      pick_younger[0] = watch[0];
      pick_younger[1] = watch[1] && !watch[0];
    end
  end

  assign older_left   = older_live_q && u_dut.popped[older_index_q];
  assign younger_left = younger_live_q && u_dut.popped[younger_index_q];
  assign older_rank   = rank[older_index_q];
  assign younger_rank = rank[younger_index_q];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      live_q     <= '0;
      overflow_q <= '0;
    end else begin
      live_q     <= live_now - LiveW'(pop_i) + LiveW'(reserve_count);
      overflow_q <= overflow;
    end
  end

  // Follow the watched pair and count the reservations behind the older entry
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      older_live_q   <= 1'b0;
      younger_live_q <= 1'b0;
      newer_q        <= '0;
    end else begin
      if (pick_older != '0) begin
        older_live_q  <= 1'b1;
        older_index_q <= u_dut.reserve_index[pick_older[1]];
        older_seq_q   <= lane_i[pick_older[1]].seq;
        newer_q       <= RankW'(pick_older[0] && reserve_i[1]);
      end else begin
        if (older_left) begin
          older_live_q <= 1'b0;
        end
        newer_q <= newer_q + RankW'(reserve_count);
      end
      if (pick_younger != '0) begin
        younger_live_q  <= 1'b1;
        younger_index_q <= u_dut.reserve_index[pick_younger[1]];
        younger_seq_q   <= lane_i[pick_younger[1]].seq;
      end else if (younger_left) begin
        younger_live_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Tenant contract: reserve at a start, pop a valid head
      for (int l = 0; l < 2; l++) begin
        assume (!reserve_i[l] || start[l]);
      end
      assume (!pop_i || head_valid);

      // Every reserved entry leaves once, as a pop or as one overflow drop, and a dropped entry
      // keeps a cause
      p_live : assert (any == (live_now != '0));
      p_live_bound : assert (live_q >= dropped_now && live_now <= LiveW'(QueueDepth));
      p_head_cause : assert (!head_valid || (head_cause != DropNone) == (head_seen_dropped));

      // A full queue drops as many entries as overflow
      p_overflow_count : assert (LiveW'(drop_overflow) == overflow_q);

      // Entries leave in the order they were reserved, and a pop shows the head's own message
      if (Order) begin
        p_order : assert (!(younger_left && older_live_q && !older_left));
        p_pop_older :
        assert (!(older_live_q && pop_i && u_dut.head_q == older_index_q)
            || head_seq == older_seq_q);
        p_pop_younger :
        assert (!(younger_live_q && pop_i && u_dut.head_q == younger_index_q)
            || head_seq == younger_seq_q);

        // A full queue drops the oldest, so an entry is dropped for overflow exactly when the
        // queue holds as many entries behind it
        p_overflow_oldest :
        assert (!(older_live_q && u_dut.overflowed[older_index_q])
            || 32'(newer_q) + 32'(reserve_count) >= QueueDepth);
        p_newer_bound : assert (!older_live_q || 32'(newer_q) < QueueDepth);

        // Inductive strengthening: the watched entries hold their place and message
        p_older_entry :
        assert (!older_live_q || (u_dut.valid_q[older_index_q]
            && u_dut.seq_q[older_index_q] == older_seq_q
            && 32'(newer_q) == 32'(u_dut.count_q) - 32'(older_rank) - 1));
        p_younger_entry :
        assert (!younger_live_q || (u_dut.valid_q[younger_index_q]
            && u_dut.seq_q[younger_index_q] == younger_seq_q));
        p_pair_rank : assert (!(older_live_q && younger_live_q) || older_rank < younger_rank);
      end

      // Inductive strengthening: occupancy, ring order and the harness counts agree
      p_count : assert (int'(live_now) == $countones(u_dut.valid_q));
      p_head : assert (u_dut.head_onehot_q == (QueueDepth'(1) << u_dut.head_q));
      p_tail :
      assert (u_dut.tail_q == u_dut.head_q + QueueW'(u_dut.count_q)
          && u_dut.count_q <= (QueueW + 1)'(QueueDepth));
      for (int e = 0; e < QueueDepth; e++) begin
        assert (u_dut.valid_q[e] == (rank[e] < u_dut.count_q));
        assert (!(u_dut.valid_q[e] && u_dut.dropped_q[e]) || u_dut.cause_q[e] != DropNone);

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
