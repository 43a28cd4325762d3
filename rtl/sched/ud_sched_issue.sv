// Issuing contexts and operand ports of one tenant

module ud_sched_issue
  import ud_pkg::*;
#(
    parameter int unsigned Tenant = 0
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic     [NumContexts-1:0]                                 cand_i,
    input  logic     [NumContexts-1:0][NumContexts-1:0]                older_i,
    input  logic     [NumContexts-1:0]                                 slot_i,
    input  logic     [NumContexts-1:0][  NumFields-1:0]                landed_i,
    input  logic     [NumContexts-1:0][  NumFields-1:0]                partial_i,
    input  logic     [            1:0]                                 fresh_lane_i,
    input  logic     [       CtxW-1:0]                                 fresh_ctx_i,
    input  logic     [            1:0][  NumFields-1:0]                fresh_landed_i,
    input  logic     [            1:0][  NumFields-1:0]                fresh_partial_i,
    input  logic                                                       open_i,
    input  logic                                                       enable_i,
    input  logic                                                       model_valid_i,
    input  logic                                                       model_slot_i,
    input  ud_desc_t                                                   desc_i          [2],
    input  logic     [   NumBanks-1:0][    NumRows-1:0][NumFields-1:0] table_i,
    input  logic                                                       table_write_i,
    input  logic     [   NumBanks-1:0]                                 granted_i,
    input  logic     [   NumBanks-1:0]                                 granted_prefix_i,
    input  logic     [   NumBanks-1:0]                                 resolved_i,
    input  logic     [   NumBanks-1:0]                                 issued_i,
    input  logic     [   NumBanks-1:0][       CtxW-1:0]                issued_ctx_i,
    input  logic     [   NumBanks-1:0]                                 issued_port_i,
    output logic     [   NumBanks-1:0]                                 ready_o,
    output logic     [   NumBanks-1:0]                                 prefix_ready_o,
    output logic     [   NumBanks-1:0][       RowW-1:0]                head_row_o,
    output logic     [   NumBanks-1:0][       CtxW-1:0]                issue_ctx_o,
    output logic     [   NumBanks-1:0]                                 issue_port_o,
    output logic     [   NumBanks-1:0]                                 issue_slot_o,
    output logic     [NumContexts-1:0]                                 done_o,
    output logic     [            1:0][       CtxW-1:0]                port_ctx_o,
    output logic                                                       fault_o,
    output logic     [           15:0]                                 fault_addr_o
);

  // Port state
  logic [1:0] port_valid_q, port_valid_d;
  logic [1:0][CtxW-1:0] port_ctx_q, port_ctx_d;
  logic [1:0] port_slot_q, port_slot_d;
  logic older_q, older_d;
  logic prefetch_valid_q;
  logic prefetch_slot_q;

  // Port roles and selection
  logic young;
  logic [1:0][NumContexts-1:0] port_onehot;
  logic [NumContexts-1:0] held;
  logic [CtxW-1:0] next_ctx;
  logic next_valid;
  logic [1:0] live;
  logic [1:0] active;
  logic [1:0] finished;
  logic [1:0] keep;
  logic [1:0] valid_next;
  logic [1:0] port_busy;
  logic [1:0][CtxW-1:0] port_ctx_now;
  logic [1:0][NumFields-1:0] port_landed;
  logic [1:0][NumFields-1:0] port_partial;
  logic spare;
  logic prefetched;
  logic fresh;
  logic [1:0] fresh_lane;
  logic older_next;
  logic target;
  logic do_load;
  logic prefetch_load;

  // Row windows
  logic [1:0] load;
  logic [1:0] load_slot;
  ud_rows_t [1:0][NumBanks-1:0] load_rows;
  logic [1:0][NumFields-1:0] fetch_features;
  logic [1:0][NumBanks-1:0] pop;
  logic [1:0][NumBanks-1:0] prefix_pop;
  logic [1:0][NumBanks-1:0] port_ready;
  logic [1:0][NumBanks-1:0] port_prefix_ready;
  logic [1:0][NumBanks-1:0][RowW-1:0] port_head_row;
  logic [1:0][NumBanks-1:0] port_left;
  logic [1:0][NumBanks-1:0] port_bad;
  logic [1:0] rows_done;
  logic [1:0] rows_done_now;
  logic [1:0][NumBanks-1:0] fetch_need;
  logic [1:0][NumBanks-1:0] fetch_want;
  logic [1:0][NumBanks-1:0][RowW-1:0] fetch_addr;
  logic [1:0][NumBanks-1:0] fetch_take;
  logic [NumBanks-1:0] fetch_port;
  logic [NumBanks-1:0][NumFields-1:0] fetch_mask;

  // Banks
  logic [NumBanks-1:0] older_left;
  logic [NumBanks-1:0] serve;
  logic [NumBanks-1:0] bank_fault;

  assign young = !older_q;

  // Find the contexts on the ports and the next one to load
  for (genvar p = 0; p < 2; p++) begin : g_port
    assign port_onehot[p] = port_valid_q[p] ? NumContexts'(1) << port_ctx_q[p] : '0;
    assign live[p] = port_valid_q[p] && cand_i[port_ctx_q[p]];
    assign finished[p] = live[p] && rows_done_now[p];
    assign keep[p] = live[p] && !rows_done[p];
  end

  assign held = port_onehot[0] | port_onehot[1];

  ud_sched_oldest u_next (
      .set_i  (cand_i & ~held),
      .older_i(older_i),
      .index_o(next_ctx),
      .valid_o(next_valid)
  );

  assign done_o = (finished[0] ? port_onehot[0] : '0) | (finished[1] ? port_onehot[1] : '0);

  always_comb begin
    port_busy = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (issued_i[b]) begin
        port_busy[issued_port_i[b]] = 1'b1;
      end
    end
  end

  // While no context waits for the younger port, keep the first rows of the active model loaded
  // there, so that a message bound at its start can issue in the same cycle instead of waiting
  // for a row read. Beside a busy older port only a tenant that owns wheel slots and is not
  // backlogged does this, because an earlier start under deficit round robin costs a lagging
  // tenant grants at line rate.
  assign spare = !port_valid_q[young] && !next_valid && (!port_valid_q[older_q] || open_i);
  assign prefetched = prefetch_valid_q && (prefetch_slot_q == model_slot_i);
  assign fresh_lane = (spare && prefetched && !port_busy[young]) ? fresh_lane_i : '0;
  assign fresh = |fresh_lane;
  assign prefetch_load = spare && !prefetched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_valid_q <= 1'b0;
      prefetch_slot_q  <= 1'b0;
    end else begin
      prefetch_valid_q <= spare && !fresh && !table_write_i && enable_i && model_valid_i;
      prefetch_slot_q  <= model_slot_i;
    end
  end

  // Select the context and landed fields behind each port
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      active[p]       = live[p];
      port_ctx_now[p] = port_ctx_q[p];
      port_landed[p]  = landed_i[port_ctx_q[p]];
      port_partial[p] = partial_i[port_ctx_q[p]];
    end
    if (fresh) begin
      port_ctx_now[young] = fresh_ctx_i;
    end
  end

  // Retire finished ports and promote the younger one
  always_comb begin
    valid_next = keep;
    if (fresh) begin
      valid_next[young] = 1'b1;
    end
    older_next = older_q;
    if (!valid_next[older_q] && valid_next[young]) begin
      older_next = young;
    end
  end

  // Load the next context on a free port once the port's last grant has read its vector
  always_comb begin
    if (valid_next[older_next]) begin
      target = !older_next;
    end else begin
      target = port_busy[!older_next] ? older_next : !older_next;
    end
  end

  assign do_load = next_valid && !valid_next[target] && !port_busy[target];

  always_comb begin
    port_valid_d = valid_next;
    port_ctx_d   = port_ctx_q;
    port_slot_d  = port_slot_q;
    older_d      = older_next;
    if (fresh) begin
      port_ctx_d[young] = fresh_ctx_i;
    end
    if (do_load) begin
      port_valid_d[target] = 1'b1;
      port_ctx_d[target]   = next_ctx;
      if (!valid_next[!target]) begin
        older_d = target;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (load[p]) begin
        port_slot_d[p] = load_slot[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
      port_ctx_q   <= '0;
      port_slot_q  <= '0;
      older_q      <= 1'b0;
    end else begin
      port_valid_q <= port_valid_d;
      port_ctx_q   <= port_ctx_d;
      port_slot_q  <= port_slot_d;
      older_q      <= older_d;
    end
  end

  // Keep one row window per port
  for (genvar p = 0; p < 2; p++) begin : g_rows
    assign load[p] = (do_load && (target == 1'(p))) || (prefetch_load && (young == 1'(p)));
    assign load_slot[p] = (do_load && (target == 1'(p))) ? slot_i[next_ctx] : model_slot_i;
    assign load_rows[p] = desc_i[load_slot[p]].rows;
    assign fetch_features[p] = load[p] ? desc_i[load_slot[p]].feature_mask
                                       : desc_i[port_slot_q[p]].feature_mask;

    for (genvar b = 0; b < NumBanks; b++) begin : g_pop
      assign pop[p][b] = granted_i[b] && (serve[b] == 1'(p));
      assign prefix_pop[p][b] = granted_prefix_i[b] && (serve[b] == 1'(p));
    end

    ud_sched_rows u_rows (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .load_i         (load[p]),
        .load_rows_i    (load_rows[p]),
        .features_i     (fetch_features[p]),
        .active_i       (active[p]),
        .fresh_i        ((young == 1'(p)) ? fresh_lane : 2'b00),
        .fresh_landed_i (fresh_landed_i),
        .fresh_partial_i(fresh_partial_i),
        .landed_i       (port_landed[p]),
        .partial_i      (port_partial[p]),
        .grant_i        (pop[p]),
        .prefix_grant_i (prefix_pop[p]),
        .resolved_i     (resolved_i),
        .fetch_take_i   (fetch_take[p]),
        .fetch_mask_i   (fetch_mask),
        .fetch_need_o   (fetch_need[p]),
        .fetch_want_o   (fetch_want[p]),
        .fetch_addr_o   (fetch_addr[p]),
        .ready_o        (port_ready[p]),
        .prefix_ready_o (port_prefix_ready[p]),
        .head_row_o     (port_head_row[p]),
        .left_o         (port_left[p]),
        .bad_o          (port_bad[p]),
        .done_o         (rows_done[p]),
        .done_now_o     (rows_done_now[p])
    );
  end

  // Read each bank's row table once for both ports. The served port goes first while its window
  // could run empty, then a load, then the served port, then the other one.
  for (genvar b = 0; b < NumBanks; b++) begin : g_fetch
    always_comb begin
      if (fetch_need[serve[b]][b] && !load[serve[b]]) begin
        fetch_port[b] = serve[b];
      end else if (load[0] || load[1]) begin
        fetch_port[b] = load[1];
      end else if (fetch_want[serve[b]][b]) begin
        fetch_port[b] = serve[b];
      end else begin
        fetch_port[b] = !serve[b];
      end
    end

    assign fetch_take[0][b] = !fetch_port[b];
    assign fetch_take[1][b] = fetch_port[b];
    assign fetch_mask[b] = table_i[b][fetch_addr[fetch_port[b]][b]];
  end

  // Serve the older port in each bank until its context has no rows left there
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign older_left[b] = live[older_q] && port_left[older_q][b];
    assign serve[b] = older_left[b] ? older_q : young;
    assign ready_o[b] = port_ready[serve[b]][b];
    assign prefix_ready_o[b] = port_prefix_ready[serve[b]][b];
    assign head_row_o[b] = port_head_row[serve[b]][b];
    assign issue_ctx_o[b] = port_ctx_now[serve[b]];
    assign issue_port_o[b] = serve[b];
    assign issue_slot_o[b] = port_slot_q[serve[b]];
    assign bank_fault[b] = older_left[b] ? port_bad[older_q][b]
                                         : (live[young] && port_bad[young][b]);
  end

  assign port_ctx_o = port_ctx_q;

  // Report the lowest bank whose next row reads outside the model
  always_comb begin
    fault_o      = 1'b0;
    fault_addr_o = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (bank_fault[b]) begin
        fault_o      = 1'b1;
        fault_addr_o = 16'(b * NumRows) + 16'(head_row_o[b]);
      end
    end
  end

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_roles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_valid_q[young] |-> port_valid_q[older_q])
  else $error("ud_sched_issue %0d: younger port loaded without an older one", Tenant);

  a_port_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_valid_q == 2'b11) |-> older_i[port_ctx_q[older_q]][port_ctx_q[young]])
  else $error("ud_sched_issue %0d: younger port holds the older context", Tenant);

  a_issue_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live[older_q] |-> ((cand_i & ~port_onehot[older_q] & ~older_i[port_ctx_q[older_q]]) == '0))
  else $error("ud_sched_issue %0d: older port is not the oldest context with rows left", Tenant);

  a_young_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live[older_q] && live[young] |-> ((cand_i & ~held & ~older_i[port_ctx_q[young]]) == '0))
  else $error("ud_sched_issue %0d: younger port is not the next context with rows left", Tenant);

  a_grant_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|(granted_i | granted_prefix_i)) |-> (|live) || fresh)
  else $error("ud_sched_issue %0d: grant without an issuing context", Tenant);

  a_one_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load[0] && load[1]))
  else $error("ud_sched_issue %0d: both ports load in one cycle", Tenant);

  a_fresh_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh |-> !do_load && !port_valid_q[young])
  else $error("ud_sched_issue %0d: fresh issue on a held port", Tenant);

  a_port_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_reads_own(
      issued_i, issued_ctx_i, issued_port_i, port_ctx_q
  ))
  else $error("ud_sched_issue %0d: port switched under a grant", Tenant);

  a_port_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_reads_own(
      $past(issued_i), $past(issued_ctx_i), $past(issued_port_i), port_ctx_q
  ))
  else $error("ud_sched_issue %0d: granted row reads another context's vector", Tenant);

  function automatic logic port_reads_own(logic [NumBanks-1:0] valid,
                                          logic [NumBanks-1:0][CtxW-1:0] ctx,
                                          logic [NumBanks-1:0] port, logic [1:0][CtxW-1:0] owner);
    logic ok;
    ok = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (valid[b] && (owner[port[b]] != ctx[b])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
