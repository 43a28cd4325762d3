// Host row write claim checks

module ud_cmp_claim_sva
  import ud_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             grant_valid_i,
    input logic             row_wr_valid_i,
    input logic [BankW-1:0] row_wr_bank_i,
    input logic             row_wr_ready_o,
    input logic [      5:0] spacing_q,
    input logic [      7:0] wait_q,
    input logic             claim_q
);

  localparam int unsigned TallyW = 10;
  localparam logic [TallyW-1:0] Spacing = TallyW'(63);
  localparam logic [TallyW-1:0] ClaimAfter = TallyW'(255);
  localparam logic [TallyW-1:0] WaitBound = TallyW'(256);
  localparam logic [TallyW-1:0] WriteBound = TallyW'(319);

  logic              pending;
  logic [TallyW-1:0] since_q;
  logic [TallyW-1:0] lost_q;
  logic [TallyW-1:0] pending_q;
  logic              claim_seen_q;

  assign pending = row_wr_valid_i && (32'(row_wr_bank_i) == Bank);

  // Count the cycles since the last write, and the cycles and grants a pending write has lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q      <= '1;
      lost_q       <= '0;
      pending_q    <= '0;
      claim_seen_q <= 1'b0;
    end else begin
      claim_seen_q <= claim_q;
      if (!pending || row_wr_ready_o) begin
        lost_q    <= '0;
        pending_q <= '0;
      end else begin
        if (grant_valid_i && since_q >= Spacing && lost_q != '1) begin
          lost_q <= lost_q + 1'b1;
        end
        if (pending_q != '1) begin
          pending_q <= pending_q + 1'b1;
        end
      end
      if (row_wr_ready_o) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spacing_q == (since_q >= Spacing ? 6'd0 : 6'(Spacing - since_q)))
  else
    $error(
        "ud_cmp_claim_sva %0d: spacing counter %0d after %0d idle cycles", Bank, spacing_q, since_q
    );

  a_wait_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !claim_seen_q |-> lost_q <= ClaimAfter && TallyW'(wait_q) == lost_q)
  else $error("ud_cmp_claim_sva %0d: wait count %0d, %0d grants lost", Bank, wait_q, lost_q);

  a_claim_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_q |-> lost_q == ClaimAfter && pending && spacing_q == '0)
  else $error("ud_cmp_claim_sva %0d: claim after %0d lost grants", Bank, lost_q);

  a_claim_raised :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending && grant_valid_i && since_q >= Spacing && lost_q == ClaimAfter - 1 |=> claim_q)
  else $error("ud_cmp_claim_sva %0d: no claim after %0d lost grants", Bank, ClaimAfter);

  a_claim_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_q |=> !claim_q)
  else $error("ud_cmp_claim_sva %0d: claim held past one cycle", Bank);

  a_claimed_cycle_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_seen_q |-> !grant_valid_i)
  else $error("ud_cmp_claim_sva %0d: grant in the claimed cycle", Bank);

  a_claim_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_seen_q && pending |-> row_wr_ready_o)
  else $error("ud_cmp_claim_sva %0d: claimed write not taken in the claimed cycle", Bank);

  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_q <= WaitBound)
  else $error("ud_cmp_claim_sva %0d: write lost %0d cycles to grants", Bank, lost_q);

  a_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= WriteBound)
  else $error("ud_cmp_claim_sva %0d: write pending for %0d cycles", Bank, pending_q);
  // verilator lint_on SYNCASYNCNET

endmodule

bind ud_cmp_bank ud_cmp_claim_sva #(
    .Bank(Bank)
) u_cmp_claim_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_valid_i (grant_i.valid),
    .row_wr_valid_i(row_wr_i.valid),
    .row_wr_bank_i (row_wr_i.bank),
    .row_wr_ready_o(row_wr_ready_o),
    .spacing_q     (spacing_q),
    .wait_q        (wait_q),
    .claim_q       (claim_q)
);
