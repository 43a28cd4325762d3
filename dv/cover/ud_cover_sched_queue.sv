// Feature-vector queue cover points

module ud_cover_sched_queue
  import ud_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic           [QueueDepth-1:0] overflowed,
    input logic           [QueueDepth-1:0] dropped_q,
    input logic           [QueueDepth-1:0] voided,
    input logic                            pop_i,
    input logic                            head_valid_o,
    input ud_drop_cause_e                  head_cause_o
);

  logic checks_off;

  assign checks_off = !rst_ni;

  cp_queue_full :
  cover property (@(posedge clk_i) disable iff (checks_off) (overflowed & ~dropped_q) != '0);

  cp_overflow_marked :
  cover property (@(posedge clk_i) disable iff (checks_off) (overflowed & dropped_q) != '0);

  cp_bad_frame_queued :
  cover property (@(posedge clk_i) disable iff (checks_off) voided != '0);

  cp_marked_bind :
  cover property (@(posedge clk_i) disable iff (checks_off)
      pop_i && head_valid_o && (head_cause_o != DropNone));

endmodule

bind ud_sched_queue ud_cover_sched_queue u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .overflowed  (overflowed),
    .dropped_q   (dropped_q),
    .voided      (voided),
    .pop_i       (pop_i),
    .head_valid_o(head_valid_o),
    .head_cause_o(head_cause_o)
);
