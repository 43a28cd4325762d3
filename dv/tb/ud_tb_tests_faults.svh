  // Leaf fault tests, included in the test class

  // Partitions of the leaf fault tests: rows, tree slots, leaf words, and the bank of the trees
  localparam int LeafPairPart[NumTenants][7] = '{
      '{0, 3, 0, 3, 0, 63, 0},
      '{4, 7, 4, 7, 64, 127, 1},
      '{8, 11, 8, 11, 128, 191, 2},
      '{0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0},
      '{16, 31, 12, 15, 256, 511, 3},
      '{0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0}
  };

  // Tree slot of one of the two leaf trees of a tenant, both in leaf sub-bank 0
  function int leaf_pair_slot(int tenant, int index);
    return LeafPairPart[tenant][2] + 2 * index;
  endfunction

  // Two depth-1 trees on field 0 in leaf sub-bank 0 of the tenant's own bank. The violating tree
  // (0 or 1, or -1 for none) starts its leaves at the last word of the leaf range, so its right
  // leaf is one word past it.
  function ud_model leaf_pair_model(int tenant, ud_field_table table_, int msg_type, int violating);
    ud_model model = blank_model(tenant, msg_type, 2);
    int bank = LeafPairPart[tenant][6];
    ud_tree trees[2];
    for (int k = 0; k < 2; k++) begin
      trees[k] = model.add_tree(8 * leaf_pair_slot(tenant, k) + bank, 1, k);
      trees[k].set_node(1, 0, ud_key_hi(table_.width(msg_type, 0), 1'b0) - 32'd1);
      trees[k].set_leaf(2, shortint'(rng.irange(-900, 900)));
      trees[k].set_leaf(3, shortint'(rng.irange(-900, 900)));
    end
    void'(model.layout(
        table_,
        LeafPairPart[tenant][0],
        LeafPairPart[tenant][1],
        LeafPairPart[tenant][4],
        LeafPairPart[tenant][5],
        rng
    ));
    if (violating >= 0) trees[violating].leaf_base = LeafPairPart[tenant][5];
    return model;
  endfunction

  // FAULT_ADDR of the right leaf of a violating tree, in leaf sub-bank 0
  function int unsigned leaf_pair_address(int tenant);
    return (32'(LeafPairPart[tenant][6]) << 11) | 32'(LeafPairPart[tenant][5] + 1);
  endfunction

  // First cycle in which a leaf tree asks its leaf sub-bank for an exit leaf, or -1
  function longint leaf_pair_exit(int tenant, int index);
    int bank = LeafPairPart[tenant][6];
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (s.exit_valid[bank][0] && int'(s.exit_slot[bank][0]) == leaf_pair_slot(tenant, index))
        return longint'(s.cycle);
    end
    return -1;
  endfunction

  // Totals of a faulted tenant once its work has retired
  task expect_fault_totals(int tenant);
    int unsigned subscribed;
    int unsigned value;
    longint unsigned retired;
    env.read_reg(env.tenant_reg(tenant, TenSubscribed), subscribed);
    env.read_reg(env.tenant_reg(tenant, TenDecisions), value);
    retired = value;
    foreach (ud_tb_env::RetireRegs[k]) begin
      env.read_reg(env.tenant_reg(tenant, ud_tb_env::RetireRegs[k]), value);
      retired += value;
    end
    env.log.info($sformatf(
                 "tenant %0d: %0d records and drops, SUBSCRIBED %0d", tenant, retired, subscribed));
    env.log.check_equal(retired, subscribed, $sformatf(
                        "DECISIONS[%0d] and drops against SUBSCRIBED", tenant));
  endtask

  // One run on a fresh reset. Tenants with a model are enabled, the violating ones are marked
  // faulted in the reference before the first message, which is their first violating read.
  task leaf_pair_run(string label, ud_field_table table_, ud_model models[NumTenants],
                     int violating[NumTenants], bytes_t messages[$],
                     output ud_tb_rec records[NumTenants][$],
                     output longint exit_cycle[NumTenants][2]);
    int listed[$];
    int faulted[$];
    int unsigned status_mask = 0;

    env.reset_dut(8);
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.write_field_table(table_);
    env.host.write(RegIrqMask, 32'hFF);

    // Partitions, wheels and models
    foreach (models[t]) begin
      int bank = LeafPairPart[t][6];
      if (models[t] == null) continue;
      setup_partition(t, LeafPairPart[t][0], LeafPairPart[t][1], LeafPairPart[t][2],
                      LeafPairPart[t][3], LeafPairPart[t][4], LeafPairPart[t][5]);
      if (t != 5) for (int slot = 0; slot < 32; slot += 8) env.write_wheel(bank, slot, t, 1'b1);
      if (violating[t] >= 0) install_unchecked(models[t]);
      else install(models[t], table_);
      env.enable_tenant(t, 1'b1);
      if (violating[t] >= 0) begin
        faulted.push_back(t);
        status_mask |= 32'(1) << t;
      end else begin
        listed.push_back(t);
      end
    end
    foreach (env.board.history[t]) env.board.history[t].delete();
    expect_irq_status(0);

    // Traffic
    env.log.info($sformatf(
                 "%s: %0d messages, %0d violating tenants", label, messages.size(), faulted.size()
                 ));
    foreach (faulted[i]) env.reference.set_fault(faulted[i], 1'b1);
    env.feed.wait_idle();
    repeat (16) @(posedge env.vif.clk);
    ud_tb_probe_pkg::clear();
    ud_tb_probe_pkg::recording = 1'b1;
    env.send_messages(messages, 512);
    env.drain();
    ud_tb_probe_pkg::recording = 1'b0;
    foreach (exit_cycle[t, k]) exit_cycle[t][k] = models[t] == null ? -1 : leaf_pair_exit(t, k);

    // Faults, interrupt and counters
    foreach (faulted[i]) begin
      int t = faulted[i];
      expect_fault(t, 3, leaf_pair_address(t));
      check_faulted_counters(t, env.reference.fault_drops[t], 1, messages.size());
      expect_fault_totals(t);
    end
    foreach (listed[i]) expect_no_fault(listed[i]);
    expect_irq_status(status_mask);
    expect_irq(status_mask != 0, "with every fault unmasked");
    env.host.write(RegIrqMask, 0);
    env.check_counters(listed);
    foreach (records[t]) records[t] = env.board.history[t];
  endtask

  // Compare one tenant's records with those of the run without the violating tenants
  function void leaf_pair_compare(string label, int tenant, ud_tb_rec baseline[$],
                                  ud_tb_rec records[$]);
    int differ = 0;
    env.log.check_equal(records.size(), baseline.size(), $sformatf(
                        "%s: records of tenant %0d against the run without faults", label, tenant));
    foreach (baseline[i]) begin
      if (i >= records.size()) break;
      if (records[i].tdata != baseline[i].tdata || records[i].tuser != baseline[i].tuser ||
          records[i].tdest != baseline[i].tdest) begin
        differ++;
        if (differ <= 4)
          env.log.error($sformatf(
                        "%s: record %0d of tenant %0d differs\n    here %s\n    without faults %s",
                        label,
                        i,
                        tenant,
                        records[i].image(),
                        baseline[i].image()
                        ));
      end
    end
    env.log.info($sformatf(
                 "%s: %0d of %0d records of tenant %0d differ from the run without faults",
                 label,
                 differ,
                 records.size(),
                 tenant
                 ));
  endfunction

  // Two tenants reading leaves outside their leaf ranges in one cycle, and one, two and three
  // cycles apart. Tenants 0 to 2 have the same two-tree model in banks 0 to 2, and the tree
  // that violates sets when the read comes. The other tenants' records must not change.
  task test_fault_leaf_pair();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model clean[NumTenants];
    int violating[NumTenants];
    bytes_t messages[$];
    ud_tb_rec baseline[2][NumTenants][$];
    ud_tb_rec records[NumTenants][$];
    longint exit_cycle[NumTenants][2];
    int features[$];
    int ids[$];
    int msg_type = 6;
    int bystander = 5;
    // Violating tree of tenants 0 to 2 and the cycles between the two violating reads
    int plan[4][4] = '{'{1, 0, -1, 0}, '{0, 0, -1, 1}, '{0, 1, -1, 2}, '{0, -1, 1, 3}};

    budget(300000);
    env.start();

    // Fields, field 0 keying every leaf tree
    table_.set_field(msg_type, 0, 2, 2, 1'b0, 1'b0);
    for (int f = 1; f < 10; f++) add_random_field(table_, msg_type, f, 6 + 5 * (f - 1));
    for (int f = 0; f < 10; f++) features.push_back(f);

    // Bystander with trees in banks 3 to 7, clean leaf models for tenants 0 to 2
    clean[bystander] = blank_model(bystander, msg_type, 4);
    for (int s = 12; s < 16; s++)
      for (int bank = 3; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(clean[bystander], table_, ids, 5, features, 16, 31, 256, 511);
    for (int t = 0; t < 3; t++) clean[t] = leaf_pair_model(t, table_, msg_type, -1);

    // Messages, the first taking the right leaf of every leaf tree
    for (int n = 0; n < 40; n++) begin
      bytes_t message = built_message(table_, clean[bystander], msg_type, 64);
      if (n == 0) table_.place_key(message, msg_type, 0, 32'hFFFF);
      messages.push_back(message);
    end

    // Runs without the violating tenants: tenants 2 and 5, then 1 and 5
    for (int run = 0; run < 2; run++) begin
      foreach (models[t]) begin
        models[t] = (t == bystander || t == 2 - run) ? clean[t] : null;
        violating[t] = -1;
      end
      leaf_pair_run($sformatf("run %0d, tenants %0d and %0d alone", run + 1, 2 - run, bystander),
                    table_, models, violating, messages, baseline[run], exit_cycle);
    end

    // Two violating tenants per run, the third with the same model shape kept clean
    foreach (plan[p]) begin
      string label = $sformatf("run %0d, violating reads %0d cycles apart", p + 3, plan[p][3]);
      int pair[$];
      int quiet = -1;
      int alone;
      longint first;
      longint second;
      foreach (models[t]) begin
        violating[t] = t < 3 ? plan[p][t] : -1;
        models[t] = t == bystander ? clean[t] : null;
        if (t >= 3) continue;
        if (violating[t] >= 0) begin
          models[t] = leaf_pair_model(t, table_, msg_type, violating[t]);
          pair.push_back(t);
        end else begin
          models[t] = clean[t];
          quiet = t;
        end
      end
      alone = quiet == 2 ? 0 : 1;
      leaf_pair_run(label, table_, models, violating, messages, records, exit_cycle);
      for (int t = 0; t < 3; t++) begin
        string note = violating[t] >= 0 ? $sformatf(", tree %0d violates", violating[t]) : "";
        env.log.info($sformatf(
                     "run %0d: tenant %0d exit leaf requests in cycles %0d %0d%s",
                     p + 3,
                     t,
                     exit_cycle[t][0],
                     exit_cycle[t][1],
                     note
                     ));
      end
      first  = exit_cycle[pair[0]][violating[pair[0]]];
      second = exit_cycle[pair[1]][violating[pair[1]]];
      env.log.check(first >= 0 && second - first == longint'(plan[p][3]), $sformatf(
                    "testbench: the violating reads are not %0d cycles apart", plan[p][3]));
      leaf_pair_compare(label, quiet, baseline[alone][quiet], records[quiet]);
      leaf_pair_compare(label, bystander, baseline[alone][bystander], records[bystander]);
    end
  endtask
