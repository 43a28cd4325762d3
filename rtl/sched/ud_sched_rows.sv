// Row window of one operand port

module ud_sched_rows
  import ud_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    load_i,
    input  ud_rows_t [ NumBanks-1:0]                load_rows_i,
    input  logic     [NumFields-1:0]                features_i,
    input  logic                                    active_i,
    input  logic     [          1:0]                fresh_i,
    input  logic     [          1:0][NumFields-1:0] fresh_landed_i,
    input  logic     [          1:0][NumFields-1:0] fresh_partial_i,
    input  logic     [NumFields-1:0]                landed_i,
    input  logic     [NumFields-1:0]                partial_i,
    input  logic     [ NumBanks-1:0]                grant_i,
    input  logic     [ NumBanks-1:0]                prefix_grant_i,
    input  logic     [ NumBanks-1:0]                resolved_i,
    input  logic     [ NumBanks-1:0]                fetch_take_i,
    input  logic     [ NumBanks-1:0][NumFields-1:0] fetch_mask_i,
    output logic     [ NumBanks-1:0]                fetch_need_o,
    output logic     [ NumBanks-1:0]                fetch_want_o,
    output logic     [ NumBanks-1:0][     RowW-1:0] fetch_addr_o,
    output logic     [ NumBanks-1:0]                ready_o,
    output logic     [ NumBanks-1:0]                prefix_ready_o,
    output logic     [ NumBanks-1:0][     RowW-1:0] head_row_o,
    output logic     [ NumBanks-1:0]                left_o,
    output logic     [ NumBanks-1:0]                bad_o,
    output logic                                    done_o,
    output logic                                    done_now_o
);

  // A prefix grant made in cycle x merges in cycle x+3
  localparam int unsigned PrefixDelay = 3;
  // Two rows ahead of the one being granted
  localparam int unsigned WindowDepth = 3;
  localparam int unsigned FillW = $clog2(WindowDepth + 1);

  typedef logic [WindowDepth-1:0] slot_sel_t;

  logic [ NumBanks-1:0] last_resolved;
  logic [NumFields-1:0] features_q;

  // Check the head rows against the feature set of the previous cycle, which is the one their
  // reads saw. Testing the row read itself put the table read priority, and through it the model
  // setting, in front of the fault flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      features_q <= '0;
    end else begin
      features_q <= features_i;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    slot_sel_t head_q, head_d;
    logic [FillW-1:0] count_q, count_d;
    logic popped_q;
    logic [RowW-1:0] head_row_q, head_row_d;
    logic [RowW-1:0] fetch_row_q, fetch_row_d;
    logic [RowCountW-1:0] fetch_left_q, fetch_left_d;
    logic tried_q, tried_d;
    logic [PrefixDelay-1:0] flight_q, flight_d;
    logic [WindowDepth-1:0][NumFields-1:0] slot_mask_q;
    slot_sel_t head;
    slot_sel_t head_base;
    logic [FillW-1:0] count_base;
    logic [RowW-1:0] fetch_row_base;
    logic [RowCountW-1:0] fetch_left_base;
    slot_sel_t tail;
    slot_sel_t write;
    logic [FillW-1:0] count;
    logic head_valid;
    logic head_bad;
    logic [NumFields-1:0] head_mask;
    logic tried;
    logic [PrefixDelay-1:0] flight;
    logic context_ready;
    logic context_prefix;
    logic [1:0] fresh_ready;
    logic [1:0] fresh_prefix;
    logic resolve;
    logic push;
    logic pop;

    // Retire a popped head one cycle late. The grant comes from the bank arbiters, whose inputs
    // are every tenant's ready bits, so it is only registered here and the window state follows
    // from popped_q in the next cycle.
    assign head = popped_q ? {head_q[WindowDepth-2:0], head_q[WindowDepth-1]} : head_q;
    assign count = count_q - FillW'(popped_q);
    assign tried = tried_q && !popped_q;
    assign flight = popped_q ? '0 : flight_q;
    assign head_valid = count != '0;

    always_comb begin
      head_mask = '0;
      for (int i = 0; i < WindowDepth; i++) begin
        head_mask |= head[i] ? slot_mask_q[i] : '0;
      end
    end

    assign head_bad = |(head_mask & ~features_q);

    // Start a load from an empty window. Its first row is read in the load cycle only when the
    // load gets the bank's read, because a served port about to run empty goes first.
    assign head_base = load_i ? slot_sel_t'(1) : head;
    assign count_base = load_i ? '0 : count;
    assign fetch_row_base = load_i ? load_rows_i[b].first : fetch_row_q;
    assign fetch_left_base = load_i ? load_rows_i[b].count : fetch_left_q;

    // Ask for one row mask a cycle, and mark the ask urgent when the window could run empty
    assign fetch_addr_o[b] = fetch_row_base;
    assign fetch_want_o[b] = (fetch_left_base != '0) && (count_base != FillW'(WindowDepth));
    assign fetch_need_o[b] = (fetch_left_q != '0) && (count < FillW'(2));

    // Retire the head on its full grant or when its prefix pass merges resolved
    assign resolve = flight[PrefixDelay-1] && resolved_i[b];
    assign pop = grant_i[b] || resolve;

    // Refill while a slot is free, whether or not the head goes this cycle
    assign push = fetch_take_i[b] && fetch_want_o[b];

    always_comb begin
      case (count_base)
        FillW'(0): tail = head_base;
        FillW'(1): tail = {head_base[WindowDepth-2:0], head_base[WindowDepth-1]};
        default:   tail = {head_base[WindowDepth-3:0], head_base[WindowDepth-1:WindowDepth-2]};
      endcase
    end

    assign write = push ? tail : '0;

    // Advance the window
    always_comb begin
      head_d       = head_base;
      count_d      = count_base + FillW'(push);
      head_row_d   = head_row_q + RowW'(popped_q);
      fetch_row_d  = fetch_row_base + RowW'(push);
      fetch_left_d = fetch_left_base - RowCountW'(push);
      tried_d      = tried || prefix_grant_i[b];
      flight_d     = {flight[PrefixDelay-2:0], prefix_grant_i[b]};
      if (load_i) begin
        head_row_d = load_rows_i[b].first;
        tried_d    = 1'b0;
        flight_d   = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q       <= slot_sel_t'(1);
        count_q      <= '0;
        popped_q     <= 1'b0;
        head_row_q   <= '0;
        fetch_row_q  <= '0;
        fetch_left_q <= '0;
        tried_q      <= 1'b0;
        flight_q     <= '0;
      end else begin
        head_q       <= head_d;
        count_q      <= count_d;
        popped_q     <= pop && !load_i;
        head_row_q   <= head_row_d;
        fetch_row_q  <= fetch_row_d;
        fetch_left_q <= fetch_left_d;
        tried_q      <= tried_d;
        flight_q     <= flight_d;
      end
    end

    // Row masks are qualified by the count
    for (genvar i = 0; i < WindowDepth; i++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (write[i]) begin
          slot_mask_q[i] <= fetch_mask_i[b];
        end
      end
    end

    // Test the head row against the landed fields of its context and of both lanes. A message
    // bound this cycle takes its lane's result last, to keep the bind decode off the field tests.
    assign context_ready = active_i && head_valid && !head_bad && ((head_mask & ~landed_i) == '0);
    for (genvar l = 0; l < 2; l++) begin : g_fresh
      assign fresh_ready[l]  = (head_mask & ~fresh_landed_i[l]) == '0;
      assign fresh_prefix[l] = (head_mask & ~(fresh_landed_i[l] | fresh_partial_i[l])) == '0;
    end

    assign ready_o[b] = fresh_i[0] ? head_valid && !head_bad && fresh_ready[0]
                      : fresh_i[1] ? head_valid && !head_bad && fresh_ready[1] : context_ready;

    // Offer one prefix pass per head row once every field it reads has at least its leading bytes.
    // The arbiter masks it with the ready bit, which keeps a second field reduction off this path.
    assign context_prefix = active_i && head_valid && !head_bad && !tried
        && ((head_mask & ~(landed_i | partial_i)) == '0);
    assign prefix_ready_o[b] = fresh_i[0] ? head_valid && !head_bad && !tried && fresh_prefix[0]
                             : fresh_i[1] ? head_valid && !head_bad && !tried && fresh_prefix[1]
                                          : context_prefix;

    assign head_row_o[b] = head_row_q + RowW'(popped_q);
    assign left_o[b] = (fetch_left_q != '0) || head_valid;
    assign bad_o[b] = head_valid && head_bad;
    assign last_resolved[b] = !left_o[b]
        || (resolve && (fetch_left_q == '0) && (count == FillW'(1)));

`ifndef SYNTHESIS
    a_pop_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i[b] |-> ready_o[b] && !load_i)
    else $error("ud_sched_rows: grant on bank %0d without a ready head row", b);

    a_prefix_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prefix_grant_i[b] |-> prefix_ready_o[b] && !ready_o[b] && !grant_i[b] && !load_i)
    else $error("ud_sched_rows: prefix grant on bank %0d without a prefix-ready head row", b);

    a_resolve_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resolve |-> head_valid && tried)
    else $error("ud_sched_rows: prefix result on bank %0d without its head row", b);

    a_one_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(flight_q))
    else $error("ud_sched_rows: two prefix passes of one head row on bank %0d", b);

    a_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
        head_q
    ) && (!popped_q || (count_q != '0)))
    else $error("ud_sched_rows: row window of bank %0d out of step", b);
`endif
  end

  assign done_o = !(|left_o);

  // Count a row resolved by its prefix pass as done in the cycle of its merge
  assign done_now_o = &last_resolved;

endmodule
