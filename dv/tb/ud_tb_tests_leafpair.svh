  // Isolation of tenants inside their shares that keep two trees in one leaf sub-bank

  localparam int SharePairTenants = 4;
  localparam int SharePairMessages = 120;
  localparam int SharePairGapMin = 8;
  localparam int SharePairGapMax = 31;

  // Scoring jobs of one run, per tenant: admissions, urgent ones, cycles with an entry queued,
  // and the most cycles from admission to the last leaf read and to the sums
  typedef struct {
    int admitted;
    int urgent;
    int queued;
    longint read_span;
    longint sums_span;
  } share_pair_jobs_t;

  function void share_pair_jobs(int slot_owner[16], longint unsigned from, longint unsigned to,
                                output share_pair_jobs_t seen[SharePairTenants]);
    urgency_job_t jobs[$];
    int unclosed;
    foreach (seen[t]) seen[t] = '{0, 0, 0, 0, 0};
    urgency_jobs(slot_owner, jobs, unclosed);
    foreach (jobs[j]) begin
      int t = jobs[j].tenant;
      if (t >= SharePairTenants || jobs[j].admit < from || jobs[j].admit > to) continue;
      seen[t].admitted++;
      if (jobs[j].urgent) seen[t].urgent++;
      if (jobs[j].last_read != 0 &&
          longint'(jobs[j].last_read - jobs[j].admit) > seen[t].read_span)
        seen[t].read_span = longint'(jobs[j].last_read - jobs[j].admit);
      if (jobs[j].sums != 0 && longint'(jobs[j].sums - jobs[j].admit) > seen[t].sums_span)
        seen[t].sums_span = longint'(jobs[j].sums - jobs[j].admit);
    end
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (s.cycle < from || s.cycle > to) continue;
      for (int t = 0; t < SharePairTenants; t++) if (s.queued[t]) seen[t].queued++;
    end
  endfunction

  // One variant. Tenant t has a complete depth-3 tree in tree slot 4t + k of every bank for each
  // k in offsets, and owns slot i of every bank when i mod 8 is t. Each tenant runs alone, then
  // all four run together on the same feed. Returns whether a target was missed.
  task share_pair_variant(string name, int offsets[$], output bit missed,
                          output longint worst[2][SharePairTenants],
                          output int late[SharePairTenants]);
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model enabled[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    int slot_owner[16];
    ud_tb_frame plan[$];
    ud_tb_rec records[SharePairTenants][$];
    share_pair_jobs_t seen[SharePairTenants];
    int features[$];
    int listed[$];
    int msg_type = 0;
    int runs = SharePairTenants + 1;

    missed = 1'b0;

    // Place the fields in the last beat
    for (int f = 0; f < 16; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(msg_type, f, int'(rng.range(56, 64 - width)), width, rng.chance(50),
                       rng.chance(50));
      features.push_back(f);
    end

    // Build one row per bank for every tenant, in its own partition
    foreach (models[t]) models[t] = null;
    foreach (slot_owner[s]) slot_owner[s] = -1;
    for (int t = 0; t < SharePairTenants; t++) begin
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++)
        foreach (offsets[k]) begin
          ud_tree tree = model.add_tree(8 * (4 * t + offsets[k]) + bank, 3, int'(rng.range(
                                        0, 32'(model.nout - 1))));
          full_tree(model, table_, tree, features);
        end
      part[t] = '{8 * t, 8 * t + 7, 4 * t, 4 * t + 3, 128 * t, 128 * t + 127};
      for (int s = 4 * t; s <= 4 * t + 3; s++) slot_owner[s] = t;
      void'(model.layout(table_, 8 * t, 8 * t + 7, 128 * t, 128 * t + 127, rng));
      models[t] = model;
    end
    foreach (owner[b, i]) owner[b][i] = (i % 8 < SharePairTenants) ? i % 8 : -1;

    // Check that every model fits its share
    for (int t = 0; t < SharePairTenants; t++) begin
      for (int bank = 0; bank < NumBanks; bank++)
        env.log.check(models[t].row_count[bank] == 1, $sformatf(
                      "testbench: %s: tenant %0d bank %0d holds %0d rows, expected 1", name, t,
                      bank, models[t].row_count[bank]));
      env.log.check(urgency_fits(models[t], owner), $sformatf(
                    "testbench: %s: tenant %0d's model does not fit its slots", name, t));
      env.log.check(models[t].trees.size() == NumBanks * offsets.size(), $sformatf(
                    "testbench: %s: tenant %0d has %0d trees, expected %0d", name, t,
                    models[t].trees.size(), NumBanks * offsets.size()));
      env.log.info($sformatf("%s: tenant %0d: %0d trees, %0d nodes, %s", name, t,
                             models[t].trees.size(), models[t].node_count(),
                             row_summary(models[t])));
    end

    // Plan one message a frame, each followed by 8 to 31 idle cycles
    for (int m = 0; m < SharePairMessages; m++) begin
      bytes_t message = built_message(table_, models[rng.range(0, SharePairTenants - 1)], msg_type,
                                      64);
      plan.push_back(plan_frame(message, 1'b0, m == 0 ? 0 :
                                int'(rng.range(SharePairGapMin, SharePairGapMax))));
    end
    env.log.info($sformatf(
                 "%s: %0d messages of 64 bytes, one a frame, 16 to 39 cycles apart. Runs 1 to 4 are tenants 0 to 3 alone, run 5 all four.",
                 name, SharePairMessages));

    // Run each tenant alone, then all four
    for (int run = 0; run < runs; run++) begin
      bit shared = run == SharePairTenants;
      string label = shared ? $sformatf("%s, all four", name) :
          $sformatf("%s, tenant %0d alone", name, run);
      int first;
      longint unsigned traffic_start;
      longint unsigned traffic_end;
      longint spacing_min = -1;
      longint spacing_max = 0;

      foreach (enabled[t]) enabled[t] = (shared || t == run) ? models[t] : null;
      ud_tb_probe_pkg::clear();
      ud_tb_probe_pkg::recording = 1'b1;
      admission_run(label, table_, enabled, part, owner, 8, plan, listed);
      ud_tb_probe_pkg::recording = 1'b0;
      env.check_counters(listed);
      env.board.report_latency(!shared);

      // Check the spacing of the feed as sent
      first = oversized_first_id(plan.size());
      traffic_start = env.feed.frames[first].beat_cycle[0];
      traffic_end = env.feed.frames[first + plan.size() - 1].beat_cycle[$];
      for (int m = 1; m < SharePairMessages; m++) begin
        longint spacing = longint'(env.feed.frames[first + m].beat_cycle[0] -
                                   env.feed.frames[first + m - 1].beat_cycle[0]);
        if (spacing_min < 0 || spacing < spacing_min) spacing_min = spacing;
        if (spacing > spacing_max) spacing_max = spacing;
      end
      env.log.check(spacing_min >= 16 && spacing_max <= 39, $sformatf(
                    "testbench: %s: messages %0d to %0d cycles apart, expected 16 to 39", label,
                    spacing_min, spacing_max));

      // Check each enabled tenant's jobs against the fit rule and urgency
      share_pair_jobs(slot_owner, traffic_start, traffic_end + 600, seen);
      foreach (listed[k]) begin
        int t = listed[k];
        env.log.info($sformatf(
                     "%s: tenant %0d: %0d jobs admitted, %0d urgent, last leaf read up to %0d cycles after admission, sums up to %0d, queue holding an entry in %0d cycles",
                     label, t, seen[t].admitted, seen[t].urgent, seen[t].read_span,
                     seen[t].sums_span, seen[t].queued));
        env.log.check(seen[t].queued == 0, $sformatf(
                      "%s: tenant %0d's queue held an entry in %0d cycles, so it left its share",
                      label, t, seen[t].queued));
        env.log.check(seen[t].admitted == SharePairMessages && seen[t].urgent == seen[t].admitted,
                      $sformatf(
                      "%s: tenant %0d had %0d of %0d admissions urgent, expected all %0d", label,
                      t, seen[t].urgent, seen[t].admitted, SharePairMessages));
        env.log.check(env.board.history[t].size() == SharePairMessages, $sformatf(
                      "%s: tenant %0d made %0d records, expected %0d", label, t,
                      env.board.history[t].size(), SharePairMessages));
      end

      // Keep each tenant's records and worst latency of this run
      for (int t = 0; t < SharePairTenants; t++) begin
        if (enabled[t] == null) continue;
        if (!shared) records[t] = env.board.history[t];
        worst[shared][t] = longint'(env.board.latency_max[t]);
      end
      if (shared) begin
        for (int t = 0; t < SharePairTenants; t++) begin
          longint worst_step;
          int differ;
          differ = compare_runs(t, 2, records[t], env.board.history[t], worst_step);
          late[t] = 0;
          foreach (records[t][i])
            if (i < env.board.history[t].size() &&
                env.board.history[t][i].latency > records[t][i].latency + 2)
              late[t]++;
          env.log.info($sformatf(
                       "%s: tenant %0d: worst latency %0d alone, %0d shared (targets %0d and alone + 2 = %0d), %0d of %0d records more than two cycles later than alone, %0d differ",
                       name, t, worst[0][t], worst[1][t], LatencyTarget, worst[0][t] + 2, late[t],
                       records[t].size(), differ));
          env.log.check(worst[1][t] <= LatencyTarget, $sformatf(
                        "%s: worst latency of tenant %0d is %0d cycles shared, above %0d", name, t,
                        worst[1][t], LatencyTarget));
          env.log.check(worst[1][t] <= worst[0][t] + 2, $sformatf(
                        "%s: worst latency of tenant %0d is %0d shared, more than two above %0d alone",
                        name, t, worst[1][t], worst[0][t]));
          if (differ != 0 || worst[0][t] > LatencyTarget || worst[1][t] > LatencyTarget ||
              worst[1][t] > worst[0][t] + 2)
            missed = 1'b1;
        end
      end
    end
  endtask

  // Run one variant and report its figures
  task share_pair_report(int variant, string name, int offsets[$], inout int off);
    bit missed;
    longint worst[2][SharePairTenants];
    int late[SharePairTenants];
    string figures = "";
    share_pair_variant(name, offsets, missed, worst, late);
    if (missed) off++;
    for (int t = 0; t < SharePairTenants; t++)
      figures = {figures, choose_text(t == 0, " ", ", "), $sformatf(
                 "tenant %0d %0d/%0d/%0d", t, worst[0][t], worst[1][t], late[t])};
    env.log.info($sformatf(
                 "variant %0d of 3 (%s) done, %s. Worst latency alone/shared/records more than two cycles later per tenant:%s",
                 variant, name, choose_text(missed, "target missed", "on target"), figures));
  endtask

  task test_share_leaf_pairs();
    int off = 0;
    longint unsigned begin_cycle;

    budget(120000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;
    begin_cycle = env.vif.cycle;

    share_pair_report(1, "tree slots 4t to 4t + 3", '{0, 1, 2, 3}, off);
    share_pair_report(2, "tree slots 4t and 4t + 2", '{0, 2}, off);
    share_pair_report(3, "tree slots 4t and 4t + 1", '{0, 1}, off);
    env.log.info($sformatf("share leaf pairs: %0d of 3 variants off target, %0d cycles simulated",
                           off, env.vif.cycle - begin_cycle));
  endtask
