// Comparator lane

module ud_cmp_lane
  import ud_pkg::*;
(
    input  ud_fvec_t                 vec_i,
    input  logic     [NumFields-1:0] feature_mask_i,
    // The bank takes pos straight from the RAM word
    // verilator lint_off UNUSEDSIGNAL
    input  ud_node_t                 node_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [ RowTrees-1:0] tree_valid_i,
    output logic                     valid_o,
    output logic                     false_o,
    output logic                     resolved_o,
    output logic                     feature_fault_o
);

  localparam int unsigned KeyBytes = KeyW / 8;
  localparam int unsigned OperandW = KeyW + KnownW + 1;
  localparam logic [KnownW-1:0] AllBytes = KnownW'(KeyBytes);

  typedef struct packed {
    logic [KeyW-1:0]   key;
    logic [KnownW-1:0] known;
    logic              allowed;
  } operand_t;

  operand_t [NumFields-1:0] table_ops;
  operand_t                 operand;
  logic     [ KeyBytes-1:0] byte_known;
  logic     [ KeyBytes-1:0] byte_greater;
  logic     [ KeyBytes-1:0] byte_less;
  logic     [ KeyBytes-1:0] byte_equal;
  logic     [ KeyBytes-1:0] greater_from;
  logic                     all_known;

  // Gather the operands of every field, a landed key counting as fully known
  for (genvar f = 0; f < NumFields; f++) begin : g_field
    assign table_ops[f] = '{
            key: vec_i.key[f],
            known: vec_i.landed[f] ? AllBytes : vec_i.known[f],
            allowed: feature_mask_i[f]
        };
  end

  // Pick the lane's field
  ud_cmp_mux #(
      .Ways (NumFields),
      .Width(OperandW)
  ) u_field_mux (
      .data_i(table_ops),
      .sel_i (node_i.feature),
      .data_o(operand)
  );

  assign valid_o = node_i.valid && tree_valid_i[node_i.tree_sel];
  assign feature_fault_o = valid_o && !operand.allowed;

  // Mark the bytes known from the top
  assign all_known = 32'(operand.known) >= KeyBytes;
  for (genvar i = 0; i < KeyBytes; i++) begin : g_byte
    assign byte_known[i] = all_known || (32'(operand.known) >= KeyBytes - i);
    assign byte_greater[i] = byte_known[i] && (operand.key[8*i+:8] > node_i.threshold[8*i+:8]);
    assign byte_less[i] = byte_known[i] && (operand.key[8*i+:8] < node_i.threshold[8*i+:8]);
    assign byte_equal[i] = !byte_greater[i] && !byte_less[i];
  end

  // Resolve from the MSB down, unknown bytes counting as equal
  assign greater_from[0] = byte_greater[0];
  for (genvar i = 1; i < KeyBytes; i++) begin : g_resolve
    assign greater_from[i] = byte_greater[i] || (byte_equal[i] && greater_from[i-1]);
  end

  assign false_o = valid_o && greater_from[KeyBytes-1];
  assign resolved_o = all_known || !(&byte_equal);

endmodule
