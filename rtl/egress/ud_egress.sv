// Output queues and decision stream

module ud_egress
  import ud_pkg::*;
#(
    parameter type dec_t = ud_dec_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // The model slot is not needed to send a decision, and only the fault flag and egress
    // settings of a tenant are read.
    // verilator lint_off UNUSEDSIGNAL
    input  dec_t                            dec_i,
    input  ud_tenant_cfg_t                  tenant_cfg_i[NumTenants],
    // verilator lint_on UNUSEDSIGNAL
    input  ud_frame_t                       frame_i,
    output ud_release_t                     release_o,
    output logic           [NumTenants-1:0] out_credit_o,
    output ud_egress_evt_t                  evt_o       [NumTenants],
    output logic                            tvalid_o,
    input  logic                            tready_i,
    output logic           [      DecW-1:0] tdata_o,
    output logic                            tlast_o,
    output logic           [  DecUserW-1:0] tuser_o,
    output logic           [  DecDestW-1:0] tdest_o
);

  localparam int unsigned StoreDepth = OutDepth - 1;
  localparam int unsigned StoreW = $clog2(StoreDepth);
  localparam int unsigned FracW = 8;
  localparam int unsigned LevelW = 16 + FracW;
  localparam int unsigned CreditW = $clog2(OutDepth) + 2;
  localparam logic [LevelW-1:0] OneRecord = LevelW'(2 ** FracW);
  localparam int unsigned MapBits = 256;
  localparam int unsigned MapW = $clog2(MapBits);
  localparam int unsigned BadTags = 4;
  localparam int unsigned BadPtrW = $clog2(BadTags);
  localparam int unsigned CancelBit = ClassW;

  // Queue entry, a record or a token
  typedef struct packed {
    logic                 token;
    ud_drop_cause_e       cause;
    logic [CountW-1:0]    gap;
    logic                 void_msg;
    logic                 fault;
    logic                 urgent;
    logic [FrameTagW-1:0] frame_tag;
    logic [MsgNoW-1:0]    msg_no;
    ud_rec_t              rec;
  } entry_t;

  // Queues, each a head register and a store behind it
  logic           [NumTenants-1:0]                 head_valid_q;
  entry_t         [NumTenants-1:0]                 head_q;
  entry_t         [NumTenants-1:0][StoreDepth-1:0] store_q;
  logic           [NumTenants-1:0][    StoreW-1:0] rd_ptr_q;
  logic           [NumTenants-1:0][    StoreW-1:0] wr_ptr_q;
  logic           [NumTenants-1:0][      StoreW:0] count_q;

  // Candidates: an entry for an empty queue stands at its head in the cycle it arrives
  entry_t                                          arrival;
  entry_t         [NumTenants-1:0]                 cand;
  logic           [NumTenants-1:0]                 arriving;
  logic           [NumTenants-1:0]                 has_cand;
  logic           [NumTenants-1:0]                 cand_fault;
  logic           [NumTenants-1:0]                 cand_void;
  ud_drop_cause_e [NumTenants-1:0]                 cand_cause;
  logic           [NumTenants-1:0]                 drop;
  logic           [NumTenants-1:0]                 cand_open;
  logic           [NumTenants-1:0]                 held;
  logic           [NumTenants-1:0]                 eligible;
  logic           [NumTenants-1:0]                 sent;
  logic           [NumTenants-1:0]                 sent_record;
  logic           [NumTenants-1:0]                 sent_cancel;
  logic           [NumTenants-1:0]                 take;
  logic           [NumTenants-1:0]                 stored;
  logic           [NumTenants-1:0]                 push;
  logic           [NumTenants-1:0]                 pop;

  // Frames and cancels
  logic           [ FrameTagW-1:0]                 open_tag_q;
  logic                                            closing;
  logic           [   BadTags-1:0]                 bad_valid_q;
  logic           [   BadTags-1:0][ FrameTagW-1:0] bad_tag_q;
  logic           [   BadPtrW-1:0]                 bad_ptr_q;
  logic           [NumTenants-1:0]                 mark;
  logic           [NumTenants-1:0]                 cancel_hold;
  logic           [NumTenants-1:0]                 cancel_busy;
  logic           [NumTenants-1:0]                 cancel_valid;
  logic           [NumTenants-1:0][   RecSeqW-1:0] cancel_seq;

  // Arbiter
  logic           [NumTenants-1:0]                 out_backlogged;
  logic                                            out_free;
  logic           [NumTenants-1:0]                 urgent_set;
  logic           [NumTenants-1:0]                 weighted_set;
  logic           [NumTenants-1:0][   WeightW-1:0] out_weight;
  logic           [NumTenants-1:0]                 grant;
  logic                                            granted;
  logic           [   TenantW-1:0]                 grant_tenant;
  ud_rec_t                                         grant_rec;

  // Token buckets
  logic           [NumTenants-1:0]                 bucket_ok;
  logic           [NumTenants-1:0][    LevelW-1:0] level_d;
  logic           [NumTenants-1:0][    LevelW-1:0] level_q;

  // Output register
  logic                                            out_valid_q;
  logic           [      DecW-1:0]                 out_data_q;
  logic           [  DecUserW-1:0]                 out_user_q;
  logic           [   TenantW-1:0]                 out_tenant_q;

  // Credits and counters
  logic           [NumTenants-1:0][   CreditW-1:0] credit_due;
  logic           [NumTenants-1:0][   CreditW-1:0] credit_owed_q;
  logic           [NumTenants-1:0]                 credit_q;
  ud_egress_evt_t [NumTenants-1:0]                 evt_d;
  ud_egress_evt_t [NumTenants-1:0]                 evt_q;

  // ---------------------------------------------------------------------------
  // Candidates

  assign arrival.token = dec_i.tag.token;
  assign arrival.cause = dec_i.tag.cause;
  assign arrival.gap = dec_i.tag.gap;
  assign arrival.void_msg = dec_i.tag.void_msg || closed_bad(dec_i.tag.frame_tag);
  assign arrival.fault = dec_i.fault;
  assign arrival.urgent = dec_i.urgent;
  assign arrival.frame_tag = dec_i.tag.frame_tag;
  assign arrival.msg_no = dec_i.tag.msg_no;
  assign arrival.rec = dec_i.rec;

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      arriving[t] = dec_i.valid && (32'(dec_i.tag.tenant) == t);
      cand[t] = head_valid_q[t] ? head_q[t] : arrival;
      has_cand[t] = head_valid_q[t] || arriving[t];
      cand_fault[t] = cand[t].fault || tenant_cfg_i[t].faulted;
      cand_void[t] = cand[t].void_msg || closed_bad(cand[t].frame_tag);
      cand_cause[t] = drop_cause(cand[t].cause, cand_fault[t], cand_void[t]);
      drop[t] = has_cand[t] && (cand[t].token || (cand_cause[t] != DropNone));
      bucket_ok[t] = (tenant_cfg_i[t].bucket_rate == '0) || (level_q[t][LevelW-1:FracW] != '0);
      cand_open[t] = (cand[t].frame_tag == open_tag_q) && !closing;
      held[t] = cand_open[t] && (cand[t].msg_no[MsgNoW-1:MapW] != '0 || cancel_hold[t]);
      eligible[t] = cancel_valid[t] || (has_cand[t] && !drop[t] && bucket_ok[t] && !held[t]);
    end
  end

  // Free the context in the cycle its record or token is written
  always_comb begin
    release_o = '0;
    release_o.valid = dec_i.valid;
    release_o.tenant = dec_i.tag.tenant;
    release_o.ctx = dec_i.tag.ctx;
    release_o.dropped = dec_i.fault || tenant_cfg_i[dec_i.tag.tenant].faulted || arrival.void_msg
        || dec_i.tag.token || (dec_i.tag.cause != DropNone);
  end

  // ---------------------------------------------------------------------------
  // Frames

  assign closing = frame_i.valid && (frame_i.frame_tag == open_tag_q);

  // Track the open frame and the last frames that closed bad
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_tag_q  <= '0;
      bad_valid_q <= '0;
      bad_tag_q   <= '0;
      bad_ptr_q   <= '0;
    end else if (frame_i.valid) begin
      open_tag_q <= frame_i.frame_tag + 1'b1;
      for (int i = 0; i < BadTags; i++) begin
        if (bad_tag_q[i] == frame_i.frame_tag + 1'b1) begin
          bad_valid_q[i] <= 1'b0;
        end
      end
      if (frame_i.bad) begin
        bad_valid_q[bad_ptr_q] <= 1'b1;
        bad_tag_q[bad_ptr_q]   <= frame_i.frame_tag;
        bad_ptr_q              <= bad_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sent bitmaps and cancels

  for (genvar t = 0; t < NumTenants; t++) begin : g_cancel
    assign mark[t] = sent_record[t] && cand_open[t];

    ud_egress_cancel #(
        .MapBits(MapBits)
    ) u_cancel (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .close_good_i  (closing && !frame_i.bad),
        .close_bad_i   (closing && frame_i.bad),
        .mark_i        (mark[t]),
        .mark_index_i  (cand[t].msg_no[MapW-1:0]),
        .mark_seq_i    (cand[t].rec.seq),
        .hold_o        (cancel_hold[t]),
        .busy_o        (cancel_busy[t]),
        .cancel_valid_o(cancel_valid[t]),
        .cancel_seq_o  (cancel_seq[t]),
        .cancel_sent_i (sent_cancel[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Arbiter: urgent heads first, then weighted round robin

  // Rank a tenant second while its head is outside its share or it has cancels to send
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      out_backlogged[t] = !cand[t].urgent || cancel_busy[t];
      out_weight[t] = tenant_cfg_i[t].out_weight;
    end
  end

  // Choose before looking at tready, which only enables the updates.
  assign urgent_set   = eligible & ~out_backlogged;
  assign weighted_set = eligible & out_backlogged;

  ud_egress_arbiter u_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .urgent_i      (urgent_set),
      .weighted_i    (weighted_set),
      .weight_i      (out_weight),
      .granted_i     (granted),
      .grant_o       (grant),
      .grant_tenant_o(grant_tenant)
  );

  // Select the granted record, or the tenant's cancel
  always_comb begin
    grant_rec = '0;
    for (int t = 0; t < NumTenants; t++) begin
      if (grant[t]) begin
        grant_rec = cand[t].rec;
        // A tenant's cancels go ahead of its own decisions
        if (cancel_valid[t]) begin
          grant_rec        = '0;
          grant_rec.cancel = 1'b1;
          grant_rec.seq    = cancel_seq[t];
        end
      end
    end
  end

  assign out_free = !out_valid_q || tready_i;
  assign sent = out_free ? grant : '0;
  assign sent_cancel = sent & cancel_valid;
  assign sent_record = sent & ~cancel_valid;
  assign granted = out_free && (grant != '0);

  // ---------------------------------------------------------------------------
  // Token buckets, one record being 256 units, cancels exempt

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      logic [LevelW-1:0] cap;
      logic [  LevelW:0] filled;
      logic [LevelW-1:0] capped;
      cap = {
        (tenant_cfg_i[t].bucket_depth == '0) ? 16'd1 : tenant_cfg_i[t].bucket_depth, FracW'(0)
      };
      filled = {1'b0, level_q[t]} + (LevelW + 1)'(tenant_cfg_i[t].bucket_rate);
      capped = (filled > {1'b0, cap}) ? cap : filled[LevelW-1:0];
      if (tenant_cfg_i[t].bucket_rate == '0) begin
        level_d[t] = cap;
      end else if (sent_record[t]) begin
        level_d[t] = capped - OneRecord;
      end else begin
        level_d[t] = capped;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Queues

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      take[t] = drop[t] || sent_record[t];
      stored[t] = (count_q[t] != '0);
      pop[t] = head_valid_q[t] && take[t] && stored[t];
      push[t] = arriving[t] && head_valid_q[t] && (stored[t] || !take[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      count_q      <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        if (head_valid_q[t]) begin
          if (take[t] && !stored[t] && !arriving[t]) begin
            head_valid_q[t] <= 1'b0;
          end
        end else if (arriving[t] && !take[t]) begin
          head_valid_q[t] <= 1'b1;
        end
        if (push[t]) begin
          wr_ptr_q[t] <= next_ptr(wr_ptr_q[t]);
        end
        if (pop[t]) begin
          rd_ptr_q[t] <= next_ptr(rd_ptr_q[t]);
        end
        if (push[t] && !pop[t]) begin
          count_q[t] <= count_q[t] + 1'b1;
        end else if (!push[t] && pop[t]) begin
          count_q[t] <= count_q[t] - 1'b1;
        end
      end
    end
  end

  // Refill the heads and mark entries of a frame that closed bad
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTenants; t++) begin
      if (pop[t]) begin
        head_q[t] <= store_q[t][rd_ptr_q[t]];
        head_q[t].void_msg <= store_q[t][rd_ptr_q[t]].void_msg || voided(
            frame_i, store_q[t][rd_ptr_q[t]].frame_tag
        );
      end else if (arriving[t] && (head_valid_q[t] ? take[t] : !take[t])) begin
        head_q[t] <= arrival;
      end else if (voided(frame_i, head_q[t].frame_tag)) begin
        head_q[t].void_msg <= 1'b1;
      end
      for (int i = 0; i < StoreDepth; i++) begin
        if (push[t] && (32'(wr_ptr_q[t]) == i)) begin
          store_q[t][i] <= arrival;
        end else if (voided(frame_i, store_q[t][i].frame_tag)) begin
          store_q[t][i].void_msg <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_data_q   <= '0;
      out_user_q   <= '0;
      out_tenant_q <= '0;
    end else if (granted) begin
      out_valid_q  <= 1'b1;
      out_data_q   <= {grant_rec.seq, grant_rec.score, grant_rec.margin};
      out_user_q   <= {grant_rec.saturated, grant_rec.fire, grant_rec.cancel, grant_rec.cls};
      out_tenant_q <= grant_tenant;
    end else if (tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign tvalid_o = out_valid_q;
  assign tdata_o  = out_data_q;
  assign tuser_o  = out_user_q;
  always_comb begin
    tdest_o              = '0;
    tdest_o[TenantW-1:0] = out_tenant_q;
  end
  assign tlast_o = 1'b1;

  // ---------------------------------------------------------------------------
  // Credits and counters

  // A record leaving the stream and a token or dropped head of the same tenant can meet in one
  // cycle, so owed credits are counted and returned one per cycle. Cancels hold no credit.
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      credit_due[t] = credit_owed_q[t] + CreditW'(drop[t])
          + CreditW'(out_valid_q && tready_i && !out_user_q[CancelBit] && (32'(out_tenant_q) == t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_owed_q <= '0;
      credit_q      <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        credit_q[t] <= (credit_due[t] != '0);
        credit_owed_q[t] <= (credit_due[t] != '0) ? credit_due[t] - 1'b1 : '0;
      end
    end
  end

  assign out_credit_o = credit_q;

  // Retire the head once, with the overflow drops queued ahead of it
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      evt_d[t]                = '0;
      evt_d[t].decision       = sent_record[t];
      evt_d[t].cancel         = sent_cancel[t];
      evt_d[t].drop_truncated = drop[t] && (cand_cause[t] == DropTruncated);
      evt_d[t].drop_fault     = drop[t] && (cand_cause[t] == DropFault);
      evt_d[t].drop_void      = drop[t] && (cand_cause[t] == DropVoid);
      evt_d[t].drop_overflow  = take[t] ? cand[t].gap : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_evt
    assign evt_o[t] = evt_q[t];
  end

  // ---------------------------------------------------------------------------
  // Next store position
  function automatic logic [StoreW-1:0] next_ptr(logic [StoreW-1:0] ptr);
    return (32'(ptr) == StoreDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // First cause wins, and a fault of a record goes ahead of its frame closing bad
  function automatic ud_drop_cause_e drop_cause(ud_drop_cause_e cause, logic fault, logic void_msg);
    if (cause != DropNone) return cause;
    if (fault) return DropFault;
    if (void_msg) return DropVoid;
    return DropNone;
  endfunction

  // Frame closed bad
  function automatic logic voided(ud_frame_t frame, logic [FrameTagW-1:0] frame_tag);
    return frame.valid && frame.bad && (frame.frame_tag == frame_tag);
  endfunction

  // Frame closing bad now or among the last bad closes
  function automatic logic closed_bad(logic [FrameTagW-1:0] frame_tag);
    closed_bad = voided(frame_i, frame_tag);
    for (int i = 0; i < BadTags; i++) begin
      if (bad_valid_q[i] && (bad_tag_q[i] == frame_tag)) closed_bad = 1'b1;
    end
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_stream_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tready_i |=> tvalid_o && $stable(
      tdata_o
  ) && $stable(
      tuser_o
  ) && $stable(
      tdest_o
  ) && $stable(
      tlast_o
  ))
  else $error("ud_egress: stream beat changed before tready");

  // Find the first class from the queue state
  logic [NumTenants-1:0] first_class;

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      first_class[t] = (head_valid_q[t] ? head_q[t].urgent : arriving[t] && dec_i.urgent)
          && !cancel_busy[t];
    end
  end

  a_first_class_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eligible & first_class) != '0 |-> (grant & ~first_class) == '0)
  else $error("ud_egress: tenant granted ahead of an urgent head");

  a_grant_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~eligible) == '0)
  else $error("ud_egress: grant to a tenant without a record");

  a_frame_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_i.valid |-> frame_i.frame_tag == open_tag_q)
  else $error("ud_egress: frame closed out of tag order");

  // Keep every bad frame tag until the tag opens again
  logic bad_seen_q[2**FrameTagW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 2 ** FrameTagW; i++) begin
        bad_seen_q[i] <= 1'b0;
      end
    end else if (frame_i.valid) begin
      bad_seen_q[frame_i.frame_tag+1'b1] <= 1'b0;
      if (frame_i.bad) begin
        bad_seen_q[frame_i.frame_tag] <= 1'b1;
      end
    end
  end

  a_release_with_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_i.valid |-> release_o.valid)
  else $error("ud_egress: record without release");

  a_token_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_i.valid && dec_i.tag.token |-> dec_i.tag.cause != DropNone)
  else $error("ud_egress: token of tenant %0d without a drop cause", dec_i.tag.tenant);

  a_token_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_i.valid && dec_i.tag.token |-> release_o.dropped)
  else $error("ud_egress: token released as a decision");

  for (genvar t = 0; t < NumTenants; t++) begin : g_check
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push[t] && !pop[t] |-> 32'(count_q[t]) < StoreDepth)
    else $error("ud_egress: output queue of tenant %0d overflows", t);

    a_store_behind_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stored[t] |-> head_valid_q[t])
    else $error("ud_egress: tenant %0d store holds records without a head", t);

    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_owed_q[t]) <= OutDepth)
    else $error("ud_egress: tenant %0d owes more credits than queue entries", t);

    a_bucket_gate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sent_record[t] && (tenant_cfg_i[t].bucket_rate != '0) |-> level_q[t] >= OneRecord)
    else $error("ud_egress: tenant %0d sent past its bucket", t);

    a_no_bad_frame_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sent_record[t] |-> !bad_seen_q[cand[t].frame_tag] && !voided(
        frame_i, cand[t].frame_tag
    ))
    else $error("ud_egress: tenant %0d loaded a record of a frame that closed bad", t);

    a_held_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held[t] |-> !sent_record[t])
    else $error("ud_egress: tenant %0d sent a held record", t);

    a_cancel_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_valid[t] |-> !sent_record[t])
    else $error("ud_egress: tenant %0d sent a decision ahead of its cancel", t);

    a_one_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {evt_o[t].decision, evt_o[t].drop_truncated, evt_o[t].drop_fault, evt_o[t].drop_void}
    ))
    else $error("ud_egress: tenant %0d counted twice in a cycle", t);

    a_one_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(sent_record[t] && drop[t]))
    else $error("ud_egress: tenant %0d retired a record and a drop in one cycle", t);

    a_token_not_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        has_cand[t] && cand[t].token |-> drop[t] && !sent_record[t] && !mark[t])
    else $error("ud_egress: tenant %0d token did not retire at the head", t);

    a_gap_with_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evt_o[t].drop_overflow != '0 |-> evt_o[t].decision || evt_o[t].drop_truncated
        || evt_o[t].drop_fault || evt_o[t].drop_void)
    else $error("ud_egress: tenant %0d counted overflow drops without a retirement", t);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
