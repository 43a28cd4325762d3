// Row window of one operand port

module ud_sched_rows
  import ud_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic     [ NumBanks-1:0][NumRows-1:0][NumFields-1:0] table_i,
    input  logic                                                 load_i,
    input  ud_rows_t [ NumBanks-1:0]                             load_rows_i,
    input  logic     [NumFields-1:0]                             features_i,
    input  logic                                                 active_i,
    input  logic     [NumFields-1:0]                             landed_i,
    input  logic     [ NumBanks-1:0]                             grant_i,
    output logic     [ NumBanks-1:0]                             ready_o,
    output logic     [ NumBanks-1:0][   RowW-1:0]                head_row_o,
    output logic     [ NumBanks-1:0]                             left_o,
    output logic     [ NumBanks-1:0]                             bad_o,
    output logic                                                 done_o
);

  logic [NumBanks-1:0][RowCountW-1:0] rows_left_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [RowCountW-1:0] rows_left_d;
    logic [RowW-1:0] head_row_q, head_row_d;
    logic [RowW-1:0] fetch_row_q, fetch_row_d;
    logic [RowCountW-1:0] fetch_left_q, fetch_left_d;
    logic head_valid_q, head_valid_d;
    logic head_bad_q, head_bad_d;
    logic [NumFields-1:0] head_mask_q, head_mask_d;
    logic next_valid_q, next_valid_d;
    logic next_bad_q, next_bad_d;
    logic [NumFields-1:0] next_mask_q, next_mask_d;
    logic [RowW-1:0] fetch_addr;
    logic [NumFields-1:0] fetch_mask;
    logic fetch_bad;
    logic push;
    logic pop;

    // Read one row mask a cycle
    assign fetch_addr = load_i ? load_rows_i[b].first : fetch_row_q;
    assign fetch_mask = table_i[b][fetch_addr];
    assign fetch_bad = |(fetch_mask & ~features_i);

    assign pop = grant_i[b];
    assign push = (fetch_left_q != '0) && !(next_valid_q && !pop);

    // Shift the two-row window and refill it
    always_comb begin
      rows_left_d  = rows_left_q[b];
      head_row_d   = head_row_q;
      fetch_row_d  = fetch_row_q;
      fetch_left_d = fetch_left_q;
      head_valid_d = head_valid_q;
      head_bad_d   = head_bad_q;
      head_mask_d  = head_mask_q;
      next_valid_d = next_valid_q;
      next_bad_d   = next_bad_q;
      next_mask_d  = next_mask_q;

      if (load_i) begin
        rows_left_d  = load_rows_i[b].count;
        head_row_d   = load_rows_i[b].first;
        head_valid_d = load_rows_i[b].count != '0;
        head_mask_d  = fetch_mask;
        head_bad_d   = fetch_bad;
        next_valid_d = 1'b0;
        fetch_row_d  = load_rows_i[b].first + RowW'(1);
        fetch_left_d = (load_rows_i[b].count != '0) ? load_rows_i[b].count - RowCountW'(1) : '0;
      end else begin
        if (pop) begin
          rows_left_d  = rows_left_q[b] - RowCountW'(1);
          head_row_d   = head_row_q + RowW'(1);
          head_valid_d = next_valid_q;
          head_bad_d   = next_bad_q;
          head_mask_d  = next_mask_q;
          next_valid_d = 1'b0;
        end
        if (push) begin
          fetch_row_d  = fetch_row_q + RowW'(1);
          fetch_left_d = fetch_left_q - RowCountW'(1);
          if (!head_valid_d) begin
            head_valid_d = 1'b1;
            head_bad_d   = fetch_bad;
            head_mask_d  = fetch_mask;
          end else begin
            next_valid_d = 1'b1;
            next_bad_d   = fetch_bad;
            next_mask_d  = fetch_mask;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rows_left_q[b] <= '0;
        head_row_q     <= '0;
        fetch_row_q    <= '0;
        fetch_left_q   <= '0;
        head_valid_q   <= 1'b0;
        head_bad_q     <= 1'b0;
        next_valid_q   <= 1'b0;
        next_bad_q     <= 1'b0;
      end else begin
        rows_left_q[b] <= rows_left_d;
        head_row_q     <= head_row_d;
        fetch_row_q    <= fetch_row_d;
        fetch_left_q   <= fetch_left_d;
        head_valid_q   <= head_valid_d;
        head_bad_q     <= head_bad_d;
        next_valid_q   <= next_valid_d;
        next_bad_q     <= next_bad_d;
      end
    end

    // Mask registers are qualified by their valid bits
    always_ff @(posedge clk_i) begin
      head_mask_q <= head_mask_d;
      next_mask_q <= next_mask_d;
    end

    // Test the head row against the landed fields
    assign ready_o[b] = active_i && head_valid_q && !head_bad_q
        && ((head_mask_q & ~landed_i) == '0);
    assign head_row_o[b] = head_row_q;
    assign left_o[b] = rows_left_q[b] != '0;
    assign bad_o[b] = head_valid_q && head_bad_q;

`ifndef SYNTHESIS
    a_pop_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> ready_o[b] && !load_i)
    else $error("ud_sched_rows: grant on bank %0d without a ready head row", b);

    a_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (rows_left_q[b] == fetch_left_q + RowCountW'(head_valid_q) + RowCountW'(next_valid_q))
        && (!next_valid_q || head_valid_q))
    else $error("ud_sched_rows: row window of bank %0d out of step", b);
`endif
  end

  assign done_o = !(|left_o);

endmodule
