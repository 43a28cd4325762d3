  // Error and early-decision tests, included in the test class

  // Common steps for frame errors

  // A decision of a bad frame may still be first presented up to two cycles after its tlast
  // beat, and it is then cancelled like any other sent decision.
  localparam int CloseGrace = 2;

  // Latest first presentation of a bad frame's decision, in cycles after its tlast beat
  longint close_latest = -1000;

  // Walk the records a tenant received and check them against the close of their frames. A
  // decision of a bad frame must not be presented after the close grace, a held decision not
  // before the tlast beat, and no decision may pass cancels still owed for an earlier frame.
  function void check_close_rules(int tenant, output int late_cancels, output int held_seen);
    int owed[$];
    int problems = 0;
    late_cancels = 0;
    held_seen = 0;
    foreach (env.board.history[tenant][i]) begin
      ud_tb_rec got = env.board.history[tenant][i];
      ud_tb_frame frame;
      bit closed;
      if (got.frame_id < 0 || got.expected == null || !env.feed.frames.exists(got.frame_id))
        continue;
      frame  = env.feed.frames[got.frame_id];
      closed = frame.sent && got.first_cycle > frame.beat_cycle[$];

      // Count cancels after the next close
      if (got.tuser[3]) begin
        if (owed.size() != 0) void'(owed.pop_front());
        if (env.feed.frames.exists(
                got.frame_id + 1
            ) && env.feed.frames[got.frame_id+1].sent &&
                got.first_cycle > env.feed.frames[got.frame_id+1].beat_cycle[$])
          late_cancels++;
        continue;
      end

      if (got.expected.frame_bad && frame.sent) begin
        longint after = longint'(got.first_cycle) - longint'(frame.beat_cycle[$]);
        if (after > close_latest) close_latest = after;
      end
      if (got.expected.frame_bad && closed &&
          got.first_cycle > frame.beat_cycle[$] + CloseGrace) begin
        problems++;
        if (problems <= 4)
          env.log.error($sformatf(
                        "decision of a bad frame presented %0d cycles after its tlast beat: %s",
                        got.first_cycle - frame.beat_cycle[$],
                        got.image()
                        ));
      end
      if (got.expected.held) begin
        if (closed) held_seen++;
        else begin
          problems++;
          if (problems <= 4)
            env.log.error($sformatf(
                          "decision of message %0d of frame %0d presented before its frame closed: %s",
                          got.expected.msg_in_frame,
                          got.frame_id,
                          got.image()
                          ));
        end
      end
      foreach (owed[k]) begin
        if (owed[k] != got.frame_id) begin
          problems++;
          if (problems <= 4)
            env.log.error($sformatf(
                          "decision of frame %0d presented ahead of cancels owed for frame %0d: %s",
                          got.frame_id,
                          owed[k],
                          got.image()
                          ));
          break;
        end
      end
      if (got.expected.frame_bad) owed.push_back(got.frame_id);
    end
    env.log.check(problems == 0, $sformatf(
                  "tenant %0d: %0d records break the close rules", tenant, problems));
  endfunction

  // Check close rules of several tenants
  function int close_rules(int tenants[$]);
    int late_total = 0;
    foreach (tenants[i]) begin
      int late;
      int held;
      check_close_rules(tenants[i], late, held);
      env.log.info($sformatf(
                   "tenant %0d: %0d decisions, %0d cancels, %0d voided, %0d held decisions after their close, %0d cancels after the next close",
                   tenants[i],
                   env.board.decisions[tenants[i]],
                   env.board.cancels[tenants[i]],
                   env.board.voided[tenants[i]],
                   held,
                   late
                   ));
      late_total += late;
    end
    if (close_latest > -1000)
      env.log.info($sformatf(
                   "latest decision of a bad frame first presented at tlast + %0d (allowed: tlast + %0d)",
                   close_latest,
                   CloseGrace
                   ));
    return late_total;
  endfunction

  // Check void drops where no bad-frame message lacked a field
  task expect_void_drops(int tenants[$]);
    foreach (tenants[i]) begin
      int t = tenants[i];
      if (env.reference.void_truncated[t] != 0) continue;
      env.expect_reg(env.tenant_reg(t, TenDropVoid), 32'(env.board.voided[t]), $sformatf(
                     "DROP_VOID[%0d]", t));
    end
  endtask

  // Counters of a tenant whose overflow drops may fall in bad frames, where the two causes
  // cannot be told apart from outside
  task expect_drop_sum(int t);
    int unsigned overflow;
    int unsigned truncated;
    int unsigned voided;
    env.wait_retired('{t});
    env.expect_reg(env.tenant_reg(t, TenDecisions), 32'(env.board.decisions[t]), $sformatf(
                   "DECISIONS[%0d]", t));
    env.expect_reg(env.tenant_reg(t, TenCancels), 32'(env.board.cancels[t]), $sformatf(
                   "CANCELS[%0d]", t));
    env.read_reg(env.tenant_reg(t, TenDropOverflow), overflow);
    env.read_reg(env.tenant_reg(t, TenDropTruncated), truncated);
    env.read_reg(env.tenant_reg(t, TenDropVoid), voided);
    env.log.check_equal(overflow + truncated + voided,
                        env.board.dropped[t] + env.board.voided[t] + env.reference.drop_truncated[t] +
            env.reference.void_truncated[t],
                        $sformatf("DROP_OVERFLOW + DROP_TRUNCATED + DROP_VOID of tenant %0d", t));
  endtask

  // Key whose leading bytes equal those of the threshold above bit shift
  function bit [31:0] key_tied(bit [31:0] threshold, int shift);
    bit [31:0] trail = (shift >= 32) ? '1 : (32'd1 << shift) - 1;
    case (rng.range(
        0, 3
    ))
      0: return threshold;
      1: return threshold - 1;
      2: return threshold + 1;
      default: return (threshold & ~trail) | (rng.next() & trail);
    endcase
  endfunction

  // Key whose leading bytes above bit shift differ from the threshold's by one
  function bit [31:0] key_settled(bit [31:0] threshold, int shift, bit above);
    bit [31:0] step = 32'd1 << shift;
    return above ? threshold + step : threshold - step;
  endfunction

  // Split big-endian fields whose leading bytes tie the threshold's
  task test_prefix_tie();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t payload;
    bit [31:0] threshold[6];
    int features[$];
    int offsets[6] = '{2, 5, 9, 14, 17, 21};
    int ties[2][5][4];
    int settled = 0;
    int t = 6;
    int msg_type = 2;
    int max_payload;
    int missing = 0;

    budget(8000);
    bring_up();
    for (int i = 0; i < 6; i++) begin
      table_.set_field(msg_type, i, offsets[i], 2 + i % 3, i >= 3, 1'b1);
      features.push_back(i);
    end
    setup_single(t, table_);
    foreach (ties[s, w, k]) ties[s][w][k] = 0;

    // Thresholds away from the ends of the low byte, so a step of one keeps the prefix
    model = blank_model(t, msg_type, 3);
    for (int i = 0; i < 6; i++) begin
      ud_tree  tree = model.add_tree(i, 1, i % 3);
      shortint left;
      shortint right;
      threshold[i] = rng.range(
          ud_key_lo(
              table_.width(msg_type, i), table_.is_signed(msg_type, i)
          ),
          ud_key_hi(
              table_.width(msg_type, i), table_.is_signed(msg_type, i))
      );
      threshold[i][7:0] = 8'(rng.range(1, 254));
      leaf_pair(left, right);
      tree.set_node(1, i, threshold[i]);
      tree.set_leaf(2, left);
      tree.set_leaf(3, right);
    end

    // Two depth-3 trees whose nodes share those prefixes, so a tie steers the path
    for (int k = 0; k < 2; k++) begin
      ud_tree tree = model.add_tree(8 + k, 3, k);
      full_tree(model, table_, tree, features);
      for (int pos = 1; pos < 8; pos++)
      tree.threshold[pos] = {threshold[tree.feature[pos]][31:8], 8'(rng.range(1, 254))};
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    install(model, table_);
    env.sink.ready_pct = 85;

    // Build messages at every alignment, mostly tied
    max_payload = int'(rng.range(200, 600));
    for (int n = 0; n < 360; n++) begin
      int length = int'(rng.range(25, 40));
      int first;
      bytes_t message = env.make_message(length, msg_type);
      if (payload.size() + length > max_payload) begin
        void'(env.send_frame(payload));
        payload.delete();
        max_payload = int'(rng.range(200, 600));
      end
      first = payload.size();
      for (int i = 0; i < 6; i++) begin
        int width = table_.width(msg_type, i);
        int head = first + offsets[i];
        int tail = head + width - 1;
        int shift = (head / 8 != tail / 8) ? 8 * (width - (8 - head % 8)) : 8;
        bit [31:0] key;
        case (rng.range(
            0, 9
        ))
          7, 8: key = key_settled(threshold[i], shift, rng.chance(50));
          9: key = rng.range(ud_key_lo(width, i >= 3), ud_key_hi(width, i >= 3));
          default: key = key_tied(threshold[i], shift);
        endcase
        if (key < ud_key_lo(width, i >= 3) || key > ud_key_hi(width, i >= 3)) key = threshold[i];
        table_.place_key(message, msg_type, i, key);

        // Count split fields by known bytes
        key = table_.read_key(message, msg_type, i);
        if (head / 8 != tail / 8) begin
          if ((key >> shift) == (threshold[i] >> shift)) ties[i>=3][width][8-head%8]++;
          else settled++;
        end
      end
      foreach (message[j]) payload.push_back(message[j]);
    end
    if (payload.size() != 0) void'(env.send_frame(payload));
    finish_traffic('{t});

    // Report ties by width and known bytes
    for (int s = 0; s < 2; s++)
      for (int width = 2; width <= 4; width++)
        for (int known = 1; known < width; known++) begin
          env.log.info($sformatf(
                       "%s width %0d, %0d leading bytes known: %0d ties",
                       s ? "signed" : "unsigned",
                       width,
                       known,
                       ties[s][width][known]
                       ));
          if (ties[s][width][known] < 3) missing++;
        end
    env.log.info($sformatf("%0d split fields settled by their leading bytes", settled));
    env.log.check(missing == 0, $sformatf(
                  "testbench: %0d splits with fewer than three ties", missing));
  endtask

  // Decision cycle of a split field whose leading bytes settle every compare against the same
  // traffic with the leading bytes tied
  task test_prefix_early();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t base[$];
    bit [15:0] tails[$];
    bit above[$];
    int early[$];
    longint latency[2][$];
    longint unsigned settled_byte[2][$];
    longint worst[2];
    longint gain_min;
    longint gain_max;
    longint spacing[$];
    longint target_min;
    int beat_gap = 2;
    int short_count = 0;
    bit [15:0] prefix;
    int t = 3;
    int msg_type = 1;
    int late = 8;
    int late_byte = 57;
    int count = 48;

    budget(16000);
    bring_up();
    for (int f = 0; f < 6; f++) begin
      table_.set_field(msg_type, f, 2 + 7 * f, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50
                       ));
      early.push_back(f);
    end
    table_.set_field(msg_type, late, 54, 4, 1'b0, 1'b1);
    setup_single(t, table_);

    // Build one row per bank, two late nodes under one prefix
    prefix = 16'(rng.range(16'h0100, 16'hFEFF));
    model  = blank_model(t, msg_type, 4);
    for (int bank = 0; bank < NumBanks; bank++) begin
      ud_tree tree = model.add_tree(bank, 3, bank % 4);
      full_tree(model, table_, tree, early);
      tree.set_node(1, late, {prefix, 16'(rng.next())});
      tree.set_node(3, late, {prefix, 16'(rng.next())});
      tree = model.add_tree(8 + bank, 4, (bank + 1) % 4);
      full_tree(model, table_, tree, early);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(model.row_count[bank] == 1, $sformatf(
                    "testbench: bank %0d holds %0d rows, expected 1", bank, model.row_count[bank]));
    install(model, table_);
    env.sink.ready_pct = 100;
    for (int n = 0; n < count; n++) begin
      base.push_back(built_message(table_, model, msg_type, 64));
      tails.push_back(16'(rng.next()));
      above.push_back(rng.chance(50));
    end

    // Send tied, then settled, one message a frame. Two idle cycles go before the last beat,
    // because at line rate a prefix pass that reads its operands two cycles after its grant
    // finds the last bytes landed, tie or not, and the passes would not differ.
    for (int pass = 0; pass < 2; pass++) begin
      env.log.info($sformatf(
                   "pass %0d: %0d messages, leading bytes of the late field %s",
                   pass,
                   count,
                   pass ? "settled" : "tied"
                   ));
      env.board.history[t].delete();
      for (int n = 0; n < count; n++) begin
        ud_tb_frame frame;
        bytes_t message = base[n];
        bit [15:0] lead = pass == 0 ? prefix : above[n] ? prefix + 1 : prefix - 1;
        table_.place_key(message, msg_type, late, {lead, tails[n]});
        frame = env.send_frame(message);
        frame.gap_before[late_byte/FeedBytes] = beat_gap;
        env.feed.wait_idle();
        if (pass == 1)
          spacing.push_back(
              longint'(frame.beat_cycle[late_byte/FeedBytes]) -
                            longint'(frame.beat_cycle[late_byte/FeedBytes-1]));
        repeat (40) @(posedge env.vif.clk);
      end
      env.drain();
      foreach (env.board.history[t][i]) begin
        ud_tb_rec got = env.board.history[t][i];
        latency[pass].push_back(got.latency);
        settled_byte[pass].push_back(got.expected == null ? 0 : got.expected.frame_byte_settled);
      end
    end

    // Compare the passes per message
    env.log.check(latency[0].size() == count && latency[1].size() == count, $sformatf(
                  "%0d and %0d records in the two passes, expected %0d each",
                  latency[0].size(),
                  latency[1].size(),
                  count
                  ));
    target_min = 1000;
    gain_min = 1000;
    gain_max = -1000;
    worst = '{0, 0};
    for (int n = 0; n < count && n < latency[0].size() && n < latency[1].size(); n++) begin
      longint gain = latency[0][n] - latency[1][n];
      env.log.check(settled_byte[0][n] == late_byte && settled_byte[1][n] == late_byte - 2,
                    $sformatf(
                    "testbench: message %0d settles at bytes %0d and %0d in the model",
                    n,
                    settled_byte[0][n],
                    settled_byte[1][n]
                    ));
      if (gain < spacing[n]) short_count++;
      if (spacing[n] < target_min) target_min = spacing[n];
      if (gain < gain_min) gain_min = gain;
      if (gain > gain_max) gain_max = gain;
      for (int pass = 0; pass < 2; pass++)
      if (latency[pass][n] > worst[pass]) worst[pass] = latency[pass][n];
    end
    env.log.info($sformatf(
                 "prefix early decision: cycles gained per message min %0d max %0d (target: one beat early, %0d cycles)",
                 gain_min,
                 gain_max,
                 target_min
                 ));
    env.log.info($sformatf(
                 "worst latency from the last referenced beat: %0d tied, %0d settled (target %0d)",
                 worst[0],
                 worst[1],
                 LatencyTarget
                 ));
    env.log.check(short_count == 0, $sformatf(
                  "%0d of %0d messages with settled leading bytes decided less than a beat early",
                  short_count,
                  count
                  ));
    env.check_counters('{t});
  endtask

  // Messages cut by tlast in mid-field and mid-header, short messages, malformed frames, with
  // two tenants whose fields land at different points
  task test_truncated_paths();
    ud_field_table table_ = new();
    ud_model models[2];
    int tenants[2] = '{1, 6};
    int slots[2][$];
    int early[$] = '{0, 1, 2};
    int wide[$] = '{0, 3, 4};
    int msg_type = 5;
    int late_head = 30;
    int kinds = 6;
    int cases[6];
    int hazards = 0;
    int header_splits = 0;
    bit [23:0] prefix;

    budget(12000);
    bring_up();
    table_.set_field(msg_type, 0, 2, 2, 1'b0, 1'b0);
    table_.set_field(msg_type, 1, 4, 1, 1'b1, 1'b0);
    table_.set_field(msg_type, 2, 6, 4, 1'b0, 1'b1);
    table_.set_field(msg_type, 3, late_head, 4, 1'b0, 1'b1);
    table_.set_field(msg_type, 4, 40, 2, 1'b1, 1'b1);
    env.write_field_table(table_);
    for (int i = 0; i < 2; i++) begin
      for (int s = i; s < 32; s += 2) slots[i].push_back(s);
      setup_partition(tenants[i], 16 * i, 16 * i + 15, 8 * i, 8 * i + 7, 256 * i, 256 * i + 255);
      own_wheel_slots(tenants[i], slots[i]);
      env.enable_tenant(tenants[i], 1'b1);
    end

    // Tenant 1 reads the first ten bytes, tenant 6 also the late fields, whose nodes share a
    // 24-bit prefix so a different leading byte settles them all
    prefix = 24'(rng.range(24'h10_0000, 24'hEF_FFFF));
    for (int i = 0; i < 2; i++) begin
      models[i] = blank_model(tenants[i], msg_type, 3);
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = models[i].add_tree(8 * (8 * i) + bank, 3, bank % 3);
        if (i == 0) full_tree(models[i], table_, tree, early);
        else full_tree(models[i], table_, tree, wide);
        if (i == 1)
          for (int pos = 1; pos < 8; pos++)
          if (tree.feature[pos] == 3) tree.threshold[pos] = {prefix, 8'(rng.next())};
        if (i == 1) tree.set_node(1, 3, {prefix, 8'(rng.next())});
      end
      void'(models[i].layout(table_, 16 * i, 16 * i + 15, 256 * i, 256 * i + 255, rng));
      install(models[i], table_);
    end
    env.sink.ready_pct = 85;
    env.feed.gap_pct   = 2;
    foreach (cases[k]) cases[k] = 0;

    for (int n = 0; n < 72; n++) begin
      bytes_t payload;
      bytes_t message;
      int kind = n % kinds;
      int lead = int'(rng.range(0, 2));

      // Lead with whole messages of varying length
      for (int m = 0; m < lead; m++) begin
        message = built_message(table_, models[1], msg_type, int'(rng.range(42, 90)));
        foreach (message[i]) payload.push_back(message[i]);
      end
      cases[kind]++;
      case (kind)
        // Cut inside the late field after a settled prefix
        0, 1: begin
          int first;
          int keep;
          if (kind == 1) begin
            // Align the field to leave one or two bytes in the first beat, then cut in the next
            int known = int'(rng.range(1, 2));
            int pad = (8 - known - ((payload.size() + late_head) % 8) + 8) % 8 + 8 * int'(rng.range(
                1, 2
            ));
            message = built_message(table_, models[1], msg_type, pad);
            foreach (message[i]) payload.push_back(message[i]);
            keep = int'(rng.range(known + 1, 3));
            hazards++;
          end else begin
            keep = int'(rng.range(1, 3));
          end
          first   = payload.size();
          message = built_message(table_, models[1], msg_type, 64);
          table_.place_key(message, msg_type, 3, {prefix[23:16] ^ 8'h80, 24'(rng.next())});
          for (int i = 0; i < late_head + keep; i++) payload.push_back(message[i]);
          if (kind == 1 && (first + late_head) / 8 == (first + late_head + 3) / 8)
            env.log.error("testbench: late field not split across beats");
        end

        // Cut a header after its length byte
        2: begin
          if (rng.chance(60)) begin
            int pad = (7 - payload.size() % 8 + 8) % 8;
            if (pad > 0) begin
              message = built_message(table_, models[1], msg_type, pad + 8);
              foreach (message[i]) payload.push_back(message[i]);
            end
            header_splits++;
          end
          payload.push_back(8'(rng.range(8, 200)));
        end

        // Send a short legal message, then whole ones
        3: begin
          message = built_message(table_, models[1], msg_type, int'(rng.range(8, 41)));
          foreach (message[i]) payload.push_back(message[i]);
          repeat (rng.range(
              1, 3
          )) begin
            message = built_message(table_, models[1], msg_type, int'(rng.range(42, 90)));
            foreach (message[i]) payload.push_back(message[i]);
          end
        end

        // Break a header in mid-frame
        4: begin
          message = built_message(table_, models[1], msg_type, 64);
          if (rng.chance(50)) message[0] = 8'(rng.range(0, 7));
          else message[1] = message[1] | 8'(rng.range(1, 15) << 4);
          foreach (message[i]) payload.push_back(message[i]);
        end

        // Break tkeep on a middle beat
        default: begin
          repeat (3) begin
            message = built_message(table_, models[1], msg_type, int'(rng.range(42, 90)));
            foreach (message[i]) payload.push_back(message[i]);
          end
        end
      endcase

      // Send the case, then good traffic
      if (kind == 5)
        void'(env.send_frame_bad_keep(
            payload,
            int'(rng.range(
                1, 32'((payload.size() + 7) / 8 - 2)
            )),
            rng.chance(
                30
            ) ? 8'h00 : 8'(rng.range(
                1, 8'hFE))
        ));
      else void'(env.send_frame(payload));
      payload.delete();
      repeat (rng.range(
          1, 2
      )) begin
        message = built_message(table_, models[1], msg_type, int'(rng.range(42, 90)));
        foreach (message[i]) payload.push_back(message[i]);
      end
      void'(env.send_frame(payload));
      if (n % 24 == 23) env.log.info($sformatf("%0d cases sent", n + 1));
    end
    finish_traffic('{tenants[0], tenants[1]});
    env.log.info($sformatf(
                 "cases: %0d mid-field cuts, %0d of them after a settled prefix, %0d header cuts (%0d in byte 7), %0d short messages, %0d malformed headers, %0d tkeep errors",
                 cases[0] + cases[1],
                 hazards,
                 cases[2],
                 header_splits,
                 cases[3],
                 cases[4],
                 cases[5]
                 ));
    env.log.info($sformatf(
                 "reference: %0d messages, %0d truncated, %0d malformed frames; drops for absent fields: tenant %0d %0d, tenant %0d %0d",
                 env.reference.messages,
                 env.reference.truncated,
                 env.reference.malformed,
                 tenants[0],
                 env.reference.drop_truncated[tenants[0]],
                 tenants[1],
                 env.reference.drop_truncated[tenants[1]]
                 ));
    env.log.check(env.reference.drop_truncated[tenants[1]] >= cases[0] + cases[1] + cases[3],
                  "testbench: fewer absent-field drops than cut and short messages");
  endtask

  // One frame of the sweep: two 40-byte messages, then a filler beat after a gap
  function ud_tb_frame sweep_frame(ud_field_table table_, ud_model hint, int msg_type, int offset,
                                   bit bad);
    bytes_t payload;
    bytes_t message;
    ud_tb_frame frame;
    repeat (2) begin
      message = built_message(table_, hint, msg_type, 40);
      foreach (message[i]) payload.push_back(message[i]);
    end
    if (offset > 0) begin
      message = env.make_message(8, 15);
      foreach (message[i]) payload.push_back(message[i]);
    end
    frame = env.send_frame(payload, bad);
    if (offset > 1) frame.gap_before[frame.beats()-1] = offset - 1;
    return frame;
  endfunction

  // Bad closes swept over every cycle from the last beat of a message to past its record
  task test_dr6_close_sweep();
    ud_field_table table_ = new();
    ud_model models[2];
    int tenants[2] = '{3, 0};
    int features[$];
    int msg_type = 6;
    int max_offset = 40;
    int first_sent[3][2];
    int last_void[3][2];

    budget(40000);
    bring_up();
    for (int f = 0; f < 5; f++) begin
      add_random_field(table_, msg_type, f, 2 + 6 * f);
      features.push_back(f);
    end
    table_.set_field(msg_type, 5, 36, 4, 1'b0, 1'b1);
    features.push_back(5);
    env.write_field_table(table_);

    // Tenant 3 has one row per bank, tenant 0 two. Every root reads the field that ends on the
    // last byte of the message, so a record is due a fixed time after the last beat.
    for (int i = 0; i < 2; i++) begin
      int slots[$];
      for (int s = i; s < 32; s += 2) slots.push_back(s);
      setup_partition(tenants[i], 16 * i, 16 * i + 15, 8 * i, 8 * i + 7, 256 * i, 256 * i + 255);
      own_wheel_slots(tenants[i], slots);
      env.enable_tenant(tenants[i], 1'b1);
      models[i] = blank_model(tenants[i], msg_type, 4);
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = models[i].add_tree(8 * (8 * i) + bank, i == 0 ? 4 : 5, bank % 4);
        full_tree(models[i], table_, tree, features);
        tree.set_node(1, 5, models[i].random_threshold(rng, table_, 5, 1'b0));
        if (i == 1) begin
          tree = models[i].add_tree(8 * (8 * i + 1) + bank, 4, (bank + 1) % 4);
          full_tree(models[i], table_, tree, features);
        end
      end
      void'(models[i].layout(table_, 16 * i, 16 * i + 15, 256 * i, 256 * i + 255, rng));
      install(models[i], table_);
    end

    // Sweep with the gateway ready, backpressured, then stalled across the close
    for (int sweep = 0; sweep < 3; sweep++) begin
      env.sink.ready_pct = sweep == 1 ? 50 : 100;
      foreach (tenants[i]) begin
        first_sent[sweep][i] = -1;
        last_void[sweep][i]  = -1;
      end
      env.log.info($sformatf(
                   "sweep %0d: gateway %s, tlast 0 to %0d cycles after the last message beat",
                   sweep,
                   sweep == 0 ? "always ready" : sweep == 1 ? "50% ready" :
                       "stalled from the last message beat to 30 cycles after tlast",
                   max_offset
                   ));
      for (int offset = 0; offset <= max_offset; offset++) begin
        longint unsigned cancels[2];
        longint unsigned voided[2];
        int unsigned bad_records[2];
        bytes_t good[$];
        ud_tb_frame bad_frame;
        int after_close[$];
        string line = $sformatf("offset %0d:", offset);
        foreach (tenants[i]) begin
          cancels[i] = env.board.cancels[tenants[i]];
          voided[i] = env.board.voided[tenants[i]];
          bad_records[i] = env.reference.void_records[tenants[i]];
        end
        bad_frame = sweep_frame(table_, models[1], msg_type, offset, 1'b1);

        // Stall the gateway so records wait in the output register and queue at the close
        if (sweep == 2)
          fork
            begin
              while (bad_frame.beat_cycle.size() < 10) @(posedge env.vif.clk);
              env.sink.ready_pct = 0;
              while (!bad_frame.sent) @(posedge env.vif.clk);
              repeat (30) @(posedge env.vif.clk);
              env.sink.ready_pct = 100;
            end
          join_none
        good.push_back(built_message(table_, models[1], msg_type, 40));
        env.send_messages(good);
        env.drain();

        // Note decisions presented after tlast
        foreach (tenants[i])
        foreach (env.board.history[tenants[i]][j]) begin
          ud_tb_rec got = env.board.history[tenants[i]][j];
          if (got.frame_id == bad_frame.id && !got.tuser[3] &&
              got.first_cycle > bad_frame.beat_cycle[$])
            after_close.push_back(int'(got.first_cycle - bad_frame.beat_cycle[$]));
        end
        foreach (after_close[k])
        line = {line, $sformatf(" [decision at tlast + %0d]", after_close[k])};

        // Check every bad record was cancelled or voided
        foreach (tenants[i]) begin
          int t = tenants[i];
          int sent = int'(env.board.cancels[t] - cancels[i]);
          int void_count = int'(env.board.voided[t] - voided[i]);
          int expected = int'(env.reference.void_records[t] - bad_records[i]);
          line = {line, $sformatf(" tenant %0d sent %0d voided %0d", t, sent, void_count)};
          env.log.check(sent + void_count == expected && expected == 2, $sformatf(
                        "offset %0d tenant %0d: %0d cancelled and %0d voided of %0d records",
                        offset,
                        t,
                        sent,
                        void_count,
                        expected
                        ));
          if (sent > 0 && first_sent[sweep][i] < 0) first_sent[sweep][i] = offset;
          if (void_count > 0) last_void[sweep][i] = offset;
          if (sweep == 0 && offset == 0)
            env.log.check(void_count >= 1, $sformatf(
                          "tenant %0d: record of a message ending on the bad tlast beat was sent", t
                          ));
          if (sweep == 0 && offset == max_offset)
            env.log.check(
                sent == 2, $sformatf(
                "tenant %0d: %0d of 2 records sent %0d cycles after the last beat", t, sent, offset
                ));
        end
        env.log.info(line);
      end
      foreach (tenants[i])
      env.log.info($sformatf(
                   "sweep %0d tenant %0d: first record sent before the close at %s, last void at %s",
                   sweep,
                   tenants[i],
                   first_sent[sweep][i] < 0 ? "no offset" : $sformatf(
                       "offset %0d", first_sent[sweep][i]
                   ),
                   last_void[sweep][i] < 0 ? "no offset" : $sformatf(
                       "offset %0d", last_void[sweep][i]
                   )
                   ));
    end
    void'(close_rules('{tenants[0], tenants[1]}));
    env.check_counters('{tenants[0], tenants[1]});
    expect_void_drops('{tenants[0], tenants[1]});
  endtask

  // Random messages of a tenant's subscribed types
  function bytes_t typed_payload(ud_field_table table_, ud_model models[$], int count, int lo,
                                 int hi);
    bytes_t payload;
    for (int n = 0; n < count; n++) begin
      ud_model model = models[rng.range(0, 32'(models.size()-1))];
      int types[$];
      bytes_t message;
      for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);
      message = built_message(table_, model, types[rng.range(0, 32'(types.size()-1))],
                              int'(rng.range(lo, hi)));
      foreach (message[i]) payload.push_back(message[i]);
    end
    return payload;
  endfunction

  // Random models for tenants in equal partitions, wheel slots interleaved
  task setup_shared(ud_field_table table_, int tenants[$], int ntrees, int depth, int weights[$],
                    ref ud_model models[$]);
    env.write_field_table(table_);
    foreach (tenants[i]) begin
      int t = tenants[i];
      int rows = 32 / tenants.size();
      int tree_slots = 16 / tenants.size();
      int words = 512 / tenants.size();
      int slots[$];
      ud_model model = new();
      for (int s = i; s < 32; s += tenants.size()) slots.push_back(s);
      env.setup_tenant(t, rows * i, rows * i + rows - 1, tree_slots * i,
                       tree_slots * i + tree_slots - 1, words * i, words * i + words - 1, 0, -1,
                       weights[i]);
      own_wheel_slots(t, slots);
      env.enable_tenant(t, 1'b1);
      model.generate_random(rng, table_, t, 0, ntrees, depth, rows * i, rows * i + rows - 1,
                            tree_slots * i, tree_slots * i + tree_slots - 1, words * i,
                            words * i + words - 1, 1'b0);
      install(model, table_);
      models.push_back(model);
    end
  endtask

  // Runs of bad frames back to back while the cancels of the previous ones still drain
  task test_bad_back_to_back();
    ud_field_table table_ = new();
    ud_model models[$];
    int tenants[$] = '{2, 5};
    int late;
    int bad_frames = 0;

    budget(16000);
    bring_up();
    table_.randomize_table(rng, 100);
    setup_shared(table_, tenants, 10, 4, '{8, 8}, models);
    env.sink.ready_pct = 30;
    env.feed.gap_pct   = 8;

    // A long bad frame whose decisions go out before its close, then short bad frames that
    // close while its cancels still drain
    for (int round = 0; round < 14; round++) begin
      int runs = int'(rng.range(1, 3));
      void'(env.send_frame(typed_payload(table_, models, int'(rng.range(10, 18)), 48, 96), 1'b1));
      bad_frames++;
      for (int f = 0; f < runs; f++) begin
        void'(env.send_frame(typed_payload(table_, models, int'(rng.range(1, 2)), 24, 48), 1'b1));
        bad_frames++;
      end
      repeat (rng.range(
          1, 2
      ))
      void'(env.send_frame(typed_payload(table_, models, int'(rng.range(2, 8)), 48, 96)));
      if (round % 4 == 3) begin
        env.feed.wait_idle();
        env.log.info($sformatf("%0d rounds sent, %0d bad frames", round + 1, bad_frames));
      end
    end
    env.drain();
    late = close_rules(tenants);
    env.log.info($sformatf(
                 "%0d bad frames in runs of two to four, %0d cancels still going out after the next frame closed",
                 bad_frames,
                 late
                 ));
    env.log.check(late > 0, "testbench: no cancel was still draining when the next frame closed");
    env.check_counters(tenants);
    expect_void_drops(tenants);
  endtask

  // Cancels one per sent decision, in order, for four tenants under backpressure
  task test_cancels_tenants();
    ud_field_table table_ = new();
    ud_model models[$];
    int tenants[$] = '{0, 2, 5, 7};
    int bad_frames = 0;

    budget(24000);
    bring_up();
    table_.randomize_table(rng, 100);
    setup_shared(table_, tenants, 8, 4, '{2, 4, 8, 16}, models);
    env.sink.ready_pct = 45;
    env.feed.gap_pct   = 6;

    for (int n = 0; n < 90; n++) begin
      bit bad = rng.chance(35);
      void'(env.send_frame(typed_payload(table_, models, int'(rng.range(1, 10)), 40, 120), bad));
      if (bad) bad_frames++;
      if (n % 30 == 29) begin
        env.feed.wait_idle();
        env.log.info($sformatf("%0d frames sent, %0d bad", n + 1, bad_frames));
      end
    end
    env.drain();
    void'(close_rules(tenants));
    foreach (tenants[i])
      env.log.check(env.board.cancels[tenants[i]] > 0, $sformatf(
                    "testbench: tenant %0d sent no cancel", tenants[i]));
    env.check_counters(tenants);
    expect_void_drops(tenants);
  endtask

  // Latency tenant beside six saturating tenants whose bad frames leave many cancels
  task test_dr7_isolation_bad_frame();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    int slots[NumTenants][$];
    int part[NumTenants][6];
    int early[$];
    int wide[$];
    int others[$] = '{0, 1, 3, 4, 6, 7};
    bytes_t frames[$];
    bit frame_bad[$];
    int burst_frames[$];
    int burst_gap[$];
    int burst_phase[$];
    int phase_seen[3][$];
    ud_tb_rec records[3][$];
    longint latency_max[3];
    longint unsigned other_cycles[3][$];
    bit other_cancel[3][$];
    longint unsigned owed_from[$];
    longint unsigned owed_until[$];
    longint unsigned sat_cancels = 0;
    int a = 5;
    int msg_type = 9;
    int sat_type = 10;
    int late_a = 8;

    budget(80000);
    env.start();

    // Lay out both types alike
    for (int y = msg_type; y <= sat_type; y++) begin
      table_.set_field(y, 0, 2, 2, 1'b0, 1'b1);
      table_.set_field(y, 1, 5, 1, 1'b1, 1'b0);
      table_.set_field(y, 2, 8, 4, 1'b1, 1'b0);
      table_.set_field(y, 3, 13, 2, 1'b0, 1'b0);
      table_.set_field(y, 4, 17, 3, 1'b1, 1'b1);
      table_.set_field(y, 5, 22, 1, 1'b0, 1'b0);
      table_.set_field(y, late_a, 60, 4, 1'b0, 1'b0);
      for (int f = 0; f < 6; f++) table_.set_field(y, 10 + f, 26 + 5 * f, 1 + f % 4, f % 2, f / 3);
    end
    for (int f = 0; f < 6; f++) begin
      early.push_back(f);
      wide.push_back(f);
      wide.push_back(10 + f);
    end
    wide.push_back(late_a);

    // Latency tenant: four depth-3 trees per bank in one row, rooted on the late field
    foreach (models[t]) models[t] = null;
    models[a] = blank_model(a, msg_type, 4);
    for (int s = 0; s < 4; s++)
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = models[a].add_tree(8 * s + bank, 3, (s + bank) % 4);
        full_tree(models[a], table_, tree, early);
        tree.set_node(1, late_a, models[a].random_threshold(rng, table_, late_a, 1'b0));
      end
    part[a] = '{0, 0, 0, 3, 0, 63};
    void'(models[a].layout(table_, 0, 0, 0, 63, rng));
    slots[a] = '{0, 8, 16, 24};

    // Saturating tenants: a full depth-6 tree per bank in two rows, no wheel slots
    foreach (others[k]) begin
      int t = others[k];
      models[t] = blank_model(t, sat_type, int'(rng.range(2, 8)));
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = models[t].add_tree(
            8 * (8 + k) + bank, 6, int'(rng.range(0, models[t].nout - 1))
        );
        full_tree(models[t], table_, tree, wide);
      end
      part[t] = '{2 + 5 * k, 6 + 5 * k, 8 + k, 8 + k, 128 + 64 * k, 191 + 64 * k};
      void'(models[t].layout(table_, 2 + 5 * k, 3 + 5 * k, 128 + 64 * k, 191 + 64 * k, rng));
      env.board.overflow_ok[t] = 1'b1;
    end

    // Build bursts of a bad and a good frame
    for (int i = 0; i < 16; i++) begin
      bytes_t payload;
      burst_frames.push_back(2);
      burst_gap.push_back(int'(rng.range(60, 120)));
      burst_phase.push_back((5 * i) % 32);
      for (int n = int'(rng.range(12, 16)); n > 0; n--) begin
        bytes_t message = built_message(table_, models[others[0]], sat_type, 64);
        foreach (message[j]) payload.push_back(message[j]);
      end
      frames.push_back(payload);
      frame_bad.push_back(1'b1);
      payload.delete();
      for (int n = int'(rng.range(4, 8)); n > 0; n--) begin
        bytes_t message;
        if (rng.chance(25)) begin
          message = built_message(table_, models[others[0]], sat_type, 64);
          foreach (message[j]) payload.push_back(message[j]);
        end
        message = built_message(table_, models[a], msg_type, int'(rng.range(64, 72)));
        foreach (message[j]) payload.push_back(message[j]);
      end
      frames.push_back(payload);
      frame_bad.push_back(1'b0);
    end
    env.sink.ready_pct = 100;

    // Run alone, saturated, then saturated with bad frames
    for (int run = 0; run < 3; run++) begin
      longint unsigned release_cycle;
      int next = 0;
      env.reset_dut(8);
      release_cycle = env.vif.cycle;
      env.send_sync_frame(24);
      env.feed.wait_idle();
      env.feed.wire_carry = 0;
      env.write_field_table(table_);
      foreach (models[t]) begin
        if (models[t] == null || (run == 0 && t != a)) continue;
        setup_partition(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5]);
        own_wheel_slots(t, slots[t]);
        install(models[t], table_);
        env.enable_tenant(t, 1'b1);
      end
      env.board.clear_latency();
      foreach (env.board.history[t]) env.board.history[t].delete();
      env.log.info($sformatf(
                   "run %0d: %s",
                   run,
                   run == 0 ? "alone" : run == 1 ? "six saturating tenants, every frame good" :
                       "six saturating tenants, their frames bad"
                   ));

      // Start each burst at a fixed wheel phase
      phase_seen[run].delete();
      foreach (burst_frames[i]) begin
        ud_tb_frame first;
        env.feed.wait_idle();
        repeat (burst_gap[i]) @(posedge env.vif.clk);
        while ((env.vif.cycle - release_cycle) % 32 != longint'(burst_phase[i]))
        @(posedge env.vif.clk);
        @(negedge env.vif.clk);
        for (int f = 0; f < burst_frames[i]; f++) begin
          ud_tb_frame frame = env.send_frame(frames[next], frame_bad[next] && run == 2);
          if (f == 0) first = frame;
          next++;
        end
        while (first.beat_cycle.size() == 0) @(posedge env.vif.clk);
        phase_seen[run].push_back(int'((first.beat_cycle[0] - release_cycle) % 32));
        if (i % 8 == 7) env.log.info($sformatf("run %0d: %0d bursts sent", run, i + 1));
      end
      env.drain(600);
      records[run]     = env.board.history[a];
      latency_max[run] = env.board.latency_max[a];
      env.board.report_latency(1'b0);
      env.check_counters('{a});
      if (run == 0) continue;
      void'(close_rules('{a, 0, 1, 3, 4, 6, 7}));

      // Note other tenants' records and cancels
      foreach (others[k]) begin
        expect_drop_sum(others[k]);
        if (run == 2) sat_cancels += env.board.cancels[others[k]];
        foreach (env.board.history[others[k]][j]) begin
          ud_tb_rec other = env.board.history[others[k]][j];
          other_cycles[run].push_back(other.first_cycle);
          other_cancel[run].push_back(other.tuser[3]);
          if (run == 2 && other.tuser[3] && env.feed.frames.exists(other.frame_id)) begin
            owed_from.push_back(env.feed.frames[other.frame_id].beat_cycle[$]);
            owed_until.push_back(other.first_cycle);
          end
        end
      end
    end

    // Compare each saturated run with the run alone
    for (int run = 1; run < 3; run++) begin
      int differ = 0;
      int owed_count = 0;
      foreach (phase_seen[0][i])
      env.log.check(i < phase_seen[run].size() && phase_seen[run][i] == phase_seen[0][i], $sformatf(
                    "testbench: burst %0d of run %0d starts at another wheel phase", i, run));
      env.log.check_equal(records[run].size(), records[0].size(), $sformatf(
                          "records of tenant %0d in run %0d against alone", a, run));
      foreach (records[0][i]) begin
        ud_tb_rec got;
        longint lost;
        int busy = 0;
        int busy_cancels = 0;
        bit owed = 1'b0;
        if (i >= records[run].size()) break;
        got = records[run][i];
        if (got.tdata != records[0][i].tdata || got.tuser != records[0][i].tuser ||
            got.tdest != records[0][i].tdest) begin
          differ++;
          if (differ <= 4)
            env.log.error($sformatf(
                          "run %0d record %0d differs\n    saturated %s\n    alone     %s",
                          run,
                          i,
                          got.image(),
                          records[0][i].image()
                          ));
        end

        // Check cancels owed at the record
        foreach (owed_from[j])
        if (run == 2 && owed_from[j] < got.first_cycle && owed_until[j] > got.first_cycle)
          owed = 1'b1;
        if (owed) owed_count++;

        // List records that lost more than two cycles
        lost = got.latency - records[0][i].latency;
        if (lost <= 2) continue;
        foreach (other_cycles[run][j])
        if (other_cycles[run][j] >= got.first_cycle - lost &&
            other_cycles[run][j] < got.first_cycle) begin
          busy++;
          if (other_cancel[run][j]) busy_cancels++;
        end
        env.log.info($sformatf(
                     "run %0d record %0d (seq %0d): latency %0d alone, %0d here; other tenants sent %0d records (%0d cancels) in the %0d cycles lost",
                     run,
                     i,
                     got.tdata[63:40],
                     records[0][i].latency,
                     got.latency,
                     busy,
                     busy_cancels,
                     lost
                     ));
      end
      env.log.info($sformatf(
                   "run %0d: %0d of %0d records of tenant %0d differ from the run alone",
                   run,
                   differ,
                   records[0].size(),
                   a
                   ));
      if (run == 2) begin
        env.log.info($sformatf(
                     "run 2: saturating tenants sent %0d cancels; %0d of %0d latency-tenant records left while cancels were owed",
                     sat_cancels,
                     owed_count,
                     records[run].size()
                     ));
        env.log.check(sat_cancels > 0 && owed_count > 0,
                      "testbench: no latency-tenant record met owed cancels");
      end
    end

    // Report worst cases against the targets
    for (int run = 0; run < 3; run++) begin
      env.log.info($sformatf(
                   "run %0d, tenant %0d %s: worst latency %0d cycles (targets: %0d%s)",
                   run,
                   a,
                   run == 0 ? "alone" : run == 1 ? "beside six saturating tenants" :
                       "beside bad frames of six saturating tenants",
                   latency_max[run],
                   LatencyTarget,
                   run == 0 ? "" : $sformatf(
                       ", alone + 2 = %0d", latency_max[0] + 2
                   )
                   ));
      env.log.check(
          latency_max[run] <= LatencyTarget, $sformatf(
          "run %0d: worst latency %0d above the target of %0d", run, latency_max[run], LatencyTarget
          ));
      if (run > 0)
        env.log.check(latency_max[run] <= latency_max[0] + 2, $sformatf(
                      "run %0d: worst latency %0d, more than two above %0d alone",
                      run,
                      latency_max[run],
                      latency_max[0]
                      ));
    end
  endtask

  // Whether message n of a jumbo frame is subscribed: a quarter of them, and all of 250 to 259
  static function bit jumbo_subscribed(int n);
    return n % 4 == 0 || (n >= 250 && n <= 259);
  endfunction

  // Subscribed messages of a jumbo frame numbered 256 or more
  static function int jumbo_held(int count);
    int held = 0;
    for (int n = 256; n < count; n++) if (jumbo_subscribed(n)) held++;
    return held;
  endfunction

  // Frame of 8-byte messages
  function bytes_t jumbo_payload(ud_field_table table_, ud_model model, int msg_type, int count);
    bytes_t payload;
    for (int n = 0; n < count; n++) begin
      bytes_t message;
      if (jumbo_subscribed(n)) message = built_message(table_, model, msg_type, 8);
      else message = env.make_message(8, 12);
      foreach (message[i]) payload.push_back(message[i]);
    end
    return payload;
  endfunction

  // Frames of more than 256 messages, closing good and bad
  task test_jumbo_bad_close();
    ud_field_table table_ = new();
    ud_model model;
    int features[$] = '{0, 1, 2};
    int t = 4;
    int msg_type = 3;
    int late;
    int held;
    int held_good = 0;

    budget(6000);
    bring_up();
    table_.set_field(msg_type, 0, 2, 1, 1'b0, 1'b0);
    table_.set_field(msg_type, 1, 3, 2, 1'b1, 1'b1);
    table_.set_field(msg_type, 2, 5, 2, 1'b0, 1'b0);
    setup_single(t, table_);
    model = blank_model(t, msg_type, 3);
    for (int bank = 0; bank < 4; bank++) begin
      ud_tree tree = model.add_tree(bank, 2, bank % 3);
      full_tree(model, table_, tree, features);
    end
    void'(model.layout(table_, 0, 31, 0, 511, rng));
    install(model, table_);
    env.sink.ready_pct = 100;

    // A good jumbo frame: decisions from message 256 on wait for the close
    env.log.info("part 1: a good frame of 300 messages");
    void'(env.send_frame(jumbo_payload(table_, model, msg_type, 300)));
    env.drain();
    check_close_rules(t, late, held);
    held_good = held;
    env.log.info($sformatf("part 1: %0d held decisions presented after the close", held));

    // A bad jumbo frame: held decisions are never sent, the next frame decides
    env.log.info("part 2: a bad frame of 300 messages, then a short good frame");
    void'(env.send_frame(jumbo_payload(table_, model, msg_type, 300), 1'b1));
    void'(env.send_frame(jumbo_payload(table_, model, msg_type, 12)));
    env.drain();
    env.log.info($sformatf(
                 "part 2: %0d cancels, %0d voided", env.board.cancels[t], env.board.voided[t]));

    // A bad jumbo frame and a good one back to back, under backpressure
    env.log.info("part 3: bad and good frames of 280 and 270 messages back to back");
    env.sink.ready_pct = 60;
    void'(env.send_frame(jumbo_payload(table_, model, msg_type, 280), 1'b1));
    void'(env.send_frame(jumbo_payload(table_, model, msg_type, 270)));
    env.drain();
    check_close_rules(t, late, held);
    env.log.info($sformatf(
                 "held decisions after a good close: %0d in part 1, %0d in all; %0d cancels, %0d voided",
                 held_good,
                 held,
                 env.board.cancels[t],
                 env.board.voided[t]
                 ));
    env.log.check_equal(held_good, jumbo_held(300), "held decisions of the good 300-message frame");
    env.log.check_equal(held, jumbo_held(300) + jumbo_held(270),
                        "held decisions of the good frames");
    env.log.check(env.board.voided[t] >= jumbo_held(300) + jumbo_held(280), $sformatf(
                  "%0d voided, fewer than the %0d held messages of the bad frames",
                  env.board.voided[t],
                  jumbo_held(
                      300
                  ) + jumbo_held(
                      280
                  )
                  ));
    env.check_counters('{t});
    expect_void_drops('{t});
  endtask
