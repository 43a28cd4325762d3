// Global registers, wheels and field table

module ud_regs_global
  import ud_pkg::*;
#(
    parameter int unsigned WordW = ApbAddrW - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                wr_en_i,
    input  logic [   WordW-1:0] wr_addr_i,
    input  logic [ApbDataW-1:0] wr_data_i,
    input  logic [   WordW-1:0] rd_addr_i,
    output logic [ApbDataW-1:0] rd_data_o,
    output logic                rd_hit_o,
    output logic                rd_ro_o,

    // Tables
    output ud_field_row_t  fields_o[NumTypes],
    output ud_wheel_bank_t wheel_o [NumBanks],

    // Status
    input  ud_port_evt_t                  port_evt_i,
    input  logic         [NumTenants-1:0] irq_status_i,
    output logic                          irq_o
);

  // Identification
  localparam logic [ApbDataW-1:0] IdValue = 32'h5544_5445;
  localparam logic [ApbDataW-1:0] VersionValue = 32'h0001_0000;

  // Regions by word address
  localparam int unsigned RegW = 4;
  localparam int unsigned WheelSlotW = $clog2(WheelSlots);
  localparam int unsigned WheelBankW = 3;
  localparam int unsigned WheelBanks = 1 << WheelBankW;
  localparam int unsigned WheelTagW = WordW - WheelBankW - WheelSlotW;
  localparam int unsigned FieldTagW = WordW - TypeW - FeatW;
  localparam logic [WordW-RegW-1:0] GlobalTag = '0;
  localparam logic [WheelTagW-1:0] WheelTag = 6'b00_0001;
  localparam logic [WordW-1:0] FieldWord = 'h400;
  localparam logic [FieldTagW-1:0] FieldTag = FieldWord[WordW-1-:FieldTagW];

  // Global words
  localparam logic [RegW-1:0] RegId = 4'h0;
  localparam logic [RegW-1:0] RegVersion = 4'h1;
  localparam logic [RegW-1:0] RegIrqStatus = 4'h4;
  localparam logic [RegW-1:0] RegIrqMask = 4'h5;
  localparam logic [RegW-1:0] RegFrames = 4'h8;
  localparam logic [RegW-1:0] RegBadFrames = 4'h9;
  localparam logic [RegW-1:0] RegMalformed = 4'hA;
  localparam logic [RegW-1:0] RegMessages = 4'hB;
  localparam logic [RegW-1:0] RegTruncated = 4'hC;

  // Port counters
  typedef enum logic [2:0] {
    CountFrames,
    CountBadFrames,
    CountMalformed,
    CountMessages,
    CountTruncated,
    NumCounts
  } count_e;

  // Register bit positions
  localparam int unsigned WheelValidBit = 3;
  localparam int unsigned FieldW = $bits(ud_field_t);

  logic           [NumTenants-1:0] irq_mask_q;
  logic                            irq_q;
  ud_field_row_t                   fields_q      [  NumTypes];
  ud_wheel_bank_t                  wheel_q       [  NumBanks];
  logic           [           0:0] count_step    [ NumCounts];
  logic           [    CountW-1:0] count         [ NumCounts];

  logic                            wr_global;
  logic                            wr_wheel;
  logic                            wr_field;
  logic           [      RegW-1:0] wr_reg;
  logic           [WheelBankW-1:0] wr_bank;
  logic           [WheelSlotW-1:0] wr_wheel_slot;
  logic           [     TypeW-1:0] wr_type;
  logic           [     FeatW-1:0] wr_feature;

  logic                            rd_global;
  logic                            rd_wheel;
  logic                            rd_field;
  logic           [      RegW-1:0] rd_reg;
  logic           [WheelBankW-1:0] rd_bank;
  logic           [WheelSlotW-1:0] rd_wheel_slot;
  logic           [     TypeW-1:0] rd_type;
  logic           [     FeatW-1:0] rd_feature;
  ud_wheel_t                       wheel_entry   [WheelBanks];
  logic           [WheelBanks-1:0] wheel_exists;
  logic           [  ApbDataW-1:0] global_word;
  logic                            global_hit;
  logic                            global_ro;

  // Split the addresses
  assign wr_global = (wr_addr_i[WordW-1:RegW] == GlobalTag);
  assign wr_wheel = (wr_addr_i[WordW-1-:WheelTagW] == WheelTag);
  assign wr_field = (wr_addr_i[WordW-1-:FieldTagW] == FieldTag);
  assign wr_reg = wr_addr_i[RegW-1:0];
  assign wr_bank = wr_addr_i[WheelSlotW+:WheelBankW];
  assign wr_wheel_slot = wr_addr_i[WheelSlotW-1:0];
  assign wr_type = wr_addr_i[FeatW+:TypeW];
  assign wr_feature = wr_addr_i[FeatW-1:0];

  assign rd_global = (rd_addr_i[WordW-1:RegW] == GlobalTag);
  assign rd_wheel = (rd_addr_i[WordW-1-:WheelTagW] == WheelTag);
  assign rd_field = (rd_addr_i[WordW-1-:FieldTagW] == FieldTag);
  assign rd_reg = rd_addr_i[RegW-1:0];
  assign rd_bank = rd_addr_i[WheelSlotW+:WheelBankW];
  assign rd_wheel_slot = rd_addr_i[WheelSlotW-1:0];
  assign rd_type = rd_addr_i[FeatW+:TypeW];
  assign rd_feature = rd_addr_i[FeatW-1:0];

  // Interrupt mask and line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_mask_q <= '0;
    end else if (wr_en_i && wr_global && (wr_reg == RegIrqMask)) begin
      irq_mask_q <= wr_data_i[NumTenants-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_i & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // Field table
  for (genvar y = 0; y < NumTypes; y++) begin : g_type
    for (genvar f = 0; f < NumFields; f++) begin : g_field
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fields_q[y][f] <= '0;
        end else if (wr_en_i && wr_field && (wr_type == TypeW'(y))
                     && (wr_feature == FeatW'(f))) begin
          fields_q[y][f] <= wr_data_i[FieldW-1:0];
        end
      end
    end
  end

  assign fields_o = fields_q;

  // Reservation wheels
  for (genvar b = 0; b < WheelBanks; b++) begin : g_wheel
    if (b < NumBanks) begin : g_bank
      for (genvar i = 0; i < WheelSlots; i++) begin : g_slot
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            wheel_q[b][i] <= '0;
          end else if (wr_en_i && wr_wheel && (wr_bank == WheelBankW'(b))
                       && (wr_wheel_slot == WheelSlotW'(i))) begin
            wheel_q[b][i].valid  <= wr_data_i[WheelValidBit];
            wheel_q[b][i].tenant <= wr_data_i[TenantW-1:0];
          end
        end
      end
      assign wheel_entry[b]  = wheel_q[b][rd_wheel_slot];
      assign wheel_exists[b] = 1'b1;
    end else begin : g_no_bank
      assign wheel_entry[b]  = '0;
      assign wheel_exists[b] = 1'b0;
    end
  end

  assign wheel_o = wheel_q;

  // Port counters
  assign count_step[CountFrames] = port_evt_i.frame;
  assign count_step[CountBadFrames] = port_evt_i.bad_frame;
  assign count_step[CountMalformed] = port_evt_i.malformed;
  assign count_step[CountMessages] = port_evt_i.message;
  assign count_step[CountTruncated] = port_evt_i.truncated;

  for (genvar k = 0; k < NumCounts; k++) begin : g_count
    ud_regs_count #(
        .Width(CountW),
        .StepW(1)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .step_i (count_step[k]),
        .count_o(count[k])
    );
  end

  // Read a global word
  always_comb begin
    global_word = '0;
    global_hit  = 1'b1;
    global_ro   = 1'b1;
    case (rd_reg)
      RegId: global_word = IdValue;
      RegVersion: global_word = VersionValue;
      RegIrqStatus: global_word = ApbDataW'(irq_status_i);
      RegIrqMask: begin
        global_word = ApbDataW'(irq_mask_q);
        global_ro   = 1'b0;
      end
      RegFrames: global_word = count[CountFrames];
      RegBadFrames: global_word = count[CountBadFrames];
      RegMalformed: global_word = count[CountMalformed];
      RegMessages: global_word = count[CountMessages];
      RegTruncated: global_word = count[CountTruncated];
      default: global_hit = 1'b0;
    endcase
  end

  // Read a word
  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = 1'b0;
    rd_ro_o   = 1'b0;
    if (rd_global) begin
      rd_data_o = global_word;
      rd_hit_o  = global_hit;
      rd_ro_o   = global_ro;
    end else if (rd_wheel) begin
      rd_data_o[WheelValidBit] = wheel_entry[rd_bank].valid;
      rd_data_o[TenantW-1:0]   = wheel_entry[rd_bank].tenant;
      rd_hit_o                 = wheel_exists[rd_bank];
    end else if (rd_field) begin
      rd_data_o[FieldW-1:0] = fields_q[rd_type][rd_feature];
      rd_hit_o              = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (NumBanks <= WheelBanks && NumTenants <= ApbDataW && TenantW <= WheelValidBit)
    else $fatal(1, "ud_regs_global: register layout does not fit the configuration");
  end

  a_irq_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |($past(
      irq_status_i
  ) & $past(
      irq_mask_q
  )) || $past(
      !rst_ni
  ))
  else $error("ud_regs_global: irq does not follow status and mask");

  a_write_one_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> $onehot(
      {wr_global, wr_wheel, wr_field}
  ))
  else $error("ud_regs_global: write outside the global regions");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
