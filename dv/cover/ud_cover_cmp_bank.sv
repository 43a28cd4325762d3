// Comparator cover points

module ud_cover_cmp_bank
  import ud_pkg::*;
#(
    parameter int unsigned KeyBytes = KeyW / 8
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   read_valid,
    input logic                                   read_row_ok,
    input logic                                   read_prefix,
    input logic     [ RowTrees-1:0]               hdr_valid,
    input ud_node_t [ NumLanes-1:0]               ram_rdata,
    input logic     [NumFields-1:0][    KeyW-1:0] key_q,
    input logic     [NumFields-1:0][KeyBytes-1:0] byte_known_q
);

  logic checks_off;
  logic prefix_tie;

  assign checks_off = !rst_ni;

  // Look for a lane whose known leading bytes equal its threshold's
  // The node's leaf position is not read
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    prefix_tie = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      ud_node_t node;
      logic [KeyBytes-1:0] known;
      logic [KeyW-1:0] key;
      logic equal;
      node  = ram_rdata[l];
      known = byte_known_q[node.feature];
      key   = key_q[node.feature];
      equal = 1'b1;
      for (int i = 0; i < KeyBytes; i++) begin
        if (known[i] && (key[8*i+:8] != node.threshold[8*i+:8])) begin
          equal = 1'b0;
        end
      end
      if (node.valid && hdr_valid[node.tree_sel] && known[KeyBytes-1] && !known[0] && equal) begin
        prefix_tie = 1'b1;
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  cp_prefix_tie :
  cover property (@(posedge clk_i) disable iff (checks_off)
      read_valid && read_row_ok && read_prefix && prefix_tie);

endmodule

bind ud_cmp_bank ud_cover_cmp_bank u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_valid  (read_q.valid),
    .read_row_ok (read_q.row_ok),
    .read_prefix (read_q.prefix),
    .hdr_valid   (hdr_valid),
    .ram_rdata   (ram_rdata),
    .key_q       (key_q),
    .byte_known_q(byte_known_q)
);
