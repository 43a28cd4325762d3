// Feature-vector queue checks

module ud_sched_queue_sva
  import ud_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic           [           1:0]             reserve_i,
    input logic                                        pop_i,
    input logic           [      SeqW-1:0]             head_seq_o,
    input logic                                        head_valid_o,
    input ud_drop_cause_e                              head_cause_o,
    input logic                                        any_o,
    input logic           [           1:0]             overflow_o,
    input logic           [QueueDepth-1:0]             head_onehot_q,
    input logic           [QueueDepth-1:0]             dropped_q,
    input logic           [QueueDepth-1:0]             valid_q,
    input logic           [QueueDepth-1:0]             popped,
    input logic           [QueueDepth-1:0]             overflowed,
    input logic           [           1:0][QueueW-1:0] reserve_index
);

  localparam int unsigned LiveW = QueueW + 4;

  logic [     LiveW-1:0]           live_q;
  logic [     LiveW-1:0]           dropped_now;
  logic [     LiveW-1:0]           live_now;
  logic [     LiveW-1:0]           room;
  logic [     LiveW-1:0]           overflow;
  logic                            popped_any_q;
  logic [      SeqW-1:0]           last_pop_q;

  // Entries reserved behind each entry, saturated at the depth
  logic [QueueDepth-1:0][QueueW:0] newer_q;
  logic [           1:0]           reserve_count;
  logic                            leave_in_order;
  logic                            newest_kept;
  logic                            newer_bound;

  // Count what is reserved, popped and pushed out. A dropped entry stays until it is popped.
  assign dropped_now = LiveW'(overflow_o);
  assign live_now = live_q - dropped_now;
  assign room = live_now - LiveW'(pop_i) + LiveW'(reserve_i[0]) + LiveW'(reserve_i[1]);
  assign overflow = (room > LiveW'(QueueDepth)) ? room - LiveW'(QueueDepth) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      popped_any_q <= 1'b0;
      last_pop_q   <= '0;
    end else begin
      live_q <= live_now - LiveW'(pop_i) + LiveW'(reserve_i[0]) + LiveW'(reserve_i[1]);
      if (pop_i) begin
        popped_any_q <= 1'b1;
        last_pop_q   <= head_seq_o;
      end
    end
  end

  assign reserve_count = 2'(reserve_i[0]) + 2'(reserve_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer_q <= '0;
    end else begin
      for (int e = 0; e < QueueDepth; e++) begin
        if (reserve_i[0] && reserve_index[0] == QueueW'(e)) begin
          newer_q[e] <= (QueueW + 1)'(reserve_i[1]);
        end else if (reserve_i[1] && reserve_index[1] == QueueW'(e)) begin
          newer_q[e] <= '0;
        end else if (32'(newer_q[e]) + 32'(reserve_count) >= QueueDepth) begin
          newer_q[e] <= (QueueW + 1)'(QueueDepth);
        end else begin
          newer_q[e] <= newer_q[e] + (QueueW + 1)'(reserve_count);
        end
      end
    end
  end

  // Compare every pair of entries by the reservations behind them
  always_comb begin
    leave_in_order = 1'b1;
    newest_kept    = 1'b1;
    newer_bound    = 1'b1;
    for (int e = 0; e < QueueDepth; e++) begin
      for (int f = 0; f < QueueDepth; f++) begin
        if (valid_q[e] && valid_q[f] && (newer_q[f] > newer_q[e]) && popped[e] && !popped[f]) begin
          leave_in_order = 1'b0;
        end
      end
      if (valid_q[e] && overflowed[e] && (32'(newer_q[e]) + 32'(reserve_count) < QueueDepth)) begin
        newest_kept = 1'b0;
      end
      if (valid_q[e] && (32'(newer_q[e]) >= QueueDepth)) begin
        newer_bound = 1'b0;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_leaves_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##1 (any_o == (live_now != '0)) && (live_q >= dropped_now)
      && (live_now <= LiveW'(QueueDepth)))
  else $error("ud_sched_queue_sva: %0d entries counted, queue flag %0d", live_now, any_o);

  a_head_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o |-> (head_cause_o != DropNone) == (|(head_onehot_q & dropped_q)))
  else $error("ud_sched_queue_sva: head cause %0d out of step with its mark", head_cause_o);

  a_pop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && popped_any_q |-> $signed(
      head_seq_o - last_pop_q
  ) > 0)
  else $error("ud_sched_queue_sva: pop of message %0d after message %0d", head_seq_o, last_pop_q);

  a_overflow_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> LiveW'(overflow_o) == $past(
      overflow
  ))
  else $error("ud_sched_queue_sva: overflow dropped %0d entries", overflow_o);

  a_leave_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_in_order)
  else $error("ud_sched_queue_sva: entry left ahead of an older entry");

  a_overflow_newest_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) newest_kept && newer_bound)
  else $error("ud_sched_queue_sva: overflow dropped an entry with room behind it");
  // verilator lint_on SYNCASYNCNET

endmodule

bind ud_sched_queue ud_sched_queue_sva u_sched_queue_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reserve_i    (reserve_i),
    .pop_i        (pop_i),
    .head_seq_o   (head_seq_o),
    .head_valid_o (head_valid_o),
    .head_cause_o (head_cause_o),
    .any_o        (any_o),
    .overflow_o   (overflow_o),
    .head_onehot_q(head_onehot_q),
    .dropped_q    (dropped_q),
    .valid_q      (valid_q),
    .popped       (popped),
    .overflowed   (overflowed),
    .reserve_index(reserve_index)
);
