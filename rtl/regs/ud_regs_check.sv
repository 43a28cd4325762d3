// Commit checks of one tenant

module ud_regs_check
  import ud_pkg::*;
(
    // The checks read the row ranges, tree masks, types and features of a descriptor and
    // the row and slot ranges of the partition. Leaf ranges are checked in the datapath.
    // verilator lint_off UNUSEDSIGNAL
    input ud_desc_t shadow_i,
    input ud_desc_t active_i,
    input ud_part_t part_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic active_valid_i,
    input logic shadow_busy_i,
    input logic [NumTypes-1:0][NumFields-1:0] field_valid_i,
    output logic [2:0] reason_o
);

  // Reasons, numbered like the fault causes where they match
  localparam logic [2:0] ReasonNone = 3'd0;
  localparam logic [2:0] ReasonRowRange = 3'd1;
  localparam logic [2:0] ReasonSlotRange = 3'd2;
  localparam logic [2:0] ReasonFeature = 3'd4;
  localparam logic [2:0] ReasonOverlap = 3'd5;
  localparam logic [2:0] ReasonBusy = 3'd6;

  localparam int unsigned RowEndW = RowCountW + 1;

  logic [NumBanks-1:0] row_outside;
  logic [NumBanks-1:0] slot_outside;
  logic [NumBanks-1:0] row_overlap;
  logic [NumBanks-1:0] slot_overlap;
  logic [NumTypes-1:0] feature_missing;
  logic [NumSlots-1:0] slot_allowed;

  // Tree slots of the partition
  assign slot_allowed = ({NumSlots{1'b1}} << part_i.slot_lo)
      & ({NumSlots{1'b1}} >> (SlotW'(NumSlots - 1) - part_i.slot_hi));

  // Compare every bank with the partition and the active model
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [RowEndW-1:0] shadow_end;
    logic [RowEndW-1:0] active_end;
    logic               shadow_rows;
    logic               active_rows;

    // Rows first to first + count - 1, kept one bit wider so a count past the bank shows
    assign shadow_end = RowEndW'(shadow_i.rows[b].first) + RowEndW'(shadow_i.rows[b].count)
        - RowEndW'(1);
    assign active_end = RowEndW'(active_i.rows[b].first) + RowEndW'(active_i.rows[b].count)
        - RowEndW'(1);
    assign shadow_rows = (shadow_i.rows[b].count != '0);
    assign active_rows = active_valid_i && (active_i.rows[b].count != '0);

    assign row_outside[b] = shadow_rows && ((shadow_i.rows[b].first < part_i.row_lo)
        || (shadow_end > RowEndW'(part_i.row_hi)));
    assign slot_outside[b] = |(shadow_i.trees[b] & ~slot_allowed);
    assign row_overlap[b] = shadow_rows && active_rows
        && (RowEndW'(shadow_i.rows[b].first) <= active_end)
        && (RowEndW'(active_i.rows[b].first) <= shadow_end);
    assign slot_overlap[b] = active_valid_i && |(shadow_i.trees[b] & active_i.trees[b]);
  end

  // Every referenced feature must be a valid field of every subscribed type
  for (genvar y = 0; y < NumTypes; y++) begin : g_type
    assign feature_missing[y] = shadow_i.type_mask[y]
        && |(shadow_i.feature_mask & ~field_valid_i[y]);
  end

  // Report the lowest reason that applies
  always_comb begin
    if (|row_outside) begin
      reason_o = ReasonRowRange;
    end else if (|slot_outside) begin
      reason_o = ReasonSlotRange;
    end else if (|feature_missing) begin
      reason_o = ReasonFeature;
    end else if (|row_overlap || |slot_overlap) begin
      reason_o = ReasonOverlap;
    end else if (shadow_busy_i) begin
      reason_o = ReasonBusy;
    end else begin
      reason_o = ReasonNone;
    end
  end

`ifndef SYNTHESIS
  // Checks
  always_comb begin
    if (reason_o == ReasonNone) begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int r = 0; r < NumRows; r++) begin
          if (r >= int'(shadow_i.rows[b].first)
              && r < int'(shadow_i.rows[b].first) + int'(shadow_i.rows[b].count)) begin
            a_rows_inside :
            assert (r >= int'(part_i.row_lo) && r <= int'(part_i.row_hi))
            else $error("ud_regs_check: accepted row %0d of bank %0d outside the partition", r, b);
            a_rows_apart :
            assert (!active_valid_i || r < int'(active_i.rows[b].first)
                    || r >= int'(active_i.rows[b].first) + int'(active_i.rows[b].count))
            else $error("ud_regs_check: accepted row %0d of bank %0d is in the active model", r, b);
          end
        end
      end
    end
  end
`endif

endmodule
