  // Admission and output tests at full use

  // Unsubscribed type for timing the feed
  localparam int AdmissionSpareType = 15;

  // Output use
  bit valid_watch;
  bit valid_watcher;
  longint unsigned valid_cycles;
  longint unsigned valid_first;
  longint unsigned valid_last;

  task watch_valid();
    forever begin
      @(posedge env.vif.clk);
      if (valid_watch && env.vif.dec_tvalid === 1'b1) begin
        if (valid_cycles == 0) valid_first = env.vif.cycle;
        valid_last = env.vif.cycle;
        valid_cycles++;
      end
    end
  endtask

  // Build a planned frame
  function ud_tb_frame plan_frame(bytes_t payload, bit bad, int gap);
    ud_tb_frame frame = new();
    frame.payload = payload;
    frame.bad = bad;
    if (gap > 0) frame.gap_before[0] = gap;
    return frame;
  endfunction

  function void append_message(ref bytes_t payload, input bytes_t message);
    foreach (message[i]) payload.push_back(message[i]);
  endfunction

  // Pass both texts as strings, because a conditional between two literals pads the shorter
  static function string choose_text(bit flag, string chosen, string other);
    return flag ? chosen : other;
  endfunction

  // Run a plan from reset with its first beat in wheel slot 0. The whole wheel is written, and
  // only the tenants given a model are set up and enabled.
  task admission_run(string label, ud_field_table table_, ud_model models[NumTenants],
                     int part[NumTenants][6], int owner[NumBanks][32], int weight,
                     ud_tb_frame plan[$], output int listed[$]);
    ud_tb_frame probe;
    ud_tb_frame sent[$];
    longint unsigned pushed;
    longint unsigned lead;
    int slot;

    env.reset_dut(8);
    backlog_release = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);

    // Write the wheel, then each tenant
    for (int bank = 0; bank < NumBanks; bank++)
      for (int i = 0; i < 32; i++)
        if (owner[bank][i] >= 0) env.write_wheel(bank, i, owner[bank][i], 1'b1);
    listed.delete();
    foreach (models[t]) begin
      if (models[t] == null) continue;
      env.setup_tenant(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5], 0,
                       -1, weight);
      install(models[t], table_);
      env.enable_tenant(t, 1'b1);
      listed.push_back(t);
    end
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    env.log.info($sformatf("%s: %0d tenants enabled, %0d frames", label, listed.size(),
                           plan.size()));

    // Time the feed from a push to its first beat
    env.feed.wait_idle();
    @(negedge env.vif.clk);
    pushed = env.vif.cycle;
    probe = env.send_frame(env.make_message(8, AdmissionSpareType));
    env.feed.wait_idle();
    lead = probe.beat_cycle[0] - pushed;
    if (plan[0].gap_before.exists(0)) lead += longint'(plan[0].gap_before[0]);

    // Push every frame at once from the right cycle
    do @(negedge env.vif.clk); while (backlog_slot(env.vif.cycle + lead) != 0);
    valid_cycles = 0;
    valid_watch  = 1'b1;
    foreach (plan[i]) begin
      ud_tb_frame frame = env.send_frame(plan[i].payload, plan[i].bad);
      frame.gap_before = plan[i].gap_before;
      sent.push_back(frame);
    end
    while (sent[0].beat_cycle.size() == 0) @(posedge env.vif.clk);
    slot = backlog_slot(sent[0].beat_cycle[0]);
    env.log.check(slot == 0, $sformatf("testbench: %s: first beat in wheel slot %0d, expected 0",
                                       label, slot));

    // Wait for the traffic and its records
    foreach (sent[i]) begin
      while (!sent[i].sent) @(posedge env.vif.clk);
      if (i % 64 == 63 || i == sent.size() - 1)
        env.log.info($sformatf("%s: %0d of %0d frames sent", label, i + 1, sent.size()));
    end
    env.feed.wait_idle();
    env.drain(600);
    valid_watch = 1'b0;
  endtask

  // Throughput without reserved slots

  // Every tenant uses one full row per bank (a complete depth-5 tree and a depth-1 tree in its
  // two tree slots), or only depth-0 trees, inside its eighth of the rows, tree slots and leaf
  // words. No wheel entry is valid unless slot_blocks gives tenant t slots 4t to 4t + 3.
  task throughput_noslot(int count, bit leaf_only, bit slot_blocks);
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    ud_tb_frame plan[$];
    int features[$];
    int listed[$];
    int msg_type = 0;
    int frames = 100;
    int per_frame = 3;
    int nodes = 0;
    longint unsigned matched = 0;
    longint unsigned drops = 0;
    longint unsigned records = 0;
    longint unsigned span;

    budget(60000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;
    if (!valid_watcher) begin
      valid_watcher = 1'b1;
      fork
        watch_valid();
      join_none
    end
    fields_at(table_, msg_type, '{2, 9, 16, 23, 30, 37, 44, 51}, features);

    // Build the models
    foreach (models[t]) models[t] = null;
    for (int t = 0; t < count; t++) begin
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int k = 0; k < 2; k++) begin
          int cls = int'(rng.range(0, 32'(model.nout - 1)));
          ud_tree tree;
          if (leaf_only) begin
            tree = model.add_tree(8 * (2 * t + k) + bank, 0, cls);
            tree.set_leaf(1, shortint'(rng.irange(-2000, 2000)));
          end else begin
            tree = model.add_tree(8 * (2 * t + k) + bank, (bank + k) % 2 == 0 ? 5 : 1, cls);
            full_tree(model, table_, tree, features);
          end
        end
      end
      part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      void'(model.layout(table_, 4 * t, 4 * t + 3, 64 * t, 64 * t + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
        env.log.check(
            leaf_only ? model.row_count[bank] == 0 :
                model.row_count[bank] == 1 && model.bank_rows[bank][0].nlanes == 32, $sformatf(
            "testbench: tenant %0d bank %0d holds %0d rows, expected %s", t, bank,
            model.row_count[bank], choose_text(leaf_only, "none", "one full row")));
      nodes += model.node_count();
      models[t] = model;
    end
    foreach (owner[b, i]) owner[b][i] = (slot_blocks && i / 4 < count) ? i / 4 : -1;
    env.log.info($sformatf(
                 "%0d tenants, %0d nodes a message, %s, WEIGHT 1", count, nodes, choose_text(
                 slot_blocks, "tenant t owns wheel slots 4t to 4t + 3 of every bank",
                 "no valid wheel entry")));

    // Plan back-to-back frames of three 64-byte messages
    for (int f = 0; f < frames; f++) begin
      bytes_t payload;
      for (int m = 0; m < per_frame; m++)
        append_message(payload, built_message(table_, models[(per_frame * f + m) % count],
                                              msg_type, 64));
      plan.push_back(plan_frame(payload, 1'b0, 0));
    end
    env.log.info($sformatf("sending %0d frames of %0d messages of 64 bytes, one beat a cycle",
                           frames, per_frame));

    admission_run("throughput", table_, models, part, owner, 1, plan, listed);

    // Check records, counters and rows
    env.check_counters(listed);
    foreach (listed[k]) begin
      int t = listed[k];
      int unsigned value[4];
      env.read_reg(env.tenant_reg(t, TenDropOverflow), value[0]);
      env.read_reg(env.tenant_reg(t, TenDropTruncated), value[1]);
      env.read_reg(env.tenant_reg(t, TenDropFault), value[2]);
      env.read_reg(env.tenant_reg(t, TenDropVoid), value[3]);
      env.log.info($sformatf(
                   "tenant %0d: %0d records matched, DROP_OVERFLOW %0d, DROP_TRUNCATED %0d, DROP_FAULT %0d, DROP_VOID %0d",
                   t, env.board.matched[t], value[0], value[1], value[2], value[3]));
      env.log.check(value[0] == 0 && value[1] == 0 && value[2] == 0 && value[3] == 0, $sformatf(
                    "tenant %0d dropped messages: overflow %0d, truncated %0d, fault %0d, void %0d",
                    t, value[0], value[1], value[2], value[3]));
      env.log.check_equal(env.board.matched[t], frames * per_frame, $sformatf(
                          "records of tenant %0d", t));
      matched += env.board.matched[t];
      drops += value[0] + value[1] + value[2] + value[3];
      records += env.board.history[t].size();
      check_row_counters(models[t], slot_blocks);
    end
    env.board.report_latency(1'b0);

    // Report the output use
    span = valid_cycles == 0 ? 0 : valid_last - valid_first + 1;
    env.log.info($sformatf(
                 "dec_tvalid high in %0d of %0d cycles from the first record to the last (%0.2f%%), %0d records",
                 valid_cycles, span, span == 0 ? 0.0 : 100.0 * real'(valid_cycles) / real'(span),
                 records));
    env.log.info($sformatf(
                 "throughput %s, %0d tenants: %0d of %0d records matched, %0d drops (target zero drops)",
                 choose_text(slot_blocks, "with blocks of four slots", "without reserved slots"),
                 count, matched, count * frames * per_frame, drops));
  endtask

  task test_throughput_noslot();
    throughput_noslot(8, 1'b0, 1'b0);
  endtask

  task test_throughput_noslot_seven();
    throughput_noslot(7, 1'b0, 1'b0);
  endtask

  task test_throughput_noslot_leaf();
    throughput_noslot(8, 1'b1, 1'b0);
  endtask

  task test_throughput_slot_blocks();
    throughput_noslot(8, 1'b0, 1'b1);
  endtask

  // Eight tenants finishing on the last beat

  // Type 0 has 16 fields in bytes 56 to 63. Tenant t has two complete trees of depth 3 or 4 in
  // every bank, in tree slots 2t and 2t + 1 and one row, and owns slot i of bank b when i mod 8
  // is (t + b) mod 8, or t when aligned is set. Each message is a frame of its own.
  task share_case_a(bit aligned);
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    ud_tb_frame plan[$];
    ud_tb_rec records[NumTenants][$];
    longint worst_alone[NumTenants];
    real mean_alone[NumTenants];
    int features[$];
    int listed[$];
    int msg_type = 0;
    int bursts = 14;
    int messages = 0;
    longint unsigned seq_first[int];
    longint unsigned seq_last[int];
    longint spread_max = 0;
    longint spread_sum = 0;
    int spread_wide = 0;
    int over = 0;

    budget(150000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;

    // Place the fields in the last beat
    for (int f = 0; f < 16; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(msg_type, f, int'(rng.range(56, 64 - width)), width, rng.chance(50),
                       rng.chance(50));
      features.push_back(f);
    end

    // Build two complete trees per bank for every tenant
    for (int t = 0; t < NumTenants; t++) begin
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++)
        for (int k = 0; k < 2; k++) begin
          ud_tree tree = model.add_tree(8 * (2 * t + k) + bank, int'(rng.range(3, 4)), int'(
                                        rng.range(0, 32'(model.nout - 1))));
          full_tree(model, table_, tree, features);
        end
      part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      void'(model.layout(table_, 4 * t, 4 * t + 3, 64 * t, 64 * t + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
        env.log.check(model.row_count[bank] == 1, $sformatf(
                      "testbench: tenant %0d bank %0d holds %0d rows, expected 1", t, bank,
                      model.row_count[bank]));
      env.log.info($sformatf("tenant %0d: %0d nodes, %s", t, model.node_count(),
                             row_summary(model)));
      models[t] = model;
    end
    foreach (owner[b, i]) owner[b][i] = aligned ? i % 8 : (i % 8 - b + 8) % 8;

    // Plan bursts of one-message frames, 8 idle cycles after each and 96 between bursts
    for (int burst = 0; burst < bursts; burst++) begin
      int count = int'(rng.range(8, 23));
      for (int m = 0; m < count; m++) begin
        bytes_t message = built_message(table_, models[rng.range(0, NumTenants - 1)], msg_type,
                                        64);
        plan.push_back(plan_frame(message, 1'b0, plan.size() == 0 ? 0 : m == 0 ? 96 : 8));
        messages++;
      end
    end
    env.log.info($sformatf(
                 "%0d messages in %0d bursts, wheel %s; run 1 is a tenant alone, run 2 all eight",
                 messages, bursts, choose_text(aligned, "slot i of every bank to tenant i mod 8",
                                               "slot i of bank b to tenant (i - b) mod 8")));

    // Run every tenant alone
    for (int a = 0; a < NumTenants; a++) begin
      foreach (alone[t]) alone[t] = (t == a) ? models[t] : null;
      admission_run($sformatf("tenant %0d alone", a), table_, alone, part, owner, 8, plan, listed);
      env.check_counters(listed);
      env.board.report_latency(1'b1);
      records[a] = env.board.history[a];
      worst_alone[a] = longint'(env.board.latency_max[a]);
      mean_alone[a] = env.board.latency_count[a] == 0 ? 0.0 :
          real'(env.board.latency_sum[a]) / real'(env.board.latency_count[a]);
    end

    // Run all eight
    admission_run("all eight", table_, models, part, owner, 8, plan, listed);
    env.check_counters(listed);
    env.board.report_latency(1'b1);

    // Compare every tenant with its run alone
    for (int t = 0; t < NumTenants; t++) begin
      longint worst_step;
      longint worst_shared = longint'(env.board.latency_max[t]);
      real mean_shared = env.board.latency_count[t] == 0 ? 0.0 :
          real'(env.board.latency_sum[t]) / real'(env.board.latency_count[t]);
      int later = 0;
      void'(compare_runs(t, 2, records[t], env.board.history[t], worst_step));
      foreach (records[t][i])
        if (i < env.board.history[t].size() && env.board.history[t][i].latency > records[t][i].latency)
          later++;
      env.log.info($sformatf(
                   "tenant %0d: worst latency %0d alone, %0d shared (targets %0d and alone + 2 = %0d), mean %0.2f and %0.2f, %0d of %0d records later than alone",
                   t, worst_alone[t], worst_shared, LatencyTarget, worst_alone[t] + 2,
                   mean_alone[t], mean_shared, later, records[t].size()));
      env.log.check(worst_shared <= worst_alone[t] + 2, $sformatf(
                    "tenant %0d: worst latency %0d shared, more than two above %0d alone", t,
                    worst_shared, worst_alone[t]));
      if (worst_shared > worst_alone[t] + 2) over++;
      env.log.check(records[t].size() == messages, $sformatf(
                    "testbench: tenant %0d made %0d records alone, expected %0d", t,
                    records[t].size(), messages));
    end

    // Measure how far apart the eight records of one message went out
    foreach (env.board.history[t])
      foreach (env.board.history[t][i]) begin
        ud_tb_rec rec = env.board.history[t][i];
        int seq = int'(rec.tdata[63:40]);
        if (!seq_first.exists(seq)) begin
          seq_first[seq] = rec.first_cycle;
          seq_last[seq] = rec.first_cycle;
        end
        if (rec.first_cycle < seq_first[seq]) seq_first[seq] = rec.first_cycle;
        if (rec.first_cycle > seq_last[seq]) seq_last[seq] = rec.first_cycle;
      end
    foreach (seq_first[seq]) begin
      longint spread = longint'(seq_last[seq] - seq_first[seq]);
      spread_sum += spread;
      if (spread > spread_max) spread_max = spread;
      if (spread >= 7) spread_wide++;
    end
    env.log.info($sformatf(
                 "all eight: the records of one message were first presented up to %0d cycles apart, %0.2f on average, 7 or more for %0d of %0d messages",
                 spread_max, seq_first.num() == 0 ? 0.0 : real'(spread_sum) / real'(seq_first.num()),
                 spread_wide, seq_first.num()));
    env.log.info($sformatf("share case A%s: %0d of 8 tenants more than two cycles above alone",
                           choose_text(aligned, ", aligned wheel", ""), over));
  endtask

  task test_share_case_a();
    share_case_a(1'b0);
  endtask

  task test_share_case_a_aligned();
    share_case_a(1'b1);
  endtask

  // One tenant inside its share beside seven backlogged tenants

  // Tenant 0 has 32 depth-3 trees on little-endian fields, four per bank in one row, and owns
  // slots i with i mod 8 below 2. Tenants 1 to 7 own the other slots (tenant 1 + i mod 7),
  // subscribe to both types and fill two rows in every bank. Tenants 1 to 5 have two tree slots,
  // holding a complete depth-5 tree and one of depth 3 to 5 per bank, and 6 and 7 have one slot
  // with a complete depth-6 tree per bank. Frames follow each other with no idle cycle. With
  // one_beat set, type-0 messages are one beat long and 8 or 9 cycles apart.
  task share_case_b(bit one_beat);
    int rounds = 4;
    int frames = 120;
    int failed_rounds = 0;

    budget(150000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;

    for (int round = 0; round < rounds; round++) begin
      ud_field_table table_ = new();
      ud_model models[NumTenants];
      ud_model alone[NumTenants];
      int part[NumTenants][6];
      int owner[NumBanks][32];
      ud_tb_frame plan[$];
      ud_tb_rec records[$];
      int own_features[$];
      int other_features[$];
      int listed[$];
      int length = one_beat ? 8 : 64;
      int type0 = 0;
      longint worst_step;
      int later = 0;
      int differ;
      int saturated = 0;
      longint worst_alone;
      longint worst_shared;
      string name = $sformatf("round %0d", round + 1);

      // Place tenant 0's fields, then the others' in both types
      for (int f = 0; f < 8; f++) begin
        int width = int'(rng.range(1, 4));
        table_.set_field(0, f, int'(rng.range(2, length - width)), width, rng.chance(50), 1'b0);
        own_features.push_back(f);
      end
      for (int f = 8; f < 16; f++) begin
        int width = int'(rng.range(1, 4));
        bit is_signed = rng.chance(50);
        bit big = rng.chance(50);
        table_.set_field(0, f, int'(rng.range(2, length - width)), width, is_signed, big);
        table_.set_field(1, f, int'(rng.range(2, 64 - width)), width, is_signed, big);
        other_features.push_back(f);
      end

      // Build tenant 0's model
      foreach (models[t]) models[t] = null;
      models[0] = blank_model(0, type0, int'(rng.range(2, 8)));
      for (int s = 0; s < 4; s++)
        for (int bank = 0; bank < NumBanks; bank++) begin
          ud_tree tree = models[0].add_tree(8 * s + bank, 3, int'(rng.range(
                                            0, 32'(models[0].nout - 1))));
          models[0].grow_tree(rng, table_, tree, own_features, 63, 1'b0);
        end
      part[0] = '{0, 3, 0, 3, 0, 63};
      void'(models[0].layout(table_, 0, 3, 0, 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
        env.log.check(models[0].row_count[bank] == 1, $sformatf(
                      "testbench: tenant 0 bank %0d holds %0d rows, expected 1", bank,
                      models[0].row_count[bank]));
      env.log.info($sformatf("%s: tenant 0: %0d trees, %0d nodes, %s", name,
                             models[0].trees.size(), models[0].node_count(),
                             row_summary(models[0])));

      // Build the others' models
      // Every bank holds two rows of each, because seven one-row models fit in the seven rows a
      // bank that tenant 0 leaves per 64-byte message, and then none of them is backlogged.
      for (int t = 1; t < NumTenants; t++) begin
        int slot_lo = (t <= 5) ? 2 + 2 * t : 8 + t;
        int slot_count = (t <= 5) ? 2 : 1;
        ud_model model = blank_model(t, type0, int'(rng.range(2, 8)));
        model.type_mask = 3;
        for (int s = slot_lo; s < slot_lo + slot_count; s++)
          for (int bank = 0; bank < NumBanks; bank++) begin
            int depth = (slot_count == 1) ? 6 : (s == slot_lo) ? 5 : int'(rng.range(3, 5));
            ud_tree tree = model.add_tree(8 * s + bank, depth, int'(rng.range(
                                          0, 32'(model.nout - 1))));
            full_tree(model, table_, tree, other_features);
          end
        part[t] = '{4 * t, 4 * t + 3, slot_lo, slot_lo + slot_count - 1, 64 * t, 64 * t + 63};
        void'(model.layout(table_, 4 * t, 4 * t + 3, 64 * t, 64 * t + 63, rng));
        for (int bank = 0; bank < NumBanks; bank++)
          env.log.check(model.row_count[bank] == 2, $sformatf(
                        "testbench: tenant %0d bank %0d holds %0d rows, expected two", t,
                        bank, model.row_count[bank]));
        env.log.info($sformatf("%s: tenant %0d: %0d trees, %0d nodes, %s", name, t,
                               model.trees.size(), model.node_count(), row_summary(model)));
        models[t] = model;
      end
      foreach (owner[b, i]) owner[b][i] = (i % 8 < 2) ? 0 : 1 + i % 7;
      env.board.overflow_ok = '{default: 1'b1};
      env.board.overflow_ok[0] = 1'b0;

      // Plan 320 cycles of type-1 messages, then frames of type-0 messages, some followed by a
      // frame of type-1 messages. One-beat messages of type 0 keep 7 or 8 idle cycles between
      // them, also across frames when no type-1 frame comes between.
      for (int f = 0; f < 5; f++) begin
        bytes_t payload;
        for (int m = 0; m < 8; m++)
          append_message(payload, built_message(table_, models[rng.range(1, 7)], 1, 64));
        plan.push_back(plan_frame(payload, 1'b0, 0));
      end
      for (int f = 0; f < frames; f++) begin
        bytes_t payload;
        ud_tb_frame frame;
        int count = int'(rng.range(1, 4));
        bit after_own = plan[$].payload[1] == 8'(type0);
        for (int m = 0; m < count; m++)
          append_message(payload, built_message(table_, models[0], type0, length));
        frame = plan_frame(payload, 1'b0, (one_beat && after_own) ? int'(rng.range(7, 8)) : 0);
        if (one_beat) for (int m = 1; m < count; m++) frame.gap_before[m] = int'(rng.range(7, 8));
        plan.push_back(frame);
        if (rng.chance(30)) begin
          payload.delete();
          count = int'(rng.range(1, 3));
          for (int m = 0; m < count; m++)
            append_message(payload, built_message(table_, models[rng.range(1, 7)], 1, 64));
          plan.push_back(plan_frame(payload, rng.chance(50), 0));
        end
      end

      // Run tenant 0 alone as run 1, then all eight as run 2
      foreach (alone[t]) alone[t] = (t == 0) ? models[0] : null;
      admission_run($sformatf("%s, tenant 0 alone", name), table_, alone, part, owner, 8, plan,
                    listed);
      env.check_counters('{0});
      env.board.report_latency(1'b1);
      records = env.board.history[0];
      worst_alone = longint'(env.board.latency_max[0]);

      admission_run($sformatf("%s, all eight", name), table_, models, part, owner, 8, plan,
                    listed);
      env.check_counters('{0});
      for (int t = 1; t < NumTenants; t++) begin
        int unsigned overflow;
        expect_drop_sum(t);
        env.read_reg(env.tenant_reg(t, TenDropOverflow), overflow);
        env.log.info($sformatf("%s: tenant %0d: %0d decisions, %0d cancels, DROP_OVERFLOW %0d",
                               name, t, env.board.decisions[t], env.board.cancels[t], overflow));
        if (overflow != 0) saturated++;
      end
      void'(close_rules('{1, 2, 3, 4, 5, 6, 7}));
      env.log.check(saturated > 0, $sformatf(
                    "testbench: %s: no other tenant overflowed its queue, so the block may not be saturated",
                    name));
      env.board.report_latency(1'b0);
      env.log.check(env.board.latency_max[0] <= LatencyTarget, $sformatf(
                    "%s: worst latency of tenant 0 is %0d cycles beside the others, above %0d",
                    name, env.board.latency_max[0], LatencyTarget));
      worst_shared = longint'(env.board.latency_max[0]);

      // Compare tenant 0 with its run alone
      differ = compare_runs(0, 2, records, env.board.history[0], worst_step);
      foreach (records[i])
        if (i < env.board.history[0].size() && env.board.history[0][i].latency > records[i].latency)
          later++;
      env.log.info($sformatf(
                   "%s: tenant 0: worst latency %0d alone, %0d shared (targets %0d and alone + 2 = %0d), %0d of %0d records later than alone, %0d other tenants overflowed",
                   name, worst_alone, worst_shared, LatencyTarget, worst_alone + 2,
                   later, records.size(), saturated));
      env.log.check(worst_shared <= worst_alone + 2, $sformatf(
                    "%s: worst latency of tenant 0 is %0d shared, more than two above %0d alone",
                    name, worst_shared, worst_alone));
      env.log.check(records.size() > 200, $sformatf(
                    "testbench: tenant 0 made only %0d records", records.size()));
      if (differ != 0 || worst_shared > worst_alone + 2 || worst_shared > LatencyTarget)
        failed_rounds++;
    end
    env.log.info($sformatf("share case B%s: %0d of %0d rounds off target", choose_text(
                           one_beat, ", one-beat messages", ""), failed_rounds, rounds));
  endtask

  task test_share_case_b();
    share_case_b(1'b0);
  endtask

  task test_share_case_b_beat();
    share_case_b(1'b1);
  endtask
