// Register file and load port unit test

module tb_ud_regs;
  import ud_pkg::*;

  localparam int unsigned NumFaultSources = NumBanks + 2;
  localparam int unsigned Period = 10;
  localparam int unsigned Seed = 20261;

  // Register map
  localparam logic [31:0] IdValue = 32'h5544_5445;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned AddrIrqStatus = 'h0010;
  localparam int unsigned AddrIrqMask = 'h0014;
  localparam int unsigned AddrFrames = 'h0020;
  localparam int unsigned WheelBase = 'h0400;
  localparam int unsigned FieldBase = 'h1000;
  localparam int unsigned TenantBase = 'h2000;
  localparam int unsigned TenantStride = 'h400;
  localparam int unsigned OffCtrl = 'h000;
  localparam int unsigned OffStatus = 'h004;
  localparam int unsigned OffCommit = 'h008;
  localparam int unsigned OffRowRange = 'h010;
  localparam int unsigned OffSlotRange = 'h014;
  localparam int unsigned OffLeafRange = 'h018;
  localparam int unsigned OffWeight = 'h020;
  localparam int unsigned OffOutWeight = 'h024;
  localparam int unsigned OffBucketRate = 'h028;
  localparam int unsigned OffBucketDepth = 'h02C;
  localparam int unsigned OffFault = 'h040;
  localparam int unsigned OffFaultAddr = 'h044;
  localparam int unsigned OffCounters = 'h080;
  localparam int unsigned OffDesc = 'h100;
  localparam int unsigned DescStride = 'h80;
  localparam int unsigned DescTypeMask = 'h00;
  localparam int unsigned DescNout = 'h04;
  localparam int unsigned DescFeatureMask = 'h08;
  localparam int unsigned DescFireClasses = 'h0C;
  localparam int unsigned DescFireMinScore = 'h10;
  localparam int unsigned DescFireMinMargin = 'h14;
  localparam int unsigned DescRows = 'h20;
  localparam int unsigned DescTrees = 'h40;
  localparam int unsigned DescBase = 'h60;

  // Load map
  localparam int unsigned LoadStage = 'h00000;
  localparam int unsigned LoadRow = 'h08000;
  localparam int unsigned LoadTree = 'h10000;
  localparam int unsigned LoadLeaf = 'h20000;

  // AXI codes
  localparam logic [1:0] Fixed = 2'b00;
  localparam logic [1:0] Incr = 2'b01;
  localparam logic [1:0] Wrap = 2'b10;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  typedef enum int {
    Unmapped,
    ReadOnly,
    ReadWrite,
    WriteOnly,
    WriteClear
  } access_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(Period / 2) clk = ~clk;

  // Device ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [ApbDataW-1:0] prdata;
  logic pslverr;

  logic awvalid = 1'b0;
  logic awready;
  logic [AxiAddrW-1:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = '0;
  logic [1:0] awburst = '0;
  logic [AxiIdW-1:0] awid = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [AxiDataW-1:0] wdata = '0;
  logic [AxiDataW/8-1:0] wstrb = '0;
  logic wlast = 1'b0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic [AxiIdW-1:0] bid;
  logic irq;

  ud_field_row_t fields[NumTypes];
  logic [NumTypes-1:0] type_busy = '0;
  logic msg_start = 1'b0;
  ud_tenant_cfg_t tenant_cfg[NumTenants];
  ud_desc_t desc[NumTenants][2];
  ud_wheel_bank_t wheel[NumBanks];
  logic [NumTenants-1:0][1:0] slot_busy = '0;
  ud_row_wr_t row_wr;
  logic row_wr_ready = 1'b1;
  ud_tree_wr_t tree_wr;
  ud_leaf_wr_t leaf_wr;
  logic leaf_wr_ready = 1'b1;
  ud_fault_t fault[NumFaultSources];
  ud_port_evt_t port_evt = '0;
  ud_sched_evt_t sched_evt[NumTenants];
  ud_egress_evt_t egress_evt[NumTenants];

  ud_regs #(
      .NumFaultSources(NumFaultSources)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .awvalid_i      (awvalid),
      .awready_o      (awready),
      .awaddr_i       (awaddr),
      .awlen_i        (awlen),
      .awsize_i       (awsize),
      .awburst_i      (awburst),
      .awid_i         (awid),
      .wvalid_i       (wvalid),
      .wready_o       (wready),
      .wdata_i        (wdata),
      .wstrb_i        (wstrb),
      .wlast_i        (wlast),
      .bvalid_o       (bvalid),
      .bready_i       (bready),
      .bresp_o        (bresp),
      .bid_o          (bid),
      .irq_o          (irq),
      .fields_o       (fields),
      .type_busy_i    (type_busy),
      .msg_start_i    (msg_start),
      .tenant_cfg_o   (tenant_cfg),
      .desc_o         (desc),
      .wheel_o        (wheel),
      .slot_busy_i    (slot_busy),
      .row_wr_o       (row_wr),
      .row_wr_ready_i (row_wr_ready),
      .tree_wr_o      (tree_wr),
      .leaf_wr_o      (leaf_wr),
      .leaf_wr_ready_i(leaf_wr_ready),
      .fault_i        (fault),
      .port_evt_i     (port_evt),
      .sched_evt_i    (sched_evt),
      .egress_evt_i   (egress_evt)
  );

  // Test bookkeeping
  `include "ud_unit_check.svh"

  // Register map from the specification
  function automatic access_e reg_access(input int unsigned byte_addr, output logic [31:0] mask);
    int unsigned a;
    int unsigned offset;
    int unsigned d;
    a    = byte_addr & 'hFFFC;
    mask = 32'hFFFF_FFFF;
    if (a == 'h0000 || a == 'h0004 || a == AddrIrqStatus) return ReadOnly;
    if (a == AddrIrqMask) begin
      mask = 32'((64'd1 << NumTenants) - 1);
      return ReadWrite;
    end
    if (a >= 'h0020 && a <= 'h0030) return ReadOnly;
    if (a >= WheelBase && a < WheelBase + 4 * 32 * NumBanks) begin
      mask = 32'h0000_000F;
      return ReadWrite;
    end
    if (a >= FieldBase && a < FieldBase + 4 * 32 * 16) begin
      mask = 32'h0000_1FFF;
      return ReadWrite;
    end
    if (a >= TenantBase && a < TenantBase + TenantStride * NumTenants) begin
      offset = (a - TenantBase) % TenantStride;
      case (offset)
        OffCtrl: begin
          mask = 32'h1;
          return ReadWrite;
        end
        OffStatus: return ReadOnly;
        OffCommit: return WriteOnly;
        OffRowRange: begin
          mask = 32'h0000_1F1F;
          return ReadWrite;
        end
        OffSlotRange: begin
          mask = 32'h0000_0F0F;
          return ReadWrite;
        end
        OffLeafRange: begin
          mask = 32'h01FF_01FF;
          return ReadWrite;
        end
        OffWeight, OffOutWeight: begin
          mask = 32'hFF;
          return ReadWrite;
        end
        OffBucketRate, OffBucketDepth: begin
          mask = 32'hFFFF;
          return ReadWrite;
        end
        OffFault: return WriteClear;
        OffFaultAddr: return ReadOnly;
        default: ;
      endcase
      if (offset >= OffCounters && offset <= OffCounters + 'h20) return ReadOnly;
      if (offset >= OffDesc && offset < OffDesc + 2 * DescStride) begin
        d = (offset - OffDesc) % DescStride;
        case (d)
          DescTypeMask: mask = 32'hFFFF;
          DescNout: mask = 32'hF;
          DescFeatureMask: mask = 32'hFFFF_FFFF;
          DescFireClasses: mask = 32'hFF;
          DescFireMinScore: mask = 32'hFF_FFFF;
          DescFireMinMargin: mask = 32'hFFFF;
          default: begin
            if (d >= DescRows && d < DescRows + 4 * NumBanks) mask = 32'h3F1F;
            else if (d >= DescTrees && d < DescTrees + 4 * NumBanks) mask = 32'hFFFF;
            else if (d >= DescBase && d < DescBase + 4 * 8) mask = 32'hFF_FFFF;
            else return Unmapped;
          end
        endcase
        return ReadWrite;
      end
    end
    return Unmapped;
  endfunction

  function automatic int unsigned tenant_reg(input int t, input int unsigned offset);
    return TenantBase + TenantStride * t + offset;
  endfunction

  function automatic int unsigned desc_reg(input int t, input int s, input int unsigned offset);
    return TenantBase + TenantStride * t + OffDesc + DescStride * s + offset;
  endfunction

  // Reference state
  logic [31:0] shadow[int unsigned];
  bit model_valid[NumTenants];
  bit active_slot[NumTenants];
  bit pending[NumTenants];
  bit fault_latched[NumTenants];
  logic [2:0] commit_result[NumTenants];
  logic [2:0] fault_cause[NumTenants];
  logic [15:0] fault_addr[NumTenants];

  function automatic logic [31:0] status_value(input int t);
    logic [31:0] v;
    v = '0;
    v[0] = model_valid[t];
    v[1] = active_slot[t];
    v[2] = pending[t];
    v[3] = !slot_busy[t][0];
    v[4] = !slot_busy[t][1];
    v[10:8] = commit_result[t];
    return v;
  endfunction

  function automatic logic [31:0] expected_value(input int unsigned byte_addr);
    int unsigned        a;
    int unsigned        offset;
    int                 t;
    logic        [31:0] v;
    a = byte_addr & 'hFFFC;
    if (a == 'h0000) return IdValue;
    if (a == 'h0004) return VersionValue;
    if (a == AddrIrqStatus) begin
      v = '0;
      for (int i = 0; i < NumTenants; i++) v[i] = fault_latched[i] || (commit_result[i] != '0);
      return v;
    end
    if (a >= TenantBase && a < TenantBase + TenantStride * NumTenants) begin
      t      = int'((a - TenantBase) / TenantStride);
      offset = (a - TenantBase) % TenantStride;
      if (offset == OffStatus) return status_value(t);
      if (offset == OffFault) return {fault_latched[t], 28'd0, fault_cause[t]};
      if (offset == OffFaultAddr) return {16'd0, fault_addr[t]};
    end
    if (shadow.exists(a)) return shadow[a];
    return '0;
  endfunction

  task automatic reset_model();
    shadow.delete();
    for (int t = 0; t < NumTenants; t++) begin
      model_valid[t]   = 1'b0;
      active_slot[t]   = 1'b1;
      pending[t]       = 1'b0;
      fault_latched[t] = 1'b0;
      commit_result[t] = '0;
      fault_cause[t]   = '0;
      fault_addr[t]    = '0;
    end
  endtask

  // Idle the stimulus
  task automatic idle_inputs();
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    awvalid   = 1'b0;
    wvalid    = 1'b0;
    wlast     = 1'b0;
    bready    = 1'b0;
    type_busy = '0;
    msg_start = 1'b0;
    slot_busy = '0;
    port_evt  = '0;
    for (int i = 0; i < NumFaultSources; i++) fault[i] = '0;
    for (int t = 0; t < NumTenants; t++) begin
      sched_evt[t]  = '0;
      egress_evt[t] = '0;
    end
  endtask

  // Apply reset and check the outputs while it is held
  task automatic apply_reset(input int length);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      check(!pready && !pslverr && !awready && !wready && !bvalid && !irq,
            "an output is active in reset");
      check(!row_wr.valid && !tree_wr.valid && !leaf_wr.valid, "a table write is active in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();
  endtask

  // APB transfer, starting just after a clock edge
  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = ApbAddrW'(addr);
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    check(pready === 1'b1, $sformatf("pready low in the access phase at 0x%04x", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_read(input int unsigned addr, output logic [31:0] data, output logic err);
    apb(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic reg_write(input int unsigned addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    apb(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic expect_read(input int unsigned addr, input logic [31:0] value, input string name);
    logic [31:0] data;
    logic        err;
    reg_read(addr, data, err);
    check(!err, $sformatf("%s read at 0x%04x got pslverr", name, addr));
    check(data === value, $sformatf(
          "%s read at 0x%04x: 0x%08x, expected 0x%08x", name, addr, data, value));
  endtask

  task automatic expect_write(input int unsigned addr, input logic [31:0] value, input bit refused,
                              input string name);
    logic err;
    reg_write(addr, value, err);
    check(err === refused, $sformatf(
          "%s write at 0x%04x: pslverr %0d, expected %0d", name, addr, err, refused));
  endtask

  // Write a read-write register and record it
  task automatic write_rw(input int unsigned addr, input logic [31:0] value);
    logic    [31:0] mask;
    access_e        access;
    access = reg_access(addr, mask);
    expect_write(addr, value, 1'b0, "read-write");
    if (access == ReadWrite) shadow[addr&'hFFFC] = value & mask;
  endtask

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Table write monitors
  ud_row_wr_t  row_log              [$];
  ud_tree_wr_t tree_log             [$];
  ud_leaf_wr_t leaf_log             [$];
  int          wait_beats = 0;
  int          row_changed = 0;
  int          leaf_changed = 0;
  ud_row_wr_t  row_prev;
  ud_leaf_wr_t leaf_prev;
  bit          row_waiting = 1'b0;
  bit          leaf_waiting = 1'b0;
  int          row_ready_pct = 100;
  int          leaf_ready_pct = 100;

  always @(negedge clk) begin
    if (rst_n) begin
      if (row_wr.valid && row_wr_ready) row_log.push_back(row_wr);
      if (tree_wr.valid) tree_log.push_back(tree_wr);
      if (leaf_wr.valid && leaf_wr_ready) leaf_log.push_back(leaf_wr);
      if ((row_wr.valid && !row_wr_ready) || (leaf_wr.valid && !leaf_wr_ready)) begin
        if (wready) wait_beats++;
      end
      if (row_waiting && row_wr !== row_prev) row_changed++;
      if (leaf_waiting && leaf_wr !== leaf_prev) leaf_changed++;
      row_waiting  = row_wr.valid && !row_wr_ready;
      leaf_waiting = leaf_wr.valid && !leaf_wr_ready;
      row_prev     = row_wr;
      leaf_prev    = leaf_wr;
    end else begin
      row_waiting  = 1'b0;
      leaf_waiting = 1'b0;
    end
  end

  // Table ready drivers
  always @(posedge clk) begin
    #1;
    row_wr_ready  = ($urandom_range(99) < row_ready_pct);
    leaf_wr_ready = ($urandom_range(99) < leaf_ready_pct);
  end

  // AXI write burst
  task automatic axi_burst(input int unsigned addr, input logic [2:0] size, input logic [1:0] burst,
                           input logic [3:0] id, input logic [63:0] data[$],
                           input logic [7:0] strb[$], input int gap_pct, output logic [1:0] resp,
                           output logic [3:0] resp_id);
    bit handshake;
    awvalid = 1'b1;
    awaddr  = AxiAddrW'(addr);
    awlen   = 8'(data.size() - 1);
    awsize  = size;
    awburst = burst;
    awid    = id;
    do begin
      @(negedge clk);
      handshake = awready;
      check(!wready && !bvalid, "data or response channel open before the address");
      @(posedge clk);
      #1;
    end while (!handshake);
    awvalid = 1'b0;
    foreach (data[i]) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        wvalid = 1'b0;
        @(posedge clk);
        #1;
      end
      wvalid = 1'b1;
      wdata  = data[i];
      wstrb  = strb[i];
      wlast  = (i == data.size() - 1);
      do begin
        @(negedge clk);
        handshake = wready;
        check(!awready, "address channel open during a burst");
        @(posedge clk);
        #1;
      end while (!handshake);
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
    while ($urandom_range(
        99
    ) < gap_pct) begin
      @(posedge clk);
      #1;
    end
    bready = 1'b1;
    do begin
      @(negedge clk);
      handshake = bvalid;
      resp      = bresp;
      resp_id   = bid;
      if (handshake) begin
        check(!row_wr.valid && !leaf_wr.valid, "response sent before the table writes landed");
      end
      @(posedge clk);
      #1;
    end while (!handshake);
    bready = 1'b0;
  endtask

  // Single-beat write
  task automatic axi_write(input int unsigned addr, input logic [63:0] value,
                           output logic [1:0] resp);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    logic [3:0] resp_id;
    data.push_back(value);
    strb.push_back(8'hFF);
    axi_burst(addr, 3'd3, Incr, 4'h0, data, strb, 0, resp, resp_id);
  endtask

  // Entry layouts from the specification, with noise in the ignored bits
  function automatic logic [63:0] node_word(input bit valid, input int tree_sel, input int pos,
                                            input int feature, input logic [31:0] threshold);
    logic [63:0] w;
    w = {$urandom, $urandom};
    w[31:0] = threshold;
    w[36:32] = 5'(feature);
    w[45:40] = 6'(pos);
    w[49:48] = 2'(tree_sel);
    w[63] = valid;
    return w;
  endfunction

  typedef struct {
    bit          valid;
    int          tree_sel;
    int          pos;
    int          feature;
    logic [31:0] threshold;
  } node_ref_t;

  function automatic bit node_matches(input ud_node_t n, input node_ref_t r);
    if (n.valid !== r.valid) return 1'b0;
    if (!r.valid) return 1'b1;
    return n.tree_sel == 2'(r.tree_sel) && n.pos == 6'(r.pos) && n.feature == 5'(r.feature)
        && n.threshold == r.threshold;
  endfunction

  // Tests
  task automatic test_reset_first_cycle();
    logic [31:0] data;
    logic        err;
    begin_test("reset_first_cycle");
    apply_reset(4);
    reg_read('h0000, data, err);
    check(!err && data == IdValue, "ID read in the first cycle after reset");

    // Present an access phase during reset
    #1;
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = 16'h0004;
    pwrite  = 1'b0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    awvalid = 1'b1;
    @(negedge clk);
    check(!pready && !pslverr && !awready, "port accepted a transfer in reset");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    awvalid = 1'b0;
    @(posedge clk);
    #1;

    // Offer an AXI address in the first cycle after reset
    rst_n = 1'b1;
    reset_model();
    awvalid = 1'b1;
    awaddr = AxiAddrW'(LoadTree);
    awlen = 8'd0;
    awsize = 3'd3;
    awburst = Incr;
    awid = 4'h9;
    @(negedge clk);
    check(awready === 1'b1, "awready low in the first cycle after reset");
    @(posedge clk);
    #1;
    awvalid = 1'b0;
    wvalid  = 1'b1;
    wdata   = 64'h0000_0000_0305_0011;
    wstrb   = 8'hFF;
    wlast   = 1'b1;
    @(negedge clk);
    check(wready === 1'b1, "wready low after the address");
    @(posedge clk);
    #1;
    wvalid = 1'b0;
    wlast  = 1'b0;
    bready = 1'b1;
    @(negedge clk);
    check(bvalid && bresp == Okay && bid == 4'h9, "response of the first burst after reset");
    @(posedge clk);
    #1;
    bready = 1'b0;
    check(tree_log.size() == 1, "tree write of the first burst after reset");
    tree_log.delete();

    // Complete an APB write whose setup phase fell in reset
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'(AddrIrqMask);
    pwdata  = 32'h0000_00FF;
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();
    penable = 1'b1;
    @(negedge clk);
    check(pready === 1'b1 && pslverr === 1'b1,
          "access whose setup phase fell in reset not refused");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    expect_read(AddrIrqMask, 32'h0, "IRQ_MASK after the refused write");
    end_test();
  endtask

  task automatic sweep(input string name);
    logic    [31:0] data;
    logic    [31:0] mask;
    logic           err;
    access_e        access;
    int             errors_before;
    errors_before = test_errors;
    for (int unsigned a = 0; a < 'h10000; a += 4) begin
      access = reg_access(a, mask);
      reg_read(a, data, err);
      if (access == Unmapped) begin
        check(err === 1'b1, $sformatf(
              "%s: read of unmapped 0x%04x completed without pslverr", name, a));
      end else begin
        check(err === 1'b0, $sformatf("%s: read of 0x%04x got pslverr", name, a));
        if (access == WriteOnly) begin
          check(data === '0, $sformatf("%s: write-only 0x%04x read 0x%08x", name, a, data));
        end else begin
          check(data === expected_value(a), $sformatf(
                "%s: 0x%04x read 0x%08x, expected 0x%08x", name, a, data, expected_value(a)));
        end
      end
    end
    $display("[%0t]   %s sweep done, %0d errors", $time, name, test_errors - errors_before);
  endtask

  task automatic test_reset_values();
    begin_test("reset_values");
    apply_reset(3);
    sweep("reset");
    end_test();
  endtask

  task automatic check_outputs();
    logic [31:0] v;
    for (int y = 0; y < 16; y++) begin
      for (int f = 0; f < 32; f++) begin
        v = expected_value(FieldBase + 4 * (32 * y + f));
        check(
            fields[y][f].offset == v[7:0] && fields[y][f].width_m1 == v[9:8]
              && fields[y][f].is_signed == v[10] && fields[y][f].big_endian == v[11]
              && fields[y][f].valid == v[12],
            $sformatf("field %0d.%0d output", y, f));
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int i = 0; i < 32; i++) begin
        v = expected_value(WheelBase + 4 * (32 * b + i));
        check(32'(wheel[b][i].tenant) == 32'(v[2:0]) && wheel[b][i].valid == v[3], $sformatf(
              "wheel %0d.%0d output", b, i));
      end
    end
    for (int t = 0; t < NumTenants; t++) begin
      check(32'(tenant_cfg[t].enable) == (expected_value(tenant_reg(t, OffCtrl)) & 1),
            "enable output");
      v = expected_value(tenant_reg(t, OffRowRange));
      check(tenant_cfg[t].part.row_lo == v[4:0] && tenant_cfg[t].part.row_hi == v[12:8], $sformatf(
            "tenant %0d row range output", t));
      v = expected_value(tenant_reg(t, OffSlotRange));
      check(tenant_cfg[t].part.slot_lo == v[3:0] && tenant_cfg[t].part.slot_hi == v[11:8],
            $sformatf("tenant %0d slot range output", t));
      v = expected_value(tenant_reg(t, OffLeafRange));
      check(tenant_cfg[t].part.leaf_lo == v[8:0] && tenant_cfg[t].part.leaf_hi == v[24:16],
            $sformatf("tenant %0d leaf range output", t));
      check(32'(tenant_cfg[t].weight) == expected_value(tenant_reg(t, OffWeight)), "weight output");
      check(32'(tenant_cfg[t].out_weight) == expected_value(tenant_reg(t, OffOutWeight)),
            "out weight output");
      check(32'(tenant_cfg[t].bucket_rate) == expected_value(tenant_reg(t, OffBucketRate)),
            "bucket rate output");
      check(32'(tenant_cfg[t].bucket_depth) == expected_value(tenant_reg(t, OffBucketDepth)),
            "bucket depth output");
      for (int s = 0; s < 2; s++) begin
        check(32'(desc[t][s].type_mask) == expected_value(desc_reg(t, s, DescTypeMask)), $sformatf(
              "desc %0d.%0d type mask output", t, s));
        check(32'(desc[t][s].nout) == expected_value(desc_reg(t, s, DescNout)), "nout output");
        check(desc[t][s].feature_mask == expected_value(desc_reg(t, s, DescFeatureMask)),
              "feature mask output");
        check(32'(desc[t][s].fire_classes) == expected_value(desc_reg(t, s, DescFireClasses)),
              "fire classes output");
        check(32'(desc[t][s].fire_min_score) == expected_value(desc_reg(t, s, DescFireMinScore)),
              "fire score output");
        check(32'(desc[t][s].fire_min_margin) == expected_value(desc_reg(t, s, DescFireMinMargin)),
              "fire margin output");
        for (int b = 0; b < NumBanks; b++) begin
          v = expected_value(desc_reg(t, s, DescRows + 4 * b));
          check(desc[t][s].rows[b].first == v[4:0] && 32'(desc[t][s].rows[b].count) == 32'(v[13:8]),
                $sformatf("desc %0d.%0d rows %0d output", t, s, b));
          check(32'(desc[t][s].trees[b]) == expected_value(desc_reg(t, s, DescTrees + 4 * b)),
                $sformatf("desc %0d.%0d trees %0d output", t, s, b));
        end
        for (int c = 0; c < 8; c++) begin
          check(32'(desc[t][s].base[c]) == expected_value(desc_reg(t, s, DescBase + 4 * c)),
                $sformatf("desc %0d.%0d base %0d output", t, s, c));
        end
      end
    end
  endtask

  task automatic test_read_write();
    logic [31:0] mask;
    begin_test("read_write");
    apply_reset(3);

    // Write ones, then random values, into every read-write register
    for (int unsigned a = 0; a < 'h10000; a += 4) begin
      if (reg_access(a, mask) == ReadWrite) write_rw(a, 32'hFFFF_FFFF);
    end
    sweep("ones");
    for (int unsigned a = 0; a < 'h10000; a += 4) begin
      if (reg_access(a, mask) == ReadWrite) write_rw(a, $urandom);
    end
    sweep("random");
    check_outputs();
    end_test();
  endtask

  task automatic test_refused_writes();
    logic [31:0] mask;
    int unsigned unmapped[$];
    begin_test("refused_writes");

    // Unmapped addresses
    unmapped = '{
        'h0008,
        'h000C,
        'h0018,
        'h001C,
        'h0034,
        'h003C,
        'h0040,
        'h03FC,
        WheelBase + 4 * 32 * NumBanks,
        'h0FFC,
        FieldBase + 'h800,
        'h1FFC,
        tenant_reg(0, 'h00C),
        tenant_reg(0, 'h01C),
        tenant_reg(1, 'h030),
        tenant_reg(2, 'h048),
        tenant_reg(3, 'h0A4),
        tenant_reg(4, 'h0FC),
        desc_reg(5, 0, 'h18),
        desc_reg(6, 1, 'h1C),
        desc_reg(7, 1, 'h80),
        tenant_reg(0, 'h3FC),
        TenantBase + TenantStride * NumTenants,
        'h8000,
        'hFFFC
    };
    foreach (unmapped[i]) begin
      check(reg_access(unmapped[i], mask) == Unmapped, "unmapped list holds a mapped address");
      expect_write(unmapped[i], $urandom, 1'b1, "unmapped");
    end

    // Read-only registers
    expect_write('h0000, 32'h0, 1'b1, "ID");
    expect_write('h0004, 32'h0, 1'b1, "VERSION");
    expect_write(AddrIrqStatus, 32'hFF, 1'b1, "IRQ_STATUS");
    for (int k = 0; k < 5; k++) expect_write(AddrFrames + 4 * k, 32'h1234, 1'b1, "port counter");
    for (int t = 0; t < NumTenants; t++) begin
      expect_write(tenant_reg(t, OffStatus), 32'hFFFF_FFFF, 1'b1, "STATUS");
      expect_write(tenant_reg(t, OffFaultAddr), 32'hFFFF_FFFF, 1'b1, "FAULT_ADDR");
      for (int k = 0; k < 9; k++) begin
        expect_write(tenant_reg(t, OffCounters + 4 * k), 32'h55, 1'b1, "tenant counter");
      end
    end

    // Writes with a strobe low
    for (int i = 0; i < 40; i++) begin
      int unsigned a;
      logic [3:0] strb;
      logic [31:0] unused;
      logic err;
      do a = $urandom_range('hFFFF) & 'hFFFC; while (reg_access(a, mask) != ReadWrite);
      do strb = 4'($urandom); while (strb == 4'hF);
      apb(1'b1, a, $urandom, strb, unused, err);
      check(err === 1'b1, $sformatf("write with strobe %b at 0x%04x not refused", strb, a));
    end

    // Nothing above may have changed a register
    sweep("after refused writes");
    end_test();
  endtask

  task automatic test_byte_address();
    logic [31:0] data;
    logic        err;
    begin_test("byte_address");
    for (int i = 1; i < 4; i++) begin
      reg_read('h0000 + i, data, err);
      check(!err && data == IdValue, "ID read with low address bits set");
    end
    write_rw(tenant_reg(1, OffWeight) + 3, 32'h0000_00A5);
    shadow[tenant_reg(1, OffWeight)] = 32'hA5;
    expect_read(tenant_reg(1, OffWeight), 32'hA5, "WEIGHT by byte address");
    check(tenant_cfg[1].weight == 8'hA5, "weight output by byte address");
    end_test();
  endtask

  task automatic start_message();
    msg_start = 1'b1;
    @(posedge clk);
    #1;
    msg_start = 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      if (pending[t]) begin
        pending[t]     = 1'b0;
        model_valid[t] = 1'b1;
        active_slot[t] = !active_slot[t];
      end
    end
  endtask

  task automatic commit(input int t);
    expect_write(tenant_reg(t, OffCommit), 32'h1, 1'b0, "COMMIT");
    if (!pending[t]) pending[t] = 1'b1;
  endtask

  // Commit a shadow slot that the rules refuse
  task automatic commit_expect(input int t, input logic [2:0] result, input string name);
    expect_write(tenant_reg(t, OffCommit), 32'h1, 1'b0, "COMMIT");
    if (!pending[t]) begin
      commit_result[t] = result;
      if (result == '0) pending[t] = 1'b1;
    end
    expect_read(tenant_reg(t, OffStatus), status_value(t), name);
    expect_read(AddrIrqStatus, expected_value(AddrIrqStatus), {name, " IRQ_STATUS"});
  endtask

  // Write one descriptor from its fields
  task automatic write_desc(input int t, input int s, input logic [15:0] types,
                            input logic [31:0] features, input int first[NumBanks],
                            input int count[NumBanks], input logic [15:0] trees[NumBanks]);
    write_rw(desc_reg(t, s, DescTypeMask), 32'(types));
    write_rw(desc_reg(t, s, DescFeatureMask), features);
    for (int b = 0; b < NumBanks; b++) begin
      write_rw(desc_reg(t, s, DescRows + 4 * b), (32'(count[b]) << 8) | 32'(first[b]));
      write_rw(desc_reg(t, s, DescTrees + 4 * b), 32'(trees[b]));
    end
  endtask

  task automatic test_commit_checks();
    int          t;
    int          first[NumBanks];
    int          count[NumBanks];
    logic [15:0] trees[NumBanks];
    begin_test("commit_checks");
    apply_reset(3);
    t = (NumTenants > 3) ? 3 : NumTenants - 1;

    // Partition rows 4 to 11 and slots 2 to 9, type 5 with fields 0 to 9, type 6 with 0 to 4
    write_rw(tenant_reg(t, OffRowRange), 32'h0000_0B04);
    write_rw(tenant_reg(t, OffSlotRange), 32'h0000_0902);
    for (int f = 0; f < 10; f++) write_rw(FieldBase + 4 * (32 * 5 + f), 32'h1000 | 32'(f));
    for (int f = 0; f < 5; f++) write_rw(FieldBase + 4 * (32 * 6 + f), 32'h1000 | 32'(f));
    write_rw(AddrIrqMask, 32'(1 << t));

    // First model in rows 4 to 7 and slots 2 to 5
    foreach (first[b]) begin
      first[b] = 4;
      count[b] = 4;
      trees[b] = 16'h003C;
    end
    write_desc(t, 0, 16'h0020, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd0, "first model");
    start_message();

    // Second model in rows 8 to 11 and slots 6 to 9, broken one rule at a time
    foreach (first[b]) begin
      first[b] = 8;
      count[b] = 4;
      trees[b] = 16'h03C0;
    end
    first[NumBanks-1] = 3;
    count[NumBanks-1] = 1;
    write_desc(t, 1, 16'h0020, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd1, "rows below the partition");
    cycles(1);
    check(irq, "irq low after a rejected commit");
    first[NumBanks-1] = 10;
    count[NumBanks-1] = 3;
    write_desc(t, 1, 16'h0020, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd1, "rows above the partition");
    first[NumBanks-1] = 0;
    count[NumBanks-1] = 33;
    write_desc(t, 1, 16'h0020, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd1, "rows past the bank");
    first[NumBanks-1] = 31;
    count[NumBanks-1] = 0;
    trees[0] = 16'h07C0;
    write_desc(t, 1, 16'h0020, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd2, "slot above the partition");
    trees[0] = 16'h03C1;
    write_desc(t, 1, 16'h0060, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd2, "slot below the partition before a missing field");
    trees[0] = 16'h03C0;
    write_desc(t, 1, 16'h0060, 32'h0000_03FF, first, count, trees);
    commit_expect(t, 3'd4, "feature not valid in a subscribed type");
    first[0] = 7;
    count[0] = 2;
    write_desc(t, 1, 16'h0060, 32'h0000_001F, first, count, trees);
    commit_expect(t, 3'd5, "rows meet the active model");
    first[0] = 8;
    trees[NumBanks-1] = 16'h0204;
    write_desc(t, 1, 16'h0060, 32'h0000_001F, first, count, trees);
    commit_expect(t, 3'd5, "slot of the active model");
    trees[NumBanks-1] = 16'h0200;
    write_desc(t, 1, 16'h0060, 32'h0000_001F, first, count, trees);
    slot_busy[t] = 2'b11;
    cycles(1);
    commit_expect(t, 3'd6, "shadow slot in flight");
    slot_busy[t] = 2'b01;
    cycles(1);
    commit_expect(t, 3'd0, "valid second model");
    cycles(1);
    check(!irq, "irq high after an accepted commit");

    // A second commit while one is pending changes nothing
    commit_expect(t, 3'd0, "commit while pending");
    start_message();
    slot_busy[t] = 2'b00;
    cycles(1);
    expect_read(tenant_reg(t, OffStatus), status_value(t), "second model active");

    // The first model's slot may now take rows 4 to 7 again
    foreach (first[b]) begin
      first[b] = 4;
      count[b] = 4;
      trees[b] = 16'h003C;
    end
    write_desc(t, 0, 16'h0020, 32'h0000_000F, first, count, trees);
    commit_expect(t, 3'd0, "third model");
    sweep("commit checks");
    end_test();
  endtask

  task automatic test_commit();
    logic [31:0] unused;
    logic        err;
    int          t;
    begin_test("commit");
    apply_reset(3);
    t = NumTenants - 1;
    expect_read(tenant_reg(t, OffStatus), 32'h0000_001A, "STATUS after reset");
    check(!tenant_cfg[t].model_valid, "model valid after reset");
    expect_read(tenant_reg(t, OffCommit), 32'h0, "COMMIT read");

    // No effect without bit 0
    expect_write(tenant_reg(t, OffCommit), 32'hFFFF_FFFE, 1'b0, "COMMIT bit 0 clear");
    expect_read(tenant_reg(t, OffStatus), status_value(t), "STATUS after empty commit");

    // Commit slot 0, pending until a message starts
    commit(t);
    expect_read(tenant_reg(t, OffStatus), 32'h0000_001E, "STATUS with commit pending");
    cycles(5);
    check(tenant_cfg[t].model_valid && tenant_cfg[t].model_slot == 1'b0,
          "pending commit not shown to the message start");
    commit(t);
    expect_read(tenant_reg(t, OffStatus), 32'h0000_001E, "STATUS after a second commit");
    for (int o = 0; o < NumTenants - 1; o++) begin
      check(!tenant_cfg[o].model_valid, "commit leaked to another tenant");
    end
    start_message();
    expect_read(tenant_reg(t, OffStatus), 32'h0000_0019, "STATUS after the message start");
    check(tenant_cfg[t].model_valid && tenant_cfg[t].model_slot == 1'b0, "slot 0 active");

    // A message in the cycle of the commit write finishes on the old model
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = ApbAddrW'(tenant_reg(t, OffCommit));
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    penable   = 1'b1;
    msg_start = 1'b1;
    @(negedge clk);
    check(!pslverr, "COMMIT write refused");
    check(tenant_cfg[t].model_slot == 1'b0, "commit applied to a message in its own cycle");
    @(posedge clk);
    #1;
    psel       = 1'b0;
    penable    = 1'b0;
    msg_start  = 1'b0;
    pending[t] = 1'b1;
    expect_read(tenant_reg(t, OffStatus), 32'h0000_001D, "STATUS after the racing start");
    check(tenant_cfg[t].model_valid && tenant_cfg[t].model_slot == 1'b1,
          "pending slot 1 not shown");
    start_message();
    expect_read(tenant_reg(t, OffStatus), 32'h0000_001B, "STATUS with slot 1 active");

    // Drained bits follow the busy inputs
    slot_busy[t] = 2'b01;
    cycles(1);
    expect_read(tenant_reg(t, OffStatus), status_value(t), "STATUS with slot 0 busy");
    slot_busy[t] = 2'b10;
    cycles(1);
    expect_read(tenant_reg(t, OffStatus), status_value(t), "STATUS with slot 1 busy");
    slot_busy[t] = 2'b00;
    apb(1'b0, tenant_reg(t, OffStatus), '0, '0, unused, err);
    end_test();
  endtask

  task automatic test_descriptor_lock();
    int t;
    begin_test("descriptor_lock");
    apply_reset(3);
    t = 1;

    // Both slots are free before the first commit
    write_rw(desc_reg(t, 0, DescNout), 32'h2);
    write_rw(desc_reg(t, 1, DescNout), 32'h3);
    commit(t);
    expect_write(desc_reg(t, 0, DescNout), 32'h4, 1'b1, "slot 0 with commit pending");
    start_message();
    expect_write(desc_reg(t, 0, DescBase), 32'h4, 1'b1, "active slot 0");
    write_rw(desc_reg(t, 1, DescBase), 32'h77);
    slot_busy[t] = 2'b10;
    cycles(1);
    expect_write(desc_reg(t, 1, DescBase), 32'h78, 1'b1, "busy slot 1");
    slot_busy[t] = 2'b01;
    cycles(1);
    write_rw(desc_reg(t, 1, DescBase), 32'h79);
    commit(t);
    start_message();
    expect_write(desc_reg(t, 0, DescTypeMask), 32'h1, 1'b1, "slot 0 still busy");
    slot_busy[t] = 2'b00;
    cycles(1);
    write_rw(desc_reg(t, 0, DescTypeMask), 32'h1);
    expect_write(desc_reg(t, 1, DescTypeMask), 32'h1, 1'b1, "active slot 1");
    expect_read(desc_reg(t, 1, DescBase), 32'h79, "slot 1 base");
    expect_read(desc_reg(t, 0, DescNout), 32'h2, "slot 0 nout");
    end_test();
  endtask

  task automatic test_field_lock();
    int          t;
    logic [31:0] unused;
    logic        err;
    begin_test("field_lock");
    apply_reset(3);
    t = 0;

    // A type in the parser
    type_busy[3] = 1'b1;
    expect_write(FieldBase + 4 * (32 * 3 + 7), 32'h1ABC, 1'b1, "field of a busy type");
    write_rw(FieldBase + 4 * (32 * 4 + 7), 32'h1ABC);
    type_busy[3] = 1'b0;
    write_rw(FieldBase + 4 * (32 * 3 + 7), 32'h1123);

    // A type that becomes busy in the access phase
    fork
      apb(1'b1, FieldBase + 4 * (32 * 9 + 1), 32'h1555, 4'hF, unused, err);
      begin
        @(posedge clk);
        #1;
        type_busy[9] = 1'b1;
      end
    join
    check(err === 1'b1, "field write not refused when its type became busy in the access phase");
    type_busy[9] = 1'b0;

    // Types of a model in use
    write_rw(desc_reg(t, 0, DescTypeMask), 32'h0000_0020);
    write_rw(FieldBase + 4 * (32 * 5 + 0), 32'h1001);
    commit(t);
    expect_write(FieldBase + 4 * (32 * 5 + 1), 32'h1002, 1'b1, "field of a pending model");
    start_message();
    expect_write(FieldBase + 4 * (32 * 5 + 1), 32'h1002, 1'b1, "field of the active model");
    write_rw(FieldBase + 4 * (32 * 6 + 1), 32'h1003);
    write_rw(desc_reg(t, 1, DescTypeMask), 32'h0000_0040);
    write_rw(FieldBase + 4 * (32 * 6 + 2), 32'h1004);
    slot_busy[t] = 2'b10;
    cycles(1);
    expect_write(FieldBase + 4 * (32 * 6 + 3), 32'h1005, 1'b1, "field of a busy slot");
    slot_busy[t] = 2'b00;
    cycles(1);
    commit(t);
    start_message();
    write_rw(FieldBase + 4 * (32 * 5 + 2), 32'h1006);
    expect_write(FieldBase + 4 * (32 * 6 + 4), 32'h1007, 1'b1, "field of the new model");
    sweep("field lock");
    end_test();
  endtask

  task automatic pulse_fault(input int source, input int t, input int cause, input int addr);
    fault[source].valid  = 1'b1;
    fault[source].tenant = TenantW'(t);
    fault[source].cause  = ud_fault_cause_e'(cause);
    fault[source].addr   = 16'(addr);
  endtask

  task automatic clear_faults();
    for (int i = 0; i < NumFaultSources; i++) fault[i] = '0;
  endtask

  task automatic test_faults();
    begin_test("faults");
    apply_reset(3);

    // Two sources in one cycle, the lower index is taken
    pulse_fault(NumFaultSources - 1, 2, 3, 'h1234);
    pulse_fault(1, 2, 1, 'h0042);
    pulse_fault(0, 5, 4, 'hBEEF);
    @(posedge clk);
    #1;
    clear_faults();
    fault_latched[2] = 1'b1;
    fault_cause[2] = 3'd1;
    fault_addr[2] = 16'h0042;
    fault_latched[5] = 1'b1;
    fault_cause[5] = 3'd4;
    fault_addr[5] = 16'hBEEF;
    check(tenant_cfg[2].faulted && tenant_cfg[5].faulted && !tenant_cfg[0].faulted,
          "faulted outputs");

    // A later fault keeps the first one
    pulse_fault(2, 2, 2, 'h7777);
    @(posedge clk);
    #1;
    clear_faults();
    expect_read(tenant_reg(2, OffFault), 32'h8000_0001, "FAULT of tenant 2");
    expect_read(tenant_reg(2, OffFaultAddr), 32'h0000_0042, "FAULT_ADDR of tenant 2");
    expect_read(tenant_reg(5, OffFault), 32'h8000_0004, "FAULT of tenant 5");
    expect_read(AddrIrqStatus, 32'h0000_0024, "IRQ_STATUS");
    cycles(2);
    check(!irq, "irq raised while masked");

    // Mask and clear
    write_rw(AddrIrqMask, 32'h0000_0004);
    cycles(1);
    check(irq, "irq low with a masked-in fault");
    expect_write(tenant_reg(2, OffFault), 32'h7FFF_FFFF, 1'b0, "FAULT write without bit 31");
    expect_read(tenant_reg(2, OffFault), 32'h8000_0001, "FAULT kept");
    expect_write(tenant_reg(2, OffFault), 32'h8000_0000, 1'b0, "FAULT clear");
    fault_latched[2] = 1'b0;
    fault_cause[2] = '0;
    fault_addr[2] = '0;
    cycles(1);
    check(!irq, "irq high after the clear");
    check(!tenant_cfg[2].faulted && tenant_cfg[5].faulted, "faulted after the clear");
    expect_read(tenant_reg(2, OffFault), 32'h0, "FAULT after the clear");
    expect_read(AddrIrqStatus, 32'h0000_0020, "IRQ_STATUS after the clear");

    // A new fault is latched again and raises irq
    pulse_fault(NumBanks, 2, 2, 'h0100);
    @(posedge clk);
    #1;
    clear_faults();
    fault_latched[2] = 1'b1;
    fault_cause[2] = 3'd2;
    fault_addr[2] = 16'h0100;
    cycles(1);
    check(irq, "irq low after a new fault");
    write_rw(AddrIrqMask, 32'h0000_0000);
    cycles(1);
    check(!irq, "irq high with the mask clear");
    sweep("faults");
    end_test();
  endtask

  // One retirement at most, with a gap that is often zero and sometimes past 16 bits
  function automatic ud_egress_evt_t random_retirement();
    ud_egress_evt_t evt;
    int             kind;
    evt = '0;
    evt.cancel = 1'($urandom);
    kind = $urandom_range(4);
    evt.decision = (kind == 1);
    evt.drop_truncated = (kind == 2);
    evt.drop_fault = (kind == 3);
    evt.drop_void = (kind == 4);
    if (kind != 0) begin
      case ($urandom_range(
          3
      ))
        0: evt.drop_overflow = '0;
        1: evt.drop_overflow = 32'($urandom_range(20));
        2: evt.drop_overflow = 32'($urandom_range(32'h0001_0000, 32'h00ff_ffff));
        default: evt.drop_overflow = $urandom;
      endcase
    end
    return evt;
  endfunction

  task automatic test_counters();
    int unsigned port_count[5];
    int unsigned tenant_count[NumTenants][9];
    begin_test("counters");
    apply_reset(3);
    foreach (port_count[k]) port_count[k] = 0;
    foreach (tenant_count[t, k]) tenant_count[t][k] = 0;

    // Random event pulses
    for (int i = 0; i < 600; i++) begin
      port_evt = ud_port_evt_t'($bits(ud_port_evt_t)'($urandom));
      port_count[0] += 32'(port_evt.frame);
      port_count[1] += 32'(port_evt.bad_frame);
      port_count[2] += 32'(port_evt.malformed);
      port_count[3] += 32'(port_evt.message);
      port_count[4] += 32'(port_evt.truncated);
      for (int t = 0; t < NumTenants; t++) begin
        sched_evt[t] = ud_sched_evt_t'($bits(ud_sched_evt_t)'($urandom));
        sched_evt[t].row = $bits(sched_evt[t].row)'($urandom_range(NumBanks));
        sched_evt[t].compares = $bits(sched_evt[t].compares)'($urandom_range(NumBanks * NumLanes));
        egress_evt[t] = random_retirement();
        tenant_count[t][0] += 32'(sched_evt[t].subscribed);
        tenant_count[t][1] += 32'(egress_evt[t].decision);
        tenant_count[t][2] += 32'(egress_evt[t].cancel);
        tenant_count[t][3] += egress_evt[t].drop_overflow;
        tenant_count[t][4] += 32'(egress_evt[t].drop_truncated);
        tenant_count[t][5] += 32'(sched_evt[t].drop_fault) + 32'(egress_evt[t].drop_fault);
        tenant_count[t][6] += 32'(egress_evt[t].drop_void);
        tenant_count[t][7] += 32'(sched_evt[t].row);
        tenant_count[t][8] += 32'(sched_evt[t].compares);
      end
      @(posedge clk);
      #1;
    end
    port_evt = '0;
    for (int t = 0; t < NumTenants; t++) begin
      sched_evt[t]  = '0;
      egress_evt[t] = '0;
    end
    for (int k = 0; k < 5; k++) expect_read(AddrFrames + 4 * k, port_count[k], "port counter");
    for (int t = 0; t < NumTenants; t++) begin
      for (int k = 0; k < 9; k++) begin
        expect_read(tenant_reg(t, OffCounters + 4 * k), tenant_count[t][k], $sformatf(
                    "tenant %0d counter %0d", t, k));
      end
    end
    end_test();
  endtask

  task automatic test_random_access();
    logic        [31:0] mask;
    logic        [31:0] data;
    logic               err;
    access_e            access;
    int unsigned        a;
    begin_test("random_access");
    apply_reset(3);
    for (int i = 0; i < 3000; i++) begin
      if ($urandom_range(3) == 0) begin
        a = $urandom_range('hFFFF) & 'hFFFC;
      end else begin
        a = ($urandom_range(1) == 0) ? FieldBase + 4 * $urandom_range(511) :
            TenantBase + 4 * $urandom_range(TenantStride * NumTenants / 4 - 1);
      end
      access = reg_access(a, mask);
      if ($urandom_range(1) == 0) begin
        data = $urandom;
        if (access == WriteOnly) data[0] = 1'b0;
        reg_write(a, data, err);
        check(err === (access inside {Unmapped, ReadOnly}), $sformatf(
              "random write at 0x%04x: pslverr %0d", a, err));
        if (access == ReadWrite) shadow[a] = data & mask;
      end else begin
        reg_read(a, data, err);
        check(err === (access == Unmapped), $sformatf("random read at 0x%04x: pslverr %0d", a, err
              ));
        if (access != Unmapped && access != WriteOnly) begin
          check(data === expected_value(a), $sformatf(
                "random read at 0x%04x: 0x%08x, expected 0x%08x", a, data, expected_value(a)));
        end
      end
    end
    check_outputs();
    end_test();
  endtask

  task automatic test_load_rows();
    node_ref_t        staged   [NumLanes];
    logic      [63:0] data     [       $];
    logic      [ 7:0] strb     [       $];
    logic      [ 1:0] resp;
    logic      [ 3:0] resp_id;
    logic      [31:0] features;
    logic      [19:0] header;
    int               bank;
    int               row;
    begin_test("load_rows");
    apply_reset(3);
    row_log.delete();
    wait_beats  = 0;
    row_changed = 0;

    for (int round = 0; round < 12; round++) begin
      row_ready_pct = (round % 3 == 0) ? 100 : 15;

      // Stage lanes, all in one INCR burst or a few at random
      foreach (staged[l]) staged[l].valid = 1'b0;
      data.delete();
      strb.delete();
      if (round % 2 == 0) begin
        for (int l = 0; l < NumLanes; l++) begin
          staged[l].valid = ($urandom_range(3) != 0);
          staged[l].tree_sel = $urandom_range(3);
          staged[l].pos = $urandom_range(1, 63);
          staged[l].feature = $urandom_range(31);
          staged[l].threshold = $urandom;
          data.push_back(node_word(
                         staged[l].valid,
                         staged[l].tree_sel,
                         staged[l].pos,
                         staged[l].feature,
                         staged[l].threshold
                         ));
          strb.push_back(8'hFF);
        end
        axi_burst(LoadStage, 3'd3, Incr, 4'(round), data, strb, 30, resp, resp_id);
        check(resp == Okay && resp_id == 4'(round), "staging burst response");
      end else begin
        for (int k = 0; k < 5; k++) begin
          int l;
          l = $urandom_range(NumLanes - 1);
          staged[l].valid = 1'b1;
          staged[l].tree_sel = $urandom_range(3);
          staged[l].pos = $urandom_range(1, 63);
          staged[l].feature = $urandom_range(31);
          staged[l].threshold = $urandom;
          axi_write(LoadStage + 8 * l, node_word(
                    1'b1, staged[l].tree_sel, staged[l].pos, staged[l].feature, staged[l].threshold
                    ), resp);
          check(resp == Okay, "staging write response");
        end
      end

      // Commit the row
      bank = $urandom_range(NumBanks - 1);
      row = $urandom_range(31);
      header = 20'($urandom);
      features = '0;
      foreach (staged[l]) if (staged[l].valid) features[staged[l].feature] = 1'b1;
      axi_write(LoadRow + 8 * (32 * bank + row), {44'($urandom), header}, resp);
      check(resp == Okay, "row commit response");
      check(row_log.size() == 1, $sformatf("%0d row writes for one commit", row_log.size()));
      if (row_log.size() == 1) begin
        check(32'(row_log[0].bank) == bank && 32'(row_log[0].row) == row, "row write address");
        for (int k = 0; k < 4; k++) begin
          check(
              row_log[0].hdr[k].valid == header[5*k+4] && row_log[0].hdr[k].slot == header[5*k+:4],
              $sformatf("row header entry %0d", k));
        end
        check(row_log[0].feature_mask == features, "row feature mask");
        foreach (staged[l]) begin
          check(node_matches(row_log[0].nodes[l], staged[l]), $sformatf("row lane %0d", l));
        end
      end
      row_log.delete();

      // The commit left every lane invalid
      axi_write(LoadRow + 8 * (32 * bank + row), 64'h0, resp);
      check(row_log.size() == 1, "second row commit");
      if (row_log.size() == 1) begin
        foreach (staged[l]) check(!row_log[0].nodes[l].valid, "lane valid after a commit");
        check(row_log[0].feature_mask == '0, "feature mask after a commit");
      end
      row_log.delete();
    end
    row_ready_pct = 100;

    // A lane written twice keeps its last word
    axi_write(LoadStage + 8 * 5, node_word(1'b1, 1, 9, 17, 32'h1111), resp);
    axi_write(LoadStage + 8 * 5, node_word(1'b1, 2, 10, 3, 32'h2222), resp);
    axi_write(LoadStage + 8 * 6, node_word(1'b1, 0, 1, 30, 32'h3333), resp);
    axi_write(LoadStage + 8 * 6, node_word(1'b0, 0, 1, 29, 32'h3333), resp);
    axi_write(LoadRow + 8 * (32 * (NumBanks - 1) + 31), 64'hF_FFFF, resp);
    check(row_log.size() == 1, "row commit after rewrites");
    if (row_log.size() == 1) begin
      check(row_log[0].feature_mask == 32'h0000_0008, "feature mask after rewrites");
      check(
          row_log[0].nodes[5].valid && row_log[0].nodes[5].feature == 5'd3
            && row_log[0].nodes[5].threshold == 32'h2222,
          "rewritten lane");
      check(!row_log[0].nodes[6].valid, "lane rewritten invalid");
    end
    row_log.delete();
    check(wait_beats == 0, $sformatf("%0d beats taken while a table write waited", wait_beats));
    check(row_changed == 0, "row write changed while waiting");
    end_test();
  endtask

  task automatic test_load_tree_leaf();
    logic [63:0] data    [$];
    logic [ 7:0] strb    [$];
    logic [63:0] words   [$];
    logic [ 1:0] resp;
    logic [ 3:0] resp_id;
    int          bank;
    int          slot;
    int          sub;
    int          word;
    begin_test("load_tree_leaf");
    apply_reset(3);
    tree_log.delete();
    leaf_log.delete();
    wait_beats = 0;
    leaf_changed = 0;

    // Tree entries of one bank in an INCR burst
    bank = NumBanks - 1;
    data.delete();
    strb.delete();
    for (int s = 0; s < 16; s++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hFF);
    end
    words = data;
    axi_burst(LoadTree + 8 * 16 * bank, 3'd3, Incr, 4'hA, data, strb, 0, resp, resp_id);
    check(resp == Okay && resp_id == 4'hA, "tree burst response");
    check(tree_log.size() == 16, $sformatf("%0d tree writes for 16 beats", tree_log.size()));
    foreach (tree_log[i]) begin
      check(32'(tree_log[i].bank) == bank && 32'(tree_log[i].slot) == i, "tree write address");
      check(
          tree_log[i].tree.leaf_base == words[i][8:0] && tree_log[i].tree.cls == words[i][18:16]
            && tree_log[i].tree.depth == words[i][26:24],
          $sformatf("tree entry %0d", i));
    end
    tree_log.delete();

    // Single tree entries at random places
    for (int i = 0; i < 10; i++) begin
      logic [63:0] w;
      bank = $urandom_range(NumBanks - 1);
      slot = $urandom_range(15);
      w = {$urandom, $urandom};
      axi_write(LoadTree + 8 * (16 * bank + slot), w, resp);
      check(resp == Okay && tree_log.size() == 1, "single tree write");
      if (tree_log.size() == 1) begin
        check(
            32'(tree_log[0].bank) == bank && 32'(tree_log[0].slot) == slot
              && tree_log[0].tree.leaf_base == w[8:0] && tree_log[0].tree.cls == w[18:16]
              && tree_log[0].tree.depth == w[26:24],
            "single tree entry");
      end
      tree_log.delete();
    end

    // Leaf words with a slow memory
    leaf_ready_pct = 20;
    for (int i = 0; i < 20; i++) begin
      logic [63:0] w;
      bank = $urandom_range(NumBanks - 1);
      sub  = $urandom_range(1);
      word = $urandom_range(511);
      w    = {$urandom, $urandom};
      axi_write(LoadLeaf + 8 * (512 * (2 * bank + sub) + word), w, resp);
      check(resp == Okay && leaf_log.size() == 1, "single leaf write");
      if (leaf_log.size() == 1) begin
        check(
            32'(leaf_log[0].bank) == bank && 32'(leaf_log[0].sub) == sub
              && 32'(leaf_log[0].addr) == word && leaf_log[0].value == w[15:0],
            "leaf entry");
      end
      leaf_log.delete();
    end

    // A FIXED burst writes one address in beat order
    data.delete();
    strb.delete();
    for (int i = 0; i < 6; i++) begin
      data.push_back(64'(16'h1000 + i));
      strb.push_back(8'hFF);
    end
    axi_burst(LoadLeaf + 8 * (512 * 1 + 77), 3'd3, Fixed, 4'h3, data, strb, 20, resp, resp_id);
    check(resp == Okay && resp_id == 4'h3, "fixed burst response");
    check(leaf_log.size() == 6, "fixed burst leaf writes");
    foreach (leaf_log[i]) begin
      check(
          leaf_log[i].bank == '0 && leaf_log[i].sub == 1'b1 && leaf_log[i].addr == 9'd77
            && leaf_log[i].value == 16'(16'h1000 + i),
          $sformatf("fixed burst beat %0d", i));
    end
    leaf_log.delete();

    // An INCR burst within one sub-bank
    data.delete();
    strb.delete();
    for (int i = 0; i < 4; i++) begin
      data.push_back(64'(16'h2000 + i));
      strb.push_back(8'hFF);
    end
    bank = (NumBanks > 1) ? 1 : 0;
    axi_burst(LoadLeaf + 8 * (512 * (2 * bank + 1) + 100), 3'd3, Incr, 4'h4, data, strb, 20, resp,
              resp_id);
    check(resp == Okay && leaf_log.size() == 4, "incr leaf burst");
    foreach (leaf_log[i]) begin
      check(
          32'(leaf_log[i].bank) == bank && leaf_log[i].sub == 1'b1
            && 32'(leaf_log[i].addr) == 100 + i && leaf_log[i].value == 16'(16'h2000 + i),
          $sformatf("incr leaf beat %0d", i));
    end
    leaf_log.delete();
    leaf_ready_pct = 100;
    check(wait_beats == 0, $sformatf("%0d beats taken while a table write waited", wait_beats));
    check(leaf_changed == 0, "leaf write changed while waiting");
    end_test();
  endtask

  task automatic test_load_refused();
    logic        [63:0] data    [$];
    logic        [ 7:0] strb    [$];
    logic        [ 1:0] resp;
    logic        [ 3:0] resp_id;
    int unsigned        bad     [$];
    begin_test("load_refused");
    apply_reset(3);
    row_log.delete();
    tree_log.delete();
    leaf_log.delete();

    // Addresses outside the map
    bad = '{
        LoadStage + 8 * 32,
        LoadStage + 4,
        'h01000,
        'h07FF8,
        LoadRow + 8 * 32 * NumBanks,
        LoadRow + 8 * 32 * NumBanks + 8,
        'h0C000,
        LoadTree + 8 * 16 * NumBanks,
        'h1FFF8,
        LoadTree + 2,
        LoadLeaf + 8 * 512 * 2 * NumBanks,
        LoadLeaf + 1,
        'h40000,
        'h80000,
        'hFFFF8
    };
    foreach (bad[i]) begin
      axi_write(bad[i], 64'h8000_0000_0000_0000, resp);
      check(resp == SlvErr, $sformatf("write to 0x%05x answered 0x%0x", bad[i], resp));
    end

    // Wrong size, WRAP burst and a low strobe
    data = '{node_word(1'b1, 1, 2, 3, 32'h4), node_word(1'b1, 1, 2, 3, 32'h4)};
    strb = '{8'hFF, 8'hFF};
    axi_burst(LoadStage, 3'd2, Incr, 4'h1, data, strb, 0, resp, resp_id);
    check(resp == SlvErr && resp_id == 4'h1, "awsize 2 accepted");
    axi_burst(LoadStage, 3'd3, Wrap, 4'h2, data, strb, 0, resp, resp_id);
    check(resp == SlvErr && resp_id == 4'h2, "WRAP burst accepted");
    axi_burst(LoadStage, 3'd3, 2'b11, 4'h5, data, strb, 0, resp, resp_id);
    check(resp == SlvErr, "reserved burst type accepted");
    data = '{64'h1, 64'h2, 64'h3};
    strb = '{8'hFF, 8'h7F, 8'hFF};
    axi_burst(LoadLeaf + 8 * 40, 3'd3, Incr, 4'h6, data, strb, 0, resp, resp_id);
    check(resp == SlvErr && resp_id == 4'h6, "burst with a low strobe accepted");
    check(leaf_log.size() == 2, $sformatf("%0d leaf writes around a refused beat", leaf_log.size()
          ));
    if (leaf_log.size() == 2) begin
      check(leaf_log[0].addr == 9'd40 && leaf_log[0].value == 16'h1, "beat before the refused one");
      check(leaf_log[1].addr == 9'd42 && leaf_log[1].value == 16'h3, "beat after the refused one");
    end
    leaf_log.delete();

    // Nothing refused reached a table or the staging lanes
    check(tree_log.size() == 0 && row_log.size() == 0, "refused beat reached a table");
    axi_write(LoadRow, 64'h0, resp);
    check(resp == Okay && row_log.size() == 1, "row commit after refusals");
    if (row_log.size() == 1) begin
      for (int l = 0; l < NumLanes; l++) check(!row_log[0].nodes[l].valid, "refused beat staged");
    end
    row_log.delete();
    end_test();
  endtask

  task automatic test_load_reset();
    logic [1:0] resp;
    begin_test("load_reset");
    apply_reset(3);
    row_log.delete();

    // Stage a lane, then reset in the middle of a burst with a row write waiting
    axi_write(LoadStage + 8 * 4, node_word(1'b1, 0, 1, 7, 32'h99), resp);
    row_ready_pct = 0;
    awvalid = 1'b1;
    awaddr = AxiAddrW'(LoadRow);
    awlen = 8'd3;
    awsize = 3'd3;
    awburst = Incr;
    awid = 4'h7;
    @(posedge clk);
    #1;
    awvalid = 1'b0;
    wvalid  = 1'b1;
    wdata   = 64'h1F;
    wstrb   = 8'hFF;
    wlast   = 1'b0;
    @(posedge clk);
    #1;
    cycles(3);
    check(row_wr.valid && !wready, "row write not waiting");
    apply_reset(4);
    row_ready_pct = 100;
    row_log.delete();

    // The staging lanes are invalid after reset
    axi_write(LoadRow + 8 * 3, 64'h0, resp);
    check(resp == Okay && row_log.size() == 1, "row commit after reset");
    if (row_log.size() == 1) begin
      for (int l = 0; l < NumLanes; l++)
      check(!row_log[0].nodes[l].valid, "lane valid after reset");
    end
    row_log.delete();
    end_test();
  endtask

  // Run
  initial begin
    process::self().srandom(Seed);
    idle_inputs();

    // Give the asynchronous reset an edge, so it acts before the first clock
    #1;
    rst_n = 1'b0;
    $display("[%0t] tb_ud_regs: %0d tenants, %0d banks", $time, NumTenants, NumBanks);
    test_reset_first_cycle();
    test_reset_values();
    test_read_write();
    test_refused_writes();
    test_byte_address();
    test_random_access();
    test_commit();
    test_descriptor_lock();
    test_commit_checks();
    test_field_lock();
    test_faults();
    test_counters();
    test_load_rows();
    test_load_tree_leaf();
    test_load_refused();
    test_load_reset();
    finish_tests();
  end

  initial watchdog("tb_ud_regs", 3_000_000);

endmodule
