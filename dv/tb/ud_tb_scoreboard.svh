// Record scoreboard

class ud_tb_exp;
  ud_exp_rec rec;
  int frame_id;
  bit frame_bad;
endclass

class ud_tb_scoreboard;
  ud_tb_log log;
  ud_tb_feed feed;

  ud_tb_exp expected[NumTenants][$];
  ud_tb_exp cancel_due[NumTenants][$];

  // Results per tenant
  longint unsigned matched[NumTenants];
  longint unsigned decisions[NumTenants];
  longint unsigned cancels[NumTenants];
  longint unsigned voided[NumTenants];
  longint unsigned dropped[NumTenants];
  longint unsigned bad_after_last[NumTenants];
  longint unsigned latency_max[NumTenants];
  longint unsigned latency_sum[NumTenants];
  longint unsigned latency_count[NumTenants];

  // Overflow drops are legal past the throughput target, for all or for single tenants
  bit allow_overflow;
  bit overflow_ok[NumTenants];
  bit print_latency;

  // Every record seen, per tenant, until the test clears it
  ud_tb_rec history[NumTenants][$];

  function new(ud_tb_log log, ud_tb_feed feed);
    this.log  = log;
    this.feed = feed;
  endfunction

  function void add(ud_exp_rec recs[$], int frame_id, bit frame_bad);
    foreach (recs[i]) begin
      ud_tb_exp item = new();
      item.rec       = recs[i];
      item.frame_id  = frame_id;
      item.frame_bad = frame_bad;
      if (recs[i].tenant < 0 || recs[i].tenant >= NumTenants) begin
        log.error($sformatf("scoreboard: reference record for tenant %0d", recs[i].tenant));
        continue;
      end
      expected[recs[i].tenant].push_back(item);
    end
  endfunction

  // Forget what a reset threw away
  function void flush();
    foreach (expected[t]) begin
      expected[t].delete();
      cancel_due[t].delete();
      matched[t] = 0;
      bad_after_last[t] = 0;
      decisions[t] = 0;
      cancels[t] = 0;
      voided[t] = 0;
      dropped[t] = 0;
    end
  endfunction

  function bit may_drop(int tenant);
    return allow_overflow || overflow_ok[tenant];
  endfunction

  function int outstanding();
    int count = 0;
    foreach (expected[t]) count += expected[t].size() + cancel_due[t].size();
    return count;
  endfunction

  static function bit [23:0] seq_of(ud_exp_rec rec);
    bit [DecW-1:0] data = rec.tdata();
    return data[63:40];
  endfunction

  static function string exp_image(ud_exp_rec rec);
    return record_image(DecDestW'(rec.tenant), rec.tdata(), rec.tuser());
  endfunction

  function bit same(ud_tb_rec got, ud_exp_rec rec);
    return got.tdata == rec.tdata() && got.tuser == rec.tuser() && got.tdest == rec.tenant &&
        got.tlast == 1'b1;
  endfunction

  function void measure(ud_tb_rec got, ud_tb_exp item);
    int tenant = item.rec.tenant;
    int beat = int'(item.rec.frame_byte_last_ref / FeedBytes);
    ud_tb_frame frame;
    longint unsigned latency;
    if (!feed.frames.exists(item.frame_id)) return;
    frame = feed.frames[item.frame_id];
    if (beat >= frame.beat_cycle.size() || frame.beat_cycle[beat] > got.first_cycle) begin
      log.error($sformatf(
                "scoreboard: record presented before its last referenced byte: %s", got.image()));
      return;
    end
    latency = got.first_cycle - frame.beat_cycle[beat];
    got.latency = longint'(latency);
    if (print_latency)
      log.info($sformatf(
               "latency %0d: seq %0d of frame %0d, last referenced byte %0d",
               latency,
               item.rec.seq,
               item.frame_id,
               item.rec.frame_byte_last_ref
               ));
    latency_count[tenant]++;
    latency_sum[tenant] += latency;
    if (latency > latency_max[tenant]) latency_max[tenant] = latency;
  endfunction

  function void observe(ud_tb_rec got);
    int tenant = got.tdest;
    bit [23:0] seq = got.tdata[63:40];

    history[tenant].push_back(got);
    if (got.tlast !== 1'b1) log.error($sformatf("scoreboard: tlast low on %s", got.image()));
    if (!got.tuser[3]) decisions[tenant]++;

    // Cancel of an earlier decision of a bad frame
    if (got.tuser[3]) begin
      ud_tb_exp item;
      if (cancel_due[tenant].size() == 0) begin
        log.error($sformatf("scoreboard: unexpected cancel %s", got.image()));
        return;
      end
      item = cancel_due[tenant].pop_front();
      got.frame_id = item.frame_id;
      got.expected = item.rec;
      if (got.tdata != {seq_of(item.rec), 40'd0} || got.tuser != 6'b001000)
        log.error($sformatf(
                  "scoreboard: cancel %s, expected cancel of %s", got.image(), exp_image(item.rec)
                  ));
      cancels[tenant]++;
      return;
    end

    // Find the decision by sequence number, skipping what was dropped before it
    begin
      int found = -1;
      ud_tb_exp item;
      foreach (expected[tenant][i]) begin
        if (seq_of(expected[tenant][i].rec) == seq) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        log.error($sformatf("scoreboard: unexpected record %s", got.image()));
        return;
      end
      repeat (found) skip(tenant, expected[tenant].pop_front());
      item = expected[tenant].pop_front();
      got.frame_id = item.frame_id;
      got.expected = item.rec;
      if (item.frame_bad) begin
        cancel_due[tenant].push_back(item);
        if (after_last_beat(got, item)) bad_after_last[tenant]++;
      end

      if (!same(got, item.rec)) begin
        log.error($sformatf(
                  "scoreboard: mismatch\n    observed %s\n    expected %s",
                  got.image(),
                  exp_image(
                      item.rec
                  )
                  ));
        return;
      end
      log.checks++;
      matched[tenant]++;
      measure(got, item);
    end
  endfunction

  // Whether a decision of a bad frame was first shown after the tlast beat was taken
  function bit after_last_beat(ud_tb_rec got, ud_tb_exp item);
    ud_tb_frame frame;
    if (!feed.frames.exists(item.frame_id)) return 1'b0;
    frame = feed.frames[item.frame_id];
    return frame.sent && got.first_cycle > frame.beat_cycle[$];
  endfunction

  // Count decisions that can no longer come as drops, once traffic has drained
  function void settle();
    foreach (expected[t]) begin
      while (expected[t].size() != 0 &&
             (expected[t][0].frame_bad || may_drop(t))) skip(t, expected[t].pop_front());
    end
  endfunction

  // An expected decision that did not come may only be a counted drop
  function void skip(int tenant, ud_tb_exp item);
    if (item.frame_bad) begin
      voided[tenant]++;
    end else if (may_drop(tenant)) begin
      dropped[tenant]++;
    end else begin
      log.error($sformatf("scoreboard: record missing: %s", exp_image(item.rec)));
    end
  endfunction

  // Every expected record must have arrived
  function void final_check();
    settle();
    foreach (expected[t]) begin
      log.check(expected[t].size() == 0, $sformatf(
                "scoreboard: %0d records of tenant %0d never arrived, first %s",
                expected[t].size(),
                t,
                expected[t].size() ? exp_image(
                    expected[t][0].rec
                ) : ""
                ));
      log.check(cancel_due[t].size() == 0, $sformatf(
                "scoreboard: %0d cancels of tenant %0d never arrived", cancel_due[t].size(), t));
    end
  endfunction

  function void clear_latency();
    foreach (latency_count[t]) begin
      latency_count[t] = 0;
      latency_sum[t]   = 0;
      latency_max[t]   = 0;
    end
  endfunction

  function void report_latency(bit enforce);
    foreach (latency_count[t]) begin
      if (latency_count[t] == 0) continue;
      log.info($sformatf(
               "latency tenant %0d: %0d records, max %0d, mean %0.2f cycles (target %0d)",
               t,
               latency_count[t],
               latency_max[t],
               real'(latency_sum[t]) / real'(latency_count[t]),
               LatencyTarget
               ));
      if (enforce)
        log.check(latency_max[t] <= LatencyTarget, $sformatf(
                  "latency of tenant %0d is %0d cycles, above the target of %0d",
                  t,
                  latency_max[t],
                  LatencyTarget
                  ));
    end
  endfunction
endclass
