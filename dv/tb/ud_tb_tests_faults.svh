  // Leaf fault tests, included in the test class

  // Partitions of the leaf fault tests: rows, tree slots, leaf words, and the bank of the trees
  localparam int LeafPairPart[8][7] = '{
      '{0, 3, 0, 3, 0, 63, 0},
      '{4, 7, 4, 7, 64, 127, 1},
      '{8, 11, 8, 11, 128, 191, 2},
      '{0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0},
      '{16, 31, 12, 15, 256, 511, 3},
      '{0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0}
  };

  // Tree slot of one of the two leaf trees of a tenant. Tree k sits in leaf sub-bank k, so both
  // trees of a message are read in the same cycle.
  function int leaf_pair_slot(int tenant, int index);
    return LeafPairPart[tenant][2] + index;
  endfunction

  // Two depth-1 trees on one key field, one in each leaf sub-bank of the tenant's own bank. The
  // violating tree (0 or 1, or -1 for none) starts its leaves at the last word of the leaf
  // range, so its right leaf is one word past it.
  function ud_model leaf_pair_model(int tenant, ud_field_table table_, int msg_type, int key_field,
                                    int violating);
    ud_model model = blank_model(tenant, msg_type, 2);
    int bank = LeafPairPart[tenant][6];
    ud_tree trees[2];
    for (int k = 0; k < 2; k++) begin
      trees[k] = model.add_tree(8 * leaf_pair_slot(tenant, k) + bank, 1, k);
      trees[k].set_node(1, key_field, ud_key_hi(table_.width(msg_type, key_field), 1'b0) - 32'd1);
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

  // FAULT_ADDR of the right leaf of a violating tree
  function int unsigned leaf_pair_address(int tenant, int index);
    return (32'(LeafPairPart[tenant][6]) << 11) | (32'(index) << 10) |
        32'(LeafPairPart[tenant][5] + 1);
  endfunction

  // First cycle in which a leaf tree asks its leaf sub-bank for an exit leaf, or -1
  function longint leaf_pair_exit(int tenant, int index);
    int bank = LeafPairPart[tenant][6];
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      for (int r = 0; r < ud_pkg::LeafReads; r++)
        if (s.exit_valid[bank][index][r] &&
            int'(s.exit_slot[bank][index][r]) == leaf_pair_slot(tenant, index))
          return longint'(s.cycle);
    end
    return -1;
  endfunction

  // First grant of a tenant's own bank and its first scoring admission, or -1
  function void leaf_pair_stages(int tenant, output longint grant, output longint admit);
    int bank = LeafPairPart[tenant][6];
    grant = -1;
    admit = -1;
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (grant < 0 && s.grant_valid[bank] && int'(s.grant_tenant[bank]) == tenant)
        grant = longint'(s.cycle);
      if (admit < 0 && s.admit[tenant]) admit = longint'(s.cycle);
    end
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
  // The beat cycles of the first frame are returned with the exit leaf requests.
  task leaf_pair_run(string label, ud_field_table table_, ud_model models[NumTenants],
                     int violating[NumTenants], bytes_t messages[$],
                     output ud_tb_rec records[NumTenants][$],
                     output longint exit_cycle[NumTenants][2],
                     output longint unsigned first_beats[$]);
    int listed[$];
    int faulted[$];
    int unsigned status_mask = 0;
    int first_frame;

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
      // Give each leaf tenant every slot of its bank, so that its row is granted in the cycle
      // it becomes ready whatever the wheel phase
      if (t != 5) for (int slot = 0; slot < 32; slot++) env.write_wheel(bank, slot, t, 1'b1);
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
    first_frame = env.next_frame;
    env.send_messages(messages, 512);
    env.drain();
    ud_tb_probe_pkg::recording = 1'b0;
    foreach (exit_cycle[t, k]) exit_cycle[t][k] = models[t] == null ? -1 : leaf_pair_exit(t, k);
    first_beats = env.feed.frames[first_frame].beat_cycle;

    // Faults, interrupt and counters
    foreach (faulted[i]) begin
      int t = faulted[i];
      expect_fault(t, 3, leaf_pair_address(t, violating[t]));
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
  // cycles apart. Tenants 0 to 2 have the same two-tree model shape in banks 0 to 2 and own
  // every slot of their bank. The violating tenants key their trees on fields in beats 1 to 4,
  // so their leaves are read as many cycles apart as their keys land. The other tenants'
  // records must not change.
  task test_fault_leaf_pair();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model clean[NumTenants];
    int violating[NumTenants];
    bytes_t messages[$];
    ud_tb_rec baseline[2][NumTenants][$];
    ud_tb_rec records[NumTenants][$];
    longint exit_cycle[NumTenants][2];
    longint unsigned first_beats[$];
    int key_field[5];
    int features[$];
    int ids[$];
    int msg_type = 6;
    int bystander = 5;
    // Violating tree and key beat of tenants 0 to 2, and the cycles between the violating reads
    int plan[4][7] = '{
        '{1, 0, -1, 1, 1, 0, 0},
        '{0, 0, -1, 1, 2, 0, 1},
        '{0, 1, -1, 3, 1, 0, 2},
        '{1, -1, 0, 1, 0, 4, 3}
    };

    budget(300000);
    env.start();

    // Fields, field 0 keying the clean leaf trees and fields 10 to 13 in beats 1 to 4
    table_.set_field(msg_type, 0, 2, 2, 1'b0, 1'b0);
    for (int f = 1; f < 10; f++) add_random_field(table_, msg_type, f, 6 + 5 * (f - 1));
    for (int f = 0; f < 10; f++) features.push_back(f);
    key_field[0] = 0;
    for (int beat = 1; beat < 5; beat++) begin
      key_field[beat] = 9 + beat;
      table_.set_field(msg_type, key_field[beat], 8 * beat + 2, 2, 1'b0, 1'b0);
    end

    // Bystander with trees in banks 3 to 7, clean leaf models for tenants 0 to 2
    clean[bystander] = blank_model(bystander, msg_type, 4);
    for (int s = 12; s < 16; s++)
      for (int bank = 3; bank < NumBanks; bank++) ids.push_back(8 * s + bank);
    grow_trees(clean[bystander], table_, ids, 5, features, 16, 31, 256, 511);
    for (int t = 0; t < 3; t++) clean[t] = leaf_pair_model(t, table_, msg_type, 0, -1);

    // Messages, the first taking the right leaf on every key field
    for (int n = 0; n < 40; n++) begin
      bytes_t message = built_message(table_, clean[bystander], msg_type, 64);
      if (n == 0)
        foreach (key_field[beat]) table_.place_key(message, msg_type, key_field[beat], 32'hFFFF);
      messages.push_back(message);
    end

    // Runs without the violating tenants: tenants 2 and 5, then 1 and 5
    for (int run = 0; run < 2; run++) begin
      foreach (models[t]) begin
        models[t] = (t == bystander || t == 2 - run) ? clean[t] : null;
        violating[t] = -1;
      end
      leaf_pair_run($sformatf("run %0d, tenants %0d and %0d alone", run + 1, 2 - run, bystander),
                    table_, models, violating, messages, baseline[run], exit_cycle, first_beats);
    end

    // Two violating tenants per run, the third with the same model shape kept clean
    foreach (plan[p]) begin
      string label = $sformatf("run %0d, violating reads %0d cycles apart", p + 3, plan[p][6]);
      int pair[$];
      int quiet = -1;
      int alone;
      longint land[3];
      longint expected;
      longint first;
      longint second;
      foreach (models[t]) begin
        violating[t] = t < 3 ? plan[p][t] : -1;
        models[t] = t == bystander ? clean[t] : null;
        if (t >= 3) continue;
        if (violating[t] >= 0) begin
          models[t] = leaf_pair_model(t, table_, msg_type, key_field[plan[p][3+t]], violating[t]);
          pair.push_back(t);
        end else begin
          models[t] = clean[t];
          quiet = t;
        end
      end
      alone = quiet == 2 ? 0 : 1;
      leaf_pair_run(label, table_, models, violating, messages, records, exit_cycle, first_beats);

      // Report each leaf tenant's key, grant, admission and exit leaf requests
      for (int t = 0; t < 3; t++) begin
        int key = violating[t] >= 0 ? key_field[plan[p][3+t]] : 0;
        string note = violating[t] >= 0 ? $sformatf(", tree %0d violates", violating[t]) : "";
        longint grant;
        longint admit;
        land[t] = longint'(first_beats[(table_.field_end(msg_type, key) - 1) / FeedBytes]);
        leaf_pair_stages(t, grant, admit);
        env.log.info($sformatf(
                     {"run %0d: tenant %0d key field %0d lands in cycle %0d, probe sees the ",
                      "grant in %0d, admission in %0d, exit leaf requests in %0d %0d%s"},
                     p + 3,
                     t,
                     key,
                     land[t],
                     grant,
                     admit,
                     exit_cycle[t][0],
                     exit_cycle[t][1],
                     note
                     ));
      end

      // Expect the reads as far apart as the keys' landings. Each row is granted to its slot
      // owner two cycles after its key lands, and no stage behind the banks makes one tenant's
      // message wait for another's, because the jobs and sub-banks are the tenants' own.
      expected = land[pair[1]] - land[pair[0]];
      env.log.check((expected < 0 ? -expected : expected) == longint'(plan[p][6]), $sformatf(
                    "testbench: the violating keys land %0d cycles apart, planned %0d",
                    expected,
                    plan[p][6]
                    ));
      first  = exit_cycle[pair[0]][violating[pair[0]]];
      second = exit_cycle[pair[1]][violating[pair[1]]];
      env.log.check(first >= 0 && second >= 0 && second - first == expected, $sformatf(
                    "testbench: the violating reads are not %0d cycles apart", plan[p][6]));
      leaf_pair_compare(label, quiet, baseline[alone][quiet], records[quiet]);
      leaf_pair_compare(label, bystander, baseline[alone][bystander], records[bystander]);
    end
  endtask
