  // Urgency of raised jobs and tokens

  localparam int RaiseTrialCycles = 96;
  localparam int RaiseLeadBeats = 16;
  localparam int TokenTrialCycles = 64;
  localparam int TokenRounds = 2;
  localparam int TokenWindow = 4;

  // Frame roles in a trial
  localparam int RoleWatched = 0;
  localparam int RoleOld = 1;
  localparam int RoleNew = 2;
  localparam int RoleBad = 3;

  // One scoring job seen on the inter-unit nets
  typedef struct {
    int tenant;
    int ctx;
    longint unsigned admit;
    longint unsigned last_read;
    longint unsigned sums;
    int reads;
    bit urgent;
    bit [NumBanks-1:0][NumSlots-1:0] trees;
  } urgency_job_t;

  // Four little-endian fields in the one beat of an 8-byte message
  function void urgency_fields(ud_field_table table_, int msg_type, ref int features[$]);
    features.delete();
    for (int f = 0; f < 4; f++) begin
      int width = int'(rng.range(1, 4));
      table_.set_field(msg_type, f, int'(rng.range(2, 8 - width)), width, rng.chance(50), 1'b0);
      features.push_back(f);
    end
  endfunction

  // Tenant 0: complete depth-3 trees in tree slots 0 to 3 of every bank, one row per bank
  function ud_model urgency_watched(ud_field_table table_, int features[$]);
    ud_model model = blank_model(0, 0, int'(rng.range(2, 8)));
    for (int s = 0; s < 4; s++)
    for (int bank = 0; bank < NumBanks; bank++) begin
      ud_tree tree = model.add_tree(8 * s + bank, 3, int'(rng.range(0, 32'(model.nout - 1))));
      full_tree(model, table_, tree, features);
    end
    void'(model.layout(table_, 0, 3, 0, 63, rng));
    for (int bank = 0; bank < NumBanks; bank++)
    env.log.check(
        model.row_count[bank] == 1, $sformatf(
        "testbench: tenant 0 bank %0d holds %0d rows, expected 1", bank, model.row_count[bank]));
    return model;
  endfunction

  // Whether a model fits its tenant's slots by the two conditions of urgency
  function bit urgency_fits(ud_model model, int owner[NumBanks][32]);
    for (int bank = 0; bank < NumBanks; bank++) begin
      int even = 0;
      int odd = 0;
      for (int s = 0; s < NumSlots; s++)
      if (model.tree_mask[bank][s]) begin
        if (s % 2 == 0) even++;
        else odd++;
      end
      if (model.row_count[bank] > oversized_min_window(owner, bank, model.tenant)) return 1'b0;
      if (even > 2 || odd > 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit [NumBanks-1:0][NumSlots-1:0] urgency_mask(ud_model model);
    bit [NumBanks-1:0][NumSlots-1:0] mask;
    for (int bank = 0; bank < NumBanks; bank++) mask[bank] = model.tree_mask[bank];
    return mask;
  endfunction

  // Place a frame by its first beat, keeping the list in time order
  function void urgency_add(ref int start[$], ref ud_tb_frame frames[$], ref int role[$],
                            input int at, input ud_tb_frame frame, input int kind);
    int k = 0;
    while (k < start.size() && start[k] < at) k++;
    start.insert(k, at);
    frames.insert(k, frame);
    role.insert(k, kind);
  endfunction

  // Idle cycles ahead of every frame, cycle 0 being the first of the list
  function void urgency_gaps(int start[$], ud_tb_frame frames[$]);
    int next = 0;
    foreach (frames[i]) begin
      env.log.check(start[i] >= next, $sformatf(
                    "testbench: frame %0d starts in cycle %0d, before cycle %0d", i, start[i], next
                    ));
      frames[i].gap_before.delete();
      if (start[i] > next) frames[i].gap_before[0] = start[i] - next;
      next = start[i] + frames[i].beats();
    end
  endfunction

  // Follow every scoring job from its admission through its leaf reads to its sums. A tenant
  // holds one job per context at a time, so tenant and context name the job.
  function void urgency_jobs(int slot_owner[16], output urgency_job_t jobs[$], output int unclosed);
    int open[int];
    jobs.delete();
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];

      // Close a job at its sums
      if (s.sums_valid) begin
        int key = ud_pkg::NumContexts * int'(s.sums_tenant) + int'(s.sums_ctx);
        if (open.exists(key)) begin
          jobs[open[key]].sums = s.cycle;
          open.delete(key);
        end
      end

      // Count leaf reads, taking the tenant from the tree slot
      for (int b = 0; b < NumBanks; b++)
      for (int h = 0; h < ud_pkg::NumSubBanks; h++)
      for (int r = 0; r < ud_pkg::LeafReads; r++) begin
        int key;
        if (!s.exit_valid[b][h][r]) continue;
        key = ud_pkg::NumContexts * slot_owner[s.exit_slot[b][h][r]] + int'(s.exit_ctx[b][h][r]);
        if (!open.exists(key)) continue;
        jobs[open[key]].reads++;
        jobs[open[key]].last_read = s.cycle;
      end

      // Open a job at every admission
      for (int t = 0; t < NumTenants; t++) begin
        urgency_job_t job;
        if (!s.admit[t]) continue;
        job.tenant = t;
        job.ctx = int'(s.admit_ctx[t]);
        job.admit = s.cycle;
        job.last_read = 0;
        job.sums = 0;
        job.reads = 0;
        job.urgent = s.admit_urgent[t];
        job.trees = s.admit_trees[t];
        open[ud_pkg::NumContexts*t+job.ctx] = jobs.size();
        jobs.push_back(job);
      end
    end
    unclosed = open.num();
  endfunction

  // Records of tenant 0 in two runs against the latency targets. Returns whether one missed.
  function bit urgency_judge(string name, ud_tb_rec records[2][$], longint worst[2]);
    longint worst_step;
    int later = 0;
    int differ = compare_runs(0, 2, records[0], records[1], worst_step);
    foreach (records[0][i])
    if (i < records[1].size() && records[1][i].latency > records[0][i].latency) later++;
    env.log.info($sformatf(
                 "%s: tenant 0: worst latency %0d alone, %0d shared (targets %0d and alone + 2 = %0d), %0d of %0d records later than alone, by up to %0d cycles, %0d differ",
                 name,
                 worst[0],
                 worst[1],
                 LatencyTarget,
                 worst[0] + 2,
                 later,
                 records[0].size(),
                 worst_step,
                 differ
                 ));
    env.log.check(worst[0] <= LatencyTarget, $sformatf(
                  "%s: worst latency of tenant 0 alone is %0d cycles, above %0d",
                  name,
                  worst[0],
                  LatencyTarget
                  ));
    env.log.check(worst[1] <= LatencyTarget, $sformatf(
                  "%s: worst latency of tenant 0 is %0d cycles shared, above %0d",
                  name,
                  worst[1],
                  LatencyTarget
                  ));
    env.log.check(worst[1] <= worst[0] + 2, $sformatf(
                  "%s: worst latency of tenant 0 is %0d shared, more than two above %0d alone",
                  name,
                  worst[1],
                  worst[0]
                  ));
    return differ != 0 || worst[0] > LatencyTarget || worst[1] > LatencyTarget ||
        worst[1] > worst[0] + 2;
  endfunction

  // Tenant 0's frames must start where planned and in wheel slots 0 mod 8
  function void urgency_placed(string label, ud_tb_frame sent[$], int start[$], int role[$],
                               longint unsigned zero);
    int moved = 0;
    int off_phase = 0;
    foreach (sent[i]) begin
      if (sent[i].beat_cycle.size() == 0 || sent[i].beat_cycle[0] != zero + longint'(start[i]))
        moved++;
      else if (role[i] == RoleWatched && backlog_slot(sent[i].beat_cycle[0]) % 8 != 0) off_phase++;
    end
    env.log.check(moved == 0 && off_phase == 0, $sformatf(
                  "testbench: %s: %0d frames away from their planned cycle, %0d of tenant 0 outside wheel slots 0 mod 8",
                  label,
                  moved,
                  off_phase
                  ));
  endfunction

  // One run of the commit case from reset. Tenant 1 commits to the fitting model right after
  // each of its messages on the old one, and back ahead of the next trial, when fitting is set.
  task raise_run(string label, ud_field_table table_, ud_model models[NumTenants], ud_model fitting,
                 int part[NumTenants][6], int owner[NumBanks][32], int start[$],
                 ud_tb_frame frames[$], int role[$], int kind[$], output ud_tb_frame sent[$],
                 output int listed[$]);
    ud_tb_frame lead[$];
    ud_tb_frame lead_sent[$];
    longint unsigned zero;
    longint unsigned access[int];
    int late = 0;

    env.reset_dut(8);
    backlog_release = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);

    // Write the wheel, set up the tenants and stage tenant 1's fitting model
    for (int bank = 0; bank < NumBanks; bank++)
      for (int i = 0; i < 32; i++)
        if (owner[bank][i] >= 0) env.write_wheel(bank, i, owner[bank][i], 1'b1);
    listed.delete();
    foreach (models[t]) begin
      if (models[t] == null) continue;
      env.setup_tenant(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5], 0,
                       -1, 8);
      install(models[t], table_);
      env.enable_tenant(t, 1'b1);
      listed.push_back(t);
    end
    if (fitting != null) begin
      int t = fitting.tenant;
      string problem;

      // Take the slot the old model's commit left free, because that commit is pending until
      // the first message start
      fitting.slot = 1 - models[t].slot;
      problem = fitting.check(
          table_,
          env.part_row_lo[t],
          env.part_row_hi[t],
          env.part_slot_lo[t],
          env.part_slot_hi[t],
          env.part_leaf_lo[t],
          env.part_leaf_hi[t]
      );
      env.log.check(problem == "", $sformatf("test model breaks a placement rule: %s", problem));
      env.load_model(fitting);
    end
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    env.log.info($sformatf(
                 "%s: %0d tenants enabled, %0d frames", label, listed.size(), frames.size()));

    // Send a lead frame from wheel slot 0 and queue every frame behind it, giving the reference
    // each commit ahead of the frame whose first message makes it active
    lead.push_back(plan_frame(env.make_message(8 * RaiseLeadBeats, AdmissionSpareType), 1'b0, 0));
    ud_tb_probe_pkg::clear();
    ud_tb_probe_pkg::recording = 1'b1;
    wheel_send(lead, lead_sent);
    sent.delete();
    foreach (frames[i]) begin
      ud_tb_frame frame;
      if (fitting != null && kind[i] != 0) env.reference.commit_at(fitting.tenant, 0);
      frame = env.send_frame(frames[i].payload, frames[i].bad);
      frame.gap_before = frames[i].gap_before;
      sent.push_back(frame);
    end
    zero = lead_sent[0].beat_cycle[0] + RaiseLeadBeats;

    // Commit to the fitting model once the old-model message is on the wire, so that the
    // access phase falls in the idle cycle ahead of the next beat, and back 16 cycles ahead of
    // the next trial
    if (fitting != null)
      foreach (frames[i]) begin
        int unsigned status;
        if (kind[i] == 0) continue;
        if (kind[i] == 1) while (sent[i-1].beat_cycle.size() == 0) @(posedge env.vif.clk);
        else while (env.vif.cycle < zero + longint'(start[i]) - 16) @(posedge env.vif.clk);
        env.host.write(env.tenant_reg(fitting.tenant, TenCommit), 1);
        access[i] = env.vif.cycle;
        env.read_reg(env.tenant_reg(fitting.tenant, TenStatus), status);
        env.log.check(status[10:8] == 0, $sformatf(
                      "%s: commit ahead of frame %0d refused, STATUS 0x%08h", label, i, status));
      end

    // Wait for the traffic and its records
    foreach (sent[i]) begin
      while (!sent[i].sent) @(posedge env.vif.clk);
      if (i % 64 == 63 || i == sent.size() - 1)
        env.log.info($sformatf("%s: %0d of %0d frames sent", label, i + 1, sent.size()));
    end
    env.feed.wait_idle();
    env.drain(600);
    ud_tb_probe_pkg::recording = 1'b0;
    env.check_counters(listed);
    env.board.report_latency(1'b0);

    // Every commit must fall between the beats its frame boundary names
    foreach (access[i])
      if (sent[i-1].beat_cycle[$] + 2 > access[i] || sent[i].beat_cycle[0] + 1 < access[i]) late++;
    env.log.check(late == 0, $sformatf(
                  "testbench: %s: %0d of %0d commits fell outside the idle cycles they were aimed at",
                  label,
                  late,
                  access.num()
                  ));
    urgency_placed(label, sent, start, role, zero);
  endtask

  // A fitting tenant beside one whose oversized model commits to a fitting one mid-traffic
  task test_share_commit_raise();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    ud_model fitting;
    ud_tree tree;
    int part[NumTenants][6];
    int owner[NumBanks][32];
    int slot_owner[16];
    int own_features[$];
    int other_features[$];
    int watched_at[$] = '{8, 24, 40};
    int start[$];
    ud_tb_frame frames[$];
    int role[$];
    int kind[$];
    int trials = 0;
    ud_tb_frame sent[$];
    int listed[$];
    ud_tb_rec records[2][$];
    longint worst[2];
    urgency_job_t jobs[$];
    int unclosed;
    bit [NumBanks-1:0][NumSlots-1:0] old_mask;
    bit [NumBanks-1:0][NumSlots-1:0] new_mask;
    bit counted[int];
    int old_jobs = 0;
    int old_urgent = 0;
    int new_jobs = 0;
    int new_urgent = 0;
    int reached = 0;
    int reached_trials[int];
    longint unsigned begin_cycle;

    budget(200000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;
    begin_cycle = env.vif.cycle;

    urgency_fields(table_, 0, own_features);
    urgency_fields(table_, 1, other_features);
    foreach (models[t]) begin
      models[t] = null;
      part[t]   = '{0, 0, 0, 0, 0, 0};
    end
    models[0] = urgency_watched(table_, own_features);
    part[0]   = '{0, 3, 0, 3, 0, 63};

    // Tenant 1 starts with six depth-2 trees in the even tree slots 4 to 14 of bank 0, all in
    // the leaf sub-bank that tenant 0's trees 0 and 2 read
    models[1] = blank_model(1, 1, int'(rng.range(2, 8)));
    for (int s = 4; s < NumSlots; s += 2) begin
      tree = models[1].add_tree(8 * s, 2, int'(rng.range(0, 32'(models[1].nout - 1))));
      full_tree(models[1], table_, tree, other_features);
    end
    void'(models[1].layout(table_, 4, 7, 64, 127, rng));

    // Its fitting model is one depth-3 tree in tree slot 5 of bank 1
    fitting = blank_model(1, 1, int'(rng.range(2, 8)));
    tree = fitting.add_tree(8 * 5 + 1, 3, int'(rng.range(0, 32'(fitting.nout - 1))));
    full_tree(fitting, table_, tree, other_features);
    void'(fitting.layout(table_, 4, 7, 128, 191, rng));
    part[1] = '{4, 7, 4, 15, 64, 191};

    // Tenant 0 owns wheel slots i mod 8 below 2, tenant 1 the rest
    foreach (owner[b, i]) owner[b][i] = (i % 8 < 2) ? 0 : 1;
    foreach (slot_owner[s]) slot_owner[s] = (s < 4) ? 0 : 1;
    env.log.check(
        urgency_fits(models[0], owner) && !urgency_fits(models[1], owner) && urgency_fits(
        fitting, owner),
        "testbench: tenant 0 and the fitting model must fit their slots, the old model not");
    env.log.info($sformatf(
                 "tenant 0: %0d trees, %0d nodes, %s",
                 models[0].trees.size(),
                 models[0].node_count(),
                 row_summary(
                     models[0]
                 )
                 ));
    env.log.info($sformatf(
                 "tenant 1 old model: %0d trees, %0d nodes, %s",
                 models[1].trees.size(),
                 models[1].node_count(),
                 row_summary(
                     models[1]
                 )
                 ));
    env.log.info($sformatf(
                 "tenant 1 fitting model: %0d trees, %0d nodes, %s",
                 fitting.trees.size(),
                 fitting.node_count(),
                 row_summary(
                     fitting
                 )
                 ));
    old_mask = urgency_mask(models[1]);
    new_mask = urgency_mask(fitting);

    // Plan the trials. Tenant 0 sends in cycles 8, 24 and 40 of every 96, tenant 1 an old-model
    // message in cycle o and a new-model one d cycles later, over o from 9 to 39 and d from 2
    // to 4. The cycle after the old-model message stays idle for the commit.
    for (int d = 2; d <= 4; d++)
      for (int o = 9; o <= 39; o++) begin
        int base = RaiseTrialCycles * trials;
        if (o inside {watched_at} || (o + 1) inside {watched_at} || (o + d) inside {watched_at})
          continue;
        foreach (watched_at[k])
        urgency_add(start, frames, role, base + watched_at[k], plan_frame(
                    built_message(table_, models[0], 0, 8), 1'b0, 0), RoleWatched);
        urgency_add(start, frames, role, base + o, plan_frame(
                    built_message(table_, models[1], 1, 8), 1'b0, 0), RoleOld);
        urgency_add(start, frames, role, base + o + d, plan_frame(
                    built_message(table_, fitting, 1, 8), 1'b0, 0), RoleNew);
        trials++;
      end
    urgency_gaps(start, frames);
    foreach (frames[i]) begin
      if (i > 0 && role[i-1] == RoleOld) kind.push_back(1);
      else if (start[i] >= RaiseTrialCycles && start[i] % RaiseTrialCycles == watched_at[0])
        kind.push_back(2);
      else kind.push_back(0);
    end
    env.log.info($sformatf(
                 "%0d trials of %0d cycles, %0d frames, each with two commits of tenant 1",
                 trials,
                 RaiseTrialCycles,
                 frames.size()
                 ));

    // Run 1: tenant 0 alone, run 2: with tenant 1 and its commits
    foreach (alone[t]) alone[t] = (t == 0) ? models[0] : null;
    raise_run("run 1, tenant 0 alone", table_, alone, null, part, owner, start, frames, role, kind,
              sent, listed);
    records[0] = env.board.history[0];
    worst[0]   = longint'(env.board.latency_max[0]);
    raise_run("run 2, tenants 0 and 1", table_, models, fitting, part, owner, start, frames, role,
              kind, sent, listed);
    records[1] = env.board.history[0];
    worst[1]   = longint'(env.board.latency_max[0]);
    env.log.check(records[0].size() == 3 * trials, $sformatf(
                  "tenant 0 made %0d records alone, expected %0d", records[0].size(), 3 * trials));

    // Count old-model jobs of tenant 1 that still had leaf reads to make when its next job,
    // on the fitting model, was admitted
    urgency_jobs(slot_owner, jobs, unclosed);
    env.log.check(unclosed == 0, $sformatf("testbench: %0d jobs never reached the adder", unclosed
                  ));
    foreach (jobs[j]) begin
      if (jobs[j].tenant != 1) continue;
      if (jobs[j].trees == old_mask) begin
        old_jobs++;
        if (jobs[j].urgent) old_urgent++;
      end else if (jobs[j].trees == new_mask) begin
        new_jobs++;
        if (jobs[j].urgent) new_urgent++;
        foreach (jobs[k]) begin
          if (jobs[k].tenant != 1 || jobs[k].trees != old_mask || counted.exists(k)) continue;
          if (jobs[k].admit < jobs[j].admit && jobs[k].last_read > jobs[j].admit) begin
            counted[k] = 1'b1;
            reached++;
            reached_trials[int'(jobs[j].admit-jobs[0].admit)/RaiseTrialCycles] = 1;
          end
        end
      end
    end
    env.log.info($sformatf(
                 "tenant 1: %0d old-model jobs (%0d admitted urgent), %0d fitting-model jobs (%0d admitted urgent)",
                 old_jobs,
                 old_urgent,
                 new_jobs,
                 new_urgent
                 ));
    env.log.info($sformatf(
                 "tenant 1: %0d old-model jobs still had leaf reads to make when a fitting-model job was admitted, in %0d of %0d trials",
                 reached,
                 reached_trials.num(),
                 trials
                 ));
    env.log.check(old_jobs == trials && new_jobs == trials, $sformatf(
                  "testbench: %0d old-model and %0d fitting-model jobs of tenant 1, expected %0d each",
                  old_jobs,
                  new_jobs,
                  trials
                  ));
    env.log.check(reached > 0,
                  "testbench: no old-model job of tenant 1 was in scoring when its fitting-model job was admitted");

    void'(urgency_judge("share_commit_raise", records, worst));
    env.log.info($sformatf(
                 "share commit raise: %0d trials, worst latency of tenant 0 %0d alone, %0d shared, %0d old-model jobs in scoring at a fitting-model admission, %0d cycles simulated",
                 trials,
                 worst[0],
                 worst[1],
                 reached,
                 env.vif.cycle - begin_cycle
                 ));
  endtask

  // Wheel slot of tenant t's one slot in every eight of its own bank
  function int token_slot(int t);
    return 2 + (t - 1) % 6;
  endfunction

  // A fitting tenant beside seven fitting tenants whose two-message frames close bad
  task test_share_token_close();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    int part[NumTenants][6];
    int owner[NumBanks][32];
    int slot_owner[16];
    int own_features[$];
    int other_features[$];
    int others[$] = '{1, 2, 3, 4, 5, 6, 7};
    int watched_at[$] = '{0, 16};
    int start[$];
    ud_tb_frame frames[$];
    int role[$];
    int trials = 0;
    int listed[$];
    ud_tb_rec records[2][$];
    longint worst[2];
    urgency_job_t jobs[$];
    int unclosed;
    int tokens = 0;
    int tokens_urgent = 0;
    int other_records = 0;
    int ahead = 0;
    int near_trials[int];
    int watched_jobs = 0;
    longint unsigned voided = 0;
    longint unsigned begin_cycle;

    budget(200000);
    env.start();
    env.feed.frame_overhead = 0;
    env.sink.ready_pct = 100;
    begin_cycle = env.vif.cycle;

    urgency_fields(table_, 0, own_features);
    urgency_fields(table_, 1, other_features);
    foreach (models[t]) part[t] = '{0, 0, 0, 0, 0, 0};
    models[0] = urgency_watched(table_, own_features);
    part[0]   = '{0, 3, 0, 3, 0, 63};

    // Tenant t has one row in bank t with one depth-3 tree per tree slot: slots 2t + 2 and
    // 2t + 3 for tenants 1 to 5, slot t + 8 for 6 and 7
    for (int t = 1; t < NumTenants; t++) begin
      int slot_lo = (t <= 5) ? 2 + 2 * t : 8 + t;
      int slot_count = (t <= 5) ? 2 : 1;
      ud_model model = blank_model(t, 1, int'(rng.range(2, 8)));
      for (int s = slot_lo; s < slot_lo + slot_count; s++) begin
        ud_tree tree = model.add_tree(8 * s + t, 3, int'(rng.range(0, 32'(model.nout - 1))));
        full_tree(model, table_, tree, other_features);
        slot_owner[s] = t;
      end
      part[t] = '{4 * t, 4 * t + 2, slot_lo, slot_lo + slot_count - 1, 64 * t, 64 * t + 63};
      void'(model.layout(table_, 4 * t, 4 * t + 2, 64 * t, 64 * t + 63, rng));
      env.log.check(
          model.row_count[t] == 1, $sformatf(
          "testbench: tenant %0d bank %0d holds %0d rows, expected 1", t, t, model.row_count[t]));
      models[t] = model;
    end
    for (int s = 0; s < 4; s++) slot_owner[s] = 0;

    // Tenant 0 owns slots i mod 8 below 2 everywhere, tenant t one slot in every eight of bank t.
    // The slots differ between tenants, so their records finish in different cycles.
    foreach (owner[b, i])
      owner[b][i] = (i % 8 < 2) ? 0 : (b != 0 && i % 8 == token_slot(b)) ? b : -1;
    foreach (models[t]) begin
      env.log.check(urgency_fits(models[t], owner), $sformatf(
                    "testbench: tenant %0d's model does not fit its slots", t));
      env.log.info($sformatf(
                   "tenant %0d: %0d trees, %0d nodes, %s",
                   t,
                   models[t].trees.size(),
                   models[t].node_count(),
                   row_summary(
                       models[t]
                   )
                   ));
    end
    env.board.overflow_ok = '{default: 1'b0};

    // Plan the trials. Tenant 0 sends in cycles 0 and 16 of every 64, and a frame of two
    // messages for all seven others closes bad with its second beat in cycle x, over x from 2
    // to 40, skipping the two that would overlap tenant 0's beat.
    for (int round = 0; round < TokenRounds; round++)
      for (int x = 2; x <= 40; x++) begin
        int base = TokenTrialCycles * trials;
        bytes_t payload;
        if (x inside {watched_at} || (x - 1) inside {watched_at}) continue;
        foreach (watched_at[k])
        urgency_add(start, frames, role, base + watched_at[k], plan_frame(
                    built_message(table_, models[0], 0, 8), 1'b0, 0), RoleWatched);
        for (int m = 0; m < 2; m++)
        append_message(payload, built_message(table_, models[rng.range(1, 7)], 1, 8));
        urgency_add(start, frames, role, base + x - 1, plan_frame(payload, 1'b1, 0), RoleBad);
        trials++;
      end
    urgency_gaps(start, frames);
    env.log.info($sformatf(
                 "%0d trials of %0d cycles, %0d frames, %0d of them closing bad",
                 trials,
                 TokenTrialCycles,
                 frames.size(),
                 trials
                 ));

    // Run 1: tenant 0 alone, run 2: all eight
    for (int run = 0; run < 2; run++) begin
      int first;
      string label = $sformatf(
          "run %0d, %s", run + 1, choose_text(run == 0, "tenant 0 alone", "all eight")
      );
      foreach (alone[t]) alone[t] = (run == 1 || t == 0) ? models[t] : null;
      ud_tb_probe_pkg::clear();
      ud_tb_probe_pkg::recording = 1'b1;
      admission_run(label, table_, alone, part, owner, 8, frames, listed);
      ud_tb_probe_pkg::recording = 1'b0;
      env.check_counters(listed);
      env.board.report_latency(1'b0);
      records[run] = env.board.history[0];
      worst[run] = longint'(env.board.latency_max[0]);
      first = oversized_first_id(frames.size());
      begin
        ud_tb_frame sent[$];
        for (int i = 0; i < frames.size(); i++) sent.push_back(env.feed.frames[first+i]);
        urgency_placed(label, sent, start, role, sent[0].beat_cycle[0]);
      end
      env.log.check(
          records[run].size() == 2 * trials, $sformatf(
          "%s: tenant 0 made %0d records, expected %0d", label, records[run].size(), 2 * trials));
    end

    // The seven others' drops as the reference counts them
    void'(close_rules(others));
    foreach (others[k]) begin
      int unsigned value;
      env.read_reg(env.tenant_reg(others[k], TenDropVoid), value);
      voided += value;
    end

    // Tokens are the jobs of the seven that read no leaf
    urgency_jobs(slot_owner, jobs, unclosed);
    env.log.check(unclosed == 0, $sformatf("testbench: %0d jobs never reached the adder", unclosed
                  ));
    foreach (jobs[j]) begin
      if (jobs[j].tenant == 0) continue;
      if (jobs[j].reads != 0) begin
        other_records++;
        continue;
      end
      tokens++;
      if (jobs[j].urgent) tokens_urgent++;
    end
    foreach (jobs[a]) begin
      bit met = 1'b0;
      if (jobs[a].tenant != 0) continue;
      watched_jobs++;
      foreach (jobs[j])
      if (jobs[j].tenant != 0 && jobs[j].reads == 0 && jobs[j].admit < jobs[a].admit &&
            jobs[j].admit + TokenWindow >= jobs[a].admit) begin
        ahead++;
        met = 1'b1;
      end
      if (met) near_trials[int'(jobs[a].admit-jobs[0].admit)/TokenTrialCycles] = 1;
    end
    env.log.info($sformatf(
                 "tenants 1 to 7: %0d tokens (%0d admitted urgent), %0d record jobs, DROP_VOID %0d in all",
                 tokens,
                 tokens_urgent,
                 other_records,
                 voided
                 ));
    env.log.info($sformatf(
                 "%0d token admissions within %0d cycles before one of tenant 0's %0d admissions, in %0d of %0d trials",
                 ahead,
                 TokenWindow,
                 watched_jobs,
                 near_trials.num(),
                 trials
                 ));
    env.log.check(tokens > 0 && tokens <= int'(voided), $sformatf(
                  "testbench: %0d tokens against %0d void drops", tokens, voided));
    env.log.check(
        ahead > 0, $sformatf(
        "testbench: no token was admitted within %0d cycles before tenant 0's job", TokenWindow));

    void'(urgency_judge("share_token_close", records, worst));
    env.log.info($sformatf(
                 "share token close: %0d trials, worst latency of tenant 0 %0d alone, %0d shared, %0d tokens, %0d admitted just before tenant 0's job, %0d cycles simulated",
                 trials,
                 worst[0],
                 worst[1],
                 tokens,
                 ahead,
                 env.vif.cycle - begin_cycle
                 ));
  endtask
