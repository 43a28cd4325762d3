  // Release checks

  // Every tenant at its share with a table load and a bad frame

  bit release_running;
  bit release_loading;
  int release_loads;

  // Fill the rows of a tenant that its model leaves free, again and again while the traffic runs
  task release_load(ud_model model, int row_lo, int row_hi, int features[$]);
    longint unsigned addr[$];
    longint unsigned data[$];
    int slot_lo = model.trees[0].tree_slot();

    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = row_lo; row <= row_hi; row++) begin
        if (row >= model.row_first[bank] && row < model.row_first[bank] + model.row_count[bank])
          continue;
        for (int lane = 0; lane < RefNumLanes; lane++) begin
          int feature = features[rng.range(0, 32'(features.size()-1))];
          addr.push_back(64'(8 * lane));
          data.push_back(ud_row::node_word(rng.next(), feature, 1, 0));
        end
        addr.push_back(64'h08000 + 64'(8 * (32 * bank + row)));
        data.push_back(64'(5'b10000 | slot_lo));
      end
    end

    while (release_running) begin
      env.host.load_tables(addr, data);
      release_loads++;
    end
    release_loading = 1'b0;
  endtask

  task test_release_share();
    ud_field_table table_ = new();
    ud_model models[NumTenants];
    int tenants[$];
    int features[$];
    bytes_t frames[$];
    int msg_type = 11;
    int frame_messages = MaxPayload / 64;
    int frame_count = 24;
    int bad_index = 9;
    int load_tenant = 6;

    budget(200000);
    bring_up();
    fields_at(table_, msg_type, '{2, 9, 16, 23, 30, 37, 44, 51}, features);
    env.write_field_table(table_);

    // Rows 4t to 4t + 3, tree slots 2t and 2t + 1 and wheel slot t of every eight in every bank,
    // and one full row per bank
    for (int t = 0; t < NumTenants; t++) begin
      ud_model model = blank_model(t, msg_type, int'(rng.range(2, 8)));
      setup_partition(t, 4 * t, 4 * t + 3, 2 * t, 2 * t + 1, 64 * t, 64 * t + 63);
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int slot = t; slot < 32; slot += 8) env.write_wheel(bank, slot, t, 1'b1);
        bank_pair(model, table_, bank, 2 * t, 32, features);
      end
      void'(model.layout(table_, 4 * t, 4 * t + 3, 64 * t, 64 * t + 63, rng));
      for (int bank = 0; bank < NumBanks; bank++)
      env.log.check(model.row_count[bank] == 1 && model.bank_rows[bank][0].nlanes == 32, $sformatf(
                    "testbench: tenant %0d bank %0d is not one full row", t, bank));
      install(model, table_);
      models[t] = model;
      tenants.push_back(t);
    end
    foreach (tenants[k]) env.enable_tenant(tenants[k], 1'b1);

    // 64-byte messages subscribed by every tenant, back to back in full payloads
    for (int f = 0; f < frame_count; f++) begin
      bytes_t payload;
      for (int m = 0; m < frame_messages; m++) begin
        bytes_t message = built_message(table_, models[(f+m)%NumTenants], msg_type, 64);
        foreach (message[j]) payload.push_back(message[j]);
      end
      frames.push_back(payload);
    end
    env.sink.ready_pct = 100;
    env.log.info($sformatf(
                 "%0d frames of %0d messages for %0d tenants, frame %0d closes bad, rows of tenant %0d load meanwhile",
                 frame_count,
                 frame_messages,
                 NumTenants,
                 bad_index,
                 load_tenant
                 ));

    // Load tables while the frames run
    release_running = 1'b1;
    release_loading = 1'b1;
    release_loads   = 0;
    fork
      release_load(models[load_tenant], 4 * load_tenant, 4 * load_tenant + 3, features);
    join_none

    // Pause after the bad frame, because the output runs full at line rate and its cancels
    // would otherwise back up into overflow drops
    foreach (frames[f]) begin
      void'(env.send_frame(frames[f], f == bad_index));
      if (f == bad_index) begin
        env.feed.wait_idle();
        repeat (400) @(posedge env.vif.clk);
      end
      if (f % 8 == 7) env.log.info($sformatf("%0d frames queued", f + 1));
    end
    env.feed.wait_idle();
    release_running = 1'b0;
    while (release_loading) @(posedge env.vif.clk);
    env.log.info($sformatf("traffic done, %0d table loads of tenant %0d", release_loads, load_tenant
                 ));
    env.log.check(release_loads > 1, "testbench: the table load did not overlap the traffic");

    // Records, counters and rows against the reference model
    finish_traffic(tenants);
    foreach (models[t]) check_row_counters(models[t]);
    env.board.report_latency(1'b0);
    foreach (tenants[k]) begin
      int t = tenants[k];
      env.log.check(env.board.cancels[t] > 0 && env.board.dropped[t] == 0, $sformatf(
                    "tenant %0d: %0d cancels and %0d overflow drops, expected some and none",
                    t,
                    env.board.cancels[t],
                    env.board.dropped[t]
                    ));
    end
  endtask
