// Fairness, overload and shared-throughput tests

// Model building

// Tree of random shape with exactly count nodes within its depth
function void grow_exact(ud_model model, ud_field_table table_, ud_tree tree, int count,
                         int features[$]);
  int open[$];
  env.log.check(count < (1 << tree.depth), $sformatf(
                "testbench: %0d nodes do not fit a tree of depth %0d", count, tree.depth));
  if (count > 0) open.push_back(1);
  for (int n = 0; n < count && open.size() != 0; n++) begin
    int pick = int'(rng.range(0, 32'(open.size() - 1)));
    int pos = open[pick];
    int feature = features[rng.range(0, 32'(features.size()-1))];
    open.delete(pick);
    tree.set_node(pos, feature, model.random_threshold(rng, table_, feature, 1'b0));
    if (2 * pos < (1 << tree.depth)) begin
      open.push_back(2 * pos);
      open.push_back(2 * pos + 1);
    end
  end

  // Give every reachable leaf a value
  for (int pos = 1; pos < (2 << tree.depth); pos++) begin
    bit parent = (pos == 1) || tree.node_at(pos / 2);
    if (parent && !tree.node_at(pos)) tree.set_leaf(pos, shortint'(rng.irange(-2000, 2000)));
  end
endfunction

// Two depth-6 trees of one tenant in one bank with nodes nodes between them
function void bank_pair(ud_model model, ud_field_table table_, int bank, int slot, int nodes,
                        int features[$]);
  int first = int'(rng.range(nodes > 63 ? nodes - 63 : 1, nodes > 63 ? 63 : nodes - 1));
  ud_tree tree = model.add_tree(8 * slot + bank, 6, int'(rng.range(0, 32'(model.nout - 1))));
  grow_exact(model, table_, tree, first, features);
  tree = model.add_tree(8 * (slot + 1) + bank, 6, int'(rng.range(0, 32'(model.nout - 1))));
  grow_exact(model, table_, tree, nodes - first, features);
endfunction

function string row_summary(ud_model model);
  string text = "";
  int lanes = 0;
  int rows = 0;
  for (int bank = 0; bank < NumBanks; bank++) begin
    text = {text, $sformatf(" %0d", model.row_count[bank])};
    rows += model.row_count[bank];
    foreach (model.bank_rows[bank][r]) lanes += model.bank_rows[bank][r].nlanes;
  end
  return $sformatf(
      "rows per bank%s, %0d rows, %0d of %0d lanes filled", text, rows, lanes, 32 * rows
  );
endfunction

function int total_rows(ud_model model);
  int rows = 0;
  for (int bank = 0; bank < NumBanks; bank++) rows += model.row_count[bank];
  return rows;
endfunction

// After a drain, every row granted belongs to a decided message, because an overflow drop
// takes a queued message that has not started. A tenant that owns wheel slots may also make
// one prefix pass per row and message, and a full pass may follow it, so its counts lie
// between one and two passes per row. A tenant without slots is checked exactly.
task check_row_counters(ud_model model, bit owns_slots = 1'b1);
  int t = model.tenant;
  int unsigned rows;
  int unsigned compares;
  longint unsigned done = env.board.decisions[t];
  int per_message = total_rows(model);
  longint unsigned rows_min = done * per_message;
  longint unsigned compares_min = done * model.node_count();
  env.read_reg(env.tenant_reg(t, TenRows), rows);
  env.read_reg(env.tenant_reg(t, TenCompares), compares);
  env.log.info($sformatf(
               "tenant %0d: ROWS %0d, COMPARES %0d, expected %0d decisions times %0d rows and %0d lanes%s",
               t,
               rows,
               compares,
               done,
               per_message,
               model.node_count(),
               owns_slots ? ", up to twice that with prefix passes" : ""
               ));
  if (!owns_slots) begin
    env.log.check_equal(rows, 32'(rows_min), $sformatf("ROWS[%0d]", t));
    env.log.check_equal(compares, 32'(compares_min), $sformatf("COMPARES[%0d]", t));
  end else begin
    env.log.check(rows >= rows_min && rows <= 2 * rows_min, $sformatf(
                  "ROWS[%0d] is %0d, expected %0d to %0d", t, rows, rows_min, 2 * rows_min));
    env.log.check(
        compares >= compares_min && compares <= 2 * compares_min, $sformatf(
        "COMPARES[%0d] is %0d, expected %0d to %0d", t, compares, compares_min, 2 * compares_min));
  end
endtask

// Message type with fields at fixed offsets and random formats
function void fields_at(ud_field_table table_, int msg_type, int offsets[$], ref int features[$]);
  features.delete();
  foreach (offsets[f]) begin
    add_random_field(table_, msg_type, f, offsets[f]);
    features.push_back(f);
  end
endfunction

task set_weight(int tenant, int weight);
  env.host.write(env.tenant_reg(tenant, TenWeight), weight);
endtask

// Pack messages back to back into payloads and note the frame and byte where each starts
task pack_frames(bytes_t messages[$], int max_payload, ref ud_tb_frame frames[$],
                 ref int start_frame[$], ref int start_byte[$]);
  bytes_t payload;
  foreach (messages[i]) begin
    if (payload.size() + messages[i].size() > max_payload && payload.size() != 0) begin
      frames.push_back(env.send_frame(payload));
      payload.delete();
    end
    start_frame.push_back(frames.size());
    start_byte.push_back(payload.size());
    foreach (messages[i][j]) payload.push_back(messages[i][j]);
  end
  if (payload.size() != 0) frames.push_back(env.send_frame(payload));
endtask

// Wait until the feed beat holding the first byte of a message has been taken
task wait_message(ud_tb_frame frames[$], int start_frame[$], int start_byte[$], int message);
  ud_tb_frame frame = frames[start_frame[message]];
  int beat = start_byte[message] / FeedBytes;
  while (frame.beat_cycle.size() <= beat) @(posedge env.vif.clk);
endtask

// Fairness under oversubscription (DR-5)

// Four backlogged tenants with mixed row fill, and a light tenant inside its share on its own
// message type. Row counters are read every step messages.
task fairness(int weights[4]);
  ud_field_table table_ = new();
  ud_model models[4];
  ud_model light_model;
  int tenants[4] = '{1, 2, 5, 6};
  int light = 4;
  int features[$];
  int light_features[$];
  int msg_type = 5;
  int light_type = 6;
  int warmup = 1000;
  int step = 2500;
  int window = 10000;
  int steps;
  int total;
  bytes_t messages[$];
  ud_tb_frame frames[$];
  int start_frame[$];
  int start_byte[$];
  longint unsigned rows[$][4];
  longint unsigned compares[$][4];
  longint unsigned drops[$][4];
  longint unsigned cycle_at[$];
  longint unsigned light_rows[$];
  int weight_sum = 0;
  real worst = 0.0;
  int windows = 0;
  int short_window;
  string note = "";

  // Windows are 10,000 messages unless +FAIR_WINDOW gives fewer for a quick run
  void'($value$plusargs("FAIR_WINDOW=%d", window));
  void'($value$plusargs("FAIR_STEPS=%d", steps));
  if (steps == 0) steps = window / step + 4;
  total = warmup + steps * step;
  short_window = window < 10000;
  if (short_window) note = ", shorter than the target's";

  bring_up();
  fields_at(table_, msg_type, '{2, 5, 8, 12, 16, 19}, features);
  fields_at(table_, light_type, '{2, 5, 8, 12, 16, 19}, light_features);
  env.write_field_table(table_);

  // Partitions of seven rows, three tree slots and 112 leaf words. The light tenant owns one
  // wheel slot in eight. The backlogged tenants own none, so every row granted to them is a
  // deficit round robin grant and their ROWS counters measure exactly those shares.
  foreach (tenants[k]) begin
    int t = tenants[k];
    setup_partition(t, 7 * k, 7 * k + 6, 4 * k, 4 * k + 2, 112 * k, 112 * k + 111);
    set_weight(t, weights[k]);
    weight_sum += (weights[k] == 0) ? 1 : weights[k];
  end
  setup_partition(light, 28, 31, 15, 15, 448, 511);
  for (int bank = 0; bank < NumBanks; bank++)
    for (int slot = 0; slot < 32; slot += 8) env.write_wheel(bank, slot, light, 1'b1);

  // Full rows, half-filled rows, and two mixes of full and partly filled rows
  foreach (tenants[k]) begin
    int t = tenants[k];
    ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
    for (int bank = 0; bank < NumBanks; bank++) begin
      case (k)
        0: begin
          for (int s = 0; s < 2; s++) begin
            ud_tree tree = model.add_tree(8 * s + bank, 6, s % model.nout);
            full_tree(model, table_, tree, features);
          end
          begin
            ud_tree tree = model.add_tree(16 + bank, 2, 1 % model.nout);
            grow_exact(model, table_, tree, 2, features);
          end
        end
        1, 2: begin
          for (int s = 0; s < k + 1; s++) begin
            ud_tree tree = model.add_tree(8 * (4 * k + s) + bank, 5, s % model.nout);
            full_tree(model, table_, tree, features);
          end
        end
        default: begin
          for (int s = 0; s < 3; s++) begin
            ud_tree tree = model.add_tree(8 * (4 * k + s) + bank, s < 2 ? 6 : 4, s % model.nout);
            full_tree(model, table_, tree, features);
          end
        end
      endcase
    end
    // The half-filled model is laid out in two rows per bank and then split into four
    void'(model.layout(table_, 7 * k, k == 1 ? 7 * k + 1 : 7 * k + 6, 112 * k, 112 * k + 111, rng));
    if (k == 1) for (int bank = 0; bank < NumBanks; bank++) split_rows(model, bank);
    env.log.info($sformatf("tenant %0d weight %0d: %s", t, weights[k], row_summary(model)));
    install(model, table_);
    models[k] = model;
  end

  // Light tenant: one row per bank, which fits its one slot in eight
  light_model = blank_model(light, light_type, 3);
  for (int bank = 0; bank < NumBanks; bank++) begin
    ud_tree tree = light_model.add_tree(8 * 15 + bank, 5, bank % 3);
    full_tree(light_model, table_, tree, light_features);
  end
  void'(light_model.layout(table_, 28, 31, 448, 511, rng));
  env.log.info($sformatf("light tenant %0d: %s", light, row_summary(light_model)));
  install(light_model, table_);

  env.board.overflow_ok = '{default: 1'b0};
  foreach (tenants[k]) env.board.overflow_ok[tenants[k]] = 1'b1;
  foreach (tenants[k]) env.enable_tenant(tenants[k], 1'b1);
  env.enable_tenant(light, 1'b1);

  // Short messages keep a 10,000-message window near 42,000 cycles. One in eight is of the
  // light tenant's type.
  for (int n = 0; n < total; n++) begin
    if (n % 8 == 7)
      messages.push_back(built_message(table_, light_model, light_type, int'(rng.range(24, 40))));
    else messages.push_back(built_message(table_, models[n%4], msg_type, int'(rng.range(24, 40))));
  end
  env.log.info($sformatf(
               "sending %0d messages of 24 to 40 bytes: %0d warm-up, then counters every %0d, windows of %0d",
               total,
               warmup,
               step,
               window
               ));
  pack_frames(messages, MaxPayload, frames, start_frame, start_byte);

  // Read the counters at every step boundary
  for (int j = 0; j <= steps; j++) begin
    int message = warmup + j * step;
    longint unsigned row_now[4];
    longint unsigned compare_now[4];
    longint unsigned drop_now[4];
    int unsigned value;
    if (message >= total) message = total - 1;
    wait_message(frames, start_frame, start_byte, message);
    cycle_at.push_back(env.vif.cycle);
    foreach (tenants[k]) begin
      env.read_reg(env.tenant_reg(tenants[k], TenRows), value);
      row_now[k] = value;
    end
    env.read_reg(env.tenant_reg(light, TenRows), value);
    light_rows.push_back(value);
    foreach (tenants[k]) begin
      env.read_reg(env.tenant_reg(tenants[k], TenCompares), value);
      compare_now[k] = value;
      env.read_reg(env.tenant_reg(tenants[k], TenDropOverflow), value);
      drop_now[k] = value;
    end
    rows.push_back(row_now);
    compares.push_back(compare_now);
    drops.push_back(drop_now);
    env.log.info($sformatf(
                 "message %0d: ROWS %0d %0d %0d %0d, DROP_OVERFLOW %0d %0d %0d %0d",
                 message,
                 row_now[0],
                 row_now[1],
                 row_now[2],
                 row_now[3],
                 drop_now[0],
                 drop_now[1],
                 drop_now[2],
                 drop_now[3]
                 ));
  end
  finish_traffic('{tenants[0], tenants[1], tenants[2], tenants[3], light});
  foreach (models[k]) check_row_counters(models[k], 1'b0);
  check_row_counters(light_model);
  env.board.report_latency(1'b0);

  // Every tenant must stay backlogged, which its overflow drops in every step show
  for (int j = 1; j < drops.size(); j++)
    foreach (tenants[k])
      env.log.check(drops[j][k] > drops[j-1][k], $sformatf(
                    "testbench: tenant %0d had no overflow drop between messages %0d and %0d, so it may not be backlogged",
                    tenants[k],
                    warmup + (j - 1) * step,
                    warmup + j * step
                    ));

  // Shares over every window that starts on a step boundary
  for (int j = 0; j + window / step < rows.size(); j++) begin
    int last = j + window / step;
    longint unsigned sum_rows = 0;
    longint unsigned sum_compares = 0;
    longint unsigned cycles = cycle_at[last] - cycle_at[j];
    foreach (tenants[k]) begin
      sum_rows += rows[last][k] - rows[j][k];
      sum_compares += compares[last][k] - compares[j][k];
    end
    windows++;
    env.log.info($sformatf(
                 "window %0d, messages %0d to %0d: %0d cycles, %0d rows to the backlogged tenants and %0d to the light tenant, %0.1f%% of the 8 banks",
                 windows,
                 warmup + j * step,
                 warmup + last * step,
                 cycles,
                 sum_rows,
                 light_rows[last] - light_rows[j],
                 100.0 * real'(sum_rows + light_rows[last] - light_rows[j]) /
                       real'(NumBanks * cycles)
                 ));
    foreach (tenants[k]) begin
      int  weight = (weights[k] == 0) ? 1 : weights[k];
      real expected = real'(weight) / real'(weight_sum);
      real share = real'(rows[last][k] - rows[j][k]) / real'(sum_rows);
      real lanes = real'(compares[last][k] - compares[j][k]) / real'(sum_compares);
      real deviation = (share - expected) / expected;
      real magnitude = deviation < 0 ? -deviation : deviation;
      if (magnitude > worst) worst = magnitude;
      env.log.info($sformatf(
                   "  tenant %0d: %0d rows, share %0.2f%% against weight %0.2f%%, off by %s%0.2f%% of its weight (target 5%%); lane share %0.2f%%, %0d overflow drops",
                   tenants[k],
                   rows[last][k] - rows[j][k],
                   100.0 * share,
                   100.0 * expected,
                   deviation < 0 ? "-" : "+",
                   100.0 * magnitude,
                   100.0 * lanes,
                   drops[last][k] - drops[j][k]
                   ));
      env.log.check(magnitude <= 0.05, $sformatf(
                    "window %0d: tenant %0d row share %0.2f%% is more than 5%% off its weight %0.2f%%",
                    windows,
                    tenants[k],
                    100.0 * share,
                    100.0 * expected
                    ));
    end
  end
  env.log.check(windows > 0, "no complete window was measured");
  env.log.info($sformatf(
               "fairness: worst deviation %0.2f%% of weight over %0d windows of %0d messages (target 5%% over 10,000)%s",
               100.0 * worst,
               windows,
               window,
               note
               ));
  env.log.check(!short_window, $sformatf(
                "the window of %0d messages is shorter than the target's 10,000", window));
endtask

task test_fairness_equal();
  budget(260000);
  fairness('{3, 3, 3, 3});
endtask

task test_fairness_weighted();
  budget(260000);
  fairness('{1, 2, 3, 6});
endtask

// Runs of one feed on a fresh reset each, for isolation and overload tests

// Wheel slots per tenant and bank
typedef int wheel_t[NumTenants][NumBanks][$];

// Table loads repeated beside the bursts of a shared run
ud_model load_next;
bit bursts_running;
bit load_running;
int load_count;
longint unsigned load_start;
longint unsigned load_end;
longint unsigned bursts_end;

// Load load_next again and again once traffic has started and while the bursts last. The
// commit of the run swaps the slots at the first message, so the shadow slot is read then.
task repeat_load();
  while (env.feed.idle()) @(posedge env.vif.clk);
  load_next.slot = env.reference.shadow_slot(load_next.tenant);
  load_start = env.vif.cycle;
  while (bursts_running) begin
    env.load_model(load_next);
    load_count++;
  end
  load_end = env.vif.cycle;
  load_running = 1'b0;
endtask

// One run: configure the enabled tenants, send the bursts at fixed wheel phases and, when
// load_next is set, load that model of another tenant again and again while the bursts last.
// The model to load is a member rather than an argument, because Verilator loses a reference
// count when a class handle from a conditional expression is passed to a task that waits.
task shared_run(int run, ud_field_table table_, ud_model models[NumTenants], bit enable[NumTenants],
                int watched, int part[NumTenants][6], wheel_t wheel, bytes_t frames[$],
                int burst_frames[$], int burst_gap[$], int burst_phase[$], output int phase_seen[$],
                output ud_tb_rec records[$]);
  longint unsigned release_cycle;
  int next = 0;
  int listed[$];

  env.reset_dut(8);
  release_cycle = env.vif.cycle;
  env.send_sync_frame(24);
  env.feed.wait_idle();
  env.feed.wire_carry = 0;
  env.write_field_table(table_);

  foreach (models[t]) begin
    if (models[t] == null) continue;
    setup_partition(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5]);
    for (int bank = 0; bank < NumBanks; bank++)
    foreach (wheel[t][bank][i]) env.write_wheel(bank, wheel[t][bank][i], t, 1'b1);
    install(models[t], table_);
    if (enable[t]) begin
      env.enable_tenant(t, 1'b1);
      listed.push_back(t);
    end
  end
  env.board.clear_latency();
  foreach (env.board.history[t]) env.board.history[t].delete();
  env.log.info($sformatf(
               "run %0d: %0d tenants enabled, %0d bursts%s",
               run,
               listed.size(),
               burst_frames.size(),
               load_next == null ? "" : $sformatf(
                   ", table load of tenant %0d during the bursts", load_next.tenant
               )
               ));

  // Load the other tenant's next model while the bursts run
  load_start = 0;
  load_end = 0;
  load_count = 0;
  bursts_running = 1'b1;
  load_running = load_next != null;
  if (load_next != null) begin
    fork
      repeat_load();
    join_none
  end

  // Bursts after idle gaps, each started at a fixed wheel phase
  phase_seen.delete();
  foreach (burst_frames[i]) begin
    ud_tb_frame first;
    env.feed.wait_idle();
    repeat (burst_gap[i]) @(posedge env.vif.clk);
    while ((env.vif.cycle - release_cycle) % 32 != longint'(burst_phase[i])) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    for (int f = 0; f < burst_frames[i]; f++) begin
      ud_tb_frame frame = env.send_frame(frames[next]);
      if (f == 0) first = frame;
      next++;
    end
    while (first.beat_cycle.size() == 0) @(posedge env.vif.clk);
    phase_seen.push_back(int'((first.beat_cycle[0] - release_cycle) % 32));
    if (i % 8 == 7)
      env.log.info($sformatf(
                   "run %0d: %0d bursts sent, %0d table loads done", run, i + 1, load_count));
  end
  env.feed.wait_idle();
  bursts_end = env.vif.cycle;
  bursts_running = 1'b0;
  while (load_running) @(posedge env.vif.clk);
  env.drain(600);
  env.check_counters(listed);
  foreach (listed[i]) check_row_counters(models[listed[i]]);
  env.board.report_latency(1'b0);
  records = env.board.history[watched];
endtask

// Compare a tenant's records of two runs and return how many differ
function int compare_runs(int tenant, int run, ud_tb_rec alone[$], ud_tb_rec shared[$],
                          output longint worst_step);
  int differ = 0;
  worst_step = 0;
  env.log.check_equal(shared.size(), alone.size(), $sformatf(
                      "records of tenant %0d in run %0d against run 1", tenant, run));
  foreach (alone[i]) begin
    if (i >= shared.size()) break;
    if (shared[i].tdata != alone[i].tdata || shared[i].tuser != alone[i].tuser ||
          shared[i].tdest != alone[i].tdest) begin
      differ++;
      if (differ <= 4)
        env.log.error($sformatf(
                      "run %0d record %0d differs from run 1\n    run %0d %s\n    run 1 %s",
                      run,
                      i,
                      run,
                      shared[i].image(),
                      alone[i].image()
                      ));
    end
    if (shared[i].latency - alone[i].latency > worst_step)
      worst_step = shared[i].latency - alone[i].latency;
  end
  env.log.info($sformatf(
               "run %0d: %0d of %0d records of tenant %0d differ from run 1, largest latency increase of one record %0d cycles",
               run,
               differ,
               shared.size(),
               tenant,
               worst_step
               ));
  return differ;
endfunction

function void check_phases(int run, int first[$], int later[$]);
  foreach (first[i])
  env.log.check(
      i < later.size() && later[i] == first[i], $sformatf(
      "testbench: burst %0d of run %0d starts at another wheel phase than in run 1", i, run));
endfunction

// Overload with partly filled rows (DR-9)

// Eight tenants of 256 nodes each. One fits its share in eight full rows. The other seven
// spread theirs over partly filled rows, so the set needs far more than 64 rows per message.
task test_overload_partial();
  ud_field_table table_ = new();
  ud_model models[NumTenants];
  ud_model loaded[NumTenants];
  bit enable[NumTenants];
  int part[NumTenants][6];
  wheel_t wheel;
  int features[$];
  bytes_t frames[$];
  bytes_t messages[$];
  int burst_frames[$];
  int burst_gap[$] = '{16};
  int burst_phase[$] = '{0};
  int phase_seen[2][$];
  ud_tb_rec records[2][$];
  longint worst_step;
  int fitting = 3;
  int msg_type = 11;
  int count = 1150;
  int rows_per_message = 0;
  longint unsigned dropped = 0;

  budget(100000);
  env.start();
  fields_at(table_, msg_type, '{2, 9, 16, 23, 30, 37, 44, 51}, features);

  // Models, partitions and wheel slots: every tenant owns one slot in eight of every bank
  foreach (models[t]) begin
    ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_pair(model, table_, bank, 2 * t, 32, features);
      for (int slot = t; slot < 32; slot += 8) wheel[t][bank].push_back(slot);
    end
    part[t] = '{4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
    void'(model.layout(table_, 4 * t, 4 * t + 1, 64 * t, 64 * t + 63, rng));
    if (t != fitting)
      for (int bank = 0; bank < NumBanks; bank++) if ((bank + t) % 4 != 0) split_rows(model, bank);
    for (int bank = 0; bank < NumBanks; bank++) begin
      int expected = (t == fitting || (bank + t) % 4 == 0) ? 1 : 2;
      env.log.check(model.row_count[bank] == expected, $sformatf(
                    "testbench: tenant %0d bank %0d holds %0d rows, expected %0d",
                    t,
                    bank,
                    model.row_count[bank],
                    expected
                    ));
    end
    env.log.info($sformatf("tenant %0d: %0d nodes, %s", t, model.node_count(), row_summary(model)));
    rows_per_message += total_rows(model);
    models[t] = model;
  end
  env.log.info($sformatf(
               "model set: %0d nodes in %0d rows per message, against 64 rows at line rate",
               8 * 256,
               rows_per_message
               ));
  env.board.overflow_ok = '{default: 1'b1};
  env.board.overflow_ok[fitting] = 1'b0;

  // One long burst of back-to-back 64-byte messages in full payloads
  for (int n = 0; n < count; n++)
    messages.push_back(built_message(table_, models[n%8], msg_type, 64));
  begin
    bytes_t payload;
    foreach (messages[i]) begin
      if (payload.size() + messages[i].size() > MaxPayload) begin
        frames.push_back(payload);
        payload.delete();
      end
      foreach (messages[i][j]) payload.push_back(messages[i][j]);
    end
    frames.push_back(payload);
  end
  burst_frames.push_back(frames.size());
  env.sink.ready_pct = 100;

  // Run 1 with the tenant inside its share alone, run 2 with all eight
  load_next = null;
  for (int run = 0; run < 2; run++) begin
    foreach (enable[t]) begin
      enable[t] = (t == fitting) || (run == 1);
      loaded[t] = enable[t] ? models[t] : null;
    end
    shared_run(run + 1, table_, loaded, enable, fitting, part, wheel, frames, burst_frames,
               burst_gap, burst_phase, phase_seen[run], records[run]);
    if (run == 1) begin
      foreach (models[t]) begin
        int unsigned drop_overflow;
        int rows = total_rows(models[t]);
        env.read_reg(env.tenant_reg(t, TenDropOverflow), drop_overflow);
        dropped += drop_overflow;
        env.log.info($sformatf(
                     "run 2: tenant %0d, %0d rows per message: SUBSCRIBED %0d, %0d records, DROP_OVERFLOW %0d (%0d missing records seen here)",
                     t,
                     rows,
                     env.reference.subscribed[t],
                     env.board.decisions[t],
                     drop_overflow,
                     env.board.dropped[t]
                     ));
      end
    end
  end

  check_phases(2, phase_seen[0], phase_seen[1]);
  void'(compare_runs(fitting, 2, records[0], records[1], worst_step));
  env.log.info($sformatf(
               "overload: %0d of %0d subscribed messages dropped and counted; tenant %0d inside its share: %0d drops, %0d records, bit-identical to alone (target zero drops, identical records)",
               dropped,
               8 * count,
               fitting,
               env.board.dropped[fitting],
               records[1].size()
               ));
  env.log.check(dropped > 0, "testbench: the model set did not overload the array");
endtask

// Isolation with saturating tenants, a burst and a host table load (DR-10, DR-11)

// With seven set, the burst tenant saturates too, so all seven others are backlogged
task test_isolation_load(bit seven = 1'b0);
  ud_field_table table_ = new();
  ud_model models[NumTenants];
  ud_model next_model;
  bit enable[NumTenants];
  int part[NumTenants][6];
  wheel_t wheel;
  int early[$];
  int wide[$];
  bytes_t frames[$];
  int burst_frames[$];
  int burst_gap[$];
  int burst_phase[$];
  int phase_seen[2][$];
  ud_tb_rec records[2][$];
  longint latency_max[2];
  real latency_mean[2];
  longint worst_step;
  int a = 5;
  int b = 2;
  int x = 7;
  int saturating[$];
  int msg_type = 9;
  int late_a = 8;
  int late_b = 9;
  int spare[$];

  budget(80000);
  env.start();
  if (seven) saturating = '{0, 1, 2, 3, 4, 6, 7};
  else saturating = '{0, 1, 3, 4, 6, 7};

  // Early fields, one late field each for the latency and burst tenants, more for the rest
  table_.set_field(msg_type, 0, 2, 2, rng.chance(50), rng.chance(50));
  table_.set_field(msg_type, 1, 5, 1, rng.chance(50), 1'b0);
  table_.set_field(msg_type, 2, 8, 4, rng.chance(50), rng.chance(50));
  table_.set_field(msg_type, 3, 13, 2, rng.chance(50), rng.chance(50));
  table_.set_field(msg_type, 4, 17, 3, rng.chance(50), rng.chance(50));
  table_.set_field(msg_type, 5, 22, 1, rng.chance(50), 1'b0);
  table_.set_field(msg_type, late_a, 60, 4, 1'b0, 1'b0);
  table_.set_field(msg_type, late_b, 56, 4, 1'b0, 1'b0);
  for (int f = 0; f < 6; f++) begin
    table_.set_field(msg_type, 10 + f, 26 + 5 * f, int'(rng.range(1, 4)), rng.chance(50),
                     rng.chance(50));
    early.push_back(f);
    wide.push_back(f);
    wide.push_back(10 + f);
  end
  wide.push_back(late_a);
  wide.push_back(late_b);
  foreach (models[t]) models[t] = null;

  // Latency tenant: 32 trees. Bank 0 holds four full trees on the late field in eight rows,
  // so every row of that bank waits for the last referenced beat. The other banks hold random
  // trees on early fields in at most two rows.
  begin
    ud_model model = blank_model(a, msg_type, 4);
    for (int s = 0; s < 4; s++) begin
      ud_tree tree = model.add_tree(8 * s, 6, s);
      full_tree(model, table_, tree, '{late_a});
      for (int bank = 1; bank < NumBanks; bank++) begin
        tree = model.add_tree(8 * s + bank, int'(rng.range(1, 4)), (s + bank) % 4);
        model.grow_tree(rng, table_, tree, early, 63, 1'b0);
      end
    end
    part[a] = '{0, 7, 0, 3, 0, 127};
    void'(model.layout(table_, 0, 7, 0, 127, rng));
    env.log.check(model.row_count[0] == 8, $sformatf(
                  "testbench: bank 0 holds %0d rows, expected 8", model.row_count[0]));
    for (int bank = 1; bank < NumBanks; bank++)
    env.log.check(model.row_count[bank] <= 2, $sformatf(
                  "testbench: bank %0d holds %0d rows, more than its two slots in eight",
                  bank,
                  model.row_count[bank]
                  ));
    env.log.info($sformatf(
                 "latency tenant %0d: %0d trees, %s", a, model.trees.size(), row_summary(model)));
    models[a] = model;
  end

  // Wheel: the latency tenant owns bank 0 and every fourth slot elsewhere, the burst tenant
  // one slot in eight outside bank 0, the saturating tenants what is left
  for (int slot = 0; slot < 32; slot++) wheel[a][0].push_back(slot);
  for (int bank = 1; bank < NumBanks; bank++) begin
    int next = 0;
    for (int slot = 0; slot < 32; slot++) begin
      if (slot % 4 == 0) wheel[a][bank].push_back(slot);
      else if (slot % 8 == 2 && !seven) wheel[b][bank].push_back(slot);
      else begin
        wheel[saturating[next%saturating.size()]][bank].push_back(slot);
        next++;
      end
    end
  end

  // Burst tenant: a depth-3 tree rooted on its late field in each bank but bank 0
  if (!seven) begin
    ud_model model = blank_model(b, msg_type, 3);
    for (int bank = 1; bank < NumBanks; bank++) begin
      ud_tree tree = model.add_tree(8 * (4 + bank % 2) + bank, 3, bank % 3);
      full_tree(model, table_, tree, early);
      tree.set_node(1, late_b, model.random_threshold(rng, table_, late_b, 1'b0));
    end
    part[b] = '{8, 8, 4, 5, 128, 191};
    void'(model.layout(table_, 8, 8, 128, 191, rng));
    models[b] = model;
  end

  // Saturating tenants: a full depth-5 tree per bank over two half-filled rows
  // (in the seven-tenant run the burst tenant's place holds one unsplit row of the same shape)
  foreach (saturating[k]) begin
    int t = saturating[k];
    int place = (t == b) ? -2 : (k > 2 && seven) ? k - 1 : k;
    int row_lo = (t == x) ? 24 : (t == b) ? 8 : 9 + 3 * place;
    ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
    for (int bank = 0; bank < NumBanks; bank++) begin
      ud_tree tree = model.add_tree(
          8 * (6 + place) + bank, 5, int'(rng.range(0, 32'(model.nout - 1)))
      );
      full_tree(model, table_, tree, wide);
    end
    if (t == x) part[t] = '{24, 31, 11, 12, 352, 383};
    else if (t == b) part[t] = '{8, 8, 4, 5, 128, 191};
    else part[t] = '{row_lo, row_lo + 2, 6 + place, 6 + place, 192 + 32 * place, 223 + 32 * place};
    void'(model.layout(table_, row_lo, row_lo, part[t][4], part[t][5], rng));
    if (t != b) for (int bank = 0; bank < NumBanks; bank++) split_rows(model, bank);
    models[t] = model;
  end
  env.log.check(models[x].trees[0].tree_slot() == 11, "testbench: tenant 7 is not in slot 11");

  // Next model of the loaded tenant: slot 12, rows 26 to 31, split into many rows
  next_model = blank_model(x, msg_type, 3);
  for (int bank = 0; bank < NumBanks; bank++) begin
    ud_tree tree = next_model.add_tree(8 * 12 + bank, 5, bank % 3);
    full_tree(next_model, table_, tree, wide);
  end
  void'(next_model.layout(table_, 26, 26, 352, 383, rng));
  for (int bank = 0; bank < NumBanks; bank++) begin
    split_rows(next_model, bank);
    split_rows(next_model, bank);
    foreach (next_model.bank_rows[bank][r]) next_model.bank_rows[bank][r].index = 26 + r;
    next_model.row_first[bank] = 26;
  end
  begin
    string problem = next_model.check(table_, 24, 31, 11, 12, 352, 383);
    env.log.check(problem == "", $sformatf("testbench: next model of tenant %0d: %s", x, problem));
  end
  env.log.info($sformatf("loaded tenant %0d, next model: %s", x, row_summary(next_model)));
  env.board.overflow_ok = '{default: 1'b1};
  env.board.overflow_ok[a] = 1'b0;
  env.board.overflow_ok[b] = seven;

  // Bursts of 64- to 72-byte messages, one wheel phase each
  for (int i = 0; i < 40; i++) begin
    int count = int'(rng.range(1, 2));
    burst_frames.push_back(count);
    burst_gap.push_back(int'(rng.range(40, 90)));
    burst_phase.push_back((5 * i) % 32);
    for (int f = 0; f < count; f++) begin
      bytes_t payload;
      int per_frame = int'(rng.range(4, 18));
      for (int n = 0; n < per_frame; n++) begin
        bytes_t message = built_message(table_, models[a], msg_type, int'(rng.range(64, 72)));
        foreach (message[j]) payload.push_back(message[j]);
      end
      frames.push_back(payload);
    end
  end
  env.sink.ready_pct = 100;

  // Run 1 alone, run 2 beside everyone with the table load
  for (int run = 0; run < 2; run++) begin
    ud_model loaded[NumTenants];
    foreach (enable[t]) begin
      enable[t] = (t == a) || (run == 1);
      loaded[t] = enable[t] ? models[t] : null;
    end
    load_next = (run == 1) ? next_model : null;
    shared_run(run + 1, table_, loaded, enable, a, part, wheel, frames, burst_frames, burst_gap,
               burst_phase, phase_seen[run], records[run]);
    latency_max[run] = env.board.latency_max[a];
    latency_mean[run] = env.board.latency_count[a] == 0 ? 0.0 :
          real'(env.board.latency_sum[a]) / real'(env.board.latency_count[a]);
  end
  env.log.info($sformatf(
               "run 2: %0d loads of tenant %0d's next model (%0d row commits each) from cycle %0d to %0d, bursts ended at cycle %0d",
               load_count,
               x,
               total_rows(
                   next_model
               ),
               load_start,
               load_end,
               bursts_end
               ));
  env.log.check(load_count >= 2 && load_end >= bursts_end,
                "testbench: the table load did not span the bursts");
  for (int t = 0; t < NumTenants; t++)
    if (t != a)
      env.log.info($sformatf(
                   "run 2: tenant %0d got %0d records and %0d overflow drops",
                   t,
                   env.board.decisions[t],
                   env.board.dropped[t]
                   ));

  check_phases(2, phase_seen[0], phase_seen[1]);
  void'(compare_runs(a, 2, records[0], records[1], worst_step));

  // Figures against the targets
  env.log.info($sformatf(
               "tenant %0d alone: worst latency %0d cycles, mean %0.2f (target 24)",
               a,
               latency_max[0],
               latency_mean[0]
               ));
  env.log.info($sformatf(
               "tenant %0d beside seven tenants and a table load: worst latency %0d cycles, mean %0.2f (targets 24 and alone + 2 = %0d)",
               a,
               latency_max[1],
               latency_mean[1],
               latency_max[0] + 2
               ));
  for (int run = 0; run < 2; run++)
    env.log.check(latency_max[run] <= LatencyTarget, $sformatf(
                  "run %0d: worst latency of tenant %0d is %0d cycles, above %0d",
                  run + 1,
                  a,
                  latency_max[run],
                  LatencyTarget
                  ));
  env.log.check(latency_max[1] <= latency_max[0] + 2, $sformatf(
                "worst latency of tenant %0d is %0d cycles beside the others, more than two above %0d alone",
                a,
                latency_max[1],
                latency_max[0]
                ));
  env.log.check(records[0].size() > 0, "testbench: the latency tenant made no records");
endtask

// Throughput with many tenants

// Back-to-back 64-byte messages subscribed by every tenant, each model in full rows
task throughput_tenants(int count, int messages_sent);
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

  bring_up();
  fields_at(table_, msg_type, '{2, 9, 16, 23, 30, 37, 44, 51}, features);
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
      for (int p = 0; p < slots_each; p += 2)
      bank_pair(model, table_, bank, slots_each * k + p, 32 * rows_each / (slots_each / 2),
                features);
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
  env.log.info($sformatf("%0d tenants, %0d nodes per message in 64 full rows", count, nodes));

  for (int n = 0; n < messages_sent; n++)
    messages.push_back(built_message(table_, models[n%count], msg_type, 64));
  env.log.info($sformatf(
               "sending %0d messages of 64 bytes back to back, each subscribed by %0d tenants",
               messages.size(),
               count
               ));
  env.sink.ready_pct = 100;
  env.send_messages(messages);
  finish_traffic(tenants);
  foreach (models[k]) check_row_counters(models[k]);
  env.board.report_latency(1'b0);
  begin
    longint unsigned matched = 0;
    longint unsigned drops = 0;
    foreach (tenants[k]) begin
      matched += env.board.matched[tenants[k]];
      drops += env.board.dropped[tenants[k]];
    end
    env.log.info($sformatf(
                 "throughput, %0d tenants: %0d of %0d records matched, %0d drops (target zero drops)",
                 count,
                 matched,
                 count * messages_sent,
                 drops
                 ));
    env.log.check(matched == count * messages_sent, "not every subscribed message was decided");
  end
endtask

task test_throughput_eight();
  budget(70000);
  throughput_tenants(8, 1200);
endtask

task test_throughput_four();
  budget(70000);
  throughput_tenants(4, 1200);
endtask
