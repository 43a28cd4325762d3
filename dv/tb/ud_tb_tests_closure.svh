  // Host claims, queue order, backlog timing and port resets

  // Forced host write claims

  // A host write waits up to 63 cycles for its memory's one-in-64 spacing, then loses at most 256
  // cycles to grants and takes the next cycle that its memory spends on a backlogged tenant.
  // Taking the beat and returning B have no stated delay, so they are allowed ClaimSlack cycles on
  // top.
  localparam int ClaimSpacing = 63;
  localparam int ClaimWait = 256;
  localparam int ClaimSlack = 16;
  localparam int ClaimTimeout = 4000;

  // One single-beat INCR write, timed from its W handshake to its B response
  task claim_write(longint unsigned addr, longint unsigned data, output longint wait_cycles,
                   output bit [1:0] resp, output longint unsigned answered);
    bit [AxiIdW-1:0] id = AxiIdW'(rng.next());
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_done = 1'b0;
    longint unsigned accepted = 0;
    int waited = 0;

    @(posedge env.vif.clk);
    env.vif.load_awvalid <= 1'b1;
    env.vif.load_awaddr  <= AxiAddrW'(addr);
    env.vif.load_awlen   <= 8'd0;
    env.vif.load_awsize  <= 3'd3;
    env.vif.load_awburst <= 2'b01;
    env.vif.load_awid    <= id;
    env.vif.load_wvalid  <= 1'b1;
    env.vif.load_wdata   <= data;
    env.vif.load_wstrb   <= 8'hFF;
    env.vif.load_wlast   <= 1'b1;
    env.vif.load_bready  <= 1'b1;
    resp = 2'b11;
    wait_cycles = -1;
    answered = 0;

    while (!b_done && waited < ClaimTimeout) begin
      @(posedge env.vif.clk);
      waited++;

      // Take the response of a write whose beat went in at an earlier edge
      if (aw_done && w_done && env.vif.load_bvalid === 1'b1) begin
        b_done = 1'b1;
        answered = env.vif.cycle;
        wait_cycles = longint'(env.vif.cycle - accepted);
        resp = env.vif.load_bresp;
        if (env.vif.load_bid !== id)
          env.log.error($sformatf("axi: bid %0d, expected %0d", env.vif.load_bid, id));
        env.vif.load_bready <= 1'b0;
      end else if (env.vif.load_bvalid === 1'b1) begin
        env.log.error($sformatf("axi: write response before the beat of 0x%05h was taken", addr));
      end

      if (!aw_done && env.vif.load_awready === 1'b1) begin
        aw_done = 1'b1;
        env.vif.load_awvalid <= 1'b0;
      end
      if (!w_done && env.vif.load_wready === 1'b1) begin
        w_done = 1'b1;
        accepted = env.vif.cycle;
        env.vif.load_wvalid <= 1'b0;
        env.vif.load_wlast  <= 1'b0;
      end
    end
    if (!b_done) begin
      env.log.error($sformatf("axi: no write response for 0x%05h within %0d cycles", addr,
                              ClaimTimeout));
      env.vif.load_awvalid <= 1'b0;
      env.vif.load_wvalid  <= 1'b0;
      env.vif.load_bready  <= 1'b0;
    end
    env.host.axi_bursts++;
  endtask

  // Host writes of one run, with what each must show
  longint unsigned claim_addr[$];
  bit claim_forced[$];
  string claim_name[$];
  longint claim_wait[$];
  longint unsigned claim_end[$];
  bit claims_running;

  // Issue the writes one after the other once the traffic has run for lead cycles
  task claim_writes(ud_tb_frame first, int lead);
    claim_wait.delete();
    claim_end.delete();
    while (first.beat_cycle.size() == 0) @(posedge env.vif.clk);
    repeat (lead) @(posedge env.vif.clk);
    foreach (claim_addr[i]) begin
      longint wait_cycles;
      longint unsigned answered;
      bit [1:0] resp;
      claim_write(claim_addr[i], 64'h0, wait_cycles, resp, answered);
      env.log.check(resp == 2'b00, $sformatf("%s answered %0d, expected OKAY", claim_name[i], resp));
      env.log.info($sformatf("%s: B %0d cycles after its W beat", claim_name[i], wait_cycles));
      claim_wait.push_back(wait_cycles);
      claim_end.push_back(answered);
      repeat (8) @(posedge env.vif.clk);
    end
    claims_running = 1'b0;
  endtask

  // One run from reset: install the models, send every frame at a fixed wheel phase, and make
  // the host writes of claim_addr while the traffic lasts
  task claim_run(int run, ud_field_table table_, ud_model models[NumTenants], int watched,
                 int part[NumTenants][6], int wheel_slots[NumTenants][$], bytes_t frames[$],
                 int phase, output int phase_seen, output ud_tb_rec records[$],
                 output longint unsigned traffic_end);
    longint unsigned release_cycle;
    int listed[$];
    ud_tb_frame first;

    env.reset_dut(8);
    release_cycle = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);

    // Partitions, wheel slots and models
    foreach (models[t]) begin
      if (models[t] == null) continue;
      setup_partition(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5]);
      own_wheel_slots(t, wheel_slots[t]);
      install(models[t], table_);
      env.enable_tenant(t, 1'b1);
      listed.push_back(t);
    end
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    env.log.info($sformatf(
                 "run %0d: %0d tenants enabled, %0d frames, %0d host writes",
                 run,
                 listed.size(),
                 frames.size(),
                 claim_addr.size()
                 ));

    // Send every frame back to back from a fixed wheel phase
    env.feed.wait_idle();
    repeat (64) @(posedge env.vif.clk);
    while ((env.vif.cycle - release_cycle) % 32 != longint'(phase)) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    foreach (frames[i]) begin
      ud_tb_frame frame = env.send_frame(frames[i]);
      if (i == 0) first = frame;
    end

    // Host writes under the traffic
    claims_running = claim_addr.size() != 0;
    if (claims_running) begin
      fork
        claim_writes(first, 600);
      join_none
    end

    while (first.beat_cycle.size() == 0) @(posedge env.vif.clk);
    phase_seen = int'((first.beat_cycle[0] - release_cycle) % 32);
    env.feed.wait_idle();
    traffic_end = env.vif.cycle;
    env.log.info($sformatf("run %0d: traffic from cycle %0d to %0d", run, first.beat_cycle[0],
                           traffic_end));
    while (claims_running) @(posedge env.vif.clk);
    env.drain(600);
    env.check_counters(listed);
    env.board.report_latency(1'b0);
    records = env.board.history[watched];
  endtask

  // Check the host writes of a run against the bound and, for a forced claim, against the
  // saturation it needs
  function void claim_check(int run, longint unsigned traffic_end);
    env.log.check_equal(claim_wait.size(), claim_addr.size(), $sformatf(
                        "run %0d: host writes answered", run));
    foreach (claim_wait[i]) begin
      if (i >= claim_addr.size()) break;
      env.log.check(
          claim_wait[i] >= 0 && claim_wait[i] <= ClaimSpacing + ClaimWait + ClaimSlack, $sformatf(
          "run %0d: %s took %0d cycles, above the bound of %0d + %0d + %0d",
          run,
          claim_name[i],
          claim_wait[i],
          ClaimSpacing,
          ClaimWait,
          ClaimSlack
          ));
      if (claim_forced[i]) begin
        env.log.check(claim_wait[i] >= ClaimWait, $sformatf(
                      "testbench: run %0d: %s took %0d cycles, so its memory had an idle cycle",
                      run,
                      claim_name[i],
                      claim_wait[i]
                      ));
        env.log.check(claim_end[i] < traffic_end, $sformatf(
                      "testbench: run %0d: %s ended after the traffic", run, claim_name[i]));
      end
    end
  endfunction

  // Fields of the latency type and the fillers, and the latency tenant's model: a depth-3 tree
  // rooted on the late field in slot 0 of every bank, one row per bank, and one wheel slot in
  // eight of every bank
  function ud_model claim_latency_model(ud_field_table table_, int a, int msg_type, int filler_type,
                                        int late, ref int wide[$]);
    ud_model model;
    int early[$];
    table_.set_field(msg_type, 0, 2, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 1, 5, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, 2, 8, 4, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 3, 13, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 4, 17, 3, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 5, 22, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, late, 60, 4, 1'b0, 1'b0);
    for (int f = 0; f < 6; f++) begin
      table_.set_field(msg_type, 10 + f, 26 + 5 * f, int'(rng.range(1, 4)), rng.chance(50),
                       rng.chance(50));
      early.push_back(f);
      wide.push_back(f);
      wide.push_back(10 + f);
    end
    wide.push_back(late);
    table_.set_field(filler_type, 0, 2, 1, 1'b0, 1'b0);
    table_.set_field(filler_type, 1, 3, 2, rng.chance(50), rng.chance(50));
    table_.set_field(filler_type, 2, 5, 2, rng.chance(50), rng.chance(50));
    table_.set_field(filler_type, 3, 7, 1, rng.chance(50), 1'b0);

    model = blank_model(a, msg_type, 4);
    for (int bank = 0; bank < NumBanks; bank++) begin
      ud_tree tree = model.add_tree(bank, 3, bank % 4);
      full_tree(model, table_, tree, early);
      tree.set_node(1, late, model.random_threshold(rng, table_, late, 1'b0));
    end
    void'(model.layout(table_, 0, 0, 0, 63, rng));
    for (int bank = 0; bank < NumBanks; bank++)
    env.log.check(model.row_count[bank] == 1, $sformatf(
                  "testbench: latency tenant bank %0d holds %0d rows, expected 1",
                  bank,
                  model.row_count[bank]
                  ));
    return model;
  endfunction

  // Compare the latency tenant of the shared run with its run alone
  function void claim_compare(int a, int run, int phase_seen[2], ud_tb_rec records[2][$],
                              longint latency_max[2]);
    longint worst_step;
    env.log.check(phase_seen[1] == phase_seen[0], $sformatf(
                  "testbench: run %0d started at wheel phase %0d, run 1 at %0d",
                  run,
                  phase_seen[1],
                  phase_seen[0]
                  ));
    void'(compare_runs(a, run, records[0], records[1], worst_step));
    env.log.info($sformatf(
                 "run %0d: worst latency of tenant %0d is %0d cycles, %0d alone (targets 24 and alone + 2)",
                 run,
                 a,
                 latency_max[1],
                 latency_max[0]
                 ));
    env.log.check(latency_max[1] <= latency_max[0] + 2, $sformatf(
                  "run %0d: worst latency of tenant %0d is %0d cycles, more than two above %0d alone",
                  run,
                  a,
                  latency_max[1],
                  latency_max[0]
                  ));
    for (int k = 0; k < 2; k++)
      env.log.check(latency_max[k] <= LatencyTarget, $sformatf(
                    "run %0d: worst latency of tenant %0d is %0d cycles, above %0d",
                    (k == 0) ? 1 : run,
                    a,
                    latency_max[k],
                    LatencyTarget
                    ));
    env.log.check(records[0].size() > 200, $sformatf(
                  "testbench: the latency tenant made only %0d records", records[0].size()));
  endfunction

  // Row commits that wait 256 cycles under saturation, beside a tenant inside its share
  task test_host_claim_rows();
    ud_field_table table_ = new();
    ud_model latency_model;
    ud_model row_models[NumTenants];
    ud_model filler_models[NumTenants];
    int part_alone[NumTenants][6];
    int part_rows[NumTenants][6];
    int part_fillers[NumTenants][6];
    int wheel_slots[NumTenants][$];
    int wide[$];
    bytes_t frames[$];
    int phase_seen[2];
    ud_tb_rec records[2][$];
    longint latency_max[2];
    longint unsigned traffic_end;
    int a = 5;
    int row_tenants[$] = '{0, 1, 2, 3, 4, 6, 7};
    int filler_tenants[$] = '{0, 1};
    int msg_type = 9;
    int filler_type = 3;
    int late = 8;
    int groups = 0;

    budget(400000);
    env.start();
    latency_model = claim_latency_model(table_, a, msg_type, filler_type, late, wide);
    wheel_slots[a] = '{0, 8, 16, 24};
    foreach (row_models[t]) begin
      row_models[t] = null;
      part_alone[t] = '{0, 0, 0, 0, 0, 0};
    end
    part_alone[a] = '{0, 0, 0, 0, 0, 63};
    part_rows[a] = part_alone[a];
    row_models[a] = latency_model;

    // Row tenants: one depth-5 tree per bank spread over four rows, so seven of them need 28
    // rows of every bank per message of the latency type against about 13 cycles
    foreach (row_tenants[k]) begin
      int t = row_tenants[k];
      int row_lo = 1 + 4 * k;
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = model.add_tree(8 * (1 + k) + bank, 5, int'(rng.range(0, model.nout - 1)));
        full_tree(model, table_, tree, wide);
      end
      part_rows[t] = '{row_lo, row_lo + 3, 1 + k, 1 + k, 64 + 32 * k, 95 + 32 * k};
      void'(model.layout(table_, row_lo, row_lo, part_rows[t][4], part_rows[t][5], rng));
      for (int bank = 0; bank < NumBanks; bank++) begin
        split_rows(model, bank);
        split_rows(model, bank);
      end
      row_models[t] = model;
    end

    // Models that shape the fillers, which no tenant of this test subscribes
    foreach (filler_tenants[k]) begin
      int t = filler_tenants[k];
      int slot_lo = (k == 0) ? 1 : 8;
      int slot_hi = (k == 0) ? 7 : 15;
      ud_model model = blank_model(t, filler_type, 2);
      for (int s = slot_lo + slot_lo % 2; s <= slot_hi; s += 2) begin
        ud_tree tree = model.add_tree(8 * s, 3, (s / 2) % 2);
        full_tree(model, table_, tree, '{0, 1, 2, 3});
      end
      part_fillers[t] = '{1 + k, 1 + k, slot_lo, slot_hi, 64 + 64 * k, 127 + 64 * k};
      void'(model.layout(table_, 1 + k, 1 + k, part_fillers[t][4], part_fillers[t][5], rng));
      filler_models[t] = model;
    end
    env.board.overflow_ok = '{default: 1'b1};
    env.board.overflow_ok[a] = 1'b0;

    // Pack one message of the latency type and four eight-byte fillers a group, in full payloads
    begin
      bytes_t payload;
      while (groups < 280) begin
        bytes_t group;
        bytes_t message = built_message(table_, latency_model, msg_type, int'(rng.range(64, 72)));
        foreach (message[j]) group.push_back(message[j]);
        for (int n = 0; n < 4; n++) begin
          message = built_message(table_, filler_models[filler_tenants[n%2]], filler_type, 8);
          foreach (message[j]) group.push_back(message[j]);
        end
        if (payload.size() + group.size() > MaxPayload) begin
          frames.push_back(payload);
          payload.delete();
        end
        foreach (group[j]) payload.push_back(group[j]);
        groups++;
      end
      frames.push_back(payload);
    end
    env.sink.ready_pct = 100;
    env.log.info($sformatf("%0d frames of %0d message groups", frames.size(), groups));

    // Run 1: the latency tenant alone, no host writes
    claim_addr.delete();
    claim_forced.delete();
    claim_name.delete();
    begin
      ud_model alone[NumTenants];
      foreach (alone[t]) alone[t] = (t == a) ? latency_model : null;
      claim_run(1, table_, alone, a, part_alone, wheel_slots, frames, 3, phase_seen[0], records[0],
                traffic_end);
      latency_max[0] = env.board.latency_max[a];
    end

    // Run 2: seven row tenants keep every bank busy. Row commits to free rows must be forced, and
    // a leaf write finds idle cycles.
    for (int bank = 1; bank <= 3; bank++) begin
      claim_addr.push_back(64'h08000 + 64'(8 * (32 * bank + 31)));
      claim_forced.push_back(1'b1);
      claim_name.push_back($sformatf("row commit, bank %0d row 31", bank));
    end
    claim_addr.push_back(LoadLeaf + 64'(8 * (512 * 2 + 500)));
    claim_forced.push_back(1'b0);
    claim_name.push_back("leaf write, bank 1 sub-bank 0 word 500");
    claim_run(2, table_, row_models, a, part_rows, wheel_slots, frames, 3, phase_seen[1],
              records[1], traffic_end);
    latency_max[1] = env.board.latency_max[a];
    claim_check(2, traffic_end);
    claim_compare(a, 2, phase_seen, records, latency_max);
  endtask

  // Leaf writes to a leaf sub-bank that backlogged tenants read in every cycle, beside a tenant
  // inside its share. Three leaf tenants keep their trees in the even tree slots 2 to 14 of bank
  // 0, so each of their jobs reads leaf sub-bank 0 of bank 0 once per tree.
  task test_host_claim_leaves();
    ud_field_table table_ = new();
    ud_model latency_model;
    ud_model models[NumTenants];
    int part_alone[NumTenants][6];
    int part[NumTenants][6];
    int wheel_slots[NumTenants][$];
    int reads_per_job[NumTenants];
    int wide[$];
    bytes_t frames[$];
    int phase_seen[3];
    ud_tb_rec records[3][$];
    ud_tb_rec quiet[NumTenants][$];
    longint latency_max[3];
    longint unsigned traffic_end[3];
    longint unsigned traffic_start;
    longint unsigned first_write;
    longint unsigned offset;
    longint unsigned moved_at;
    int moved_tenant = -1;
    int a = 5;
    int leaf_tenants[$] = '{0, 1, 2};
    int leaf_words[$] = '{300, 370, 430};
    int msg_type = 9;
    int filler_type = 3;
    int late = 8;
    int groups = 0;
    int fillers = 8;
    longint unsigned reads = 0;

    budget(400000);
    env.start();
    latency_model = claim_latency_model(table_, a, msg_type, filler_type, late, wide);
    wheel_slots[a] = '{0, 8, 16, 24};
    foreach (models[t]) begin
      models[t] = null;
      part_alone[t] = '{0, 0, 0, 0, 0, 0};
      reads_per_job[t] = 0;
    end
    part_alone[a] = '{0, 0, 0, 0, 0, 63};
    part[a] = part_alone[a];
    models[a] = latency_model;
    reads_per_job[a] = 1;

    // Leaf tenants: two, two and three depth-2 trees on the fillers, one row of bank 0 each
    foreach (leaf_tenants[k]) begin
      int t = leaf_tenants[k];
      int first = 7 * k / leaf_tenants.size();
      int last = 7 * (k + 1) / leaf_tenants.size() - 1;
      ud_model model = blank_model(t, filler_type, 2);
      for (int i = first; i <= last; i++) begin
        ud_tree tree = model.add_tree(8 * (2 + 2 * i), 2, i % 2);
        full_tree(model, table_, tree, '{0, 1, 2, 3});
      end
      part[t] = '{1 + k, 1 + k, 2 + 2 * first, 2 + 2 * last, 64 + 32 * k, 95 + 32 * k};
      void'(model.layout(table_, part[t][0], part[t][1], part[t][4], part[t][5], rng));
      env.log.check(model.row_count[0] == 1, "testbench: a leaf tenant needs more than one row");
      reads_per_job[t] = last - first + 1;
      models[t] = model;
    end
    env.board.overflow_ok = '{default: 1'b1};
    env.board.overflow_ok[a] = 1'b0;

    // Pack one message of the latency type and eight one-beat fillers a group, in full payloads
    begin
      bytes_t payload;
      while (groups < 280) begin
        bytes_t group;
        bytes_t message = built_message(table_, latency_model, msg_type, int'(rng.range(64, 72)));
        foreach (message[j]) group.push_back(message[j]);
        for (int n = 0; n < fillers; n++) begin
          message = built_message(table_, models[leaf_tenants[n%leaf_tenants.size()]],
                                  filler_type, 8);
          foreach (message[j]) group.push_back(message[j]);
        end
        if (payload.size() + group.size() > MaxPayload) begin
          frames.push_back(payload);
          payload.delete();
        end
        foreach (group[j]) payload.push_back(group[j]);
        groups++;
      end
      frames.push_back(payload);
    end
    env.sink.ready_pct = 100;
    env.log.info($sformatf("%0d frames of %0d message groups", frames.size(), groups));

    // Run 1: the latency tenant alone, no host writes
    claim_addr.delete();
    claim_forced.delete();
    claim_name.delete();
    begin
      ud_model alone[NumTenants];
      foreach (alone[t]) alone[t] = (t == a) ? latency_model : null;
      claim_run(1, table_, alone, a, part_alone, wheel_slots, frames, 3, phase_seen[0], records[0],
                traffic_end[0]);
      latency_max[0] = env.board.latency_max[a];
    end

    // Run 2: the leaf tenants without host writes
    claim_run(2, table_, models, a, part, wheel_slots, frames, 3, phase_seen[1], records[1],
              traffic_end[1]);
    latency_max[1] = env.board.latency_max[a];
    foreach (env.board.history[t]) quiet[t] = env.board.history[t];

    // Count the reads of the sub-bank from the records presented while the traffic ran
    traffic_start = traffic_end[1];
    foreach (quiet[t])
      foreach (quiet[t][i]) begin
        if (quiet[t][i].first_cycle < traffic_start) traffic_start = quiet[t][i].first_cycle;
        if (quiet[t][i].first_cycle <= traffic_end[1]) reads += reads_per_job[t];
      end
    env.log.info($sformatf(
                 "run 2: leaf sub-bank 0 of bank 0 read %0d times by the records presented from cycle %0d to %0d, %0.3f a cycle",
                 reads,
                 traffic_start,
                 traffic_end[1],
                 real'(reads) / real'(traffic_end[1] - traffic_start + 1)
                 ));

    // Run 3: the same with leaf writes to words of the sub-bank that no tree uses
    foreach (leaf_words[i]) begin
      claim_addr.push_back(LoadLeaf + 64'(8 * leaf_words[i]));
      claim_forced.push_back(1'b0);
      claim_name.push_back($sformatf("leaf write, bank 0 sub-bank 0 word %0d", leaf_words[i]));
    end
    claim_run(3, table_, models, a, part, wheel_slots, frames, 3, phase_seen[2], records[2],
              traffic_end[2]);
    latency_max[2] = env.board.latency_max[a];
    claim_check(3, traffic_end[2]);

    // Find the first record of any tenant that moved against run 2, in run 3's cycles. A write
    // that takes only idle cycles moves nothing.
    env.log.check(phase_seen[2] == phase_seen[1], "testbench: runs 2 and 3 start at other phases");
    offset = traffic_end[2] - traffic_end[1];
    moved_at = traffic_end[2] + 1000;
    foreach (quiet[t]) begin
      for (int i = 0; i < env.board.history[t].size() && i < quiet[t].size(); i++) begin
        ud_tb_rec with_write = env.board.history[t][i];
        ud_tb_rec without = quiet[t][i];
        longint unsigned at = without.first_cycle + offset;
        if (with_write.first_cycle != at || with_write.tdata != without.tdata) begin
          if (with_write.first_cycle < at) at = with_write.first_cycle;
          if (at < moved_at) begin
            moved_at = at;
            moved_tenant = t;
          end
          break;
        end
      end
    end

    // Judge the first write, the only one that meets the traffic of run 2 unchanged
    first_write = claim_end[0] - longint'(claim_wait[0]);
    env.log.check(moved_at > first_write, $sformatf(
                  "testbench: a record moved in cycle %0d, before the first write's W beat in %0d",
                  moved_at,
                  first_write
                  ));
    if (moved_tenant >= 0)
      env.log.info($sformatf("run 3: the first record that moved is tenant %0d's, presented in cycle %0d",
                             moved_tenant, moved_at));
    else env.log.info("run 3: no record moved against run 2");
    foreach (claim_wait[k])
      env.log.info($sformatf("%s: answered %0d cycles after its W beat in cycle %0d", claim_name[k],
                             claim_wait[k], claim_end[k] - longint'(claim_wait[k])));
    if (claim_wait[0] < ClaimWait) begin
      bit moved = moved_tenant >= 0 && moved_at <= claim_end[0] + 64;
      env.log.check(!moved, $sformatf(
                    "%s answered %0d cycles after its W beat, and tenant %0d's records move from cycle %0d on, so it took a read cycle of a backlogged tenant before waiting %0d cycles",
                    claim_name[0],
                    claim_wait[0],
                    moved_tenant,
                    moved_at,
                    ClaimWait
                    ));
      env.log.check(moved, $sformatf(
                    "testbench: %s answered %0d cycles after its W beat in an idle cycle of the sub-bank, so the forced claim was not reached",
                    claim_name[0],
                    claim_wait[0]
                    ));
    end

    // The latency tenant against its run alone
    begin
      int seen[2] = '{phase_seen[0], phase_seen[2]};
      ud_tb_rec runs[2][$];
      longint worst[2] = '{latency_max[0], latency_max[2]};
      runs[0] = records[0];
      runs[1] = records[2];
      claim_compare(a, 3, seen, runs, worst);
    end
  endtask

  // A later message overtaking one that waits to be queued (DR-2)

  // Four contexts of the tenant hold messages C1 to C4 of sixteen rows each in bank 0. Message M1
  // starts right after C4 and finds them all busy, and M2 starts in the beat where M1 ends. The
  // gap before M1 moves its span across the cycle in which C1's context frees.
  task test_dr2_queue_race();
    ud_field_table table_ = new();
    ud_model model;
    int features[$] = '{0, 1, 2, 3};
    int t = 4;
    int msg_type = 5;
    int filler_type = 6;
    int cases = 0;
    longint before_start = 0;
    longint after_end = 0;
    longint nearest_lo = 1000;
    longint nearest_hi = -1000;

    budget(200000);
    bring_up();
    table_.set_field(msg_type, 0, 2, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 1, 4, 1, rng.chance(50), 1'b0);
    table_.set_field(msg_type, 2, 5, 2, rng.chance(50), rng.chance(50));
    table_.set_field(msg_type, 3, 7, 1, rng.chance(50), 1'b0);
    setup_single(t, table_);

    // Eight full depth-6 trees in bank 0, sixteen rows
    model = blank_model(t, msg_type, 4);
    for (int s = 0; s < 8; s++) begin
      ud_tree tree = model.add_tree(8 * s, 6, s % 4);
      full_tree(model, table_, tree, features);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    env.log.check(model.row_count[0] == 16, $sformatf(
                  "testbench: bank 0 holds %0d rows, expected 16", model.row_count[0]));
    install(model, table_);
    env.sink.ready_pct = 100;

    // Sweep the gap before M1, M1's length in beats and its start byte
    for (int gap = 0; gap <= 40; gap++) begin
      for (int span = 1; span <= 4; span++) begin
        for (int pick = 0; pick < 2; pick++) begin
          bytes_t payload;
          bytes_t message;
          ud_tb_frame frame;
          int start_byte = (pick == 0) ? 2 : int'(rng.range(0, 7));
          int end_byte;
          int length;
          int first_record = env.board.history[t].size();
          int start_beat = 9;
          longint unsigned c1_record;
          longint unsigned m1_start;
          longint unsigned m1_end;

          // Unsubscribed lead-in so that M1 starts at start_byte of beat 9
          message = env.make_message(8 + start_byte, filler_type);
          foreach (message[i]) payload.push_back(message[i]);
          for (int c = 0; c < 4; c++) begin
            message = built_message(table_, model, msg_type, 16);
            foreach (message[i]) payload.push_back(message[i]);
          end

          // M1 ends at end_byte of beat 9 + span, M2 and M3 follow in the same beat
          end_byte = int'(rng.range(start_byte > 1 ? start_byte - 1 : 0, 6));
          length = 8 * span + end_byte - start_byte + 1;
          message = built_message(table_, model, msg_type, length);
          foreach (message[i]) payload.push_back(message[i]);
          for (int m = 0; m < 2; m++) begin
            message = built_message(table_, model, msg_type, 16);
            foreach (message[i]) payload.push_back(message[i]);
          end
          frame = env.send_frame(payload);
          if (gap > 0) frame.gap_before[start_beat] = gap;
          env.drain(800);
          cases++;

          // Where C1's record fell against M1's span
          if (env.board.history[t].size() < first_record + 7) continue;
          c1_record = env.board.history[t][first_record].first_cycle;
          m1_start = frame.beat_cycle[start_beat];
          m1_end = frame.beat_cycle[start_beat+span];
          if (c1_record < m1_start) before_start++;
          if (c1_record > m1_end) after_end++;
          if (longint'(c1_record - m1_start) < nearest_lo)
            nearest_lo = longint'(c1_record - m1_start);
          if (longint'(c1_record - m1_start) > nearest_hi)
            nearest_hi = longint'(c1_record - m1_start);
        end
      end
      if (gap % 8 == 7) env.log.info($sformatf("%0d cases sent", cases));
    end
    env.log.info($sformatf(
                 "%0d cases: C1's record %0d to %0d cycles from M1's first beat, before it in %0d cases, after M1's last beat in %0d",
                 cases,
                 nearest_lo,
                 nearest_hi,
                 before_start,
                 after_end
                 ));
    env.log.check(before_start > 0 && after_end > 0,
                  "testbench: the sweep did not move M1 across the freeing of C1's context");
    finish_traffic('{t});
  endtask

  // Cycle in which backlog is sampled for a grant

  // Wheel slot of the grant decision in testbench cycle c, counting from cycle 0, the first
  // cycle after reset
  longint unsigned backlog_release;

  function int backlog_slot(longint unsigned c);
    return int'((c - backlog_release - 1) % 32);
  endfunction

  // Grants of M1 and M2 by the owner-slot and backlog rules. M1's field lands in cycle land1 and
  // M1 ends in end1, M2's field lands in land2 and M2 ends in end2.
  function void backlog_grants(int slot, longint unsigned land1, longint unsigned end1,
                               longint unsigned land2, longint unsigned end2,
                               output longint unsigned grant1, output longint unsigned grant2);
    longint unsigned n = land1 + 2;
    forever begin
      bit backlogged = n >= end2 + 3 && n >= end1 + 3;
      if (backlog_slot(n) == slot || backlogged) break;
      n++;
    end
    grant1 = n;
    n = (grant1 + 1 > land2 + 2) ? grant1 + 1 : land2 + 2;
    forever begin
      bit backlogged = n >= end2 + 3 && n <= grant1 + 1;
      if (backlog_slot(n) == slot || backlogged) break;
      n++;
    end
    grant2 = n;
  endfunction

  // One slot of an otherwise idle bank and a one-row model. M1 waits for the slot until M2 ends
  // and makes the tenant backlogged, and M2 then waits for the next turn of the wheel unless
  // the backlog still counts M1. The end of M2 is swept one cycle at a time.
  task test_backlog_timing();
    ud_field_table table_ = new();
    ud_model model;
    ud_tree tree;
    int t = 6;
    int msg_type = 2;
    int slot = 17;
    int lead = 14;
    longint pipeline = -1;
    int flat = 0;
    int early = 0;
    int paired = 0;
    int turned = 0;

    budget(100000);
    env.start();
    env.reset_dut(8);
    backlog_release = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();

    // One depth-3 tree in bank 0 on a little-endian field in the first beat of the message
    table_.set_field(msg_type, 0, 2, 4, 1'b0, 1'b0);
    table_.set_field(msg_type, 1, 6, 1, 1'b0, 1'b0);
    env.write_field_table(table_);
    setup_partition(t, 0, 31, 0, 15, 0, 511);
    env.write_wheel(0, slot, t, 1'b1);
    model = blank_model(t, msg_type, 2);
    tree = model.add_tree(0, 3, 0);
    full_tree(model, table_, tree, '{0, 1});
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    env.log.check(model.row_count[0] == 1 && model.node_count() == 7,
                  "testbench: the model is not one row in bank 0");
    install(model, table_);
    env.enable_tenant(t, 1'b1);
    env.sink.ready_pct = 100;

    // Late ends first, so the first case calibrates the delay from grant to record
    for (int gap = 18; gap >= 0; gap--) begin
      for (int pass = 0; pass < 2; pass++) begin
        bytes_t messages[$];
        bytes_t payload;
        ud_tb_frame frame;
        int first_record = env.board.history[t].size();
        longint unsigned grant1;
        longint unsigned grant2;
        longint unsigned land1;
        longint unsigned end2;
        longint unsigned record1;
        longint unsigned record2;
        longint unsigned slot_cycle;
        int phase = (slot - lead - 1 + 64) % 32;

        for (int m = 0; m < 2; m++) begin
          bytes_t message = built_message(table_, model, msg_type, 16);
          foreach (message[i]) payload.push_back(message[i]);
        end

        // Start M1 so that its slot comes lead cycles after its field lands
        while (backlog_slot(env.vif.cycle + 1) != phase) @(posedge env.vif.clk);
        @(negedge env.vif.clk);
        frame = env.send_frame(payload);
        if (gap > 0) frame.gap_before[3] = gap;
        env.drain(200);

        if (env.board.history[t].size() != first_record + 2) begin
          env.log.error($sformatf("gap %0d: %0d records, expected 2",
                                  gap, env.board.history[t].size() - first_record));
          continue;
        end
        land1 = frame.beat_cycle[0];
        end2 = frame.beat_cycle[3];
        backlog_grants(slot, land1, frame.beat_cycle[1], frame.beat_cycle[2], end2, grant1, grant2);
        record1 = env.board.history[t][first_record].first_cycle;
        slot_cycle = land1 + 2;
        while (backlog_slot(slot_cycle) != slot) slot_cycle++;
        record2 = env.board.history[t][first_record+1].first_cycle;
        if (pipeline < 0) begin
          env.log.check(backlog_slot(grant1) == slot && grant2 > grant1 + 8,
                        "testbench: the first case does not grant both messages in their slot");
          pipeline = longint'(record1 - grant1);
          env.log.info($sformatf("grant to record: %0d cycles", pipeline));
        end

        env.log.info($sformatf(
                     "M2 ends %0d cycles after M1's slot cycle: from M1's field, M1 granted +%0d, M2 +%0d, slot +%0d, records +%0d and +%0d",
                     longint'(end2) - longint'(slot_cycle),
                     longint'(grant1 - land1),
                     longint'(grant2 - land1),
                     longint'(slot_cycle - land1),
                     longint'(record1 - land1),
                     longint'(record2 - land1)
                     ));

        // M1 exactly as the rules give it, M2 exactly when a wheel turn apart
        env.log.check_equal(record1, grant1 + 64'(pipeline), $sformatf(
                            "gap %0d: cycle of M1's record", gap));
        if (grant2 >= grant1 + 8) begin
          env.log.check_equal(record2, grant2 + 64'(pipeline), $sformatf(
                              "gap %0d: cycle of M2's record, granted in its slot", gap));
          turned++;
        end else begin
          env.log.check(record2 > record1 && record2 < record1 + 8, $sformatf(
                        "gap %0d: M2's record %0d cycles after M1's, expected a grant right after M1's",
                        gap,
                        longint'(record2 - record1)
                        ));
          paired++;
        end
        if (backlog_slot(grant1) == slot) flat++;
        else early++;
      end
    end
    env.log.info($sformatf(
                 "M1 granted early by backlog in %0d cases and in its slot in %0d; M2 right after M1 in %0d cases and a wheel turn later in %0d",
                 early,
                 flat,
                 paired,
                 turned
                 ));
    env.log.check(early > 0 && flat > 0 && paired > 0 && turned > 0,
                  "testbench: the sweep misses a side of the sampling cycle");
    finish_traffic('{t});
  endtask

  // Reset with every port busy

  // A single-beat write driven right after an edge, with the edges it waited for awready and
  // wready and the cycles from its W beat to B
  task reset_first_write(longint unsigned addr, longint unsigned data, output int aw_wait,
                         output int w_wait, output longint b_wait, output bit [1:0] resp);
    bit [AxiIdW-1:0] id = AxiIdW'(rng.next());
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    longint unsigned accepted = 0;
    int edges = 0;
    env.vif.load_awvalid <= 1'b1;
    env.vif.load_awaddr  <= AxiAddrW'(addr);
    env.vif.load_awlen   <= 8'd0;
    env.vif.load_awsize  <= 3'd3;
    env.vif.load_awburst <= 2'b01;
    env.vif.load_awid    <= id;
    env.vif.load_wvalid  <= 1'b1;
    env.vif.load_wdata   <= data;
    env.vif.load_wstrb   <= 8'hFF;
    env.vif.load_wlast   <= 1'b1;
    env.vif.load_bready  <= 1'b1;
    aw_wait = -1;
    w_wait = -1;
    b_wait = -1;
    resp = 2'b11;
    while (edges < ClaimTimeout) begin
      @(posedge env.vif.clk);
      edges++;
      if (aw_done && w_done && env.vif.load_bvalid === 1'b1) begin
        b_wait = longint'(env.vif.cycle - accepted);
        resp = env.vif.load_bresp;
        if (env.vif.load_bid !== id)
          env.log.error($sformatf("axi: bid %0d, expected %0d", env.vif.load_bid, id));
        break;
      end else if (env.vif.load_bvalid === 1'b1) begin
        env.log.error($sformatf("axi: write response before the beat of 0x%05h was taken", addr));
      end
      if (!aw_done && env.vif.load_awready === 1'b1) begin
        aw_done = 1'b1;
        aw_wait = edges;
        env.vif.load_awvalid <= 1'b0;
      end
      if (!w_done && env.vif.load_wready === 1'b1) begin
        w_done = 1'b1;
        w_wait = edges;
        accepted = env.vif.cycle;
        env.vif.load_wvalid <= 1'b0;
        env.vif.load_wlast  <= 1'b0;
      end
    end
    env.vif.load_awvalid <= 1'b0;
    env.vif.load_wvalid  <= 1'b0;
    env.vif.load_bready  <= 1'b0;
    env.host.axi_bursts++;
  endtask

  // Reset while a frame is on the feed, a staging burst is half written, an APB write is in its
  // access phase and records wait under backpressure. A feed beat, AW and W, an APB setup and
  // dec_tready then come in the first cycle after it.
  task test_reset_ports();
    ud_field_table table_ = new();
    ud_model model;
    ud_model empty;
    ud_tree tree;
    bytes_t messages[$];
    bytes_t payload;
    ud_tb_frame cut_frame;
    ud_tb_frame first_frame;
    int types[$];
    int t = 1;
    int check_type = 4;
    int row = 20;
    int staged = 0;
    int held_cycles = 0;
    int aw_wait[2];
    int w_wait[2];
    longint b_wait[2];
    bit [1:0] resp[2];
    bit first_tvalid;
    bit apb_ready;
    bit apb_error;
    int unsigned apb_data;
    bit [31:0] threshold = 32'd100;
    longint unsigned release_cycle;
    longint unsigned header;
    int unsigned data;

    budget(120000);
    bring_up();
    table_.randomize_table(rng, 100);
    table_.set_field(check_type, 0, 2, 2, 1'b0, 1'b0);
    setup_single(t, table_);
    model = new();
    model.generate_random(rng, table_, t, 0, 8, 4, 0, 15, 0, 15, 0, 511, 1'b0);
    install(model, table_);
    for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);

    // Traffic, then hold the gateway until records wait
    for (int n = 0; n < 60; n++)
    messages.push_back(built_message(
                       table_, model, types[rng.range(0, 32'(types.size()-1))], int'(rng.range(
                       64, 120))));
    env.sink.ready_pct = 100;
    env.send_messages(messages, 600);
    while (env.sink.records < 10) @(posedge env.vif.clk);
    env.sink.ready_pct = 0;
    do @(posedge env.vif.clk); while (!(env.vif.dec_tvalid === 1'b1 && env.vif.dec_tready === 1'b0));
    while (held_cycles < 48) begin
      @(posedge env.vif.clk);
      env.log.check(env.vif.dec_tvalid === 1'b1, "dec_tvalid dropped while the gateway stalled");
      held_cycles++;
    end
    env.feed.flush();
    env.feed.wait_idle();

    // A frame of 40 beats whose tlast beat falls in reset
    for (int i = 0; i < 40 * FeedBytes; i++) payload.push_back(rng.next_byte());
    cut_frame = env.send_frame(payload);
    while (cut_frame.beat_cycle.size() < 12) @(posedge env.vif.clk);

    // Stage lanes through a 32-beat burst and stop presenting data after eight beats
    @(posedge env.vif.clk);
    env.vif.load_awvalid <= 1'b1;
    env.vif.load_awaddr  <= AxiAddrW'(0);
    env.vif.load_awlen   <= 8'd31;
    env.vif.load_awsize  <= 3'd3;
    env.vif.load_awburst <= 2'b01;
    env.vif.load_awid    <= AxiIdW'(3);
    env.vif.load_wvalid  <= 1'b1;
    env.vif.load_wdata   <= ud_row::node_word(threshold, 0, 1, 0);
    env.vif.load_wstrb   <= 8'hFF;
    env.vif.load_wlast   <= 1'b0;
    while (staged < 8) begin
      @(posedge env.vif.clk);
      if (env.vif.load_awready === 1'b1) env.vif.load_awvalid <= 1'b0;
      if (env.vif.load_wready === 1'b1) staged++;
    end
    env.vif.load_wvalid <= 1'b0;
    env.log.info($sformatf("reset: %0d of 32 staging beats written, gateway stalled for %0d cycles",
                           staged, held_cycles));

    // APB write in its access phase when reset is asserted
    @(posedge env.vif.clk);
    env.vif.apb_psel    <= 1'b1;
    env.vif.apb_penable <= 1'b0;
    env.vif.apb_pwrite  <= 1'b1;
    env.vif.apb_paddr   <= ApbAddrW'(RegIrqMask);
    env.vif.apb_pwdata  <= 32'h0000_003C;
    env.vif.apb_pstrb   <= 4'hF;
    @(posedge env.vif.clk);
    env.vif.apb_penable <= 1'b1;
    env.log.check(cut_frame.beat_cycle.size() < cut_frame.beats() - 8,
                  "testbench: the feed frame ends before the reset");
    #(ClockPeriodPs / 2);
    env.vif.rst_n = 1'b0;
    env.forget_state();
    env.log.info($sformatf("reset asserted in the APB access phase, frame at beat %0d of %0d",
                           cut_frame.beat_cycle.size(), cut_frame.beats()));

    // In reset: the master keeps the APB access, a W beat and a new AW, the gateway is ready
    env.sink.ready_pct = 100;
    @(posedge env.vif.clk);
    env.vif.load_wvalid  <= 1'b1;
    env.vif.load_awvalid <= 1'b1;
    env.vif.load_awaddr  <= AxiAddrW'(64'h08000);
    env.vif.load_awlen   <= 8'd0;
    repeat (3) @(posedge env.vif.clk);
    env.vif.apb_psel    <= 1'b0;
    env.vif.apb_penable <= 1'b0;
    while (!cut_frame.sent) @(posedge env.vif.clk);
    env.log.check(env.vif.rst_n === 1'b0, "testbench: the tlast beat of the cut frame left reset");
    env.vif.load_wvalid  <= 1'b0;
    env.vif.load_awvalid <= 1'b0;
    env.feed.wait_idle();
    repeat (2) @(posedge env.vif.clk);

    // The frame whose first beat comes in the first cycle is skipped as out of frame
    env.note_sync_frame();
    payload.delete();
    for (int m = 0; m < 3; m++) begin
      bytes_t message = built_message(table_, null, check_type, 16);
      foreach (message[i]) payload.push_back(message[i]);
    end
    @(negedge env.vif.clk);
    first_frame = new();
    first_frame.id = env.next_frame++;
    first_frame.payload = payload;
    env.feed.push(first_frame);

    // Release with a feed beat, AW and W, an APB setup and dec_tready in the first cycle. The
    // feed takes a frame one edge after it is queued, so the release waits two edges.
    header = 64'h10;
    repeat (2) @(posedge env.vif.clk);
    release_cycle = env.vif.cycle;
    env.vif.rst_n <= 1'b1;
    fork
      reset_first_write(64'h08000 + 64'(8 * row), header, aw_wait[0], w_wait[0], b_wait[0],
                        resp[0]);
      begin
        env.vif.apb_psel    <= 1'b1;
        env.vif.apb_penable <= 1'b0;
        env.vif.apb_pwrite  <= 1'b0;
        env.vif.apb_paddr   <= ApbAddrW'(RegIrqMask);
        @(posedge env.vif.clk);
        first_tvalid = env.vif.dec_tvalid === 1'b1 || env.vif.dec_tready !== 1'b1;
        env.vif.apb_penable <= 1'b1;
        @(posedge env.vif.clk);
        apb_ready = env.vif.apb_pready === 1'b1;
        apb_error = env.vif.apb_pslverr === 1'b1;
        apb_data = env.vif.apb_prdata;
        env.vif.apb_psel    <= 1'b0;
        env.vif.apb_penable <= 1'b0;
      end
    join
    env.log.check(first_frame.beat_cycle.size() > 0 && first_frame.beat_cycle[0] ==
                  release_cycle + 1, "testbench: the feed beat missed the first cycle after reset");
    env.log.check(!first_tvalid, "first cycle after reset: dec_tvalid high or dec_tready low");
    env.log.check(apb_ready && !apb_error && apb_data == 0, $sformatf(
                  "APB read of IRQ_MASK set up in the first cycle: pready %0b pslverr %0b data 0x%08h, expected 1, 0 and 0",
                  apb_ready,
                  apb_error,
                  apb_data
                  ));
    env.log.check(resp[0] == 2'b00, $sformatf("row commit in the first cycle answered %0d", resp[0]));
    env.log.info($sformatf(
                 "first cycle after reset: awready after %0d edges, wready after %0d, B %0d cycles after W",
                 aw_wait[0],
                 w_wait[0],
                 b_wait[0]
                 ));
    env.feed.wait_idle();

    // The same write to another row on an idle port takes the same edges
    repeat (100) @(posedge env.vif.clk);
    @(posedge env.vif.clk);
    reset_first_write(64'h08000 + 64'(8 * (row + 1)), header, aw_wait[1], w_wait[1], b_wait[1],
                      resp[1]);
    env.log.info($sformatf("idle port: awready after %0d edges, wready after %0d, B %0d cycles after W",
                           aw_wait[1], w_wait[1], b_wait[1]));
    env.log.check(aw_wait[0] == aw_wait[1] && w_wait[0] == w_wait[1] && resp[1] == 2'b00,
                  "the write in the first cycle after reset was not taken as on an idle port");

    // State that reset clears
    env.expect_reg(env.tenant_reg(t, TenCtrl), 0, "CTRL after reset");
    env.read_reg(env.tenant_reg(t, TenStatus), data);
    env.log.check(data[2:0] == 3'b010 && data[10:8] == 0, $sformatf(
                  "STATUS after reset 0x%08h, expected model valid 0, active slot 1", data));
    env.expect_reg(RegIrqStatus, 0, "IRQ_STATUS after reset");
    env.expect_reg(RegWheelBase, 0, "WHEEL[0][0] after reset");
    env.expect_reg(RegFieldBase + 4 * (NumFields * check_type), 0, "FIELD after reset");
    env.expect_reg(env.tenant_reg(t, TenDecisions), 0, "DECISIONS after reset");

    // A model on the row written in the first cycle. Reset cleared the staged node, so the row
    // holds no node and every message takes leaf word 0. A kept node would send it to word 1.
    setup_single(t, table_);
    empty = blank_model(t, check_type, 2);
    tree = empty.add_tree(0, 1, 0);
    tree.set_leaf(2, 700);
    tree.set_leaf(3, -700);
    void'(empty.layout(table_, 0, 31, 0, 511, rng));
    empty.row_first[0] = row;
    empty.row_count[0] = 1;
    empty.feature_mask = 32'h1;
    install(empty, table_);
    messages.delete();
    for (int n = 0; n < 40; n++) begin
      bytes_t message = built_message(table_, null, check_type, int'(rng.range(16, 64)));
      table_.place_key(message, check_type, 0, threshold + 1 + rng.range(0, 60000));
      messages.push_back(message);
    end
    env.sink.ready_pct = 70;
    env.send_messages(messages, 400);
    finish_traffic('{t});
  endtask
