  // Tenant inside its share beside seven oversized slot owners, one-beat messages

  localparam int OversizedRounds = 6;
  localparam int OversizedLead = 40;
  localparam int OversizedPairs = 150;
  localparam int OversizedBadPct = 20;

  // Fewest wheel slots a tenant owns in any eight consecutive slots of a bank, windows wrapping
  function int oversized_min_window(int owner[NumBanks][32], int bank, int t);
    int fewest = 8;
    for (int start = 0; start < 32; start++) begin
      int count = 0;
      for (int k = 0; k < 8; k++) if (owner[bank][(start + k) % 32] == t) count++;
      if (count < fewest) fewest = count;
    end
    return fewest;
  endfunction

  // Frame ids of a plan sent by the last admission_run
  function int oversized_first_id(int planned);
    return env.next_frame - planned;
  endfunction

  // Cycles of [from, to] in which each tenant was backlogged or had a queued entry
  function void oversized_backlog(longint unsigned from, longint unsigned to,
                                  output int backlogged[NumTenants], output int queued[NumTenants],
                                  output int total);
    total = 0;
    foreach (backlogged[t]) begin
      backlogged[t] = 0;
      queued[t] = 0;
    end
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (s.cycle < from || s.cycle > to) continue;
      total++;
      foreach (backlogged[t]) begin
        if (s.backlogged[t]) backlogged[t]++;
        if (s.queued[t]) queued[t]++;
      end
    end
  endfunction

  // One round: draw the models and the feed, run tenant 0 alone and with the others, and check
  // tenant 0 against its run alone. Returns whether the round missed a target.
  task oversized_round(int round, output bit missed, output longint worst[2], output int later);
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    int slot_owner[16];
    ud_tb_frame plan[$];
    ud_tb_rec records[2][$];
    int own_features[$];
    int other_features[$];
    int listed[$];
    int lead_beats = 0;
    int lead_gap;
    int planned;
    int bad_frames = 0;
    int short_messages = 0;
    int saturated = 0;
    int differ;
    longint worst_step;
    longint unsigned traffic_start[2];
    longint unsigned traffic_end[2];
    string name = $sformatf("round %0d", round);

    // Type 0: four little-endian fields in the one beat. Type 1: sixteen fields in 64 bytes.
    for (int f = 0; f < 4; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(0, f, int'(rng.range(2, 8 - width)), width, rng.chance(50), 1'b0);
      own_features.push_back(f);
      other_features.push_back(f);
    end
    for (int f = 0; f < 16; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(1, f, int'(rng.range(2, 64 - width)), width, rng.chance(50),
                       rng.chance(50));
    end

    // Wheel: tenant 0 owns slots i mod 8 below 2, the others slot i as 1 + i mod 7
    foreach (owner[b, i]) owner[b][i] = (i % 8 < 2) ? 0 : 1 + i % 7;

    // Tenant 0: complete depth-3 trees in tree slots 0 to 3 of every bank, one row per bank
    foreach (models[t]) models[t] = null;
    models[0] = blank_model(0, 0, int'(rng.range(2, 8)));
    for (int s = 0; s < 4; s++)
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = models[0].add_tree(8 * s + bank, 3, int'(rng.range(
                                          0, 32'(models[0].nout - 1))));
        full_tree(models[0], table_, tree, own_features);
      end
    part[0] = '{0, 3, 0, 3, 0, 63};
    void'(models[0].layout(table_, 0, 3, 0, 63, rng));
    for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(models[0].row_count[bank] == 1, $sformatf(
                    "testbench: %s: tenant 0 bank %0d holds %0d rows, expected 1", name, bank,
                    models[0].row_count[bank]));
    env.log.check(models[0].trees.size() == 32 && models[0].node_count() == 32 * 7, $sformatf(
                  "testbench: %s: tenant 0 has %0d trees and %0d nodes, expected 32 and 224",
                  name, models[0].trees.size(), models[0].node_count()));
    env.log.info($sformatf("%s: tenant 0: %0d trees, %0d nodes, %s", name,
                           models[0].trees.size(), models[0].node_count(),
                           row_summary(models[0])));

    // Tenants 1 to 7: 8 or 16 random trees of depth 3 to 5 on the fields both types share.
    // Tenants 1 to 5 have tree slots 2t + 2 and 2t + 3, tenants 6 and 7 slot t + 8.
    for (int t = 1; t < NumTenants; t++) begin
      int slot_lo = (t <= 5) ? 2 + 2 * t : 8 + t;
      int slot_count = (t <= 5) ? 2 : 1;
      int count = (slot_count == 2 && rng.chance(50)) ? 16 : 8;
      bit larger = 1'b0;
      string share = "";
      ud_model model = blank_model(t, 0, int'(rng.range(2, 8)));
      model.type_mask = 3;
      for (int bank = 0; bank < NumBanks; bank++)
        for (int k = 0; k < count / 8; k++) begin
          int s = (count == 16) ? slot_lo + k : slot_lo + int'(rng.range(0, slot_count - 1));
          ud_tree tree = model.add_tree(8 * s + bank, int'(rng.range(3, 5)), int'(rng.range(
                                        0, 32'(model.nout - 1))));
          model.grow_tree(rng, table_, tree, other_features, 63, 1'b0);
        end
      part[t] = '{4 * t, 4 * t + 2, slot_lo, slot_lo + slot_count - 1, 64 * t, 64 * t + 63};
      env.log.check(model.layout(table_, 4 * t, 4 * t + 2, 64 * t, 64 * t + 63, rng) < 0,
                    $sformatf("testbench: %s: tenant %0d needs more than three rows in a bank",
                              name, t));

      // The model must be larger than the tenant's share in at least one bank
      for (int bank = 0; bank < NumBanks; bank++) begin
        int fewest = oversized_min_window(owner, bank, t);
        if (model.row_count[bank] > fewest) larger = 1'b1;
        if (bank == 0) share = $sformatf("fewest slots in eight consecutive %0d", fewest);
      end
      env.log.check(larger, $sformatf(
                    "testbench: %s: tenant %0d's model fits its share in every bank", name, t));
      env.log.info($sformatf("%s: tenant %0d: %0d trees, %0d nodes, %s, %s", name, t,
                             model.trees.size(), model.node_count(), row_summary(model), share));
      models[t] = model;
    end
    env.board.overflow_ok = '{default: 1'b1};
    env.board.overflow_ok[0] = 1'b0;

    // Name the owner of every tree slot from the partitions
    foreach (slot_owner[s]) slot_owner[s] = -1;
    foreach (part[t]) for (int s = part[t][2]; s <= part[t][3]; s++) slot_owner[s] = t;

    // One frame of 40 type-1 messages, then pairs of a one-beat type-0 frame and a type-1 frame
    begin
      bytes_t payload;
      for (int m = 0; m < OversizedLead; m++) begin
        int length = rng.chance(50) ? 56 : 64;
        append_message(payload, built_message(table_, models[rng.range(1, 7)], 1, length));
        if (length == 56) short_messages++;
      end
      lead_beats = payload.size() / 8;
      plan.push_back(plan_frame(payload, 1'b0, 0));
    end
    lead_gap = (32 - lead_beats % 32) % 32;
    planned = lead_gap;
    for (int p = 0; p < OversizedPairs; p++) begin
      int length = rng.chance(50) ? 56 : 64;
      bit bad = rng.chance(OversizedBadPct);
      plan.push_back(plan_frame(built_message(table_, models[0], 0, 8), 1'b0,
                                (p == 0) ? lead_gap : 0));
      plan.push_back(plan_frame(built_message(table_, models[rng.range(1, 7)], 1, length), bad,
                                0));
      if (length == 56) short_messages++;
      if (bad) bad_frames++;
    end
    foreach (plan[i]) planned += plan[i].beats();
    env.log.info($sformatf(
                 "%s: %0d frames: %0d type-1 messages in %0d beats, %0d idle cycles, then %0d pairs; %0d type-1 messages of 56 bytes, %0d type-1 frames close bad",
                 name, plan.size(), OversizedLead, lead_beats, lead_gap, OversizedPairs,
                 short_messages, bad_frames));

    // Run 1: tenant 0 alone, run 2: all eight
    for (int run = 0; run < 2; run++) begin
      int first;
      int backlogged[NumTenants];
      int queued[NumTenants];
      int total;
      longint unsigned last_beat = 0;
      longint spacing_min = -1;
      string label = $sformatf("%s, run %0d, %s", name, run + 1,
                               choose_text(run == 0, "tenant 0 alone", "all eight"));
      foreach (alone[t]) alone[t] = (run == 1 || t == 0) ? models[t] : null;
      ud_tb_probe_pkg::clear();
      ud_tb_probe_pkg::recording = 1'b1;
      admission_run(label, table_, alone, part, owner, 8, plan, listed);
      ud_tb_probe_pkg::recording = 1'b0;
      env.check_counters('{0});
      if (run == 1)
        for (int t = 1; t < NumTenants; t++) begin
          int unsigned overflow;
          expect_drop_sum(t);
          env.read_reg(env.tenant_reg(t, TenDropOverflow), overflow);
          env.log.info($sformatf("%s: tenant %0d: %0d decisions, %0d cancels, DROP_OVERFLOW %0d",
                                 label, t, env.board.decisions[t], env.board.cancels[t],
                                 overflow));
          if (overflow != 0) saturated++;
        end
      if (run == 1) void'(close_rules('{1, 2, 3, 4, 5, 6, 7}));
      env.board.report_latency(1'b0);
      records[run] = env.board.history[0];
      worst[run] = longint'(env.board.latency_max[0]);

      // The feed: type-0 messages start in wheel slot 0 and are at least 8 cycles apart
      first = oversized_first_id(plan.size());
      traffic_start[run] = env.feed.frames[first].beat_cycle[0];
      traffic_end[run] = env.feed.frames[first + plan.size() - 1].beat_cycle[$];
      env.log.check(backlog_slot(env.feed.frames[first + 1].beat_cycle[0]) == 0, $sformatf(
                    "testbench: %s: first type-0 message in wheel slot %0d, expected 0", label,
                    backlog_slot(env.feed.frames[first + 1].beat_cycle[0])));
      for (int p = 0; p < OversizedPairs; p++) begin
        longint unsigned beat = env.feed.frames[first + 1 + 2 * p].beat_cycle[0];
        if (p > 0 && (spacing_min < 0 || longint'(beat - last_beat) < spacing_min))
          spacing_min = longint'(beat - last_beat);
        last_beat = beat;
      end
      env.log.check(spacing_min >= 8, $sformatf(
                    "testbench: %s: type-0 messages only %0d cycles apart", label, spacing_min));
      env.log.check(traffic_end[run] - traffic_start[run] + 1 == longint'(planned), $sformatf(
                    "testbench: %s: the feed took %0d cycles, planned %0d with no idle cycle but the %0d before phase 0",
                    label, traffic_end[run] - traffic_start[run] + 1, planned, lead_gap));

      // Tenant 0 got every record, and its share held
      env.log.check(records[run].size() == OversizedPairs, $sformatf(
                    "%s: tenant 0 made %0d records, expected %0d", label, records[run].size(),
                    OversizedPairs));
      count_contention(run + 1, 0, slot_owner, traffic_start[run], traffic_end[run] + 600);
      oversized_backlog(traffic_start[run], traffic_end[run], backlogged, queued, total);
      env.log.check(queued[0] == 0, $sformatf(
                    "%s: tenant 0's queue held an entry in %0d cycles, so it left its share",
                    label, queued[0]));
      if (run == 1) begin
        for (int t = 1; t < NumTenants; t++)
          env.log.info($sformatf("%s: tenant %0d backlogged in %0d of %0d traffic cycles", label,
                                 t, backlogged[t], total));
        env.log.info($sformatf("%s: tenant 0 backlogged in %0d of %0d traffic cycles", label,
                               backlogged[0], total));
        env.log.check(saturated == NumTenants - 1, $sformatf(
                      "testbench: %s: only %0d of 7 other tenants overflowed their queues, so the block may not be saturated",
                      label, saturated));
      end
    end

    // Tenant 0 beside the others against alone
    differ = compare_runs(0, 2, records[0], records[1], worst_step);
    later = 0;
    foreach (records[0][i]) begin
      if (i >= records[1].size()) break;
      if (records[1][i].latency > records[0][i].latency) begin
        later++;
        if (later <= 8)
          env.log.info($sformatf(
                       "%s: record %0d of tenant 0 (seq %0d, frame %0d) took %0d cycles shared, %0d alone",
                       name, i, records[1][i].tdata[63:40],
                       records[1][i].frame_id - oversized_first_id(plan.size()),
                       records[1][i].latency, records[0][i].latency));
      end
    end
    env.log.info($sformatf(
                 "%s: tenant 0: worst latency %0d alone, %0d shared (targets %0d and alone + 2 = %0d), %0d of %0d records later than alone, %0d differ",
                 name, worst[0], worst[1], LatencyTarget, worst[0] + 2, later, records[0].size(),
                 differ));
    env.log.check(worst[0] <= LatencyTarget, $sformatf(
                  "%s: worst latency of tenant 0 alone is %0d cycles, above %0d", name, worst[0],
                  LatencyTarget));
    env.log.check(worst[1] <= LatencyTarget, $sformatf(
                  "%s: worst latency of tenant 0 is %0d cycles beside the others, above %0d", name,
                  worst[1], LatencyTarget));
    env.log.check(worst[1] <= worst[0] + 2, $sformatf(
                  "%s: worst latency of tenant 0 is %0d shared, more than two above %0d alone",
                  name, worst[1], worst[0]));
    missed = differ != 0 || worst[0] > LatencyTarget || worst[1] > LatencyTarget ||
        worst[1] > worst[0] + 2 || records[1].size() != OversizedPairs;
  endtask

  task test_share_oversized_beat();
    int off = 0;
    int later_total = 0;
    longint worst_max[2] = '{0, 0};
    longint unsigned begin_cycle;

    budget(200000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;
    begin_cycle = env.vif.cycle;

    for (int round = 1; round <= OversizedRounds; round++) begin
      bit missed;
      longint worst[2];
      int later;
      oversized_round(round, missed, worst, later);
      if (missed) off++;
      later_total += later;
      foreach (worst[r]) if (worst[r] > worst_max[r]) worst_max[r] = worst[r];
      env.log.info($sformatf("round %0d of %0d done: worst %0d alone, %0d shared, %0d later, %s",
                             round, OversizedRounds, worst[0], worst[1], later,
                             choose_text(missed, "target missed", "on target")));
    end
    env.log.info($sformatf(
                 "share oversized beat: %0d of %0d rounds off target, worst latency of tenant 0 %0d alone, %0d shared, %0d of %0d records later shared than alone, %0d cycles simulated",
                 off, OversizedRounds, worst_max[0], worst_max[1], later_total,
                 OversizedRounds * OversizedPairs, env.vif.cycle - begin_cycle));
  endtask
