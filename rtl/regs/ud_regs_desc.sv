// Model descriptor slot

module ud_regs_desc
  import ud_pkg::*;
#(
    parameter int unsigned OffsetW = 5
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    wr_en_i,
    input  logic     [ OffsetW-1:0] wr_offset_i,
    input  logic     [ApbDataW-1:0] wr_data_i,
    input  logic     [ OffsetW-1:0] rd_offset_i,
    output logic     [ApbDataW-1:0] rd_data_o,
    output logic                    rd_hit_o,
    output ud_desc_t                desc_o
);

  // Word groups and the words of the first group
  localparam int unsigned IndexW = 3;
  localparam int unsigned GroupW = OffsetW - IndexW;
  localparam int unsigned Entries = 1 << IndexW;

  localparam logic [GroupW-1:0] GroupMisc = 2'd0;
  localparam logic [GroupW-1:0] GroupRows = 2'd1;
  localparam logic [GroupW-1:0] GroupTrees = 2'd2;
  localparam logic [GroupW-1:0] GroupBase = 2'd3;

  localparam logic [IndexW-1:0] WordTypeMask = 3'd0;
  localparam logic [IndexW-1:0] WordNout = 3'd1;
  localparam logic [IndexW-1:0] WordFeatureMask = 3'd2;
  localparam logic [IndexW-1:0] WordFireClasses = 3'd3;
  localparam logic [IndexW-1:0] WordFireMinScore = 3'd4;
  localparam logic [IndexW-1:0] WordFireMinMargin = 3'd5;

  // Register bit positions
  localparam int unsigned RowCountLsb = 8;

  ud_desc_t                desc_q;
  logic     [  GroupW-1:0] wr_group;
  logic     [  IndexW-1:0] wr_index;
  logic     [  GroupW-1:0] rd_group;
  logic     [  IndexW-1:0] rd_index;
  logic     [ Entries-1:0] bank_exists;
  logic     [ApbDataW-1:0] rows_word   [Entries];
  logic     [ApbDataW-1:0] trees_word  [Entries];
  logic     [ApbDataW-1:0] base_word   [Entries];

  assign wr_group = wr_offset_i[OffsetW-1-:GroupW];
  assign wr_index = wr_offset_i[IndexW-1:0];
  assign rd_group = rd_offset_i[OffsetW-1-:GroupW];
  assign rd_index = rd_offset_i[IndexW-1:0];

  // Pad the bank and class words to a power of two
  for (genvar i = 0; i < Entries; i++) begin : g_word
    if (i < NumBanks) begin : g_bank
      assign bank_exists[i] = 1'b1;
      assign rows_word[i] = {
        {(ApbDataW - RowCountLsb - RowCountW) {1'b0}},
        desc_q.rows[i].count,
        {(RowCountLsb - RowW) {1'b0}},
        desc_q.rows[i].first
      };
      assign trees_word[i] = ApbDataW'(desc_q.trees[i]);
    end else begin : g_no_bank
      assign bank_exists[i] = 1'b0;
      assign rows_word[i]   = '0;
      assign trees_word[i]  = '0;
    end
    assign base_word[i] = ApbDataW'(desc_q.base[i]);
  end

  // Write a word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (wr_en_i) begin
      case (wr_group)
        GroupMisc: begin
          case (wr_index)
            WordTypeMask: desc_q.type_mask <= wr_data_i[NumTypes-1:0];
            WordNout: desc_q.nout <= wr_data_i[NoutW-1:0];
            WordFeatureMask: desc_q.feature_mask <= wr_data_i[NumFields-1:0];
            WordFireClasses: desc_q.fire_classes <= wr_data_i[NumClasses-1:0];
            WordFireMinScore: desc_q.fire_min_score <= wr_data_i[SumW-1:0];
            WordFireMinMargin: desc_q.fire_min_margin <= wr_data_i[MarginW-1:0];
            default: ;
          endcase
        end
        GroupRows: begin
          for (int b = 0; b < NumBanks; b++) begin
            if (wr_index == IndexW'(b)) begin
              desc_q.rows[b].first <= wr_data_i[RowW-1:0];
              desc_q.rows[b].count <= wr_data_i[RowCountLsb+:RowCountW];
            end
          end
        end
        GroupTrees: begin
          for (int b = 0; b < NumBanks; b++) begin
            if (wr_index == IndexW'(b)) begin
              desc_q.trees[b] <= wr_data_i[NumSlots-1:0];
            end
          end
        end
        GroupBase: desc_q.base[wr_index] <= wr_data_i[SumW-1:0];
        default:   ;
      endcase
    end
  end

  // Read a word
  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = 1'b1;
    case (rd_group)
      GroupMisc: begin
        case (rd_index)
          WordTypeMask: rd_data_o = ApbDataW'(desc_q.type_mask);
          WordNout: rd_data_o = ApbDataW'(desc_q.nout);
          WordFeatureMask: rd_data_o[NumFields-1:0] = desc_q.feature_mask;
          WordFireClasses: rd_data_o = ApbDataW'(desc_q.fire_classes);
          WordFireMinScore: rd_data_o = ApbDataW'(desc_q.fire_min_score);
          WordFireMinMargin: rd_data_o = ApbDataW'(desc_q.fire_min_margin);
          default: rd_hit_o = 1'b0;
        endcase
      end
      GroupRows: begin
        rd_data_o = rows_word[rd_index];
        rd_hit_o  = bank_exists[rd_index];
      end
      GroupTrees: begin
        rd_data_o = trees_word[rd_index];
        rd_hit_o  = bank_exists[rd_index];
      end
      GroupBase: rd_data_o = base_word[rd_index];
      default:   rd_hit_o = 1'b0;
    endcase
  end

  assign desc_o = desc_q;

`ifndef SYNTHESIS
  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (NumBanks <= Entries && NumClasses == Entries && GroupW == 2)
    else $fatal(1, "ud_regs_desc: descriptor layout does not fit the configuration");
  end

  a_write_in_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en_i |-> (wr_group != GroupMisc || wr_index <= WordFireMinMargin)
      && (!(wr_group inside {GroupRows, GroupTrees}) || bank_exists[wr_index]))
  else $error("ud_regs_desc: write to an unmapped word");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
