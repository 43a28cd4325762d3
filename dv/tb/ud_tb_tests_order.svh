  // Drop order tests, included in the test class

  // Drop counters in the order they are polled
  localparam int OrderCauses = 4;
  // Cycles from a retirement until its count can be read on APB, with margin
  localparam int OrderCountLag = 8;
  // Polls kept per tenant for the checks of late records
  localparam int OrderPollsKept = 4000;
  localparam int OrderDrainLimit = 60000;
  localparam int OrderTypeLong = 3;
  localparam int OrderTypeShort = 6;

  int unsigned order_regs[OrderCauses] = '{
      TenDropOverflow,
      TenDropTruncated,
      TenDropFault,
      TenDropVoid
  };
  string order_names[OrderCauses] = '{"overflow", "truncated", "fault", "void"};

  ud_rng order_rng;
  ud_model order_models[NumTenants];
  int order_tenants[$];

  // Sequence numbers of each tenant's subscribed messages, oldest first
  int unsigned order_seq[NumTenants][$];
  int unsigned order_next_seq;
  int order_bad[NumTenants];

  // Records seen and the index of the oldest message not yet passed by a record
  int order_seen[NumTenants];
  int order_next[NumTenants];
  longint unsigned order_records[NumTenants];

  // Polls of the drop counters, with the cycles of their first and last read
  int unsigned order_count[NumTenants][OrderCauses];
  longint unsigned order_total[NumTenants];
  longint unsigned order_poll_first[NumTenants][$];
  longint unsigned order_poll_last[NumTenants][$];
  longint unsigned order_poll_total[NumTenants][$];
  longint unsigned order_polls;
  longint unsigned order_poll_gap;
  bit order_polling;
  bit order_poll_busy;

  // Drops owed by records whose counter reads are still to come
  longint unsigned order_owed_cycle[NumTenants][$];
  longint unsigned order_owed_drops[NumTenants][$];
  longint unsigned order_owed_seq[NumTenants][$];

  // Failed checks by kind: a record out of order, a drop counted early, a drop counted late
  int order_unordered;
  int order_early;
  int order_late;

  // Gateway stalls
  bit order_traffic;
  bit order_force_stall;
  int order_stall_run;
  int order_stall_max;
  int order_long_stalls;

  // Start a read of the counter at a flat index over tenants and causes
  function void order_setup(int index);
    int t = order_tenants[index/OrderCauses];
    env.vif.apb_psel    <= 1'b1;
    env.vif.apb_penable <= 1'b0;
    env.vif.apb_pwrite  <= 1'b0;
    env.vif.apb_paddr   <= ApbAddrW'(env.tenant_reg(t, order_regs[index%OrderCauses]));
    env.vif.apb_pwdata  <= order_rng.next();
    env.vif.apb_pstrb   <= 4'h0;
    env.vif.apb_pprot   <= 3'(order_rng.next());
  endfunction

  // Read the drop counters back to back, a read every two cycles, while polling is on. A pause
  // restarts the tenant in progress, so that its four reads stay together.
  task order_poll();
    int index = 0;
    int phase = 0;
    int unsigned value[OrderCauses];
    longint unsigned first_cycle;
    forever begin
      @(posedge env.vif.clk);

      // Move a setup phase into its access phase
      if (phase == 1) begin
        env.vif.apb_penable <= 1'b1;
        phase = 2;
        continue;
      end

      // Take the data at the end of the access phase
      if (phase == 2) begin
        int cause = index % OrderCauses;
        if (env.vif.apb_pready !== 1'b1 || env.vif.apb_pslverr !== 1'b0)
          env.log.error($sformatf(
                        "poll: read of 0x%04h ended with pready %b pslverr %b",
                        env.vif.apb_paddr,
                        env.vif.apb_pready,
                        env.vif.apb_pslverr
                        ));
        value[cause] = env.vif.apb_prdata;
        if (cause == 0) first_cycle = env.vif.cycle;
        if (cause == OrderCauses - 1)
          order_poll_done(order_tenants[index/OrderCauses], value, first_cycle, env.vif.cycle);
        index = (index + 1) % (OrderCauses * order_tenants.size());
        phase = 0;
      end

      // Start the next read in the same edge, or give the bus back
      if (order_polling && env.vif.rst_n === 1'b1) begin
        order_setup(index);
        order_poll_busy = 1'b1;
        phase = 1;
      end else if (order_poll_busy) begin
        env.vif.apb_psel    <= 1'b0;
        env.vif.apb_penable <= 1'b0;
        index = index - index % OrderCauses;
        order_poll_busy = 1'b0;
      end
    end
  endtask

  // Stop polling and wait until the bus is free for the host
  task order_pause();
    order_polling = 1'b0;
    while (order_poll_busy) @(posedge env.vif.clk);
  endtask

  // Resume one edge after the host's last access, so that both never drive in one edge
  task order_resume();
    @(posedge env.vif.clk);
    order_polling = 1'b1;
  endtask

  // Check one poll of a tenant's four drop counters
  function void order_poll_done(int t, int unsigned value[OrderCauses],
                                longint unsigned first_cycle, longint unsigned last_cycle);
    longint unsigned total = 0;
    int last = order_poll_first[t].size() - 1;

    for (int c = 0; c < OrderCauses; c++) begin
      if (value[c] < order_count[t][c])
        env.log.error($sformatf(
                      "poll: tenant %0d DROP_%s went back from %0d to %0d",
                      t,
                      order_names[c].toupper(),
                      order_count[t][c],
                      value[c]
                      ));
      order_count[t][c] = value[c];
      total += value[c];
    end
    order_total[t] = total;
    order_polls++;
    if (last >= 0 && first_cycle - order_poll_first[t][last] > order_poll_gap)
      order_poll_gap = first_cycle - order_poll_first[t][last];

    // Never more accounted than subscribed
    env.log.check(order_records[t] + total <= order_seq[t].size(), $sformatf(
                  "poll: tenant %0d accounts for %0d records and %0d drops, but only %0d messages were sent",
                  t,
                  order_records[t],
                  total,
                  order_seq[t].size()
                  ));

    // Drops owed ahead of records already presented
    while (order_owed_cycle[t].size() != 0 && order_owed_cycle[t][0] <= first_cycle) begin
      if (total < order_owed_drops[t][0]) order_late++;
      env.log.check(total >= order_owed_drops[t][0], $sformatf(
                    "poll: tenant %0d counts %0d drops at cycle %0d, but its record seq %0d presented by cycle %0d needs %0d ahead of it",
                    t,
                    total,
                    first_cycle,
                    order_owed_seq[t][0],
                    order_owed_cycle[t][0] - OrderCountLag,
                    order_owed_drops[t][0]
                    ));
      void'(order_owed_cycle[t].pop_front());
      void'(order_owed_drops[t].pop_front());
      void'(order_owed_seq[t].pop_front());
    end

    order_poll_first[t].push_back(first_cycle);
    order_poll_last[t].push_back(last_cycle);
    order_poll_total[t].push_back(total);
    if (order_poll_first[t].size() > OrderPollsKept) begin
      void'(order_poll_first[t].pop_front());
      void'(order_poll_last[t].pop_front());
      void'(order_poll_total[t].pop_front());
    end
  endfunction

  // Check one record against the polls around its first presentation
  function void order_record(int t, ud_tb_rec rec);
    bit [23:0] seq = rec.tdata[63:40];
    int k = order_next[t];
    longint unsigned ahead;
    longint unsigned due = rec.first_cycle + OrderCountLag;
    int found = -1;

    // Cancels retire no message
    if (rec.tuser[3]) return;

    // Find the message, which must not be older than the last one passed
    while (k < order_seq[t].size() && order_seq[t][k][23:0] != seq) k++;
    if (k >= order_seq[t].size()) begin
      order_unordered++;
      env.log.error($sformatf(
                    "order: tenant %0d record seq %0d is no later subscribed message, next unaccounted index %0d",
                    t,
                    seq,
                    order_next[t]
                    ));
      return;
    end
    ahead = longint'(k) - order_records[t];

    // No younger drop may be counted before the record is presented
    for (int j = order_poll_last[t].size() - 1; j >= 0; j--) begin
      if (order_poll_last[t][j] < rec.first_cycle) begin
        if (order_poll_total[t][j] > ahead) order_early++;
        env.log.check(order_poll_total[t][j] <= ahead, $sformatf(
                      "order: tenant %0d counted %0d drops by cycle %0d, before its record seq %0d (message %0d, %0d records ahead) was presented in cycle %0d",
                      t,
                      order_poll_total[t][j],
                      order_poll_last[t][j],
                      seq,
                      k,
                      order_records[t],
                      rec.first_cycle
                      ));
        break;
      end
    end

    // Every message skipped over must be counted as a drop by the time the record is presented
    for (int j = order_poll_first[t].size() - 1; j >= 0 && order_poll_first[t][j] >= due; j--)
    found = j;
    if (found >= 0) begin
      if (order_poll_total[t][found] < ahead) order_late++;
      env.log.check(order_poll_total[t][found] >= ahead, $sformatf(
                    "order: tenant %0d counted %0d drops by cycle %0d, but its record seq %0d presented in cycle %0d has %0d unrecorded messages ahead",
                    t,
                    order_poll_total[t][found],
                    order_poll_first[t][found],
                    seq,
                    rec.first_cycle,
                    ahead
                    ));
    end else begin
      order_owed_cycle[t].push_back(due);
      order_owed_drops[t].push_back(ahead);
      order_owed_seq[t].push_back(longint'(seq));
    end

    order_records[t]++;
    order_next[t] = k + 1;
  endfunction

  // Follow the records as the scoreboard takes them, and the gateway stalls
  task order_watch();
    forever begin
      @(posedge env.vif.clk);
      foreach (order_tenants[i]) begin
        int t = order_tenants[i];
        while (order_seen[t] < env.board.history[t].size()) begin
          order_record(t, env.board.history[t][order_seen[t]]);
          order_seen[t]++;
        end
      end
      if (env.vif.dec_tready === 1'b0) begin
        order_stall_run++;
        if (order_stall_run > order_stall_max) order_stall_max = order_stall_run;
      end else begin
        order_stall_run = 0;
      end
    end
  endtask

  // Random gateway readiness, broken by long stalls
  task order_stall();
    int left = 0;
    bit stalled = 1'b0;
    while (order_traffic) begin
      @(posedge env.vif.clk);
      if (order_force_stall) begin
        env.sink.ready_pct = 0;
      end else if (left > 0) begin
        left--;
      end else if (!stalled && order_rng.chance(40)) begin
        stalled = 1'b1;
        left = int'(order_rng.range(200, 900));
        env.sink.ready_pct = 0;
        order_long_stalls++;
        env.log.info($sformatf("gateway stalled for %0d cycles", left));
      end else begin
        stalled = 1'b0;
        left = int'(order_rng.range(300, 2000));
        env.sink.ready_pct = int'(order_rng.range(30, 90));
      end
    end
    env.sink.ready_pct = 100;
  endtask

  // Append a message to the payload and note the tenants that subscribe to its type
  function void order_add(ref bytes_t payload, input bytes_t message, input int length,
                          input bit bad);
    int msg_type = message[1];
    for (int i = 0; i < length; i++) payload.push_back(message[i]);
    foreach (order_tenants[i]) begin
      int t = order_tenants[i];
      if (!order_models[t].type_mask[msg_type]) continue;
      order_seq[t].push_back(order_next_seq);
      if (bad) order_bad[t]++;
    end
    order_next_seq++;
  endfunction

  // One frame of long messages with a burst of short ones, a message cut by tlast, or a bad close
  task order_frame(ud_field_table table_, int a, int b);
    bytes_t payload;
    bytes_t message;
    int count = int'(order_rng.range(2, 8));
    int burst_at = order_rng.chance(45) ? int'(order_rng.range(0, 32'(count))) : -1;
    int cut_kind = int'(order_rng.range(0, 9));
    bit bad = order_rng.chance(25);
    int last_long = order_models[a].last_ref_byte(OrderTypeLong, table_);
    int last_short = order_models[b].last_ref_byte(OrderTypeShort, table_);

    for (int n = 0; n <= count; n++) begin
      if (n == burst_at) begin
        repeat (order_rng.range(
            16, 48
        )) begin
          message = built_message(table_, order_models[b], OrderTypeShort, 8);
          order_add(payload, message, 8, bad);
        end
      end
      if (n < count) begin
        // Some messages end before a referenced field
        int length = int'(order_rng.range(44, 120));
        if (order_rng.chance(12)) length = int'(order_rng.range(8, 32'(last_long)));
        message = built_message(table_, order_models[a], OrderTypeLong, length);
        order_add(payload, message, length, bad);
      end
    end

    // Cut the last message with tlast before a referenced field
    if (cut_kind <= 1) begin
      message =
          built_message(table_, order_models[a], OrderTypeLong, int'(order_rng.range(44, 120)));
      order_add(payload, message, int'(order_rng.range(2, 32'(last_long))), bad);
    end else if (cut_kind == 2) begin
      message = built_message(table_, order_models[b], OrderTypeShort, 8);
      order_add(payload, message, int'(order_rng.range(2, 32'(last_short))), bad);
    end

    void'(env.send_frame(payload, bad));
    env.log.check_equal(env.reference.seq, order_next_seq, "testbench: sequence numbers sent");
  endtask

  function string order_status(int t);
    return $sformatf(
        "tenant %0d: %0d messages, %0d records, drops %0d overflow %0d truncated %0d fault %0d void",
        t,
        order_seq[t].size(),
        order_records[t],
        order_count[t][0],
        order_count[t][1],
        order_count[t][2],
        order_count[t][3]
    );
  endfunction

  // Send frames, keeping at most two queued in the feed
  task order_send(ud_field_table table_, int a, int b, int frames, string part);
    for (int n = 0; n < frames; n++) begin
      while (env.feed.pending.size() >= 2) @(posedge env.vif.clk);
      order_frame(table_, a, b);
      if (n % 25 == 24) begin
        env.log.info($sformatf("%s: %0d frames sent, %0d polls", part, n + 1, order_polls));
        foreach (order_tenants[i]) env.log.info(order_status(order_tenants[i]));
      end
    end
  endtask

  // A tenant's records and counted drops must always be a prefix of its messages. Three tenants
  // drop by every cause under gateway stalls while the drop counters are polled on APB.
  task test_drop_order();
    ud_field_table table_ = new();
    ud_model faulty;
    ud_tree tree;
    int features[$];
    int short_features[$] = '{0, 1, 2, 3};
    int ids[$];
    int a = 1;
    int b = 4;
    int c = 6;
    int outside = 5;
    int overflow;
    longint unsigned waited = 0;
    bit settled = 1'b0;
    longint unsigned drops[OrderCauses];

    budget(600000);
    order_rng = new(rng.next64());
    bring_up();

    // Eight fields in the long type, four in the eight-byte type
    for (int f = 0; f < 8; f++) begin
      add_random_field(table_, OrderTypeLong, f, 2 + 5 * f);
      features.push_back(f);
    end
    table_.set_field(OrderTypeShort, 0, 2, 2, order_rng.chance(50), order_rng.chance(50));
    table_.set_field(OrderTypeShort, 1, 4, 1, order_rng.chance(50), order_rng.chance(50));
    table_.set_field(OrderTypeShort, 2, 5, 2, order_rng.chance(50), order_rng.chance(50));
    table_.set_field(OrderTypeShort, 3, 7, 1, order_rng.chance(50), order_rng.chance(50));

    // Partitions and wheel slots: the short-message tenant owns only four slots of 32
    env.setup_tenant(a, 0, 7, 0, 3, 0, 127, 0, 11);
    env.setup_tenant(b, 8, 23, 4, 11, 128, 383, 24, 27);
    env.setup_tenant(c, 24, 31, 12, 15, 384, 511, 12, 23);
    env.write_field_table(table_);
    order_tenants = '{a, b, c};
    foreach (order_tenants[i]) env.enable_tenant(order_tenants[i], 1'b1);
    env.host.write(RegIrqMask, 0);

    // Small models for the long type
    order_models[a] = blank_model(a, OrderTypeLong, 3);
    for (int s = 0; s < 2; s++)
      for (int bank = 0; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(order_models[a], table_, ids, 4, features, 0, 7, 0, 127);
    install(order_models[a], table_);

    order_models[c] = blank_model(c, OrderTypeLong, 4);
    ids.delete();
    for (int s = 12; s < 14; s++)
      for (int bank = 0; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(order_models[c], table_, ids, 4, features, 24, 27, 384, 447);
    install(order_models[c], table_);

    // Eight full depth-5 trees per bank on one-beat messages, far more rows than a beat's worth
    order_models[b] = blank_model(b, OrderTypeShort, 2);
    for (int s = 4; s < 12; s++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        tree = order_models[b].add_tree(8 * s + bank, 5, int'(order_rng.range(0, 1)));
        full_tree(order_models[b], table_, tree, short_features);
      end
    end
    overflow = order_models[b].layout(table_, 8, 23, 128, 383, rng);
    while (overflow >= 0) begin
      order_models[b].prune(overflow);
      overflow = order_models[b].layout(table_, 8, 23, 128, 383, rng);
    end
    install(order_models[b], table_);
    env.log.info($sformatf(
                 "tenant %0d takes %0d rows in bank 0 for every eight-byte message",
                 b,
                 order_models[b].row_count[0]
                 ));

    // Missing records are drops here, which the prefix check accounts for
    foreach (order_tenants[i]) env.board.overflow_ok[order_tenants[i]] = 1'b1;
    order_next_seq = env.reference.seq;
    order_traffic = 1'b1;
    env.feed.gap_pct = 2;
    fork
      order_poll();
      order_watch();
      order_stall();
    join_none
    order_resume();
    env.log.info(
        $sformatf(
        "polling %0d drop counters, one read every two cycles", OrderCauses * order_tenants.size()
        ));

    // Part 1: every cause but the fault
    order_send(table_, a, b, 120, "part 1");

    // Part 2: hold the gateway so that records are in flight, then commit a model to tenant c
    // whose row in bank 1 uses a field outside its feature mask
    env.log.info("part 2: feature fault on tenant 6 with records in flight");
    env.feed.wait_idle();
    order_force_stall = 1'b1;
    repeat (40) @(posedge env.vif.clk);
    order_pause();
    faulty = blank_model(c, OrderTypeLong, 2);
    tree   = faulty.add_tree(112, 3, 0);
    full_tree(faulty, table_, tree, short_features);
    tree = faulty.add_tree(113, 2, 1);
    tree.set_node(1, 0, faulty.random_threshold(rng, table_, 0, 1'b0));
    tree.set_node(2, 1, faulty.random_threshold(rng, table_, 1, 1'b0));
    tree.set_node(3, outside, faulty.random_threshold(rng, table_, outside, 1'b0));
    for (int pos = 4; pos < 8; pos++) tree.set_leaf(pos, shortint'(rng.irange(-900, 900)));
    tree = faulty.add_tree(121, 3, 1);
    full_tree(faulty, table_, tree, short_features);
    void'(faulty.layout(table_, 28, 31, 448, 511, rng));
    faulty.feature_mask[outside] = 1'b0;
    install_unchecked(faulty);
    env.reference.set_fault(c, 1'b1);
    order_models[c] = faulty;
    order_resume();
    repeat (300) @(posedge env.vif.clk);
    order_force_stall = 1'b0;

    // Part 3: the same traffic with tenant c faulted
    order_send(table_, a, b, 80, "part 3");

    // Drain with the gateway ready, until every message is accounted for
    env.feed.wait_idle();
    order_traffic = 1'b0;
    while (!settled && waited < OrderDrainLimit) begin
      @(posedge env.vif.clk);
      waited++;
      settled = 1'b1;
      foreach (order_tenants[i]) begin
        int t = order_tenants[i];
        if (order_records[t] + order_total[t] != order_seq[t].size()) settled = 1'b0;
      end
    end
    repeat (4 * OrderCauses * order_tenants.size()) @(posedge env.vif.clk);
    order_pause();
    env.log.check(settled, $sformatf(
                  "not every message was accounted for within %0d cycles of the last beat", waited
                  ));
    env.log.info($sformatf("accounted for %0d cycles after the last beat", waited));

    // Final totals
    foreach (drops[cause]) drops[cause] = 0;
    foreach (order_tenants[i]) begin
      int t = order_tenants[i];
      int unsigned value[OrderCauses];
      longint unsigned total = 0;
      env.log.info(order_status(t));
      for (int cause = 0; cause < OrderCauses; cause++) begin
        env.read_reg(env.tenant_reg(t, order_regs[cause]), value[cause]);
        total += value[cause];
        drops[cause] += value[cause];
      end
      env.log.check_equal(order_records[t] + total, order_seq[t].size(), $sformatf(
                          "tenant %0d records and drops", t));
      env.expect_reg(env.tenant_reg(t, TenSubscribed), order_seq[t].size(), $sformatf(
                     "SUBSCRIBED[%0d]", t));
      env.expect_reg(env.tenant_reg(t, TenDecisions), 32'(order_records[t]), $sformatf(
                     "DECISIONS[%0d]", t));
      env.expect_reg(env.tenant_reg(t, TenCancels), 32'(env.board.cancels[t]), $sformatf(
                     "CANCELS[%0d]", t));
      env.log.check(
          value[3] <= order_bad[t], $sformatf(
          "DROP_VOID[%0d] is %0d, above the %0d messages of bad frames", t, value[3], order_bad[t]
          ));
      env.log.check(value[1] <= env.reference.drop_truncated[t] + env.reference.void_truncated[t],
                    $sformatf(
                    "DROP_TRUNCATED[%0d] is %0d, above the %0d messages with an absent field",
                    t,
                    value[1],
                    env.reference.drop_truncated[t] + env.reference.void_truncated[t]
                    ));
      if (t == c) env.log.check(value[2] != 0, $sformatf("DROP_FAULT[%0d] is zero", t));
      else env.log.check_equal(value[2], 0, $sformatf("DROP_FAULT[%0d]", t));
      env.log.check(order_records[t] != 0, $sformatf("tenant %0d sent no record", t));
    end
    env.log.check(order_count[b][0] != 0, $sformatf("tenant %0d never overflowed", b));
    env.log.check(drops[1] != 0 && drops[3] != 0, "no truncated or no void drop was counted");

    env.log.info($sformatf(
                 "order checks failed: %0d records out of order, %0d drops counted early, %0d late",
                 order_unordered,
                 order_early,
                 order_late
                 ));
    env.log.info($sformatf(
                 "drop_order: %0d records, drops %0d overflow %0d truncated %0d fault %0d void, %0d polls, a tenant read every %0d cycles and at most %0d apart, longest stall %0d cycles (%0d long stalls)",
                 order_records[a] + order_records[b] + order_records[c],
                 drops[0],
                 drops[1],
                 drops[2],
                 drops[3],
                 order_polls,
                 2 * OrderCauses * order_tenants.size(),
                 order_poll_gap,
                 order_stall_max,
                 order_long_stalls
                 ));
  endtask
