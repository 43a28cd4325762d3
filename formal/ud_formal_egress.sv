// Output unit order proof

module ud_formal_egress
  import ud_pkg::*;
(
    input logic                            clk_i,
    input ud_dec_t                         dec_i,
    input ud_tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input ud_frame_t                       frame_i,
    input logic                            tready_i
);

  localparam int unsigned CreditW = $clog2(OutDepth) + 2;
  localparam int unsigned TallyW = 8;
  localparam int unsigned CancelBit = ClassW;

  logic                                         rst_n;
  logic                                         started_q = 1'b0;
  ud_tenant_cfg_t                               tenant_cfg       [NumTenants];
  ud_release_t                                  release_out;
  logic           [NumTenants-1:0]              out_credit;
  ud_egress_evt_t                               evt              [NumTenants];
  logic                                         tvalid;
  logic           [      DecW-1:0]              tdata;
  logic                                         tlast;
  logic           [  DecUserW-1:0]              tuser;
  logic           [  DecDestW-1:0]              tdest;

  // Records per tenant as the scheduler numbers them
  logic           [NumTenants-1:0][RecSeqW-1:0] next_seq_q;
  logic           [NumTenants-1:0][ MsgNoW-1:0] msg_no_q;
  logic           [NumTenants-1:0][CreditW-1:0] credit_q;
  logic           [ FrameTagW-1:0]              open_tag_q;

  // Records presented and gone
  logic           [NumTenants-1:0]              taken;
  logic           [NumTenants-1:0]              taken_cancel;
  logic           [NumTenants-1:0]              any_taken_q;
  logic           [NumTenants-1:0][RecSeqW-1:0] last_taken_q;
  logic           [NumTenants-1:0]              any_cancel_q;
  logic           [NumTenants-1:0][RecSeqW-1:0] last_cancel_q;
  logic           [NumTenants-1:0][ TallyW-1:0] arrived_q;
  logic           [NumTenants-1:0][ TallyW-1:0] left_q;
  logic           [   RecSeqW-1:0]              out_seq;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  for (genvar t = 0; t < NumTenants; t++) begin : g_cfg
    assign tenant_cfg[t] = tenant_cfg_i[t];
  end

  ud_egress u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .dec_i       (dec_i),
      .tenant_cfg_i(tenant_cfg),
      .frame_i     (frame_i),
      .release_o   (release_out),
      .out_credit_o(out_credit),
      .evt_o       (evt),
      .tvalid_o    (tvalid),
      .tready_i    (tready_i),
      .tdata_o     (tdata),
      .tlast_o     (tlast),
      .tuser_o     (tuser),
      .tdest_o     (tdest)
  );

  assign out_seq = tdata[DecW-1-:RecSeqW];

  for (genvar t = 0; t < NumTenants; t++) begin : g_taken
    assign taken[t] = tvalid && tready_i && (32'(tdest) == t) && !tuser[CancelBit];
    assign taken_cancel[t] = tvalid && tready_i && (32'(tdest) == t) && tuser[CancelBit];
  end

  // Number records per tenant and frames in tag order, and count what leaves
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      next_seq_q   <= '0;
      msg_no_q     <= '0;
      open_tag_q   <= '0;
      any_taken_q  <= '0;
      any_cancel_q <= '0;
      arrived_q    <= '0;
      left_q       <= '0;
      for (int t = 0; t < NumTenants; t++) begin
        credit_q[t] <= CreditW'(OutDepth);
      end
    end else begin
      if (frame_i.valid) begin
        open_tag_q <= open_tag_q + 1'b1;
      end
      for (int t = 0; t < NumTenants; t++) begin
        logic arrive;
        arrive = dec_i.valid && (32'(dec_i.tag.tenant) == t);
        credit_q[t] <= credit_q[t] - CreditW'(arrive) + CreditW'(out_credit[t]);
        if (arrive) begin
          next_seq_q[t] <= next_seq_q[t] + 1'b1;
          arrived_q[t]  <= arrived_q[t] + 1'b1;
        end
        if (frame_i.valid) begin
          msg_no_q[t] <= '0;
        end else if (arrive) begin
          msg_no_q[t] <= msg_no_q[t] + 1'b1;
        end
        left_q[t] <= left_q[t] + TallyW'(evt[t].decision) + TallyW'(evt[t].drop_truncated)
            + TallyW'(evt[t].drop_fault) + TallyW'(evt[t].drop_void);
        if (taken[t]) begin
          any_taken_q[t]  <= 1'b1;
          last_taken_q[t] <= out_seq;
        end
        if (taken_cancel[t]) begin
          any_cancel_q[t]  <= 1'b1;
          last_cancel_q[t] <= out_seq;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Scheduler contract: a record holds a credit, and records of a tenant come in order, each
      // of the open frame with the next message number
      if (dec_i.valid) begin
        assume (credit_q[dec_i.tag.tenant] != '0);
        assume (dec_i.rec.seq == next_seq_q[dec_i.tag.tenant]);
        assume (dec_i.tag.msg_no == msg_no_q[dec_i.tag.tenant]);
        assume (dec_i.tag.frame_tag == open_tag_q);
        assume (!dec_i.rec.cancel);
        assume (!frame_i.valid);
        assume (!dec_i.tag.token || (dec_i.tag.cause != DropNone));
      end
      assume (!frame_i.valid || frame_i.frame_tag == open_tag_q);

      for (int t = 0; t < NumTenants; t++) begin
        // A tenant's decisions leave in order, each once, and only after they arrived
        assert (!taken[t] || (out_seq < next_seq_q[t]
            && (!any_taken_q[t] || out_seq > last_taken_q[t])));

        // A tenant's cancels leave in ascending order, each once, for records already sent
        assert (!taken_cancel[t] || (any_taken_q[t] && out_seq <= last_taken_q[t]
            && (!any_cancel_q[t] || out_seq > last_cancel_q[t])));

        // Every record or token that arrived is sent, dropped or still queued
        assert (arrived_q[t] == left_q[t] + TallyW'(evt[t].decision)
            + TallyW'(evt[t].drop_truncated) + TallyW'(evt[t].drop_fault)
            + TallyW'(evt[t].drop_void) + TallyW'(u_dut.head_valid_q[t])
            + TallyW'(u_dut.count_q[t]));
      end
    end
  end

endmodule
