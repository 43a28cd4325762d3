// Comparator bank partition checks

module ud_cmp_bank_sva
  import ud_pkg::*;
#(
    parameter type grant_t = ud_grant_t,
    parameter type merge_t = ud_merge_t
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input grant_t                     grant_i,
    input ud_part_t  [NumTenants-1:0] part_i,
    input logic                       row_wr_ready_o,
    input merge_t                     merge_o,
    input ud_fault_t                  fault_o
);

  logic in_part;

  assign in_part = (grant_i.row >= part_i[grant_i.tenant].row_lo)
      && (grant_i.row <= part_i[grant_i.tenant].row_hi);

  // verilator lint_off SYNCASYNCNET
  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_wr_ready_o |-> !grant_i.valid)
  else $error("ud_cmp_bank_sva: host write in a granted cycle");

  a_merge_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> ##2 merge_o.valid && (merge_o.tenant == $past(
      grant_i.tenant, 2
  )))
  else $error("ud_cmp_bank_sva: grant did not merge under its tenant");

  a_outside_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid && !in_part |-> ##2 merge_o.fault && fault_o.valid
      && (fault_o.cause == FaultRow) && (merge_o.tree_valid == '0))
  else $error("ud_cmp_bank_sva: row outside the partition merged without a row fault");

  a_inside_merges :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##2 merge_o.valid && !merge_o.fault |-> $past(
      grant_i.valid && in_part, 2
  ))
  else $error("ud_cmp_bank_sva: clean merge of a row outside the partition");
  // verilator lint_on SYNCASYNCNET

endmodule

bind ud_cmp_bank ud_cmp_bank_sva #(
    .grant_t(grant_t),
    .merge_t(merge_t)
) u_cmp_bank_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (grant_i),
    .part_i        (part_i),
    .row_wr_ready_o(row_wr_ready_o),
    .merge_o       (merge_o),
    .fault_o       (fault_o)
);
