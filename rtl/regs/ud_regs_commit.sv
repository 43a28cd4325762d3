// Model commit of one tenant

module ud_regs_commit (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       request_i,
    input  logic [2:0] reject_i,
    input  logic       msg_start_i,
    input  logic [1:0] slot_busy_i,
    output logic       model_valid_o,
    output logic       model_slot_o,
    output logic       valid_o,
    output logic       active_o,
    output logic       pending_o,
    output logic [2:0] result_o,
    output logic       rejected_o,
    output logic [1:0] live_o
);

  logic       valid_q;
  logic       valid_d;
  logic       active_q;
  logic       active_d;
  logic       pending_q;
  logic       pending_d;
  logic [2:0] result_q;
  logic       model_valid_q;
  logic       model_slot_q;
  logic       shadow;
  logic       accept;
  logic       reject;
  logic       flip;

  assign shadow = !active_q;
  assign accept = request_i && !pending_q && (reject_i == '0);
  assign reject = request_i && !pending_q && (reject_i != '0);
  assign flip   = pending_q && msg_start_i;

  // Track the active slot
  always_comb begin
    valid_d   = valid_q;
    active_d  = active_q;
    pending_d = pending_q;
    if (flip) begin
      valid_d   = 1'b1;
      active_d  = shadow;
      pending_d = 1'b0;
    end else if (accept) begin
      pending_d = 1'b1;
    end
  end

  // After reset slot 1 reads as active, so the first model goes into slot 0. The model setting
  // seen by the scheduler is kept in its own flops, because the scheduler takes it with a
  // registered input budget. It shows a pending commit to the message that starts in its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      active_q      <= 1'b1;
      pending_q     <= 1'b0;
      result_q      <= '0;
      model_valid_q <= 1'b0;
      model_slot_q  <= 1'b1;
    end else begin
      valid_q       <= valid_d;
      active_q      <= active_d;
      pending_q     <= pending_d;
      model_valid_q <= valid_d || pending_d;
      model_slot_q  <= pending_d ? !active_d : active_d;
      if (accept) begin
        result_q <= '0;
      end else if (reject) begin
        result_q <= reject_i;
      end
    end
  end

  assign model_valid_o = model_valid_q;
  assign model_slot_o  = model_slot_q;

  // Report state
  assign valid_o       = valid_q;
  assign active_o      = active_q;
  assign pending_o     = pending_q;
  assign result_o      = result_q;
  assign rejected_o    = (result_q != '0);

  // Mark slots in use, counting the slot a pending commit will activate
  for (genvar s = 0; s < 2; s++) begin : g_live
    assign live_o[s] = (valid_q && (active_q == 1'(s)))
        || (pending_q && (shadow == 1'(s))) || slot_busy_i[s];
  end

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_flip_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      pending_q
  ) && !pending_q |-> $past(
      msg_start_i
  ) && (active_q != $past(
      active_q
  )))
  else $error("ud_regs_commit: slot changed outside a message start");

  a_active_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(flip) |-> $stable(active_q))
  else $error("ud_regs_commit: active slot changed without a commit");

  a_model_setting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      model_valid_q == (valid_q || pending_q) && model_slot_q == (pending_q ? shadow : active_q))
  else $error("ud_regs_commit: model setting flops out of step");

  a_valid_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(valid_q) |-> valid_q)
  else $error("ud_regs_commit: model valid dropped");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
