// Test environment

class ud_tb_env;
  virtual ud_tb_if vif;
  ud_rng rng;
  ud_tb_log log;
  ud_tb_feed feed;
  ud_tb_sink sink;
  ud_tb_host host;
  ud_tb_scoreboard board;
  ud_ref reference;

  // Field table, partitions and enables as last written to the block
  bit [12:0] field_shadow[NumTypes][NumFields];
  int part_row_lo[NumTenants];
  int part_row_hi[NumTenants];
  int part_slot_lo[NumTenants];
  int part_slot_hi[NumTenants];
  int part_leaf_lo[NumTenants];
  int part_leaf_hi[NumTenants];
  bit enabled[NumTenants];

  int next_frame;
  longint unsigned reset_edges;

  localparam int unsigned RetireRegs[4] = '{
      TenDropOverflow,
      TenDropTruncated,
      TenDropFault,
      TenDropVoid
  };

  function new(virtual ud_tb_if vif, longint unsigned seed);
    ud_rng feed_rng = new(seed + 1);
    ud_rng sink_rng = new(seed + 2);
    ud_rng host_rng = new(seed + 3);
    this.vif  = vif;
    rng       = new(seed);
    log       = new(vif);
    feed      = new(vif, feed_rng);
    sink      = new(vif, sink_rng, log);
    host      = new(vif, host_rng, log);
    board     = new(log, feed);
    reference = new();
  endfunction

  // Drive every input to its idle value
  function void drive_idle();
    vif.feed_tvalid = 1'b0;
    vif.feed_tdata  = '0;
    vif.feed_tkeep  = '0;
    vif.feed_tlast  = 1'b0;
    vif.feed_tuser  = 1'b0;
    vif.dec_tready  = 1'b0;
    vif.apb_psel    = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite  = 1'b0;
    vif.apb_paddr   = '0;
    vif.apb_pwdata  = '0;
    vif.apb_pstrb   = '0;
    vif.apb_pprot   = '0;
    vif.load_awvalid = 1'b0;
    vif.load_awaddr  = '0;
    vif.load_awlen   = '0;
    vif.load_awsize  = '0;
    vif.load_awburst = '0;
    vif.load_awid    = '0;
    vif.load_wvalid  = 1'b0;
    vif.load_wdata   = '0;
    vif.load_wstrb   = '0;
    vif.load_wlast   = 1'b0;
    vif.load_bready  = 1'b0;
  endfunction

  function void forget_state();
    board.flush();
    reference.reset();
    foreach (field_shadow[y, f]) field_shadow[y][f] = '0;
    foreach (enabled[t]) begin
      enabled[t] = 1'b0;
      part_row_lo[t] = 0;
      part_row_hi[t] = 0;
      part_slot_lo[t] = 0;
      part_slot_hi[t] = 0;
      part_leaf_lo[t] = 0;
      part_leaf_hi[t] = 0;
    end
  endfunction

  // Assert reset between two edges and release it just after an edge
  task assert_reset();
    @(posedge vif.clk);
    #(rng.range(100, ClockPeriodPs - 100));
    vif.rst_n = 1'b0;
    forget_state();
    log.info("reset asserted");
  endtask

  task release_reset();
    @(posedge vif.clk);
    vif.rst_n <= 1'b1;
  endtask

  task reset_dut(int cycles);
    assert_reset();
    repeat (cycles) @(posedge vif.clk);
    release_reset();
    log.info("reset released");
  endtask

  // Name an output that differs from its reset value
  static function string reset_mismatch(string port, logic [63:0] value, logic [63:0] expected);
    if (value === expected) return "";
    return $sformatf(" %s 0x%0h (expected 0x%0h)", port, value, expected);
  endfunction

  // Check every output against its reset value at each edge in reset. The values are sampled
  // just before the edge, so an edge in the same time step as the fall of rst_n is skipped,
  // because the block was not yet in reset before it.
  task watch_reset();
    forever begin
      string wrong;
      @(vif.sampled);
      if (vif.sampled.rst_n !== 1'b0) continue;
      reset_edges++;
      wrong = {
        reset_mismatch("dec_tvalid", vif.sampled.dec_tvalid, 0),
        reset_mismatch("dec_tdata", vif.sampled.dec_tdata, 0),
        reset_mismatch("dec_tlast", vif.sampled.dec_tlast, 1),
        reset_mismatch("dec_tuser", vif.sampled.dec_tuser, 0),
        reset_mismatch("dec_tdest", vif.sampled.dec_tdest, 0),
        reset_mismatch("apb_pready", vif.sampled.apb_pready, 0),
        reset_mismatch("apb_prdata", vif.sampled.apb_prdata, 0),
        reset_mismatch("apb_pslverr", vif.sampled.apb_pslverr, 0),
        reset_mismatch("load_awready", vif.sampled.load_awready, 0),
        reset_mismatch("load_wready", vif.sampled.load_wready, 0),
        reset_mismatch("load_bvalid", vif.sampled.load_bvalid, 0),
        reset_mismatch("load_bresp", vif.sampled.load_bresp, 0),
        reset_mismatch("load_bid", vif.sampled.load_bid, 0),
        reset_mismatch("irq", vif.sampled.irq, 0)
      };
      log.check(wrong == "", {"outputs in reset:", wrong});
    end
  endtask

  task start();
    fork
      feed.run();
      sink.run();
      pump();
    join_none
  endtask

  task pump();
    forever begin
      @(posedge vif.clk);
      while (sink.received.size() != 0) board.observe(sink.received.pop_front());
    end
  endtask

  // Messages and frames

  function bytes_t make_message(int length, int msg_type);
    bytes_t message;
    for (int i = 0; i < length; i++) message.push_back(rng.next_byte());
    message[0] = byte'(length);
    message[1] = byte'(msg_type & 15);
    return message;
  endfunction

  static function void put_field(ref bytes_t message, input int offset, input int width,
                                 input bit big_endian, input int unsigned value);
    for (int i = 0; i < width; i++) begin
      int unsigned shift = 8 * (big_endian ? width - 1 - i : i);
      if (offset + i < message.size()) message[offset+i] = byte'(value >> shift);
    end
  endfunction

  function ud_tb_frame send_frame(bytes_t payload, bit bad = 1'b0);
    ud_tb_frame frame = new();
    ud_exp_rec recs[$];
    frame.id = next_frame++;
    frame.payload = payload;
    frame.bad = bad;
    reference.frame(payload, bad, recs);
    board.add(recs, frame.id, bad);
    feed.push(frame);
    return frame;
  endfunction

  // Frame with an illegal tkeep on one beat
  function ud_tb_frame send_frame_bad_keep(bytes_t payload, int beat, bit [FeedKeepW-1:0] keep,
                                           bit bad = 1'b0);
    ud_tb_frame frame = new();
    ud_exp_rec recs[$];
    bit [FeedW-1:0] beat_data[$];
    bit [FeedKeepW-1:0] beat_keep[$];
    frame.id = next_frame++;
    frame.payload = payload;
    frame.bad = bad;
    frame.keep_override[beat] = keep;

    // Give the reference the beats as driven
    for (int b = 0; b < frame.beats(); b++) begin
      bit [FeedW-1:0] data = '0;
      bit [FeedKeepW-1:0] valid = '0;
      for (int lane = 0; lane < FeedBytes; lane++) begin
        if (b * FeedBytes + lane < payload.size()) begin
          data[8*lane+:8] = payload[b*FeedBytes+lane];
          valid[lane] = 1'b1;
        end
      end
      beat_data.push_back(data);
      beat_keep.push_back(b == beat ? keep : valid);
    end
    reference.frame_beats(beat_data, beat_keep, bad, recs);
    board.add(recs, frame.id, bad);
    feed.push(frame);
    return frame;
  endfunction

  // First frame after reset, which the block discards
  function void send_sync_frame(int length = 0);
    ud_tb_frame frame = new();
    ud_exp_rec recs[$];
    if (length == 0) length = rng.range(1, 96);
    for (int i = 0; i < length; i++) frame.payload.push_back(rng.next_byte());
    frame.id  = next_frame++;
    frame.bad = 1'(rng.next());
    note_sync_frame();
    feed.push(frame);
  endfunction

  // Let the reference skip the frame in progress after reset
  function void note_sync_frame();
    bytes_t payload;
    ud_exp_rec recs[$];
    payload.push_back(8'd0);
    reference.frame(payload, 1'b0, recs);
    if (recs.size() != 0)
      log.error("reference expects records from the frame discarded after reset");
  endfunction

  // Pack messages back to back into payloads of at most max_payload bytes
  function void send_messages(bytes_t messages[$], int max_payload = MaxPayload);
    bytes_t payload;
    foreach (messages[i]) begin
      if (payload.size() + messages[i].size() > max_payload && payload.size() != 0) begin
        void'(send_frame(payload, 1'b0));
        payload.delete();
      end
      foreach (messages[i][j]) payload.push_back(messages[i][j]);
    end
    if (payload.size() != 0) void'(send_frame(payload, 1'b0));
  endfunction

  // Wait for the feed to empty and every expected record to arrive
  task drain(int quiet_limit = 4000);
    longint unsigned last_records;
    int quiet = 0;
    feed.wait_idle();
    last_records = sink.records;
    while (board.outstanding() != 0 && quiet < quiet_limit) begin
      @(posedge vif.clk);
      if (sink.records != last_records) begin
        last_records = sink.records;
        quiet = 0;
      end else begin
        quiet++;
      end
    end

    // Leave time for any record that should not come
    repeat (64) @(posedge vif.clk);
  endtask

  // Registers

  static function int unsigned tenant_reg(int tenant, int unsigned offset);
    return RegTenantBase + RegTenantStride * tenant + offset;
  endfunction

  task write_field(int msg_type, int field, bit [12:0] entry);
    host.write(RegFieldBase + 4 * (NumFields * msg_type + field), 32'(entry));
    reference.write_field(msg_type, field, entry);
    field_shadow[msg_type][field] = entry;
  endtask

  task write_field_table(ud_field_table table_);
    foreach (table_.entry[y, f]) begin
      if (table_.entry[y][f] != field_shadow[y][f]) write_field(y, f, table_.entry[y][f]);
    end
  endtask

  task write_wheel(int bank, int slot, int tenant, bit valid);
    host.write(RegWheelBase + 4 * (32 * bank + slot), {28'd0, valid, 3'(tenant)});
  endtask

  // Give a tenant its partition, weights and every wheel slot in the given range
  task setup_tenant(int tenant, int row_lo, int row_hi, int slot_lo, int slot_hi, int leaf_lo,
                    int leaf_hi, int wheel_lo = 0, int wheel_hi = 31, int weight = 8);
    // Let +WEIGHT override both weights for experiments
    void'($value$plusargs("WEIGHT=%d", weight));
    host.write(tenant_reg(tenant, TenRowRange), {19'd0, 5'(row_hi), 3'd0, 5'(row_lo)});
    host.write(tenant_reg(tenant, TenSlotRange), {20'd0, 4'(slot_hi), 4'd0, 4'(slot_lo)});
    host.write(tenant_reg(tenant, TenLeafRange), {7'd0, 9'(leaf_hi), 7'd0, 9'(leaf_lo)});
    host.write(tenant_reg(tenant, TenWeight), weight);
    host.write(tenant_reg(tenant, TenOutWeight), weight);
    host.write(tenant_reg(tenant, TenBucketRate), 0);
    host.write(tenant_reg(tenant, TenBucketDepth), 16);
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int slot = wheel_lo; slot <= wheel_hi; slot++) write_wheel(bank, slot, tenant, 1'b1);
    end
    reference.set_tenant(tenant, enabled[tenant], row_lo, row_hi, slot_lo, slot_hi, leaf_lo,
                         leaf_hi);
    part_row_lo[tenant]  = row_lo;
    part_row_hi[tenant]  = row_hi;
    part_slot_lo[tenant] = slot_lo;
    part_slot_hi[tenant] = slot_hi;
    part_leaf_lo[tenant] = leaf_lo;
    part_leaf_hi[tenant] = leaf_hi;
  endtask

  task enable_tenant(int tenant, bit enable);
    host.write(tenant_reg(tenant, TenCtrl), 32'(enable));
    reference.set_enable(tenant, enable);
    enabled[tenant] = enable;
  endtask

  // Load tables, then the shadow descriptor
  task load_model(ud_model model);
    longint unsigned axi_addr[$];
    longint unsigned axi_data[$];
    int unsigned apb_addr[$];
    int unsigned apb_data[$];
    model.axi_writes(axi_addr, axi_data);
    host.load_tables(axi_addr, axi_data);
    model.apb_writes(apb_addr, apb_data);
    foreach (apb_addr[i]) host.write(apb_addr[i], apb_data[i]);
    reference.write_desc(model.tenant, model);
    log.info($sformatf(
             "model loaded: tenant %0d slot %0d, %0d table writes, %0d registers",
             model.tenant,
             model.slot,
             axi_addr.size(),
             apb_addr.size()
             ));
  endtask

  // Commit and wait for the block to accept it
  task commit(int tenant, bit expect_accept = 1'b1);
    int unsigned status;
    int polls = 0;
    host.write(tenant_reg(tenant, TenCommit), 1);
    do begin
      host.read(tenant_reg(tenant, TenStatus), status);
      polls++;
    end while (!status[2] && status[10:8] == 0 && polls < 64);
    if (expect_accept) begin
      log.check(status[2] && status[10:8] == 0, $sformatf(
                "commit of tenant %0d not accepted, STATUS 0x%08h", tenant, status));
      reference.commit(tenant);
    end else begin
      log.check(status[10:8] != 0, $sformatf(
                "commit of tenant %0d accepted, expected a rejection, STATUS 0x%08h", tenant, status
                ));
    end
  endtask

  task read_reg(int unsigned addr, output int unsigned data);
    host.read(addr, data);
  endtask

  task expect_reg(int unsigned addr, int unsigned expected, string name);
    int unsigned data;
    host.read(addr, data);
    log.check_equal(data, expected, name);
  endtask

  // Wait until each tenant's records and counted drops add up to its subscribed count. Drops are
  // counted as they leave the head of the output queue, so they can trail the last record.
  task wait_retired(int tenants[$], int limit = 20000);
    longint unsigned start = vif.cycle;
    foreach (tenants[i]) begin
      int t = tenants[i];
      forever begin
        int unsigned value;
        int unsigned subscribed;
        longint unsigned retired;
        read_reg(tenant_reg(t, TenDecisions), value);
        retired = value;
        foreach (RetireRegs[k]) begin
          read_reg(tenant_reg(t, RetireRegs[k]), value);
          retired += value;
        end
        read_reg(tenant_reg(t, TenSubscribed), subscribed);
        if (retired >= subscribed) break;
        if (vif.cycle - start > limit) begin
          log.error($sformatf(
                    "tenant %0d: %0d of %0d subscribed messages retired after %0d cycles",
                    t,
                    retired,
                    subscribed,
                    limit
                    ));
          break;
        end
      end
    end
  endtask

  // Compare the counters with the records seen and the reference
  task check_counters(int tenants[$]);
    wait_retired(tenants);
    board.settle();
    expect_reg(RegFrames, reference.frames, "FRAMES");
    expect_reg(RegBadFrames, reference.bad_frames, "BAD_FRAMES");
    expect_reg(RegMessages, reference.messages, "MESSAGES");
    expect_reg(RegTruncated, reference.truncated, "TRUNCATED");
    expect_reg(RegMalformed, reference.malformed, "MALFORMED");
    foreach (tenants[i]) begin
      int t = tenants[i];
      int unsigned drop_truncated;
      int unsigned drop_void;
      expect_reg(tenant_reg(t, TenSubscribed), reference.subscribed[t], $sformatf(
                 "SUBSCRIBED[%0d]", t));
      expect_reg(tenant_reg(t, TenDecisions), 32'(board.decisions[t]), $sformatf("DECISIONS[%0d]", t
                 ));
      expect_reg(tenant_reg(t, TenCancels), 32'(board.cancels[t]), $sformatf("CANCELS[%0d]", t));
      expect_reg(tenant_reg(t, TenDropOverflow), 32'(board.dropped[t]), $sformatf(
                 "DROP_OVERFLOW[%0d]", t));
      expect_reg(tenant_reg(t, TenDropFault), 0, $sformatf("DROP_FAULT[%0d]", t));

      // Absent fields in a bad frame may count as either drop
      read_reg(tenant_reg(t, TenDropTruncated), drop_truncated);
      read_reg(tenant_reg(t, TenDropVoid), drop_void);
      log.info($sformatf(
               "tenant %0d: DROP_TRUNCATED %0d DROP_VOID %0d, reference truncated %0d, void %0d + %0d, voided here %0d",
               t,
               drop_truncated,
               drop_void,
               reference.drop_truncated[t],
               reference.void_records[t],
               reference.void_truncated[t],
               board.voided[t]
               ));
      log.check(
          drop_truncated >= reference.drop_truncated[t] &&
                drop_truncated <= reference.drop_truncated[t] + reference.void_truncated[t],
          $sformatf(
          "DROP_TRUNCATED[%0d] is %0d, expected %0d to %0d",
          t,
          drop_truncated,
          reference.drop_truncated[t],
          reference.drop_truncated[t] + reference.void_truncated[t]
          ));
      log.check_equal(drop_truncated + drop_void,
                      reference.drop_truncated[t] + reference.void_truncated[t] + board.voided[t],
                      $sformatf("DROP_TRUNCATED[%0d] + DROP_VOID[%0d]", t, t));
    end
  endtask

  // Close the test and return its verdict
  function bit finish(string name);
    board.final_check();
    log.check(reset_edges > 0, "testbench: no edge in reset was checked");
    log.info($sformatf("%s: %0d edges in reset, every output checked against its reset value", name,
                       reset_edges));
    log.info($sformatf(
             "%s: %0d records matched, %0d feed beats, %0d APB, %0d AXI bursts",
             name,
             sink.records,
             feed.beats_sent,
             host.apb_accesses,
             host.axi_bursts
             ));
    $display("%0d passed, %0d failed", log.checks - log.errors, log.errors);
    return log.errors == 0;
  endfunction
endclass
