  // Control-plane tests, included in the test class

  // Common steps for commits, guards and counters

  // Random trees on the given tree slots of the banks in bank_mask, pruned to fit rows row_lo to
  // row_hi
  function ud_model control_model(int tenant, int type_mask, int nout, int slots[$], int bank_mask,
                                  int max_depth, int features[$], ud_field_table table_, int row_lo,
                                  int row_hi, int leaf_lo, int leaf_hi);
    ud_model model = new(tenant, 0);
    int overflow;
    model.type_mask = type_mask;
    model.nout = nout;
    for (int c = 0; c < nout; c++) model.base[c] = rng.irange(-3000, 3000);
    model.fire_classes = int'(rng.range(0, 255));
    model.fire_min_score = rng.irange(-2000, 2000);
    model.fire_min_margin = int'(rng.range(0, 500));
    foreach (slots[i]) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree;
        if (!bank_mask[bank]) continue;
        tree = model.add_tree(8 * slots[i] + bank, int'(rng.range(1, max_depth)),
                              int'(rng.range(0, nout - 1)));
        model.grow_tree(rng, table_, tree, features, 63, 1'b0);
      end
    end
    overflow = model.layout(table_, row_lo, row_hi, leaf_lo, leaf_hi, rng);
    while (overflow >= 0) begin
      model.prune(overflow);
      overflow = model.layout(table_, row_lo, row_hi, leaf_lo, leaf_hi, rng);
    end
    return model;
  endfunction

  // Full depth-6 trees on the given slots of every bank, so that every message needs many rows
  function ud_model control_heavy_model(int tenant, int type_mask, int slots[$], int features[$],
                                        ud_field_table table_, int row_lo, int row_hi, int leaf_lo,
                                        int leaf_hi);
    ud_model model = new(tenant, 0);
    int overflow;
    model.type_mask = type_mask;
    model.nout = 4;
    for (int c = 0; c < 4; c++) model.base[c] = rng.irange(-3000, 3000);
    model.fire_classes   = int'(rng.range(0, 15));
    model.fire_min_score = rng.irange(-2000, 2000);
    foreach (slots[i]) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        ud_tree tree = model.add_tree(8 * slots[i] + bank, 6, (slots[i] + bank) % 4);
        full_tree(model, table_, tree, features);
      end
    end
    overflow = model.layout(table_, row_lo, row_hi, leaf_lo, leaf_hi, rng);
    while (overflow >= 0) begin
      model.prune(overflow);
      overflow = model.layout(table_, row_lo, row_hi, leaf_lo, leaf_hi, rng);
    end
    return model;
  endfunction

  // Copy of a model whose descriptor can be changed without touching the original
  function ud_model control_copy(ud_model source);
    ud_model copy = new(source.tenant, source.slot);
    copy.nout = source.nout;
    copy.type_mask = source.type_mask;
    copy.feature_mask = source.feature_mask;
    copy.base = source.base;
    copy.fire_classes = source.fire_classes;
    copy.fire_min_score = source.fire_min_score;
    copy.fire_min_margin = source.fire_min_margin;
    copy.row_first = source.row_first;
    copy.row_count = source.row_count;
    copy.tree_mask = source.tree_mask;
    copy.trees = source.trees;
    copy.bank_rows = source.bank_rows;
    copy.thresholds = source.thresholds;
    return copy;
  endfunction

  // Write the descriptor registers of a model alone, without its tables
  task control_write_descriptor(ud_model model);
    int unsigned addr[$];
    int unsigned data[$];
    model.apb_writes(addr, data);
    foreach (addr[i]) env.host.write(addr[i], data[i]);
    env.reference.write_desc(model.tenant, model);
  endtask

  // A write that must be refused and leave the register at its expected value
  task control_refused(int unsigned addr, int unsigned data, int unsigned expected, string what);
    bit slverr;
    int unsigned value;
    env.host.apb_write(addr, data, slverr);
    env.log.check(slverr, $sformatf(
                  "%s: write 0x%08h to 0x%04h accepted, expected pslverr", what, data, addr));
    env.host.apb_read(addr, value, slverr);
    env.log.check(!slverr && value == expected, $sformatf(
                  "%s: register 0x%04h reads 0x%08h after the refused write, expected 0x%08h",
                  what,
                  addr,
                  value,
                  expected
                  ));
  endtask

  // Field-table write that must be taken
  task control_field_write(ud_field_table table_, int msg_type, int field, bit [12:0] entry);
    env.write_field(msg_type, field, entry);
    table_.entry[msg_type][field] = entry;
  endtask

  function int unsigned control_field_reg(int msg_type, int field);
    return RegFieldBase + 4 * (NumFields * msg_type + field);
  endfunction

  // Write COMMIT and check the result code against the reference. With quiet set no message
  // can start, so an accepted commit must still be pending.
  task control_commit(int tenant, int intended, bit in_flight, bit quiet, string what);
    int unsigned status;
    int expected = env.reference.commit_result(tenant, in_flight);
    bit [2:0] prior = env.reference.status(tenant);
    env.log.check_equal(expected, intended, $sformatf(
                        "testbench: reference result of the commit with %s", what));
    env.host.write(env.tenant_reg(tenant, TenCommit), 1);
    env.read_reg(env.tenant_reg(tenant, TenStatus), status);
    env.log.info($sformatf(
                 "commit with %s: STATUS 0x%03h, result %0d, expected %0d",
                 what,
                 status,
                 status[10:8],
                 expected
                 ));
    env.log.check_equal(status[10:8], expected, $sformatf(
                        "STATUS result after the commit with %s", what));
    if (expected == 0) begin
      env.reference.commit(tenant);
      if (quiet)
        env.log.check(status[2:0] == env.reference.status(tenant), $sformatf(
                      "STATUS 0x%03h after the commit with %s, expected bits 2:0 %03b",
                      status,
                      what,
                      env.reference.status(
                          tenant
                      )
                      ));
    end else begin
      env.log.check(status[2:0] == prior, $sformatf(
                    "STATUS 0x%03h after the refused commit with %s, expected bits 2:0 %03b",
                    status,
                    what,
                    prior
                    ));
    end
  endtask

  task control_expect_irq(int unsigned expected, bit level, string when);
    int unsigned value;
    env.read_reg(RegIrqStatus, value);
    env.log.check_equal(value & 32'hFF, expected, $sformatf("IRQ_STATUS %s", when));
    @(posedge env.vif.clk);
    env.log.check(env.vif.irq === level, $sformatf(
                  "irq is %b %s, expected %b", env.vif.irq, when, level));
  endtask

  // Random messages of the given types, then wait for every record
  task control_traffic(ud_field_table table_, ud_model hint, int types[$], int count,
                       int length_lo = 64, int length_hi = 100);
    bytes_t messages[$];
    for (int n = 0; n < count; n++) begin
      int msg_type = types[rng.range(0, 32'(types.size()-1))];
      messages.push_back(built_message(table_, hint, msg_type, int'(rng.range(length_lo, length_hi))
                         ));
    end
    env.send_messages(messages, int'(rng.range(128, 700)));
    env.drain();
    control_settled("after the traffic");
  endtask

  function void control_settled(string when);
    env.log.check(env.board.outstanding() == 0, $sformatf(
                  "%0d expected records still outstanding %s", env.board.outstanding(), when));
  endfunction

  function void control_append(ref bytes_t payload, input bytes_t message);
    foreach (message[i]) payload.push_back(message[i]);
  endfunction

  // Install a model whose table entry at skip_addr was written beforehand
  task control_install_except(ud_model model, ud_field_table table_, longint unsigned skip_addr);
    longint unsigned axi_addr[$];
    longint unsigned axi_data[$];
    longint unsigned kept_addr[$];
    longint unsigned kept_data[$];
    int unsigned apb_addr[$];
    int unsigned apb_data[$];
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
    model.axi_writes(axi_addr, axi_data);
    foreach (axi_addr[i]) begin
      if (axi_addr[i] == skip_addr) continue;
      kept_addr.push_back(axi_addr[i]);
      kept_data.push_back(axi_data[i]);
    end
    env.log.check(kept_addr.size() + 1 == axi_addr.size(), $sformatf(
                  "testbench: table entry 0x%05h not in the model exactly once", skip_addr));
    env.host.load_tables(kept_addr, kept_data);
    model.apb_writes(apb_addr, apb_data);
    foreach (apb_addr[i]) env.host.write(apb_addr[i], apb_data[i]);
    env.reference.write_desc(t, model);
    env.commit(t);
    env.log.info($sformatf(
                 "model committed without entry 0x%05h: tenant %0d slot %0d, %0d trees",
                 skip_addr,
                 t,
                 model.slot,
                 model.trees.size()
                 ));
  endtask

  // Wait until the block has taken a given number of beats of a frame
  task control_wait_beats(ud_tb_frame frame, int beats);
    while (frame.beat_cycle.size() < beats) @(posedge env.vif.clk);
  endtask

  // Commit rejections, one reason at a time, with the old model deciding after each

  task test_commit_codes();
    ud_field_table table_ = new();
    ud_model active;
    ud_model next;
    ud_model broken;
    ud_model probe;
    ud_tree tree;
    bytes_t messages[$];
    int t = 6;
    int types[$] = '{3, 4};
    int features[$] = '{0, 1, 2, 3, 4};
    int slots_a[$] = '{4, 5, 6, 7};
    int slots_b[$] = '{8, 9, 10, 11};
    int both = (1 << 3) | (1 << 4);
    int unsigned status;
    int old_slot;

    budget(22000);
    bring_up();

    // Give types 3 and 4 fields 0 to 4, and type 3 alone field 5
    for (int f = 0; f < 5; f++) begin
      table_.set_field(3, f, 2 + 6 * f, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50));
      table_.set_field(4, f, 2 + 6 * f + int'(rng.range(0, 1)), int'(rng.range(1, 4)), rng.chance(50),
                       rng.chance(50));
    end
    table_.set_field(3, 5, 40, 2, 1'b0, 1'b1);
    env.setup_tenant(t, 8, 31, 4, 11, 128, 383);
    env.write_field_table(table_);
    env.enable_tenant(t, 1'b1);
    env.host.write(RegIrqMask, 32'(1) << t);

    // Install model A in rows 8 to 15 and slots 4 to 7, leaving bank 7 empty
    active = control_model(t, both, 3, slots_a, 8'h7F, 4, features, table_, 8, 15, 128, 255);
    install(active, table_);
    control_expect_irq(0, 1'b0, "after the first commit");
    control_traffic(table_, active, types, 24);

    // Commit model C, which reads field 5 that type 4 lacks
    env.log.info("code 4: a model that reads a field absent from one of its types");
    broken = control_model(t, both, 2, slots_b, 8'hFF, 3, features, table_, 16, 31, 256, 383);
    tree = broken.find_tree(8 * 8 + 2);
    tree.feature[1] = 5;
    tree.threshold[1] = rng.next();
    void'(broken.layout(table_, 16, 31, 256, 383, rng));
    env.log.check(broken.feature_mask[5], "testbench: model C does not read field 5");
    broken.slot = env.reference.shadow_slot(t);
    env.load_model(broken);
    control_commit(t, 4, 1'b0, 1'b1, "a node on field 5");
    control_expect_irq(32'(1) << t, 1'b1, "after a refused commit");
    control_traffic(table_, active, types, 16);

    // Load model B, then break its descriptor one field at a time
    next = control_model(t, both, 4, slots_b, 8'hFF, 4, features, table_, 16, 31, 256, 383);
    next.slot = env.reference.shadow_slot(t);
    env.load_model(next);
    env.log.check(active.row_count[4] > 0 && active.tree_mask[1] != 0,
                  "testbench: model A has no rows in bank 4 or no tree in bank 1");
    for (int v = 0; v < 12; v++) begin
      ud_model variant = control_copy(next);
      string what;
      int code;
      case (v)
        0: begin
          variant.row_first[2] = 7;
          if (variant.row_count[2] == 0) variant.row_count[2] = 2;
          what = "rows of bank 2 starting below the row range";
          code = 1;
        end
        1: begin
          variant.row_first[5] = 31;
          variant.row_count[5] = 2;
          what = "rows of bank 5 running past row 31";
          code = 1;
        end
        2: begin
          variant.row_first[0] = 16;
          variant.row_count[0] = 48;
          what = "a row count of 48 in bank 0";
          code = 1;
        end
        3: begin
          variant.tree_mask[3][12] = 1'b1;
          what = "tree slot 12 of bank 3 above the slot range";
          code = 2;
        end
        4: begin
          variant.tree_mask[6][3] = 1'b1;
          what = "tree slot 3 of bank 6 below the slot range";
          code = 2;
        end
        5: begin
          variant.feature_mask[5] = 1'b1;
          what = "field 5 in the feature mask, absent in type 4";
          code = 4;
        end
        6: begin
          variant.feature_mask[6] = 1'b1;
          what = "field 6 in the feature mask, valid in no type";
          code = 4;
        end
        7: begin
          variant.row_first[4] = active.row_first[4] + active.row_count[4] - 1;
          variant.row_count[4] = 2;
          what = "rows of bank 4 overlapping the active model's last row";
          code = 5;
        end
        8: begin
          variant.tree_mask[1] |= active.tree_mask[1] & (~active.tree_mask[1] + 16'd1);
          what = "a tree slot of bank 1 that the active model uses";
          code = 5;
        end
        9: begin
          variant.tree_mask[3][12] = 1'b1;
          variant.feature_mask[5] = 1'b1;
          variant.row_first[4] = active.row_first[4];
          variant.row_count[4] = 1;
          what = "reasons 2, 4 and 5 together";
          code = 2;
        end
        10: begin
          variant.row_first[5] = 31;
          variant.row_count[5] = 2;
          variant.row_first[4] = active.row_first[4];
          variant.row_count[4] = 1;
          what = "reasons 1 and 5 together";
          code = 1;
        end
        default: begin
          variant.feature_mask[6] = 1'b1;
          variant.tree_mask[1] |= active.tree_mask[1];
          what = "reasons 4 and 5 together";
          code = 4;
        end
      endcase
      env.log.info($sformatf("code %0d: %s", code, what));
      control_write_descriptor(variant);
      control_commit(t, code, 1'b0, 1'b1, what);
      control_expect_irq(32'(1) << t, 1'b1, $sformatf("after the commit with %s", what));
      control_traffic(table_, active, types, 10);
    end

    // Hold the gateway, so that A's work is still in flight when B takes over
    env.log.info("code 6: commit while the shadow slot still has messages in flight");
    control_write_descriptor(next);
    env.sink.ready_pct = 0;
    for (int n = 0; n < 26; n++)
      messages.push_back(built_message(table_, active, types[n%2], int'(rng.range(64, 80))));
    env.send_messages(messages, 600);
    env.feed.wait_idle();
    repeat (40) @(posedge env.vif.clk);
    control_commit(t, 0, 1'b0, 1'b1, "model B behind held work");
    control_expect_irq(0, 1'b0, "after an accepted commit");
    old_slot = env.reference.active_slot[t];
    messages.delete();
    messages.push_back(built_message(table_, next, 4, 64));
    env.send_messages(messages);
    env.feed.wait_idle();
    repeat (20) @(posedge env.vif.clk);
    env.read_reg(env.tenant_reg(t, TenStatus), status);
    env.log.check(status[3+old_slot] == 1'b0 && status[1] == (old_slot == 0) && status[2] == 1'b0,
                  $sformatf(
                  "STATUS 0x%03h with A's work held, expected slot %0d not drained and active",
                  status,
                  1 - old_slot
                  ));
    control_commit(t, 6, 1'b1, 1'b1, "the shadow slot in flight");
    control_expect_irq(32'(1) << t, 1'b1, "after a commit refused for work in flight");
    env.sink.ready_pct = 100;
    env.drain();
    control_settled("after the held work");
    env.read_reg(env.tenant_reg(t, TenStatus), status);
    env.log.check(status[4:3] == 2'b11 && status[10:8] == 3'd6, $sformatf(
                  "STATUS 0x%03h after the held work drained, expected both slots drained", status));
    control_traffic(table_, next, types, 16);

    // Commit the drained slot again
    control_commit(t, 0, 1'b0, 1'b1, "model A after draining");
    control_expect_irq(0, 1'b0, "after the second accepted commit");
    control_traffic(table_, active, types, 16);

    // Commit B2 with row numbers and a slot that A uses in other banks only, because overlap is
    // judged bank by bank
    env.log.info("code 0: rows and a tree slot that the active model uses only in other banks");
    probe = control_model(t, both, 3, slots_b, 8'h7F, 3, features, table_, 16, 31, 256, 383);
    tree  = probe.add_tree(8 * 4 + 7, 2, 0);
    probe.grow_tree(rng, table_, tree, features, 63, 1'b0);
    void'(probe.layout(table_, 16, 31, 256, 383, rng));
    probe.row_first[7] = active.row_first[0];
    foreach (probe.bank_rows[7][r]) probe.bank_rows[7][r].index = probe.row_first[7] + r;
    env.log.check(
        probe.row_count[7] == 1 && active.row_count[7] == 0 && !active.tree_mask[7][4] &&
                        active.tree_mask[0][4] && active.row_count[0] > 0,
        "testbench: probe model does not meet the active model in other banks only");
    probe.slot = env.reference.shadow_slot(t);
    env.load_model(probe);
    control_commit(t, 0, 1'b0, 1'b1, "rows and a slot shared with other banks of the active model");
    control_traffic(table_, probe, types, 24);
    finish_traffic('{t});
  endtask

  // Writes into live descriptors and into field-table types in use are refused

  task test_write_guard();
    ud_field_table table_ = new();
    ud_model heavy;
    ud_model light;
    ud_model second;
    ud_model other;
    ud_tb_frame frame;
    ud_tb_frame flip;
    bytes_t payload;
    int t = 1;
    int u = 2;
    int features[$] = '{0, 1, 2, 3, 4, 5};
    int guarded_types[$] = '{3, 4, 7, 12};
    int unsigned status;
    int old_slot;
    int long_first;
    int long_last;
    int write_beat;
    int taken;
    bit slverr;
    bit [12:0] entry;

    budget(38000);
    bring_up();
    foreach (guarded_types[i])
      for (int f = 0; f < 6; f++)
        table_.set_field(guarded_types[i], f, 2 + 7 * f, int'(rng.range(1, 4)), rng.chance(50),
                         rng.chance(50));
    env.setup_tenant(t, 0, 23, 0, 11, 0, 383, 0, 15);
    env.setup_tenant(u, 24, 31, 12, 15, 384, 511, 16, 31);
    env.write_field_table(table_);
    env.enable_tenant(t, 1'b1);
    env.enable_tenant(u, 1'b1);

    // Install heavy model A on types 3 and 4, so that its messages queue
    heavy = control_heavy_model(t, (1 << 3) | (1 << 4), '{0, 1, 2, 3, 4, 5}, features, table_, 0, 15,
                                0, 191);
    env.log.info($sformatf(
                 "model A: %0d rows, %0d rows in bank 0", heavy.row_total(), heavy.row_count[0]));
    install(heavy, table_);
    control_traffic(table_, heavy, '{3, 4}, 12);

    // Write the active slot and the types it subscribes to
    env.log.info("part 1: the active descriptor and the field entries of its types");
    old_slot = env.reference.active_slot[t];
    control_refused(ud_desc_reg(t, old_slot, RefDescTypeMask), 32'hFFFF, heavy.type_mask,
                    "TYPE_MASK of the active slot");
    control_refused(ud_desc_reg(t, old_slot, RefDescBase), 32'h12_3456,
                    32'(heavy.base[0]) & 32'hFF_FFFF, "BASE[0] of the active slot");
    entry = table_.entry[3][0] ^ 13'h0101;
    control_refused(control_field_reg(3, 0), 32'(entry), 32'(table_.entry[3][0]),
                    "FIELD[3][0] with type 3 subscribed");
    entry = table_.entry[4][2] ^ 13'h0403;
    control_refused(control_field_reg(4, 2), 32'(entry), 32'(table_.entry[4][2]),
                    "FIELD[4][2] with type 4 subscribed");
    control_field_write(table_, 7, 5, ud_field_entry(44, 2, 1'b0, 1'b1));
    control_traffic(table_, heavy, '{3, 4, 7}, 12);

    // Load light model B on types 4 and 7 into the shadow slot
    light = control_model(t, (1 << 4) | (1 << 7), 3, '{8, 9, 10, 11}, 8'hFF, 4, features, table_, 16,
                          23, 192, 383);
    light.slot = env.reference.shadow_slot(t);
    env.load_model(light);

    // Commit B right behind a frame of queued work for A, then rewrite A's descriptor
    env.log.info("part 2: commit with work queued, then rewrite the old descriptor");
    for (int n = 0; n < 20; n++) control_append(payload, built_message(table_, heavy, 3 + n % 2, 64));
    frame = env.send_frame(payload);
    while (!frame.sent) @(posedge env.vif.clk);
    control_commit(t, 0, 1'b0, 1'b0, "model B behind queued work");
    payload.delete();
    control_append(payload, built_message(table_, light, 4, 64));
    control_append(payload, built_message(table_, light, 7, 64));
    flip = env.send_frame(payload);
    while (!flip.sent) @(posedge env.vif.clk);
    repeat (2) @(posedge env.vif.clk);
    env.read_reg(env.tenant_reg(t, TenStatus), status);
    env.log.info($sformatf("STATUS 0x%03h after the flip", status));
    env.log.check(status[3+old_slot] == 1'b0 && status[1] == (old_slot == 0), $sformatf(
                  "STATUS 0x%03h, expected slot %0d active and slot %0d not drained",
                  status,
                  1 - old_slot,
                  old_slot
                  ));
    control_refused(ud_desc_reg(t, old_slot, RefDescTypeMask), 32'h0080, heavy.type_mask,
                    "TYPE_MASK of the old slot in flight");
    control_refused(ud_desc_reg(t, old_slot, RefDescBase + 4), 32'h00_0777,
                    32'(heavy.base[1]) & 32'hFF_FFFF, "BASE[1] of the old slot in flight");
    control_refused(ud_desc_reg(t, old_slot, RefDescRows), 32'h0000_0210,
                    32'(heavy.row_first[0]) | (32'(heavy.row_count[0]) << 8),
                    "ROWS[0] of the old slot in flight");
    entry = table_.entry[3][1] ^ 13'h0011;
    control_refused(control_field_reg(3, 1), 32'(entry), 32'(table_.entry[3][1]),
                    "FIELD[3][1] with the old model in flight");
    env.read_reg(env.tenant_reg(t, TenStatus), status);
    env.log.check(
        status[3+old_slot] == 1'b0, $sformatf(
        "testbench: slot %0d drained before the guarded writes ended, STATUS 0x%03h", old_slot, status
        ));
    env.drain();
    control_settled("after the queued work");
    env.read_reg(env.tenant_reg(t, TenStatus), status);
    env.log.check(status[4:3] == 2'b11 && status[10:8] == 0, $sformatf(
                  "STATUS 0x%03h after the queued work, expected both slots drained", status));

    // Reuse the drained slot and type 3
    control_field_write(table_, 3, 1, table_.entry[3][1] ^ 13'h0011);
    second = control_model(t, 1 << 3, 2, '{0, 1, 2, 3}, 8'hFF, 3, features, table_, 0, 15, 0, 191);
    second.slot = old_slot;
    env.load_model(second);

    // Write the slot and types of a pending commit
    env.log.info("part 3: a pending commit");
    control_commit(t, 0, 1'b0, 1'b1, "model A2 pending");
    control_refused(ud_desc_reg(t, second.slot, RefDescNout), 32'h8, 32'(second.nout),
                    "NOUT of the pending slot");
    control_refused(ud_desc_reg(t, light.slot, RefDescNout), 32'h8, 32'(light.nout),
                    "NOUT of the active slot with a commit pending");
    entry = table_.entry[3][2] ^ 13'h0100;
    control_refused(control_field_reg(3, 2), 32'(entry), 32'(table_.entry[3][2]),
                    "FIELD[3][2] with a pending model on type 3");
    entry = table_.entry[7][3] ^ 13'h0C00;
    control_refused(control_field_reg(7, 3), 32'(entry), 32'(table_.entry[7][3]),
                    "FIELD[7][3] with the active model on type 7");
    control_traffic(table_, second, '{3, 4, 7}, 20);

    // Write a type that no model uses while a message of it is parsed
    env.log.info("part 4: field-table write during a message of its type");
    payload.delete();
    control_append(payload, built_message(table_, second, 3, 64));
    control_append(payload, built_message(table_, second, 3, 72));
    long_first = payload.size();
    control_append(payload, built_message(table_, null, 12, 255));
    long_last = payload.size() - 1;
    control_append(payload, built_message(table_, second, 3, 64));
    write_beat = (long_first + long_last) / 2 / FeedBytes;
    frame = env.send_frame(payload);
    control_wait_beats(frame, write_beat - 2);
    entry = ud_field_entry(table_.offset(12, 0) + 1, 4 - table_.width(12, 0) + 1, 1'b1, 1'b0);
    env.host.apb_write(control_field_reg(12, 0), 32'(entry), slverr);
    taken = frame.beat_cycle.size();
    env.log.info($sformatf(
                 "FIELD[12][0] written after beat %0d of the frame, the type-12 message spans beats %0d to %0d",
                 taken,
                 long_first / FeedBytes,
                 long_last / FeedBytes
                 ));
    env.log.check(taken > long_first / FeedBytes + 2 && taken < long_last / FeedBytes - 2,
                  "testbench: field write not within the type-12 message");
    env.log.check(slverr, "FIELD[12][0] written while a type-12 message is parsed, expected pslverr");
    env.expect_reg(control_field_reg(12, 0), 32'(table_.entry[12][0]),
                   "FIELD[12][0] after the refused write");
    env.drain();
    control_field_write(table_, 12, 1, ud_field_entry(50, 3, 1'b0, 1'b1));

    // Decode type 12 for tenant u with the entry that was kept
    other =
        control_model(u, 1 << 12, 3, '{12, 13, 14, 15}, 8'hFF, 3, '{0, 1}, table_, 24, 31, 384, 511);
    env.log.check(other.feature_mask[0], "testbench: model on type 12 does not read field 0");
    install(other, table_);
    control_traffic(table_, other, '{12, 3, 7}, 30);
    finish_traffic('{t, u});
  endtask

  // A commit racing queued messages of a type that the new model does not subscribe to

  task test_commit_type_race();
    ud_field_table table_ = new();
    ud_model models[2];
    int t = 5;
    int features[$] = '{0, 1, 2, 3, 4, 5};
    int message_types[$] = '{1, 2, 6, 13};
    int rounds = 6;
    int unsigned status;

    budget(56000);
    bring_up();
    foreach (message_types[i])
      for (int f = 0; f < 6; f++)
        table_.set_field(message_types[i], f, 2 + 7 * f, int'(rng.range(1, 4)), rng.chance(50),
                         rng.chance(50));
    setup_single(t, table_);

    // Load heavy model A on types 1 and 2 and heavy model B on types 2 and 6
    models[0] = control_heavy_model(t, (1 << 1) | (1 << 2), '{0, 1, 2, 3, 4, 5}, features, table_, 0,
                                    15, 0, 191);
    models[1] = control_heavy_model(t, (1 << 2) | (1 << 6), '{8, 9, 10, 11, 12, 13}, features, table_,
                                    16, 31, 256, 447);
    env.log.info($sformatf(
                 "model rows in bank 0: %0d and %0d", models[0].row_count[0], models[1].row_count[0]
                 ));
    install(models[0], table_);
    control_traffic(table_, models[0], '{1, 2}, 8);
    models[1].slot = env.reference.shadow_slot(t);
    env.load_model(models[1]);

    for (int round = 0; round < rounds; round++) begin
      ud_model old_model = models[round%2];
      ud_model new_model = models[1-round%2];
      int dropped_type = (round % 2 == 0) ? 1 : 6;
      int later_types[$] = '{1, 2, 6};
      bytes_t payload;
      int long_first;
      int long_last;
      int commit_beat;
      int taken;
      int polls;
      ud_tb_frame frame;

      // Queue work for the old model, mostly of the type that the new model drops
      for (int n = 0; n < 16; n++)
      control_append(payload, built_message(table_, old_model, rng.chance(70) ? dropped_type : 2, 64
                     ));
      long_first = payload.size();
      control_append(payload, built_message(table_, null, 13, 255));
      long_last = payload.size() - 1;
      for (int n = 0; n < 6; n++)
      control_append(payload, built_message(table_, new_model, later_types[rng.range(0, 2)], 64));

      // Commit in the middle of the long message, which no model subscribes to
      commit_beat = (long_first + long_last) / 2 / FeedBytes;
      env.reference.commit_at(t, commit_beat);
      frame = env.send_frame(payload);
      control_wait_beats(frame, commit_beat - 6);
      env.host.write(env.tenant_reg(t, TenCommit), 1);
      taken = frame.beat_cycle.size();
      env.log.check(taken > long_first / FeedBytes + 2 && taken < long_last / FeedBytes - 2,
                    $sformatf("testbench: commit of round %0d not within the long message", round));

      // Check that the old slot still holds work once the next message has started
      control_wait_beats(frame, long_last / FeedBytes + 2);
      polls = 0;
      do begin
        env.read_reg(env.tenant_reg(t, TenStatus), status);
        polls++;
      end while (status[2] && polls < 16);
      env.log.info($sformatf(
                   "round %0d: commit after beat %0d, STATUS 0x%03h after beat %0d, the long message ends in beat %0d",
                   round,
                   taken,
                   status,
                   frame.beat_cycle.size() - 1,
                   long_last / FeedBytes
                   ));
      env.log.check(status[3+old_model.slot] == 1'b0 && status[1] == new_model.slot, $sformatf(
                    "round %0d: STATUS 0x%03h, expected slot %0d active with slot %0d in flight",
                    round,
                    status,
                    new_model.slot,
                    old_model.slot
                    ));
      env.drain();
      control_settled($sformatf("after round %0d", round));
      env.read_reg(env.tenant_reg(t, TenStatus), status);
      env.log.check(status[10:8] == 0 && status[4:3] == 2'b11 && status[2] == 1'b0, $sformatf(
                    "round %0d: STATUS 0x%03h after the drain", round, status));
    end
    env.log.info($sformatf(
                 "%0d commits raced queued work, %0d records matched", rounds, env.board.matched[t]));
    env.check_counters('{t});
  endtask

  // Host loads and commits for one tenant while the others run at line rate

  // One run from reset. With loads set, the loader commits new models during the traffic and the
  // frames sent are recorded; otherwise the recorded frames are replayed.
  task control_load_run(bit with_loads, ud_field_table table_, ud_model base_models[NumTenants],
                        ud_model loads[$], int part[NumTenants][6], ref bytes_t pool[$],
                        ref bytes_t sent[$], output longint latency_max[NumTenants]);
    int loader = NumTenants - 1;
    bit loader_done = 1'b0;
    bit pusher_done = 1'b0;
    bit commit_request = 1'b0;
    ud_tb_frame commit_frame = null;
    int commit_beat = 0;
    int all[$];
    longint unsigned traffic_start;
    longint unsigned traffic_cycles;
    longint unsigned granted = 0;
    string label;

    env.reset_dut(8);
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);
    for (int t = 0; t < NumTenants; t++) begin
      env.setup_tenant(t, part[t][0], part[t][1], part[t][2], part[t][3], part[t][4], part[t][5], 0,
                       -1);
      for (int bank = 0; bank < NumBanks; bank++)
      for (int k = 0; k < 4; k++) env.write_wheel(bank, t + 8 * k, t, 1'b1);
      install(base_models[t], table_);
      env.enable_tenant(t, 1'b1);
      all.push_back(t);
    end
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    if (with_loads) label = "run with loads";
    else label = "run without loads";
    env.log.info($sformatf("%s: traffic starts", label));
    traffic_start = env.vif.cycle;

    if (!with_loads) begin
      foreach (sent[i]) begin
        while (env.feed.pending.size() >= 2) @(posedge env.vif.clk);
        void'(env.send_frame(sent[i]));
      end
    end else begin
      sent.delete();
      fork
        // Push pool frames, and a long unsubscribed message whenever the loader commits
        begin
          int next = 0;
          while (next < pool.size() || !loader_done) begin
            if (commit_request) begin
              bytes_t payload = built_message(table_, null, 15, 255);
              commit_beat = 16;
              env.reference.commit_at(loader, commit_beat);
              commit_frame = env.send_frame(payload);
              sent.push_back(payload);
              commit_request = 1'b0;
            end else if (next < pool.size() && env.feed.pending.size() < 2) begin
              void'(env.send_frame(pool[next]));
              sent.push_back(pool[next]);
              next++;
            end
            @(posedge env.vif.clk);
          end
          pusher_done = 1'b1;
        end

        // Load each model into the drained shadow slot and commit it inside a long message
        begin
          int active = loads[0].slot;
          for (int k = 1; k < loads.size(); k++) begin
            int unsigned status;
            int polls = 0;
            int taken;
            repeat (rng.range(150, 400)) @(posedge env.vif.clk);
            do begin
              env.read_reg(env.tenant_reg(loader, TenStatus), status);
              polls++;
            end while ((status[4-active] == 1'b0 || status[2]) && polls < 4000);
            env.log.check(status[4-active] && !status[2], $sformatf(
                          "loader: shadow slot %0d never drained, STATUS 0x%03h", 1 - active, status
                          ));
            loads[k].slot = 1 - active;
            env.load_model(loads[k]);
            commit_request = 1'b1;
            while (commit_frame == null) @(posedge env.vif.clk);
            control_wait_beats(commit_frame, commit_beat - 6);
            env.host.write(env.tenant_reg(loader, TenCommit), 1);
            taken = commit_frame.beat_cycle.size();
            env.log.check(taken > 3 && taken < 28, $sformatf(
                          "testbench: commit %0d after beat %0d, outside the long message", k, taken
                          ));
            env.read_reg(env.tenant_reg(loader, TenStatus), status);
            env.log.check(status[10:8] == 0, $sformatf(
                          "loader: commit %0d refused, STATUS 0x%03h", k, status));
            env.log.info($sformatf(
                         "loader: model %0d committed into slot %0d after beat %0d, %0d frames sent",
                         k,
                         loads[k].slot,
                         taken,
                         sent.size()
                         ));
            commit_frame = null;
            active = 1 - active;
          end
          loader_done = 1'b1;
        end
      join
    end
    env.feed.wait_idle();
    traffic_cycles = env.vif.cycle - traffic_start;
    env.drain(2000);
    env.check_counters(all);
    env.board.report_latency(1'b0);
    foreach (latency_max[t]) latency_max[t] = longint'(env.board.latency_max[t]);

    // Measure the share of bank cycles granted from the ROWS counters
    foreach (all[i]) begin
      int unsigned rows;
      env.read_reg(env.tenant_reg(all[i], TenRows), rows);
      granted += rows;
    end
    env.log.info($sformatf(
                 "%s: %0d rows granted in %0d cycles of traffic, banks busy %0.1f%% of cycles",
                 label,
                 granted,
                 traffic_cycles,
                 100.0 * real'(granted) / real'(NumBanks * traffic_cycles)
                 ));
  endtask

  task test_host_load();
    ud_field_table table_ = new();
    ud_model base_models[NumTenants];
    ud_model loads[$];
    int part[NumTenants][6];
    bytes_t pool[$];
    bytes_t sent[$];
    ud_tb_rec records[2][NumTenants][$];
    longint latency_max[2][NumTenants];
    int features[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int load_types[$] = '{2, 5, 9};
    int loader = NumTenants - 1;
    int commits = 6;
    int messages = 0;

    budget(82000);
    env.start();
    foreach (load_types[i])
      for (int f = 0; f < 8; f++)
        table_.set_field(load_types[i], f, 2 + 7 * f, int'(rng.range(1, 4)), rng.chance(50),
                         rng.chance(50));

    // Build seven tenants on types 2 and 5, one row per bank each, inside their wheel slots
    for (int t = 0; t < loader; t++) begin
      part[t] = '{3 * t, 3 * t + 2, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63};
      base_models[t] = control_model(
          t,
          (1 << 2) | (1 << 5),
          int'(rng.range(
              2, 6
          )),
          '{2 * t, 2 * t + 1},
          8'hFF,
          5,
          features,
          table_,
          3 * t,
          3 * t,
          64 * t,
          64 * t + 63
      );
    end

    // Alternate the loader's models between two halves of its partition
    part[loader] = '{21, 31, 14, 15, 448, 511};
    for (int k = 0; k <= commits; k++) begin
      int half = k % 2;
      int mask = (k % 3 == 2) ? (1 << 9) : (1 << 2) | (1 << 9);
      loads.push_back(control_model(
                      loader,
                      mask,
                      int'(rng.range(
                          1, 8
                      )),
                      '{14 + half},
                      8'hFF,
                      5,
                      features,
                      table_,
                      21 + 5 * half,
                      25 + 5 * half,
                      448,
                      511
                      ));
    end
    base_models[loader] = loads[0];

    // Pack 64- to 72-byte messages, most of them for the seven
    while (pool.size() < 160) begin
      bytes_t payload;
      int limit = int'(rng.range(200, 1000));
      while (payload.size() + 96 <= limit) begin
        int pick = int'(rng.range(0, 99));
        int msg_type = (pick < 60) ? 2 : (pick < 90) ? 5 : 9;
        control_append(payload, built_message(
                       table_, base_models[rng.range(0, 6)], msg_type, int'(rng.range(64, 72))));
        messages++;
      end
      pool.push_back(payload);
    end
    env.log.info($sformatf("%0d messages in %0d frames, %0d commits", messages, pool.size(), commits
                 ));
    env.sink.ready_pct = 100;

    for (int run = 0; run < 2; run++) begin
      control_load_run(run == 0, table_, base_models, loads, part, pool, sent, latency_max[run]);
      for (int t = 0; t < NumTenants; t++) records[run][t] = env.board.history[t];
    end

    // Compare the seven's records and worst-case latency with and without the loads
    for (int t = 0; t < loader; t++) begin
      int differ = 0;
      env.log.check(records[0][t].size() == records[1][t].size() && records[0][t].size() > 0,
                    $sformatf(
                    "tenant %0d: %0d records with loads, %0d without",
                    t,
                    records[0][t].size(),
                    records[1][t].size()
                    ));
      for (int i = 0; i < records[0][t].size() && i < records[1][t].size(); i++)
      if (records[0][t][i].tdata != records[1][t][i].tdata ||
            records[0][t][i].tuser != records[1][t][i].tuser)
        differ++;
      env.log.check(
          differ == 0, $sformatf(
          "tenant %0d: %0d records differ between the runs with and without loads", t, differ));
      env.log.info($sformatf(
                   "tenant %0d: %0d records identical, worst latency %0d with loads, %0d without (target at most +2)",
                   t,
                   records[0][t].size(),
                   latency_max[0][t],
                   latency_max[1][t]
                   ));
      env.log.check(latency_max[0][t] <= latency_max[1][t] + 2, $sformatf(
                    "tenant %0d: worst latency %0d with loads, more than 2 above %0d without",
                    t,
                    latency_max[0][t],
                    latency_max[1][t]
                    ));
    end
  endtask

  // Every counter against the reference after random traffic with every kind of drop

  task test_counters();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    int over = 0;
    int cut = 1;
    int void_tenant = 2;
    int faulted = 3;
    int wide = 4;
    int tenants[$] = '{over, cut, void_tenant, faulted, wide};
    int features[$] = '{0, 1, 2, 3};
    int early[$] = '{0, 1, 2, 3, 4};
    int frames = 120;
    int clears = 0;
    int unsigned value;

    budget(62000);
    bring_up();

    // Fit type 1 in 24 bytes and start the fields of type 2 at byte 24
    for (int f = 0; f < 5; f++)
      table_.set_field(1, f, 2 + 4 * f, int'(rng.range(1, 2)), rng.chance(50), rng.chance(50));
    for (int f = 0; f < 4; f++)
      table_.set_field(2, f, 24 + 6 * f, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50));
    for (int y = 3; y <= 5; y++)
      for (int f = 0; f < 6; f++)
        table_.set_field(y, f, 2 + 7 * f, int'(rng.range(1, 4)), rng.chance(50), rng.chance(50));
    env.write_field_table(table_);

    // Give each tenant a partition and one wheel slot in eight
    env.setup_tenant(over, 0, 15, 0, 5, 0, 191, 0, -1);
    env.setup_tenant(cut, 16, 18, 6, 7, 192, 255, 0, -1);
    env.setup_tenant(void_tenant, 19, 21, 8, 9, 256, 319, 0, -1);
    env.setup_tenant(faulted, 22, 24, 10, 11, 320, 383, 0, -1);
    env.setup_tenant(wide, 25, 27, 12, 13, 384, 447, 0, -1);
    foreach (tenants[i])
      for (int bank = 0; bank < NumBanks; bank++)
        for (int k = 0; k < 4; k++) env.write_wheel(bank, tenants[i] + 8 * k, tenants[i], 1'b1);

    // Build a heavy model that overflows on short messages, light models for the others
    models[over] =
        control_heavy_model(over, 1 << 1, '{0, 1, 2, 3, 4, 5}, early, table_, 0, 15, 0, 191);
    models[cut] =
        control_model(cut, 1 << 2, 3, '{6, 7}, 8'hFF, 4, features, table_, 16, 16, 192, 255);
    models[void_tenant] =
        control_model(void_tenant, 1 << 3, 4, '{8, 9}, 8'hFF, 4, features, table_, 19, 19, 256, 319);
    models[wide] = control_model(
        wide,
        (1 << 2) | (1 << 3) | (1 << 5),
        2,
        '{12, 13},
        8'hFF,
        4,
        features,
        table_,
        25,
        25,
        384,
        447
    );

    // Root a tree of bank 1 on field 5 and leave field 5 out of the feature mask
    models[faulted] =
        control_model(faulted, 1 << 4, 2, '{10, 11}, 8'hFF, 4, features, table_, 22, 22, 320, 383);
    begin
      ud_tree tree = models[faulted].find_tree(8 * 10 + 1);
      tree.feature[1]   = 5;
      tree.threshold[1] = rng.next();
      void'(models[faulted].layout(table_, 22, 22, 320, 383, rng));
      models[faulted].feature_mask[5] = 1'b0;
    end
    foreach (tenants[i]) begin
      int t = tenants[i];
      if (t == faulted) begin
        models[t].slot = env.reference.shadow_slot(t);
        env.load_model(models[t]);
        env.commit(t);
      end else begin
        install(models[t], table_);
      end
      env.enable_tenant(t, 1'b1);
      env.log.info($sformatf(
                   "tenant %0d: %0d rows and %0d valid lanes per message",
                   t,
                   models[t].row_total(),
                   models[t].lane_total()
                   ));
    end
    env.reference.set_fault(faulted, 1'b1);
    env.board.overflow_ok[over] = 1'b1;
    env.sink.ready_pct = 70;
    env.feed.gap_pct = 2;

    // Send ordinary frames, overflow bursts, truncations, bad frames and malformed frames
    for (int n = 0; n < frames; n++) begin
      bytes_t payload;
      int kind = int'(rng.range(0, 9));
      case (kind)
        0, 1, 2: begin
          int types[$] = '{2, 3, 4, 5};
          repeat (rng.range(
              3, 10
          ))
          control_append(payload, built_message(
                         table_, models[wide], types[rng.range(0, 3)], int'(rng.range(64, 96))));
          void'(env.send_frame(payload));
        end
        3: begin
          repeat (rng.range(
              30, 40
          ))
          control_append(payload, built_message(table_, models[over], 1, 24));
          void'(env.send_frame(payload));
        end
        4: begin
          bytes_t message;
          int kept = int'(rng.range(2, 23));
          repeat (rng.range(
              1, 4
          ))
          control_append(payload, built_message(
                         table_, models[wide], 2 + 2 * int'(rng.range(0, 1)), int'(rng.range(64, 96))
                         ));
          control_append(payload, built_message(table_, models[cut], 2, 16));
          control_append(payload, built_message(table_, models[wide], 3, 64));
          message = built_message(table_, models[cut], 2, 64);
          for (int i = 0; i < kept; i++) payload.push_back(message[i]);
          void'(env.send_frame(payload));
        end
        5, 6: begin
          repeat (rng.range(
              2, 8
          ))
          control_append(payload, built_message(
                         table_, models[wide], rng.chance(60) ? 3 : 5, int'(rng.range(64, 96))));
          void'(env.send_frame(payload, 1'b1));
        end
        7: begin
          repeat (rng.range(
              1, 4
          ))
          control_append(payload, built_message(table_, models[wide], 5, int'(rng.range(64, 96))));
          payload.push_back(byte'(rng.range(0, 7)));
          payload.push_back(8'd5);
          repeat (rng.range(2, 40)) payload.push_back(rng.next_byte());
          void'(env.send_frame(payload));
        end
        8: begin
          int beats;
          repeat (rng.range(
              2, 5
          ))
          control_append(payload, built_message(table_, models[wide], 5, int'(rng.range(64, 96))));
          beats = (payload.size() + FeedBytes - 1) / FeedBytes;
          void'(env.send_frame_bad_keep(payload, int'(rng.range(1, beats - 2)), 8'h0F));
        end
        default: begin
          int types[$] = '{3, 4, 5};
          repeat (rng.range(
              4, 12
          ))
          control_append(payload, built_message(
                         table_, models[void_tenant], types[rng.range(0, 2)], int'(rng.range(64, 80))
                         ));
          void'(env.send_frame(payload));
        end
      endcase

      // Clear the latched fault now and then, so that the model faults again
      if (n % 15 == 14 && n < frames - 15) begin
        env.feed.wait_idle();
        env.host.write(env.tenant_reg(faulted, TenFault), 32'h8000_0000);
        clears++;
      end
      if (n % 30 == 29) env.log.info($sformatf("%0d frames sent", n + 1));
    end
    env.drain(6000);
    env.wait_retired('{0, 1, 2, 3, 4, 5, 6, 7});
    env.board.settle();
    env.log.info($sformatf(
                 "%0d frames, %0d messages, %0d truncated, %0d malformed, %0d bad, %0d fault clears",
                 env.reference.frames,
                 env.reference.messages,
                 env.reference.truncated,
                 env.reference.malformed,
                 env.reference.bad_frames,
                 clears
                 ));

    // Check the port counters
    env.expect_reg(RegFrames, env.reference.frames, "FRAMES");
    env.expect_reg(RegBadFrames, env.reference.bad_frames, "BAD_FRAMES");
    env.expect_reg(RegMalformed, env.reference.malformed, "MALFORMED");
    env.expect_reg(RegMessages, env.reference.messages, "MESSAGES");
    env.expect_reg(RegTruncated, env.reference.truncated, "TRUNCATED");

    // Check the tenant counters, disabled tenants included
    for (int t = 0; t < NumTenants; t++) begin
      longint unsigned rows_per = (models[t] == null) ? 0 : models[t].row_total();
      longint unsigned lanes_per = (models[t] == null) ? 0 : models[t].lane_total();
      longint unsigned sent = env.board.decisions[t];
      longint unsigned partial;
      int unsigned rows;
      int unsigned compares;
      int unsigned drop_truncated;
      int unsigned drop_void;

      // Account for every subscribed message
      env.log.check_equal(env.board.decisions[t] + env.board.dropped[t] + env.board.voided[t],
                          env.reference.decisions[t] + env.reference.void_records[t], $sformatf(
                          "testbench: records and drops of tenant %0d against the reference", t));

      env.expect_reg(env.tenant_reg(t, TenSubscribed),
                     env.reference.subscribed[t] + env.reference.fault_drops[t], $sformatf(
                     "SUBSCRIBED[%0d]", t));
      env.expect_reg(env.tenant_reg(t, TenDecisions), 32'(sent), $sformatf("DECISIONS[%0d]", t));
      env.expect_reg(env.tenant_reg(t, TenCancels), 32'(env.board.cancels[t]), $sformatf(
                     "CANCELS[%0d]", t));
      env.expect_reg(env.tenant_reg(t, TenDropOverflow), 32'(env.board.dropped[t]), $sformatf(
                     "DROP_OVERFLOW[%0d]", t));
      env.expect_reg(env.tenant_reg(t, TenDropFault), env.reference.fault_drops[t], $sformatf(
                     "DROP_FAULT[%0d]", t));
      env.read_reg(env.tenant_reg(t, TenDropTruncated), drop_truncated);
      env.read_reg(env.tenant_reg(t, TenDropVoid), drop_void);
      env.log.check_equal(drop_truncated, env.reference.drop_truncated[t], $sformatf(
                          "DROP_TRUNCATED[%0d]", t));
      env.log.check_equal(drop_void, env.board.voided[t], $sformatf("DROP_VOID[%0d]", t));

      // Rows and lanes of sent records are exact; drops that may end part way add up to a bound.
      // Truncated messages of the cut tenant end before any field it reads, so they add none.
      partial = env.board.voided[t] + env.reference.fault_drops[t] +
            ((t == cut) ? 0 : env.reference.drop_truncated[t]);
      env.read_reg(env.tenant_reg(t, TenRows), rows);
      env.read_reg(env.tenant_reg(t, TenCompares), compares);
      env.log.info($sformatf(
                   "tenant %0d: SUBSCRIBED %0d DECISIONS %0d CANCELS %0d OVERFLOW %0d TRUNCATED %0d FAULT %0d VOID %0d ROWS %0d (%0d to %0d) COMPARES %0d (%0d to %0d)",
                   t,
                   env.reference.subscribed[t] + env.reference.fault_drops[t],
                   sent,
                   env.board.cancels[t],
                   env.board.dropped[t],
                   drop_truncated,
                   env.reference.fault_drops[t],
                   drop_void,
                   rows,
                   rows_per * sent,
                   rows_per * (sent + partial),
                   compares,
                   lanes_per * sent,
                   lanes_per * (sent + partial)
                   ));
      env.log.check(64'(rows) >= rows_per * sent && 64'(rows) <= rows_per * (sent + partial),
                    $sformatf(
                    "ROWS[%0d] is %0d, expected %0d to %0d",
                    t,
                    rows,
                    rows_per * sent,
                    rows_per * (sent + partial)
                    ));
      env.log.check(
          64'(compares) >= lanes_per * sent && 64'(compares) <= lanes_per * (sent + partial),
          $sformatf(
          "COMPARES[%0d] is %0d, expected %0d to %0d",
          t,
          compares,
          lanes_per * sent,
          lanes_per * (sent + partial)
          ));
    end

    // Check that every kind of drop happened
    env.log.check(env.board.dropped[over] > 0, "testbench: no overflow drop");
    env.log.check(env.reference.drop_truncated[cut] > 0, "testbench: no truncated drop");
    env.log.check(env.reference.fault_drops[faulted] > 0, "testbench: no fault drop");
    env.log.check(
        env.board.voided[void_tenant] + env.board.voided[wide] > 0 &&
                        env.board.cancels[wide] + env.board.cancels[void_tenant] > 0,
        "testbench: no void drop or no cancel");
    env.log.check(env.reference.malformed > 0 && env.reference.truncated > 0,
                  "testbench: no malformed frame or truncated message");
    env.read_reg(env.tenant_reg(faulted, TenFault), value);
    env.log.check(value[31] && value[2:0] == 3'd4, $sformatf(
                  "FAULT[%0d] is 0x%08h, expected cause 4 latched", faulted, value));
  endtask

  // Token-bucket rate limits

  // Records of a tenant in any window of presentation cycles against the bucket: at most depth
  // records plus the tokens earned in the window, plus one for a partly filled token
  function int control_bucket_excess(ud_tb_rec records[$], int rate, int depth,
                                     output int worst_count, output longint worst_span);
    longint unsigned cycles[$];
    int excess = -1000000;
    foreach (records[i]) if (!records[i].tuser[3]) cycles.push_back(records[i].first_cycle);
    worst_count = 0;
    worst_span  = 0;
    for (int i = 0; i < cycles.size(); i++) begin
      for (int j = i; j < cycles.size(); j++) begin
        longint span = longint'(cycles[j] - cycles[i]);
        int allowed = depth + int'((span * rate) / 256) + 1;
        if (j - i + 1 - allowed > excess) begin
          excess = j - i + 1 - allowed;
          worst_count = j - i + 1;
          worst_span = span;
        end
      end
    end
    return excess;
  endfunction

  // One run from reset: a tenant on short messages at a limited rate beside a tenant inside its
  // share
  task control_bucket_run(bit limited, ud_field_table table_, ud_model models[NumTenants],
                          int limited_tenant, int free_tenant, int rate, int depth, bytes_t frames[$],
                          output longint latency_max, output ud_tb_rec free_records[$],
                          output ud_tb_rec limited_records[$]);
    int parts[NumTenants][6];
    parts[limited_tenant] = '{0, 7, 0, 3, 0, 255};
    parts[free_tenant] = '{8, 15, 4, 7, 256, 511};
    env.reset_dut(8);
    env.send_sync_frame(24);
    env.feed.wait_idle();
    env.feed.wire_carry = 0;
    env.write_field_table(table_);
    foreach (models[t]) begin
      if (models[t] == null) continue;
      env.setup_tenant(t, parts[t][0], parts[t][1], parts[t][2], parts[t][3], parts[t][4],
                       parts[t][5], 0, -1);
      for (int bank = 0; bank < NumBanks; bank++)
      for (int k = 0; k < 4; k++) env.write_wheel(bank, t + 8 * k, t, 1'b1);
      install(models[t], table_);
    end
    env.host.write(env.tenant_reg(limited_tenant, TenBucketRate), rate);
    env.host.write(env.tenant_reg(limited_tenant, TenBucketDepth), depth);
    env.expect_reg(env.tenant_reg(limited_tenant, TenBucketRate), rate, "BUCKET_RATE");
    env.expect_reg(env.tenant_reg(limited_tenant, TenBucketDepth), depth, "BUCKET_DEPTH");
    env.enable_tenant(free_tenant, 1'b1);
    if (limited) env.enable_tenant(limited_tenant, 1'b1);
    env.board.clear_latency();
    foreach (env.board.history[t]) env.board.history[t].delete();
    if (limited) env.log.info("run with the limited tenant");
    else env.log.info("run without the limited tenant");
    foreach (frames[i]) begin
      while (env.feed.pending.size() >= 2) @(posedge env.vif.clk);
      void'(env.send_frame(frames[i]));
    end
    env.drain();
    env.board.report_latency(1'b0);
    latency_max = longint'(env.board.latency_max[free_tenant]);
    free_records = env.board.history[free_tenant];
    limited_records = env.board.history[limited_tenant];
  endtask

  task test_bucket();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    bytes_t frames[$];
    ud_tb_rec free_records[2][$];
    ud_tb_rec limited_records[2][$];
    longint latency_max[2];
    int limited_tenant = 2;
    int free_tenant = 6;
    int rate = 32;
    int depth = 4;
    int features[$] = '{0, 1, 2, 3};
    int excess;
    int worst_count;
    longint worst_span;
    int records;
    longint span;
    int differ = 0;

    budget(62000);
    env.start();
    for (int y = 3; y <= 5; y += 2)
      for (int f = 0; f < 4; f++)
        table_.set_field(y, f, 2 + 4 * f, int'(rng.range(1, 2)), rng.chance(50), rng.chance(50));
    models[limited_tenant] = control_model(limited_tenant, 1 << 3, 3, '{0, 1, 2, 3}, 8'hFF, 3,
                                           features, table_, 0, 0, 0, 255);
    models[free_tenant] = control_model(free_tenant, 1 << 5, 4, '{4, 5, 6, 7}, 8'hFF, 3, features,
                                        table_, 8, 8, 256, 511);

    // Build short messages for the limited tenant and 64-byte ones for the other
    for (int n = 0; n < 70; n++) begin
      bytes_t payload;
      repeat (rng.range(
          4, 14
      )) begin
        if (rng.chance(80))
          control_append(payload, built_message(
                         table_, models[limited_tenant], 3, int'(rng.range(16, 24))));
        else control_append(payload, built_message(table_, models[free_tenant], 5, 64));
      end
      frames.push_back(payload);
    end
    env.board.overflow_ok[limited_tenant] = 1'b1;
    env.sink.ready_pct = 100;

    // Run alone, then beside the limited tenant, on the same frames
    for (int run = 0; run < 2; run++)
      control_bucket_run(run == 1, table_, models, limited_tenant, free_tenant, rate, depth, frames,
                         latency_max[run], free_records[run], limited_records[run]);

    // Compare the free tenant's records and latency
    env.log.check(free_records[0].size() == free_records[1].size() && free_records[0].size() > 0,
                  $sformatf(
                  "tenant %0d: %0d records alone, %0d beside the limited tenant",
                  free_tenant,
                  free_records[0].size(),
                  free_records[1].size()
                  ));
    for (int i = 0; i < free_records[0].size() && i < free_records[1].size(); i++)
      if (free_records[0][i].tdata != free_records[1][i].tdata ||
          free_records[0][i].tuser != free_records[1][i].tuser)
        differ++;
    env.log.check(differ == 0, $sformatf("tenant %0d: %0d records differ", free_tenant, differ));
    env.log.info($sformatf(
                 "tenant %0d: worst latency %0d alone, %0d beside the limited tenant (target %0d, isolation +2)",
                 free_tenant,
                 latency_max[0],
                 latency_max[1],
                 LatencyTarget
                 ));
    env.log.check(
        latency_max[1] <= latency_max[0] + 2 && latency_max[1] <= LatencyTarget, $sformatf(
        "tenant %0d: worst latency %0d beside the limited tenant", free_tenant, latency_max[1]));

    // Check the limited tenant against its bucket
    records = limited_records[1].size();
    env.log.check(records > 2, "testbench: the limited tenant sent no records");
    if (records > 2) begin
      span = longint'(limited_records[1][records-1].first_cycle - limited_records[1][0].first_cycle);
      excess = control_bucket_excess(limited_records[1], rate, depth, worst_count, worst_span);
      env.log.info($sformatf(
                   "tenant %0d: %0d records in %0d cycles, %0.4f per cycle against a rate of %0.4f, %0d dropped",
                   limited_tenant,
                   records,
                   span,
                   real'(records - 1) / real'(span),
                   real'(rate) / 256.0,
                   env.board.dropped[limited_tenant]
                   ));
      env.log.info($sformatf(
                   "tenant %0d: fullest window %0d records in %0d cycles, %0d over the bucket bound",
                   limited_tenant,
                   worst_count,
                   worst_span,
                   excess
                   ));
      env.log.check(excess <= 0, $sformatf(
                    "tenant %0d: %0d records in %0d cycles exceed depth %0d and rate %0d/256",
                    limited_tenant,
                    worst_count,
                    worst_span,
                    depth,
                    rate
                    ));

      // Expect nearly every token to be used, because the tenant stays backlogged
      env.log.check(longint'(records - 1) >= (span * rate) / 256 - 2, $sformatf(
                    "tenant %0d: %0d records in %0d cycles, fewer than the rate allows",
                    limited_tenant,
                    records,
                    span
                    ));
      env.log.check(env.board.dropped[limited_tenant] > 0,
                    "testbench: the limited tenant was never backlogged");
    end

    // Add gateway backpressure and bad frames
    env.log.info("part 3: gateway backpressure");
    env.sink.ready_pct = 40;
    for (int n = 0; n < 30; n++) begin
      bytes_t payload;
      repeat (rng.range(
          4, 12
      )) begin
        if (rng.chance(75))
          control_append(payload, built_message(
                         table_, models[limited_tenant], 3, int'(rng.range(16, 40))));
        else control_append(payload, built_message(table_, models[free_tenant], 5, 64));
      end
      void'(env.send_frame(payload, n % 10 == 9));
    end
    env.drain(8000);

    // Send bad frames at one token in 256 cycles, whose cancels the bucket must not hold
    env.log.info("part 4: cancels of a bad frame at a rate of one record in 256 cycles");
    env.sink.ready_pct = 100;
    env.host.write(env.tenant_reg(limited_tenant, TenBucketRate), 1);
    env.host.write(env.tenant_reg(limited_tenant, TenBucketDepth), 1);
    repeat (600) @(posedge env.vif.clk);
    for (int n = 0; n < 4; n++) begin
      bytes_t payload;
      int first = env.board.history[limited_tenant].size();
      int cancels = 0;
      longint unsigned last_beat;
      longint unsigned slowest = 0;
      ud_tb_frame frame;
      repeat (10) control_append(payload, built_message(table_, models[limited_tenant], 3, 24));
      frame = env.send_frame(payload, 1'b1);
      env.drain(2000);
      last_beat = frame.beat_cycle[frame.beat_cycle.size()-1];
      for (int i = first; i < env.board.history[limited_tenant].size(); i++) begin
        ud_tb_rec rec = env.board.history[limited_tenant][i];
        if (!rec.tuser[3]) continue;
        cancels++;
        if (rec.first_cycle > last_beat && rec.first_cycle - last_beat > slowest)
          slowest = rec.first_cycle - last_beat;
      end
      env.log.info(
          $sformatf(
          "bad frame %0d: %0d cancels, the last %0d cycles after the tlast beat", n, cancels, slowest
          ));
      env.log.check(slowest <= 64, $sformatf(
                    "bad frame %0d: a cancel came %0d cycles after the tlast beat, held by the bucket",
                    n,
                    slowest
                    ));
      env.log.check(cancels > 0, "testbench: no decision of the bad frame was sent");
      repeat (300) @(posedge env.vif.clk);
    end
    env.check_counters('{limited_tenant, free_tenant});
    env.log.check(env.board.dropped[free_tenant] == 0, "the free tenant lost records");
  endtask

  // An APB write whose setup phase falls in reset is refused in its access phase

  task test_reset_apb_setup();
    ud_field_table table_ = new();
    ud_model model;
    bytes_t messages[$];
    int types[$];
    int t = 3;
    bit ready;
    bit error;

    budget(15000);
    bring_up();
    table_.randomize_table(rng, 100);
    for (int phase = 1; phase <= 2; phase++) begin
      env.log.info($sformatf("phase %0d: load and traffic", phase));
      setup_single(t, table_);
      model = new();
      model.generate_random(rng, table_, t, 0, 8, 4, 0, 31, 0, 15, 0, 511, 1'b0);
      install(model, table_);
      types.delete();
      for (int y = 0; y < NumTypes; y++) if (model.type_mask[y]) types.push_back(y);
      messages.delete();
      for (int n = 0; n < 120; n++)
      messages.push_back(
          built_message(
          table_, model, types[rng.range(0, 32'(types.size()-1))], int'(rng.range(64, 120))));
      env.sink.ready_pct = 80;
      env.send_messages(messages, 800);
      if (phase == 2) break;

      // Reset in mid-traffic
      while (env.sink.records < 40) @(posedge env.vif.clk);
      env.feed.flush();
      env.assert_reset();
      repeat (rng.range(3, 8)) @(posedge env.vif.clk);

      // Drive the setup phase at the last edge in reset and the access phase after it
      fork
        env.release_reset();
        begin
          env.vif.apb_psel    <= 1'b1;
          env.vif.apb_penable <= 1'b0;
          env.vif.apb_pwrite  <= 1'b1;
          env.vif.apb_paddr   <= ApbAddrW'(RegIrqMask);
          env.vif.apb_pwdata  <= 32'h0000_00FF;
          env.vif.apb_pstrb   <= 4'hF;
          @(posedge env.vif.clk);
          env.vif.apb_penable <= 1'b1;
          @(posedge env.vif.clk);
          ready = env.vif.apb_pready === 1'b1 && env.vif.rst_n === 1'b1;
          error = env.vif.apb_pslverr === 1'b1;
          env.vif.apb_psel    <= 1'b0;
          env.vif.apb_penable <= 1'b0;
        end
      join
      env.log.info($sformatf(
                   "access phase in the first cycle after reset: pready %0b pslverr %0b", ready, error
                   ));
      env.log.check(ready && error, $sformatf(
                    "APB write with its setup phase in reset: pready %0b pslverr %0b, expected both high",
                    ready,
                    error
                    ));
      env.note_sync_frame();
      env.feed.wait_idle();
      env.expect_reg(RegIrqMask, 0, "IRQ_MASK after a write whose setup phase was in reset");
    end
    finish_traffic('{t});
  endtask
