// Reserved share fit check

module ud_sched_fit
  import ud_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ud_wheel_bank_t                       wheel_i[  NumBanks],
    input  ud_desc_t                             desc_i [NumTenants][2],
    output logic           [NumTenants-1:0][1:0] fit_o
);

  localparam int unsigned Window = 8;
  localparam int unsigned WindowW = $clog2(Window + 1);
  localparam int unsigned TreeLimit = 2;

  typedef logic [WheelSlots-1:0][WindowW-1:0] window_counts_t;

  logic [NumBanks-1:0][NumTenants-1:0][WheelSlots-1:0] owned;
  logic [NumBanks-1:0][NumTenants-1:0][WindowW-1:0] fewest_d;
  logic [NumBanks-1:0][NumTenants-1:0][WindowW-1:0] fewest_q;
  logic [NumTenants-1:0] same_d;
  logic [NumTenants-1:0] same_q;
  logic [NumTenants-1:0][1:0] fit_d;
  logic [NumTenants-1:0][1:0] fit_q;

  // Take the smaller of each pair, level by level, so that the compares form a tree
  function automatic logic [WindowW-1:0] fewest_of(window_counts_t counts);
    window_counts_t level;
    level = counts;
    for (int width = WheelSlots / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i+1] < level[2*i]) ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  // Mark the slots of every tenant
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int t = 0; t < NumTenants; t++) begin
        for (int i = 0; i < WheelSlots; i++) begin
          owned[b][t][i] = wheel_i[b][i].valid && (32'(wheel_i[b][i].tenant) == t);
        end
      end
    end
  end

  // Count the slots in every window of eight, wrapping, from shared pair and quad sums
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
      logic           [WheelSlots-1:0][1:0] pairs;
      logic           [WheelSlots-1:0][2:0] quads;
      window_counts_t                       eights;

      always_comb begin
        for (int i = 0; i < WheelSlots; i++) begin
          pairs[i] = 2'(owned[b][t][i]) + 2'(owned[b][t][(i+1)%WheelSlots]);
        end
        for (int i = 0; i < WheelSlots; i++) begin
          quads[i] = 3'(pairs[i]) + 3'(pairs[(i+2)%WheelSlots]);
        end
        for (int i = 0; i < WheelSlots; i++) begin
          eights[i] = WindowW'(quads[i]) + WindowW'(quads[(i+4)%WheelSlots]);
        end
      end

      assign fewest_d[b][t] = fewest_of(eights);
    end
  end

  // Compare every bank's slots of a tenant with bank 0's
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      same_d[t] = 1'b1;
      for (int b = 1; b < NumBanks; b++) begin
        if (owned[b][t] != owned[0][t]) begin
          same_d[t] = 1'b0;
        end
      end
    end
  end

  // Check every bank's rows against the fewest slots and every leaf sub-bank's trees, and that
  // the tenant owns the same slots in every bank
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < 2; s++) begin
        fit_d[t][s] = same_q[t];
        for (int b = 0; b < NumBanks; b++) begin
          int unsigned trees[2];
          trees = '{0, 0};
          for (int slot = 0; slot < NumSlots; slot++) begin
            trees[slot%2] += 32'(desc_i[t][s].trees[b][slot]);
          end
          if (32'(desc_i[t][s].rows[b].count) > 32'(fewest_q[b][t])) begin
            fit_d[t][s] = 1'b0;
          end
          if (trees[0] > TreeLimit || trees[1] > TreeLimit) begin
            fit_d[t][s] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fewest_q <= '0;
      same_q   <= '0;
      fit_q    <= '0;
    end else begin
      fewest_q <= fewest_d;
      same_q   <= same_d;
      fit_q    <= fit_d;
    end
  end

  assign fit_o = fit_q;

`ifndef SYNTHESIS
  // Checks

  // Count each window slot by slot, as a second form of the same sums
  function automatic int unsigned fewest_plain(logic [WheelSlots-1:0] slots);
    int unsigned fewest;
    fewest = Window;
    for (int i = 0; i < WheelSlots; i++) begin
      int unsigned count;
      count = 0;
      for (int k = 0; k < Window; k++) begin
        count += 32'(slots[(i+k)%WheelSlots]);
      end
      if (count < fewest) begin
        fewest = count;
      end
    end
    return fewest;
  endfunction

  // Compare the slots entry by entry
  function automatic logic same_plain(ud_wheel_bank_t wheels[NumBanks], int unsigned tenant);
    for (int b = 1; b < NumBanks; b++) begin
      for (int i = 0; i < WheelSlots; i++) begin
        if ((wheels[b][i].valid && 32'(wheels[b][i].tenant) == tenant)
            != (wheels[0][i].valid && 32'(wheels[0][i].tenant) == tenant)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    for (genvar t = 0; t < NumTenants; t++) begin : g_check_tenant
      a_fewest :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fewest_d[b][t]) == fewest_plain(
          owned[b][t]
      ))
      else
        $error(
            "ud_sched_fit: bank %0d tenant %0d fewest slots %0d, expected %0d",
            b,
            t,
            fewest_d[b][t],
            fewest_plain(
                owned[b][t]
            )
        );
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_check_same
    a_same :
    assert property (@(posedge clk_i) disable iff (!rst_ni) same_d[t] == same_plain(wheel_i, t))
    else
      $error(
          "ud_sched_fit: tenant %0d same slots %0d, expected %0d",
          t,
          same_d[t],
          same_plain(
              wheel_i, t
          )
      );
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
