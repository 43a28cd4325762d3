  // Reset sweep tests, included in the test class

  localparam int SweepLead = 40;
  localparam int SweepWatched = 64;
  localparam int SweepHeldMask = 32'h0000_003C;

  int sweep_tenant = 5;
  int sweep_lengths[3] = '{1, 2, 5};
  ud_field_table sweep_table;
  ud_model sweep_model;
  ud_tree sweep_leaf_tree;
  longint unsigned sweep_leaf_addr;
  int sweep_types[$];
  int sweep_other;
  int sweep_shortest;
  int sweep_aw_idle;
  int sweep_w_idle;
  int sweep_resync[2];
  int sweep_records_after;
  int sweep_held;
  int sweep_sent;

  // Present the single-beat leaf write on AW and W
  function void sweep_offer(bit [AxiIdW-1:0] id, longint unsigned data);
    env.vif.load_awvalid <= 1'b1;
    env.vif.load_awaddr  <= AxiAddrW'(sweep_leaf_addr);
    env.vif.load_awlen   <= 8'd0;
    env.vif.load_awsize  <= 3'd3;
    env.vif.load_awburst <= 2'b01;
    env.vif.load_awid    <= id;
    env.vif.load_wvalid  <= 1'b1;
    env.vif.load_wdata   <= data;
    env.vif.load_wstrb   <= 8'hFF;
    env.vif.load_wlast   <= 1'b1;
  endfunction

  // Write the leaf word, counting edges from the call to each handshake and cycles from W to B
  task sweep_write(bit [AxiIdW-1:0] id, longint unsigned data, output int aw_wait,
                   output int w_wait, output longint b_wait, output bit [1:0] resp);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    longint unsigned accepted = 0;
    int edges = 0;
    sweep_offer(id, data);
    env.vif.load_bready <= 1'b1;
    aw_wait = -1;
    w_wait = -1;
    b_wait = -1;
    resp = 2'b11;
    while (edges < ClaimTimeout) begin
      @(posedge env.vif.clk);
      edges++;
      if (aw_done && w_done && env.vif.load_bvalid === 1'b1) begin
        b_wait = longint'(env.vif.cycle - accepted);
        resp   = env.vif.load_bresp;
        if (env.vif.load_bid !== id)
          env.log.error($sformatf("axi: bid %0d, expected %0d", env.vif.load_bid, id));
        break;
      end else if (env.vif.load_bvalid === 1'b1) begin
        env.log.error("axi: leaf write answered before its beat was taken");
      end
      if (!aw_done && env.vif.load_awready === 1'b1) begin
        aw_done = 1'b1;
        aw_wait = edges;
        env.vif.load_awvalid <= 1'b0;
      end
      if (!w_done && env.vif.load_wready === 1'b1) begin
        w_done   = 1'b1;
        w_wait   = edges;
        accepted = env.vif.cycle;
        env.vif.load_wvalid <= 1'b0;
        env.vif.load_wlast  <= 1'b0;
      end
    end
    env.vif.load_awvalid <= 1'b0;
    env.vif.load_wvalid  <= 1'b0;
    env.vif.load_wlast   <= 1'b0;
    env.vif.load_bready  <= 1'b0;
    if (b_wait < 0)
      env.log.error($sformatf("axi: no response to the leaf write within %0d cycles", ClaimTimeout
                    ));
    env.host.axi_bursts++;
  endtask

  function bytes_t sweep_message(int length = 0);
    int msg_type = sweep_types[rng.range(0, 32'(sweep_types.size()-1))];
    if (length == 0) length = int'(rng.range(sweep_shortest, 96));
    return built_message(sweep_table, sweep_model, msg_type, length);
  endfunction

  static function void sweep_append(ref bytes_t payload, input bytes_t message);
    foreach (message[i]) payload.push_back(message[i]);
  endfunction

  // Whether the watched record was presented, from the records seen since the given one
  function bit sweep_seen(int first, int seq, output longint unsigned first_cycle);
    for (int i = first; i < env.board.history[sweep_tenant].size(); i++) begin
      ud_tb_rec rec = env.board.history[sweep_tenant][i];
      if (!rec.tuser[3] && rec.tdata[63:40] == 24'(seq)) begin
        first_cycle = rec.first_cycle;
        return 1'b1;
      end
    end
    if (env.sink.holding && env.sink.held.tdest == DecDestW'(sweep_tenant) &&
        env.sink.held.tdata[63:40] == 24'(seq)) begin
      first_cycle = env.sink.held.first_cycle;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Send an unsubscribed message, the watched one and a random tail, then one more frame. Return
  // the watched message's sequence number and the cycle in which its last beat is taken.
  task sweep_traffic(bit bad, output ud_tb_frame frames[$], output int seq,
                     output longint unsigned last_cycle);
    bytes_t payload;
    int length = (sweep_shortest > SweepWatched) ? sweep_shortest : SweepWatched;
    int last_beat = (SweepLead + length - 1) / FeedBytes;

    env.log.check(!env.reference.out_of_frame,
                  "testbench: the watched frame would be discarded after reset");
    seq = int'(env.reference.seq) + 1;
    sweep_append(payload, env.make_message(SweepLead, sweep_other));
    sweep_append(payload, sweep_message(length));
    repeat (rng.range(0, 3)) sweep_append(payload, sweep_message());
    frames.push_back(env.send_frame(payload, bad));
    payload.delete();
    repeat (rng.range(2, 4)) sweep_append(payload, sweep_message());
    frames.push_back(env.send_frame(payload));

    while (frames[0].beat_cycle.size() <= last_beat) @(posedge env.vif.clk);
    last_cycle = frames[0].beat_cycle[last_beat];
  endtask

  // Cycles from the watched message's last beat to its record, without a reset
  task sweep_calibrate(output longint latency);
    ud_tb_frame frames[$];
    int seq;
    int first = env.board.history[sweep_tenant].size();
    longint unsigned last_cycle;
    longint unsigned first_cycle;
    int waited = 0;
    bit found;

    sweep_traffic(1'b0, frames, seq, last_cycle);
    found = sweep_seen(first, seq, first_cycle);
    while (!found && waited < 2000) begin
      @(posedge env.vif.clk);
      waited++;
      found = sweep_seen(first, seq, first_cycle);
    end
    latency = found ? longint'(first_cycle - last_cycle) : -1;
    env.log.check(latency >= 0, "testbench: the watched record did not arrive");
    env.drain();
    env.check_counters('{sweep_tenant});
  endtask

  // Set up the tenant without wheel slots and load its model. Descriptor words that are zero are
  // not written, because reset clears the descriptor.
  task sweep_reload(bit skip_leaf);
    int t = sweep_tenant;
    longint unsigned axi_addr[$];
    longint unsigned axi_data[$];
    longint unsigned kept_addr[$];
    longint unsigned kept_data[$];
    int unsigned apb_addr[$];
    int unsigned apb_data[$];
    string problem;

    env.setup_tenant(t, 0, NumRows - 1, 0, NumSlots - 1, 0, LeafWords - 1, 0, -1);
    env.write_field_table(sweep_table);
    env.enable_tenant(t, 1'b1);
    sweep_model.slot = env.reference.shadow_slot(t);
    problem = sweep_model.check(sweep_table, 0, NumRows - 1, 0, NumSlots - 1, 0, LeafWords - 1);
    env.log.check(problem == "", $sformatf("test model breaks a placement rule: %s", problem));

    // Load the tables, all but the leaf word written in the first cycle after a reset
    sweep_model.axi_writes(axi_addr, axi_data);
    foreach (axi_addr[i]) begin
      if (skip_leaf && axi_addr[i] == sweep_leaf_addr) continue;
      kept_addr.push_back(axi_addr[i]);
      kept_data.push_back(axi_data[i]);
    end
    env.log.check(kept_addr.size() + 32'(skip_leaf) == axi_addr.size(),
                  "testbench: the first-cycle leaf word is not in the model exactly once");
    env.host.load_tables(kept_addr, kept_data);

    // Write the descriptor and commit
    sweep_model.apb_writes(apb_addr, apb_data);
    foreach (apb_addr[i]) if (apb_data[i] != 0) env.host.write(apb_addr[i], apb_data[i]);
    env.reference.write_desc(t, sweep_model);
    env.commit(t);
  endtask

  // Counters and controls that reset clears
  task sweep_expect_cleared();
    int t = sweep_tenant;
    int unsigned data;
    env.expect_reg(RegFrames, 0, "FRAMES after reset");
    env.expect_reg(RegBadFrames, 0, "BAD_FRAMES after reset");
    env.expect_reg(RegMessages, 0, "MESSAGES after reset");
    env.expect_reg(RegTruncated, 0, "TRUNCATED after reset");
    env.expect_reg(RegMalformed, 0, "MALFORMED after reset");
    env.expect_reg(RegIrqStatus, 0, "IRQ_STATUS after reset");
    env.expect_reg(env.tenant_reg(t, TenCtrl), 0, "CTRL after reset");
    env.read_reg(env.tenant_reg(t, TenStatus), data);
    env.log.check(data[2:0] == 3'b010 && data[10:8] == 0, $sformatf(
                  "STATUS after reset 0x%08h, expected model valid 0, active slot 1", data));
    env.expect_reg(env.tenant_reg(t, TenDropOverflow), 0, "DROP_OVERFLOW after reset");
    env.expect_reg(env.tenant_reg(t, TenDropTruncated), 0, "DROP_TRUNCATED after reset");
    env.expect_reg(env.tenant_reg(t, TenDropFault), 0, "DROP_FAULT after reset");
    env.expect_reg(env.tenant_reg(t, TenDropVoid), 0, "DROP_VOID after reset");
    env.expect_reg(env.tenant_reg(t, TenSubscribed), 0, "SUBSCRIBED after reset");
    env.expect_reg(env.tenant_reg(t, TenDecisions), 0, "DECISIONS after reset");
    env.expect_reg(env.tenant_reg(t, TenCancels), 0, "CANCELS after reset");
  endtask

  // Reset offset cycles after the watched message's last beat for length edges, then access the
  // APB and load ports in the first cycle after it, reload and check the traffic that follows
  task sweep_step(int offset, int length, bit stall, bit last);
    int t = sweep_tenant;
    ud_tb_frame frames[$];
    int seq;
    int first = env.board.history[t].size();
    longint unsigned last_cycle;
    longint unsigned first_cycle;
    longint unsigned release_cycle;
    longint unsigned records_at_reset;
    bit bad = !last && rng.chance(30);
    bit write_first = rng.chance(50);
    bit [7:0] mask = 8'(rng.range(1, 255));
    bit [AxiIdW-1:0] id = AxiIdW'(rng.next());
    shortint value;
    bit presented;
    bit held;
    bit slverr;
    bit resync;
    int unsigned rdata = 0;
    int aw_wait;
    int w_wait;
    longint b_wait;
    bit [1:0] resp;

    if (stall) env.sink.ready_pct = 0;
    sweep_traffic(bad, frames, seq, last_cycle);

    // Assert reset at a random point of the cycle after edge last_cycle + offset
    while (env.vif.cycle < last_cycle + 64'(offset)) @(posedge env.vif.clk);
    #(rng.range(100, ClockPeriodPs - 100));
    while (env.sink.received.size() != 0) env.board.observe(env.sink.received.pop_front());
    presented = sweep_seen(first, seq, first_cycle);
    held = env.vif.dec_tvalid === 1'b1;
    env.vif.rst_n = 1'b0;
    env.feed.flush();
    env.forget_state();
    records_at_reset = env.sink.records;

    // Check that the sweep places the record where it should
    if (offset == 0)
      env.log.check(!presented, "testbench: the watched record came before its last beat");
    if (last && !stall)
      env.log.check(presented, "testbench: the sweep ends before the watched record is presented");
    if (last && stall)
      env.log.check(presented && held,
                    "testbench: the watched record is not held on dec_tvalid at the last offset");
    if (presented && held) sweep_held++;
    else if (presented) sweep_sent++;

    // Offer the leaf write and, when reset spans two edges or more, an APB write to IRQ_MASK
    do value = shortint'(rng.irange(-30000, 30000)); while (value == sweep_leaf_tree.leaf[0]);
    sweep_leaf_tree.set_leaf(1, value);
    sweep_offer(id, 64'(16'(value)));
    if (length > 1) begin
      env.vif.apb_psel    <= 1'b1;
      env.vif.apb_penable <= 1'b0;
      env.vif.apb_pwrite  <= 1'b1;
      env.vif.apb_paddr   <= ApbAddrW'(RegIrqMask);
      env.vif.apb_pwdata  <= SweepHeldMask;
      env.vif.apb_pstrb   <= 4'hF;
    end
    repeat (length - 1) begin
      @(posedge env.vif.clk);
      env.vif.apb_penable <= 1'b1;
    end

    // Release, with an APB setup phase and the leaf write in the first cycle
    fork
      env.release_reset();
      begin
        if (write_first) env.host.apb_write(RegIrqMask, 32'(mask), slverr);
        else env.host.apb_read(RegIrqMask, rdata, slverr);
      end
      begin
        @(posedge env.vif.clk);
        release_cycle = env.vif.cycle;
        sweep_write(id, 64'(16'(value)), aw_wait, w_wait, b_wait, resp);
      end
    join

    // Check the accesses of the first cycle
    env.log.check(
        !slverr, $sformatf(
        "APB %s of IRQ_MASK in the first cycle after reset refused", write_first ? "write" : "read"
        ));
    if (!write_first) env.log.check_equal(rdata, 0, "IRQ_MASK read in the first cycle after reset");
    env.log.check(aw_wait == sweep_aw_idle && w_wait == sweep_w_idle, $sformatf(
                  "leaf write in the first cycle after reset: awready after %0d edges, wready after %0d, on an idle port %0d and %0d",
                  aw_wait,
                  w_wait,
                  sweep_aw_idle,
                  sweep_w_idle
                  ));
    env.log.check(resp == 2'b00, $sformatf(
                  "leaf write in the first cycle after reset answered %0d", resp));
    env.log.check(
        b_wait >= 2 && b_wait <= 318, $sformatf(
        "leaf write in the first cycle after reset answered %0d cycles after its beat", b_wait));

    // Nothing from before the reset may count
    sweep_expect_cleared();
    env.expect_reg(RegIrqMask, write_first ? 32'(mask) : 0, "IRQ_MASK after reset");

    // Find where the parser restarts
    env.feed.wait_idle();
    resync = 1'b0;
    foreach (frames[i])
      if (frames[i].sent && frames[i].beat_cycle[$] > release_cycle) resync = 1'b1;
    if (resync) env.note_sync_frame();
    sweep_resync[resync]++;

    // Reload everything but the leaf word written in the first cycle
    sweep_reload(1'b1);
    env.log.check(
        env.sink.records == records_at_reset, $sformatf(
        "%0d records after reset before any message was fed", env.sink.records - records_at_reset));

    // Traffic after the reset, its first frame discarded unless the cut frame ended after release
    env.sink.ready_pct = stall ? 70 : 100;
    repeat (2) begin
      bytes_t payload;
      repeat (rng.range(
          2, 4
      )) begin
        if (rng.chance(20))
          sweep_append(payload, env.make_message(int'(rng.range(8, 64)), sweep_other));
        else sweep_append(payload, sweep_message());
      end
      void'(env.send_frame(payload));
    end
    sweep_records_after += env.board.outstanding();
    env.drain();
    env.check_counters('{t});
    env.sink.ready_pct = 100;

    // Report the step
    begin
      string mode = stall ? "stalled" : "ready";
      string record = presented ? (held ? "held" : "out") : "in flight";
      string access = write_first ? "an APB write" : "an APB read";
      string restart = resync ? "the cut frame" : "the next frame";
      env.log.info($sformatf(
                   "offset %0d, reset of %0d edges, gateway %s: watched record %s at reset, %s in the first cycle, parser restarted after %s, %0d records after reset",
                   offset,
                   length,
                   mode,
                   record,
                   access,
                   restart,
                   env.sink.records - records_at_reset
                   ));
    end
  endtask

  task test_reset_sweep();
    ud_field_table full = new();
    longint latency[2];
    longint last_offset;
    longint b_wait;
    bit [1:0] resp;
    int steps = 0;
    int t = sweep_tenant;

    budget(150000);
    bring_up();

    // Random model with a depth-0 tree whose leaf word changes at every reset
    full.randomize_table(rng, 100);
    sweep_model = new();
    sweep_model.max_features = 6;
    sweep_model.generate_random(rng, full, t, 0, 8, 3, 0, NumRows - 1, 0, NumSlots - 1, 0,
                                LeafWords - 1, 1'b0);
    sweep_leaf_tree = sweep_model.add_tree(8 + 3, 0, 0);
    sweep_leaf_tree.set_leaf(1, shortint'(rng.irange(-30000, 30000)));
    env.log.check(sweep_model.layout(full, 0, NumRows - 1, 0, LeafWords - 1, rng) < 0,
                  "testbench: the sweep model does not fit its rows");
    sweep_leaf_addr = LoadLeaf + 64'(8 * (512 * (2 * sweep_leaf_tree.bank() +
                                                 sweep_leaf_tree.sub_bank()) +
                                          sweep_leaf_tree.leaf_base));

    // Keep only the fields the model reads, to shorten every reload
    sweep_table = new();
    sweep_shortest = 8;
    sweep_other = -1;
    for (int y = 0; y < NumTypes; y++) begin
      if (!sweep_model.type_mask[y]) begin
        if (sweep_other < 0) sweep_other = y;
        continue;
      end
      sweep_types.push_back(y);
      for (int f = 0; f < NumFields; f++)
      if (sweep_model.feature_mask[f]) sweep_table.entry[y][f] = full.entry[y][f];
      if (sweep_model.last_ref_byte(y, sweep_table) + 1 > sweep_shortest)
        sweep_shortest = sweep_model.last_ref_byte(y, sweep_table) + 1;
    end
    env.log.info($sformatf(
                 "sweep model: types 0x%04h, features 0x%08h, %0d trees, %0d rows, messages from %0d bytes",
                 sweep_model.type_mask,
                 sweep_model.feature_mask,
                 sweep_model.trees.size(),
                 sweep_model.row_total(),
                 sweep_shortest
                 ));

    // Time the leaf write on an idle port
    sweep_write(AxiIdW'(rng.next()), 64'(16'(sweep_leaf_tree.leaf[0])), sweep_aw_idle, sweep_w_idle,
                b_wait, resp);
    env.log.info($sformatf(
                 "idle port: awready after %0d edges, wready after %0d, B after %0d",
                 sweep_aw_idle,
                 sweep_w_idle,
                 b_wait
                 ));
    env.log.check(resp == 2'b00, $sformatf("leaf write on the idle port answered %0d", resp));

    sweep_reload(1'b0);

    // Measure the record's latency without a reset
    foreach (latency[i]) sweep_calibrate(latency[i]);
    last_offset = (latency[0] > latency[1] ? latency[0] : latency[1]) + 1;
    env.log.info($sformatf(
                 "watched record %0d and %0d cycles after its last beat, offsets 0 to %0d",
                 latency[0],
                 latency[1],
                 last_offset
                 ));

    // Sweep the offsets for every reset length, with the gateway ready and stalled
    for (int stall = 0; stall < 2; stall++) begin
      foreach (sweep_lengths[i]) begin
        for (int offset = 0; offset <= last_offset; offset++) begin
          sweep_step(offset, sweep_lengths[i], 1'(stall), offset == last_offset);
          steps++;
        end
        env.log.info($sformatf(
                     "%0d steps done, %0d edges in reset checked", steps, env.reset_edges));
      end
    end

    env.log.info($sformatf(
                 "%0d resets, %0d edges in reset, parser resynchronized %0d times by the cut frame and %0d by the next, %0d records after reset",
                 steps,
                 env.reset_edges,
                 sweep_resync[1],
                 sweep_resync[0],
                 sweep_records_after
                 ));
    env.log.info($sformatf(
                 "watched record held on dec_tvalid at %0d resets and already taken at %0d",
                 sweep_held,
                 sweep_sent
                 ));
    env.log.check(sweep_resync[0] > 0 && sweep_resync[1] > 0,
                  "testbench: the sweep misses a case of the parser restart");
    env.log.check(sweep_held > 0 && sweep_sent > 0,
                  "testbench: the sweep never resets with the watched record held or just taken");
    finish_traffic('{t});
  endtask
