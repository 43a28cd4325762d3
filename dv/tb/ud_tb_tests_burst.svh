  // Isolation beside slot owners that send short bursts

  localparam int BurstDraws = 4;
  localparam int BurstRounds = 200;
  localparam int BurstIdleMin = 30;
  localparam int BurstIdleMax = 53;
  localparam int BurstAfterMax = 11;
  localparam int BurstBeforeMax = 5;
  localparam int BurstNearCycles = 4;
  localparam int BurstNearPct = 50;

  // Places of tenant 0's message in a round
  localparam int BurstPlaceFirst = 0;
  localparam int BurstPlaceBetween = 1;
  localparam int BurstPlaceAfter = 2;
  localparam int BurstPlaceBefore = 3;

  // Feed plan of the current draw, with the frame and beat of every message of each round
  ud_tb_frame burst_frames[$];
  int burst_place[$];
  int burst_gap[$];
  int burst_own_frame[$];
  int burst_own_beat[$];
  int burst_pair_frame[$];
  int burst_pair_beat[$];
  int burst_planned;

  function string burst_place_name(int place);
    case (place)
      BurstPlaceFirst: return "first in the frame";
      BurstPlaceBetween: return "between them";
      BurstPlaceAfter: return "own frame after";
      default: return "own frame before";
    endcase
  endfunction

  // Four fields of random width, signedness and byte order in bytes 2 to 7
  function void burst_fields(ud_field_table table_, int msg_type, ref int features[$]);
    features.delete();
    for (int f = 0; f < 4; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(msg_type, f, int'(rng.range(2, 8 - width)), width, rng.chance(50),
                       rng.chance(50));
      features.push_back(f);
    end
  endfunction

  // Fit check of the interface, computed from the wheel and the model
  function bit burst_fits(ud_model model, int owner[NumBanks][32], output string why);
    why = "";
    for (int bank = 0; bank < NumBanks; bank++) begin
      int even = 0;
      int odd = 0;
      int fewest = oversized_min_window(owner, bank, model.tenant);
      for (int s = 0; s < NumSlots; s++)
        if (model.tree_mask[bank][s]) begin
          if (s % 2 == 0) even++;
          else odd++;
        end
      if (model.row_count[bank] > fewest)
        why = $sformatf("bank %0d: %0d rows against %0d slots", bank, model.row_count[bank],
                        fewest);
      if (even > 2 || odd > 2)
        why = $sformatf("bank %0d: %0d and %0d trees in the leaf sub-banks", bank, even, odd);
    end
    return why == "";
  endfunction

  // Add one frame to the plan and return its index
  function int burst_add(bytes_t payload, int gap);
    burst_frames.push_back(plan_frame(payload, 1'b0, gap));
    burst_planned += gap + burst_frames[$].beats();
    return burst_frames.size() - 1;
  endfunction

  // Note the frame and beat of a message of the round
  function void burst_note(bit own, int frame, int beat);
    if (own) begin
      burst_own_frame.push_back(frame);
      burst_own_beat.push_back(beat);
    end else begin
      burst_pair_frame.push_back(frame);
      burst_pair_beat.push_back(beat);
    end
  endfunction

  // Rounds of two type-1 messages and one type-0 message, each followed by idle cycles
  function void burst_plan(ud_field_table table_, ud_model models[NumTenants]);
    int idle = 0;
    burst_frames.delete();
    burst_place.delete();
    burst_gap.delete();
    burst_own_frame.delete();
    burst_own_beat.delete();
    burst_pair_frame.delete();
    burst_pair_beat.delete();
    burst_planned = 0;
    for (int r = 0; r < BurstRounds; r++) begin
      int place = int'(rng.range(0, 3));
      int gap = 0;
      int at;
      bytes_t own = built_message(table_, models[0], 0, 8);
      bytes_t first = built_message(table_, models[rng.range(1, 7)], 1, 8);
      bytes_t second = built_message(table_, models[rng.range(1, 7)], 1, 8);
      bytes_t payload;

      case (place)
        BurstPlaceFirst, BurstPlaceBetween: begin
          bit lead = place == BurstPlaceFirst;
          if (lead) append_message(payload, own);
          append_message(payload, first);
          if (!lead) append_message(payload, own);
          append_message(payload, second);
          at = burst_add(payload, idle);
          burst_note(1'b1, at, lead ? 0 : 1);
          burst_note(1'b0, at, lead ? 1 : 0);
          burst_note(1'b0, at, 2);
        end
        BurstPlaceAfter: begin
          gap = int'(rng.range(0, BurstAfterMax));
          append_message(payload, first);
          append_message(payload, second);
          at = burst_add(payload, idle);
          burst_note(1'b0, at, 0);
          burst_note(1'b0, at, 1);
          burst_note(1'b1, burst_add(own, gap), 0);
        end
        default: begin
          gap = int'(rng.range(0, BurstBeforeMax));
          burst_note(1'b1, burst_add(own, idle), 0);
          append_message(payload, first);
          append_message(payload, second);
          at = burst_add(payload, gap);
          burst_note(1'b0, at, 0);
          burst_note(1'b0, at, 1);
        end
      endcase
      burst_place.push_back(place);
      burst_gap.push_back(gap);
      idle = int'(rng.range(BurstIdleMin, BurstIdleMax));
    end
  endfunction

  // Run a plan from reset with its first beat in wheel slot 0. The whole wheel is written, and
  // only the tenants given a model are set up, each at its own weight, and enabled.
  task burst_run(string label, ud_field_table table_, ud_model models[NumTenants],
                 int part[NumTenants][6], int owner[NumBanks][32], int weight[NumTenants],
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
                       -1, weight[t]);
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
      if (i % 100 == 99 || i == sent.size() - 1)
        env.log.info($sformatf("%s: %0d of %0d frames sent", label, i + 1, sent.size()));
    end
    env.feed.wait_idle();
    env.drain(600);
  endtask

  // Check the feed as it was taken and count the rounds in which tenant 0's message and the
  // burst came within BurstNearCycles of each other
  function int burst_timing(string label, output longint unsigned start,
                            output longint unsigned stop, output longint unsigned own_cycle[$]);
    int first = oversized_first_id(burst_frames.size());
    int met = 0;
    longint spacing_min = -1;
    own_cycle.delete();
    start = env.feed.frames[first].beat_cycle[0];
    stop = env.feed.frames[first+burst_frames.size()-1].beat_cycle[$];
    env.log.check(stop - start + 1 == longint'(burst_planned), $sformatf(
                  "testbench: %s: the feed took %0d cycles, planned %0d", label, stop - start + 1,
                  burst_planned));

    for (int r = 0; r < BurstRounds; r++) begin
      ud_tb_frame frame = env.feed.frames[first+burst_own_frame[r]];
      longint unsigned own = frame.beat_cycle[burst_own_beat[r]];
      longint distance = -1;
      for (int k = 2 * r; k < 2 * r + 2; k++) begin
        longint unsigned beat;
        longint apart;
        frame = env.feed.frames[first+burst_pair_frame[k]];
        beat = frame.beat_cycle[burst_pair_beat[k]];
        apart = (beat > own) ? longint'(beat - own) : longint'(own - beat);
        if (distance < 0 || apart < distance) distance = apart;
      end
      if (distance <= BurstNearCycles) met++;
      if (r > 0 && (spacing_min < 0 || longint'(own - own_cycle[$]) < spacing_min))
        spacing_min = longint'(own - own_cycle[$]);
      own_cycle.push_back(own);
    end
    env.log.check(spacing_min >= BurstIdleMin, $sformatf(
                  "testbench: %s: type-0 messages only %0d cycles apart", label, spacing_min));
    env.log.info($sformatf(
                 "%s: %0d cycles of traffic, type-0 messages at least %0d cycles apart, %0d of %0d rounds with tenant 0's message within %0d cycles of a burst",
                 label, stop - start + 1, spacing_min, met, BurstRounds, BurstNearCycles));
    return met;
  endfunction

  // One draw: models and feed, tenant 0 alone, then all eight, then tenant 0 against alone
  task burst_draw(int draw, output longint worst[2], output int late, output int total,
                  output bit missed);
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model running[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    int weight[NumTenants];
    int slot_owner[16];
    int own_features[$];
    int other_features[$];
    int listed[$];
    ud_tb_rec records[2][$];
    longint unsigned own_cycle[$];
    int placed[4] = '{default: 0};
    int place_late[4] = '{default: 0};
    int later = 0;
    int differ;
    longint worst_step;
    string name = $sformatf("draw %0d", draw);

    // Place the fields of both one-beat types
    burst_fields(table_, 0, own_features);
    burst_fields(table_, 1, other_features);

    // Give slot i of every bank to tenant i mod 8
    foreach (owner[b, i]) owner[b][i] = i % 8;
    foreach (slot_owner[s]) slot_owner[s] = s / 2;

    // Build tenant 0's complete trees of depth 2 to 4, in tree slots 0 and 1 of every bank
    models[0] = blank_model(0, 0, int'(rng.range(2, 8)));
    for (int bank = 0; bank < NumBanks; bank++)
      for (int k = 0; k < 2; k++) begin
        ud_tree tree = models[0].add_tree(8 * k + bank, int'(rng.range(2, 4)), int'(rng.range(
                                          0, 32'(models[0].nout - 1))));
        full_tree(models[0], table_, tree, own_features);
      end
    weight[0] = 8;

    // Build two random trees in each of one to four random banks for tenants 1 to 7
    for (int t = 1; t < NumTenants; t++) begin
      int banks[NumBanks];
      int used = int'(rng.range(1, 4));

      // Shuffle the banks with the seeded generator
      foreach (banks[bank]) banks[bank] = bank;
      for (int i = NumBanks - 1; i > 0; i--) begin
        int j = int'(rng.range(0, i));
        int keep = banks[i];
        banks[i] = banks[j];
        banks[j] = keep;
      end
      models[t] = blank_model(t, 1, int'(rng.range(2, 8)));
      for (int i = 0; i < used; i++)
        for (int k = 0; k < 2; k++) begin
          ud_tree tree = models[t].add_tree(8 * (2 * t + k) + banks[i], int'(rng.range(1, 4)),
                                            int'(rng.range(0, 32'(models[t].nout - 1))));
          models[t].grow_tree(rng, table_, tree, other_features, 63, 1'b0);
        end
      weight[t] = int'(rng.range(1, 8));
    end

    // Lay out every model in its eighth and check that it fits its share
    for (int t = 0; t < NumTenants; t++) begin
      string why;
      part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      env.log.check(models[t].layout(table_, 4 * t, 4 * t + 3, 64 * t, 64 * t + 63, rng) < 0,
                    $sformatf("testbench: %s: tenant %0d needs more than four rows in a bank",
                              name, t));
      for (int bank = 0; bank < NumBanks; bank++)
        env.log.check(models[t].row_count[bank] <= 1, $sformatf(
                      "testbench: %s: tenant %0d bank %0d holds %0d rows, expected at most 1",
                      name, t, bank, models[t].row_count[bank]));
      env.log.check(burst_fits(models[t], owner, why), $sformatf(
                    "testbench: %s: tenant %0d fails the fit check, %s", name, t, why));
      env.log.info($sformatf("%s: tenant %0d: weight %0d, %0d trees, %0d nodes, %s", name, t,
                             weight[t], models[t].trees.size(), models[t].node_count(),
                             row_summary(models[t])));
    end
    for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(models[0].row_count[bank] == 1, $sformatf(
                    "testbench: %s: tenant 0 bank %0d holds %0d rows, expected 1", name, bank,
                    models[0].row_count[bank]));

    // Plan the rounds
    burst_plan(table_, models);
    foreach (burst_place[r]) placed[burst_place[r]]++;
    env.log.info($sformatf(
                 "%s: %0d rounds in %0d frames and %0d cycles; tenant 0 %s %0d, %s %0d, %s %0d, %s %0d",
                 name, BurstRounds, burst_frames.size(), burst_planned,
                 burst_place_name(BurstPlaceFirst), placed[0],
                 burst_place_name(BurstPlaceBetween), placed[1],
                 burst_place_name(BurstPlaceAfter), placed[2],
                 burst_place_name(BurstPlaceBefore), placed[3]));

    // Run tenant 0 alone, then all eight
    for (int run = 0; run < 2; run++) begin
      int backlogged[NumTenants];
      int queued[NumTenants];
      int cycles;
      int met;
      longint unsigned start;
      longint unsigned stop;
      string label = $sformatf("%s, run %0d, %s", name, run + 1,
                               choose_text(run == 0, "tenant 0 alone", "all eight"));
      foreach (running[t]) running[t] = (run == 1 || t == 0) ? models[t] : null;
      ud_tb_probe_pkg::clear();
      ud_tb_probe_pkg::recording = 1'b1;
      burst_run(label, table_, running, part, owner, weight, burst_frames, listed);
      ud_tb_probe_pkg::recording = 1'b0;
      env.check_counters(listed);
      env.board.report_latency(1'b0);
      records[run] = env.board.history[0];
      worst[run] = longint'(env.board.latency_max[0]);

      // Check the feed timing and the meetings it planned
      met = burst_timing(label, start, stop, own_cycle);
      env.log.check(met * 100 >= BurstNearPct * BurstRounds, $sformatf(
                    "testbench: %s: tenant 0's message met a burst in only %0d of %0d rounds",
                    label, met, BurstRounds));

      // Check that every tenant got every record
      env.log.check(records[run].size() == BurstRounds, $sformatf(
                    "%s: tenant 0 made %0d records, expected %0d", label, records[run].size(),
                    BurstRounds));
      if (run == 1)
        for (int t = 1; t < NumTenants; t++)
          env.log.check(env.board.decisions[t] == 2 * BurstRounds, $sformatf(
                        "%s: tenant %0d made %0d records, expected %0d", label, t,
                        env.board.decisions[t], 2 * BurstRounds));

      // Check that tenant 0 never queued, and count the others' backlog
      count_contention(run + 1, 0, slot_owner, start, stop + 600);
      oversized_backlog(start, stop, backlogged, queued, cycles);
      env.log.check(queued[0] == 0, $sformatf(
                    "%s: tenant 0's queue held an entry in %0d cycles, so it left its share",
                    label, queued[0]));
      if (run == 1)
        for (int t = 1; t < NumTenants; t++)
          env.log.info($sformatf(
                       "%s: tenant %0d backlogged in %0d of %0d traffic cycles, queued in %0d",
                       label, t, backlogged[t], cycles, queued[t]));
    end

    // Compare tenant 0 beside the others with its run alone
    differ = compare_runs(0, 2, records[0], records[1], worst_step);
    late = 0;
    total = records[0].size();
    foreach (records[0][i]) begin
      longint step;
      if (i >= records[1].size()) break;
      step = records[1][i].latency - records[0][i].latency;
      if (step > 0) later++;
      if (step <= 2) continue;
      late++;
      if (i < BurstRounds) place_late[burst_place[i]]++;
      if (late <= 8 && i < BurstRounds)
        env.log.info($sformatf(
                     "%s: round %0d, tenant 0 %s (gap %0d), its beat in wheel slot %0d: %0d cycles shared, %0d alone",
                     name, i, burst_place_name(burst_place[i]), burst_gap[i],
                     backlog_slot(own_cycle[i]), records[1][i].latency,
                     records[0][i].latency));
    end
    env.log.info($sformatf(
                 "%s: records more than two cycles later than alone by place: %0d of %0d, %0d of %0d, %0d of %0d, %0d of %0d",
                 name, place_late[0], placed[0], place_late[1], placed[1], place_late[2],
                 placed[2], place_late[3], placed[3]));
    env.log.info($sformatf(
                 "%s: tenant 0: worst latency %0d alone, %0d shared (targets %0d and alone + 2 = %0d), %0d of %0d records more than two cycles later than alone, %0d later, %0d differ",
                 name, worst[0], worst[1], LatencyTarget, worst[0] + 2, late, total, later,
                 differ));
    env.log.check(differ == 0, $sformatf(
                  "%s: %0d records of tenant 0 differ between alone and shared", name, differ));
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
        worst[1] > worst[0] + 2;
  endtask

  // Tenant 0 inside its share beside seven fitting slot owners that send two messages back to
  // back, over several model draws
  task test_share_burst_owners();
    int off = 0;
    int late_total = 0;
    int records_total = 0;
    longint worst_max[2] = '{0, 0};
    longint unsigned begin_cycle;

    budget(150000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;
    begin_cycle = env.vif.cycle;

    for (int draw = 1; draw <= BurstDraws; draw++) begin
      longint worst[2];
      int late;
      int total;
      bit missed;
      burst_draw(draw, worst, late, total, missed);
      if (missed) off++;
      late_total += late;
      records_total += total;
      foreach (worst[r]) if (worst[r] > worst_max[r]) worst_max[r] = worst[r];
      env.log.info($sformatf(
                   "draw %0d of %0d done: worst %0d alone, %0d shared, %0d of %0d records more than two cycles later, %s",
                   draw, BurstDraws, worst[0], worst[1], late, total,
                   choose_text(missed, "target missed", "on target")));
    end
    env.log.info($sformatf(
                 "share burst owners: %0d of %0d draws off target, worst latency of tenant 0 %0d alone, %0d shared, %0d of %0d records more than two cycles later shared than alone, %0d cycles simulated",
                 off, BurstDraws, worst_max[0], worst_max[1], late_total, records_total,
                 env.vif.cycle - begin_cycle));
  endtask
