// Host row write bound proof

module ud_formal_claim
  import ud_pkg::*;
#(
    parameter int unsigned WaitBound  = 256,
    parameter int unsigned Spacing    = 63,
    parameter int unsigned WriteBound = Spacing + WaitBound
) (
    input logic                                             clk_i,
    input ud_wheel_bank_t                                   wheel_i,
    input logic           [  NumTenants-1:0]                ready_i,
    input logic           [  NumTenants-1:0]                prefix_ready_i,
    input logic           [  NumTenants-1:0]                backlogged_i,
    input logic           [  NumTenants-1:0][  WeightW-1:0] weight_i,
    input ud_grant_t                                        issue_i,
    input ud_fvec_t       [2*NumTenants-1:0]                opvec_i,
    input ud_part_t       [  NumTenants-1:0]                part_i,
    input logic           [2*NumTenants-1:0][NumFields-1:0] feature_mask_i,
    input ud_row_wr_t                                       row_wr_i
);

  localparam int unsigned TallyW = 10;
  localparam int unsigned ClaimAfter = 255;
  localparam int unsigned WheelW = $clog2(WheelSlots);

  logic                        rst_n;
  logic                        started_q = 1'b0;

  // Arbiter outputs and the grant register between the units
  logic                        grant;
  logic       [   TenantW-1:0] grant_tenant;
  logic                        grant_prefix;
  logic       [    WheelW-1:0] wheel_pos;
  logic       [NumTenants-1:0] has_slot;
  ud_grant_t                   grant_q;

  // Comparator bank outputs
  logic                        row_wr_ready;
  logic                        host_claim;
  ud_merge_t                   merge;
  ud_fault_t                   fault;

  // Host write waits
  logic                        claim_seen_q;
  logic                        pending;
  logic                        spaced;
  logic       [    TallyW-1:0] pending_q;
  logic       [    TallyW-1:0] since_q;
  logic       [    TallyW-1:0] blocked_q;
  logic       [    TallyW-1:0] skipped_q;
  ud_row_wr_t                  row_wr_q;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  ud_sched_bank u_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .wheel_i       (wheel_i),
      .ready_i       (ready_i),
      .prefix_ready_i(prefix_ready_i),
      .backlogged_i  (backlogged_i),
      .weight_i      (weight_i),
      .hold_i        (host_claim),
      .wheel_hold_i  (host_claim),
      .grant_o       (grant),
      .grant_tenant_o(grant_tenant),
      .grant_prefix_o(grant_prefix),
      .wheel_pos_o   (wheel_pos),
      .has_slot_o    (has_slot)
  );

  // Register the grant as the scheduler does, the winner's row and context being free
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q        <= issue_i;
      grant_q.valid  <= grant;
      grant_q.tenant <= grant_tenant;
      grant_q.prefix <= grant_prefix;
    end
  end

  ud_cmp_bank #(
      .Bank(0)
  ) u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .grant_i       (grant_q),
      .opvec_i       (opvec_i),
      .part_i        (part_i),
      .feature_mask_i(feature_mask_i),
      .row_wr_i      (row_wr_i),
      .row_wr_ready_o(row_wr_ready),
      .host_claim_o  (host_claim),
      .merge_o       (merge),
      .fault_o       (fault)
  );

  assign pending = row_wr_i.valid && (row_wr_i.bank == '0);
  assign spaced  = since_q >= TallyW'(Spacing);

  // Count the cycles a host write waits, those lost to grants once spacing allows it, and those
  // it leaves free under its own claim
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      claim_seen_q <= 1'b0;
      pending_q    <= '0;
      since_q      <= '1;
      blocked_q    <= '0;
      skipped_q    <= '0;
    end else begin
      claim_seen_q <= host_claim;
      if (!pending || row_wr_ready) begin
        pending_q <= '0;
        blocked_q <= '0;
        skipped_q <= '0;
      end else begin
        pending_q <= pending_q + 1'b1;
        if (spaced && grant_q.valid) begin
          blocked_q <= blocked_q + 1'b1;
        end
        if (spaced && !grant_q.valid) begin
          skipped_q <= skipped_q + 1'b1;
        end
      end
      if (row_wr_ready) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
    row_wr_q <= row_wr_i;
  end

  always_comb begin
    if (rst_n) begin
      // A write request holds until it is taken, as the load port keeps it
      assume (!(started_q && pending_q != '0) || row_wr_i == row_wr_q);

      // A host write loses at most 256 cycles to grants and is taken within 319 cycles
      p_blocked : assert (blocked_q <= TallyW'(WaitBound));
      p_write_bound : assert (pending_q <= TallyW'(WriteBound));

      // The claim is a pulse, and the cycle after it carries no grant
      p_claim_pulse : assert (!(host_claim && claim_seen_q));
      p_claimed_free : assert (!claim_seen_q || !grant_q.valid);

      // Inductive strengthening: the harness counts agree with the spacing and wait counters
      p_spacing : assert (u_bank.spacing_q == (spaced ? '0 : 6'(TallyW'(Spacing) - since_q)));
      p_spacing_waits :
      assert (pending_q >= blocked_q + skipped_q
          && pending_q - blocked_q - skipped_q <= (spaced ? TallyW'(Spacing) : since_q));
      p_wait :
      assert (claim_seen_q || (blocked_q <= TallyW'(ClaimAfter)
          && TallyW'(u_bank.wait_q) == blocked_q && skipped_q == '0));
      p_claim : assert (!host_claim || (pending && spaced && blocked_q == TallyW'(ClaimAfter)));
      p_due : assert (host_claim || claim_seen_q || blocked_q < TallyW'(ClaimAfter));
      p_claimed :
      assert (!claim_seen_q || (blocked_q + skipped_q == TallyW'(ClaimAfter + 1)
          && spaced && (pending_q == '0 || pending)));
      p_idle : assert (pending_q != '0 || (blocked_q == '0 && skipped_q == '0));
    end
  end

endmodule
