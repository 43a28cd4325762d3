  // Scheduler timing cases

  // Load window of a one-beat message (R4-2)

  // The budget's model, with eight rows in every bank, on fields of one 8-byte beat. Every slot
  // is the tenant's, so a message every eight cycles fits its share.
  task test_review_load_window();
    ud_field_table table_ = new();
    ud_model model;
    int t = 2;
    int msg_type = 4;
    int features[$] = '{0, 1, 2, 3};
    int spacings[$] = '{8, 9, 10, 11, 12, 13, 14, 15, 16, 20, 24, 32, 40, 64};
    longint worst = -1;
    int worst_spacing = 0;
    int total = 0;

    budget(200000);
    bring_up();

    // Four fields inside the first beat
    table_.set_field(msg_type, 0, 2, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 1, 4, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, 2, 5, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 3, 7, 1, rng.chance(50), 1'b0);
    setup_single(t, table_);

    // Four full depth-6 trees per bank
    model = blank_model(t, msg_type, 4);
    for (int id = 0; id < 32; id++) begin
      ud_tree tree = model.add_tree(id, 6, id % 4);
      full_tree(model, table_, tree, features);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    for (int bank = 0; bank < NumBanks; bank++)
    env.log.check(model.row_count[bank] == 8, $sformatf(
                  "testbench: bank %0d holds %0d rows, expected 8", bank, model.row_count[bank]));
    install(model, table_);
    env.sink.ready_pct = 100;

    // Eight one-beat messages a frame, one spacing a frame
    foreach (spacings[s]) begin
      for (int pass = 0; pass < 4; pass++) begin
        bytes_t payload;
        ud_tb_frame frame;
        int first_record = env.board.history[t].size();
        longint spacing_worst = -1;

        for (int m = 0; m < 8; m++) begin
          bytes_t message = built_message(table_, model, msg_type, 8);
          foreach (message[i]) payload.push_back(message[i]);
        end
        repeat (rng.range(0, 31)) @(posedge env.vif.clk);
        @(negedge env.vif.clk);
        frame = env.send_frame(payload);
        for (int m = 1; m < 8; m++) frame.gap_before[m] = spacings[s] - 1;
        env.drain(400);

        env.log.check_equal(env.board.history[t].size() - first_record, 8, $sformatf(
                            "records at spacing %0d", spacings[s]));
        for (int i = first_record; i < env.board.history[t].size(); i++) begin
          ud_tb_rec rec = env.board.history[t][i];
          env.log.check(rec.latency >= 0 && rec.latency <= LatencyTarget, $sformatf(
                        "spacing %0d: latency %0d cycles, above the specification's %0d: %s",
                        spacings[s],
                        rec.latency,
                        LatencyTarget,
                        rec.image()
                        ));
          if (rec.latency > spacing_worst) spacing_worst = rec.latency;
          total++;
        end
        if (spacing_worst > worst) begin
          worst = spacing_worst;
          worst_spacing = spacings[s];
        end
        if (pass == 0)
          env.log.info($sformatf(
                       "spacing %0d cycles: worst latency %0d", spacings[s], spacing_worst));
      end
    end

    // Random spacing from eight cycles up
    begin
      bytes_t payload;
      ud_tb_frame frame;
      for (int m = 0; m < 200; m++) begin
        bytes_t message = built_message(table_, model, msg_type, 8);
        foreach (message[i]) payload.push_back(message[i]);
      end
      @(negedge env.vif.clk);
      frame = env.send_frame(payload);
      for (int m = 1; m < 200; m++) frame.gap_before[m] = int'(rng.range(7, 30));
      env.drain(400);
    end
    for (int i = 0; i < env.board.history[t].size(); i++) begin
      if (env.board.history[t][i].latency > worst) begin
        worst = env.board.history[t][i].latency;
        worst_spacing = -1;
      end
    end
    env.log.check(env.board.history[t].size() == total + 200, $sformatf(
                  "%0d records, expected %0d", env.board.history[t].size(), total + 200));

    env.log.info($sformatf(
                 "worst latency %0d cycles over %0d records (spacing %0d, -1 for the random part), limit %0d",
                 worst,
                 env.board.history[t].size(),
                 worst_spacing,
                 LatencyTarget
                 ));
    env.board.report_latency(1'b1);
    finish_traffic('{t});
  endtask

  // Forced host claim beside a tenant inside its share (R4-1)

  // Wheel phase, of sixteen, at which the first beat of a frame lands. Slot 2 puts the decision
  // of the first message's cycle + 2 on slot 4.
  localparam int ReviewLandSlot = 2;
  localparam int ReviewPeriod = 16;

  // Row commits to bank 0, started at every phase of the pair period in turn
  task review_writes(int lead);
    longint unsigned spaced = 0;
    claim_wait.delete();
    claim_end.delete();
    repeat (lead) @(posedge env.vif.clk);
    foreach (claim_addr[k]) begin
      longint wait_cycles;
      longint unsigned answered;
      bit [1:0] resp;

      // Start each write once the spacing after the previous one has run out. An earlier write
      // counts its 256 cycles from the end of that spacing, so every write would land at the
      // phase of the first.
      while (env.vif.cycle < spaced) @(posedge env.vif.clk);
      while (backlog_slot(env.vif.cycle) % ReviewPeriod != k % ReviewPeriod)
        @(posedge env.vif.clk);
      claim_write(claim_addr[k], 64'h0, wait_cycles, resp, answered);
      env.log.check(resp == 2'b00, $sformatf("%s answered %0d, expected OKAY", claim_name[k], resp));
      env.log.info($sformatf("%s: B %0d cycles after its W beat", claim_name[k], wait_cycles));
      claim_wait.push_back(wait_cycles);
      claim_end.push_back(answered);
      spaced = answered + ClaimSpacing + 1;
    end
    claims_running = 1'b0;
  endtask

  // One run from reset. Every frame starts at the same phase of sixteen, so that every pair of
  // the watched tenant meets its slots as in the review case.
  task review_run(int run, ud_field_table table_, ud_model models[NumTenants], int watched,
                  int part[NumTenants][6], bytes_t payloads[$], int spare_type,
                  output ud_tb_rec records[$], output longint unsigned traffic_end,
                  output longint unsigned pair_cycles[$], output int land_slot,
                  output int off_phase);
    int listed[$];
    int target;
    bytes_t probe_payload;
    ud_tb_frame probe;
    ud_tb_frame sent[$];

    env.reset_dut(8);
    backlog_release = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);

    // Partitions, models and bank 0 slots 0 to 3 of every eight
    foreach (models[t]) begin
      if (models[t] == null) continue;
      setup_partition(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5]);
      install(models[t], table_);
      env.enable_tenant(t, 1'b1);
      listed.push_back(t);
    end
    for (int slot = 0; slot < 32; slot++) if (slot % 8 < 4) env.write_wheel(0, slot, watched, 1'b1);
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    env.log.info($sformatf(
                 "run %0d: %0d tenants enabled, %0d frames, %0d host writes",
                 run,
                 listed.size(),
                 payloads.size(),
                 claim_addr.size()
                 ));

    // Measure the delay from sending to the first beat with a message of no subscriber
    env.feed.wait_idle();
    repeat (64) @(posedge env.vif.clk);
    while (backlog_slot(env.vif.cycle + 1) % ReviewPeriod != 0) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    probe_payload = env.make_message(8, spare_type);
    probe = env.send_frame(probe_payload);
    env.feed.wait_idle();
    target = (ReviewLandSlot - backlog_slot(probe.beat_cycle[0]) % ReviewPeriod + ReviewPeriod) %
        ReviewPeriod;

    // Host writes under the traffic
    claims_running = claim_addr.size() != 0;
    if (claims_running) begin
      fork
        review_writes(400);
      join_none
    end

    // Every frame from the same phase
    foreach (payloads[i]) begin
      ud_tb_frame frame;
      env.feed.wait_idle();
      while (backlog_slot(env.vif.cycle + 1) % ReviewPeriod != target) @(posedge env.vif.clk);
      @(negedge env.vif.clk);
      frame = env.send_frame(payloads[i]);
      sent.push_back(frame);
      if (i % 8 == 7) env.log.info($sformatf("run %0d: %0d frames queued", run, i + 1));
    end
    env.feed.wait_idle();
    traffic_end = env.vif.cycle;
    env.log.info($sformatf("run %0d: traffic from cycle %0d to %0d", run, sent[0].beat_cycle[0],
                           traffic_end));
    while (claims_running) @(posedge env.vif.clk);
    env.drain(600);
    env.check_counters(listed);
    env.board.report_latency(1'b0);
    records = env.board.history[watched];

    // First beats of the watched pairs
    foreach (sent[i])
    for (int b = 0; b < sent[i].beat_cycle.size(); b += ReviewPeriod)
    pair_cycles.push_back(sent[i].beat_cycle[b]);
    land_slot = backlog_slot(sent[0].beat_cycle[0]) % ReviewPeriod;
    off_phase = 0;
    foreach (pair_cycles[i]) if (backlog_slot(pair_cycles[i] + 2) % 8 != 4) off_phase++;
  endtask

  // The watched tenant sends pairs of one-beat messages four cycles apart, alone, beside seven
  // tenants that saturate every bank, and then also while row commits to bank 0 are forced at
  // every phase of the pair period
  task test_review_claim_isolation();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    ud_model watched_model;
    int part[NumTenants][6];
    int a = 5;
    int saturators[$] = '{0, 1, 2, 3, 4, 6, 7};
    int features[$] = '{0, 1, 2, 3};
    int msg_type = 6;
    int filler_type = 3;
    int spare_type = 11;
    int frame_count = 32;
    int write_count = 16;
    int frame_beats = MaxPayload / 8;
    bytes_t payloads[$];
    ud_tb_rec records[3][$];
    longint latency_max[3];
    longint unsigned traffic_end[3];
    longint unsigned pair_cycles[3][$];
    int land_slot[3];
    int off_phase[3];
    longint worst_step;
    int misplaced = 0;
    int offsets[int];

    budget(400000);
    env.start();

    // Fields of the watched and the filler type in one beat
    table_.set_field(msg_type, 0, 2, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 1, 4, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, 2, 5, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 3, 7, 1, rng.chance(50), 1'b0);
    table_.set_field(filler_type, 0, 2, 1, rng.chance(50), 1'b0);
    table_.set_field(filler_type, 1, 3, 2, rng.chance(50), rng.chance(50));
    table_.set_field(filler_type, 2, 5, 2, rng.chance(50), rng.chance(50));
    table_.set_field(filler_type, 3, 7, 1, rng.chance(50), 1'b0);

    // Watched tenant: four depth-4 trees in tree slots 0 to 3 of bank 0, two rows
    foreach (models[t]) begin
      models[t] = null;
      alone[t]  = null;
      part[t]   = '{0, 0, 0, 0, 0, 0};
    end
    watched_model = blank_model(a, msg_type, 4);
    for (int slot = 0; slot < 4; slot++) begin
      ud_tree tree = watched_model.add_tree(8 * slot, 4, slot);
      full_tree(watched_model, table_, tree, features);
    end
    part[a] = '{0, 1, 0, 3, 0, 63};
    void'(watched_model.layout(table_, 0, 1, 0, 63, rng));
    env.log.check(watched_model.row_count[0] == 2, $sformatf(
                  "testbench: the watched tenant holds %0d rows in bank 0, expected 2",
                  watched_model.row_count[0]));
    models[a] = watched_model;
    alone[a]  = watched_model;

    // Saturating tenants: one depth-5 tree per bank spread over four rows, on the fillers
    foreach (saturators[k]) begin
      int t = saturators[k];
      int row_lo = 2 + 4 * k;
      ud_model model = blank_model(t, filler_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = model.add_tree(8 * (4 + k) + bank, 5, int'(rng.range(0, model.nout - 1)));
        full_tree(model, table_, tree, features);
      end
      part[t] = '{row_lo, row_lo + 3, 4 + k, 4 + k, 64 + 32 * k, 95 + 32 * k};
      void'(model.layout(table_, row_lo, row_lo, part[t][4], part[t][5], rng));
      for (int bank = 0; bank < NumBanks; bank++) begin
        split_rows(model, bank);
        split_rows(model, bank);
      end
      models[t] = model;
    end
    env.board.overflow_ok = '{default: 1'b1};
    env.board.overflow_ok[a] = 1'b0;

    // Watched messages in beats 0 and 4 of every sixteen, one-beat fillers elsewhere
    for (int f = 0; f < frame_count; f++) begin
      bytes_t payload;
      for (int beat = 0; beat < frame_beats; beat++) begin
        bytes_t message;
        if (beat % ReviewPeriod == 0 || beat % ReviewPeriod == 4)
          message = built_message(table_, watched_model, msg_type, 8);
        else
          message = built_message(table_, models[saturators[rng.range(0, 6)]], filler_type, 8);
        foreach (message[j]) payload.push_back(message[j]);
      end
      payloads.push_back(payload);
    end
    env.sink.ready_pct = 100;

    // Run 1: the watched tenant alone, no host writes
    claim_addr.delete();
    claim_forced.delete();
    claim_name.delete();
    review_run(1, table_, alone, a, part, payloads, spare_type, records[0], traffic_end[0],
               pair_cycles[0], land_slot[0], off_phase[0]);
    latency_max[0] = env.board.latency_max[a];

    // Run 2: saturating tenants, no host writes
    review_run(2, table_, models, a, part, payloads, spare_type, records[1], traffic_end[1],
               pair_cycles[1], land_slot[1], off_phase[1]);
    latency_max[1] = env.board.latency_max[a];

    // Run 3: saturating tenants and forced row commits to bank 0 row 31, which no tenant owns
    for (int k = 0; k < write_count; k++) begin
      claim_addr.push_back(64'h08000 + 64'(8 * 31));
      claim_forced.push_back(1'b1);
      claim_name.push_back($sformatf("row commit %0d, bank 0 row 31", k));
    end
    review_run(3, table_, models, a, part, payloads, spare_type, records[2], traffic_end[2],
               pair_cycles[2], land_slot[2], off_phase[2]);
    latency_max[2] = env.board.latency_max[a];
    claim_check(3, traffic_end[2]);

    // Pairs at the phase of the review case in every run
    for (int run = 0; run < 3; run++) begin
      env.log.check(land_slot[run] == ReviewLandSlot, $sformatf(
                    "testbench: run %0d: first beats land at phase %0d of sixteen, expected %0d",
                    run + 1,
                    land_slot[run],
                    ReviewLandSlot
                    ));
      env.log.check_equal(pair_cycles[run].size(), pair_cycles[0].size(), "testbench: pairs sent");
      for (int i = 0; i < pair_cycles[0].size(); i++) begin
        if (i >= pair_cycles[run].size()) break;
        if (pair_cycles[run][i] - pair_cycles[run][0] != pair_cycles[0][i] - pair_cycles[0][0])
          misplaced++;
      end
      misplaced += off_phase[run];
    end
    env.log.check(misplaced == 0, $sformatf(
                  "testbench: %0d pairs off the phase of the review case", misplaced));

    // Response of every write against the last pair before it
    foreach (claim_end[k]) begin
      int offset = -1;
      for (int i = 0; i < pair_cycles[2].size(); i++)
        if (pair_cycles[2][i] <= claim_end[k]) offset = int'(claim_end[k] - pair_cycles[2][i]);
      if (offset >= 0) offsets[offset % ReviewPeriod] = 1;
      env.log.info($sformatf("row commit %0d: B %0d cycles after the first message of a pair", k,
                             offset));
    end
    env.log.info($sformatf("B responses at %0d of %0d phases of the pair period", offsets.num(),
                           ReviewPeriod));
    env.log.check(offsets.num() >= 8, $sformatf(
                  "testbench: the writes meet only %0d phases of the pair period", offsets.num()));

    // The watched tenant against its run alone
    for (int run = 1; run < 3; run++) begin
      void'(compare_runs(a, run + 1, records[0], records[run], worst_step));
      env.log.info($sformatf(
                   "run %0d: worst latency of tenant %0d is %0d cycles, %0d alone (limits %0d and alone + 2)",
                   run + 1,
                   a,
                   latency_max[run],
                   latency_max[0],
                   LatencyTarget
                   ));
      env.log.check(latency_max[run] <= latency_max[0] + 2, $sformatf(
                    "run %0d: worst latency of tenant %0d is %0d cycles, more than two above %0d alone",
                    run + 1,
                    a,
                    latency_max[run],
                    latency_max[0]
                    ));
    end
    for (int run = 0; run < 3; run++)
      env.log.check(latency_max[run] <= LatencyTarget, $sformatf(
                    "run %0d: worst latency of tenant %0d is %0d cycles, above the specification's %0d",
                    run + 1,
                    a,
                    latency_max[run],
                    LatencyTarget
                    ));
    env.log.check(records[0].size() == pair_cycles[0].size() * 2, $sformatf(
                  "testbench: the watched tenant made %0d records for %0d pairs",
                  records[0].size(),
                  pair_cycles[0].size()));
  endtask
