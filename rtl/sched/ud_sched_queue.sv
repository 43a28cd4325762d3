// Feature-vector queue of one tenant

module ud_sched_queue
  import ud_pkg::*;
#(
    parameter int unsigned TagW = 4
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  ud_msg_t        [          1:0]                lane_i,
    input  ud_fvec_t       [          1:0]                lane_vec_i,
    input  ud_frame_t                                     frame_i,
    input  logic           [          1:0]                reserve_i,
    input  logic                                          slot_i,
    input  logic           [          1:0][NumFields-1:0] features_i,
    input  logic                                          flush_i,
    input  logic                                          pop_i,
    output logic                                          head_valid_o,
    output ud_drop_cause_e                                head_cause_o,
    output logic                                          head_arrived_o,
    output logic                                          head_slot_o,
    output logic           [     SeqW-1:0]                head_seq_o,
    output logic           [FrameTagW-1:0]                head_frame_tag_o,
    output logic           [   MsgNoW-1:0]                head_msg_no_o,
    output ud_fvec_t                                      rdata_o,
    output logic                                          any_o,
    output logic                                          live_o,
    output logic           [          1:0]                slot_busy_o,
    output logic           [          1:0]                overflow_o
);

  localparam int unsigned VecW = $bits(ud_fvec_t);

  // Entry state
  logic [QueueDepth-1:0] valid_q, valid_d;
  logic [QueueDepth-1:0] dropped_q, dropped_d;
  ud_drop_cause_e cause_q[QueueDepth], cause_d[QueueDepth];
  logic [QueueDepth-1:0] arrived_q, arrived_d;
  logic [QueueDepth-1:0] slot_q, slot_d;
  logic [QueueDepth-1:0] lane_q, lane_d;
  logic [QueueDepth-1:0][SeqW-1:0] seq_q, seq_d;
  logic [QueueDepth-1:0][FrameTagW-1:0] frame_tag_q, frame_tag_d;
  logic [QueueDepth-1:0][MsgNoW-1:0] msg_no_q, msg_no_d;
  logic [QueueW-1:0] head_q, head_d;
  logic [QueueDepth-1:0] head_onehot_q, head_onehot_d;
  logic [QueueW-1:0] read_addr_q;
  logic [QueueW-1:0] tail_q, tail_d;
  logic [QueueW:0] count_q, count_d;

  // Per-cycle moves
  logic                                  first_pop;
  logic [           1:0]                 reserve_count;
  logic                                  full;
  logic                                  nearly_full;
  logic [           1:0]                 extra;
  logic [           3:0][    QueueW-1:0] head_step;
  logic [           3:0][    QueueW-1:0] tail_step;
  logic [           3:0][QueueDepth-1:0] head_turn;
  logic [           3:0][      QueueW:0] count_step;
  logic [           1:0]                 pop_count;
  logic [QueueDepth-1:0]                 popped;
  logic [QueueDepth-1:0]                 overflowed;
  logic [           1:0][    QueueW-1:0] reserve_index;
  logic [           1:0]                 lane_done;
  logic [           1:0][QueueDepth-1:0] done_hit;
  logic [           1:0][    QueueW-1:0] lane_index;
  logic                                  bad_frame;
  logic [QueueDepth-1:0]                 reserved_new;
  logic [QueueDepth-1:0]                 reserved_valid;
  logic [QueueDepth-1:0]                 reserved_dropped;
  logic [           1:0]                 lane_truncated;
  logic [QueueDepth-1:0]                 closed_dropped;
  logic [QueueDepth-1:0]                 voided;
  logic [QueueDepth-1:0]                 flushed;
  logic [QueueDepth-1:0]                 truncated;
  logic [           1:0]                 overflow_q;

  // RAM ports
  logic [           1:0]                 write_q;
  logic [           1:0][    QueueW-1:0] write_index_q;
  logic                                  head_writing;
  logic [           1:0]                 ram_re;
  logic [           1:0][      VecW-1:0] ram_rdata;
  logic                                  read_lane_q;
  logic [           1:0]                 head_cause;

  assign bad_frame = frame_i.valid && frame_i.bad;

  // A dropped entry keeps its place and leaves through a context like any other
  assign first_pop = pop_i;
  assign reserve_count = 2'(reserve_i[0]) + 2'(reserve_i[1]);

  // Decode the overflow from flags of the registered count, because the pop and the reservations
  // arrive late and an adder behind them does not fit the cycle
  assign full = count_q == (QueueW + 1)'(QueueDepth);
  assign nearly_full = count_q == (QueueW + 1)'(QueueDepth - 1);
  assign extra[1] = full && !first_pop && (reserve_i == 2'b11);
  assign extra[0] = (full && !first_pop && (reserve_i != '0) && (reserve_i != 2'b11))
      || (full && first_pop && (reserve_i == 2'b11))
      || (nearly_full && !first_pop && (reserve_i == 2'b11));
  assign pop_count = 2'(first_pop) + extra;

  assign reserve_index[0] = tail_q;
  assign reserve_index[1] = reserve_i[0] ? tail_step[1] : tail_q;

  // Pointer and count steps of the registered state
  for (genvar i = 0; i < 4; i++) begin : g_step
    assign head_step[i] = head_q + QueueW'(i);
    assign tail_step[i] = tail_q + QueueW'(i);
    assign head_turn[i] = rotate(head_onehot_q, i);
  end

  for (genvar i = 0; i < 4; i++) begin : g_count_step
    assign count_step[i] = (32'(count_q) + i > QueueDepth + 1) ? (QueueW + 1)'(QueueDepth)
                                                                    : (QueueW + 1)'(32'(count_q) + i - 1);
  end

  always_comb begin
    reserved_new = '0;
    for (int l = 0; l < 2; l++) begin
      if (reserve_i[l]) begin
        reserved_new[reserve_index[l]] = 1'b1;
      end
    end
  end

  // Mark the popped entries from the one-hot head, which keeps the head pointer's fanout low
  always_comb begin
    popped     = '0;
    overflowed = '0;
    for (int i = 0; i < 3; i++) begin
      if (2'(i) < pop_count) begin
        popped = popped | head_turn[i];
        if (i >= int'(first_pop)) begin
          overflowed = overflowed | head_turn[i];
        end
      end
    end
  end

  // Find the entry that each lane ends. A head taken by a context this cycle is left to the
  // context, and entries dropped for overflow have always arrived.
  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_done[l] = lane_i[l].valid && lane_i[l].done;

    for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
      assign done_hit[l][e] = lane_done[l] && (reserve_i[l]
          ? (reserve_index[l] == QueueW'(e))
          : (valid_q[e] && !(pop_i && head_onehot_q[e]) && !arrived_q[e]
             && (seq_q[e][TagW-1:0] == lane_i[l].seq[TagW-1:0])));
    end
  end

  // Reserve tail entries
  always_comb begin
    reserved_valid   = valid_q & ~popped;
    reserved_dropped = dropped_q;
    slot_d           = slot_q;
    seq_d            = seq_q;
    frame_tag_d      = frame_tag_q;
    msg_no_d         = msg_no_q;
    for (int l = 0; l < 2; l++) begin
      if (reserve_i[l]) begin
        reserved_valid[reserve_index[l]]   = 1'b1;
        reserved_dropped[reserve_index[l]] = 1'b0;
        slot_d[reserve_index[l]]           = slot_i;
        seq_d[reserve_index[l]]            = lane_i[l].seq;
        frame_tag_d[reserve_index[l]]      = lane_i[l].frame_tag;
        msg_no_d[reserve_index[l]]         = lane_i[l].msg_no;
      end
    end
  end

  // Close messages and drop those missing a referenced field
  for (genvar l = 0; l < 2; l++) begin : g_close
    logic hit;
    logic hit_dropped;
    logic hit_slot;

    assign hit = |done_hit[l];
    assign hit_dropped = |(done_hit[l] & reserved_dropped);
    assign hit_slot = |(done_hit[l] & slot_d);
    assign lane_truncated[l] = hit && !hit_dropped
        && ((lane_i[l].absent & features_i[hit_slot]) != '0);

    always_comb begin
      lane_index[l] = '0;
      for (int e = 0; e < QueueDepth; e++) begin
        if (done_hit[l][e]) begin
          lane_index[l] = lane_index[l] | QueueW'(e);
        end
      end
    end
  end

  always_comb begin
    truncated = '0;
    for (int l = 0; l < 2; l++) begin
      if (lane_truncated[l]) begin
        truncated = truncated | done_hit[l];
      end
    end
  end

  assign closed_dropped = reserved_dropped | truncated;

  // Drop messages of a bad frame, then everything of a faulted tenant
  for (genvar e = 0; e < QueueDepth; e++) begin : g_void
    assign voided[e] = bad_frame && reserved_valid[e] && !closed_dropped[e]
        && (frame_tag_d[e] == frame_i.frame_tag);
  end

  assign flushed = flush_i ? reserved_valid & ~closed_dropped & ~voided : '0;

  // Keep the first cause of every entry, truncation ahead of a void in the same cycle
  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      if (reserved_dropped[e]) begin
        cause_d[e] = cause_q[e];
      end else if (truncated[e]) begin
        cause_d[e] = DropTruncated;
      end else if (voided[e]) begin
        cause_d[e] = DropVoid;
      end else begin
        cause_d[e] = DropFault;
      end
    end
  end

  // Register the overflow count, so that the tenant's hold adds registers only. A marked entry
  // pushed out counts as an overflow like any other.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else begin
      overflow_q <= extra;
    end
  end

  assign overflow_o = overflow_q;

  // Update the entry state and pointers
  assign valid_d = reserved_valid;
  assign dropped_d = closed_dropped | voided | flushed;
  assign arrived_d = (arrived_q & ~reserved_new) | done_hit[0] | done_hit[1];
  assign head_d = head_step[pop_count];
  assign head_onehot_d = head_turn[pop_count];
  assign tail_d = tail_step[reserve_count];
  // An overflow pops exactly the entries beyond the depth, so the count saturates
  assign count_d = count_step[reserve_count+2'(!first_pop)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      dropped_q     <= '0;
      arrived_q     <= '0;
      head_q        <= '0;
      head_onehot_q <= QueueDepth'(1);
      tail_q        <= '0;
      count_q       <= '0;
      write_q       <= '0;
      read_lane_q   <= 1'b0;
    end else begin
      valid_q   <= valid_d;
      dropped_q <= dropped_d;
      arrived_q <= arrived_d;
      head_q    <= head_d;
      head_onehot_q <= head_onehot_d;
      tail_q    <= tail_d;
      count_q   <= count_d;
      write_q   <= {|done_hit[1], |done_hit[0]};
      if (pop_i) begin
        read_lane_q <= |(head_onehot_q & lane_q);
      end
    end
  end

  // Keep a copy of the head pointer for the RAM read address, so that the address pins of every
  // RAM column stay off the head pointer's paths. It is read only when a valid head is popped.
  always_ff @(posedge clk_i) begin
    read_addr_q <= head_d;
  end

  // Message identity is qualified by the valid bits, and the cause by the dropped bits
  always_ff @(posedge clk_i) begin
    cause_q     <= cause_d;
    slot_q      <= slot_d;
    lane_q      <= lane_d;
    seq_q       <= seq_d;
    frame_tag_q <= frame_tag_d;
    msg_no_q    <= msg_no_d;
  end

  // Note the lane that ended each entry, whose RAM holds its vector
  always_comb begin
    lane_d = lane_q;
    for (int e = 0; e < QueueDepth; e++) begin
      if (done_hit[1][e]) begin
        lane_d[e] = 1'b1;
      end else if (done_hit[0][e]) begin
        lane_d[e] = 1'b0;
      end
    end
  end

  // Write each ended vector a cycle late from the lane copy, into the RAM of its lane, so that the
  // entry match stays off the RAM ports. Both lanes can end queued messages in one cycle.
  always_ff @(posedge clk_i) begin
    write_index_q[0] <= lane_index[0];
    write_index_q[1] <= lane_index[1];
  end

  // Read the head in every cycle that the RAM holds an arrived entry, so that the read enable of
  // every column comes from registers and not from the pop. Only a popped head's word is used.
  for (genvar l = 0; l < 2; l++) begin : g_ram
    assign ram_re[l] = |(valid_q & arrived_q & (l == 0 ? ~lane_q : lane_q));

    ud_ram_1r1w #(
        .Depth(QueueDepth),
        .Width(VecW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write_q[l]),
        .waddr_i(write_index_q[l]),
        .wdata_i(lane_vec_i[l]),
        .re_i   (ram_re[l]),
        .raddr_i(read_addr_q),
        .rdata_o(ram_rdata[l])
    );
  end

  assign rdata_o = ram_rdata[read_lane_q];

  // Hold the head back for the cycle its vector is written
  assign head_writing = (write_q[0] && (write_index_q[0] == head_q))
      || (write_q[1] && (write_index_q[1] == head_q));

  // Head and occupancy
  assign head_valid_o = |(head_onehot_q & valid_q) && !head_writing;
  assign head_arrived_o = |(head_onehot_q & arrived_q);
  assign head_slot_o = |(head_onehot_q & slot_q);

  always_comb begin
    head_cause       = '0;
    head_seq_o       = '0;
    head_frame_tag_o = '0;
    head_msg_no_o    = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (head_onehot_q[e]) begin
        head_cause       = head_cause | (dropped_q[e] ? 2'(cause_q[e]) : 2'b00);
        head_seq_o       = head_seq_o | seq_q[e];
        head_frame_tag_o = head_frame_tag_o | frame_tag_q[e];
        head_msg_no_o    = head_msg_no_o | msg_no_q[e];
      end
    end
  end
  assign head_cause_o = ud_drop_cause_e'(head_cause);
  assign any_o = |valid_q;
  assign live_o = |(valid_q & ~dropped_q);
  assign slot_busy_o[0] = |(valid_q & ~dropped_q & ~slot_q);
  assign slot_busy_o[1] = |(valid_q & ~dropped_q & slot_q);

  function automatic logic [QueueDepth-1:0] rotate(logic [QueueDepth-1:0] bits, int amount);
    return (bits << amount) | (bits >> (QueueDepth - amount));
  endfunction

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q <= (QueueW + 1)'(QueueDepth)) && ($countones(
      valid_q
  ) == int'(count_q)))
  else $error("ud_sched_queue: occupancy %0d out of step", count_q);

  a_head_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_onehot_q == (QueueDepth'(1) << head_q))
  else $error("ud_sched_queue: one-hot head out of step");

  a_read_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> (read_addr_q == head_q))
  else $error("ud_sched_queue: RAM read address out of step with the head");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("ud_sched_queue: pop of an empty head");

  a_write_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_q == 2'b11) |-> (write_index_q[0] != write_index_q[1]))
  else $error("ud_sched_queue: both lanes write one entry");

  a_overflow_arrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (overflowed & ~arrived_q & ~dropped_q) == '0)
  else $error("ud_sched_queue: overflow dropped a message still arriving");

  a_one_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      done_hit[0]
  ) && $onehot0(
      done_hit[1]
  ))
  else $error("ud_sched_queue: message end matches two entries");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
