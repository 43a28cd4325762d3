// Inter-unit net samples for top-level tests

package ud_tb_probe_pkg;
  import ud_pkg::*;

  // One cycle of the nets between the units
  typedef struct {
    longint unsigned cycle;
    bit [NumBanks-1:0] grant_valid;
    bit [NumBanks-1:0] grant_prefix;
    bit [NumBanks-1:0][TenantW-1:0] grant_tenant;
    bit [NumBanks-1:0] host_claim;
    bit [NumTenants-1:0] queued;
    bit [NumTenants-1:0] backlogged;
    bit [NumBanks-1:0][NumSubBanks-1:0][LeafReads-1:0] exit_valid;
    bit [NumBanks-1:0][NumSubBanks-1:0][LeafReads-1:0][SlotW-1:0] exit_slot;
    bit [NumBanks-1:0][NumSubBanks-1:0][LeafReads-1:0][CtxW-1:0] exit_ctx;
    bit [NumTenants-1:0] admit;
    bit [NumTenants-1:0] admit_urgent;
    bit [NumTenants-1:0][CtxW-1:0] admit_ctx;
    bit [NumTenants-1:0][NumBanks-1:0][NumSlots-1:0] admit_trees;
    bit sums_valid;
    bit [TenantW-1:0] sums_tenant;
    bit [CtxW-1:0] sums_ctx;
    bit row_wr_valid;
    bit row_wr_ready;
    bit [BankW-1:0] row_wr_bank;
    bit leaf_wr_valid;
    bit leaf_wr_ready;
    bit [BankW-1:0] leaf_wr_bank;
    bit leaf_wr_sub;
  } ud_probe_t;

  // Samples are kept only while a test records
  bit recording;
  ud_probe_t samples[$];

  // Prefix passes since the last clear
  longint unsigned prefix_grants;
  longint unsigned prefix_resolved;
  longint unsigned full_grants;

  function automatic void clear();
    samples.delete();
    prefix_grants   = 0;
    prefix_resolved = 0;
    full_grants     = 0;
  endfunction
endpackage
