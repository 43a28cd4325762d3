  // Host write bounds, shared-stage priority and straddling throughput

  // Bounds of the interface specification (Host writes), in cycles from the handshake of the W
  // beat that completes a row or leaf write to its B response or to the next W beat taken
  localparam int RowWriteBound = 320;
  localparam int LeafWriteBound = 318;

  localparam int BoundLead = 40;
  localparam int BoundFrameMessages = 128;

  // Host writes of one run and what was measured for each beat
  longint unsigned bound_addr[$];
  int bound_beats[$];
  string bound_name[$];
  string bound_beat_name[$];
  longint bound_time[$];
  longint unsigned bound_start[$];
  int bound_burst_of[$];
  bit bound_running;

  // One INCR burst of zero words with wvalid held, timing every beat from its W handshake to
  // the next W handshake, and the last beat to its B response
  task bound_burst(int index, longint unsigned addr, int beats, string name, output bit [1:0] resp);
    bit [AxiIdW-1:0] id = AxiIdW'(rng.next());
    longint unsigned taken[$];
    bit aw_done = 1'b0;
    bit b_done = 1'b0;
    int waited = 0;

    @(posedge env.vif.clk);
    env.vif.load_awvalid <= 1'b1;
    env.vif.load_awaddr  <= AxiAddrW'(addr);
    env.vif.load_awlen   <= 8'(beats - 1);
    env.vif.load_awsize  <= 3'd3;
    env.vif.load_awburst <= 2'b01;
    env.vif.load_awid    <= id;
    env.vif.load_wvalid  <= 1'b1;
    env.vif.load_wdata   <= 64'h0;
    env.vif.load_wstrb   <= 8'hFF;
    env.vif.load_wlast   <= (beats == 1);
    env.vif.load_bready  <= 1'b1;
    resp = 2'b11;

    while (!b_done && waited < ClaimTimeout * beats) begin
      @(posedge env.vif.clk);
      waited++;

      // Take the response once every beat went in at an earlier edge
      if (aw_done && taken.size() == beats && env.vif.load_bvalid === 1'b1) begin
        b_done = 1'b1;
        resp = env.vif.load_bresp;
        if (env.vif.load_bid !== id)
          env.log.error($sformatf("axi: bid %0d, expected %0d", env.vif.load_bid, id));
        env.vif.load_bready <= 1'b0;
        bound_beat_name.push_back($sformatf("%s beat %0d", name, beats - 1));
        bound_burst_of.push_back(index);
        bound_start.push_back(taken[beats-1]);
        bound_time.push_back(longint'(env.vif.cycle - taken[beats-1]));
      end else if (env.vif.load_bvalid === 1'b1) begin
        env.log.error($sformatf("axi: write response before the last beat of 0x%05h was taken",
                                addr));
      end

      if (!aw_done && env.vif.load_awready === 1'b1) begin
        aw_done = 1'b1;
        env.vif.load_awvalid <= 1'b0;
      end

      // Time each beat to the next one taken
      if (taken.size() < beats && env.vif.load_wready === 1'b1) begin
        taken.push_back(env.vif.cycle);
        if (taken.size() > 1) begin
          int k = taken.size() - 2;
          bound_beat_name.push_back($sformatf("%s beat %0d", name, k));
          bound_burst_of.push_back(index);
          bound_start.push_back(taken[k]);
          bound_time.push_back(longint'(taken[k+1] - taken[k]));
        end
        if (taken.size() == beats) begin
          env.vif.load_wvalid <= 1'b0;
          env.vif.load_wlast  <= 1'b0;
        end else begin
          env.vif.load_wdata <= 64'h0;
          env.vif.load_wlast <= (taken.size() == beats - 1);
        end
      end
    end
    if (!b_done) begin
      env.log.error($sformatf("axi: %s not answered within %0d cycles", name, waited));
      bound_beat_name.push_back($sformatf("%s beat %0d", name, beats - 1));
      bound_burst_of.push_back(index);
      bound_start.push_back(taken.size() != 0 ? taken[$] : env.vif.cycle);
      bound_time.push_back(-1);
      env.vif.load_awvalid <= 1'b0;
      env.vif.load_wvalid  <= 1'b0;
      env.vif.load_bready  <= 1'b0;
    end
    env.host.axi_bursts++;
  endtask

  // Issue burst i once frame i has run for lead beats
  task bound_writes(ud_tb_frame sent[$], int lead);
    foreach (bound_addr[i]) begin
      bit [1:0] resp;
      if (i >= sent.size()) break;
      while (sent[i].beat_cycle.size() < lead) @(posedge env.vif.clk);
      bound_burst(i, bound_addr[i], bound_beats[i], bound_name[i], resp);
      env.log.check(resp == 2'b00, $sformatf("%s answered %0d, expected OKAY", bound_name[i], resp
                    ));
      env.log.info($sformatf("%s done", bound_name[i]));
    end
    bound_running = 1'b0;
  endtask

  // One run from reset: install the models, send every frame from a fixed wheel phase, make the
  // host writes listed in bound_addr and keep the inter-unit samples
  task bound_run(int run, ud_field_table table_, ud_model models[NumTenants], int watched,
                 int part[NumTenants][6], int wheel_slots[NumTenants][$], bytes_t frames[$],
                 int phase, output int phase_seen, output ud_tb_rec records[$],
                 output longint unsigned traffic_start, output longint unsigned traffic_end);
    longint unsigned release_cycle;
    int listed[$];
    ud_tb_frame sent[$];

    env.reset_dut(8);
    release_cycle = env.vif.cycle;
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);

    // Set up partitions, wheel slots and models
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
    bound_beat_name.delete();
    bound_burst_of.delete();
    bound_start.delete();
    bound_time.delete();
    env.log.info($sformatf(
                 "run %0d: %0d tenants enabled, %0d frames, %0d host bursts",
                 run,
                 listed.size(),
                 frames.size(),
                 bound_addr.size()
                 ));

    // Record the nets and send every frame back to back from a fixed wheel phase
    env.feed.wait_idle();
    repeat (64) @(posedge env.vif.clk);
    ud_tb_probe_pkg::clear();
    ud_tb_probe_pkg::recording = 1'b1;
    while ((env.vif.cycle - release_cycle) % 32 != longint'(phase)) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    foreach (frames[i]) sent.push_back(env.send_frame(frames[i]));

    // Make the host writes under the traffic
    bound_running = bound_addr.size() != 0;
    if (bound_running) begin
      fork
        bound_writes(sent, BoundLead);
      join_none
    end

    while (sent[0].beat_cycle.size() == 0) @(posedge env.vif.clk);
    traffic_start = sent[0].beat_cycle[0];
    phase_seen = int'((traffic_start - release_cycle) % 32);
    for (int i = 0; i < sent.size(); i++) begin
      while (!sent[i].sent) @(posedge env.vif.clk);
      if (i % 8 == 7 || i == sent.size() - 1)
        env.log.info($sformatf("run %0d: %0d of %0d frames sent", run, i + 1, sent.size()));
    end
    env.feed.wait_idle();
    traffic_end = env.vif.cycle;
    env.log.info($sformatf("run %0d: traffic from cycle %0d to %0d", run, traffic_start,
                           traffic_end));
    while (bound_running) @(posedge env.vif.clk);
    env.drain(600);
    ud_tb_probe_pkg::recording = 1'b0;
    env.check_counters(listed);
    env.board.report_latency(1'b0);
    records = env.board.history[watched];
  endtask

  // Index of the sample taken in a cycle, or -1
  function int sample_at(longint unsigned cycle);
    longint first;
    if (ud_tb_probe_pkg::samples.size() == 0) return -1;
    first = longint'(ud_tb_probe_pkg::samples[0].cycle);
    if (longint'(cycle) < first || longint'(cycle) - first >= ud_tb_probe_pkg::samples.size())
      return -1;
    return int'(longint'(cycle) - first);
  endfunction

  // Cycles of the traffic in which any tenant's queue held an entry
  function int queued_cycles(longint unsigned from, longint unsigned to, output int per_tenant[NumTenants]);
    int count = 0;
    foreach (per_tenant[t]) per_tenant[t] = 0;
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (s.cycle < from || s.cycle > to) continue;
      if (s.queued != '0) count++;
      foreach (per_tenant[t]) if (s.queued[t]) per_tenant[t]++;
    end
    return count;
  endfunction

  // Judge the measured beats of the given bursts against their bound, and count the cycles of the
  // written memory that no tenant used while each beat waited, up to the bound. kind 0 is a row
  // write, 1 a leaf write.
  function void bound_check(int run, int kind, int bank, int sub, int bound, int bursts[$]);
    longint worst = -1;
    foreach (bound_time[i]) begin
      int idle = 0;
      int writes = 0;
      int first_write = -1;
      longint unsigned stop;
      if (!(bound_burst_of[i] inside {bursts})) continue;
      stop = bound_start[i] + longint'((bound_time[i] < 0 || bound_time[i] > bound) ? bound :
                                       bound_time[i]);
      for (longint unsigned c = bound_start[i] + 1; c <= stop; c++) begin
        int k = sample_at(c);
        bit used;
        bit wrote;
        if (k < 0) continue;
        if (kind == 0) begin
          used = ud_tb_probe_pkg::samples[k].grant_valid[bank];
          wrote = ud_tb_probe_pkg::samples[k].row_wr_valid &&
              ud_tb_probe_pkg::samples[k].row_wr_ready &&
              ud_tb_probe_pkg::samples[k].row_wr_bank == ud_pkg::BankW'(bank);
        end else begin
          used = ud_tb_probe_pkg::samples[k].exit_valid[bank][sub] != '0;
          wrote = ud_tb_probe_pkg::samples[k].leaf_wr_valid &&
              ud_tb_probe_pkg::samples[k].leaf_wr_ready &&
              ud_tb_probe_pkg::samples[k].leaf_wr_bank == ud_pkg::BankW'(bank) &&
              ud_tb_probe_pkg::samples[k].leaf_wr_sub == 1'(sub);
        end
        if (!used) idle++;
        if (wrote) begin
          writes++;
          if (first_write < 0) first_write = int'(c - bound_start[i]);
        end
      end
      env.log.info($sformatf(
                   "run %0d: %s: %0d cycles from its W handshake in cycle %0d (bound %0d), written %0d cycles after it, memory unused in %0d cycles of the wait",
                   run,
                   bound_beat_name[i],
                   bound_time[i],
                   bound_start[i],
                   bound,
                   first_write,
                   idle
                   ));
      env.log.check(bound_time[i] >= 0 && bound_time[i] <= bound, $sformatf(
                    "run %0d: %s took %0d cycles, above the bound of %0d",
                    run,
                    bound_beat_name[i],
                    bound_time[i],
                    bound
                    ));
      if (bound_time[i] > worst) worst = bound_time[i];
      if (bound_time[i] >= 0 && bound_time[i] <= bound)
        env.log.check(idle <= writes + 1, $sformatf(
                    "testbench: run %0d: the memory was unused in %0d cycles while %s waited, so it needed no claim",
                    run,
                    idle,
                    bound_beat_name[i]
                    ));
    end
    env.log.info($sformatf("run %0d: longest of these host writes %0d cycles, bound %0d", run,
                           worst, bound));
  endfunction

  // Every tenant must keep its queue empty over the traffic
  function void check_queues_empty(int run, longint unsigned from, longint unsigned to);
    int queued[NumTenants];
    int queue_cycles = queued_cycles(from, to, queued);
    foreach (queued[t])
      if (queued[t] != 0)
        env.log.info($sformatf("run %0d: tenant %0d's queue held an entry in %0d cycles", run, t,
                               queued[t]));
    env.log.check(queue_cycles == 0, $sformatf(
                  "testbench: run %0d: a queue held an entry in %0d cycles of the traffic, so not every tenant stayed inside its share",
                  run,
                  queue_cycles
                  ));
  endfunction

  // Unused cycles of a bank or leaf sub-bank over the traffic
  function void report_busy(int run, int kind, int bank, int sub, longint unsigned from,
                            longint unsigned to);
    int idle = 0;
    int total = 0;
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (s.cycle < from || s.cycle > to) continue;
      total++;
      if (kind == 0 ? !s.grant_valid[bank] : s.exit_valid[bank][sub] == '0) idle++;
    end
    env.log.info($sformatf(
                 "run %0d: %s unused in %0d of %0d cycles of the traffic, frame gaps included",
                 run,
                 kind == 0 ? $sformatf("bank %0d", bank) : $sformatf(
                     "leaf sub-bank %0d of bank %0d", sub, bank),
                 idle,
                 total
                 ));
  endfunction

  // Records of the watched tenant against its run alone
  function void bound_compare(int a, int run, int phase_seen[2], ud_tb_rec records[2][$],
                              longint latency_max[2], bit strict = 1'b0);
    longint worst_step;
    int later = 0;
    env.log.check(phase_seen[1] == phase_seen[0], $sformatf(
                  "testbench: run %0d started at wheel phase %0d, run 1 at %0d",
                  run,
                  phase_seen[1],
                  phase_seen[0]
                  ));
    void'(compare_runs(a, run, records[0], records[1], worst_step));
    foreach (records[0][i])
      if (i < records[1].size() && records[1][i].latency > records[0][i].latency) later++;
    env.log.info($sformatf("run %0d: %0d of %0d records of tenant %0d presented later than alone",
                           run, later, records[0].size(), a));
    if (strict)
      env.log.check(later == 0, $sformatf(
                    "run %0d: %0d records of tenant %0d, which fits its share, came up to %0d cycles later than alone, so it waited on a saturating tenant",
                    run,
                    later,
                    a,
                    worst_step
                    ));
    env.log.info($sformatf(
                 "run %0d: worst latency of tenant %0d is %0d cycles, %0d alone (target %0d)",
                 run,
                 a,
                 latency_max[1],
                 latency_max[0],
                 LatencyTarget
                 ));
    env.log.check(latency_max[1] <= latency_max[0] + 2, $sformatf(
                  "run %0d: worst latency of tenant %0d is %0d cycles, more than two above %0d alone",
                  run,
                  a,
                  latency_max[1],
                  latency_max[0]
                  ));
    env.log.check(records[0].size() > 200, $sformatf(
                  "testbench: the watched tenant made only %0d records", records[0].size()));
  endfunction

  // Eight tenants at their shares

  // Every tenant owns wheel slot t of every eight in every bank, rows 4t to 4t + 3 and tree slots
  // 2t and 2t + 1, and uses one full row per bank, row 4t, with two depth-5 trees of 16 nodes,
  // one in each leaf sub-bank. Every bank and every leaf sub-bank then serves one tenant in
  // every cycle of a 64-byte message stream, while no tenant needs more than its own slots.
  function void share_models(ud_field_table table_, int msg_type, ref ud_model models[NumTenants],
                             ref int part[NumTenants][6], ref int wheel_slots[NumTenants][$]);
    int features[$];
    fields_at(table_, msg_type, '{2, 6, 10, 14, 18, 22, 26, 30}, features);
    for (int t = 0; t < NumTenants; t++) begin
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int k = 0; k < 2; k++) begin
          ud_tree tree = model.add_tree(8 * (2 * t + k) + bank, 5, int'(rng.range(
                                        0, 32'(model.nout - 1))));
          grow_exact(model, table_, tree, 16, features);
        end
      end
      void'(model.layout(table_, 4 * t, 4 * t, 64 * t, 64 * t + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
        env.log.check(model.row_count[bank] == 1 && model.bank_rows[bank][0].nlanes == 32,
                      $sformatf("testbench: tenant %0d bank %0d is not one full row", t, bank));
      part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      wheel_slots[t].delete();
      for (int slot = t; slot < 32; slot += 8) wheel_slots[t].push_back(slot);
      models[t] = model;
    end
  endfunction

  // Frames of 64-byte messages subscribed by every tenant, long enough that a write placed in one
  // never meets a frame gap
  function void share_frames(ud_field_table table_, int msg_type, ud_model models[NumTenants],
                             int count, ref bytes_t frames[$]);
    for (int f = 0; f < count; f++) begin
      bytes_t payload;
      for (int m = 0; m < BoundFrameMessages; m++) begin
        bytes_t message = built_message(table_, models[(f+m)%NumTenants], msg_type, 64);
        foreach (message[j]) payload.push_back(message[j]);
      end
      frames.push_back(payload);
    end
  endfunction

  // Host writes into memories that tenants inside their shares keep busy. kind 0 writes rows,
  // 1 writes leaves.
  task bound_share(int kind);
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    int part[NumTenants][6];
    int wheel_slots[NumTenants][$];
    bytes_t frames[$];
    int phase_seen[2];
    ud_tb_rec records[2][$];
    longint latency_max[2];
    longint unsigned traffic_start[2];
    longint unsigned traffic_end[2];
    int a = 5;
    int owner = 6;
    int msg_type = 11;
    int bank = (kind == 0) ? 0 : 2;
    int sub = 1;
    int bound = (kind == 0) ? RowWriteBound : LeafWriteBound;
    string what = (kind == 0) ? "row" : "leaf";

    budget(300000);
    env.start();
    share_models(table_, msg_type, models, part, wheel_slots);
    share_frames(table_, msg_type, models, 4, frames);
    foreach (alone[t]) alone[t] = (t == a) ? models[a] : null;
    env.board.overflow_ok = '{default: 1'b0};
    env.sink.ready_pct = 100;
    env.log.info($sformatf(
                 "%0d frames of %0d messages, %s writes into the free %ss of tenant %0d",
                 frames.size(),
                 BoundFrameMessages,
                 what,
                 what,
                 owner
                 ));

    // Run 1: the watched tenant alone, no host writes
    bound_addr.delete();
    bound_beats.delete();
    bound_name.delete();
    bound_run(1, table_, alone, a, part, wheel_slots, frames, 3, phase_seen[0], records[0],
              traffic_start[0], traffic_end[0]);
    latency_max[0] = env.board.latency_max[a];
    report_busy(1, kind, bank, sub, traffic_start[0], traffic_end[0]);

    // Run 2: every tenant, one burst per frame into rows or words that no model uses
    for (int i = 0; i < 4; i++) begin
      int beats = (i == 1) ? 2 : 1;
      int target_bank = (i == 3) ? bank + 3 : bank;
      int target_sub = (i == 3) ? 1 - sub : sub;
      if (kind == 0) begin
        int row = 4 * owner + 1 + (i % 2);
        bound_addr.push_back(64'h08000 + 64'(8 * (32 * target_bank + row)));
        bound_name.push_back($sformatf("row commit burst %0d, bank %0d row %0d", i, target_bank,
                                       row));
      end else begin
        int word = 64 * owner + 32 + 4 * i;
        bound_addr.push_back(LoadLeaf + 64'(8 * (512 * (2 * target_bank + target_sub) + word)));
        bound_name.push_back($sformatf("leaf burst %0d, bank %0d sub-bank %0d word %0d", i,
                                       target_bank, target_sub, word));
      end
      bound_beats.push_back(beats);
    end
    bound_run(2, table_, models, a, part, wheel_slots, frames, 3, phase_seen[1], records[1],
              traffic_start[1], traffic_end[1]);
    latency_max[1] = env.board.latency_max[a];
    report_busy(2, kind, bank, sub, traffic_start[1], traffic_end[1]);

    // Judge bursts 0 to 2 in the watched memory and burst 3 in another
    env.log.check_equal(bound_time.size(), 5, "run 2: host write beats timed");
    bound_check(2, kind, bank, sub, bound, '{0, 1, 2});
    bound_check(2, kind, bank + 3, 1 - sub, bound, '{3});
    check_queues_empty(2, traffic_start[1], traffic_end[1]);
    bound_compare(a, 2, phase_seen, records, latency_max);
  endtask

  task test_claim_row_bound();
    bound_share(0);
  endtask

  task test_claim_leaf_bound();
    bound_share(1);
  endtask

  // One rule at every shared stage

  // Jobs of ud_score seen on the inter-unit nets, and the cycles a watched tenant met others
  function void count_contention(int run, int a, int slot_owner[16], longint unsigned from,
                                 longint unsigned to);
    int job_tenant[$];
    int job_ctx[$];
    longint unsigned job_admit[$];
    longint unsigned job_last[$];
    longint unsigned job_sums[$];
    int job_left[$];
    int pending[int];
    longint unsigned sub_last[int];
    int open[$];
    bit a_leaf[longint];
    bit a_adder[longint];
    bit leaf_met[longint];
    bit adder_met[longint];
    longint min_tail = -1;
    int a_jobs = 0;
    int a_urgent = 0;
    int other_urgent = 0;
    int leaf_lost = 0;
    int a_adder_wait = 0;
    int a_backlog_only = 0;
    int a_queued = 0;
    int a_admit_backlogged = 0;
    int other_reads = 0;
    bit adder_waited[longint];
    int leaf_cycles;
    int adder_cycles;

    // Follow every job from admission through its leaf reads to its sums
    foreach (ud_tb_probe_pkg::samples[i]) begin
      ud_tb_probe_pkg::ud_probe_t s = ud_tb_probe_pkg::samples[i];
      if (s.cycle < from || s.cycle > to) continue;
      if (s.backlogged[a] && !s.queued[a]) a_backlog_only++;
      if (s.queued[a]) a_queued++;

      // Close the tenant's oldest job of the context at its sums
      if (s.sums_valid) begin
        int hit = -1;
        foreach (open[k]) begin
          int j = open[k];
          if (job_tenant[j] == s.sums_tenant && job_ctx[j] == s.sums_ctx) begin
            hit = k;
            break;
          end
        end
        if (hit >= 0) begin
          job_sums[open[hit]] = s.cycle;
          open.delete(hit);
        end
      end

      // Count leaf reads, taking the tenant from the tree slot
      for (int b = 0; b < NumBanks; b++) begin
        for (int hr = 0; hr < 2 * ud_pkg::LeafReads; hr++) begin
          int h = hr / ud_pkg::LeafReads;
          int r = hr % ud_pkg::LeafReads;
          int tenant;
          if (!s.exit_valid[b][h][r]) continue;
          tenant = slot_owner[s.exit_slot[b][h][r]];
          if (b == 0 && tenant != a) other_reads++;
          foreach (open[k]) begin
            int j = open[k];
            if (job_tenant[j] == tenant && job_ctx[j] == s.exit_ctx[b][h][r] &&
                pending[16*j+2*b+h] > 0) begin
              pending[16*j+2*b+h]--;
              job_left[j]--;
              if (pending[16*j+2*b+h] == 0) sub_last[16*j+2*b+h] = s.cycle;
              if (job_left[j] == 0) job_last[j] = s.cycle;
              break;
            end
          end
        end
      end

      // Open a job at every admission of the cycle
      for (int t = 0; t < NumTenants; t++) begin
        int j;
        int reads = 0;
        if (!s.admit[t]) continue;
        j = job_tenant.size();
        job_tenant.push_back(t);
        job_ctx.push_back(s.admit_ctx[t]);
        job_admit.push_back(s.cycle);
        job_last.push_back(0);
        job_sums.push_back(0);
        for (int b = 0; b < NumBanks; b++)
        for (int h = 0; h < 2; h++) begin
          int count = 0;
          for (int slot = h; slot < NumSlots; slot += 2) if (s.admit_trees[t][b][slot]) count++;
          pending[16*j+2*b+h] = count;
          reads += count;
        end
        job_left.push_back(reads);
        open.push_back(j);
        if (t == a) begin
          a_jobs++;
          if (s.backlogged[a]) a_admit_backlogged++;
          if (s.admit_urgent[t]) a_urgent++;
        end else if (s.admit_urgent[t]) begin
          other_urgent++;
        end
      end
    end

    // Mark the cycles in which the watched tenant had reads left in a leaf sub-bank
    foreach (job_tenant[j]) begin
      if (job_tenant[j] != a) continue;
      for (int key = 0; key < 16; key++) begin
        if (!sub_last.exists(16 * j + key)) continue;
        for (longint unsigned c = job_admit[j] + 1; c <= sub_last[16*j+key]; c++) begin
          int k = sample_at(c);
          a_leaf[16*longint'(c)+key] = 1'b1;
          if (k >= 0 && ud_tb_probe_pkg::samples[k].exit_valid[key/2][key%2][0] &&
              slot_owner[ud_tb_probe_pkg::samples[k].exit_slot[key/2][key%2][0]] != a)
            leaf_lost++;
        end
      end
    end

    // Take the shortest path from a job's last read to its sums as the bare pipeline
    foreach (job_tenant[j])
    if (job_sums[j] != 0 && job_last[j] != 0 && (min_tail < 0 || longint'(job_sums[j] - job_last[j]) < min_tail))
      min_tail = longint'(job_sums[j] - job_last[j]);
    foreach (job_tenant[j]) begin
      if (job_tenant[j] != a || job_sums[j] == 0 || job_last[j] == 0) continue;
      a_adder_wait += int'(longint'(job_sums[j] - job_last[j]) - min_tail);
      for (longint c = longint'(job_last[j]); c <= longint'(job_sums[j]) - min_tail; c++)
        a_adder[c] = 1'b1;
    end

    // Find other tenants' jobs waiting at the same sub-bank or the adder in the same cycle
    foreach (job_tenant[j]) begin
      if (job_tenant[j] == a) continue;
      for (int key = 0; key < 16; key++) begin
        if (!sub_last.exists(16 * j + key)) continue;
        for (longint unsigned c = job_admit[j] + 1; c <= sub_last[16*j+key]; c++)
          if (a_leaf.exists(16 * longint'(c) + key)) leaf_met[longint'(c)] = 1'b1;
      end
      if (job_sums[j] != 0 && job_last[j] != 0)
        for (longint c = longint'(job_last[j]); c <= longint'(job_sums[j]) - min_tail; c++)
          if (a_adder.exists(c)) begin
            adder_met[c] = 1'b1;
            if (longint'(job_sums[j] - job_last[j]) > min_tail) adder_waited[c] = 1'b1;
          end
    end
    leaf_cycles  = leaf_met.num();
    adder_cycles = adder_met.num();

    env.log.info($sformatf(
                 "run %0d: tenant %0d: %0d jobs admitted (%0d urgent), other tenants' urgent admissions %0d",
                 run,
                 a,
                 a_jobs,
                 a_urgent,
                 other_urgent
                 ));
    env.log.info($sformatf(
                 "run %0d: tenant %0d backlogged with an empty queue in %0d cycles, queue holding an entry in %0d cycles, %0d jobs admitted while backlogged",
                 run,
                 a,
                 a_backlog_only,
                 a_queued,
                 a_admit_backlogged
                 ));
    env.log.info($sformatf(
                 "run %0d: leaf reads: other tenants read the sub-banks of bank 0 %0d times, another tenant had reads left in a sub-bank where tenant %0d had reads left in %0d cycles, and the sub-bank served the other tenant in %0d of tenant %0d's waiting cycles",
                 run,
                 other_reads,
                 a,
                 leaf_cycles,
                 leaf_lost,
                 a
                 ));
    env.log.info($sformatf(
                 "run %0d: cross-bank adder: another tenant's job was ready with tenant %0d's in %0d cycles (in %0d of them the other job was held), tenant %0d's jobs waited %0d cycles in all beyond the shortest path of %0d cycles from last read to sums",
                 run,
                 a,
                 adder_cycles,
                 adder_waited.num(),
                 a,
                 a_adder_wait,
                 min_tail
                 ));
    share_leaf_met = leaf_cycles;
    share_adder_met = adder_cycles;
    share_backlog_only = a_backlog_only;
    share_admit_backlogged = a_admit_backlogged;
    share_other_reads = other_reads;
    share_queued = a_queued;
  endfunction

  int share_leaf_met;
  int share_adder_met;
  int share_backlog_only;
  int share_admit_backlogged;
  int share_other_reads;
  int share_queued;

  // A tenant inside its share, briefly backlogged by two fully arrived contexts while an older
  // message of it is in scoring, against seven saturating tenants whose leaf reads fill its leaf
  // sub-banks and whose jobs meet its own at the cross-bank adder
  task test_share_priority();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    ud_model alone[NumTenants];
    ud_model watched_model;
    int part[NumTenants][6];
    int wheel_slots[NumTenants][$];
    int slot_owner[16];
    int a = 5;
    int saturators[$] = '{0, 1, 2, 3, 4, 6, 7};
    int features[$] = '{0, 1, 2, 3};
    int msg_type = 6;
    int filler_type = 3;
    int frame_count = 40;
    int frame_beats = MaxPayload / 8;
    int period = 32;
    bytes_t frames[$];
    int phase_seen[2];
    ud_tb_rec records[2][$];
    longint latency_max[2];
    longint unsigned traffic_start[2];
    longint unsigned traffic_end[2];
    int next_slot = 4;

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

    // Watched tenant: four depth-4 trees in tree slots 0 to 3 of bank 0, two rows, two trees
    // per leaf sub-bank, and wheel slots 0 to 5 of every eight, so that three messages of two
    // rows each within eight cycles fit its share
    foreach (models[t]) begin
      models[t] = null;
      alone[t]  = null;
      part[t]   = '{0, 0, 0, 0, 0, 0};
      wheel_slots[t].delete();
    end
    watched_model = blank_model(a, msg_type, 4);
    for (int slot = 0; slot < 4; slot++) begin
      ud_tree tree = watched_model.add_tree(8 * slot, 4, slot);
      full_tree(watched_model, table_, tree, features);
      slot_owner[slot] = a;
    end
    part[a] = '{0, 1, 0, 3, 0, 63};
    void'(watched_model.layout(table_, 0, 1, 0, 63, rng));
    env.log.check(watched_model.row_count[0] == 2, $sformatf(
                  "testbench: the watched tenant holds %0d rows in bank 0, expected 2",
                  watched_model.row_count[0]));
    for (int slot = 0; slot < 32; slot++) if (slot % 8 < 6) wheel_slots[a].push_back(slot);
    models[a] = watched_model;
    alone[a]  = watched_model;

    // Saturating tenants: five with leaf-only trees of depth 0 in bank 0, in tree slots 4 to 13
    // of both parities, and all seven with one depth-3 tree in a bank of their own that sets
    // their message rate. The last two read no leaf of bank 0, so their jobs can end their
    // reads in the cycle in which the watched tenant's jobs do.
    foreach (saturators[k]) begin
      int t = saturators[k];
      int width = (k < 5) ? 2 : 1;
      int slot_lo = next_slot;
      int slot_hi = next_slot + width - 1;
      int own_bank = 1 + k;
      ud_model model = blank_model(t, filler_type, int'(rng.range(2, 8)));
      ud_tree tree;
      next_slot += width;
      for (int slot = slot_lo; slot <= slot_hi; slot++) begin
        slot_owner[slot] = t;
        if (k >= 5) continue;
        tree = model.add_tree(8 * slot, 0, int'(rng.range(0, model.nout - 1)));
        tree.set_leaf(1, shortint'(rng.irange(-2000, 2000)));
      end
      tree = model.add_tree(8 * slot_lo + own_bank, 3, int'(rng.range(0, model.nout - 1)));
      full_tree(model, table_, tree, features);
      part[t] = '{2 + k, 2 + k, slot_lo, slot_hi, 64 + 32 * k, 95 + 32 * k};
      void'(model.layout(table_, 2 + k, 2 + k, part[t][4], part[t][5], rng));
      models[t] = model;
    end
    env.board.overflow_ok = '{default: 1'b1};
    env.board.overflow_ok[a] = 1'b0;

    // Watched messages in beats 0 to 2 of every 32, one-beat fillers elsewhere
    for (int f = 0; f < frame_count; f++) begin
      bytes_t payload;
      for (int beat = 0; beat < frame_beats; beat++) begin
        bytes_t message;
        if (beat % period < 3) message = built_message(table_, watched_model, msg_type, 8);
        else message = built_message(table_, models[saturators[rng.range(0, 6)]], filler_type, 8);
        foreach (message[j]) payload.push_back(message[j]);
      end
      frames.push_back(payload);
    end
    env.sink.ready_pct = 100;
    env.log.info($sformatf("%0d frames, three watched messages every %0d beats", frames.size(),
                           period));

    // Run 1: the watched tenant alone
    bound_addr.delete();
    bound_beats.delete();
    bound_name.delete();
    bound_run(1, table_, alone, a, part, wheel_slots, frames, 3, phase_seen[0], records[0],
              traffic_start[0], traffic_end[0]);
    latency_max[0] = env.board.latency_max[a];
    count_contention(1, a, slot_owner, traffic_start[0], traffic_end[0] + 600);
    env.log.check(share_backlog_only > 0 && share_admit_backlogged > 0, $sformatf(
                  "testbench: run 1: tenant %0d was backlogged by two fully arrived contexts in %0d cycles and had %0d jobs admitted then, expected some of both",
                  a, share_backlog_only, share_admit_backlogged));

    // Run 2: with the saturating tenants
    bound_run(2, table_, models, a, part, wheel_slots, frames, 3, phase_seen[1], records[1],
              traffic_start[1], traffic_end[1]);
    latency_max[1] = env.board.latency_max[a];
    count_contention(2, a, slot_owner, traffic_start[1], traffic_end[1] + 600);
    env.log.check(share_queued == 0, $sformatf(
                  "testbench: run 2: tenant %0d's queue held an entry in %0d cycles", a,
                  share_queued));
    env.log.check(share_other_reads > 0 && share_adder_met > 0, $sformatf(
                  "testbench: run 2: other tenants read the leaf sub-banks of bank 0 %0d times and met tenant %0d at the adder in %0d cycles, expected some of both",
                  share_other_reads,
                  a,
                  share_adder_met
                  ));
    env.log.info($sformatf(
                 "run 2: tenant %0d met other tenants in %0d cycles at the leaf reads and %0d at the cross-bank adder",
                 a,
                 share_leaf_met,
                 share_adder_met
                 ));
    bound_compare(a, 2, phase_seen, records, latency_max, 1'b1);
  endtask

  // Straddling fields at line rate

  // Big-endian fields that straddle the beats of a 64-byte message, so that rows can be
  // prefix-ready a beat before their fields land, and one little-endian field
  function void straddle_fields(ud_field_table table_, int msg_type, ref int features[$]);
    int offsets[$] = '{6, 13, 22, 31, 37, 46, 55, 58};
    int widths[$] = '{4, 4, 3, 2, 4, 3, 2, 2};
    features.delete();
    foreach (offsets[f]) begin
      bit big = (f != 7);
      table_.set_field(msg_type, f, offsets[f], widths[f], rng.chance(50), big);
      if (big)
        env.log.check(offsets[f] / 8 != (offsets[f] + widths[f] - 1) / 8, $sformatf(
                      "testbench: field %0d does not straddle a beat", f));
      features.push_back(f);
    end
  endfunction

  // Back-to-back 64-byte messages for count tenants whose models fill 64 rows together
  task straddle_tenants(int count, int messages_sent);
    ud_field_table table_ = new();
    ud_model models[$];
    bytes_t messages[$];
    int features[$];
    int rows_each = 8 / count;
    int slots_each = 16 / count;
    int leaves_each = 512 / count;
    int msg_type = 11;
    int nodes = 0;
    int tenants[$];
    longint unsigned matched = 0;
    longint unsigned drops = 0;
    int unsigned overflow;

    bring_up();
    straddle_fields(table_, msg_type, features);
    env.write_field_table(table_);

    // Reserved share: rows_each slots in every eight of every bank
    for (int k = 0; k < count; k++) begin
      int t = (k * 8 / count + 3) % NumTenants;
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      int row_lo = 32 / count * k;
      setup_partition(t, row_lo, row_lo + 32 / count - 1, slots_each * k, slots_each * (k + 1) - 1,
                      leaves_each * k, leaves_each * (k + 1) - 1);
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int slot = 0; slot < 32; slot++)
        if ((slot % 8) / rows_each == k) env.write_wheel(bank, slot, t, 1'b1);
        // Test one field per pair when a bank holds more than four trees, so that every row
        // fills with the nodes of one pair
        for (int p = 0; p < slots_each; p += 2) begin
          int pair_features[$] = features;
          if (slots_each > 4) pair_features = '{features[(p/2)%features.size()]};
          bank_pair(model, table_, bank, slots_each * k + p, 32 * rows_each / (slots_each / 2),
                    pair_features);
        end
      end
      void'(model.layout(
          table_, row_lo, row_lo + 32 / count - 1, leaves_each * k, leaves_each * (k + 1) - 1, rng
      ));
      for (int bank = 0; bank < NumBanks; bank++) begin
        env.log.check(model.row_count[bank] == rows_each, $sformatf(
                      "testbench: tenant %0d bank %0d holds %0d rows, expected %0d",
                      t,
                      bank,
                      model.row_count[bank],
                      rows_each
                      ));
        foreach (model.bank_rows[bank][r])
        env.log.check(model.bank_rows[bank][r].nlanes == 32, $sformatf(
                      "testbench: tenant %0d bank %0d row %0d holds %0d lanes",
                      t,
                      bank,
                      r,
                      model.bank_rows[bank][r].nlanes
                      ));
      end
      install(model, table_);
      env.log.info($sformatf("tenant %0d: %0d nodes, %s", t, model.node_count(), row_summary(model)));
      nodes += model.node_count();
      models.push_back(model);
      tenants.push_back(t);
    end
    foreach (tenants[k]) env.enable_tenant(tenants[k], 1'b1);
    env.log.check(nodes == 2048, $sformatf("testbench: %0d nodes per message, expected 2048", nodes
                  ));
    env.log.info($sformatf("%0d tenants, %0d nodes per message in 64 full rows", count, nodes));

    // Count prefix passes over the traffic alone
    for (int n = 0; n < messages_sent; n++)
      messages.push_back(built_message(table_, models[n%count], msg_type, 64));
    env.log.info($sformatf(
                 "sending %0d messages of 64 bytes back to back, each subscribed by %0d tenants",
                 messages.size(),
                 count
                 ));
    env.sink.ready_pct = 100;
    ud_tb_probe_pkg::clear();
    env.send_messages(messages);
    finish_traffic(tenants);
    foreach (models[k]) check_row_counters(models[k]);
    env.board.report_latency(1'b0);
    env.log.info($sformatf(
                 "prefix passes granted %0d, settled by their merge %0d, full passes %0d",
                 ud_tb_probe_pkg::prefix_grants,
                 ud_tb_probe_pkg::prefix_resolved,
                 ud_tb_probe_pkg::full_grants
                 ));

    // Check zero drops and every record
    foreach (tenants[k]) begin
      int t = tenants[k];
      matched += env.board.matched[t];
      drops += env.board.dropped[t];
      env.read_reg(env.tenant_reg(t, TenDropOverflow), overflow);
      env.log.check_equal(overflow, 0, $sformatf("DROP_OVERFLOW[%0d]", t));
    end
    env.log.info($sformatf(
                 "throughput with straddling fields, %0d tenants: %0d of %0d records matched, %0d drops (target zero drops)",
                 count,
                 matched,
                 count * messages_sent,
                 drops
                 ));
    env.log.check(matched == count * messages_sent, "not every subscribed message was decided");
  endtask

  task test_throughput_straddle();
    budget(120000);
    straddle_tenants(1, 1200);
  endtask

  task test_throughput_straddle_eight();
    budget(120000);
    straddle_tenants(8, 1200);
  endtask
