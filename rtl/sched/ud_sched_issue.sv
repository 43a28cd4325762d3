// Issuing context and operand ports of one tenant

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
    input  logic                                                       fresh_bind_i,
    input  logic     [       CtxW-1:0]                                 fresh_ctx_i,
    input  logic     [  NumFields-1:0]                                 fresh_landed_i,
    input  logic                                                       enable_i,
    input  logic                                                       model_valid_i,
    input  logic                                                       model_slot_i,
    input  ud_desc_t                                                   desc_i        [2],
    input  logic     [   NumBanks-1:0][    NumRows-1:0][NumFields-1:0] table_i,
    input  logic                                                       table_write_i,
    input  logic     [   NumBanks-1:0]                                 granted_i,
    input  logic     [   NumBanks-1:0]                                 issued_i,
    input  logic     [   NumBanks-1:0][       CtxW-1:0]                issued_ctx_i,
    input  logic     [   NumBanks-1:0]                                 issued_port_i,
    output logic     [   NumBanks-1:0]                                 ready_o,
    output logic     [   NumBanks-1:0][       RowW-1:0]                head_row_o,
    output logic     [       CtxW-1:0]                                 issue_ctx_o,
    output logic                                                       issue_port_o,
    output logic                                                       issue_slot_o,
    output logic     [NumContexts-1:0]                                 done_o,
    output logic     [            1:0][       CtxW-1:0]                port_ctx_o,
    output logic                                                       fault_o,
    output logic     [           15:0]                                 fault_addr_o
);

  logic issue_valid_q, issue_valid_d;
  logic [CtxW-1:0] issue_ctx_q, issue_ctx_d;
  logic issue_port_q, issue_port_d;
  logic issue_slot_q, issue_slot_d;
  logic [1:0][CtxW-1:0] port_ctx_q, port_ctx_d;
  logic prefetch_valid_q;
  logic prefetch_slot_q;

  logic [NumContexts-1:0] issue_onehot;
  logic [CtxW-1:0] next_ctx;
  logic next_valid;
  logic issue_ok;
  logic cur_ok;
  logic [1:0] port_busy;
  logic do_switch;
  logic idle;
  logic prefetched;
  logic fresh;
  logic rows_load;
  ud_rows_t [NumBanks-1:0] load_rows;
  logic [NumFields-1:0] fetch_features;
  logic [NumFields-1:0] landed;
  logic rows_done;

  // Next issuing context, the oldest one after the current
  assign issue_onehot = issue_valid_q ? NumContexts'(1) << issue_ctx_q : '0;

  ud_sched_oldest u_next (
      .set_i  (cand_i & ~issue_onehot),
      .older_i(older_i),
      .index_o(next_ctx),
      .valid_o(next_valid)
  );

  assign issue_ok = issue_valid_q && cand_i[issue_ctx_q];
  assign cur_ok   = issue_ok && !rows_done;
  assign done_o   = rows_done ? issue_onehot : '0;

  always_comb begin
    port_busy = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (issued_i[b]) begin
        port_busy[issued_port_i[b]] = 1'b1;
      end
    end
  end

  // A new issuing context takes the other port once that port's last grant has read its vector
  assign do_switch = !cur_ok && next_valid && !port_busy[!issue_port_q];

  // While idle, keep the first rows of the active model loaded, so that a message bound at its
  // start can issue in the same cycle instead of waiting for a switch and a row read.
  assign idle = !issue_valid_q && !next_valid;
  assign prefetched = prefetch_valid_q && (prefetch_slot_q == model_slot_i);
  assign fresh = idle && fresh_bind_i && prefetched && !port_busy[!issue_port_q];
  assign rows_load = do_switch || (idle && !prefetched);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_valid_q <= 1'b0;
      prefetch_slot_q  <= 1'b0;
    end else begin
      prefetch_valid_q <= idle && !fresh && !table_write_i && enable_i && model_valid_i;
      prefetch_slot_q  <= model_slot_i;
    end
  end

  always_comb begin
    issue_valid_d = issue_valid_q;
    issue_ctx_d   = issue_ctx_q;
    issue_port_d  = issue_port_q;
    issue_slot_d  = issue_slot_q;
    port_ctx_d    = port_ctx_q;
    if (!cur_ok) begin
      issue_valid_d = do_switch;
    end
    if (do_switch) begin
      issue_ctx_d               = next_ctx;
      issue_port_d              = !issue_port_q;
      issue_slot_d              = slot_i[next_ctx];
      port_ctx_d[!issue_port_q] = next_ctx;
    end
    if (fresh) begin
      issue_valid_d             = 1'b1;
      issue_ctx_d               = fresh_ctx_i;
      issue_port_d              = !issue_port_q;
      issue_slot_d              = model_slot_i;
      port_ctx_d[!issue_port_q] = fresh_ctx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_ctx_q   <= '0;
      issue_port_q  <= 1'b1;
      issue_slot_q  <= 1'b0;
      port_ctx_q    <= '0;
    end else begin
      issue_valid_q <= issue_valid_d;
      issue_ctx_q   <= issue_ctx_d;
      issue_port_q  <= issue_port_d;
      issue_slot_q  <= issue_slot_d;
      port_ctx_q    <= port_ctx_d;
    end
  end

  // Model rows for the next load and the feature check of fetched rows
  always_comb begin
    if (do_switch) begin
      fetch_features = desc_i[slot_i[next_ctx]].feature_mask;
      load_rows      = desc_i[slot_i[next_ctx]].rows;
    end else if (idle) begin
      fetch_features = desc_i[model_slot_i].feature_mask;
      load_rows      = desc_i[model_slot_i].rows;
    end else begin
      fetch_features = desc_i[issue_slot_q].feature_mask;
      load_rows      = desc_i[model_slot_i].rows;
    end
  end

  // Select the landed fields of the issuing context
  always_comb begin
    landed = fresh_landed_i;
    if (!fresh) begin
      landed = '0;
      for (int k = 0; k < NumContexts; k++) begin
        if (issue_onehot[k]) begin
          landed = landed_i[k];
        end
      end
    end
  end

  ud_sched_rows u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .table_i     (table_i),
      .load_i      (rows_load),
      .load_rows_i (load_rows),
      .features_i  (fetch_features),
      .issue_i     (issue_ok),
      .fresh_i     (fresh),
      .landed_i    (landed),
      .grant_i     (granted_i),
      .ready_o     (ready_o),
      .head_row_o  (head_row_o),
      .done_o      (rows_done),
      .fault_o     (fault_o),
      .fault_addr_o(fault_addr_o)
  );

  assign issue_ctx_o  = fresh ? fresh_ctx_i : issue_ctx_q;
  assign issue_port_o = fresh ? !issue_port_q : issue_port_q;
  assign issue_slot_o = fresh ? model_slot_i : issue_slot_q;
  assign port_ctx_o   = port_ctx_q;

`ifndef SYNTHESIS
  // Checks

  // Lint counts the reset in disable iff as a synchronous use of it.
  // verilator lint_off SYNCASYNCNET
  a_grant_issuing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|granted_i) |-> (issue_ok || fresh) && !do_switch)
  else $error("ud_sched_issue %0d: grant without an issuing context", Tenant);

  a_issue_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_ok |-> ((cand_i & older_i[issue_ctx_q] & ~issue_onehot) == (cand_i & ~issue_onehot)))
  else $error("ud_sched_issue %0d: issuing context is not the oldest with rows left", Tenant);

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
