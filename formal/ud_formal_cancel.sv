// Cancel drain proof at a small bitmap

module ud_formal_cancel
  import ud_pkg::*;
#(
    parameter int unsigned MapBits = 4,
    parameter int unsigned IndexW  = $clog2(MapBits),
    parameter int unsigned CountW  = 6,
    parameter int unsigned Quiet   = 2 * MapBits + 4
) (
    input logic               clk_i,
    input logic               close_good_i,
    input logic               close_bad_i,
    input logic               mark_i,
    input logic [ IndexW-1:0] mark_index_i,
    input logic [RecSeqW-1:0] mark_seq_i,
    input logic               ready_i
);

  logic               rst_n;
  logic               started_q = 1'b0;
  logic               hold;
  logic               cancel_valid;
  logic [RecSeqW-1:0] cancel_seq;
  logic               cancel_sent;

  // Shadow of the open frame
  logic [MapBits-1:0] seen_q;
  logic               any_q;
  logic [RecSeqW-1:0] base_q;
  logic [ CountW-1:0] open_q;

  // Cancels owed and sent
  logic [ CountW-1:0] owed_q;
  logic [ CountW-1:0] sent_q;
  logic [ CountW-1:0] quiet_q;
  logic               close;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  assign cancel_sent = cancel_valid && ready_i;
  assign close = close_good_i || close_bad_i;

  ud_egress_cancel #(
      .MapBits(MapBits),
      .IndexW (IndexW)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .close_good_i  (close_good_i),
      .close_bad_i   (close_bad_i),
      .mark_i        (mark_i),
      .mark_index_i  (mark_index_i),
      .mark_seq_i    (mark_seq_i),
      .hold_o        (hold),
      .cancel_valid_o(cancel_valid),
      .cancel_seq_o  (cancel_seq),
      .cancel_sent_i (cancel_sent)
  );

  // Track the marks of the open frame and the cancels they owe
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      seen_q  <= '0;
      any_q   <= 1'b0;
      open_q  <= '0;
      owed_q  <= '0;
      sent_q  <= '0;
      quiet_q <= '0;
    end else begin
      if (close) begin
        seen_q <= '0;
        any_q  <= 1'b0;
        open_q <= '0;
        if (close_bad_i) owed_q <= owed_q + open_q;
      end else if (mark_i) begin
        seen_q[mark_index_i] <= 1'b1;
        any_q <= 1'b1;
        base_q <= mark_seq_i - RecSeqW'(mark_index_i);
        open_q <= open_q + 1'b1;
      end
      if (cancel_sent) sent_q <= sent_q + 1'b1;
      if (close || mark_i || !ready_i) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Egress contract: one close at a time, marks only outside a hold and a close, each
      // message number once a frame, one frame base
      assume (!(close_good_i && close_bad_i));
      assume (!mark_i || (!hold && !close));
      assume (!mark_i || !seen_q[mark_index_i]);
      assume (!mark_i || !any_q || mark_seq_i - RecSeqW'(mark_index_i) == base_q);
      assume (owed_q < CountW'(48));

      // Inductive strengthening: the shadow counts agree with the bitmaps
      p_owed :
      assert (owed_q - sent_q == CountW'($countones(
          u_dut.drain_map_q
      )) + CountW'(u_dut.slot_valid_q) + (u_dut.pending_q ? CountW'($countones(
          u_dut.open_map_q
      )) : '0));
      p_open :
      assert (u_dut.pending_q ? open_q == '0 && seen_q == '0 :
          seen_q == u_dut.open_map_q && open_q == CountW'($countones(
          u_dut.open_map_q
      )));
      p_any : assert (any_q == (seen_q != '0));
      p_used : assert (u_dut.open_used_q == (u_dut.open_map_q != '0));
      p_pending : assert (!u_dut.pending_q || u_dut.open_used_q);

      // Never more cancels than records sent in bad frames
      p_no_extra : assert (sent_q <= owed_q);

      // Every owed cancel is out within the bound once the feed and the gateway allow
      p_bounded : assert (quiet_q < CountW'(Quiet) || sent_q == owed_q);
    end
  end

endmodule
