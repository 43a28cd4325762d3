// Top-level tests

class ud_tb_tests;
  ud_tb_env env;
  ud_rng rng;
  longint unsigned watchdog_limit = 400000;
  bit watchdog_forced;

  function new(virtual ud_tb_if vif, longint unsigned seed);
    env = new(vif, seed);
    rng = new(seed * 64'd7919 + 64'd13);
    env.board.print_latency = $test$plusargs("LATENCY_LOG");
    watchdog_forced = $value$plusargs("WATCHDOG=%d", watchdog_limit);
  endfunction

  // Cycle budget of a test, unless +WATCHDOG gives one
  function void budget(longint unsigned cycles);
    if (!watchdog_forced) watchdog_limit = cycles;
  endfunction

  task run(string name);
    case (name)
      "smoke": test_smoke();
      "fields": test_fields();
      "ties": test_ties();
      "depth": test_depth();
      "dr1_back_to_back": test_dr1_back_to_back();
      "random_line_rate": test_random_line_rate();
      "latency": test_latency();
      "reset": test_reset();
      "truncated": test_truncated();
      "bad_frame": test_bad_frame();
      "commit_reject": test_commit_reject();
      "commit_race": test_commit_race();
      "throughput": test_throughput();
      "isolation_burst": test_isolation_burst();
      "fault_feature": test_fault_feature();
      "truncated_reuse": test_truncated_reuse();
      "fault_partition": test_fault_partition();
      "fairness_equal": test_fairness_equal();
      "fairness_weighted": test_fairness_weighted();
      "overload_partial": test_overload_partial();
      "isolation_load": test_isolation_load();
      "isolation_seven": test_isolation_load(1'b1);
      "throughput_eight": test_throughput_eight();
      "throughput_four": test_throughput_four();
      "commit_codes": test_commit_codes();
      "write_guard": test_write_guard();
      "commit_type_race": test_commit_type_race();
      "host_load": test_host_load();
      "counters": test_counters();
      "bucket": test_bucket();
      "reset_apb_setup": test_reset_apb_setup();
      "prefix_tie": test_prefix_tie();
      "prefix_early": test_prefix_early();
      "truncated_paths": test_truncated_paths();
      "dr6_close_sweep": test_dr6_close_sweep();
      "bad_back_to_back": test_bad_back_to_back();
      "cancels_tenants": test_cancels_tenants();
      "dr7_isolation_bad_frame": test_dr7_isolation_bad_frame();
      "jumbo_bad_close": test_jumbo_bad_close();
      "host_claim_rows": test_host_claim_rows();
      "host_claim_leaves": test_host_claim_leaves();
      "dr2_queue_race": test_dr2_queue_race();
      "backlog_timing": test_backlog_timing();
      "reset_ports": test_reset_ports();
      "review_load_window": test_review_load_window();
      "review_claim_isolation": test_review_claim_isolation();
      "release_share": test_release_share();
      "drop_order": test_drop_order();
      "claim_row_bound": test_claim_row_bound();
      "claim_leaf_bound": test_claim_leaf_bound();
      "share_priority": test_share_priority();
      "throughput_straddle": test_throughput_straddle();
      "throughput_straddle_eight": test_throughput_straddle_eight();
      "reset_sweep": test_reset_sweep();
      "fault_leaf_pair": test_fault_leaf_pair();
      "throughput_noslot": test_throughput_noslot();
      "throughput_noslot_seven": test_throughput_noslot_seven();
      "throughput_noslot_leaf": test_throughput_noslot_leaf();
      "throughput_slot_blocks": test_throughput_slot_blocks();
      "share_case_a": test_share_case_a();
      "share_case_a_aligned": test_share_case_a_aligned();
      "share_case_b": test_share_case_b();
      "share_case_b_beat": test_share_case_b_beat();
      "share_oversized_beat": test_share_oversized_beat();
      "claim_wheel_step": test_claim_wheel_step();
      "share_commit_raise": test_share_commit_raise();
      "share_token_close": test_share_token_close();
      "share_burst_owners": test_share_burst_owners();
      "share_leaf_pairs": test_share_leaf_pairs();
      default: env.log.error($sformatf("unknown test %s", name));
    endcase
  endtask

  // Common steps

  task bring_up();
    env.start();
    env.reset_dut(int'(rng.range(4, 16)));
    repeat (rng.range(0, 5)) @(posedge env.vif.clk);
    env.send_sync_frame();
    env.feed.wait_idle();
  endtask

  // Full partition and every wheel slot for one tenant
  task setup_single(int tenant, ud_field_table table_);
    env.setup_tenant(tenant, 0, NumRows - 1, 0, NumSlots - 1, 0, LeafWords - 1);
    env.write_field_table(table_);
    env.enable_tenant(tenant, 1'b1);
  endtask

  // Load a model into the shadow slot and commit it
  task install(ud_model model, ud_field_table table_);
    int t = model.tenant;
    string problem;
    model.slot = env.reference.shadow_slot(t);
    problem = model.check(
        table_,
        env.part_row_lo[t],
        env.part_row_hi[t],
        env.part_slot_lo[t],
        env.part_slot_hi[t],
        env.part_leaf_lo[t],
        env.part_leaf_hi[t]
    );
    env.log.check(problem == "", $sformatf("test model breaks a placement rule: %s", problem));
    env.load_model(model);
    env.commit(t);
    env.log.info($sformatf(
                 "model committed: tenant %0d slot %0d, %0d trees, %0d nodes, nout %0d",
                 t,
                 model.slot,
                 model.trees.size(),
                 model.node_count(),
                 model.nout
                 ));
  endtask

  function bytes_t built_message(ud_field_table table_, ud_model hint, int msg_type, int length,
                                 bit below_2p24 = 1'b0);
    bytes_t message;
    table_.build_message(rng, msg_type, length, below_2p24, hint, message);
    return message;
  endfunction

  // Key near a threshold, with ties on the leading bytes
  function bit [31:0] key_near(bit [31:0] threshold, bit [31:0] lo, bit [31:0] hi);
    longint key;
    case (rng.range(
        0, 9
    ))
      0: key = threshold;
      1: key = longint'(threshold) - 1;
      2: key = longint'(threshold) + 1;
      3: key = threshold ^ 32'h0000_00FF;
      4: key = longint'(threshold) + 256;
      5: key = longint'(threshold) - 256;
      6: key = lo;
      7: key = hi;
      8: key = {threshold[31:8], rng.next_byte()};
      default: key = rng.range(lo, hi);
    endcase
    if (key < longint'(lo)) key = lo;
    if (key > longint'(hi)) key = hi;
    return 32'(key);
  endfunction

  // Two different leaf values
  function void leaf_pair(output shortint left, output shortint right);
    left  = shortint'(rng.irange(-2000, 2000));
    right = shortint'(rng.irange(-2000, 2000));
    if (right == left) right = left + 1;
  endfunction

  // Every node of a depth-6 tree on the given features
  function void full_tree(ud_model model, ud_field_table table_, ud_tree tree, int features[$]);
    for (int pos = 1; pos < (1 << tree.depth); pos++) begin
      int feature = features[rng.range(0, 32'(features.size()-1))];
      tree.set_node(pos, feature, model.random_threshold(rng, table_, feature, 1'b0));
    end
    for (int pos = (1 << tree.depth); pos < (2 << tree.depth); pos++)
    tree.set_leaf(pos, shortint'(rng.irange(-2000, 2000)));
  endfunction

  task finish_traffic(int tenants[$]);
    env.drain();
    env.check_counters(tenants);
  endtask

  // One tree of depth 1 and one of depth 0, a few messages
  task test_smoke();
    ud_field_table table_ = new();
    ud_model model;
    ud_tree tree;
    bytes_t messages[$];
    int unsigned values[$] = '{999, 1000, 1001, 0, 65535, 500, 2000, 1000};
    int t = 2 % NumTenants;
    int msg_type = 5 % NumTypes;
    int other_type = 4 % NumTypes;

    budget(60000);
    bring_up();
    env.expect_reg(RegId, 32'h5544_5445, "ID");
    env.expect_reg(RegVersion, 32'h0001_0000, "VERSION");

    // Build a big-endian 16-bit field and the model
    table_.set_field(msg_type, 0, 4, 2, 1'b0, 1'b1);
    setup_single(t, table_);
    model = new(t, 0);
    model.type_mask = 1 << msg_type;
    model.nout = 2;
    model.base[1] = 30;
    model.fire_classes = 1;
    model.fire_min_score = 50;
    model.fire_min_margin = 10;
    tree = model.add_tree(0, 1, 0);
    tree.set_node(1, 0, 1000);
    tree.set_leaf(2, 100);
    tree.set_leaf(3, -50);
    tree = model.add_tree(1, 0, 1);
    tree.set_leaf(1, 20);
    void'(model.layout(table_, 0, NumRows - 1, 0, LeafWords - 1));
    install(model, table_);

    // Send subscribed and unsubscribed messages
    foreach (values[i]) begin
      bytes_t message = env.make_message(int'(rng.range(8, 20)), msg_type);
      env.put_field(message, 4, 2, 1'b1, values[i]);
      messages.push_back(message);
      if (i % 3 == 1) messages.push_back(env.make_message(12, other_type));
    end
    env.log.info($sformatf("sending %0d messages", messages.size()));
    env.send_messages(messages, 64);
    finish_traffic('{t});
  endtask

  // Every field format, offsets 0 and 1, fields split across beats
  task test_fields();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int t = 0;
    int nfeatures = 19;

    budget(200000);
    bring_up();

    // Width, signedness and byte order from the field index, at two layouts
    for (int i = 0; i < 16; i++) begin
      int width = i % 4 + 1;
      bit signed_field = (i / 4) % 2;
      bit big_endian = i / 8;
      table_.set_field(3, i, 2 + 5 * i, width, signed_field, big_endian);
      table_.set_field(9, i, 3 + 5 * i + i % 2, width, signed_field, big_endian);
    end

    // Fields over the header: length byte, type and next byte, first four bytes
    for (int y = 3; y <= 9; y += 6) begin
      table_.set_field(y, 16, 0, 1, 1'b0, 1'b0);
      table_.set_field(y, 17, 1, 2, 1'b0, 1'b1);
      table_.set_field(y, 18, 0, 4, 1'b1, 1'b0);
    end
    setup_single(t, table_);

    // One depth-1 tree per field, so every compare moves the sum
    model = new(t, 0);
    model.type_mask = (1 << 3) | (1 << 9);
    model.nout = 1;
    model.base[0] = rng.irange(-1000, 1000);
    model.fire_classes = 1;
    model.fire_min_score = 0;
    for (int f = 0; f < nfeatures; f++) begin
      ud_tree tree = model.add_tree(f, 1, 0);
      shortint left;
      shortint right;
      bit [31:0] threshold;
      case (f)
        16: threshold = 92;
        17: threshold = (3 << 8) | 8'h80;
        18: threshold = ud_key_from_raw(32'h1080_0300 | 32'd92, 4, 1'b1);
        default: begin
          bit [31:0] lo = ud_key_lo(table_.width(3, f), table_.is_signed(3, f));
          bit [31:0] hi = ud_key_hi(table_.width(3, f), table_.is_signed(3, f));
          threshold = rng.range(lo + 1, hi - 1);
        end
      endcase
      leaf_pair(left, right);
      tree.set_node(1, f, threshold);
      tree.set_leaf(2, left);
      tree.set_leaf(3, right);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    install(model, table_);

    // Messages at every alignment with keys on and around the thresholds
    for (int n = 0; n < 320; n++) begin
      int msg_type = rng.chance(50) ? 3 : 9;
      int length = int'(rng.range(84, 100));
      bytes_t message = env.make_message(length, msg_type);
      for (int f = 0; f < 16; f++) begin
        int width = table_.width(msg_type, f);
        bit signed_field = table_.is_signed(msg_type, f);
        ud_tree tree = model.find_tree(f);
        table_.place_key(
            message, msg_type, f, key_near(
            tree.threshold[1], ud_key_lo(width, signed_field), ud_key_hi(width, signed_field)));
      end
      message[0] = byte'(length);
      message[1] = byte'(msg_type);
      if (rng.chance(50)) message[2] = rng.chance(50) ? 8'h80 : byte'(rng.range(8'h7E, 8'h81));
      if (rng.chance(50)) message[3] = 8'h10;
      messages.push_back(message);
    end
    env.log.info($sformatf("sending %0d messages", messages.size()));
    env.send_messages(messages, int'(rng.range(200, MaxPayload)));
    finish_traffic('{t});
  endtask

  // Equal top scores, one output, saturation
  task test_ties();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int t = 5;

    budget(200000);
    bring_up();
    for (int f = 0; f < 8; f++) table_.set_field(6, f, 2 + f, 1, 1'b0, 1'b0);
    env.setup_tenant(t, 0, 31, 0, 15, 0, 511);
    env.write_field_table(table_);
    env.enable_tenant(t, 1'b1);

    // Ties: four classes of equal base, one tree each scoring 10 or 20
    env.log.info("part 1: ties between classes");
    model = new(t, 0);
    model.type_mask = 1 << 6;
    model.nout = 4;
    for (int c = 0; c < 4; c++) model.base[c] = 7;
    model.fire_classes = 8'hFF;
    model.fire_min_margin = 1;
    for (int c = 0; c < 4; c++) begin
      ud_tree tree = model.add_tree(c, 1, c);
      tree.set_node(1, c, 127);
      tree.set_leaf(2, 10);
      tree.set_leaf(3, 20);
    end
    void'(model.layout(table_, 0, 15, 0, 255, rng));
    install(model, table_);
    for (int n = 0; n < 64; n++) begin
      bytes_t message = env.make_message(64, 6);
      for (int c = 0; c < 4; c++) message[2+c] = n[c%4] ? 8'd200 : 8'd3;
      messages.push_back(message);
    end
    env.send_messages(messages);
    env.drain();
    messages.delete();

    // One output: margin 65,535, fires on the margin rule
    env.log.info("part 2: one output");
    model = new(t, 0);
    model.type_mask = 1 << 6;
    model.nout = 1;
    model.base[0] = -5;
    model.fire_classes = 1;
    model.fire_min_score = 0;
    model.fire_min_margin = 65535;
    for (int i = 0; i < 2; i++) begin
      ud_tree tree = model.add_tree(64 + 8 * i + i, 1, 0);
      tree.set_node(1, i, 100);
      tree.set_leaf(2, 4);
      tree.set_leaf(3, -4);
    end
    void'(model.layout(table_, 16, 31, 256, 511, rng));
    install(model, table_);
    for (int n = 0; n < 16; n++) begin
      bytes_t message = env.make_message(64, 6);
      message[2] = n[0] ? 8'd150 : 8'd50;
      message[3] = n[1] ? 8'd101 : 8'd100;
      messages.push_back(message);
    end
    env.send_messages(messages);
    env.drain();
    messages.delete();

    // Saturation at both ends, exact sums through overflow, a class beyond nout
    env.log.info("part 3: saturation");
    model = new(t, 0);
    model.type_mask = 1 << 6;
    model.nout = 3;
    model.base[0] = ScoreMax - 40000;
    model.base[1] = ScoreMin + 20000;
    model.base[2] = ScoreMax - 10;
    model.fire_classes = 8'h07;
    model.fire_min_score = ScoreMax;
    begin
      int cls[8] = '{0, 1, 2, 2, 2, 2, 5, 0};
      shortint left[8] = '{32767, -32768, 32767, 32767, -32768, -32768, 30000, 10};
      shortint right[8] = '{-100, 100, -32768, 32767, 32767, -32768, -30000, 20000};
      for (int i = 0; i < 8; i++) begin
        ud_tree tree = model.add_tree(i, 1, cls[i]);
        tree.set_node(1, i, 127);
        tree.set_leaf(2, left[i]);
        tree.set_leaf(3, right[i]);
      end
    end
    void'(model.layout(table_, 0, 15, 0, 255, rng));
    install(model, table_);
    for (int n = 0; n < 256; n++) begin
      bytes_t message = env.make_message(64, 6);
      for (int i = 0; i < 8; i++) message[2+i] = n[i] ? 8'd200 : 8'd3;
      messages.push_back(message);
    end
    env.send_messages(messages);
    finish_traffic('{t});
  endtask

  // Trees of depth 0 and 1, full and unbalanced depth 6
  task test_depth();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int features[$];
    int t = 1;
    ud_tree tree;

    budget(200000);
    // Messages shorter than 64 bytes may overflow the queue, which must be counted
    env.board.allow_overflow = 1'b1;
    env.host.w_gap_pct = 20;
    env.host.b_delay_max = 6;
    bring_up();
    for (int f = 0; f < 8; f++) begin
      table_.set_field(2, f, 2 + 5 * f, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50));
      features.push_back(f);
    end
    setup_single(t, table_);

    model = new(t, 0);
    model.type_mask = 1 << 2;
    model.nout = 3;
    for (int c = 0; c < 3; c++) model.base[c] = rng.irange(-500, 500);
    model.fire_classes = 8'h05;
    model.fire_min_score = -1000;
    model.fire_min_margin = 100;

    // Depth 0
    tree = model.add_tree(0, 0, 0);
    tree.set_leaf(1, 300);
    tree = model.add_tree(9, 0, 2);
    tree.set_leaf(1, -700);

    // Depth 1
    for (int id = 1; id <= 2; id++) begin
      shortint left;
      shortint right;
      tree = model.add_tree(id, 1, id);
      leaf_pair(left, right);
      tree.set_node(1, features[id], model.random_threshold(rng, table_, features[id], 1'b0));
      tree.set_leaf(2, left);
      tree.set_leaf(3, right);
    end

    // Full depth 6 in two sub-banks
    tree = model.add_tree(4, 6, 0);
    full_tree(model, table_, tree, features);
    tree = model.add_tree(12, 6, 1);
    full_tree(model, table_, tree, features);

    // Unbalanced depth 6, a right spine with a leaf beside each node
    tree = model.add_tree(5, 6, 2);
    for (int d = 0; d < 6; d++) begin
      int pos = (2 << d) - 1;
      int feature = features[rng.range(0, 7)];
      tree.set_node(pos, feature, model.random_threshold(rng, table_, feature, 1'b0));
      tree.set_leaf(2 * pos, shortint'(rng.irange(-3000, 3000)));
    end
    tree.set_leaf(127, shortint'(rng.irange(-3000, 3000)));

    // Depth 6 with a root only
    tree = model.add_tree(6, 6, 1);
    tree.set_node(1, features[3], model.random_threshold(rng, table_, features[3], 1'b0));
    tree.set_leaf(2, 1111);
    tree.set_leaf(3, -1111);

    void'(model.layout(table_, 0, 31, 0, 511, rng));
    install(model, table_);

    env.sink.ready_pct = 80;
    for (int n = 0; n < 400; n++)
      messages.push_back(built_message(table_, model, 2, int'(rng.range(48, 120))));
    env.log.info($sformatf("sending %0d messages", messages.size()));
    env.send_messages(messages);
    finish_traffic('{t});
    env.board.report_latency(1'b0);
  endtask

  // Back-to-back messages with eight rows in bank 0 and one in bank 5
  task test_dr1_back_to_back();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int features[$];
    int t = 0;
    ud_tree tree;

    budget(200000);
    bring_up();
    for (int f = 0; f < 8; f++) begin
      table_.set_field(7, f, 2 + 7 * f + int'(rng.range(0, 2)), int'(rng.range(1, 4)), rng.chance(50
                       ), rng.chance(50));
      features.push_back(f);
    end
    setup_single(t, table_);

    model = new(t, 0);
    model.type_mask = 1 << 7;
    model.nout = 2;
    model.fire_classes = 8'h03;
    for (int i = 0; i < 4; i++) begin
      tree = model.add_tree(8 * i, 6, i % 2);
      full_tree(model, table_, tree, features);
    end
    tree = model.add_tree(5, 5, 1);
    full_tree(model, table_, tree, features);
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    env.log.check(model.row_count[0] == 8 && model.row_count[5] == 1, $sformatf(
                  "rows per bank: bank 0 %0d, bank 5 %0d", model.row_count[0], model.row_count[5]));
    install(model, table_);

    for (int n = 0; n < 460; n++) messages.push_back(built_message(table_, model, 7, 64));
    env.log.info($sformatf("sending %0d messages of 64 bytes back to back", messages.size()));
    env.send_messages(messages);
    finish_traffic('{t});
    env.board.report_latency(1'b0);
  endtask

  // Random 32-tree model at line rate with backpressure
  task test_random_line_rate();
    ud_field_table table_ = new();
    ud_model model = new();
    bytes_t messages[$];
    int types[$];
    int t;
    string onnx_path;
    bit below;
    int total_bytes = 0;

    budget(1500000);
    below = $value$plusargs("ONNX_DUMP=%s", onnx_path);
    env.reference.onnx_log = below;
    bring_up();

    t = int'(rng.range(0, NumTenants - 1));
    table_.randomize_table(rng);
    setup_single(t, table_);
    model.generate_random(rng, table_, t, 0, 32, 6, 0, 31, 0, 15, 0, 511, below);
    install(model, table_);
    for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);

    // Mostly subscribed types, long enough for every referenced field
    for (int n = 0; n < 2450; n++) begin
      int msg_type;
      int shortest = 64;
      if (rng.chance(85)) msg_type = types[rng.range(0, 32'(types.size()-1))];
      else msg_type = int'(rng.range(0, NumTypes - 1));
      if (model.type_mask[msg_type] && model.last_ref_byte(msg_type, table_) + 1 > shortest)
        shortest = model.last_ref_byte(msg_type, table_) + 1;
      messages.push_back(built_message(
                         table_, model, msg_type, int'(rng.range(shortest, 255)), below));
      total_bytes += messages[$].size();
    end
    env.sink.ready_pct = 70;
    env.log.info($sformatf(
                 "sending %0d messages, %0d bytes, tenant %0d", messages.size(), total_bytes, t));
    env.send_messages(messages);
    finish_traffic('{t});
    env.board.report_latency(1'b0);

    // Write the independent-check file
    if (below) begin
      int fd = $fopen(onnx_path, "w");
      if (fd == 0) begin
        env.log.error($sformatf("cannot open %s", onnx_path));
      end else begin
        model.dump_onnx(fd);
        env.reference.dump_onnx_vectors(fd, model);
        $fclose(fd);
        env.log.info($sformatf("independent-check file written to %s", onnx_path));
      end
    end
  endtask

  // Latency with bank 0 rows all waiting on the last beat
  task test_latency();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int early[$];
    int late[$];
    int t = 3;

    budget(200000);
    bring_up();
    for (int f = 0; f < 8; f++) begin
      table_.set_field(1, f, 2 + 7 * f, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50));
      early.push_back(f);
    end
    table_.set_field(1, 8, 60, 4, 1'b0, 1'b1);
    late.push_back(8);
    setup_single(t, table_);

    // Four full trees on the late field in bank 0, random trees elsewhere
    model = new(t, 0);
    model.type_mask = 1 << 1;
    model.nout = 4;
    model.fire_classes = 8'h0F;
    for (int c = 0; c < 4; c++) model.base[c] = rng.irange(-1000, 1000);
    for (int id = 0; id < 32; id++) begin
      ud_tree tree;
      if (id % 8 == 0) begin
        tree = model.add_tree(id, 6, id % 4);
        full_tree(model, table_, tree, late);
      end else begin
        tree = model.add_tree(id, int'(rng.range(1, 6)), id % 4);
        model.grow_tree(rng, table_, tree, early, 63, 1'b0);
      end
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    env.log.info($sformatf(
                 "rows per bank: %0d %0d %0d %0d %0d %0d %0d %0d",
                 model.row_count[0],
                 model.row_count[1],
                 model.row_count[2],
                 model.row_count[3],
                 model.row_count[4],
                 model.row_count[5],
                 model.row_count[6],
                 model.row_count[7]
                 ));
    install(model, table_);

    env.sink.ready_pct = 100;

    // Isolated messages measure the pipeline alone
    for (int n = 0; n < 40; n++) begin
      messages.delete();
      messages.push_back(built_message(table_, model, 1, int'(rng.range(64, 71))));
      env.send_messages(messages);
      env.feed.wait_idle();
      repeat (40) @(posedge env.vif.clk);
    end
    env.drain();
    env.log.info("part 1: one message per frame, 40 cycles apart");
    env.board.report_latency(1'b1);
    env.board.clear_latency();

    // Back-to-back messages add any shortfall in throughput
    messages.delete();
    for (int n = 0; n < 600; n++)
      messages.push_back(built_message(table_, model, 1, int'(rng.range(64, 71))));
    env.log.info($sformatf("part 2: %0d messages back to back", messages.size()));
    env.send_messages(messages);
    finish_traffic('{t});
    env.board.report_latency(1'b1);
  endtask

  // Reset in mid-traffic, accesses in the first cycle after it, reload and continue
  task test_reset();
    ud_field_table table_ = new();
    ud_model model;
    ud_model next_model;
    bytes_t messages[$];
    bytes_t long_payload;
    int types[$];
    int t = 6;
    int unsigned data;
    bit [1:0] resp;
    bit slverr;
    longint unsigned leaf_data[$];
    longint unsigned leaf_addr;

    budget(50000);
    bring_up();
    table_.randomize_table(rng, 100);

    // Three phases of traffic, each reloaded after a reset in mid-traffic
    for (int phase = 1; phase <= 3; phase++) begin
      env.log.info($sformatf("phase %0d: load and traffic", phase));
      setup_single(t, table_);
      if (phase == 1) begin
        model = new();
        model.generate_random(rng, table_, t, 0, 16, 5, 0, 31, 0, 15, 0, 511, 1'b0);
        install(model, table_);
      end else begin
        // The leaf word written in the first cycle after the reset is not loaded again
        model = next_model;
        control_install_except(model, table_, leaf_addr);
      end
      types.delete();
      for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);
      messages.delete();
      for (int n = 0; n < 300; n++) begin
        int msg_type = types[rng.range(0, 32'(types.size()-1))];
        messages.push_back(built_message(table_, model, msg_type, int'(rng.range(64, 160))));
      end
      env.sink.ready_pct = 80;
      env.send_messages(messages);
      if (phase == 3) break;

      // Next model, with a depth-0 tree whose leaf word is written in the first cycle after reset
      next_model = new();
      next_model.generate_random(rng, table_, t, 0, 16, 5, 0, 31, 0, 15, 0, 511, 1'b0);
      begin
        ud_tree tree = next_model.add_tree(8 * 2 + 7, 0, 0);
        longint unsigned old_addr[$];
        longint unsigned old_data[$];
        shortint value = shortint'(rng.irange(-30000, 30000));
        void'(next_model.layout(table_, 0, 31, 0, 511, rng));
        leaf_addr = LoadLeaf + 64'(8 * (512 * (2 * tree.bank() + tree.sub_bank()) + tree.leaf_base));
        model.axi_writes(old_addr, old_data);
        foreach (old_addr[i])
        if (old_addr[i] == leaf_addr) value = shortint'(old_data[i] ^ 64'h5A5A);
        tree.set_leaf(1, value);
        leaf_data.delete();
        leaf_data.push_back(64'(16'(value)));
        env.log.info(
            $sformatf(
            "leaf word 0x%05h of the next model gets %0d in the first cycle", leaf_addr, value));
      end

      if (phase == 1) begin
        // Reset while a long frame is on the wire
        long_payload.delete();
        for (int i = 0; i < MaxPayload; i++) long_payload.push_back(rng.next_byte());
        begin
          ud_tb_frame frame = env.send_frame(long_payload);
          while (frame.beat_cycle.size() < 20) @(posedge env.vif.clk);
        end
        env.feed.flush();
        env.log.info($sformatf("phase 1: %0d records before reset", env.sink.records));
        env.assert_reset();
        repeat (rng.range(3, 10)) @(posedge env.vif.clk);

        // Release, with an APB write, an AXI burst and a feed beat in the first cycle
        fork
          env.release_reset();
          env.host.apb_write(RegIrqMask, 32'h0000_00A5, slverr);
          env.host.axi_burst(leaf_addr, leaf_data, 1'b0, resp);
          begin
            @(posedge env.vif.clk);
            @(posedge env.vif.clk);
            env.log.check(env.vif.feed_tvalid === 1'b1 && env.vif.rst_n === 1'b1,
                          "no feed beat in the first cycle after reset");
          end
        join
        env.log.info("reset released with APB, AXI and feed active in its first cycle");
        env.log.check(!slverr, "APB write in the first cycle after reset refused");
        env.log.check(resp == 2'b00, $sformatf(
                      "AXI burst in the first cycle after reset answered %0d", resp));
        env.note_sync_frame();
        env.feed.wait_idle();
        env.expect_reg(RegIrqMask, 32'h0000_00A5, "IRQ_MASK written in the first cycle");
        env.host.write(RegIrqMask, 0);
      end else begin
        ud_tb_frame frame;
        ud_tb_frame after;
        bytes_t payload;
        longint unsigned last_cycle;
        bit tlast_taken;

        // Reset so that a frame's tlast beat is taken in the first cycle after it
        long_payload.delete();
        for (int i = 0; i < 40 * FeedBytes; i++) long_payload.push_back(rng.next_byte());
        frame = env.send_frame(long_payload);
        while (frame.beat_cycle.size() < 20) @(posedge env.vif.clk);
        env.feed.flush();
        env.log.info($sformatf("phase 2: %0d records before reset", env.sink.records));
        env.assert_reset();

        // The frame after it is parsed from its first beat
        env.note_sync_frame();
        for (int m = 0; m < 3; m++) begin
          bytes_t message = built_message(table_, null, types[0], 64);
          foreach (message[i]) payload.push_back(message[i]);
        end
        after = env.send_frame(payload);
        last_cycle = frame.beat_cycle[0] + 64'(frame.beats() - 1);
        @(posedge env.vif.clk);
        while (env.vif.cycle + 2 < last_cycle) @(posedge env.vif.clk);

        // APB read, AXI burst and the tlast beat in the first cycle
        fork
          env.release_reset();
          env.host.apb_read(RegIrqMask, data, slverr);
          env.host.axi_burst(leaf_addr, leaf_data, 1'b0, resp);
          begin
            @(posedge env.vif.clk);
            @(posedge env.vif.clk);
            tlast_taken = env.vif.rst_n === 1'b1 && env.vif.feed_tvalid === 1'b1 &&
                env.vif.feed_tlast === 1'b1 && env.vif.cycle == last_cycle;
          end
        join
        env.log.info(
            "reset released with the tlast beat, an APB read and an AXI burst in its first cycle");
        env.log.check(tlast_taken,
                      "testbench: the tlast beat was not in the first cycle after reset");
        env.log.check(
            !slverr && data == 0, $sformatf(
            "APB read of IRQ_MASK in the first cycle after reset: 0x%08h, pslverr %0b", data, slverr
            ));
        env.log.check(resp == 2'b00, $sformatf(
                      "AXI burst in the first cycle after reset answered %0d", resp));
        env.feed.wait_idle();
        env.expect_reg(RegFrames, env.reference.frames,
                       "FRAMES after the frame that followed reset");
        env.expect_reg(RegMessages, env.reference.messages,
                       "MESSAGES after the frame that followed reset");
        env.log.check(env.reference.frames == 1 && env.reference.messages == 3,
                      "testbench: the reference did not parse the frame after reset");
      end

      // Check the state that reset clears
      env.expect_reg(env.tenant_reg(t, TenSubscribed), 0, "SUBSCRIBED after reset");
      env.expect_reg(env.tenant_reg(t, TenCtrl), 0, "CTRL after reset");
      env.read_reg(env.tenant_reg(t, TenStatus), data);
      env.log.check(data[2:0] == 3'b010 && data[10:8] == 0, $sformatf(
                    "STATUS after reset 0x%08h, expected model valid 0, active slot 1", data));
      env.expect_reg(env.tenant_reg(t, DescTypeMask + TenDescBase), 0, "TYPE_MASK after reset");
      env.expect_reg(RegFieldBase, 0, "FIELD[0][0] after reset");
      if (phase == 1) begin
        env.expect_reg(RegFrames, 0, "FRAMES after reset");
        env.expect_reg(RegMessages, 0, "MESSAGES after reset");
      end
    end
    finish_traffic('{t});
  endtask

  // Messages cut by tlast and other header errors
  task test_truncated();
    ud_field_table table_ = new();
    ud_model model;
    int types[$];
    int t = 4;
    int frames = 90;

    budget(300000);
    // Messages shorter than 64 bytes may overflow the queue, which must be counted
    env.board.allow_overflow = 1'b1;
    bring_up();
    table_.randomize_table(rng, 100);
    setup_single(t, table_);
    model = new();
    model.generate_random(rng, table_, t, 0, 16, 4, 0, 31, 0, 15, 0, 511, 1'b0);
    install(model, table_);
    for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);
    env.sink.ready_pct = 90;
    env.feed.gap_pct   = 3;

    for (int n = 0; n < frames; n++) begin
      bytes_t payload;
      bytes_t message;
      int msg_type = types[rng.range(0, 32'(types.size()-1))];
      int last_ref = model.last_ref_byte(msg_type, table_);
      int shortest = (last_ref + 1 > 8) ? last_ref + 1 : 8;
      int length = int'(rng.range(shortest > 40 ? shortest : 40, 160));
      int cut;
      int kind = int'(rng.range(0, 9));

      // Whole messages first
      repeat (rng.range(
          0, 4
      )) begin
        message = built_message(table_, model, msg_type, int'(rng.range(shortest, 160)));
        foreach (message[i]) payload.push_back(message[i]);
      end
      message = built_message(table_, model, msg_type, length);

      // Then one cut or broken message
      case (kind)
        0, 1, 2, 3: cut = int'(rng.range(2, length - 1));
        4: cut = last_ref + 1;
        5: cut = last_ref;
        6: cut = 1;
        7: begin
          cut = length;
          message[0] = byte'(rng.range(0, 7));
        end
        8: begin
          cut = length;
          message[1] = message[1] | byte'(rng.range(1, 15) << 4);
        end
        default: begin
          cut = int'(rng.range(8, last_ref > 8 ? last_ref : 8));
          message = built_message(table_, model, msg_type, cut);
        end
      endcase
      for (int i = 0; i < cut && i < message.size(); i++) payload.push_back(message[i]);

      // Sometimes more whole messages after a broken header
      if (kind >= 7) begin
        message = built_message(table_, model, msg_type, int'(rng.range(shortest, 160)));
        foreach (message[i]) payload.push_back(message[i]);
      end
      void'(env.send_frame(payload));
    end
    env.log.info($sformatf(
                 "%0d frames sent, %0d messages truncated, %0d frames malformed",
                 frames,
                 env.reference.truncated,
                 env.reference.malformed
                 ));

    // Illegal tkeep: a partial or empty middle beat, or a last beat not contiguous from byte 0
    for (int n = 0; n < 30; n++) begin
      bytes_t payload;
      int msg_type = types[rng.range(0, 32'(types.size()-1))];
      int beats;
      int beat;
      bit [FeedKeepW-1:0] keep;
      repeat (rng.range(
          1, 5
      )) begin
        bytes_t message = built_message(table_, model, msg_type, int'(rng.range(64, 160)));
        foreach (message[i]) payload.push_back(message[i]);
      end
      beats = (payload.size() + FeedBytes - 1) / FeedBytes;
      beat  = int'(rng.range(0, 32'(beats - 1)));
      if (beat == beats - 1) begin
        keep = '0;
        if (rng.chance(50)) keep = 8'hFE;
        else if (rng.chance(50)) keep = 8'h05;
      end else begin
        keep = rng.chance(30) ? 8'h00 : FeedKeepW'(rng.range(1, 8'hFE));
      end
      void'(env.send_frame_bad_keep(payload, beat, keep));
    end
    env.log.info($sformatf(
                 "after tkeep errors: %0d messages truncated, %0d frames malformed",
                 env.reference.truncated,
                 env.reference.malformed
                 ));
    finish_traffic('{t});
  endtask

  // Frames closed bad after their decisions may have left
  task test_bad_frame();
    ud_field_table table_ = new();
    ud_model model = new();
    bytes_t messages[$];
    bytes_t payload;
    int types[$];
    int t = 7;

    budget(400000);
    // Messages shorter than 64 bytes may overflow the queue, which must be counted
    env.board.allow_overflow = 1'b1;
    bring_up();
    table_.randomize_table(rng, 100);
    setup_single(t, table_);
    model.generate_random(rng, table_, t, 0, 16, 4, 0, 31, 0, 15, 0, 511, 1'b0);
    install(model, table_);
    for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);

    // One long bad frame, whose first decisions leave long before its last beat
    env.log.info("part 1: one bad frame of 20 messages, gateway always ready");
    for (int n = 0; n < 20; n++) begin
      bytes_t message = built_message(table_, model, types[rng.range(0, 32'(types.size()-1))], 64);
      foreach (message[i]) payload.push_back(message[i]);
    end
    void'(env.send_frame(payload, 1'b1));
    env.drain();
    env.check_counters('{t});
    env.log.info($sformatf(
                 "part 1: %0d decisions, %0d of them shown after the last beat, %0d cancelled, %0d voided",
                 env.board.decisions[t],
                 env.board.bad_after_last[t],
                 env.board.cancels[t],
                 env.board.voided[t]
                 ));

    // Random bad frames under backpressure and gaps
    env.log.info("part 2: random bad frames");
    env.sink.ready_pct = 50;
    env.feed.gap_pct   = 5;
    for (int n = 0; n < 60; n++) begin
      payload.delete();
      repeat (rng.range(
          1, 12
      )) begin
        bytes_t message = built_message(
            table_, model, types[rng.range(0, 32'(types.size()-1))], int'(rng.range(40, 120))
        );
        foreach (message[i]) payload.push_back(message[i]);
      end
      void'(env.send_frame(payload, rng.chance(30)));
    end
    env.drain();
    env.log.info(
        $sformatf(
        "bad frames: %0d records cancelled, %0d voided", env.board.cancels[t], env.board.voided[t]
        ));
    env.check_counters('{t});
  endtask

  // A model that references a field absent from a subscribed type is refused at commit
  task test_commit_reject();
    ud_field_table table_ = new();
    ud_model model;
    ud_tree tree;
    bytes_t messages[$];
    int unsigned status;
    int t = 3;

    budget(200000);
    bring_up();
    for (int f = 0; f < 4; f++) begin
      table_.set_field(4, f, 2 + 4 * f, 2, 1'b0, 1'b0);
      if (f != 2) table_.set_field(5, f, 2 + 4 * f, 2, 1'b0, 1'b0);
    end
    setup_single(t, table_);
    env.host.write(RegIrqMask, 32'(1) << t);

    // Field 2 is missing from type 5
    env.log.info("part 1: commit of a model that reads an absent field");
    model = new(t, 0);
    model.type_mask = (1 << 4) | (1 << 5);
    model.nout = 2;
    tree = model.add_tree(0, 1, 0);
    tree.set_node(1, 2, 1000);
    tree.set_leaf(2, 10);
    tree.set_leaf(3, -10);
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    model.slot = env.reference.shadow_slot(t);
    env.load_model(model);
    env.commit(t, 1'b0);
    env.read_reg(env.tenant_reg(t, TenStatus), status);
    env.log.check(status[0] == 1'b0 && status[2] == 1'b0 && status[10:8] == 3'd4, $sformatf(
                  "STATUS 0x%08h after a refused commit, expected code 4, none pending", status));
    env.read_reg(RegIrqStatus, status);
    env.log.check(status[t], $sformatf(
                  "IRQ_STATUS 0x%08h lacks tenant %0d after a refused commit", status, t));
    env.log.check(env.vif.irq === 1'b1, "irq low with a refused commit unmasked");

    // No model, so no decisions
    for (int n = 0; n < 20; n++) messages.push_back(env.make_message(64, rng.chance(50) ? 4 : 5));
    env.send_messages(messages);
    env.drain();
    env.expect_reg(env.tenant_reg(t, TenSubscribed), 0, "SUBSCRIBED without a model");

    // A valid model for type 4 only is accepted
    env.log.info("part 2: commit of a valid model");
    env.host.write(RegIrqMask, 0);
    model = new(t, 0);
    model.type_mask = 1 << 4;
    model.nout = 2;
    model.fire_classes = 3;
    for (int f = 0; f < 4; f++) begin
      shortint left;
      shortint right;
      tree = model.add_tree(f, 1, f % 2);
      leaf_pair(left, right);
      tree.set_node(1, f, rng.range(0, 65535));
      tree.set_leaf(2, left);
      tree.set_leaf(3, right);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    install(model, table_);
    env.read_reg(RegIrqStatus, status);
    env.log.check(!status[t], $sformatf(
                  "IRQ_STATUS 0x%08h still set after an accepted commit", status));
    messages.delete();
    for (int n = 0; n < 40; n++) messages.push_back(env.make_message(64, rng.chance(70) ? 4 : 5));
    env.send_messages(messages);
    finish_traffic('{t});
  endtask

  // Commits accepted while a long message is in flight, alternating between two models
  task test_commit_race();
    ud_field_table table_ = new();
    ud_model models[2];
    int types[$];
    int t = 2;
    int unsigned status;

    budget(400000);
    bring_up();
    table_.randomize_table(rng, 100);
    setup_single(t, table_);

    // Two models in disjoint halves of the partition
    for (int m = 0; m < 2; m++) begin
      models[m] = new();
      models[m].generate_random(rng, table_, t, m, 16, 5, 16 * m, 16 * m + 15, 8 * m, 8 * m + 7,
                                256 * m, 256 * m + 255, 1'b0);
      for (int y = 0; y < NumTypes; y++) if (models[m].type_mask[y]) types.push_back(y);
    end
    install(models[0], table_);
    env.sink.ready_pct = 80;

    // Start traffic, so that slot 1 is no longer the active slot when it is written
    begin
      bytes_t messages[$];
      for (int n = 0; n < 8; n++)
      messages.push_back(
          built_message(
          table_, models[0], types[rng.range(0, 32'(types.size()-1))], int'(rng.range(64, 100))));
      env.send_messages(messages);
      env.drain();
    end
    models[1].slot = env.reference.shadow_slot(t);
    env.load_model(models[1]);

    for (int round = 0; round < 12; round++) begin
      bytes_t payload;
      bytes_t message;
      int long_first;
      int long_last;
      int commit_beat;
      ud_tb_frame frame;

      // Short messages, one long message, short messages
      repeat (rng.range(
          1, 4
      )) begin
        message = built_message(table_, models[0], types[rng.range(0, 32'(types.size()-1))],
                                int'(rng.range(64, 100)));
        foreach (message[i]) payload.push_back(message[i]);
      end
      long_first = payload.size();
      message = built_message(table_, models[1], types[rng.range(0, 32'(types.size()-1))],
                              int'(rng.range(220, 255)));
      foreach (message[i]) payload.push_back(message[i]);
      long_last = payload.size() - 1;
      repeat (rng.range(
          2, 6
      )) begin
        message = built_message(
            table_,
            models[round%2],
            types[rng.range(
                0, 32'(types.size()-1)
            )],
            int'(rng.range(
                64, 100))
        );
        foreach (message[i]) payload.push_back(message[i]);
      end

      // Commit in the middle of the long message
      commit_beat = (long_first + long_last) / 2 / FeedBytes;
      env.reference.commit_at(t, commit_beat);
      frame = env.send_frame(payload);
      while (frame.beat_cycle.size() < commit_beat - 6) @(posedge env.vif.clk);
      env.host.write(env.tenant_reg(t, TenCommit), 1);
      env.log.check(
          frame.beat_cycle.size() > (long_first + 2) / FeedBytes &&
                        frame.beat_cycle.size() < long_last / FeedBytes,
          $sformatf("commit of round %0d not accepted within the long message", round));
      env.drain();
      env.read_reg(env.tenant_reg(t, TenStatus), status);
      env.log.check(status[10:8] == 0 && status[2] == 0 && status[1] == (round % 2 == 0), $sformatf(
                    "STATUS 0x%08h after the commit of round %0d", status, round));
    end
    env.log.info($sformatf("%0d commits raced a long message", 12));
    env.check_counters('{t});
  endtask

  // 2,016 nodes in 64 rows, eight per bank, against back-to-back 64-byte messages
  task test_throughput();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int features[$];
    int t = 1;

    budget(200000);
    bring_up();
    for (int f = 0; f < 8; f++) begin
      table_.set_field(11, f, 2 + 7 * f + int'(rng.range(0, 2)), int'(rng.range(1, 4)), rng.chance(
                       50), rng.chance(50));
      features.push_back(f);
    end
    setup_single(t, table_);

    model = new(t, 0);
    model.type_mask = 1 << 11;
    model.nout = 8;
    model.fire_classes = 8'hFF;
    for (int c = 0; c < 8; c++) model.base[c] = rng.irange(-1000, 1000);
    for (int id = 0; id < 32; id++) begin
      ud_tree tree = model.add_tree(id, 6, id % 8);
      full_tree(model, table_, tree, features);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    for (int b = 0; b < NumBanks; b++)
      env.log.check(model.row_count[b] == 8, $sformatf(
                    "bank %0d holds %0d rows, expected 8", b, model.row_count[b]));
    install(model, table_);

    for (int n = 0; n < 600; n++) messages.push_back(built_message(table_, model, 11, 64));
    env.log.info($sformatf("sending %0d messages of 64 bytes back to back", messages.size()));
    env.send_messages(messages);
    finish_traffic('{t});
    env.board.report_latency(1'b0);
  endtask

  `include "ud_tb_tests_sharing.svh"
  `include "ud_tb_tests_fairness.svh"
  `include "ud_tb_tests_control.svh"
  `include "ud_tb_tests_errors.svh"
  `include "ud_tb_tests_closure.svh"
  `include "ud_tb_tests_review.svh"
  `include "ud_tb_tests_release.svh"
  `include "ud_tb_tests_order.svh"
  `include "ud_tb_tests_bound.svh"
  `include "ud_tb_tests_reset.svh"
  `include "ud_tb_tests_faults.svh"
  `include "ud_tb_tests_admission.svh"
  `include "ud_tb_tests_oversized.svh"
  `include "ud_tb_tests_wheel.svh"
  `include "ud_tb_tests_urgency.svh"
  `include "ud_tb_tests_burst.svh"
  `include "ud_tb_tests_leafpair.svh"
endclass
