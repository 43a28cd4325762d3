// Top two classes, margin and fire rule

module ud_decide
  import ud_pkg::*;
#(
    parameter type sums_t = ud_sums_t,
    parameter type dec_t  = ud_dec_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  sums_t     sums_i,
    // Only the fire rule of a descriptor is read here
    // verilator lint_off UNUSEDSIGNAL
    input  ud_desc_t  desc_i [NumTenants][2],
    // verilator lint_on UNUSEDSIGNAL
    input  ud_frame_t frame_i,
    output dec_t      dec_o
);

  localparam int unsigned ValW = SumW + 1;
  localparam int unsigned DiffW = ValW + 1;
  localparam int unsigned HalfClasses = 4;
  localparam int unsigned NumCands = 4;
  localparam logic [ValW-1:0] Excluded = {1'b1, {(ValW - 1) {1'b0}}};
  localparam logic [DiffW-1:0] MarginMax = DiffW'(2 ** MarginW - 1);

  // Classes below nout, with every excluded class below any sum
  // Only the fire rule of the descriptor is taken
  // verilator lint_off UNUSEDSIGNAL
  ud_desc_t                                 rule_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic        [NumClasses-1:0][  SumW-1:0] class_sum;
  logic        [NumClasses-1:0][  ValW-1:0] key;
  logic        [           1:0][       1:0] half_top;
  logic        [           1:0][       1:0] half_runner;
  logic        [  NumCands-1:0][  ValW-1:0] cand_val;
  logic        [  NumCands-1:0][ClassW-1:0] cand_cls;
  logic                                     saturated;
  logic                                     sums_void;

  // First stage
  logic                                     first_valid_q;
  logic                                     first_urgent_q;
  logic                                     first_fault_q;
  ud_tag_t                                  first_tag_q;
  logic                                     first_saturated_q;
  logic        [NumClasses-1:0]             fire_classes_q;
  logic        [      SumW-1:0]             fire_min_score_q;
  logic        [   MarginW-1:0]             fire_min_margin_q;
  logic        [  NumCands-1:0][  ValW-1:0] cand_val_q;
  logic        [  NumCands-1:0][ClassW-1:0] cand_cls_q;

  // Second stage
  logic        [           1:0]             top;
  logic        [           1:0]             runner;
  logic signed [     DiffW-1:0]             spread_01;
  logic signed [     DiffW-1:0]             spread_02;
  logic signed [     DiffW-1:0]             spread_20;
  logic signed [     DiffW-1:0]             spread_23;
  logic signed [     DiffW-1:0]             spread;
  logic                                     score_ok;
  logic                                     margin_ok;
  logic                                     first_void;
  ud_rec_t                                  rec;
  dec_t                                     dec_d;
  logic                                     dec_valid_q;
  dec_t                                     dec_q;

  // ---------------------------------------------------------------------------
  // First stage: top two of each half

  assign class_sum = sums_i.sum;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      if (32'(sums_i.nout) > c) begin
        key[c] = ValW'(signed'(class_sum[c]));
      end else begin
        key[c] = Excluded;
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic [3:0][ClassW-1:0] half_cls;

    for (genvar k = 0; k < HalfClasses; k++) begin : g_cls
      assign half_cls[k] = ClassW'(HalfClasses * h + k);
    end

    ud_decide_top2 #(
        .ValW(ValW)
    ) u_top2 (
        .val_i   (key[HalfClasses*h+:HalfClasses]),
        .cls_i   (half_cls),
        .top_o   (half_top[h]),
        .runner_o(half_runner[h])
    );

    assign cand_val[2*h]   = key[HalfClasses*h+32'(half_top[h])];
    assign cand_cls[2*h]   = half_cls[half_top[h]];
    assign cand_val[2*h+1] = key[HalfClasses*h+32'(half_runner[h])];
    assign cand_cls[2*h+1] = half_cls[half_runner[h]];
  end

  always_comb begin
    saturated = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if ((32'(sums_i.nout) > c) && sums_i.sat[c]) begin
        saturated = 1'b1;
      end
    end
  end

  assign rule_desc = desc_i[sums_i.tag.tenant][sums_i.tag.slot];

  // Void records only, a token passes with its tag unchanged
  assign sums_void = !sums_i.tag.token && voided(frame_i, sums_i.tag.frame_tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= sums_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_i.valid) begin
      first_urgent_q       <= sums_i.urgent;
      first_fault_q        <= sums_i.fault;
      first_tag_q          <= sums_i.tag;
      first_tag_q.void_msg <= sums_i.tag.void_msg || sums_void;
      first_saturated_q    <= saturated;
      fire_classes_q       <= rule_desc.fire_classes;
      fire_min_score_q     <= rule_desc.fire_min_score;
      fire_min_margin_q    <= rule_desc.fire_min_margin;
      cand_val_q           <= cand_val;
      cand_cls_q           <= cand_cls;
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage: merge the halves, margin and fire rule

  ud_decide_top2 #(
      .ValW(ValW)
  ) u_merge (
      .val_i   (cand_val_q),
      .cls_i   (cand_cls_q),
      .top_o   (top),
      .runner_o(runner)
  );

  // Subtract every pair that can end up winner and runner-up, beside the compares, since
  // each half arrives sorted.
  assign spread_01 = DiffW'(signed'(cand_val_q[0])) - DiffW'(signed'(cand_val_q[1]));
  assign spread_02 = DiffW'(signed'(cand_val_q[0])) - DiffW'(signed'(cand_val_q[2]));
  assign spread_20 = DiffW'(signed'(cand_val_q[2])) - DiffW'(signed'(cand_val_q[0]));
  assign spread_23 = DiffW'(signed'(cand_val_q[2])) - DiffW'(signed'(cand_val_q[3]));

  always_comb begin
    case ({
      top, runner
    })
      4'b00_01: spread = spread_01;
      4'b00_10: spread = spread_02;
      4'b10_00: spread = spread_20;
      default:  spread = spread_23;
    endcase
  end

  assign margin_ok = (spread >= $signed(DiffW'(fire_min_margin_q)));
  assign score_ok  = ($signed(cand_val_q[top]) >= $signed(ValW'(signed'(fire_min_score_q))));

  // Build the record
  always_comb begin
    rec           = '0;
    rec.seq       = first_tag_q.seq[RecSeqW-1:0];
    rec.score     = cand_val_q[top][SumW-1:0];
    rec.margin    = (spread > MarginMax) ? '1 : spread[MarginW-1:0];
    rec.cls       = cand_cls_q[top];
    rec.fire      = fire_classes_q[cand_cls_q[top]] && score_ok && margin_ok && !first_tag_q.token;
    rec.saturated = first_saturated_q;
    rec.cancel    = 1'b0;
  end

  assign first_void = !first_tag_q.token && voided(frame_i, first_tag_q.frame_tag);

  always_comb begin
    dec_d              = '0;
    dec_d.valid        = 1'b1;
    dec_d.urgent       = first_urgent_q;
    dec_d.fault        = first_fault_q && !first_tag_q.token;
    dec_d.tag          = first_tag_q;
    dec_d.tag.void_msg = first_tag_q.void_msg || first_void;
    dec_d.rec          = rec;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_valid_q) begin
      dec_q <= dec_d;
    end
  end

  always_comb begin
    dec_o       = dec_q;
    dec_o.valid = dec_valid_q;
  end

  // Frame closed bad
  function automatic logic voided(ud_frame_t frame, logic [FrameTagW-1:0] frame_tag);
    return frame.valid && frame.bad && (frame.frame_tag == frame_tag);
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  initial begin
    if (NumClasses != 2 * HalfClasses) $fatal(1, "ud_decide: built for eight classes");
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_i.valid |-> ##2 dec_o.valid)
  else $error("ud_decide: record did not follow two cycles after the sums");

  a_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_o.valid |-> $past(sums_i.valid, 2))
  else $error("ud_decide: record without sums");

  a_token_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sums_i.valid && sums_i.tag.token |-> ##2 dec_o.valid && (dec_o.tag == $past(
      sums_i.tag, 2
  )) && !dec_o.rec.fire && !dec_o.fault)
  else $error("ud_decide: token not passed on unchanged");

  a_merge_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_valid_q |-> (top inside {2'd0, 2'd2})
      && ({top, runner} inside {4'b00_01, 4'b00_10, 4'b10_00, 4'b10_11}))
  else $error("ud_decide: merge picked a runner-up of a half");

  a_margin_sign :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_valid_q |-> !spread[DiffW-1])
  else $error("ud_decide: winner below runner-up");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
