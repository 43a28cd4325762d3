// Comparator lane

module ud_cmp_lane
  import ud_pkg::*;
(
    input  logic     [NumFields-1:0][  KeyW-1:0] key_i,
    input  logic     [NumFields-1:0][KeyW/8-1:0] byte_known_i,
    input  logic     [NumFields-1:0]             allowed_i,
    // The bank takes pos straight from the RAM word
    // verilator lint_off UNUSEDSIGNAL
    input  ud_node_t                             node_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [ RowTrees-1:0]             tree_valid_i,
    output logic                                 valid_o,
    output logic                                 false_o,
    output logic                                 resolved_o,
    output logic                                 feature_fault_o
);

  localparam int unsigned KeyBytes = KeyW / 8;
  localparam int unsigned OperandW = KeyW + KeyBytes + 1;

  typedef struct packed {
    logic [KeyW-1:0]     key;
    logic [KeyBytes-1:0] byte_known;
    logic                allowed;
  } operand_t;

  operand_t [NumFields-1:0] table_ops;
  operand_t                 operand;
  logic     [ KeyBytes-1:0] byte_greater;
  logic     [ KeyBytes-1:0] byte_less;
  logic     [ KeyBytes-1:0] byte_equal;
  logic     [ KeyBytes-1:0] greater_from;

  // Gather the operands of every field
  for (genvar f = 0; f < NumFields; f++) begin : g_field
    assign table_ops[f] = '{key: key_i[f], byte_known: byte_known_i[f], allowed: allowed_i[f]};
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

  // Compare the known bytes
  for (genvar i = 0; i < KeyBytes; i++) begin : g_byte
    assign byte_greater[i] = operand.byte_known[i]
        && (operand.key[8*i+:8] > node_i.threshold[8*i+:8]);
    assign byte_less[i] = operand.byte_known[i] && (operand.key[8*i+:8] < node_i.threshold[8*i+:8]);
    assign byte_equal[i] = !byte_greater[i] && !byte_less[i];
  end

  // Resolve from the MSB down, unknown bytes counting as equal
  assign greater_from[0] = byte_greater[0];
  for (genvar i = 1; i < KeyBytes; i++) begin : g_resolve
    assign greater_from[i] = byte_greater[i] || (byte_equal[i] && greater_from[i-1]);
  end

  assign false_o = valid_o && greater_from[KeyBytes-1];
  assign resolved_o = operand.byte_known[0] || !(&byte_equal);

endmodule
