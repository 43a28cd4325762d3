// Tenant register block

module ud_regs_tenant
  import ud_pkg::*;
#(
    parameter int unsigned NumFaultSources = NumBanks + 2,
    parameter int unsigned Tenant = 0,
    parameter int unsigned OffsetW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                wr_en_i,
    input  logic [ OffsetW-1:0] wr_offset_i,
    input  logic [ApbDataW-1:0] wr_data_i,
    input  logic [ OffsetW-1:0] rd_offset_i,
    output logic [ApbDataW-1:0] rd_data_o,
    output logic                rd_hit_o,
    output logic                rd_ro_o,
    output logic                rd_lock_o,

    // Model and commit
    input  logic                                         msg_start_i,
    input  logic           [         1:0]                slot_busy_i,
    input  logic           [NumTypes-1:0][NumFields-1:0] field_valid_i,
    output ud_tenant_cfg_t                               cfg_o,
    output ud_desc_t                                     desc_o       [2],
    output logic           [         1:0]                live_o,
    output logic                                         irq_o,

    // Faults and events
    input ud_fault_t      fault_i     [NumFaultSources],
    input ud_sched_evt_t  sched_evt_i,
    input ud_egress_evt_t egress_evt_i
);

  // Word offsets
  localparam logic [OffsetW-1:0] OffCtrl = 8'h00;
  localparam logic [OffsetW-1:0] OffStatus = 8'h01;
  localparam logic [OffsetW-1:0] OffCommit = 8'h02;
  localparam logic [OffsetW-1:0] OffRowRange = 8'h04;
  localparam logic [OffsetW-1:0] OffSlotRange = 8'h05;
  localparam logic [OffsetW-1:0] OffLeafRange = 8'h06;
  localparam logic [OffsetW-1:0] OffWeight = 8'h08;
  localparam logic [OffsetW-1:0] OffOutWeight = 8'h09;
  localparam logic [OffsetW-1:0] OffBucketRate = 8'h0A;
  localparam logic [OffsetW-1:0] OffBucketDepth = 8'h0B;
  localparam logic [OffsetW-1:0] OffFault = 8'h10;
  localparam logic [OffsetW-1:0] OffFaultAddr = 8'h11;
  localparam logic [OffsetW-1:0] OffCount = 8'h20;

  // Descriptor slots sit at word 0x40 and 0x60
  localparam int unsigned DescOffsetW = 5;
  localparam logic [OffsetW-DescOffsetW-2:0] DescRegion = 2'b01;

  // Counters
  typedef enum logic [3:0] {
    CountSubscribed,
    CountDecisions,
    CountCancels,
    CountDropOverflow,
    CountDropTruncated,
    CountDropFault,
    CountDropVoid,
    CountRows,
    CountCompares,
    NumCounts
  } count_e;

  localparam int unsigned StepW = CountW;

  // A fault drop of the scheduler and one at the output can meet in a cycle
  localparam int unsigned FaultStepW = 2;

  // Register bit positions
  localparam int unsigned RangeHiLsb = 8;
  localparam int unsigned LeafHiLsb = 16;
  localparam int unsigned StatusResultLsb = 8;
  localparam int unsigned FaultCauseW = 3;
  localparam int unsigned FaultAddrW = 16;
  localparam int unsigned FaultLatchedBit = 31;
  localparam int unsigned RateW = 16;

  logic                             enable_q;
  ud_part_t                         part_q;
  logic            [   WeightW-1:0] weight_q;
  logic            [   WeightW-1:0] out_weight_q;
  logic            [     RateW-1:0] bucket_rate_q;
  logic            [     RateW-1:0] bucket_depth_q;
  logic                             fault_q;
  ud_fault_cause_e                  fault_cause_q;
  logic            [FaultAddrW-1:0] fault_addr_q;

  logic            [     StepW-1:0] count_step     [NumCounts];
  logic            [    CountW-1:0] count          [NumCounts];

  logic                             wr_desc;
  logic                             wr_slot;
  logic                             rd_desc;
  logic                             rd_slot;
  logic            [           1:0] desc_wr_en;
  logic            [  ApbDataW-1:0] desc_rd_data   [        2];
  logic            [           1:0] desc_rd_hit;

  logic                             commit_request;
  logic                             fault_clear;
  logic                             fault_hit;
  ud_fault_cause_e                  fault_cause;
  logic            [FaultAddrW-1:0] fault_addr;

  logic                             model_valid;
  logic                             model_slot;
  logic                             status_valid;
  logic                             status_active;
  logic                             status_pending;
  logic            [           2:0] status_result;
  logic                             rejected;
  logic            [           2:0] reject;
  logic            [  ApbDataW-1:0] status_word;
  logic            [  ApbDataW-1:0] count_word;
  logic                             count_hit;

  // Split the offsets
  assign wr_desc = (wr_offset_i[OffsetW-1:DescOffsetW+1] == DescRegion);
  assign wr_slot = wr_offset_i[DescOffsetW];
  assign rd_desc = (rd_offset_i[OffsetW-1:DescOffsetW+1] == DescRegion);
  assign rd_slot = rd_offset_i[DescOffsetW];

  // Write control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      part_q         <= '0;
      weight_q       <= '0;
      out_weight_q   <= '0;
      bucket_rate_q  <= '0;
      bucket_depth_q <= '0;
    end else if (wr_en_i) begin
      case (wr_offset_i)
        OffCtrl: enable_q <= wr_data_i[0];
        OffRowRange: begin
          part_q.row_lo <= wr_data_i[RowW-1:0];
          part_q.row_hi <= wr_data_i[RangeHiLsb+:RowW];
        end
        OffSlotRange: begin
          part_q.slot_lo <= wr_data_i[SlotW-1:0];
          part_q.slot_hi <= wr_data_i[RangeHiLsb+:SlotW];
        end
        OffLeafRange: begin
          part_q.leaf_lo <= wr_data_i[LeafAddrW-1:0];
          part_q.leaf_hi <= wr_data_i[LeafHiLsb+:LeafAddrW];
        end
        OffWeight: weight_q <= wr_data_i[WeightW-1:0];
        OffOutWeight: out_weight_q <= wr_data_i[WeightW-1:0];
        OffBucketRate: bucket_rate_q <= wr_data_i[RateW-1:0];
        OffBucketDepth: bucket_depth_q <= wr_data_i[RateW-1:0];
        default: ;
      endcase
    end
  end

  assign commit_request = wr_en_i && (wr_offset_i == OffCommit) && wr_data_i[0];
  assign fault_clear = wr_en_i && (wr_offset_i == OffFault) && wr_data_i[FaultLatchedBit];

  // Pick the lowest reporting fault source
  always_comb begin
    fault_hit   = 1'b0;
    fault_cause = FaultNone;
    fault_addr  = '0;
    for (int i = NumFaultSources - 1; i >= 0; i--) begin
      if (fault_i[i].valid && (fault_i[i].tenant == TenantW'(Tenant))) begin
        fault_hit   = 1'b1;
        fault_cause = fault_i[i].cause;
        fault_addr  = fault_i[i].addr;
      end
    end
  end

  // Latch the first fault
  // A fault that arrives with the clearing write is latched, so it is never lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q       <= 1'b0;
      fault_cause_q <= FaultNone;
      fault_addr_q  <= '0;
    end else if (fault_hit && (!fault_q || fault_clear)) begin
      fault_q       <= 1'b1;
      fault_cause_q <= fault_cause;
      fault_addr_q  <= fault_addr;
    end else if (fault_clear) begin
      fault_q       <= 1'b0;
      fault_cause_q <= FaultNone;
      fault_addr_q  <= '0;
    end
  end

  // Count events, retirements at the output-queue head for every drop but the at-once faults
  assign count_step[CountSubscribed] = StepW'(sched_evt_i.subscribed);
  assign count_step[CountDecisions] = StepW'(egress_evt_i.decision);
  assign count_step[CountCancels] = StepW'(egress_evt_i.cancel);
  assign count_step[CountDropOverflow] = egress_evt_i.drop_overflow;
  assign count_step[CountDropTruncated] = StepW'(egress_evt_i.drop_truncated);
  assign count_step[CountDropFault] =
      StepW'(sched_evt_i.drop_fault) + StepW'(egress_evt_i.drop_fault);
  assign count_step[CountDropVoid] = StepW'(egress_evt_i.drop_void);
  assign count_step[CountRows] = StepW'(sched_evt_i.row);
  assign count_step[CountCompares] = StepW'(sched_evt_i.compares);

  for (genvar k = 0; k < NumCounts; k++) begin : g_count
    ud_regs_count #(
        .Width(CountW),
        .StepW(step_width(count_e'(k)))
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .step_i (count_step[k][step_width(count_e'(k))-1:0]),
        .count_o(count[k])
    );
  end

  // Descriptor slots
  for (genvar s = 0; s < 2; s++) begin : g_desc
    assign desc_wr_en[s] = wr_en_i && wr_desc && (wr_slot == 1'(s));

    ud_regs_desc #(
        .OffsetW(DescOffsetW)
    ) u_desc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_en_i    (desc_wr_en[s]),
        .wr_offset_i(wr_offset_i[DescOffsetW-1:0]),
        .wr_data_i  (wr_data_i),
        .rd_offset_i(rd_offset_i[DescOffsetW-1:0]),
        .rd_data_o  (desc_rd_data[s]),
        .rd_hit_o   (desc_rd_hit[s]),
        .desc_o     (desc_o[s])
    );
  end

  // Commit checks on the shadow slot
  ud_regs_check u_check (
      .shadow_i      (desc_o[!status_active]),
      .active_i      (desc_o[status_active]),
      .active_valid_i(status_valid),
      .shadow_busy_i (slot_busy_i[!status_active]),
      .part_i        (part_q),
      .field_valid_i (field_valid_i),
      .reason_o      (reject)
  );

  // Commit
  ud_regs_commit u_commit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (commit_request),
      .reject_i     (reject),
      .msg_start_i  (msg_start_i),
      .slot_busy_i  (slot_busy_i),
      .model_valid_o(model_valid),
      .model_slot_o (model_slot),
      .valid_o      (status_valid),
      .active_o     (status_active),
      .pending_o    (status_pending),
      .result_o     (status_result),
      .rejected_o   (rejected),
      .live_o       (live_o)
  );

  assign irq_o = fault_q || rejected;

  // Drive the tenant configuration
  always_comb begin
    cfg_o.enable       = enable_q;
    cfg_o.faulted      = fault_q;
    cfg_o.part         = part_q;
    cfg_o.model_valid  = model_valid;
    cfg_o.model_slot   = model_slot;
    cfg_o.weight       = weight_q;
    cfg_o.out_weight   = out_weight_q;
    cfg_o.bucket_rate  = bucket_rate_q;
    cfg_o.bucket_depth = bucket_depth_q;
  end

  // Build the status and counter words
  always_comb begin
    status_word = '0;
    status_word[0] = status_valid;
    status_word[1] = status_active;
    status_word[2] = status_pending;
    status_word[3] = !slot_busy_i[0];
    status_word[4] = !slot_busy_i[1];
    status_word[StatusResultLsb+:3] = status_result;
  end

  always_comb begin
    count_word = '0;
    count_hit  = 1'b0;
    for (int k = 0; k < NumCounts; k++) begin
      if (rd_offset_i == OffCount + OffsetW'(k)) begin
        count_word = count[k];
        count_hit  = 1'b1;
      end
    end
  end

  // Read a word
  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = 1'b1;
    rd_ro_o   = 1'b0;
    rd_lock_o = 1'b0;
    if (rd_desc) begin
      rd_data_o = desc_rd_data[rd_slot];
      rd_hit_o  = desc_rd_hit[rd_slot];
      rd_lock_o = live_o[rd_slot];
    end else begin
      case (rd_offset_i)
        OffCtrl: rd_data_o[0] = enable_q;
        OffStatus: begin
          rd_data_o = status_word;
          rd_ro_o   = 1'b1;
        end
        OffCommit: ;
        OffRowRange: begin
          rd_data_o[RowW-1:0] = part_q.row_lo;
          rd_data_o[RangeHiLsb+:RowW] = part_q.row_hi;
        end
        OffSlotRange: begin
          rd_data_o[SlotW-1:0] = part_q.slot_lo;
          rd_data_o[RangeHiLsb+:SlotW] = part_q.slot_hi;
        end
        OffLeafRange: begin
          rd_data_o[LeafAddrW-1:0] = part_q.leaf_lo;
          rd_data_o[LeafHiLsb+:LeafAddrW] = part_q.leaf_hi;
        end
        OffWeight: rd_data_o[WeightW-1:0] = weight_q;
        OffOutWeight: rd_data_o[WeightW-1:0] = out_weight_q;
        OffBucketRate: rd_data_o[RateW-1:0] = bucket_rate_q;
        OffBucketDepth: rd_data_o[RateW-1:0] = bucket_depth_q;
        OffFault: begin
          rd_data_o[FaultCauseW-1:0] = fault_cause_q;
          rd_data_o[FaultLatchedBit] = fault_q;
        end
        OffFaultAddr: begin
          rd_data_o[FaultAddrW-1:0] = fault_addr_q;
          rd_ro_o = 1'b1;
        end
        default: begin
          rd_data_o = count_word;
          rd_hit_o  = count_hit;
          rd_ro_o   = 1'b1;
        end
      endcase
    end
  end

  // Step width of each counter
  function automatic int unsigned step_width(count_e counter);
    case (counter)
      CountDropOverflow: return CountW;
      CountDropFault: return FaultStepW;
      CountRows: return $bits(sched_evt_i.row);
      CountCompares: return $bits(sched_evt_i.compares);
      default: return 1;
    endcase
  endfunction

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_fault_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      fault_q
  ) && !$past(
      fault_clear
  ) |-> fault_q && $stable(
      fault_cause_q
  ) && $stable(
      fault_addr_q
  ))
  else $error("ud_regs_tenant: latched fault changed without a clear");

  for (genvar s = 0; s < 2; s++) begin : g_desc_check
    a_desc_write_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        desc_wr_en[s] |-> !(status_valid && (status_active == 1'(s)))
        && !(status_pending && (status_active != 1'(s))))
    else $error("ud_regs_tenant: descriptor slot %0d written while in use", s);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
