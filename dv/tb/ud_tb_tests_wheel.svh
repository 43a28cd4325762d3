  // Wheel steps after forced row claims

  localparam int WheelPairs = 100;
  localparam int WheelFillFrames = 16;
  localparam int WheelFillMessages = 8;
  localparam int WheelLineMessages = 23;
  localparam int WheelSlotTenants = 4;
  localparam int WheelSteps = 6;
  localparam int WheelClaimLead = 400;

  // W beat to answer of a forced row claim on a busy bank whose spacing is already met
  localparam int WheelWriteMin = 258;
  localparam int WheelWriteMax = 284;

  // Figures of tenants 0 to 3, by step 1 to 5
  longint wheel_worst[WheelSteps][WheelSlotTenants];
  real wheel_mean[WheelSteps][WheelSlotTenants];
  ud_tb_rec wheel_records[WheelSteps][WheelSlotTenants][$];

  // Reset and set up every tenant with its own comparator weight
  task wheel_setup(ud_field_table table_, ud_model models[NumTenants], int part[NumTenants][6],
                   int owner[NumBanks][32], int weight[8]);
    env.reset_dut(8);
    backlog_release = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);
    for (int bank = 0; bank < NumBanks; bank++)
      for (int i = 0; i < 32; i++)
        if (owner[bank][i] >= 0) env.write_wheel(bank, i, owner[bank][i], 1'b1);
    for (int t = 0; t < 8; t++) begin
      env.setup_tenant(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5], 0,
                       -1, weight[t]);
      install(models[t], table_);
      env.enable_tenant(t, 1'b1);
    end
  endtask

  // Send a plan with its first beat in wheel slot 0 of a bank that has had no claim
  task wheel_send(ud_tb_frame plan[$], output ud_tb_frame sent[$]);
    ud_tb_frame probe;
    longint unsigned pushed;
    longint unsigned lead;
    int slot;

    sent.delete();
    env.feed.wait_idle();
    @(negedge env.vif.clk);
    pushed = env.vif.cycle;
    probe  = env.send_frame(env.make_message(8, AdmissionSpareType));
    env.feed.wait_idle();
    lead = probe.beat_cycle[0] - pushed;
    if (plan[0].gap_before.exists(0)) lead += longint'(plan[0].gap_before[0]);

    do @(negedge env.vif.clk); while (backlog_slot(env.vif.cycle + lead) != 0);
    foreach (plan[i]) begin
      ud_tb_frame frame = env.send_frame(plan[i].payload, plan[i].bad);
      frame.gap_before = plan[i].gap_before;
      sent.push_back(frame);
    end
    while (sent[0].beat_cycle.size() == 0) @(posedge env.vif.clk);
    slot = backlog_slot(sent[0].beat_cycle[0]);
    env.log.check(slot == 0, $sformatf("testbench: first beat in wheel slot %0d, expected 0", slot
                  ));
  endtask

  // Send a plan, wait for its records and check the counters
  task wheel_run(string label, ud_tb_frame plan[$], int listed[$], output ud_tb_frame sent[$]);
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    env.log.info($sformatf("%s: %0d tenants enabled, %0d frames", label, listed.size(), plan.size()
                 ));
    wheel_send(plan, sent);
    foreach (sent[i]) begin
      while (!sent[i].sent) @(posedge env.vif.clk);
      if (i % 50 == 49 || i == sent.size() - 1)
        env.log.info($sformatf("%s: %0d of %0d frames sent", label, i + 1, sent.size()));
    end
    env.feed.wait_idle();
    env.drain(600);
    env.check_counters(listed);
    env.board.report_latency(1'b0);
  endtask

  // Wheel slots in which the last beats of a tenant's decided messages were taken
  function int wheel_phases(int t);
    bit met[32];
    int count = 0;
    foreach (env.board.history[t][i]) begin
      ud_tb_rec   rec = env.board.history[t][i];
      ud_tb_frame frame;
      if (!env.feed.frames.exists(rec.frame_id)) continue;
      frame = env.feed.frames[rec.frame_id];
      met[backlog_slot(frame.beat_cycle[frame.beat_cycle.size()-1])] = 1'b1;
    end
    foreach (met[p]) if (met[p]) count++;
    return count;
  endfunction

  // Keep the latency and records of one tenant after a step
  function void wheel_take(int step, int t, string label);
    int phases = wheel_phases(t);
    wheel_worst[step][t] = longint'(env.board.latency_max[t]);
    wheel_mean[step][t] = env.board.latency_count[t] == 0 ? 0.0 :
        real'(env.board.latency_sum[t]) / real'(env.board.latency_count[t]);
    wheel_records[step][t] = env.board.history[t];
    env.log.info($sformatf(
                 "step %0d, %s: tenant %0d: worst latency %0d, mean %0.2f cycles over %0d records, last beats in %0d of 32 wheel slots",
                 step,
                 label,
                 t,
                 wheel_worst[step][t],
                 wheel_mean[step][t],
                 wheel_records[step][t].size(),
                 phases
                 ));
    env.log.check_equal(wheel_records[step][t].size(), WheelPairs, $sformatf(
                        "step %0d: records of tenant %0d", step, t));
    env.log.check(
        phases == 32, $sformatf(
        "testbench: step %0d: tenant %0d's messages met %0d of 32 wheel slots", step, t, phases));
  endfunction

  // Compare a tenant's records with those of step 1. Sequence numbers are compared as offsets
  // from the first record, because every step sends other messages ahead of its measured feed.
  function int wheel_compare(int step, int t);
    ud_tb_rec base[$] = wheel_records[1][t];
    ud_tb_rec other[$] = wheel_records[step][t];
    int differ = 0;
    int later = 0;
    longint worst_step = 0;

    env.log.check_equal(other.size(), base.size(), $sformatf(
                        "step %0d: records of tenant %0d against step 1", step, t));
    foreach (base[i]) begin
      bit [23:0] base_seq;
      bit [23:0] other_seq;
      if (i >= other.size()) break;
      base_seq  = base[i].tdata[63:40] - base[0].tdata[63:40];
      other_seq = other[i].tdata[63:40] - other[0].tdata[63:40];
      if (other[i].tdata[39:0] != base[i].tdata[39:0] || other_seq != base_seq ||
          other[i].tuser != base[i].tuser || other[i].tdest != base[i].tdest) begin
        differ++;
        if (differ <= 4)
          env.log.error($sformatf(
                        "step %0d record %0d differs from step 1\n    step %0d %s\n    step 1 %s",
                        step,
                        i,
                        step,
                        other[i].image(),
                        base[i].image()
                        ));
      end
      if (other[i].latency > base[i].latency) later++;
      if (other[i].latency - base[i].latency > worst_step)
        worst_step = other[i].latency - base[i].latency;
    end
    if (differ == 0) env.log.checks++;
    env.log.info($sformatf(
                 "step %0d: tenant %0d: %0d of %0d records differ from step 1, %0d later, by up to %0d cycles",
                 step,
                 t,
                 differ,
                 other.size(),
                 later,
                 worst_step
                 ));
    return differ;
  endfunction

  // Every saturating tenant must hold a queued entry when the measured feed begins, and no
  // tenant with wheel slots may queue while it runs
  function void wheel_saturation(int step, longint unsigned from, longint unsigned to);
    int queued[NumTenants];
    int k = sample_at(from);
    void'(queued_cycles(from, to, queued));
    env.log.check(k >= 0, $sformatf("testbench: step %0d: no probe sample in cycle %0d", step, from
                  ));
    for (int t = 0; t < 8; t++) begin
      if (t < WheelSlotTenants) begin
        env.log.check(queued[t] == 0, $sformatf(
                      "testbench: step %0d: tenant %0d's queue held an entry in %0d cycles",
                      step,
                      t,
                      queued[t]
                      ));
      end else begin
        if (k >= 0)
          env.log.check(ud_tb_probe_pkg::samples[k].queued[t], $sformatf(
                        "testbench: step %0d: tenant %0d had no queued entry when the measured feed began",
                        step,
                        t
                        ));
        env.log.info($sformatf(
                     "step %0d: tenant %0d queued in %0d of %0d cycles of the measured feed",
                     step,
                     t,
                     queued[t],
                     to - from + 1
                     ));
      end
    end
  endfunction

  // Overflow drops of the saturating tenants since the last reading
  task wheel_overflow(int step, ref int unsigned seen[8]);
    for (int t = WheelSlotTenants; t < 8; t++) begin
      int unsigned value;
      env.read_reg(env.tenant_reg(t, TenDropOverflow), value);
      env.log.info($sformatf("step %0d: tenant %0d: %0d overflow drops", step, t, value - seen[t]));
      seen[t] = value;
    end
  endtask

  // Tenants inside their shares after forced row claims in some banks
  task test_claim_wheel_step();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    int weight[8];
    int features[$];
    int listed[$];
    int all_tenants[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    ud_tb_frame pairs[$];
    ud_tb_frame filled[$];
    ud_tb_frame sent[$];
    ud_tb_frame first;
    int unsigned overflow_seen[8];
    string claimed;
    longint unsigned traffic_end;
    int measured_from;
    bit met[32];
    int offset = 0;
    int phases = 0;
    int failures = 0;
    int late_writes = 0;

    budget(150000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;

    // Place type 0 in the last beat and type 1 anywhere
    for (int f = 0; f < 16; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(0, f, int'(rng.range(56, 64 - width)), width, rng.chance(50), rng.chance(50
                       ));
      width = int'(rng.range(1, 4));
      table_.set_field(1, f, int'(rng.range(2, 64 - width)), width, rng.chance(50), rng.chance(50));
      features.push_back(f);
    end

    // Build the tenants with wheel slots, one row per bank
    for (int t = 0; t < WheelSlotTenants; t++) begin
      ud_model model = blank_model(t, 0, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++)
      for (int k = 0; k < 2; k++) begin
        ud_tree tree = model.add_tree(
            8 * (2 * t + k) + bank, int'(rng.range(3, 4)), int'(rng.range(0, 32'(model.nout - 1)))
        );
        full_tree(model, table_, tree, features);
      end
      part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      void'(model.layout(table_, 4 * t, 4 * t, 64 * t, 64 * t + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(model.row_count[bank] == 1 && model.row_first[bank] == 4 * t, $sformatf(
                    "testbench: tenant %0d bank %0d holds %0d rows from row %0d, expected row %0d",
                    t,
                    bank,
                    model.row_count[bank],
                    model.row_first[bank],
                    4 * t
                    ));
      weight[t] = 8;
      models[t] = model;
    end

    // Build the saturating tenants, four rows per bank on both types
    for (int t = WheelSlotTenants; t < 8; t++) begin
      ud_model model = blank_model(t, 0, int'(rng.range(2, 8)));
      model.type_mask = 3;
      for (int bank = 0; bank < NumBanks; bank++)
      for (int k = 0; k < 2; k++) begin
        ud_tree tree = model.add_tree(
            8 * (2 * t + k) + bank, 6, int'(rng.range(0, 32'(model.nout - 1)))
        );
        full_tree(model, table_, tree, features);
      end
      part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      void'(model.layout(table_, 4 * t, 4 * t + 3, 64 * t, 64 * t + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(model.row_count[bank] == 4, $sformatf(
                    "testbench: tenant %0d bank %0d holds %0d rows, expected 4",
                    t,
                    bank,
                    model.row_count[bank]
                    ));
      models[t] = model;
    end

    // Draw weights 1 to 8 with no tenant above a third of the sum, so that each stays backlogged
    begin
      int sum;
      int most;
      do begin
        sum  = 0;
        most = 0;
        for (int t = WheelSlotTenants; t < 8; t++) begin
          weight[t] = int'(rng.range(1, 8));
          sum += weight[t];
          if (weight[t] > most) most = weight[t];
        end
      end while (3 * most > sum);
    end
    for (int t = 0; t < 8; t++)
      env.log.info($sformatf(
                   "tenant %0d: %0d nodes, %s, WEIGHT %0d",
                   t,
                   models[t].node_count(),
                   row_summary(
                       models[t]
                   ),
                   weight[t]
                   ));
    foreach (owner[b, i]) owner[b][i] = (i % 8 < WheelSlotTenants) ? i % 8 : -1;
    env.board.overflow_ok = '{default: 1'b0};
    for (int t = WheelSlotTenants; t < 8; t++) env.board.overflow_ok[t] = 1'b1;

    // Plan the measured pairs. The idle cycles steer each type-0 last beat to a wheel slot not
    // yet met while one is in reach.
    for (int pair = 0; pair < WheelPairs; pair++) begin
      int idle = 0;
      if (pair > 0) begin
        int open[$];
        for (int gap = 0; gap < 16; gap++) if (!met[(offset+gap+7)%32]) open.push_back(gap);
        idle = open.size() != 0 ? open[rng.range(0, 32'(open.size()-1))] : int'(rng.range(0, 15));
      end
      offset += idle;
      met[(offset+7)%32] = 1'b1;
      pairs.push_back(plan_frame(
                      built_message(table_, models[pair%WheelSlotTenants], 0, 64), 1'b0, idle));
      pairs.push_back(plan_frame(
                      built_message(table_, models[WheelSlotTenants+pair%4], 1, 64), 1'b0, 0));
      offset += 16;
    end
    foreach (met[p]) if (met[p]) phases++;
    env.log.check(phases == 32, $sformatf("testbench: the plan meets %0d of 32 wheel slots", phases
                  ));

    // Plan 128 type-1 messages ahead of the pairs
    for (int f = 0; f < WheelFillFrames; f++) begin
      bytes_t payload;
      for (int m = 0; m < WheelFillMessages; m++)
      append_message(payload, built_message(table_, models[WheelSlotTenants+m%4], 1, 64));
      filled.push_back(plan_frame(payload, 1'b0, 0));
    end
    measured_from = filled.size();
    foreach (pairs[i]) filled.push_back(pairs[i]);
    env.log.info($sformatf(
                 "%0d pairs of a type-0 and a type-1 frame, %0d cycles from the first beat to the last, last beats of type 0 in every wheel slot",
                 WheelPairs,
                 offset
                 ));

    // Step 1: each tenant with wheel slots alone
    for (int a = 0; a < WheelSlotTenants; a++) begin
      foreach (alone[t]) alone[t] = (t == a) ? models[t] : null;
      admission_run($sformatf("step 1, tenant %0d alone", a), table_, alone, part, owner, 8, pairs,
                    listed);
      env.check_counters(listed);
      env.board.report_latency(1'b0);
      wheel_take(1, a, "alone");
    end

    // Step 2: all eight, the saturating tenants' queues filled first
    env.log.info("step 2: all eight tenants, 128 type-1 messages, then the measured feed");
    wheel_setup(table_, models, part, owner, weight);
    foreach (overflow_seen[t]) overflow_seen[t] = 0;
    ud_tb_probe_pkg::clear();
    ud_tb_probe_pkg::recording = 1'b1;
    wheel_run("step 2", filled, all_tenants, sent);
    wheel_saturation(2, sent[measured_from].beat_cycle[0], sent[sent.size()-1].beat_cycle[0]);
    ud_tb_probe_pkg::recording = 1'b0;
    wheel_overflow(2, overflow_seen);
    for (int t = 0; t < WheelSlotTenants; t++) begin
      wheel_take(2, t, "all eight");
      void'(wheel_compare(2, t));
    end

    // Step 3: row commits under type-1 traffic at line rate, in falling bank order so that no
    // two follow each other in one bank and the one-in-64 spacing never holds a write
    claim_addr.delete();
    claim_forced.delete();
    claim_name.delete();
    for (int round = 0; round < 7; round++)
      for (int bank = 7; bank > round; bank--) begin
        int row = 2 + round % 2;
        claim_addr.push_back(64'h08000 + 64'(8 * (32 * bank + row)));
        claim_forced.push_back(1'b1);
        claim_name.push_back($sformatf(
                             "row commit %0d, bank %0d row %0d", claim_addr.size(), bank, row));
      end
    env.log.info($sformatf(
                 "step 3: %0d row commits into rows 2 and 3, bank b written b times, under type-1 frames of %0d messages",
                 claim_addr.size(),
                 WheelLineMessages
                 ));
    ud_tb_probe_pkg::clear();
    ud_tb_probe_pkg::recording = 1'b1;
    first = null;
    claims_running = 1'b1;
    while (claims_running) begin
      if (env.feed.pending.size() < 2) begin
        bytes_t payload;
        ud_tb_frame frame;
        for (int m = 0; m < WheelLineMessages; m++)
        append_message(payload, built_message(
                       table_, models[WheelSlotTenants+rng.range(0, 3)], 1, 64));
        frame = env.send_frame(payload);
        if (first == null) begin
          first = frame;
          fork
            claim_writes(first, WheelClaimLead);
          join_none
        end
      end
      @(posedge env.vif.clk);
    end
    env.feed.wait_idle();
    traffic_end = env.vif.cycle;
    ud_tb_probe_pkg::recording = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      int count = 0;
      foreach (ud_tb_probe_pkg::samples[i]) if (ud_tb_probe_pkg::samples[i].host_claim[b]) count++;
      claimed = {claimed, $sformatf(" %0d", count)};
    end
    env.log.info($sformatf(
                 "step 3: traffic from cycle %0d to %0d, claimed cycles per bank%s",
                 first.beat_cycle[0],
                 traffic_end,
                 claimed
                 ));
    claim_check(3, traffic_end);
    foreach (claim_wait[i]) begin
      bit inside_range = claim_wait[i] >= WheelWriteMin && claim_wait[i] <= WheelWriteMax;
      env.log.check(inside_range, $sformatf(
                    "step 3: %s took %0d cycles from its W beat to B, expected %0d to %0d",
                    claim_name[i],
                    claim_wait[i],
                    WheelWriteMin,
                    WheelWriteMax
                    ));
      if (!inside_range) late_writes++;
    end

    // Step 4: the measured feed again right behind the traffic
    ud_tb_probe_pkg::clear();
    ud_tb_probe_pkg::recording = 1'b1;
    wheel_run("step 4", pairs, all_tenants, sent);
    wheel_saturation(4, sent[0].beat_cycle[0], sent[sent.size()-1].beat_cycle[0]);
    ud_tb_probe_pkg::recording = 1'b0;
    ud_tb_probe_pkg::clear();
    wheel_overflow(4, overflow_seen);
    for (int t = 0; t < WheelSlotTenants; t++) begin
      wheel_take(4, t, "all eight");
      void'(wheel_compare(4, t));
    end

    // Step 5: each tenant with wheel slots alone, on the wheels the claims left
    for (int a = 0; a < WheelSlotTenants; a++) begin
      for (int t = 0; t < 8; t++) env.enable_tenant(t, t == a);
      wheel_run($sformatf("step 5, tenant %0d alone", a), pairs, '{a}, sent);
      wheel_take(5, a, "alone");
      void'(wheel_compare(5, a));
    end

    // Judge steps 2 and 4 against the target and the runs alone
    env.log.info("worst latency in cycles: tenant, step 1 alone, step 2, step 4, step 5 alone");
    for (int t = 0; t < WheelSlotTenants; t++) begin
      longint worst_alone = wheel_worst[1][t];
      longint bound_shared = worst_alone + 2;
      longint bound_claimed = (wheel_worst[5][t] < worst_alone ? wheel_worst[5][t] : worst_alone) + 2;
      env.log.info($sformatf(
                   "tenant %0d: %0d, %0d, %0d, %0d (targets %0d and alone + 2)",
                   t,
                   worst_alone,
                   wheel_worst[2][t],
                   wheel_worst[4][t],
                   wheel_worst[5][t],
                   LatencyTarget
                   ));
      env.log.check(worst_alone <= LatencyTarget, $sformatf(
                    "step 1: worst latency of tenant %0d alone is %0d cycles, above %0d",
                    t,
                    worst_alone,
                    LatencyTarget
                    ));
      env.log.check(wheel_worst[2][t] <= LatencyTarget && wheel_worst[2][t] <= bound_shared,
                    $sformatf(
                    "step 2: worst latency of tenant %0d is %0d cycles, above %0d or %0d alone + 2",
                    t,
                    wheel_worst[2][t],
                    LatencyTarget,
                    worst_alone
                    ));
      env.log.check(wheel_worst[4][t] <= LatencyTarget && wheel_worst[4][t] <= bound_claimed,
                    $sformatf(
                    "step 4: worst latency of tenant %0d is %0d cycles, above %0d or %0d + 2 (alone %0d in step 1, %0d in step 5)",
                    t,
                    wheel_worst[4][t],
                    LatencyTarget,
                    bound_claimed - 2,
                    worst_alone,
                    wheel_worst[5][t]
                    ));
      if (wheel_worst[2][t] > LatencyTarget || wheel_worst[2][t] > bound_shared) failures++;
      if (wheel_worst[4][t] > LatencyTarget || wheel_worst[4][t] > bound_claimed) failures++;
    end
    env.log.info($sformatf(
                 "claim_wheel_step: %0d of 8 step-2 and step-4 latency figures off target, %0d of %0d row commits outside %0d to %0d cycles",
                 failures,
                 late_writes,
                 claim_wait.size(),
                 WheelWriteMin,
                 WheelWriteMax
                 ));
  endtask
