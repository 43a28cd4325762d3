  // Isolation and fault tests, included in the test class

  // Common steps for partitions, wheels and faults

  // Partition without wheel slots
  task setup_partition(int tenant, int row_lo, int row_hi, int slot_lo, int slot_hi, int leaf_lo,
                       int leaf_hi);
    env.setup_tenant(tenant, row_lo, row_hi, slot_lo, slot_hi, leaf_lo, leaf_hi, 0, -1);
  endtask

  task own_wheel_slots(int tenant, int slots[$]);
    for (int bank = 0; bank < NumBanks; bank++)
      foreach (slots[i]) env.write_wheel(bank, slots[i], tenant, 1'b1);
  endtask

  // Field of random width, signedness and byte order
  function void add_random_field(ud_field_table table_, int msg_type, int field, int offset);
    table_.set_field(msg_type, field, offset, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50
                     ));
  endfunction

  // Model on one message type with random bases and fire rule
  function ud_model blank_model(int tenant, int msg_type, int nout);
    ud_model model = new(tenant, 0);
    model.type_mask = 1 << msg_type;
    model.nout = nout;
    for (int c = 0; c < nout; c++) model.base[c] = rng.irange(-3000, 3000);
    model.fire_classes = int'(rng.range(0, 255));
    model.fire_min_score = rng.irange(-2000, 2000);
    model.fire_min_margin = int'(rng.range(0, 500));
    return model;
  endfunction

  // Grow random trees, then lay them out, pruning until every bank fits its rows
  function void grow_trees(ud_model model, ud_field_table table_, int ids[$], int max_depth,
                           int features[$], int row_lo, int row_hi, int leaf_lo, int leaf_hi);
    int overflow;
    foreach (ids[i]) begin
      ud_tree tree = model.add_tree(
          ids[i], int'(rng.range(1, max_depth)), int'(rng.range(0, model.nout - 1))
      );
      model.grow_tree(rng, table_, tree, features, 63, 1'b0);
    end
    overflow = model.layout(table_, row_lo, row_hi, leaf_lo, leaf_hi, rng);
    while (overflow >= 0) begin
      model.prune(overflow);
      overflow = model.layout(table_, row_lo, row_hi, leaf_lo, leaf_hi, rng);
    end
  endfunction

  // Spread the lanes of every row of a bank over twice as many rows
  function void split_rows(ud_model model, int bank);
    ud_row rows[$];
    foreach (model.bank_rows[bank][r]) begin
      ud_row first = model.bank_rows[bank][r];
      ud_row second = new();
      int keep = (first.nlanes + 1) / 2;
      second.ntrees = first.ntrees;
      for (int k = 0; k < 4; k++) begin
        second.hdr_valid[k] = first.hdr_valid[k];
        second.hdr_slot[k]  = first.hdr_slot[k];
      end
      for (int l = keep; l < first.nlanes; l++) begin
        second.lane[second.nlanes] = first.lane[l];
        second.nlanes++;
        first.lane[l] = '0;
      end
      first.nlanes = keep;
      rows.push_back(first);
      rows.push_back(second);
    end
    model.bank_rows[bank] = rows;
    model.row_count[bank] = rows.size();
    foreach (rows[r]) rows[r].index = model.row_first[bank] + r;
  endfunction

  // Load a model that breaks a placement rule on purpose, patch table entries, then commit
  task install_unchecked(ud_model model, longint unsigned patch_addr[$] = {},
                         longint unsigned patch_data[$] = {});
    model.slot = env.reference.shadow_slot(model.tenant);
    env.load_model(model);
    if (patch_addr.size() != 0) env.host.load_tables(patch_addr, patch_data);
    env.commit(model.tenant);
    env.log.info($sformatf(
                 "model with a planted fault committed: tenant %0d slot %0d, %0d trees",
                 model.tenant,
                 model.slot,
                 model.trees.size()
                 ));
  endtask

  task read_fault(int tenant, output int unsigned fault, output int unsigned address);
    env.read_reg(env.tenant_reg(tenant, TenFault), fault);
    env.read_reg(env.tenant_reg(tenant, TenFaultAddr), address);
  endtask

  task expect_fault(int tenant, int cause, int unsigned address);
    int unsigned fault;
    int unsigned fault_address;
    read_fault(tenant, fault, fault_address);
    env.log.info($sformatf(
                 "tenant %0d: FAULT 0x%08h FAULT_ADDR 0x%04h, expected cause %0d address 0x%04h",
                 tenant,
                 fault,
                 fault_address,
                 cause,
                 address
                 ));
    env.log.check(fault[31] && fault[2:0] == 3'(cause), $sformatf(
                  "tenant %0d: FAULT 0x%08h, expected latched cause %0d", tenant, fault, cause));
    env.log.check_equal(fault_address, address, $sformatf("FAULT_ADDR[%0d]", tenant));
  endtask

  task expect_no_fault(int tenant);
    int unsigned fault;
    int unsigned fault_address;
    read_fault(tenant, fault, fault_address);
    env.log.check(fault == 0 && fault_address == 0, $sformatf(
                  "tenant %0d: FAULT 0x%08h FAULT_ADDR 0x%04h, expected no fault",
                  tenant,
                  fault,
                  fault_address
                  ));
  endtask

  task expect_irq_status(int unsigned expected);
    int unsigned status;
    env.read_reg(RegIrqStatus, status);
    env.log.check_equal(status & 32'hFF, expected, "IRQ_STATUS");
  endtask

  task expect_irq(bit level, string when);
    repeat (2) @(posedge env.vif.clk);
    env.log.check(env.vif.irq === level, $sformatf(
                  "irq is %b %s, expected %b", env.vif.irq, when, level));
  endtask

  // Counters of a faulted tenant. Whether messages that start while the tenant is faulted count
  // as subscribed is left open, so both readings are taken and the one seen is printed.
  task check_faulted_counters(int tenant, int unsigned drops, int unsigned subscribed_lo,
                              int unsigned subscribed_hi);
    int unsigned subscribed;
    int unsigned drop_fault;
    env.wait_retired('{tenant});
    env.read_reg(env.tenant_reg(tenant, TenSubscribed), subscribed);
    env.read_reg(env.tenant_reg(tenant, TenDropFault), drop_fault);
    env.log.info($sformatf(
                 "tenant %0d: SUBSCRIBED %0d (%0d if faulted starts count, else %0d), DROP_FAULT %0d (expected %0d)",
                 tenant,
                 subscribed,
                 subscribed_hi,
                 subscribed_lo,
                 drop_fault,
                 drops
                 ));
    env.log.check_equal(drop_fault, drops, $sformatf("DROP_FAULT[%0d]", tenant));
    env.log.check(subscribed >= subscribed_lo && subscribed <= subscribed_hi, $sformatf(
                  "SUBSCRIBED[%0d] is %0d, expected %0d to %0d",
                  tenant,
                  subscribed,
                  subscribed_lo,
                  subscribed_hi
                  ));
    env.expect_reg(env.tenant_reg(tenant, TenDecisions), 32'(env.board.decisions[tenant]),
                   $sformatf("DECISIONS[%0d]", tenant));
    env.expect_reg(env.tenant_reg(tenant, TenDropOverflow), 0, $sformatf(
                   "DROP_OVERFLOW[%0d]", tenant));
  endtask

  // Send messages of one type in frames of up to eight, and return how many were sent
  function int send_typed(ud_field_table table_, ud_model hint, int msg_type, int count);
    bytes_t messages[$];
    for (int n = 0; n < count; n++)
    messages.push_back(built_message(table_, hint, msg_type, int'(rng.range(48, 96))));
    env.send_messages(messages, int'(rng.range(96, 600)));
    return count;
  endfunction

  // Isolation of a latency tenant from a bursting and from saturating tenants

  // One run of the isolation test on a fresh reset, with the given tenants enabled
  task isolation_run(int run, ud_field_table table_, ud_model models[NumTenants],
                     bit enable[NumTenants], int latency_tenant, int part[NumTenants][6],
                     int slots[NumTenants][$], bytes_t frames[$], int burst_frames[$],
                     int burst_gap[$], int burst_phase[$], output int phase_seen[$],
                     output ud_tb_rec records[$]);
    longint unsigned release_cycle;
    int next = 0;
    int listed[$];

    env.reset_dut(8);
    release_cycle = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);

    // Partitions, wheels and models of every tenant of this run
    foreach (models[t]) begin
      if (models[t] == null) continue;
      setup_partition(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5]);
      own_wheel_slots(t, slots[t]);
      install(models[t], table_);
      if (enable[t]) begin
        env.enable_tenant(t, 1'b1);
        listed.push_back(t);
      end
    end
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    env.log.info($sformatf(
                 "run %0d: %0d tenants enabled, %0d bursts", run, listed.size(), burst_frames.size()
                 ));

    // Bursts after idle gaps, each started at a fixed wheel phase
    phase_seen.delete();
    foreach (burst_frames[i]) begin
      ud_tb_frame first;
      env.feed.wait_idle();
      repeat (burst_gap[i]) @(posedge env.vif.clk);
      while ((env.vif.cycle - release_cycle) % 32 != longint'(burst_phase[i]))
      @(posedge env.vif.clk);
      @(negedge env.vif.clk);
      for (int f = 0; f < burst_frames[i]; f++) begin
        ud_tb_frame frame = env.send_frame(frames[next]);
        if (f == 0) first = frame;
        next++;
      end
      while (first.beat_cycle.size() == 0) @(posedge env.vif.clk);
      phase_seen.push_back(int'((first.beat_cycle[0] - release_cycle) % 32));
      if (i % 8 == 7) env.log.info($sformatf("run %0d: %0d bursts sent", run, i + 1));
    end
    env.drain(600);
    env.check_counters(listed);
    env.board.report_latency(1'b0);
    records = env.board.history[latency_tenant];
  endtask

  // A latency tenant in one slot of every eight, alone, beside a bursting tenant, then beside
  // six more saturating tenants. Its records must not change and its worst case must stay put.
  task test_isolation_burst();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model none[NumTenants];
    bit enable[NumTenants];
    int slots[NumTenants][$];
    int part[NumTenants][6];
    int early[$];
    int wide[$];
    bytes_t frames[$];
    int burst_frames[$];
    int burst_gap[$];
    int burst_phase[$];
    int phase_seen[3][$];
    ud_tb_rec records[3][$];
    longint latency_max[3];
    real latency_mean[3];
    int a = 5;
    int b = 2;
    int others[$] = '{0, 1, 3, 4, 6, 7};
    int msg_type = 9;
    int late_a = 8;
    int late_b = 9;

    budget(400000);
    env.start();

    // Fields: early ones, one late field per wheel tenant, more for the saturating tenants
    table_.set_field(msg_type, 0, 2, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 1, 5, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, 2, 8, 4, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 3, 13, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 4, 17, 3, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 5, 22, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, late_a, 60, 4, 1'b0, 1'b0);
    table_.set_field(msg_type, late_b, 56, 4, 1'b0, 1'b0);
    for (int f = 0; f < 6; f++) begin
      table_.set_field(msg_type, 10 + f, 26 + 5 * f, int'(rng.range(1, 4)), rng.chance(50),
                       rng.chance(50));
      early.push_back(f);
      wide.push_back(f);
      wide.push_back(10 + f);
    end
    wide.push_back(late_a);
    wide.push_back(late_b);

    // Latency tenant and bursting tenant: four depth-3 trees per bank in one row rooted on the
    // late field, so every row waits for the last referenced beat
    foreach (models[t]) models[t] = null;
    for (int m = 0; m < 2; m++) begin
      int t = (m == 0) ? a : b;
      int late = (m == 0) ? late_a : late_b;
      ud_model model = blank_model(t, msg_type, m == 0 ? 4 : 3);
      for (int s = 4 * m; s < 4 * m + 4; s++) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          ud_tree tree = model.add_tree(8 * s + bank, 3, (s + bank) % model.nout);
          full_tree(model, table_, tree, early);
          tree.set_node(1, late, model.random_threshold(rng, table_, late, 1'b0));
        end
      end
      part[t] = '{m, m, 4 * m, 4 * m + 3, 64 * m, 64 * m + 63};
      void'(model.layout(table_, m, m, 64 * m, 64 * m + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(model.row_count[bank] == 1, $sformatf(
                    "tenant %0d bank %0d holds %0d rows, expected 1", t, bank, model.row_count[bank]
                    ));
      models[t] = model;
    end
    slots[a] = '{0, 8, 16, 24};
    slots[b] = '{4, 12, 20, 28};

    // Saturating tenants: a full depth-6 tree per bank spread over four rows, no wheel slots
    foreach (others[k]) begin
      int t = others[k];
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = model.add_tree(8 * (8 + k) + bank, 6, int'(rng.range(0, model.nout - 1)));
        full_tree(model, table_, tree, wide);
      end
      part[t] = '{2 + 5 * k, 6 + 5 * k, 8 + k, 8 + k, 128 + 64 * k, 191 + 64 * k};
      void'(model.layout(table_, 2 + 5 * k, 3 + 5 * k, 128 + 64 * k, 191 + 64 * k, rng));
      for (int bank = 0; bank < NumBanks; bank++) split_rows(model, bank);
      models[t] = model;
    end
    env.board.overflow_ok = '{default: 1'b1};
    env.board.overflow_ok[a] = 1'b0;
    env.board.overflow_ok[b] = 1'b0;

    // Bursts of 64- to 72-byte messages, one wheel phase each
    for (int i = 0; i < 32; i++) begin
      int count = int'(rng.range(1, 2));
      burst_frames.push_back(count);
      burst_gap.push_back(int'(rng.range(40, 90)));
      burst_phase.push_back((5 * i) % 32);
      for (int f = 0; f < count; f++) begin
        bytes_t payload;
        int per_frame = int'(rng.range(4, 18));
        for (int n = 0; n < per_frame; n++) begin
          bytes_t message = built_message(table_, models[a], msg_type, int'(rng.range(64, 72)));
          foreach (message[j]) payload.push_back(message[j]);
        end
        frames.push_back(payload);
      end
    end
    env.sink.ready_pct = 100;

    // Run 1 alone, run 2 with the bursting tenant, run 3 with everyone
    for (int run = 0; run < 3; run++) begin
      ud_model loaded[NumTenants];
      foreach (enable[t]) begin
        enable[t] = (t == a) || (t == b && run > 0) || (run == 2);
        loaded[t] = (t == a || t == b || run == 2) ? models[t] : null;
      end
      isolation_run(run + 1, table_, loaded, enable, a, part, slots, frames, burst_frames,
                    burst_gap, burst_phase, phase_seen[run], records[run]);
      latency_max[run] = env.board.latency_max[a];
      latency_mean[run] = env.board.latency_count[a] == 0 ? 0.0 :
          real'(env.board.latency_sum[a]) / real'(env.board.latency_count[a]);
      if (run == 2)
        foreach (others[k])
        env.log.info($sformatf(
                     "run 3: saturating tenant %0d got %0d records and %0d overflow drops",
                     others[k],
                     env.board.decisions[others[k]],
                     env.board.dropped[others[k]]
                     ));
    end

    // Compare the runs
    for (int run = 1; run < 3; run++) begin
      int differ = 0;
      longint worst_step = 0;
      foreach (phase_seen[0][i])
      env.log.check(
          i < phase_seen[run].size() && phase_seen[run][i] == phase_seen[0][i], $sformatf(
          "testbench: burst %0d of run %0d starts at another wheel phase than in run 1", i, run + 1
          ));
      env.log.check_equal(records[run].size(), records[0].size(), $sformatf(
                          "records of tenant %0d in run %0d against run 1", a, run + 1));
      foreach (records[0][i]) begin
        if (i >= records[run].size()) break;
        if (records[run][i].tdata != records[0][i].tdata ||
            records[run][i].tuser != records[0][i].tuser ||
            records[run][i].tdest != records[0][i].tdest) begin
          differ++;
          if (differ <= 4)
            env.log.error($sformatf(
                          "run %0d record %0d differs from run 1\n    run %0d %s\n    run 1 %s",
                          run + 1,
                          i,
                          run + 1,
                          records[run][i].image(),
                          records[0][i].image()
                          ));
        end
        if (records[run][i].latency - records[0][i].latency > worst_step)
          worst_step = records[run][i].latency - records[0][i].latency;
      end
      env.log.info($sformatf(
                   "run %0d: %0d of %0d records of tenant %0d differ from run 1, largest latency increase of one record %0d cycles",
                   run + 1,
                   differ,
                   records[run].size(),
                   a,
                   worst_step
                   ));
    end

    // Report the figures against the targets
    for (int run = 0; run < 3; run++) begin
      string what = run == 0 ? "alone" : run == 1 ? "with a bursting tenant" :
          "with seven other tenants, six saturating";
      env.log.info($sformatf(
                   "run %0d, tenant %0d %s: worst latency %0d cycles, mean %0.2f (targets: 24%s)",
                   run + 1,
                   a,
                   what,
                   latency_max[run],
                   latency_mean[run],
                   run == 0 ? "" : $sformatf(
                       ", run 1 + 2 = %0d", latency_max[0] + 2
                   )
                   ));
      env.log.check(latency_max[run] <= LatencyTarget, $sformatf(
                    "run %0d: worst latency of tenant %0d is %0d cycles, above %0d",
                    run + 1,
                    a,
                    latency_max[run],
                    LatencyTarget
                    ));
      if (run > 0)
        env.log.check(latency_max[run] <= latency_max[0] + 2, $sformatf(
                      "run %0d: worst latency of tenant %0d is %0d cycles, more than two above %0d alone",
                      run + 1,
                      a,
                      latency_max[run],
                      latency_max[0]
                      ));
    end
  endtask

  // A row with a node on a field outside the feature mask faults its tenant alone
  task test_fault_feature();
    ud_field_table table_ = new();
    ud_model bad;
    ud_model good;
    ud_model other;
    ud_tree tree;
    int features[$];
    int ids[$];
    int f_tenant = 3;
    int g_tenant = 6;
    int msg_type = 4;
    int outside = 5;
    int unsigned address;
    int drops = 0;
    int sent = 0;
    int unsigned status;

    budget(300000);
    bring_up();
    for (int f = 0; f < 8; f++) add_random_field(table_, msg_type, f, 2 + 5 * f);
    for (int f = 0; f < 4; f++) features.push_back(f);
    env.setup_tenant(f_tenant, 0, 15, 0, 7, 0, 255, 0, 15);
    env.setup_tenant(g_tenant, 16, 31, 8, 15, 256, 511, 16, 31);
    env.write_field_table(table_);
    env.enable_tenant(f_tenant, 1'b1);
    env.enable_tenant(g_tenant, 1'b1);
    env.host.write(RegIrqMask, 0);

    // Bystander on every field of the type
    other = blank_model(g_tenant, msg_type, 3);
    for (int s = 8; s < 16; s++)
      for (int bank = 0; bank < NumBanks; bank += 3) ids.push_back(8 * s + bank);
    begin
      int all[$];
      for (int f = 0; f < 8; f++) all.push_back(f);
      grow_trees(other, table_, ids, 5, all, 16, 31, 256, 511);
    end
    install(other, table_);

    // Faulting model: tree 1 in bank 1 has a node on field 5, which its mask leaves out
    bad  = blank_model(f_tenant, msg_type, 2);
    tree = bad.add_tree(0, 3, 0);
    full_tree(bad, table_, tree, features);
    tree = bad.add_tree(1, 2, 1);
    tree.set_node(1, 0, bad.random_threshold(rng, table_, 0, 1'b0));
    tree.set_node(2, 1, bad.random_threshold(rng, table_, 1, 1'b0));
    tree.set_node(3, outside, bad.random_threshold(rng, table_, outside, 1'b0));
    for (int pos = 4; pos < 8; pos++) tree.set_leaf(pos, shortint'(rng.irange(-900, 900)));
    tree = bad.add_tree(9, 3, 1);
    full_tree(bad, table_, tree, features);
    void'(bad.layout(table_, 0, 7, 0, 127, rng));
    bad.feature_mask[outside] = 1'b0;
    address = 32 * 1 + bad.bank_rows[1][0].index;
    env.log.check(bad.row_count[1] == 1, "testbench: the faulting tree takes more than one row");
    install_unchecked(bad);
    env.read_reg(env.tenant_reg(f_tenant, TenStatus), status);
    env.log.check(status[10:8] == 0, $sformatf("STATUS 0x%08h, commit not accepted", status));
    expect_irq_status(0);
    expect_no_fault(f_tenant);
    expect_no_fault(g_tenant);

    // One message: the row faults when it becomes the next row of bank 1
    env.log.info("part 1: one message on the faulting model, irq masked");
    env.reference.set_fault(f_tenant, 1'b1);
    sent += send_typed(table_, bad, msg_type, 1);
    env.drain();
    drops += 1;
    expect_fault(f_tenant, 4, address);
    expect_no_fault(g_tenant);
    expect_irq_status(32'(1) << f_tenant);
    expect_irq(1'b0, "with the fault masked");
    env.host.write(RegIrqMask, 32'(1) << f_tenant);
    expect_irq(1'b1, "after IRQ_MASK enables the faulted tenant");
    check_faulted_counters(f_tenant, drops, 1, sent);

    // More traffic while faulted: dropped and counted, the bystander decides
    env.log.info("part 2: traffic while faulted");
    sent += send_typed(table_, other, msg_type, 40);
    env.drain();
    drops += 40;
    expect_fault(f_tenant, 4, address);
    check_faulted_counters(f_tenant, drops, 1, sent);

    // Clear: the cause and address go, irq falls
    env.log.info("part 3: clear FAULT, the model still has the bad row");
    env.host.write(env.tenant_reg(f_tenant, TenFault), 32'h8000_0000);
    expect_no_fault(f_tenant);
    expect_irq_status(0);
    expect_irq(1'b0, "after the fault is cleared");

    // Messages after the clear run again, so the same row faults again
    sent += send_typed(table_, bad, msg_type, 3);
    env.drain();
    drops += 3;
    expect_fault(f_tenant, 4, address);
    expect_irq(1'b1, "after the second fault");
    check_faulted_counters(f_tenant, drops, 2, sent);

    // Commit a clean model while faulted, then clear: later messages decide
    env.log.info("part 4: commit a clean model, clear FAULT, resume");
    good = blank_model(f_tenant, msg_type, 4);
    ids.delete();
    for (int s = 2; s < 8; s++)
      for (int bank = 0; bank < NumBanks; bank += 2) ids.push_back(8 * s + bank);
    grow_trees(good, table_, ids, 5, features, 8, 15, 128, 255);
    install(good, table_);
    env.host.write(env.tenant_reg(f_tenant, TenFault), 32'h8000_0000);
    env.reference.set_fault(f_tenant, 1'b0);
    expect_no_fault(f_tenant);
    expect_irq(1'b0, "after the second clear");
    sent += send_typed(table_, good, msg_type, 60);
    env.drain();
    expect_no_fault(f_tenant);
    expect_no_fault(g_tenant);
    expect_irq_status(0);
    env.log.info($sformatf(
                 "tenant %0d resumed with %0d decisions", f_tenant, env.board.decisions[f_tenant]));
    env.log.check(env.board.decisions[f_tenant] == env.reference.decisions[f_tenant],
                  "faulted tenant did not resume after the clear");
    check_faulted_counters(f_tenant, drops, 2 + env.reference.subscribed[f_tenant],
                           drops + env.reference.subscribed[f_tenant]);
    env.host.write(RegIrqMask, 0);
    finish_traffic('{g_tenant});
  endtask

  // A message dropped for an absent field must leave its context clean for the next one
  task test_truncated_reuse();
    ud_field_table table_ = new();
    ud_model model;
    int t = 4;
    int msg_type = 7;
    int early[$] = '{0, 2};
    int patterns = 120;

    budget(300000);
    bring_up();
    table_.set_field(msg_type, 0, 2, 2, 1'b0, 1'b0);
    table_.set_field(msg_type, 2, 4, 1, 1'b0, 1'b0);
    table_.set_field(msg_type, 1, 20, 2, 1'b0, 1'b0);
    table_.set_field(msg_type, 3, 40, 4, 1'b1, 1'b1);
    setup_single(t, table_);

    // Four early rows per bank, then one row that also needs fields 1 and 3
    model = blank_model(t, msg_type, 4);
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int s = 0; s < 8; s++) begin
        ud_tree tree = model.add_tree(8 * s + bank, 4, (s + bank) % 4);
        full_tree(model, table_, tree, early);
      end
      for (int s = 8; s < 12; s++) begin
        ud_tree tree = model.add_tree(8 * s + bank, 3, s % 4);
        int late[$] = '{0, 1, 2, 3};
        full_tree(model, table_, tree, late);
        tree.set_node(1, 1 + 2 * (s % 2), model.random_threshold(rng, table_, 1 + 2 * (s % 2), 1'b0
                      ));
      end
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    env.log.info($sformatf(
                 "rows per bank: %0d %0d %0d %0d %0d %0d %0d %0d",
                 model.row_count[0],
                 model.row_count[1],
                 model.row_count[2],
                 model.row_count[3],
                 model.row_count[4],
                 model.row_count[5],
                 model.row_count[6],
                 model.row_count[7]
                 ));
    install(model, table_);

    // Short message A with field 1 absent, then B to E of 64 bytes
    for (int n = 0; n < patterns; n++) begin
      bytes_t payload;
      bytes_t message;
      int short_length = rng.chance(70) ? 16 : int'(rng.range(8, 21));
      bit opposite = rng.chance(70);
      int lead = int'(rng.range(0, 3));
      for (int m = 0; m < lead; m++) begin
        message = built_message(table_, model, msg_type, 64);
        foreach (message[i]) payload.push_back(message[i]);
      end

      // A: keys above every threshold, so its early nodes are false
      message = built_message(table_, model, msg_type, short_length);
      if (opposite) begin
        table_.place_key(message, msg_type, 0, 32'hFFFF);
        if (short_length > 4) table_.place_key(message, msg_type, 2, 32'hFF);
      end
      foreach (message[i]) payload.push_back(message[i]);

      // B to E: keys at the bottom for B, so a stale clear would show
      for (int m = 0; m < 4; m++) begin
        message = built_message(table_, model, msg_type, 64);
        if (opposite && m == 0) begin
          table_.place_key(message, msg_type, 0, 0);
          table_.place_key(message, msg_type, 2, 0);
        end
        foreach (message[i]) payload.push_back(message[i]);
      end
      void'(env.send_frame(payload));
      if (rng.chance(30)) env.feed.wait_idle();
      if (n % 40 == 39) env.log.info($sformatf("%0d patterns sent", n + 1));
    end
    finish_traffic('{t});
    env.log.info($sformatf(
                 "%0d short messages dropped for an absent field, %0d decisions matched",
                 env.reference.drop_truncated[t],
                 env.board.matched[t]
                 ));
    env.log.check(env.reference.drop_truncated[t] == patterns,
                  "testbench: not every short message lacks field 1");
  endtask

  // Row headers naming foreign tree slots and leaf addresses past the partition fault alone
  task test_fault_partition();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model second;
    int features[$];
    int ids[$];
    int repoint = 1;
    int extra = 7;
    int leaf_tenant = 0;
    int wrap_tenant = 2;
    int good = 5;
    int tenants[$] = '{repoint, extra, leaf_tenant, wrap_tenant, good};
    int msg_type = 12;
    int unsigned address[NumTenants];
    int unsigned phase1;
    int unsigned phase2;
    longint unsigned patch_addr[$];
    longint unsigned patch_data[$];
    ud_tree leaf_tree;
    ud_tree wrap_tree;
    bytes_t first[$];

    budget(300000);
    bring_up();
    for (int f = 0; f < 8; f++) begin
      add_random_field(table_, msg_type, f, 2 + 5 * f);
      features.push_back(f);
    end
    env.write_field_table(table_);
    env.setup_tenant(repoint, 0, 5, 0, 2, 0, 99, 0, 5);
    env.setup_tenant(extra, 6, 11, 3, 5, 100, 199, 6, 11);
    env.setup_tenant(leaf_tenant, 12, 17, 6, 8, 200, 299, 12, 17);
    env.setup_tenant(wrap_tenant, 18, 23, 9, 11, 448, 511, 18, 23);
    env.setup_tenant(good, 24, 31, 12, 15, 300, 447, 24, 31);
    foreach (tenants[i]) env.enable_tenant(tenants[i], 1'b1);
    env.host.write(RegIrqMask, 32'hFF);

    // Bystander with trees in every slot of its range
    models[good] = blank_model(good, msg_type, 4);
    for (int s = 12; s < 16; s++)
      for (int bank = 0; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(models[good], table_, ids, 5, features, 24, 31, 300, 447);
    install(models[good], table_);

    // Leaf tenant, first model: clean, in slot 6
    models[leaf_tenant] = blank_model(leaf_tenant, msg_type, 3);
    ids.delete();
    for (int bank = 0; bank < NumBanks; bank++) ids.push_back(48 + bank);
    grow_trees(models[leaf_tenant], table_, ids, 4, features, 12, 14, 200, 249);
    install(models[leaf_tenant], table_);

    // Cause 2 by a header entry pointed at the bystander's slot 13
    models[repoint] = blank_model(repoint, msg_type, 2);
    ids.delete();
    for (int s = 0; s < 3; s++)
      for (int bank = 0; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(models[repoint], table_, ids, 3, features, 0, 5, 0, 99);
    models[repoint].bank_rows[3][0].hdr_slot[0] = 13;
    address[repoint] = 32 * 3 + models[repoint].bank_rows[3][0].index;
    install_unchecked(models[repoint]);

    // Cause 2 by an extra header entry that no lane selects, naming slot 14
    models[extra] = blank_model(extra, msg_type, 3);
    ids.delete();
    for (int s = 3; s < 6; s++)
      for (int bank = 0; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(models[extra], table_, ids, 3, features, 6, 11, 100, 199);
    begin
      ud_row row = models[extra].bank_rows[5][0];
      env.log.check(row.ntrees < 4, "testbench: no free header entry in bank 5");
      row.hdr_valid[row.ntrees] = 1'b1;
      row.hdr_slot[row.ntrees]  = 14;
      row.ntrees++;
      address[extra] = 32 * 5 + row.index;
    end
    install_unchecked(models[extra]);
    expect_irq_status(0);

    // Phase 1: both header faults, two bystanders
    env.log.info("phase 1: header entries outside the slot range");
    env.reference.set_fault(repoint, 1'b1);
    env.reference.set_fault(extra, 1'b1);
    phase1 = send_typed(table_, models[good], msg_type, 60);
    env.drain();
    expect_fault(repoint, 2, address[repoint]);
    expect_fault(extra, 2, address[extra]);
    expect_no_fault(leaf_tenant);
    expect_no_fault(wrap_tenant);
    expect_no_fault(good);
    expect_irq_status((32'(1) << repoint) | (32'(1) << extra));
    expect_irq(1'b1, "with two faults unmasked");
    check_faulted_counters(repoint, phase1, 1, phase1);
    check_faulted_counters(extra, phase1, 1, phase1);
    env.check_counters('{good, leaf_tenant});

    // Cause 3 by a tree entry whose leaf base lies in the bystander's leaf range
    second = blank_model(leaf_tenant, msg_type, 3);
    ids.delete();
    for (int bank = 0; bank < NumBanks; bank++) ids.push_back(56 + bank);
    for (int bank = 0; bank < NumBanks; bank += 2) ids.push_back(64 + bank);
    grow_trees(second, table_, ids, 3, features, 15, 17, 250, 299);
    leaf_tree = second.find_tree(58);
    leaf_tree.depth = 1;
    for (int p = 2; p < 64; p++) leaf_tree.is_node[p] = 1'b0;
    leaf_tree.is_node[1] = 1'b1;
    void'(second.layout(table_, 15, 17, 250, 299, rng));
    patch_addr.push_back(64'h10000 + 8 * (16 * 2 + 7));
    patch_data.push_back({37'd0, 3'd1, 5'd0, 3'(leaf_tree.cls), 7'd0, 9'd320});
    install_unchecked(second, patch_addr, patch_data);

    // Cause 3 by a leaf base of 511 whose right leaf is word 512
    models[wrap_tenant] = blank_model(wrap_tenant, msg_type, 2);
    ids.delete();
    for (int s = 9; s < 12; s++)
      for (int bank = 0; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(models[wrap_tenant], table_, ids, 3, features, 18, 23, 448, 511);
    wrap_tree = models[wrap_tenant].find_tree(75);
    wrap_tree.depth = 1;
    for (int p = 2; p < 64; p++) wrap_tree.is_node[p] = 1'b0;
    wrap_tree.is_node[1] = 1'b1;
    void'(models[wrap_tenant].layout(table_, 18, 23, 448, 511, rng));
    patch_addr.delete();
    patch_data.delete();
    patch_addr.push_back(64'h10000 + 8 * (16 * 3 + 9));
    patch_data.push_back({37'd0, 3'd1, 5'd0, 3'(wrap_tree.cls), 7'd0, 9'd511});
    install_unchecked(models[wrap_tenant], patch_addr, patch_data);

    // First message of phase 2 takes the left leaf of one tree and the right leaf of the other
    begin
      bytes_t message = built_message(table_, models[good], msg_type, 64);
      bit [31:0] leaf_key;
      bit [31:0] wrap_key;
      table_.place_key(message, msg_type, leaf_tree.feature[1], ud_key_lo(
                       table_.width(
                           msg_type, leaf_tree.feature[1]
                       ),
                       table_.is_signed(
                           msg_type, leaf_tree.feature[1])
                       ));
      table_.place_key(message, msg_type, wrap_tree.feature[1], ud_key_hi(
                       table_.width(
                           msg_type, wrap_tree.feature[1]
                       ),
                       table_.is_signed(
                           msg_type, wrap_tree.feature[1])
                       ));
      leaf_key = table_.read_key(message, msg_type, leaf_tree.feature[1]);
      wrap_key = table_.read_key(message, msg_type, wrap_tree.feature[1]);
      address[leaf_tenant] = (2 << 11) | (1 << 10) | (320 + (leaf_key > leaf_tree.threshold[1]));
      address[wrap_tenant] = (3 << 11) | (1 << 10) | (511 + (wrap_key > wrap_tree.threshold[1]));
      env.log.check(wrap_key > wrap_tree.threshold[1], "testbench: right leaf not taken");
      first.push_back(message);
    end

    // Phase 2: both leaf faults, the header faults still latched
    env.log.info("phase 2: leaf addresses outside the leaf range and past word 511");
    env.reference.set_fault(leaf_tenant, 1'b1);
    env.reference.set_fault(wrap_tenant, 1'b1);
    env.send_messages(first, 64);
    phase2 = 1 + send_typed(table_, models[good], msg_type, 60);
    env.drain();
    expect_fault(repoint, 2, address[repoint]);
    expect_fault(extra, 2, address[extra]);
    expect_fault(leaf_tenant, 3, address[leaf_tenant]);
    expect_fault(wrap_tenant, 3, address[wrap_tenant]);
    expect_no_fault(good);
    expect_irq_status(
        (32'(1) << repoint) | (32'(1) << extra) | (32'(1) << leaf_tenant) |
                      (32'(1) << wrap_tenant));
    check_faulted_counters(repoint, phase1 + phase2, 1, phase1 + phase2);
    check_faulted_counters(extra, phase1 + phase2, 1, phase1 + phase2);
    check_faulted_counters(leaf_tenant, phase2, phase1 + 1, phase1 + phase2);
    check_faulted_counters(wrap_tenant, phase2, 1, phase2);
    env.host.write(RegIrqMask, 0);
    finish_traffic('{good});
  endtask
