// Host row write progress proof

module ud_formal_claim
  import ud_pkg::*;
#(
    parameter int unsigned WaitBound  = 256,
    parameter int unsigned Spacing    = 63,
    parameter int unsigned WriteBound = Spacing + WaitBound
) (
    input logic                                         clk_i,
    input ud_grant_t                                    grant_i,
    input ud_fvec_t   [2*NumTenants-1:0]                opvec_i,
    input ud_part_t   [  NumTenants-1:0]                part_i,
    input logic       [2*NumTenants-1:0][NumFields-1:0] feature_mask_i,
    input ud_row_wr_t                                   row_wr_i
);

  localparam int unsigned TallyW = 10;
  localparam int unsigned ClaimAfter = 255;

  logic                    rst_n;
  logic                    started_q = 1'b0;
  logic                    row_wr_ready;
  logic                    host_claim;
  ud_merge_t               merge;
  ud_fault_t               fault;

  // Host write waits
  logic                    claim_q;
  logic                    pending;
  logic       [TallyW-1:0] pending_q;
  logic       [TallyW-1:0] since_q;
  logic       [TallyW-1:0] blocked_q;
  ud_row_wr_t              row_wr_q;

  // Reset for the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  ud_cmp_bank #(
      .Bank(0)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .grant_i       (grant_i),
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

  // Count the cycles a host write waits, and those lost to grants once spacing allows it
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      claim_q   <= 1'b0;
      pending_q <= '0;
      since_q   <= '1;
      blocked_q <= '0;
    end else begin
      claim_q <= host_claim;
      if (!pending || row_wr_ready) begin
        pending_q <= '0;
        blocked_q <= '0;
      end else begin
        pending_q <= pending_q + 1'b1;
        if (grant_i.valid && since_q >= TallyW'(Spacing)) begin
          blocked_q <= blocked_q + 1'b1;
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
      // A write request holds until it is taken
      assume (!(started_q && pending_q != '0) || row_wr_i == row_wr_q);

      // Every slot owner has queued work, so the scheduler grants nothing in the cycle after a claim
      assume (!claim_q || !grant_i.valid);

      // A host write loses at most 256 cycles to grants, so it is taken within 319 cycles
      p_blocked : assert (blocked_q <= TallyW'(WaitBound));
      p_write_bound : assert (pending_q <= TallyW'(WriteBound));

      // Inductive strengthening: the harness counts agree with the spacing and wait counters
      p_spacing :
      assert (u_dut.spacing_q == (since_q >= TallyW'(Spacing) ? '0 : 6'(TallyW'(Spacing) - since_q)));
      p_spacing_waits :
      assert (pending_q - blocked_q <= (since_q < TallyW'(Spacing) ? since_q : TallyW'(Spacing))
          && pending_q >= blocked_q);
      p_wait :
      assert (u_dut.claim_q ? blocked_q >= TallyW'(ClaimAfter) && pending
          : blocked_q < TallyW'(ClaimAfter) && TallyW'(u_dut.wait_q) == blocked_q);
      p_claim : assert (!(u_dut.claim_q && blocked_q > TallyW'(ClaimAfter)) || claim_q);
      p_idle : assert (pending_q != '0 || blocked_q == '0);
    end
  end

endmodule
