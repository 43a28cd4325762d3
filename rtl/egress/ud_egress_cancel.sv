// Sent bitmaps and cancel drain of one tenant

module ud_egress_cancel
  import ud_pkg::*;
#(
    parameter int unsigned MapBits = 256,
    parameter int unsigned IndexW  = $clog2(MapBits)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               close_good_i,
    input  logic               close_bad_i,
    input  logic               mark_i,
    input  logic [ IndexW-1:0] mark_index_i,
    input  logic [RecSeqW-1:0] mark_seq_i,
    output logic               hold_o,
    output logic               busy_o,
    output logic               cancel_valid_o,
    output logic [RecSeqW-1:0] cancel_seq_o,
    input  logic               cancel_sent_i
);

  // Open bitmap of the arriving frame
  logic [MapBits-1:0] open_map_q;
  logic [MapBits-1:0] open_map_d;
  logic [RecSeqW-1:0] open_base_q;
  logic               open_used_q;
  logic               open_used_d;
  logic               pending_q;
  logic               pending_d;

  // Draining copy of a bad frame
  logic [MapBits-1:0] drain_map_q;
  logic [MapBits-1:0] drain_map_d;
  logic [RecSeqW-1:0] drain_base_q;
  logic               found;
  logic [ IndexW-1:0] found_index;
  logic               move;

  // Cancel ready to send
  logic               slot_valid_q;
  logic [RecSeqW-1:0] slot_seq_q;
  logic               slot_load;

  // Find the lowest message number still to cancel
  ud_lowest_one #(
      .Width (MapBits),
      .IndexW(IndexW)
  ) u_lowest (
      .bits_i (drain_map_q),
      .found_o(found),
      .index_o(found_index)
  );

  assign slot_load = found && (!slot_valid_q || cancel_sent_i);

  // Hand a closed bad bitmap over once the draining copy has emptied
  assign move = !found && (pending_q || (close_bad_i && open_used_q));

  always_comb begin
    open_map_d  = open_map_q;
    open_used_d = open_used_q;
    pending_d   = pending_q;
    drain_map_d = drain_map_q;

    if (slot_load) begin
      drain_map_d[found_index] = 1'b0;
    end

    if (move) begin
      drain_map_d = open_map_q;
      open_map_d  = '0;
      open_used_d = 1'b0;
      pending_d   = 1'b0;
    end else if (close_bad_i && open_used_q && !pending_q) begin
      pending_d = 1'b1;
    end else if (close_good_i && !pending_q) begin
      open_map_d  = '0;
      open_used_d = 1'b0;
    end else if (mark_i) begin
      open_map_d[mark_index_i] = 1'b1;
      open_used_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_map_q   <= '0;
      open_used_q  <= 1'b0;
      pending_q    <= 1'b0;
      drain_map_q  <= '0;
      slot_valid_q <= 1'b0;
    end else begin
      open_map_q  <= open_map_d;
      open_used_q <= open_used_d;
      pending_q   <= pending_d;
      drain_map_q <= drain_map_d;
      if (slot_load) begin
        slot_valid_q <= 1'b1;
      end else if (cancel_sent_i) begin
        slot_valid_q <= 1'b0;
      end
    end
  end

  // Frame bases and cancel sequence numbers, qualified by the maps and the slot valid
  always_ff @(posedge clk_i) begin
    if (mark_i) begin
      open_base_q <= mark_seq_i - RecSeqW'(mark_index_i);
    end
    if (move) begin
      drain_base_q <= open_base_q;
    end
    if (slot_load) begin
      slot_seq_q <= drain_base_q + RecSeqW'(found_index);
    end
  end

  assign hold_o         = pending_q;
  assign busy_o         = pending_q || found || slot_valid_q;
  assign cancel_valid_o = slot_valid_q;
  assign cancel_seq_o   = slot_seq_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  logic [ IndexW-1:0] lowest_check;
  logic [ IndexW-1:0] slot_index_q;
  logic               slot_first_q;
  logic [RecSeqW-1:0] mark_base;

  always_comb begin
    lowest_check = '0;
    for (int i = MapBits - 1; i >= 0; i--) begin
      if (drain_map_q[i]) lowest_check = IndexW'(i);
    end
  end

  assign mark_base = mark_seq_i - RecSeqW'(mark_index_i);

  // Remember the last cancel loaded and whether a new drain began since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_index_q <= '0;
      slot_first_q <= 1'b1;
    end else begin
      if (slot_load) begin
        slot_index_q <= found_index;
        slot_first_q <= 1'b0;
      end
      if (move) begin
        slot_first_q <= 1'b1;
      end
    end
  end

  a_lowest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) found |-> found_index == lowest_check)
  else $error("ud_egress_cancel: finder missed the lowest message number");

  a_ascending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_load && !slot_first_q |-> found_index > slot_index_q)
  else $error("ud_egress_cancel: cancels out of message order");

  a_drain_only_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !move |-> (drain_map_d & ~drain_map_q) == '0)
  else $error("ud_egress_cancel: draining copy gained a bit");

  a_mark_only_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (open_map_d & ~open_map_q) != '0 |-> mark_i
      && (open_map_d & ~open_map_q) == (MapBits'(1) << mark_index_i))
  else $error("ud_egress_cancel: bitmap bit set without a sent record");

  a_mark_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_i |-> !pending_q && !close_good_i && !close_bad_i)
  else $error("ud_egress_cancel: record marked while held or at its frame close");

  a_one_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_i && open_used_q |-> mark_base == open_base_q)
  else $error("ud_egress_cancel: records of one frame disagree on the frame base");

  a_used_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_map_q != '0) == open_used_q)
  else $error("ud_egress_cancel: open bitmap use flag out of step");

  a_pending_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> open_used_q)
  else $error("ud_egress_cancel: empty bitmap waiting to drain");

  a_sent_with_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_sent_i |-> slot_valid_q)
  else $error("ud_egress_cancel: cancel sent without one ready");

  a_slot_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q && !cancel_sent_i |=> slot_valid_q && $stable(
      slot_seq_q
  ))
  else $error("ud_egress_cancel: cancel changed before it was sent");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
