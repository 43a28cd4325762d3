// Output unit order checks

module ud_egress_sva
  import ud_pkg::*;
#(
    parameter type         dec_t  = ud_dec_t,
    parameter int unsigned StoreW = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input dec_t                                      dec_i,
    input ud_egress_evt_t                            evt_o       [NumTenants],
    input logic                                      tvalid_o,
    input logic                                      tready_i,
    input logic           [      DecW-1:0]           tdata_o,
    input logic           [  DecUserW-1:0]           tuser_o,
    input logic           [  DecDestW-1:0]           tdest_o,
    input logic           [NumTenants-1:0]           head_valid_q,
    input logic           [NumTenants-1:0][StoreW:0] count_q
);

  localparam int unsigned TallyW = 32;
  localparam int unsigned CancelBit = ClassW;

  // Entry as written, kept until it retires
  typedef struct packed {
    logic               token;
    ud_drop_cause_e     cause;
    logic [CountW-1:0]  gap;
    logic [RecSeqW-1:0] seq;
  } written_t;

  logic [RecSeqW-1:0] out_seq;
  logic               cancel;

  assign out_seq = tdata_o[DecW-1-:RecSeqW];
  assign cancel  = tuser_o[CancelBit];

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    logic                   taken;
    logic                   arrive;
    logic                   any_taken_q;
    logic                   any_cancel_q;
    logic     [RecSeqW-1:0] last_taken_q;
    logic     [RecSeqW-1:0] last_cancel_q;
    logic     [ TallyW-1:0] arrived_q;
    logic     [ TallyW-1:0] left_q;
    logic     [ TallyW-1:0] left_now;
    logic                   retired;
    logic                   dropped;
    written_t               written_q     [$];
    written_t               oldest;
    logic                   any_written;
    logic     [ CountW-1:0] gap_written_q;
    logic     [ CountW-1:0] gap_counted_q;

    assign taken = tvalid_o && tready_i && (32'(tdest_o) == t);
    assign arrive = dec_i.valid && (32'(dec_i.tag.tenant) == t);
    assign dropped = evt_o[t].drop_truncated || evt_o[t].drop_fault || evt_o[t].drop_void;
    assign retired = evt_o[t].decision || dropped;
    assign left_now = TallyW'(evt_o[t].decision) + TallyW'(evt_o[t].drop_truncated)
        + TallyW'(evt_o[t].drop_fault) + TallyW'(evt_o[t].drop_void);

    // Read the oldest entry not yet retired
    always_comb begin
      any_written = (written_q.size() != 0);
      oldest = any_written ? written_q[0] : '0;
    end

    // Keep the entries in the order they were written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q.delete();
      end else begin
        if (retired && any_written) begin
          void'(written_q.pop_front());
        end
        if (arrive) begin
          written_q.push_back('{token: dec_i.tag.token, cause: dec_i.tag.cause,
                              gap: dec_i.tag.gap, seq: dec_i.rec.seq});
        end
      end
    end

    // Track what each tenant sent and what left its queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        any_taken_q   <= 1'b0;
        any_cancel_q  <= 1'b0;
        last_taken_q  <= '0;
        last_cancel_q <= '0;
        arrived_q     <= '0;
        left_q        <= '0;
        gap_written_q <= '0;
        gap_counted_q <= '0;
      end else begin
        if (taken && !cancel) begin
          any_taken_q  <= 1'b1;
          last_taken_q <= out_seq;
        end
        if (taken && cancel) begin
          any_cancel_q  <= 1'b1;
          last_cancel_q <= out_seq;
        end
        arrived_q <= arrived_q + TallyW'(arrive);
        left_q    <= left_q + left_now;
        if (arrive) begin
          gap_written_q <= gap_written_q + dec_i.tag.gap;
        end
        gap_counted_q <= gap_counted_q + evt_o[t].drop_overflow;
      end
    end

    // verilator lint_off SYNCASYNCNET
    a_decision_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        taken && !cancel && any_taken_q |-> $signed(
        out_seq - last_taken_q
    ) > 0)
    else $error("ud_egress_sva: tenant %0d sent record %0d after %0d", t, out_seq, last_taken_q);

    a_cancel_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        taken && cancel |-> any_taken_q && ($signed(
        out_seq - last_taken_q
    ) <= 0) && (!any_cancel_q || ($signed(
        out_seq - last_cancel_q
    ) > 0)))
    else $error("ud_egress_sva: tenant %0d sent cancel %0d out of order", t, out_seq);

    a_retire_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retired |-> any_written)
    else $error("ud_egress_sva: tenant %0d retired an entry that was never written", t);

    a_token_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retired && oldest.token |-> !evt_o[t].decision
        && (evt_o[t].drop_truncated == (oldest.cause == DropTruncated))
        && (evt_o[t].drop_fault == (oldest.cause == DropFault))
        && (evt_o[t].drop_void == (oldest.cause == DropVoid)))
    else $error("ud_egress_sva: tenant %0d token retired out of order or with the wrong cause", t);

    a_record_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evt_o[t].decision |-> !oldest.token && (oldest.cause == DropNone) && tvalid_o
        && !cancel && (32'(tdest_o) == t) && (out_seq == oldest.seq))
    else
      $error("ud_egress_sva: tenant %0d loaded record %0d, expected %0d", t, out_seq, oldest.seq);

    a_record_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dropped && !oldest.token && (oldest.cause != DropNone) |->
        (evt_o[t].drop_truncated == (oldest.cause == DropTruncated))
        && (evt_o[t].drop_fault == (oldest.cause == DropFault))
        && (evt_o[t].drop_void == (oldest.cause == DropVoid)))
    else $error("ud_egress_sva: tenant %0d record dropped with a cause other than its own", t);

    a_record_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dropped && !oldest.token && (oldest.cause == DropNone) |-> !evt_o[t].drop_truncated)
    else $error("ud_egress_sva: tenant %0d record counted as truncated", t);

    a_gaps_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !head_valid_q[t] && (count_q[t] == '0) |->
        gap_written_q == gap_counted_q + evt_o[t].drop_overflow)
    else $error("ud_egress_sva: tenant %0d overflow gaps written and counted differ", t);

    a_gap_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evt_o[t].drop_overflow == (retired ? oldest.gap : '0))
    else
      $error(
          "ud_egress_sva: tenant %0d counted %0d overflow drops, expected %0d",
          t,
          evt_o[t].drop_overflow,
          retired ? oldest.gap : CountW'(0)
      );

    a_one_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {evt_o[t].decision, evt_o[t].drop_truncated, evt_o[t].drop_fault, evt_o[t].drop_void}
    ))
    else $error("ud_egress_sva: tenant %0d retired two entries in one cycle", t);

    a_none_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ##1 arrived_q == left_q + left_now + TallyW'(head_valid_q[t]) + TallyW'(count_q[t]))
    else $error("ud_egress_sva: tenant %0d lost or duplicated a record", t);
    // verilator lint_on SYNCASYNCNET
  end

endmodule

bind ud_egress ud_egress_sva #(
    .dec_t (dec_t),
    .StoreW(StoreW)
) u_egress_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dec_i       (dec_i),
    .evt_o       (evt_o),
    .tvalid_o    (tvalid_o),
    .tready_i    (tready_i),
    .tdata_o     (tdata_o),
    .tuser_o     (tuser_o),
    .tdest_o     (tdest_o),
    .head_valid_q(head_valid_q),
    .count_q     (count_q)
);
