// Scheduler unit testbench

module tb_ud_sched;
  import ud_pkg::*;
  import ud_sched_tb_pkg::*;

  localparam int unsigned DrainLimit = 60000;
  localparam int unsigned QuietCycles = 64;
  localparam int unsigned FaultCommit = 600;
  localparam int FitWindow = 8;
  localparam int FitTrees = 2;
  localparam int FitDelay = 3;
  // A grant seen in cycle g merges in g + 2, so its context can be offered from g + 3, four
  // cycles after the arbiter's decision
  localparam int OfferDelay = 4;
  localparam int SlotHistory = 1024;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design ports
  ud_ing_t                              ing;
  ud_tenant_cfg_t                       tenant_cfg   [NumTenants];
  ud_desc_t                             desc         [NumTenants] [2];
  ud_wheel_bank_t                       wheel        [  NumBanks];
  ud_row_wr_t                           row_wr;
  logic                                 row_wr_ready;
  logic           [  NumBanks-1:0]      host_claim;
  ud_grant_t                            grant        [  NumBanks];
  ud_fvec_t                             opvec        [NumTenants] [2];
  ud_merge_t                            merge        [  NumBanks];
  ud_alloc_t                            alloc        [NumTenants];
  ud_score_req_t                        score_req    [NumTenants];
  logic           [NumTenants-1:0]      score_ready;
  ud_release_t                          release_ctx;
  logic           [NumTenants-1:0]      out_credit;
  logic           [NumTenants-1:0]      backlogged;
  logic           [NumTenants-1:0]      queued;
  logic           [NumTenants-1:0][1:0] slot_busy;
  ud_fault_t                            fault;
  ud_sched_evt_t                        evt          [NumTenants];

  ud_sched #(
      .ing_t      (ud_ing_t),
      .grant_t    (ud_grant_t),
      .merge_t    (ud_merge_t),
      .score_req_t(ud_score_req_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ing_i         (ing),
      .tenant_cfg_i  (tenant_cfg),
      .desc_i        (desc),
      .wheel_i       (wheel),
      .row_wr_i      (row_wr),
      .row_wr_ready_i(row_wr_ready),
      .host_claim_i  (host_claim),
      .grant_o       (grant),
      .opvec_o       (opvec),
      .merge_i       (merge),
      .alloc_o       (alloc),
      .score_req_o   (score_req),
      .score_ready_i (score_ready),
      .release_i     (release_ctx),
      .out_credit_i  (out_credit),
      .backlogged_o  (backlogged),
      .queued_o      (queued),
      .slot_busy_o   (slot_busy),
      .fault_o       (fault),
      .evt_o         (evt)
  );

  // Test state
  test_cfg_t tc;
  rng_c rng;
  msg_c msgs[$];
  beat_c beats[$];
  int beat_pos;
  longint cycle;
  int errors;
  longint checks;
  int field_off[NumTypes][NumFields];
  int field_width[NumTypes][NumFields];
  logic [NumFields-1:0] row_mask[NumBanks][NumRows];
  int row_lanes[NumBanks][NumRows];
  ud_row_wr_t row_writes[$];
  ud_grant_t grant_d1[NumBanks];
  ud_grant_t grant_d2[NumBanks];
  bit own_d1[NumBanks];
  bit free_d1[NumBanks];
  logic [NumBanks-1:0] claim_d1;
  logic [NumBanks-1:0] claim_d2;
  logic [NumTenants-1:0] backlogged_d1;
  longint wheel_moves;
  int slot_d1;
  int slot_seen[SlotHistory];
  int owner_claims;
  int shared_claims;

  // Count the wheel moves since reset, which give the slot of the current decision. A claim in
  // any bank holds every bank's wheel, so one count serves all of them.
  always @(posedge clk) wheel_moves <= rst_n ? wheel_moves + longint'(host_claim == '0) : 0;

  // Per tenant
  int ctx_seq[NumTenants][NumContexts];
  logic [NumContexts-1:0] unreleased[NumTenants];
  int fewest_slots[NumTenants][NumBanks];
  longint model_cycle[NumTenants][2];
  logic [NumBanks-1:0][NumSlots-1:0] ctx_trees[NumTenants][NumContexts];
  longint last_admitted[NumTenants];
  longint last_settle[NumTenants];
  int inflight[NumTenants];
  int admitted_count[NumTenants];
  int token_count[NumTenants];
  int at_once_evt[NumTenants];
  int fault_owed[NumTenants];
  longint credit_short[NumTenants];
  int unsigned retire_order[NumTenants][$];
  int scoring_slot[NumTenants][2];
  int sub_evt[NumTenants];
  int overflow_evt[NumTenants];
  int truncated_evt[NumTenants];
  int fault_evt[NumTenants];
  int void_evt[NumTenants];
  longint rows_evt[NumTenants];
  longint compares_evt[NumTenants];
  longint rows_expected[NumTenants];
  longint compares_expected[NumTenants];
  int sub_model[NumTenants];
  int truncated_model[NumTenants];
  int ctx_release[NumTenants][$];
  longint release_due[NumTenants][$];
  longint credit_due[NumTenants][$];
  int release_next;
  int dual_starts;
  int dual_dones;
  int latency_checked;
  int latency_worst;
  int inflight_worst;
  int urgent_admits;
  int urgent_offers;
  int refused_offers;
  int refused_rows;
  int refused_trees;
  int refused_tokens;
  int refused_behind;
  int refused_same;
  int deficit_grants;
  int timed_offers;
  int own_offers;
  int free_offers;
  int deficit_offers;
  int held_offers;
  int held_cycles;
  int dropped_urgency;
  int unchecked_offers;
  int urgent_total;
  int refused_total;
  int refused_tokens_total;
  int refused_behind_total;
  int parallel_cycles;

  // Per tenant and bank
  int bank_seq[NumTenants][NumBanks];
  longint bank_last[NumTenants][NumBanks];
  int bank_grants[NumBanks];
  int bank_idle[NumBanks];
  int bank_switches[NumBanks];

  // Fault and commit control
  int fault_tenant;
  int fault_bank;
  int fault_row;
  int faults_seen;
  longint fault_cycle;
  longint recover_cycle;
  int commit_tenant;
  int commit_stage;
  int commits_done;

  // Report a failed check
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("  ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Build the field table
  function automatic void make_fields();
    for (int y = 0; y < NumTypes; y++) begin
      for (int f = 0; f < NumFields; f++) begin
        field_off[y][f]   = rng.range(tc.min_offset, tc.max_offset);
        field_width[y][f] = rng.range(1, 4);
      end
    end
  endfunction

  // Build one model in the given rows of every bank
  function automatic void make_model(int t, int s, int base, int size, bit bad);
    logic [NumFields-1:0] pool;
    logic [NumFields-1:0] fm;
    int count;
    pool = '0;
    for (int i = 0; i < tc.pool_fields; i++) pool[rng.range(0, NumFields-1)] = 1'b1;
    desc[t][s] = '0;
    fm = '0;
    for (int b = 0; b < NumBanks; b++) begin
      count = rng.range(tc.exact_rows ? tc.max_rows : tc.min_rows,
                        (size < tc.max_rows) ? size : tc.max_rows);
      if (b == 0 && tc.first_bank_rows != 0) count = tc.first_bank_rows;
      if (tc.split_banks && b % 2 != s) count = 0;
      if (bad && b == 0 && count == 0) count = 1;

      // Fit the rows to the tenant's slots, in a mix except in bank 0 for tenant 2 of every four
      if (tc.fit || tc.fit_mix) begin
        if (count > fewest_slots[t][b]) count = fewest_slots[t][b];
      end
      if (tc.fit_mix && t % 4 == 2 && b == 0) count = fewest_slots[t][b] + 1;
      desc[t][s].rows[b].first = RowW'(base + rng.range(0, size - count));
      desc[t][s].rows[b].count = RowCountW'(count);
      desc[t][s].trees[b] = NumSlots'(rng.next());

      // Fit the trees likewise, in a mix except in bank 0 for tenant 3 of every four
      if (tc.fit || tc.fit_mix) desc[t][s].trees[b] = trim_trees(desc[t][s].trees[b]);
      if (tc.fit_mix && t % 4 == 3 && b == 0) desc[t][s].trees[b] |= NumSlots'(5'b10101);
      for (int r = 0; r < count; r++) begin
        int row;
        logic [NumFields-1:0] mask;
        row  = int'(desc[t][s].rows[b].first) + r;
        mask = '0;
        do begin
          for (int i = 0; i < rng.range(1, 3); i++) begin
            int f;
            f = rng.range(0, NumFields - 1);
            if (pool[f]) mask[f] = 1'b1;
          end
        end while (mask == '0);
        row_mask[b][row]  = mask;
        row_lanes[b][row] = rng.range(1, NumLanes);
        fm |= mask;
      end
    end
    desc[t][s].feature_mask = fm;
    desc[t][s].type_mask = '0;
    for (int y = 0; y < NumTypes; y++) desc[t][s].type_mask[y] = rng.chance(tc.type_pct);
    if (desc[t][s].type_mask == '0) desc[t][s].type_mask[rng.range(0, NumTypes-1)] = 1'b1;
    desc[t][s].nout = 1;

    // Make one row read a field the model does not name
    if (bad) begin
      int f;
      f = 0;
      while (fm[f]) f++;
      fault_bank = 0;
      fault_row = int'(desc[t][s].rows[0].first) + int'(desc[t][s].rows[0].count) - 1;
      row_mask[0][fault_row][f] = 1'b1;
    end

    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < int'(desc[t][s].rows[b].count); r++) begin
        ud_row_wr_t wr;
        int row;
        row = int'(desc[t][s].rows[b].first) + r;
        wr = '0;
        wr.valid = 1'b1;
        wr.bank = BankW'(b);
        wr.row = RowW'(row);
        wr.feature_mask = row_mask[b][row];
        for (int l = 0; l < row_lanes[b][row]; l++) begin
          wr.nodes[l].valid   = 1'b1;
          wr.nodes[l].feature = FeatW'(l);
        end
        row_writes.push_back(wr);
      end
    end
  endfunction

  // Pack messages into one frame and cut it into beats
  function automatic void make_frame(int frame_index, ref int unsigned seq);
    int payload;
    int pos;
    int first;
    int beat_count;
    bit bad;
    int starts[$];
    int ends[$];
    payload = rng.range(tc.min_payload, tc.max_payload);
    pos = 0;
    first = msgs.size();
    bad = rng.chance(tc.bad_pct);
    while (payload - pos >= 2) begin
      msg_c m;
      int   len;
      int   end_byte;
      len = rng.chance(tc.short_pct) ? rng.range(2, 7) : rng.range(tc.min_len, tc.max_len);

      // A beat has room for one message starting after its byte 0
      if (pos % 8 >= 1 && pos % 8 <= 6 && (pos + len) / 8 == pos / 8 && (pos + len) % 8 >= 1
          && (pos + len) % 8 <= 6) begin
        len = 8 - pos % 8;
      end
      end_byte = (pos + len < payload) ? pos + len : payload;
      m = new();
      m.seq = seq++;
      m.frame_tag = frame_index % 65536;
      m.msg_no = msgs.size() - first;
      m.mtype = rng.range(0, NumTypes - 1);
      m.start_beat = (pos + 1) / 8;
      m.done_beat = (end_byte - 1) / 8;
      m.bad_frame = bad;
      for (int f = 0; f < NumFields; f++) begin
        int last;
        last = pos + field_off[m.mtype][f] + field_width[m.mtype][f] - 1;
        if (last < end_byte) begin
          m.land_beat[f] = (last / 8 > m.start_beat) ? last / 8 : m.start_beat;
        end else begin
          m.absent[f] = 1'b1;
        end
      end
      msgs.push_back(m);
      starts.push_back(pos);
      ends.push_back(end_byte);
      pos += len;
    end

    // Lane 0 owns byte 0 of the beat, lane 1 starts later in it
    beat_count = (payload + 7) / 8;
    for (int k = 0; k < beat_count; k++) begin
      beat_c bt;
      bt = new();
      bt.beat = k;
      for (int i = 0; i < starts.size(); i++) begin
        msg_c m;
        m = msgs[first+i];
        if (starts[i] <= 8 * k && ends[i] > 8 * k) begin
          bt.msg[0]   = first + i;
          bt.start[0] = m.start_beat == k;
          bt.done[0]  = m.done_beat == k;
        end else if (starts[i] > 8 * k && starts[i] % 8 != 7 && starts[i] < 8 * k + 8) begin
          bt.msg[1]   = first + i;
          bt.start[1] = 1'b1;
          bt.done[1]  = m.done_beat == k;
        end
      end
      if (k == beat_count - 1) begin
        bt.close = 1'b1;
        bt.bad = bad;
        bt.frame_tag = frame_index % 65536;
      end
      beats.push_back(bt);
      if (k != beat_count - 1 && rng.chance(tc.gap_pct)) begin
        repeat (rng.range(
            1, 3
        )) begin
          beat_c idle;
          idle = new();
          beats.push_back(idle);
        end
      end
    end
    repeat (rng.range(
        tc.min_frame_gap, tc.frame_gap
    )) begin
      beat_c idle;
      idle = new();
      beats.push_back(idle);
    end
  endfunction

  // Set up tenants, models, wheels and the feed
  function automatic void setup();
    int unsigned seq;
    int region;
    rng = new(tc.seed);
    msgs.delete();
    beats.delete();
    row_writes.delete();
    beat_pos = 0;
    errors = 0;
    checks = 0;
    faults_seen = 0;
    fault_cycle = -1;
    recover_cycle = -1;
    fault_tenant = tc.fault ? 0 : -1;
    commit_tenant = -1;
    commit_stage = 0;
    commits_done = 0;
    release_next = 0;
    dual_starts = 0;
    dual_dones = 0;
    latency_checked = 0;
    latency_worst = 0;
    inflight_worst = 0;
    urgent_admits = 0;
    urgent_offers = 0;
    refused_offers = 0;
    refused_rows = 0;
    refused_trees = 0;
    refused_tokens = 0;
    refused_behind = 0;
    refused_same = 0;
    deficit_grants = 0;
    timed_offers = 0;
    own_offers = 0;
    free_offers = 0;
    deficit_offers = 0;
    held_offers = 0;
    held_cycles = 0;
    dropped_urgency = 0;
    unchecked_offers = 0;
    parallel_cycles = 0;
    foreach (slot_seen[i]) slot_seen[i] = -1;
    make_fields();

    // Build the wheels ahead of the models, which can be shaped to them. With a stride, tenant t
    // owns the slots i with i mod stride = t and the other slots are free. An idle owner, the last
    // tenant, takes the middle slot of every stride.
    for (int b = 0; b < NumBanks; b++) begin
      for (int i = 0; i < WheelSlots; i++) begin
        wheel[b][i].valid  = tc.wheel;
        wheel[b][i].tenant = TenantW'(i % tc.tenants);
        if (tc.slot_stride != 0) begin
          wheel[b][i].valid  = tc.wheel && (i % tc.slot_stride < tc.tenants);
          wheel[b][i].tenant = TenantW'(i % tc.slot_stride);
          if (tc.idle_owner && i % tc.slot_stride == tc.slot_stride / 2) begin
            wheel[b][i].valid  = tc.wheel;
            wheel[b][i].tenant = TenantW'(NumTenants - 1);
          end
        end

        // Swap the slots of tenants 2 and 3 in every odd bank, which leaves their counts alone
        if (tc.skew_wheel && b % 2 == 1 && wheel[b][i].valid) begin
          if (wheel[b][i].tenant inside {2, 3}) wheel[b][i].tenant = 5 - wheel[b][i].tenant;
        end
      end
    end
    for (int t = 0; t < NumTenants; t++) begin
      for (int b = 0; b < NumBanks; b++) fewest_slots[t][b] = fewest_owned(t, b);
    end

    region = NumRows / tc.tenants;
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t] = '0;
      desc[t][0] = '0;
      desc[t][1] = '0;
      model_cycle[t] = '{-1, -1};
      last_admitted[t] = -1;
      last_settle[t] = -1;
      inflight[t] = 0;
      admitted_count[t] = 0;
      token_count[t] = 0;
      at_once_evt[t] = 0;
      fault_owed[t] = 0;
      credit_short[t] = -1;
      retire_order[t].delete();
      scoring_slot[t] = '{0, 0};
      sub_evt[t] = 0;
      overflow_evt[t] = 0;
      truncated_evt[t] = 0;
      fault_evt[t] = 0;
      void_evt[t] = 0;
      rows_evt[t] = 0;
      compares_evt[t] = 0;
      rows_expected[t] = 0;
      compares_expected[t] = 0;
      sub_model[t] = 0;
      truncated_model[t] = 0;
      ctx_release[t].delete();
      release_due[t].delete();
      credit_due[t].delete();
      unreleased[t] = '0;
      for (int k = 0; k < NumContexts; k++) begin
        ctx_seq[t][k]   = -1;
        ctx_trees[t][k] = '0;
      end
      for (int b = 0; b < NumBanks; b++) begin
        bank_seq[t][b]  = -1;
        bank_last[t][b] = -1;
      end
      if (t < tc.tenants) begin
        tenant_cfg[t].enable = 1'b1;
        tenant_cfg[t].model_valid = 1'b1;
        tenant_cfg[t].model_slot = 1'b0;
        tenant_cfg[t].weight = WeightW'(rng.range(1, 4));
        make_model(t, 0, t * region, region / 2, 1'b0);
        make_model(t, 1, t * region + region / 2, region / 2, t == fault_tenant);
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      grant_d1[b] = '0;
      grant_d2[b] = '0;
      own_d1[b] = 1'b0;
      free_d1[b] = 1'b0;
      bank_grants[b] = 0;
      bank_idle[b] = 0;
      bank_switches[b] = 0;
    end
    claim_d1 = '0;
    claim_d2 = '0;
    backlogged_d1 = '0;
    slot_d1 = 0;
    owner_claims = 0;
    shared_claims = 0;
    seq = 0;
    for (int i = 0; i < tc.frames; i++) make_frame(i, seq);
  endfunction

  // Build the ingress update of one message lane
  function automatic ud_msg_t lane_update(int id, int k, bit start, bit done);
    ud_msg_t u;
    msg_c m;
    m = msgs[id];
    u = '0;
    u.valid = 1'b1;
    u.start = start;
    u.done = done;
    u.mtype = TypeW'(m.mtype);
    u.seq = m.seq;
    u.frame_tag = FrameTagW'(m.frame_tag);
    u.msg_no = MsgNoW'(m.msg_no);
    for (int f = 0; f < NumFields; f++) begin
      u.vec.key[f] = key_of(m.seq, f);
      if (m.land_beat[f] >= 0 && m.land_beat[f] <= k) begin
        u.vec.landed[f] = 1'b1;
        u.vec.known[f]  = 3'd4;
        if (m.land_cycle[f] < 0) m.land_cycle[f] = cycle;
      end
    end
    if (done) begin
      u.absent = m.absent;
      m.done_cycle = cycle;
    end
    return u;
  endfunction

  // Predict subscriptions at a message start
  function automatic void subscribe(int id);
    msg_c m;
    m = msgs[id];
    for (int t = 0; t < NumTenants; t++) begin
      bit s;
      s = tenant_cfg[t].model_slot;
      m.slot[t] = s;
      // A faulted tenant still subscribes, and drops the message
      m.sub[t] = tenant_cfg[t].enable && tenant_cfg[t].model_valid && desc[t][s].type_mask[m.mtype];
      m.strict[t] = !(t == fault_tenant && recover_cycle < 0);
      if (m.sub[t]) retire_order[t].push_back(m.seq);
      if (m.sub[t] && m.strict[t]) begin
        sub_model[t]++;
        if ((m.absent & desc[t][s].feature_mask) != '0) truncated_model[t]++;
      end
    end
  endfunction

  // Drive the inputs of this cycle
  task automatic drive();
    beat_c bt;

    // Commit the faulty model in mid-traffic, latch its fault after a few cycles, then return
    // the tenant to its good model
    if (fault_tenant >= 0 && cycle == longint'(FaultCommit))
      tenant_cfg[fault_tenant].model_slot = 1'b1;
    if (fault_cycle >= 0 && cycle == fault_cycle + longint'(tc.fault_latch)) begin
      tenant_cfg[fault_tenant].faulted = 1'b1;
    end
    if (fault_cycle >= 0 && cycle == fault_cycle + 200) begin
      tenant_cfg[fault_tenant].faulted = 1'b0;
      tenant_cfg[fault_tenant].model_slot = 1'b0;
      recover_cycle = cycle;
    end

    // Reload a drained shadow model and commit it
    if (tc.commit) commit_step();

    // Feed
    ing = '0;
    if (beat_pos < beats.size()) begin
      bt = beats[beat_pos++];
      for (int l = 0; l < 2; l++) begin
        if (bt.msg[l] >= 0) begin
          ing.lane[l] = lane_update(bt.msg[l], bt.beat, bt.start[l], bt.done[l]);
          if (bt.start[l]) begin
            msgs[bt.msg[l]].start_cycle = cycle;
            subscribe(bt.msg[l]);
          end
        end
      end
      if (bt.start[0] && bt.start[1]) dual_starts++;
      if (bt.done[0] && bt.done[1]) dual_dones++;
      if (bt.close) begin
        ing.frame.valid = 1'b1;
        ing.frame.bad = bt.bad;
        ing.frame.frame_tag = FrameTagW'(bt.frame_tag);
        foreach (msgs[i]) begin
          if (msgs[i].frame_tag == bt.frame_tag && msgs[i].close_cycle < 0) begin
            msgs[i].close_cycle = cycle;
          end
        end
      end
    end

    // Answer every grant with its merge two cycles later
    for (int b = 0; b < NumBanks; b++) begin
      merge[b] = '0;
      if (grant_d2[b].valid) begin
        merge[b].valid    = 1'b1;
        merge[b].tenant   = grant_d2[b].tenant;
        merge[b].ctx      = grant_d2[b].ctx;
        merge[b].resolved = 1'b1;
      end
    end

    // Release one record a cycle, in order per tenant
    release_ctx = '0;
    for (int i = 0; i < NumTenants; i++) begin
      int t;
      t = (release_next + i) % NumTenants;
      if (!release_ctx.valid && release_due[t].size() != 0 && release_due[t][0] <= cycle) begin
        int k;
        void'(release_due[t].pop_front());
        k = ctx_release[t].pop_front();
        release_ctx.valid = 1'b1;
        release_ctx.dropped = rng.chance(10);
        release_ctx.tenant = TenantW'(t);
        release_ctx.ctx = CtxW'(k);
        scoring_slot[t][msgs[ctx_seq[t][k]].slot[t]]--;
        ctx_seq[t][k] = -1;
        credit_due[t].push_back(cycle + longint'(rng.range(1, tc.credit_max)));
        release_next = t + 1;
      end
    end

    // Return output-queue credit
    for (int t = 0; t < NumTenants; t++) begin
      out_credit[t] = 1'b0;
      if (credit_due[t].size() != 0 && credit_due[t][0] <= cycle) begin
        void'(credit_due[t].pop_front());
        out_credit[t] = 1'b1;
        inflight[t]--;
      end
    end

    for (int t = 0; t < NumTenants; t++) score_ready[t] = rng.chance(tc.ready_pct);
    for (int b = 0; b < NumBanks; b++) host_claim[b] = rng.chance(tc.claim_pct);

    row_wr = '0;
    row_wr_ready = 1'b1;
    if (row_writes.size() != 0) row_wr = row_writes.pop_front();

  endtask

  task automatic commit_step();
    int region;
    region = NumRows / tc.tenants;
    if (commit_stage == 0 && rng.chance(2)) begin
      int t;
      bit s;
      t = rng.range(0, tc.tenants - 1);
      s = !tenant_cfg[t].model_slot;
      if (!slot_busy[t][s] && scoring_slot[t][s] == 0 && row_writes.size() == 0) begin
        make_model(t, int'(s), t * region + int'(s) * (region / 2), region / 2, 1'b0);
        model_cycle[t][s] = cycle;
        commit_tenant = t;
        commit_stage = 1;
      end
    end else if (commit_stage == 1 && row_writes.size() == 0) begin
      tenant_cfg[commit_tenant].model_slot = !tenant_cfg[commit_tenant].model_slot;
      commit_stage = 0;
      commits_done++;
    end
  endtask

  // Check the operand vector read by last cycle's grants
  function automatic void check_grant(int b, ud_grant_t g, bit own, bit free);
    int t;
    int k;
    ud_fvec_t v;
    int unsigned seq;
    msg_c m;
    logic [NumFields-1:0] mask;
    int expected_row;
    t   = int'(g.tenant);
    k   = int'(g.ctx);
    v   = opvec[t][g.port];
    seq = int'(v.key[0] >> 5);
    check(t < tc.tenants, $sformatf("bank %0d granted idle tenant %0d", b, t));
    if (seq >= msgs.size() || v.key[0][4:0] != 5'd0) begin
      fail($sformatf("bank %0d tenant %0d ctx %0d: port %0d holds no message", b, t, k, g.port));
      return;
    end
    m = msgs[seq];
    check(m.sub[t], $sformatf("tenant %0d granted seq %0d it did not subscribe", t, seq));
    if (ctx_seq[t][k] < 0) begin
      ctx_seq[t][k] = int'(seq);
      check(ctx_trees[t][k] == desc[t][m.slot[t]].trees, $sformatf(
            "tenant %0d ctx %0d allocated with the wrong trees", t, k));
    end
    check(ctx_seq[t][k] == int'(seq), $sformatf(
          "tenant %0d ctx %0d: row of seq %0d read seq %0d", t, k, ctx_seq[t][k], seq));
    check(g.slot == m.slot[t], $sformatf("tenant %0d seq %0d granted on slot %0d", t, seq, g.slot));
    check(!g.prefix, "prefix grant");
    expected_row = int'(desc[t][m.slot[t]].rows[b].first) + m.next_row[t][b];
    check(
        m.next_row[t][b] < int'(desc[t][m.slot[t]].rows[b].count) && int'(g.row) == expected_row,
        $sformatf(
        "tenant %0d seq %0d bank %0d: row %0d granted, %0d expected", t, seq, b, g.row, expected_row
        ));
    m.next_row[t][b]++;
    mask = row_mask[b][g.row];

    // Rows of one bank leave in message order
    check(int'(seq) >= bank_seq[t][b], $sformatf(
          "tenant %0d bank %0d: row of seq %0d granted after a row of seq %0d",
          t,
          b,
          seq,
          bank_seq[t][b]
          ));

    // Alone on the banks, every row goes in the first cycle after its fields land and the
    // bank's previous row has gone
    if (tc.bubble) begin
      longint ready_cycle;
      ready_cycle = 0;
      for (int f = 0; f < NumFields; f++) begin
        if (mask[f] && m.land_cycle[f] > ready_cycle) ready_cycle = m.land_cycle[f];
      end
      if (bank_last[t][b] >= 0 && bank_last[t][b] + 1 > ready_cycle) begin
        ready_cycle = bank_last[t][b] + 1;
      end
      bank_grants[b]++;
      bank_idle[b] += int'(cycle - 2 - ready_cycle);
      if (int'(seq) != bank_seq[t][b] && bank_last[t][b] == cycle - 3) bank_switches[b]++;
      check(cycle - 2 == ready_cycle, $sformatf(
            "tenant %0d seq %0d bank %0d row %0d: granted %0d cycles after it could go",
            t,
            seq,
            b,
            g.row,
            cycle - 2 - ready_cycle
            ));
    end
    bank_seq[t][b]  = int'(seq);
    bank_last[t][b] = cycle - 2;
    for (int f = 0; f < NumFields; f++) begin
      if (mask[f]) begin
        check(m.land_cycle[f] >= 0 && m.land_cycle[f] <= cycle - 2, $sformatf(
              "tenant %0d seq %0d bank %0d row %0d: field %0d not landed before the grant",
              t,
              seq,
              b,
              g.row,
              f
              ));
        check(v.landed[f] && v.key[f] == key_of(seq, f), $sformatf(
              "tenant %0d seq %0d: operand field %0d wrong", t, seq, f));
      end
    end
    // A faulted tenant stays stopped from its fault report until the host clears the fault, even
    // before the register file shows the fault
    if (t == fault_tenant && fault_cycle >= 0 && recover_cycle < 0) begin
      check(m.start_cycle < fault_cycle, $sformatf(
            "tenant %0d seq %0d started in cycle %0d, after the fault, and was granted",
            t,
            seq,
            m.start_cycle
            ));
    end
    // Keep whether every row of the message's last grant cycle went in an own slot, or in a free
    // slot aligned for the tenant
    m.last_own[t]   = (m.last_grant[t] == cycle - 1) ? m.last_own[t] && own : own;
    m.last_free[t]  = (m.last_grant[t] == cycle - 1) ? m.last_free[t] && free : free;
    m.last_grant[t] = cycle - 1;
    rows_expected[t]++;
    compares_expected[t] += longint'(row_lanes[b][g.row]);
  endfunction

  // Check that a drop counted at once by a faulted tenant retires the oldest message
  function automatic bit fault_window(int t, msg_c m);
    return t == fault_tenant && fault_cycle >= 0 && m.start_cycle >= fault_cycle
        && (recover_cycle < 0 || m.start_cycle <= recover_cycle);
  endfunction

  function automatic void retire_at_once(int t);
    msg_c m;
    if (fault_owed[t] > 0) begin
      fault_owed[t]--;
      return;
    end
    if (retire_order[t].size() == 0) begin
      fail($sformatf("tenant %0d: drop counted at once with no message left", t));
      return;
    end
    m = msgs[retire_order[t].pop_front()];
    check(fault_window(t, m), $sformatf(
          "tenant %0d seq %0d counted as a fault drop at once outside the fault", t, m.seq));
  endfunction

  // Retire the messages ahead of an admission. The oldest of them can be drops counted at once
  // whose pulses are still on their way, and the rest are the overflow gap.
  function automatic void retire_ahead(int t, ud_tag_t tag);
    int ahead;
    int at_once;
    ahead = 0;
    while (ahead < retire_order[t].size() && retire_order[t][ahead] != tag.seq) ahead++;
    if (ahead == retire_order[t].size()) begin
      fail($sformatf("tenant %0d seq %0d admitted but not waiting to retire", t, tag.seq));
      return;
    end
    at_once = ahead - int'(tag.gap);
    check(at_once >= 0, $sformatf(
          "tenant %0d seq %0d: gap %0d with %0d messages ahead", t, tag.seq, tag.gap, ahead));
    for (int i = 0; i < ahead; i++) begin
      msg_c o;
      o = msgs[retire_order[t].pop_front()];
      if (i < at_once) begin
        check(fault_window(t, o), $sformatf(
              "tenant %0d seq %0d skipped by seq %0d outside the fault", t, o.seq, tag.seq));
        fault_owed[t]++;
      end
    end
    void'(retire_order[t].pop_front());
  endfunction

  // Check a scoring offer, urgent only while the tenant owns wheel slots, its queue is empty, the
  // offer's model fits the tenant's slots, the tenant owns the same slots in every bank, it is not
  // a token and every earlier record of the tenant admitted without urgency has been released.
  // An urgent offer comes only in a cycle in which a grant decided in a slot aligned for the
  // tenant would finish.
  function automatic void check_offer(int t);
    int s;
    bit slots;
    bit rows_ok;
    bit trees_ok;
    bit same_ok;
    bit token;
    bit behind;
    bit expected;
    s = int'(score_req[t].tag.slot);
    slots = owns_slot(t);
    rows_ok = rows_fit(t, s);
    trees_ok = trees_fit(t, s);
    same_ok = same_slots(t);
    token = score_req[t].tag.token;
    behind = unreleased[t] != '0;
    expected = !queued[t] && slots && rows_ok && trees_ok && same_ok && !token && !behind;
    check(int'(score_req[t].tag.tenant) == t, $sformatf(
          "request %0d carries tenant %0d", t, score_req[t].tag.tenant));
    if (score_ready[t]) urgent_admits += int'(score_req[t].urgent);
    if (score_req[t].urgent) begin
      check(aligned(t, cycle), $sformatf(
            "tenant %0d seq %0d: urgent offer outside the tenant's aligned cycles",
            t,
            score_req[t].tag.seq
            ));
    end
    check_offer_time(t);

    // Leave urgency unchecked for three cycles after a model change, which the design takes
    // that long to see
    if (model_cycle[t][s] >= 0 && cycle < model_cycle[t][s] + longint'(FitDelay)) begin
      unchecked_offers++;
      return;
    end
    check(score_req[t].urgent == expected, $sformatf(
          {
            "tenant %0d slot %0d: urgent %0d with queued %0d, slots %0d, rows fit %0d, ",
            "trees fit %0d, same slots %0d, token %0d, unreleased contexts %b"
          },
          t,
          s,
          score_req[t].urgent,
          queued[t],
          slots,
          rows_ok,
          trees_ok,
          same_ok,
          token,
          unreleased[t]
          ));

    // Count offers that could be urgent, by the outcome. Tokens and offers behind an unreleased
    // record count only when that is the one reason for the refusal.
    if (!queued[t] && slots && score_req[t].urgent == expected) begin
      if (expected) begin
        urgent_offers++;
      end else if (!(rows_ok && trees_ok && same_ok)) begin
        refused_offers++;
        refused_rows += int'(!rows_ok);
        refused_trees += int'(!trees_ok);
        refused_same += int'(!same_ok);
      end else begin
        refused_tokens += int'(token && !behind);
        refused_behind += int'(behind && !token);
      end
    end
  endfunction

  // Check the cycle of a record's first offer. The record is ready once its last row has merged
  // and the record ahead of it has been admitted. A request that is not urgent goes at once, and
  // an urgent one waits for the first cycle aligned for its tenant, so a record whose last rows
  // went in its own slots, or in free slots behind them, goes at once too. A request that loses
  // its urgency while it waits goes at once. Records of the faulted tenant and those that may have
  // waited for output credit are left out.
  function automatic void check_offer_time(int t);
    msg_c   m;
    longint due;
    longint first;
    if (score_req[t].tag.seq >= msgs.size() || score_req[t].tag.token) return;
    m = msgs[score_req[t].tag.seq];
    if (m.offered[t]) return;
    m.offered[t] = 1'b1;
    if (t == fault_tenant || m.last_grant[t] < 0) return;
    due = m.last_grant[t] + 3;
    if (last_settle[t] + 1 > due) due = last_settle[t] + 1;
    if (credit_short[t] >= due || cycle - due >= longint'(SlotHistory) / 2) return;
    timed_offers++;
    first = due;
    while (first < cycle && !aligned(t, first)) first++;
    if (score_req[t].urgent) begin
      check(cycle == first && aligned(t, first), $sformatf(
            "tenant %0d seq %0d: urgent offer %0d cycles after ready, first aligned cycle %0d",
            t,
            m.seq,
            cycle - due,
            first - due
            ));
      if (m.last_own[t]) own_offers++;
      else deficit_offers++;
      if (m.last_own[t] && due == m.last_grant[t] + 3) begin
        check(cycle == due, $sformatf(
              "tenant %0d seq %0d: last rows in own slots and offered %0d cycles late",
              t,
              m.seq,
              cycle - due
              ));
      end
      if (m.last_free[t] && due == m.last_grant[t] + 3) begin
        free_offers++;
        check(cycle == due, $sformatf(
              "tenant %0d seq %0d: last rows in a free slot behind its own and offered %0d %s",
              t,
              m.seq,
              cycle - due,
              "cycles late"
              ));
      end
      if (cycle > due) begin
        held_offers++;
        held_cycles += int'(cycle - due);
      end
    end else begin
      check(cycle == due || (cycle > due && first == cycle), $sformatf(
            "tenant %0d seq %0d: plain offer %0d cycles after it was ready", t, m.seq, cycle - due
            ));
      if (cycle > due) dropped_urgency++;
    end
  endfunction

  // Check a scoring admission, of a record or a token
  function automatic void check_admit(int t);
    ud_tag_t tag;
    int k;
    msg_c m;
    tag = score_req[t].tag;
    k   = int'(tag.ctx);
    if (tag.seq >= msgs.size()) begin
      fail($sformatf("tenant %0d admitted unknown seq %0d", t, tag.seq));
      return;
    end
    m = msgs[tag.seq];
    check(m.sub[t] && !m.admitted[t], $sformatf(
          "tenant %0d admitted seq %0d twice or unsubscribed", t, tag.seq));
    m.admitted[t] = 1'b1;
    check(longint'(tag.seq) > last_admitted[t], $sformatf(
          "tenant %0d admitted seq %0d after %0d", t, tag.seq, last_admitted[t]));
    last_admitted[t] = longint'(tag.seq);
    retire_ahead(t, tag);
    overflow_evt[t] += int'(tag.gap);
    check(m.last_grant[t] < 0 || cycle >= m.last_grant[t] + 3, $sformatf(
          "tenant %0d seq %0d admitted before its last merge", t, tag.seq));
    if (ctx_seq[t][k] < 0) begin
      ctx_seq[t][k] = int'(tag.seq);
      check(ctx_trees[t][k] == desc[t][m.slot[t]].trees, $sformatf(
            "tenant %0d ctx %0d allocated with the wrong trees", t, k));
    end
    check(ctx_seq[t][k] == int'(tag.seq), $sformatf(
          "tenant %0d ctx %0d admitted seq %0d but held seq %0d", t, k, tag.seq, ctx_seq[t][k]));
    check(
        tag.slot == m.slot[t] && int'(tag.frame_tag) == m.frame_tag && int'(tag.msg_no) == m.msg_no,
        $sformatf("tenant %0d seq %0d: wrong tag", t, tag.seq));

    // A token carries the first cause that applies to its message
    if (tag.token) begin
      token_count[t]++;
      case (tag.cause)
        DropTruncated: begin
          truncated_evt[t]++;
          check((m.absent & desc[t][m.slot[t]].feature_mask) != '0, $sformatf(
                "tenant %0d seq %0d dropped as truncated with every field", t, tag.seq));
        end
        DropVoid: begin
          void_evt[t]++;
          check(m.bad_frame && m.close_cycle >= 0, $sformatf(
                "tenant %0d seq %0d dropped as void in a good frame", t, tag.seq));
        end
        DropFault: begin
          fault_evt[t]++;
          check(t == fault_tenant && fault_cycle >= 0, $sformatf(
                "tenant %0d seq %0d dropped for a fault that was not reported", t, tag.seq));
        end
        default: fail($sformatf("tenant %0d seq %0d: token without a cause", t, tag.seq));
      endcase
    end else begin
      check(tag.cause == DropNone, $sformatf("tenant %0d seq %0d: record with a cause", t, tag.seq
            ));
      for (int b = 0; b < NumBanks; b++) begin
        check(m.next_row[t][b] == int'(desc[t][m.slot[t]].rows[b].count), $sformatf(
              "tenant %0d seq %0d admitted with bank %0d at row %0d of %0d",
              t,
              tag.seq,
              b,
              m.next_row[t][b],
              desc[t][m.slot[t]].rows[b].count
              ));
      end
      check((m.absent & desc[t][m.slot[t]].feature_mask) == '0, $sformatf(
            "tenant %0d seq %0d admitted though a referenced field is absent", t, tag.seq));
      if (m.bad_frame && m.close_cycle >= 0) begin
        check(tag.void_msg, $sformatf(
              "tenant %0d seq %0d of a bad frame admitted without void", t, tag.seq));
      end else begin
        check(!tag.void_msg, $sformatf("tenant %0d seq %0d admitted void", t, tag.seq));
      end
      if (t == fault_tenant && fault_cycle >= 0) begin
        check(m.start_cycle > fault_cycle, $sformatf(
              "tenant %0d seq %0d from before the fault admitted after it", t, tag.seq));
      end
    end

    // Alone and idle at its start, a message is scored within its busiest bank's rows plus the
    // grant, merge and admission cycles after its last referenced field lands
    if (tc.latency && !tag.token && m.start_cycle > last_settle[t] + 1) begin
      longint ready_cycle;
      int rows;
      ready_cycle = m.start_cycle;
      rows = 0;
      for (int f = 0; f < NumFields; f++) begin
        if (desc[t][m.slot[t]].feature_mask[f] && m.land_cycle[f] > ready_cycle) begin
          ready_cycle = m.land_cycle[f];
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (int'(desc[t][m.slot[t]].rows[b].count) > rows)
          rows = int'(desc[t][m.slot[t]].rows[b].count);
      end
      latency_checked++;
      if (int'(cycle - ready_cycle) - rows > latency_worst) begin
        latency_worst = int'(cycle - ready_cycle) - rows;
      end
      check(cycle <= ready_cycle + longint'(rows) + 3, $sformatf(
            "tenant %0d seq %0d admitted %0d cycles after its rows could issue (%0d rows)",
            t,
            tag.seq,
            cycle - ready_cycle,
            rows
            ));
    end
    last_settle[t] = cycle;
    inflight[t]++;
    check(inflight[t] <= int'(OutDepth), $sformatf("tenant %0d over its output credit", t));
    if (inflight[t] > inflight_worst) inflight_worst = inflight[t];
    admitted_count[t]++;
    scoring_slot[t][m.slot[t]]++;
    ctx_release[t].push_back(k);
    release_due[t].push_back(cycle + longint'(rng.range(1, tc.release_max)));
  endfunction

  // Sample the outputs of this cycle
  function automatic void sample ();
    int admits;
    int urgent_now;
    logic [NumContexts-1:0] plain_admits[NumTenants];
    bit own[NumBanks];
    bit free[NumBanks];
    slot_seen[int'(cycle%longint'(SlotHistory))] = int'(wheel_moves % longint'(WheelSlots));
    for (int t = 0; t < NumTenants; t++) begin
      if (inflight[t] >= int'(OutDepth) - 1) credit_short[t] = cycle;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (grant_d1[b].valid) check_grant(b, grant_d1[b], own_d1[b], free_d1[b]);

      // Classify the grant by the slot of its decision. An own-slot grant is exactly one to the
      // slot's owner, because the owner takes its slot whenever it has a row ready.
      own[b]  = wheel[b][slot_d1].valid && wheel[b][slot_d1].tenant == grant[b].tenant;
      free[b] = !wheel[0][slot_d1].valid && lead_owner(slot_d1) == int'(grant[b].tenant);
      if (grant[b].valid && !own[b] && owns_slot(int'(grant[b].tenant))) deficit_grants++;
      // Check that a claim takes the whole cycle and moves the slots behind it
      check(!(grant[b].valid && claim_d1[b]), $sformatf("bank %0d granted in a claimed cycle", b));
      if (grant[b].valid && tc.wheel) begin
        bit owner;
        owner = wheel[b][slot_d1].valid && wheel[b][slot_d1].tenant == grant[b].tenant;
        check(
            owner || backlogged_d1[grant[b].tenant], $sformatf(
            "bank %0d granted tenant %0d in slot %0d inside its share", b, grant[b].tenant, slot_d1
            ));

        // Count owners served again in a slot that a claim held, in the claimed bank or in
        // another one
        if (owner && claim_d2[b]) owner_claims++;
        if (owner && !claim_d2[b] && claim_d2 != '0 && !backlogged_d1[grant[b].tenant]) begin
          shared_claims++;
        end
      end
    end

    for (int t = 0; t < NumTenants; t++) begin
      if (alloc[t].valid) begin
        check(t < tc.tenants, $sformatf("idle tenant %0d allocated", t));
        ctx_seq[t][alloc[t].ctx]   = -1;
        ctx_trees[t][alloc[t].ctx] = alloc[t].trees;
      end
    end

    // Take any number of requests in one cycle
    admits = 0;
    urgent_now = 0;
    for (int t = 0; t < NumTenants; t++) begin
      plain_admits[t] = '0;
      if (score_req[t].valid) begin
        urgent_now += int'(score_req[t].urgent);
        check_offer(t);
        if (score_ready[t]) begin
          check_admit(t);
          admits++;
          if (!score_req[t].urgent && !score_req[t].tag.token) begin
            plain_admits[t][score_req[t].tag.ctx] = 1'b1;
          end
        end
      end
    end
    if (admits >= 2) parallel_cycles++;
    check(urgent_now <= 1, $sformatf("%0d urgent offers in one cycle", urgent_now));

    // Clear the released context after this cycle's offers, then mark the plain admissions
    if (release_ctx.valid) unreleased[release_ctx.tenant][release_ctx.ctx] = 1'b0;
    for (int t = 0; t < NumTenants; t++) unreleased[t] |= plain_admits[t];

    if (fault.valid) begin
      faults_seen++;
      check(
          int'(fault.tenant) == fault_tenant && fault.cause == FaultFeature
            && int'(fault.addr) == fault_bank * NumRows + fault_row,
          $sformatf("fault tenant %0d cause %0d addr %0d", fault.tenant, fault.cause, fault.addr));
      if (fault_cycle < 0) begin
        fault_cycle = cycle;
        $display("  fault reported in cycle %0d, tenant %0d backlogged %0d", cycle, fault.tenant,
                 backlogged[fault.tenant]);
      end
    end

    for (int t = 0; t < NumTenants; t++) begin
      sub_evt[t] += int'(evt[t].subscribed);
      if (evt[t].drop_fault) begin
        fault_evt[t]++;
        at_once_evt[t]++;
        retire_at_once(t);
      end
      rows_evt[t] += longint'(evt[t].row);
      compares_evt[t] += longint'(evt[t].compares);
      for (int s = 0; s < 2; s++) begin
        if (scoring_slot[t][s] != 0) begin
          check(slot_busy[t][s], $sformatf("tenant %0d slot %0d idle with a record in scoring", t, s
                ));
        end
      end
    end

    for (int b = 0; b < NumBanks; b++) begin
      grant_d2[b] = grant_d1[b];
      grant_d1[b] = grant[b];
      own_d1[b]   = own[b];
      free_d1[b]  = free[b];
      claim_d2[b] = claim_d1[b];
      claim_d1[b] = host_claim[b];
    end
    slot_d1 = int'(wheel_moves % longint'(WheelSlots));
    backlogged_d1 = backlogged;
  endfunction

  // Messages a tenant still has to account for. Tokens are admitted like records.
  function automatic int unsettled(int t);
    return sub_evt[t] - admitted_count[t] - overflow_evt[t] - at_once_evt[t];
  endfunction

  function automatic bit drained();
    for (int t = 0; t < tc.tenants; t++) begin
      if (unsettled(t) != 0 || release_due[t].size() != 0 || credit_due[t].size() != 0) return 0;
    end
    return beat_pos >= beats.size() && row_writes.size() == 0;
  endfunction

  // Check the totals once the feed has drained
  function automatic void final_checks();
    int subscribed;
    int dropped;
    for (int t = 0; t < NumTenants; t++) begin
      dropped = overflow_evt[t] + at_once_evt[t];
      check(unsettled(t) == 0, $sformatf(
            "tenant %0d: %0d subscribed, %0d admitted, %0d dropped outside scoring",
            t,
            sub_evt[t],
            admitted_count[t],
            dropped
            ));
      check(retire_order[t].size() == 0 && fault_owed[t] == 0, $sformatf(
            "tenant %0d: %0d messages not retired, %0d drops owed",
            t,
            retire_order[t].size(),
            fault_owed[t]
            ));
      if (t != fault_tenant) begin
        check(sub_evt[t] == sub_model[t], $sformatf(
              "tenant %0d: %0d subscriptions, %0d expected", t, sub_evt[t], sub_model[t]));
      end
      if (tc.no_overflow) begin
        check(overflow_evt[t] == 0, $sformatf("tenant %0d: %0d overflow drops", t, overflow_evt[t]
              ));
      end
      if (tc.no_overflow && tc.bad_pct == 0 && t != fault_tenant) begin
        check(
            truncated_evt[t] == truncated_model[t], $sformatf(
            "tenant %0d: %0d truncated drops, %0d expected", t, truncated_evt[t], truncated_model[t]
            ));
      end
      if (t != fault_tenant) begin
        check(fault_evt[t] == 0, $sformatf("tenant %0d: fault drops without a fault", t));
      end
      check(rows_evt[t] == rows_expected[t] && compares_evt[t] == compares_expected[t], $sformatf(
            "tenant %0d: %0d rows %0d compares counted, %0d %0d granted",
            t,
            rows_evt[t],
            compares_evt[t],
            rows_expected[t],
            compares_expected[t]
            ));
      check(slot_busy[t] == '0 && !backlogged[t], $sformatf("tenant %0d busy after draining", t));
      check(inflight[t] == 0, $sformatf("tenant %0d: %0d records not returned", t, inflight[t]));
    end
    if (tc.fault) begin
      check(faults_seen == 1, $sformatf("%0d faults reported, 1 expected", faults_seen));
    end
    if (tc.fault_idle) begin
      check(at_once_evt[fault_tenant] > 0, "no fault drop counted at once");
    end
    subscribed = 0;
    foreach (sub_evt[t]) subscribed += sub_evt[t];
    check(subscribed > 0, "no message subscribed");
  endfunction

  // Run one test
  task automatic run_test(test_cfg_t cfg, ref int passed, ref int failed);
    int quiet;
    longint limit;
    int total;
    tc = cfg;
    setup();
    $display("test %s: seed %0d, %0d tenants, %0d messages in %0d cycles of feed", tc.name,
             tc.seed, tc.tenants, msgs.size(), beats.size());
    ing = '0;
    release_ctx = '0;
    score_ready = '0;
    host_claim = '0;
    out_credit = '0;
    row_wr = '0;
    row_wr_ready = 1'b1;
    for (int b = 0; b < NumBanks; b++) merge[b] = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    // Load the row table before traffic
    while (row_writes.size() != 0) begin
      @(negedge clk);
      row_wr = row_writes.pop_front();
    end
    @(negedge clk);
    row_wr = '0;

    quiet  = 0;
    limit  = longint'(beats.size()) + longint'(DrainLimit);
    if (tc.abort_at != 0) limit = longint'(tc.abort_at);
    while (quiet < QuietCycles && cycle < limit) begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      sample ();
      if (beat_pos >= beats.size() && drained()) quiet++;
      else quiet = 0;
      if (cycle % 20000 == 0) begin
        total = 0;
        for (int t = 0; t < NumTenants; t++) total += admitted_count[t];
        $display("  cycle %0d: %0d of %0d feed cycles, %0d admitted, %0d checks", cycle, beat_pos,
                 beats.size(), total, checks);
      end
    end
    if (tc.abort_at != 0) begin
      $display("  reset in cycle %0d with %0d of %0d feed cycles sent", cycle, beat_pos,
               beats.size());
    end else begin
      check(quiet >= QuietCycles, "did not drain");
      final_checks();
    end

    total = 0;
    for (int t = 0; t < tc.tenants; t++) begin
      $display("  tenant %0d: %0d subscribed, %0d admitted, %0d as tokens, %s", t, sub_evt[t],
               admitted_count[t], token_count[t],
               $sformatf(
                   "dropped %0d overflow %0d truncated %0d void %0d fault (%0d at once), %0d rows",
                   overflow_evt[t], truncated_evt[t], void_evt[t], fault_evt[t], at_once_evt[t],
                   rows_evt[t]));
    end
    if (tc.commit) $display("  %0d commits", commits_done);
    $display("  %0d beats with two starts, %0d with two ends, up to %0d records holding credit",
             dual_starts, dual_dones, inflight_worst);
    $display("  %0d cycles with two or more admissions, %0d urgent admissions", parallel_cycles,
             urgent_admits);
    if (tc.wheel) begin
      $display("  %0d urgent offers, %0d refused as the model does not fit (%0d on rows, %s",
               urgent_offers, refused_offers, refused_rows,
               $sformatf("%0d on trees), %0d unchecked after a model change", refused_trees,
                         unchecked_offers));
      $display("  %0d refused as tokens, %0d refused behind an unreleased record", refused_tokens,
               refused_behind);
      $display("  %0d refused as the tenant's slots differ between banks, %0d grants %s",
               refused_same, deficit_grants, "to slot owners outside their slots");
    end
    $display("  %0d first offers timed: %0d urgent after own-slot rows, %0d after %s",
             timed_offers, own_offers, deficit_offers,
             $sformatf("others (%0d in free slots behind own ones), %0d held %0d cycles in all, %s",
                       free_offers, held_offers, held_cycles,
                       $sformatf("%0d offered plain after a hold", dropped_urgency)));
    urgent_total += urgent_offers;
    refused_total += refused_offers;
    refused_tokens_total += refused_tokens;
    refused_behind_total += refused_behind;
    if (tc.fit_mix) begin
      check(urgent_offers > 0, "no urgent offer");
      check(refused_rows > 0, "no offer refused urgency on rows");
      check(refused_trees > 0, "no offer refused urgency on trees");
      check(refused_tokens > 0, "no token refused urgency");
      check(refused_behind > 0, "no offer refused urgency behind an unreleased record");
    end
    if (tc.skew_wheel) begin
      check(urgent_offers > 0, "no urgent offer");
      check(refused_same > 0, "no offer refused urgency on slots that differ between banks");
    end
    if (tc.deficit_rows) begin
      check(deficit_grants > 0, "no slot owner granted outside its slots");
      check(deficit_offers > 0, "no urgent offer after a row outside own slots");
      check(held_offers > 0, "no urgent offer held for an aligned cycle");
    end
    if (tc.idle_owner) begin
      check(free_offers > 0, "no urgent offer after rows in a free slot behind an own slot");
    end
    if (tc.own_rows) begin
      check(own_offers > 0, "no urgent offer after own-slot rows");
      check(deficit_grants == 0 && deficit_offers == 0, "a slot owner granted outside its slots");
      check(held_offers == 0, "an urgent offer held");
    end
    if (tc.parallel) begin
      check(parallel_cycles > 0, "no cycle with two admissions");
      check(urgent_admits > 0, "no urgent admission");
    end
    if (tc.bubble) begin
      for (int b = 0; b < NumBanks; b++) begin
        $display("  bank %0d: %0d grants, %0d idle cycles with a ready row, %s", b, bank_grants[b],
                 bank_idle[b], $sformatf("%0d message changes without a gap", bank_switches[b]));
      end
      check(bank_switches[0] > 0, "no back-to-back message change in bank 0");
    end
    if (tc.claim_pct != 0) begin
      $display("  %0d slot owners granted in the slot a host claim moved, %0d %s", owner_claims,
               shared_claims, "in a slot held by a claim in another bank");
    end
    if (tc.owner_claims) check(owner_claims > 0, "no slot owner granted in a slot a claim moved");
    if (tc.shared_claims) begin
      check(shared_claims > 0, "no slot owner granted in a slot a claim in another bank held");
    end
    if (tc.latency) begin
      $display("  latency checked on %0d messages, worst %0d cycles over the row count",
               latency_checked, latency_worst);
      check(latency_checked > 0, "no message qualified for the latency check");
    end
    if (errors == 0) begin
      passed++;
      $display("test %s: PASS (%0d checks, %0d cycles)", tc.name, checks, cycle);
    end else begin
      failed++;
      $display("test %s: FAIL (%0d of %0d checks failed)", tc.name, errors, checks);
    end
  endtask

  // Test list
  function automatic test_cfg_t base_cfg(string name, int unsigned seed);
    test_cfg_t c;
    c.name = name;
    c.seed = seed;
    c.tenants = NumTenants;
    c.frames = 40;
    c.min_len = 8;
    c.max_len = 64;
    c.short_pct = 0;
    c.min_payload = 16;
    c.max_payload = 400;
    c.min_offset = 0;
    c.max_offset = 24;
    c.min_rows = 0;
    c.max_rows = 2;
    c.exact_rows = 1'b0;
    c.first_bank_rows = 0;
    c.split_banks = 1'b0;
    c.pool_fields = 6;
    c.type_pct = 60;
    c.bad_pct = 0;
    c.gap_pct = 10;
    c.min_frame_gap = 0;
    c.frame_gap = 20;
    c.ready_pct = 80;
    c.release_max = 12;
    c.credit_max = 8;
    c.claim_pct = 0;
    c.owner_claims = 1'b0;
    c.shared_claims = 1'b0;
    c.wheel = 1'b0;
    c.slot_stride = 0;
    c.fit = 1'b0;
    c.fit_mix = 1'b0;
    c.fault = 1'b0;
    c.fault_idle = 1'b0;
    c.fault_latch = 3;
    c.commit = 1'b0;
    c.no_overflow = 1'b0;
    c.latency = 1'b0;
    c.bubble = 1'b0;
    c.parallel = 1'b0;
    c.skew_wheel = 1'b0;
    c.deficit_rows = 1'b0;
    c.own_rows = 1'b0;
    c.idle_owner = 1'b0;
    c.abort_at = 0;
    return c;
  endfunction

  initial begin
    test_cfg_t list[$];
    test_cfg_t c;
    int passed;
    int failed;
    string only;
    int unsigned seed;
    passed = 0;
    failed = 0;
    urgent_total = 0;
    refused_total = 0;
    refused_tokens_total = 0;
    refused_behind_total = 0;

    c = base_cfg("one_tenant", 101);
    c.tenants = 1;
    c.max_len = 120;
    c.max_rows = 3;
    c.frame_gap = 60;
    c.type_pct = 100;
    c.no_overflow = 1'b1;
    list.push_back(c);

    c = base_cfg("one_tenant_deep", 102);
    c.tenants = 1;
    c.max_rows = 8;
    c.min_len = 48;
    c.max_len = 96;
    c.frame_gap = 200;
    c.type_pct = 100;
    list.push_back(c);

    c = base_cfg("back_to_back_ports", 103);
    c.tenants = 1;
    c.min_len = 8;
    c.max_len = 24;
    c.max_offset = 12;
    c.max_rows = 6;
    c.gap_pct = 0;
    c.type_pct = 100;
    c.release_max = 40;
    list.push_back(c);

    c = base_cfg("claim_owner", 125);
    c.tenants = 1;
    c.min_len = 8;
    c.max_len = 24;
    c.max_offset = 12;
    c.max_rows = 6;
    c.gap_pct = 0;
    c.type_pct = 100;
    c.release_max = 40;
    c.claim_pct = 50;
    c.owner_claims = 1'b1;
    c.wheel = 1'b1;
    list.push_back(c);

    c = base_cfg("eight_tenants", 104);
    c.frames = 60;
    c.no_overflow = 1'b1;
    c.frame_gap = 80;
    list.push_back(c);

    c = base_cfg("eight_tenants_wheel", 105);
    c.frames = 60;
    c.wheel = 1'b1;
    c.claim_pct = 3;
    c.shared_claims = 1'b1;
    c.fit_mix = 1'b1;
    c.parallel = 1'b1;
    list.push_back(c);

    c = base_cfg("overload", 106);
    c.tenants = 2;
    c.max_rows = 8;
    c.min_len = 8;
    c.max_len = 16;
    c.max_offset = 10;
    c.gap_pct = 0;
    c.frame_gap = 2;
    c.type_pct = 100;
    c.ready_pct = 30;
    c.release_max = 60;
    list.push_back(c);

    c = base_cfg("truncation", 107);
    c.max_offset = 90;
    c.max_payload = 120;
    c.frame_gap = 60;
    c.no_overflow = 1'b1;
    list.push_back(c);

    c = base_cfg("bad_frames", 108);
    c.bad_pct = 40;
    c.frames = 60;
    list.push_back(c);

    c = base_cfg("fault", 109);
    c.tenants = 4;
    c.fault = 1'b1;
    c.frames = 60;
    c.type_pct = 100;
    c.ready_pct = 30;
    list.push_back(c);

    // Frames far apart leave the faulted tenant idle, so its new messages are counted at once
    c = base_cfg("fault_idle", 123);
    c.tenants = 4;
    c.fault = 1'b1;
    c.fault_idle = 1'b1;
    c.frames = 40;
    c.type_pct = 100;
    c.max_payload = 120;
    c.min_frame_gap = 40;
    c.frame_gap = 80;
    list.push_back(c);

    // The register file latches the fault late, so the scheduler alone keeps the tenant stopped
    c = base_cfg("fault_late_latch", 122);
    c.tenants = 4;
    c.fault = 1'b1;
    c.fault_latch = 40;
    c.frames = 60;
    c.type_pct = 100;
    c.ready_pct = 30;
    c.gap_pct = 0;
    c.frame_gap = 4;
    list.push_back(c);

    // Frames far apart and a late latch, so messages reach the idle tenant while only the
    // scheduler's own fault flag stops it
    c = base_cfg("fault_idle_late_latch", 126);
    c.tenants = 4;
    c.fault = 1'b1;
    c.fault_idle = 1'b1;
    c.fault_latch = 120;
    c.frames = 40;
    c.type_pct = 100;
    c.max_payload = 120;
    c.min_frame_gap = 40;
    c.frame_gap = 80;
    list.push_back(c);

    c = base_cfg("commit", 110);
    c.tenants = 4;
    c.commit = 1'b1;
    c.frames = 80;
    c.max_rows = 4;
    list.push_back(c);

    c = base_cfg("latency", 112);
    c.tenants = 1;
    c.min_len = 20;
    c.max_len = 120;
    c.max_payload = 140;
    c.max_offset = 14;
    c.max_rows = 8;
    c.frame_gap = 120;
    c.type_pct = 100;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.latency = 1'b1;
    list.push_back(c);

    c = base_cfg("line_rate", 115);
    c.frames = 12;
    c.min_len = 64;
    c.max_len = 64;
    c.min_payload = 1472;
    c.max_payload = 1472;
    c.max_offset = 56;
    c.max_rows = 1;
    c.exact_rows = 1'b1;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.frame_gap = 8;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    list.push_back(c);

    // Back-to-back 64-byte messages whose rows all wait on the last beat
    c = base_cfg("bubble_one_bank", 118);
    c.tenants = 1;
    c.frames = 12;
    c.min_len = 64;
    c.max_len = 64;
    c.min_payload = 1472;
    c.max_payload = 1472;
    c.min_offset = 56;
    c.max_offset = 60;
    c.min_rows = 1;
    c.max_rows = 3;
    c.first_bank_rows = 8;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.frame_gap = 8;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.bubble = 1'b1;
    list.push_back(c);

    c = base_cfg("bubble_all_banks", 119);
    c.tenants = 1;
    c.frames = 12;
    c.min_len = 64;
    c.max_len = 64;
    c.min_payload = 1472;
    c.max_payload = 1472;
    c.min_offset = 56;
    c.max_offset = 60;
    c.max_rows = 8;
    c.exact_rows = 1'b1;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.frame_gap = 8;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.bubble = 1'b1;
    list.push_back(c);

    // One-beat messages a few cycles apart, each with eight rows in bank 0
    c = base_cfg("bubble_one_beat", 123);
    c.tenants = 1;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 8;
    c.min_payload = 8;
    c.max_payload = 8;
    c.max_offset = 4;
    c.min_rows = 0;
    c.max_rows = 1;
    c.first_bank_rows = 8;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.min_frame_gap = 7;
    c.frame_gap = 12;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.bubble = 1'b1;
    list.push_back(c);

    // Two one-beat messages one beat apart with four rows each, all in bank 0
    c = base_cfg("bubble_one_beat_pairs", 124);
    c.tenants = 1;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 8;
    c.min_payload = 16;
    c.max_payload = 16;
    c.max_offset = 4;
    c.min_rows = 0;
    c.max_rows = 0;
    c.first_bank_rows = 4;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.min_frame_gap = 12;
    c.frame_gap = 16;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.bubble = 1'b1;
    list.push_back(c);

    // A slot owner with a fitting model and one row a bank gets two one-beat messages back to
    // back, so it is backlogged and some rows go in slots it does not own. Their records still
    // reach scoring urgent, in the owner's aligned cycles only. An idle tenant owns the middle
    // slot of every eight, so rows granted in the free slots behind it wait for the owner's next
    // slot, and rows granted in the free slots behind the owner's slot are offered at once.
    c = base_cfg("owner_backlogged", 127);
    c.tenants = 1;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 8;
    c.min_payload = 16;
    c.max_payload = 16;
    c.max_offset = 4;
    c.min_rows = 1;
    c.max_rows = 1;
    c.exact_rows = 1'b1;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.min_frame_gap = 12;
    c.frame_gap = 16;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.wheel = 1'b1;
    c.slot_stride = 8;
    c.fit = 1'b1;
    c.deficit_rows = 1'b1;
    c.idle_owner = 1'b1;
    list.push_back(c);

    // The same owner with one message at a time, so every row goes in its own slots and every
    // urgent record is offered as soon as it is ready
    c = base_cfg("owner_on_time", 128);
    c.tenants = 1;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 8;
    c.min_payload = 8;
    c.max_payload = 8;
    c.max_offset = 4;
    c.min_rows = 1;
    c.max_rows = 1;
    c.exact_rows = 1'b1;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.min_frame_gap = 12;
    c.frame_gap = 16;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.wheel = 1'b1;
    c.slot_stride = 8;
    c.fit = 1'b1;
    c.own_rows = 1'b1;
    list.push_back(c);

    // Four slot owners with fitting models, tenants 2 and 3 swapping slots in every odd bank, so
    // only tenants 0 and 1 are urgent
    c = base_cfg("wheel_skew", 129);
    c.tenants = 4;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 8;
    c.min_payload = 8;
    c.max_payload = 8;
    c.max_offset = 4;
    c.min_rows = 1;
    c.max_rows = 1;
    c.exact_rows = 1'b1;
    c.type_pct = 100;
    c.gap_pct = 0;
    c.min_frame_gap = 12;
    c.frame_gap = 16;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 4;
    c.no_overflow = 1'b1;
    c.wheel = 1'b1;
    c.slot_stride = 8;
    c.fit = 1'b1;
    c.skew_wheel = 1'b1;
    list.push_back(c);

    // Unequal rows per bank and model changes under back-to-back traffic
    c = base_cfg("lookahead_commit", 120);
    c.tenants = 1;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 40;
    c.max_offset = 30;
    c.max_rows = 8;
    c.gap_pct = 0;
    c.frame_gap = 4;
    c.type_pct = 100;
    c.commit = 1'b1;
    c.release_max = 6;
    list.push_back(c);

    // Models on disjoint banks, so a message can finish before the one ahead of it
    c = base_cfg("lookahead_split", 121);
    c.tenants = 1;
    c.frames = 60;
    c.min_len = 8;
    c.max_len = 40;
    c.max_offset = 30;
    c.max_rows = 6;
    c.split_banks = 1'b1;
    c.gap_pct = 0;
    c.frame_gap = 6;
    c.type_pct = 100;
    c.commit = 1'b1;
    c.release_max = 6;
    list.push_back(c);

    c = base_cfg("short_messages", 113);
    c.tenants = 3;
    c.min_len = 8;
    c.max_len = 24;
    c.short_pct = 20;
    c.max_offset = 8;
    c.max_rows = 2;
    c.gap_pct = 5;
    c.frame_gap = 6;
    c.type_pct = 100;
    list.push_back(c);

    c = base_cfg("reset_under_traffic", 116);
    c.ready_pct = 40;
    c.abort_at = 900;
    list.push_back(c);

    c = base_cfg("after_reset", 117);
    c.frames = 30;
    list.push_back(c);

    c = base_cfg("output_credit", 114);
    c.tenants = 2;
    c.max_rows = 1;
    c.ready_pct = 100;
    c.release_max = 4;
    c.credit_max = 400;
    list.push_back(c);

    c = base_cfg("slow_scoring", 111);
    c.ready_pct = 10;
    c.release_max = 80;
    c.credit_max = 60;
    c.claim_pct = 5;
    list.push_back(c);

    // Run one named test on request, optionally on another seed
    if ($value$plusargs("TEST=%s", only)) begin
      for (int i = list.size() - 1; i >= 0; i--) begin
        if (list[i].name != only) list.delete(i);
      end
      if (list.size() == 0) begin
        $display("test %s: no such test", only);
        failed++;
      end
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      foreach (list[i]) list[i].seed = seed;
    end

    foreach (list[i]) run_test(list[i], passed, failed);
    $display("%0d urgent offers, %0d refused as the model does not fit, %s", urgent_total,
             refused_total, $sformatf("%0d as tokens, %0d behind an unreleased record",
                                      refused_tokens_total, refused_behind_total));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end


  // Find the fewest slots of a bank that a tenant owns in any window, wrapping at the last slot
  function automatic int fewest_owned(int t, int b);
    int fewest;
    fewest = FitWindow;
    for (int start = 0; start < WheelSlots; start++) begin
      int owned;
      owned = 0;
      for (int i = start; i < start + FitWindow; i++) begin
        if (wheel[b][i%WheelSlots].valid && int'(wheel[b][i%WheelSlots].tenant) == t) owned++;
      end
      if (owned < fewest) fewest = owned;
    end
    return fewest;
  endfunction

  // Check a model's rows against the slots of its tenant
  function automatic bit rows_fit(int t, int s);
    for (int b = 0; b < NumBanks; b++) begin
      if (int'(desc[t][s].rows[b].count) > fewest_slots[t][b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check a model's trees, at most two of each parity in a bank
  function automatic bit trees_fit(int t, int s);
    for (int b = 0; b < NumBanks; b++) begin
      int parity_count[2];
      parity_count = '{0, 0};
      for (int i = 0; i < NumSlots; i++) parity_count[i%2] += int'(desc[t][s].trees[b][i]);
      if (parity_count[0] > FitTrees || parity_count[1] > FitTrees) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Keep the first two trees of each parity
  function automatic logic [NumSlots-1:0] trim_trees(logic [NumSlots-1:0] trees);
    int parity_count[2];
    parity_count = '{0, 0};
    for (int i = 0; i < NumSlots; i++) begin
      if (trees[i]) begin
        if (parity_count[i%2] < FitTrees) parity_count[i%2]++;
        else trees[i] = 1'b0;
      end
    end
    return trees;
  endfunction

  // Check that a tenant owns the same slots in every bank
  function automatic bit same_slots(int t);
    for (int b = 1; b < NumBanks; b++) begin
      for (int i = 0; i < WheelSlots; i++) begin
        if ((wheel[b][i].valid && int'(wheel[b][i].tenant) == t)
            != (wheel[0][i].valid && int'(wheel[0][i].tenant) == t)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A cycle is aligned for a tenant when a grant decided in a slot aligned for it would finish in
  // it. The decision came OfferDelay cycles earlier, in bank 0's wheel slot of that cycle.
  function automatic bit aligned(int t, longint at);
    longint decided;
    int slot;
    decided = at - longint'(OfferDelay);
    if (decided < 1 || decided > cycle || cycle - decided >= longint'(SlotHistory)) return 1'b0;
    slot = slot_seen[int'(decided%longint'(SlotHistory))];
    if (slot < 0) return 1'b0;
    return lead_owner(slot) == t;
  endfunction

  // A slot is aligned for its owner, and a free slot for the owner of the nearest owned slot
  // before it in bank 0, wrapping. Without an owned slot the result is -1.
  function automatic int lead_owner(int slot);
    for (int k = 0; k < WheelSlots; k++) begin
      int i;
      i = (slot - k + WheelSlots) % WheelSlots;
      if (wheel[0][i].valid) return int'(wheel[0][i].tenant);
    end
    return -1;
  endfunction

  // A tenant inside its share owns a wheel slot in some bank
  function automatic bit owns_slot(int t);
    for (int b = 0; b < NumBanks; b++) begin
      for (int i = 0; i < WheelSlots; i++) begin
        if (wheel[b][i].valid && (int'(wheel[b][i].tenant) == t)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endmodule
