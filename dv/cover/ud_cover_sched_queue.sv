// Feature-vector queue cover points

module ud_cover_sched_queue
  import ud_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [QueueDepth-1:0] overflowed,
    input logic [QueueDepth-1:0] dropped_q,
    input logic [QueueDepth-1:0] voided
);

  logic checks_off;

  assign checks_off = !rst_ni;

  cp_queue_full :
  cover property (@(posedge clk_i) disable iff (checks_off) (overflowed & ~dropped_q) != '0);

  cp_bad_frame_queued :
  cover property (@(posedge clk_i) disable iff (checks_off) voided != '0);

endmodule

bind ud_sched_queue ud_cover_sched_queue u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .overflowed(overflowed),
    .dropped_q (dropped_q),
    .voided    (voided)
);
