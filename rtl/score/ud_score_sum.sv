// Cross-bank adder and saturation

module ud_score_sum
  import ud_pkg::*;
#(
    parameter type         sums_t = ud_sums_t,
    parameter int unsigned PartW  = 20
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  valid_i,
    input  logic                                                  urgent_i,
    input  logic                                                  fault_i,
    input  ud_tag_t                                               tag_i,
    input  logic      [     NoutW-1:0]                            nout_i,
    input  logic      [NumClasses-1:0][      SumW-1:0]            base_i,
    input  logic      [  NumBanks-1:0][NumClasses-1:0][PartW-1:0] part_i,
    input  ud_frame_t                                             frame_i,
    output sums_t                                                 sums_o
);

  localparam int unsigned WideW = SumW + 2;
  localparam int unsigned LowBanks = (NumBanks + 1) / 2;
  localparam logic signed [WideW-1:0] SumMax = WideW'(2 ** (SumW - 1) - 1);
  localparam logic signed [WideW-1:0] SumMin = -WideW'(2 ** (SumW - 1));

  logic                                void_hit;
  logic    [NumClasses-1:0][WideW-1:0] low_sum;
  logic    [NumClasses-1:0][WideW-1:0] high_sum;

  logic                                half_valid_q;
  logic                                half_urgent_q;
  logic                                half_fault_q;
  ud_tag_t                             half_tag_q;
  logic    [     NoutW-1:0]            half_nout_q;
  logic    [NumClasses-1:0][WideW-1:0] half_low_q;
  logic    [NumClasses-1:0][WideW-1:0] half_high_q;

  logic    [NumClasses-1:0][WideW-1:0] total;
  logic    [NumClasses-1:0][ SumW-1:0] sum;
  logic    [NumClasses-1:0]            sat;
  sums_t                               sums_d;
  logic                                sums_valid_q;
  sums_t                               sums_q;

  // Add the base and the lower banks, and the upper banks apart
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      low_sum[c]  = WideW'(signed'(base_i[c]));
      high_sum[c] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (b < LowBanks) begin
          low_sum[c] = low_sum[c] + WideW'(signed'(part_i[b][c]));
        end else begin
          high_sum[c] = high_sum[c] + WideW'(signed'(part_i[b][c]));
        end
      end
    end
  end

  // Void records only, a token passes with its tag unchanged
  assign void_hit = !tag_i.token && frame_i.valid && frame_i.bad
      && (frame_i.frame_tag == tag_i.frame_tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      half_urgent_q       <= urgent_i;
      half_fault_q        <= fault_i;
      half_tag_q          <= tag_i;
      half_tag_q.void_msg <= tag_i.void_msg || void_hit;
      half_nout_q         <= nout_i;
      half_low_q          <= low_sum;
      half_high_q         <= high_sum;
    end
  end

  // Join the halves and saturate once
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      total[c] = half_low_q[c] + half_high_q[c];
      sat[c]   = 1'b0;
      if ($signed(total[c]) > SumMax) begin
        sum[c] = SumMax[SumW-1:0];
        sat[c] = 1'b1;
      end else if ($signed(total[c]) < SumMin) begin
        sum[c] = SumMin[SumW-1:0];
        sat[c] = 1'b1;
      end else begin
        sum[c] = total[c][SumW-1:0];
      end
      if (32'(half_nout_q) <= c) begin
        sum[c] = '0;
        sat[c] = 1'b0;
      end
    end
  end

  // Build the result
  always_comb begin
    sums_d = '0;
    sums_d.valid = 1'b1;
    sums_d.urgent = half_urgent_q;
    sums_d.fault = half_fault_q;
    sums_d.tag = half_tag_q;
    sums_d.tag.void_msg = half_tag_q.void_msg || (!half_tag_q.token && frame_i.valid
        && frame_i.bad && (frame_i.frame_tag == half_tag_q.frame_tag));
    sums_d.nout = half_nout_q;
    sums_d.sum = sum;
    sums_d.sat = sat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
    end else begin
      sums_valid_q <= half_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (half_valid_q) begin
      sums_q <= sums_d;
    end
  end

  always_comb begin
    sums_o       = sums_q;
    sums_o.valid = sums_valid_q;
  end

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##2 sums_o.valid)
  else $error("ud_score_sum: sums did not follow two cycles after entry");

  a_token_tag_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && tag_i.token |-> ##2 sums_o.tag == $past(
      tag_i, 2
  ))
  else $error("ud_score_sum: token tag changed");

  logic [NumClasses-1:0][SumW-1:0] out_sum;

  assign out_sum = sums_o.sum;

  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    a_sat_marks_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sums_o.valid && sums_o.sat[c] |-> (out_sum[c] == SumMax[SumW-1:0])
        || (out_sum[c] == SumMin[SumW-1:0]))
    else $error("ud_score_sum: class %0d saturated off the limit", c);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
