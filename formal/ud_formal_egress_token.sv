// Output-queue retirement order proof

module ud_formal_egress_token
  import ud_pkg::*;
(
    input logic                            clk_i,
    input ud_dec_t                         dec_i,
    input ud_tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input ud_frame_t                       frame_i,
    input logic                            tready_i,
    input logic           [   TenantW-1:0] watch_tenant_i,
    input logic           [           7:0] watch_index_i
);

  localparam int unsigned CreditW = $clog2(OutDepth) + 2;
  localparam int unsigned IndexW = 8;
  localparam int unsigned CancelBit = ClassW;

  logic                                         rst_n;
  logic                                         started_q = 1'b0;
  ud_tenant_cfg_t                               tenant_cfg          [NumTenants];
  ud_release_t                                  release_out;
  logic           [NumTenants-1:0]              out_credit;
  ud_egress_evt_t                               evt                 [NumTenants];
  logic                                         tvalid;
  logic           [      DecW-1:0]              tdata;
  logic                                         tlast;
  logic           [  DecUserW-1:0]              tuser;
  logic           [  DecDestW-1:0]              tdest;
  logic           [   RecSeqW-1:0]              out_seq;

  // Writer state per tenant
  logic           [NumTenants-1:0][RecSeqW-1:0] next_seq_q;
  logic           [NumTenants-1:0][ MsgNoW-1:0] msg_no_q;
  logic           [NumTenants-1:0][CreditW-1:0] credit_q;
  logic           [ FrameTagW-1:0]              open_tag_q;

  // Watched tenant and the entry it writes at the watched position
  logic           [   TenantW-1:0]              watch_tenant_q = '0;
  logic           [    IndexW-1:0]              watch_index_q = '0;
  logic                                         watch_written_q;
  logic                                         watch_token_q;
  ud_drop_cause_e                               watch_cause_q;
  logic           [    CountW-1:0]              watch_gap_q;
  logic           [   RecSeqW-1:0]              watch_seq_q;

  // Entries written and retired by the watched tenant
  logic                                         write;
  logic                                         retired;
  logic                                         dropped;
  ud_egress_evt_t                               watch_evt;
  logic           [    IndexW-1:0]              written_q;
  logic           [    IndexW-1:0]              retired_q;

  // Hold reset for the first cycle, and take the watched tenant and position there
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      watch_tenant_q <= watch_tenant_i;
      watch_index_q  <= watch_index_i;
    end
  end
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
  assign write = dec_i.valid && (dec_i.tag.tenant == watch_tenant_q);
  assign watch_evt = evt[watch_tenant_q];
  assign dropped = watch_evt.drop_truncated || watch_evt.drop_fault || watch_evt.drop_void;
  assign retired = watch_evt.decision || dropped;

  // Number entries per tenant and frames in tag order
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      msg_no_q   <= '0;
      open_tag_q <= '0;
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
        end
        if (frame_i.valid) begin
          msg_no_q[t] <= '0;
        end else if (arrive) begin
          msg_no_q[t] <= msg_no_q[t] + 1'b1;
        end
      end
    end
  end

  // Capture the watched entry and count what the watched tenant writes and retires
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_written_q <= 1'b0;
      written_q       <= '0;
      retired_q       <= '0;
    end else begin
      if (write && (written_q == watch_index_q)) begin
        watch_written_q <= 1'b1;
        watch_token_q   <= dec_i.tag.token;
        watch_cause_q   <= dec_i.tag.cause;
        watch_gap_q     <= dec_i.tag.gap;
        watch_seq_q     <= dec_i.rec.seq;
      end
      if (write) begin
        written_q <= written_q + 1'b1;
      end
      if (retired) begin
        retired_q <= retired_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Writer contract: an entry holds a credit, entries of a tenant come in order, each of the
      // open frame with the next message number, and a token names its cause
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
      assume (written_q != '1);

      // At most one retirement a cycle, and overflow drops only with one
      assert (int'(watch_evt.decision) + int'(watch_evt.drop_truncated) + int'(watch_evt.drop_fault)
          + int'(watch_evt.drop_void) <= 1);
      assert (retired || (watch_evt.drop_overflow == '0));

      // Nothing retires that was not written, and every entry written is retired or queued
      assert (!retired || (retired_q < written_q));
      assert (written_q == retired_q + IndexW'(retired) + IndexW'(u_dut.head_valid_q[watch_tenant_q])
          + IndexW'(u_dut.count_q[watch_tenant_q]));

      // The watched entry retires in its own turn, as what it is, with its own gap
      if (retired && (retired_q == watch_index_q)) begin
        assert (watch_written_q);
        assert (watch_evt.drop_overflow == watch_gap_q);
        if (watch_token_q || (watch_cause_q != DropNone)) begin
          assert (!watch_evt.decision);
          assert (watch_evt.drop_truncated == (watch_cause_q == DropTruncated));
          assert (watch_evt.drop_fault == (watch_cause_q == DropFault));
          assert (watch_evt.drop_void == (watch_cause_q == DropVoid));
        end else begin
          assert (!watch_evt.drop_truncated);
          assert (!watch_evt.decision || (tvalid && !tuser[CancelBit]
              && (tdest == DecDestW'(watch_tenant_q)) && (out_seq == watch_seq_q)));
        end
      end
    end
  end

endmodule
