// Output unit retirement test

module tb_ud_egress;
  import ud_pkg::*;

  localparam int unsigned Period = 10;
  localparam int unsigned CancelBit = ClassW;
  localparam int unsigned DrainCycles = 4000;

  // Entry as the bench wrote it
  typedef struct {
    bit                   token;
    ud_drop_cause_e       cause;
    bit                   fault;
    logic [CountW-1:0]    gap;
    logic [FrameTagW-1:0] frame_tag;
    ud_rec_t              rec;
  } entry_t;

  // Decision sent while its frame was open, cancelled if that frame closes bad
  typedef struct {
    logic [FrameTagW-1:0] frame_tag;
    logic [RecSeqW-1:0]   seq;
  } sent_t;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  ud_dec_t                          dec = '0;
  ud_tenant_cfg_t                   tenant_cfg     [NumTenants];
  ud_frame_t                        frame = '0;
  ud_release_t                      release_ctx;
  logic            [NumTenants-1:0] out_credit;
  ud_egress_evt_t                   evt            [NumTenants];
  logic                             tvalid;
  logic                             tready = 1'b0;
  logic            [      DecW-1:0] tdata;
  logic                             tlast;
  logic            [  DecUserW-1:0] tuser;
  logic            [  DecDestW-1:0] tdest;

  // Bench state
  entry_t                           pending        [NumTenants]                   [$];
  sent_t                            open_sent      [NumTenants]                   [$];
  sent_t                            to_cancel      [NumTenants]                   [$];
  int                               credits        [NumTenants];
  logic            [   RecSeqW-1:0] next_seq       [NumTenants];
  logic            [    MsgNoW-1:0] msg_no         [NumTenants];
  logic            [ FrameTagW-1:0] write_tag      [NumTenants];
  logic            [ FrameTagW-1:0] open_tag;
  logic            [ FrameTagW-1:0] open_tag_last;
  logic                             closing_last;
  bit                               bad_tag        [logic        [FrameTagW-1:0]];
  logic            [NumTenants-1:0] faulted_last;
  longint unsigned                  written        [NumTenants];
  longint unsigned                  retired        [NumTenants];
  longint unsigned                  gap_written    [NumTenants];
  longint unsigned                  gap_counted    [NumTenants];
  longint unsigned                  tokens_retired;
  longint unsigned                  decisions;
  longint unsigned                  cancels;

  // Stimulus knobs
  int                               token_percent;
  int                               write_percent;
  int                               ready_percent;
  int                               close_percent;
  int                               bad_percent;
  int                               fault_percent;
  int                               urgent_percent [NumTenants];
  bit                               writing;

  always #(Period / 2) clk = !clk;

  ud_egress #(
      .dec_t(ud_dec_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dec_i       (dec),
      .tenant_cfg_i(tenant_cfg),
      .frame_i     (frame),
      .release_o   (release_ctx),
      .out_credit_o(out_credit),
      .evt_o       (evt),
      .tvalid_o    (tvalid),
      .tready_i    (tready),
      .tdata_o     (tdata),
      .tlast_o     (tlast),
      .tuser_o     (tuser),
      .tdest_o     (tdest)
  );

  // ---------------------------------------------------------------------------
  // Reporting

  `include "ud_unit_check.svh"

  // ---------------------------------------------------------------------------
  // Expected retirement, checked against the entry at the front of the tenant's queue

  function automatic void check_retirement(int t);
    entry_t                    entry;
    ud_drop_cause_e            want;
    logic           [DecW-1:0] want_data;
    if (pending[t].size() == 0) begin
      check(1'b0, $sformatf("tenant %0d retired an entry it never wrote", t));
      return;
    end
    entry = pending[t].pop_front();
    retired[t]++;

    // Find the outcome from the cause, the tenant fault and the frame close
    if (entry.cause != DropNone) begin
      want = entry.cause;
    end else if (entry.fault || faulted_last[t]) begin
      want = DropFault;
    end else if (bad_tag.exists(entry.frame_tag)) begin
      want = DropVoid;
    end else begin
      want = DropNone;
    end
    check(entry.token == (entry.cause != DropNone), "bench wrote a token without a cause");

    check(evt[t].decision == (want == DropNone), $sformatf(
          "tenant %0d seq %0d: decision %0b, expected %s",
          t,
          entry.rec.seq,
          evt[t].decision,
          want.name()
          ));
    check(evt[t].drop_truncated == (want == DropTruncated), $sformatf(
          "tenant %0d seq %0d: truncated drop %0b, expected %s",
          t,
          entry.rec.seq,
          evt[t].drop_truncated,
          want.name()
          ));
    check(evt[t].drop_fault == (want == DropFault), $sformatf(
          "tenant %0d seq %0d: fault drop %0b, expected %s",
          t,
          entry.rec.seq,
          evt[t].drop_fault,
          want.name()
          ));
    check(evt[t].drop_void == (want == DropVoid), $sformatf(
          "tenant %0d seq %0d: void drop %0b, expected %s",
          t,
          entry.rec.seq,
          evt[t].drop_void,
          want.name()
          ));
    check(evt[t].drop_overflow == entry.gap, $sformatf(
          "tenant %0d seq %0d: %0d overflow drops, expected %0d",
          t,
          entry.rec.seq,
          evt[t].drop_overflow,
          entry.gap
          ));
    gap_counted[t] += longint'(evt[t].drop_overflow);
    if (entry.token) tokens_retired++;

    // A decision stands in the output register from the cycle it is counted
    if (evt[t].decision) begin
      decisions++;
      want_data = {entry.rec.seq, entry.rec.score, entry.rec.margin};
      check(tvalid && (32'(tdest) == t) && !tuser[CancelBit] && (tdata == want_data), $sformatf(
            "tenant %0d seq %0d: output register holds tenant %0d data %h",
            t,
            entry.rec.seq,
            tdest,
            tdata
            ));
      if ((entry.frame_tag == open_tag_last) && !closing_last) begin
        open_sent[t].push_back('{frame_tag: entry.frame_tag, seq: entry.rec.seq});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor, on the values of the cycle that ends at this edge

  always @(posedge clk) begin
    if (rst_n) begin
      // Release every entry at its write, a token as dropped
      if (dec.valid) begin
        check(
            release_ctx.valid && (release_ctx.tenant == dec.tag.tenant)
              && (release_ctx.ctx == dec.tag.ctx),
            "release does not match the write");
        if (dec.tag.token) check(release_ctx.dropped, "token released as a decision");
      end

      for (int t = 0; t < NumTenants; t++) begin
        int count;
        count = int'(evt[t].decision) + int'(evt[t].drop_truncated) + int'(evt[t].drop_fault)
            + int'(evt[t].drop_void);
        check(count <= 1, $sformatf("tenant %0d retired %0d entries in one cycle", t, count));
        if (count != 0) begin
          check_retirement(t);
        end else begin
          check(evt[t].drop_overflow == '0, $sformatf(
                "tenant %0d counted overflow drops without a retirement", t));
        end
        if (out_credit[t]) credits[t]++;
        check(credits[t] <= OutDepth, $sformatf("tenant %0d got back a credit it never gave", t));
      end

      // Cancels go out in ascending order, each for a record of a frame that closed bad
      if (tvalid && tready && tuser[CancelBit]) begin
        int t;
        t = int'(tdest);
        cancels++;
        if (to_cancel[t].size() == 0) begin
          check(1'b0, $sformatf(
                "tenant %0d sent cancel %0d with none due", t, tdata[DecW-1-:RecSeqW]));
        end else begin
          sent_t due;
          due = to_cancel[t].pop_front();
          check(tdata[DecW-1-:RecSeqW] == due.seq, $sformatf(
                "tenant %0d sent cancel %0d, expected %0d", t, tdata[DecW-1-:RecSeqW], due.seq));
        end
      end

      // Keep what the next edge judges by
      faulted_last = '0;
      for (int t = 0; t < NumTenants; t++) faulted_last[t] = tenant_cfg[t].faulted;
      open_tag_last = open_tag;
      closing_last  = frame.valid;
      if (frame.valid) begin
        if (frame.bad) begin
          bad_tag[frame.frame_tag] = 1'b1;
          for (int t = 0; t < NumTenants; t++) begin
            while (open_sent[t].size() != 0) to_cancel[t].push_back(open_sent[t].pop_front());
          end
        end else begin
          for (int t = 0; t < NumTenants; t++) open_sent[t].delete();
        end
        if (bad_tag.exists(frame.frame_tag + 1'b1)) bad_tag.delete(frame.frame_tag + 1'b1);
        open_tag = frame.frame_tag + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  task automatic apply_reset();
    rst_n = 1'b0;
    dec = '0;
    frame = '0;
    tready = 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].enable = 1'b1;
      urgent_percent[t] = 0;
      pending[t].delete();
      open_sent[t].delete();
      to_cancel[t].delete();
      credits[t] = OutDepth;
      next_seq[t] = '0;
      msg_no[t] = '0;
      write_tag[t] = '0;
      written[t] = 0;
      retired[t] = 0;
      gap_written[t] = 0;
      gap_counted[t] = 0;
    end
    bad_tag.delete();
    token_percent = 0;
    write_percent = 0;
    ready_percent = 100;
    close_percent = 0;
    bad_percent = 0;
    fault_percent = 0;
    writing = 1'b0;
    open_tag = '0;
    open_tag_last = '0;
    closing_last = 1'b0;
    faulted_last = '0;
    tokens_retired = 0;
    decisions = 0;
    cancels = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic [CountW-1:0] random_gap();
    case ($urandom_range(
        9
    ))
      0, 1: return CountW'($urandom_range(1, 5));
      2: return $urandom;
      default: return '0;
    endcase
  endfunction

  // Write one record or token of a tenant that holds a credit
  function automatic void write_entry(int t, bit token);
    dec = '0;
    dec.valid = 1'b1;
    dec.urgent = ($urandom_range(99) < urgent_percent[t]);
    dec.fault = !token && ($urandom_range(99) < fault_percent);
    dec.tag.tenant = TenantW'(t);
    dec.tag.ctx = CtxW'($urandom);
    dec.tag.seq = SeqW'(next_seq[t]);
    dec.tag.frame_tag = write_tag[t];
    dec.tag.msg_no = msg_no[t];
    dec.tag.token = token;
    dec.tag.cause = token ? ud_drop_cause_e'($urandom_range(1, 3)) : DropNone;
    dec.tag.gap = random_gap();
    dec.rec.seq = next_seq[t];
    dec.rec.cls = ClassW'($urandom);
    dec.rec.fire = 1'($urandom);
    dec.rec.saturated = 1'($urandom);
    dec.rec.score = SumW'($urandom);
    dec.rec.margin = MarginW'($urandom);
    pending[t].push_back('{token: token, cause: dec.tag.cause, fault: dec.fault,
                         gap: dec.tag.gap, frame_tag: write_tag[t], rec: dec.rec});
    credits[t]--;
    next_seq[t]++;
    msg_no[t]++;
    written[t]++;
    gap_written[t] += longint'(dec.tag.gap);
  endfunction

  // Drive one cycle of random traffic
  task automatic drive_cycle();
    int order[$];
    @(negedge clk);
    dec = '0;
    frame = '0;
    tready = ($urandom_range(99) < ready_percent);

    // Write for the first tenant in a random order that holds a credit
    if (writing && ($urandom_range(99) < write_percent)) begin
      for (int t = 0; t < NumTenants; t++) order.push_back(t);
      order.shuffle();
      foreach (order[i]) begin
        int t;
        t = order[i];
        if (credits[t] > 0) begin
          // Move the tenant on to a later frame, which resets its message numbers. A tenant
          // never writes for a frame more than two closes old, as the scoring latency allows.
          if ((open_tag - write_tag[t] > 2) || ((write_tag[t] != open_tag) && ($urandom_range(
                  3
              ) == 0))) begin
            write_tag[t] = (open_tag - write_tag[t] > 2) ? open_tag : write_tag[t] + 1'b1;
            msg_no[t] = '0;
          end
          write_entry(t, $urandom_range(99) < token_percent);
          break;
        end
      end
    end

    // Close the open frame, never in a cycle that writes
    if (!dec.valid && ($urandom_range(999) < close_percent * 10)) begin
      frame.valid = 1'b1;
      frame.frame_tag = open_tag;
      frame.bad = ($urandom_range(99) < bad_percent);
    end

    // Fault tenants now and then, for a few hundred cycles
    for (int t = 0; t < NumTenants; t++) begin
      if ($urandom_range(9999) < fault_percent) tenant_cfg[t].faulted = !tenant_cfg[t].faulted;
    end
  endtask

  // Stop writing, clear faults, close the open frame good, and wait for every queue to empty
  task automatic drain();
    int cycles;
    writing = 1'b0;
    @(negedge clk);
    dec = '0;
    frame = '0;
    tready = 1'b1;
    for (int t = 0; t < NumTenants; t++) tenant_cfg[t].faulted = 1'b0;
    frame.valid = 1'b1;
    frame.frame_tag = open_tag;
    @(negedge clk);
    frame  = '0;
    cycles = 0;
    while (cycles < DrainCycles) begin
      bit busy;
      @(negedge clk);
      tready = ($urandom_range(99) < 80);
      busy   = tvalid;
      for (int t = 0; t < NumTenants; t++) begin
        busy |= (pending[t].size() != 0) || (to_cancel[t].size() != 0) || (credits[t] != OutDepth);
      end
      if (!busy) break;
      cycles++;
    end
    repeat (4) @(negedge clk);

    // Every entry retired once, with its gap, and every credit and cancel is back
    for (int t = 0; t < NumTenants; t++) begin
      check(pending[t].size() == 0, $sformatf(
            "tenant %0d left %0d entries unretired", t, pending[t].size()));
      check(retired[t] == written[t], $sformatf(
            "tenant %0d wrote %0d and retired %0d", t, written[t], retired[t]));
      check(gap_counted[t] == gap_written[t], $sformatf(
            "tenant %0d wrote %0d overflow drops and counted %0d", t, gap_written[t], gap_counted[t]
            ));
      check(credits[t] == OutDepth, $sformatf(
            "tenant %0d holds %0d credits after the drain", t, credits[t]));
      check(to_cancel[t].size() == 0, $sformatf(
            "tenant %0d owes %0d cancels", t, to_cancel[t].size()));
    end
  endtask

  task automatic report_totals();
    longint unsigned total;
    total = 0;
    foreach (written[t]) total += written[t];
    $display("[%0t]   %0d entries written, %0d decisions, %0d tokens, %0d cancels", $time, total,
             decisions, tokens_retired, cancels);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Tokens retire at the head while the output register stays full
  task automatic test_tokens_stalled();
    begin_test("tokens_stalled", 0);
    apply_reset();
    @(negedge clk);
    write_entry(0, 1'b0);
    @(negedge clk);
    write_entry(0, 1'b0);
    for (int i = 0; i < 3 * (NumTenants - 1); i++) begin
      @(negedge clk);
      write_entry(1 + i % (NumTenants - 1), 1'b1);
    end
    @(negedge clk);
    write_entry(0, 1'b1);
    @(negedge clk);
    dec = '0;
    repeat (3) @(negedge clk);
    for (int t = 1; t < NumTenants; t++) begin
      check(pending[t].size() == 0, $sformatf("tenant %0d tokens wait on a stalled output", t));
    end
    check(pending[0].size() == 2, $sformatf(
          "tenant 0 holds %0d entries behind its stalled record, expected 2", pending[0].size()));
    tready = 1'b1;
    repeat (6) @(negedge clk);
    check(pending[0].size() == 0, "tenant 0 entries did not retire once the output moved");
    drain();
    report_totals();
    end_test();
  endtask

  // Count the stream beats taken over some cycles, the monitor checking each retirement
  task automatic count_beats(input int cycles, output int beats);
    beats = 0;
    repeat (cycles) begin
      if (tvalid && tready && !tuser[CancelBit]) beats++;
      @(negedge clk);
    end
  endtask

  // A record waits at the head with nothing stored behind it, and leaves once sent or dropped
  task automatic test_lone_head();
    int beats;
    begin_test("lone_head", 0);
    apply_reset();

    // Stall a record at the head behind the one in the output register
    @(negedge clk);
    write_entry(0, 1'b0);
    @(negedge clk);
    write_entry(0, 1'b0);
    @(negedge clk);
    dec = '0;
    repeat (3) @(negedge clk);
    check(tvalid && (pending[0].size() == 1), $sformatf(
          "tenant 0 holds %0d entries behind its stalled record, expected 1", pending[0].size()));

    // Send both, then nothing more
    tready = 1'b1;
    count_beats(12, beats);
    $display("[%0t]   %0d beats after the output moved", $time, beats);
    check(beats == 2, $sformatf("%0d beats for 2 records written", beats));
    check(pending[0].size() == 0, "tenant 0 record at the head was not sent");
    check(!tvalid, "stream still valid with every record sent");

    // Stall another record at the head, then fault the tenant so that it drops there
    tready = 1'b0;
    write_entry(0, 1'b0);
    @(negedge clk);
    write_entry(0, 1'b0);
    @(negedge clk);
    dec = '0;
    repeat (2) @(negedge clk);
    tenant_cfg[0].faulted = 1'b1;
    repeat (6) @(negedge clk);
    check(pending[0].size() == 0, $sformatf(
          "tenant 0 holds %0d entries after its head dropped, expected none", pending[0].size()));
    tenant_cfg[0].faulted = 1'b0;
    tready = 1'b1;
    count_beats(12, beats);
    $display("[%0t]   %0d beats after the drop", $time, beats);
    check(beats == 1, $sformatf("%0d beats for 1 record left to send", beats));
    check(credits[0] == OutDepth, $sformatf(
          "tenant 0 holds %0d credits, expected %0d", credits[0], OutDepth));
    drain();
    report_totals();
    end_test();
  endtask

  // Collect the tenants of the next decision beats, the first being the one in the register
  task automatic collect_beats(input int count, output int tenants[$]);
    tenants.delete();
    for (int cycle = 0; (cycle < 20 * count) && (tenants.size() < count); cycle++) begin
      if (tvalid && tready && !tuser[CancelBit]) tenants.push_back(int'(tdest));
      @(negedge clk);
    end
    check(tenants.size() == count, $sformatf("%0d beats, expected %0d", tenants.size(), count));
  endtask

  // Name tenants in decimal, in the order given
  function automatic string tenant_list(int tenants[$]);
    string list;
    list = "";
    foreach (tenants[i]) begin
      list = {list, (i == 0) ? "" : " ", $sformatf("%0d", tenants[i])};
    end
    return list;
  endfunction

  // Stall the output behind one record of a tenant, so that the next writes wait in the queues
  task automatic stall_behind(int t);
    tready = 1'b0;
    @(negedge clk);
    write_entry(t, 1'b0);
  endtask

  // Urgent heads go ahead of those outside their shares, and urgent tenants take turns
  task automatic test_urgent_first();
    localparam int Backlogged = 1;
    localparam int Urgent = 3;
    localparam int Partner = 6;
    localparam int Records = 5;
    int beats[$];
    begin_test("urgent_first", 0);
    apply_reset();
    urgent_percent[Urgent]  = 100;
    urgent_percent[Partner] = 100;

    // Write both tenants' records in a different order each round, then send them all
    for (int round = 0; round < 4; round++) begin
      stall_behind(Backlogged);
      for (int i = 0; i < 2 * Records; i++) begin
        bit urgent;
        case (round)
          0: urgent = (i >= Records);
          1: urgent = (i < Records);
          default: urgent = ((i + round) % 2 == 0);
        endcase
        @(negedge clk);
        write_entry(urgent ? Urgent : Backlogged, 1'b0);
      end
      @(negedge clk);
      dec = '0;
      tready = 1'b1;
      collect_beats(2 * Records + 1, beats);
      $display("[%0t]   round %0d, tenants in order sent: %s", $time, round, tenant_list(beats));
      foreach (beats[i]) begin
        int want;
        want = ((i > 0) && (i <= Records)) ? Urgent : Backlogged;
        check(beats[i] == want, $sformatf(
              "round %0d beat %0d to tenant %0d, expected %0d", round, i, beats[i], want));
      end
    end

    // Alternate two urgent tenants, with the backlogged tenant waiting behind both
    for (int round = 0; round < 2; round++) begin
      stall_behind(Backlogged);
      for (int i = 0; i < 3 * Records; i++) begin
        @(negedge clk);
        write_entry((i % 3 == 0) ? Backlogged : (i % 3 == 1) ? Urgent : Partner, 1'b0);
      end
      @(negedge clk);
      dec = '0;
      tready = 1'b1;
      collect_beats(3 * Records + 1, beats);
      $display("[%0t]   round %0d, tenants in order sent: %s", $time, round, tenant_list(beats));
      foreach (beats[i]) begin
        if ((i == 0) || (i > 2 * Records)) begin
          check(beats[i] == Backlogged, $sformatf(
                "round %0d beat %0d to tenant %0d, expected %0d", round, i, beats[i], Backlogged));
        end else begin
          check((beats[i] == Urgent) || (beats[i] == Partner), $sformatf(
                "round %0d beat %0d to tenant %0d, expected an urgent one", round, i, beats[i]));
          if (i > 1) begin
            check(beats[i] != beats[i-1], $sformatf(
                  "round %0d beats %0d and %0d both to tenant %0d", round, i - 1, i, beats[i]));
          end
        end
      end
    end

    // Load an urgent record that arrives at an empty queue while the backlogged tenant streams
    stall_behind(Backlogged);
    for (int i = 0; i < Records; i++) begin
      @(negedge clk);
      write_entry(Backlogged, 1'b0);
    end
    @(negedge clk);
    dec = '0;
    tready = 1'b1;
    repeat (2) @(negedge clk);
    write_entry(Urgent, 1'b0);
    @(negedge clk);
    dec = '0;
    check(tvalid && (32'(tdest) == Urgent), $sformatf(
          "urgent record at an empty queue waited, tenant %0d in the register", tdest));
    drain();
    report_totals();
    end_test();
  endtask

  task automatic test_random(input string name, input int unsigned seed, input int tokens,
                             input int ready, input int bad, input int faults, input int cycles);
    begin_test(name, seed);
    void'($urandom(seed));
    apply_reset();

    // Rate-limit and weight some tenants, and keep some inside their shares
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t].out_weight = WeightW'($urandom_range(3));
      urgent_percent[t] = 50 * $urandom_range(2);
      if ($urandom_range(3) == 0) begin
        tenant_cfg[t].bucket_rate  = 16'($urandom_range(16, 200));
        tenant_cfg[t].bucket_depth = 16'($urandom_range(4));
      end
    end
    token_percent = tokens;
    write_percent = 60;
    ready_percent = ready;
    close_percent = 2;
    bad_percent = bad;
    fault_percent = faults;
    writing = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      drive_cycle();
      if ((c + 1) % 2000 == 0) $display("[%0t]   %s: %0d cycles", $time, name, c + 1);
    end
    drain();
    report_totals();
    end_test();
  endtask

  initial begin
    for (int t = 0; t < NumTenants; t++) tenant_cfg[t] = '0;
    test_tokens_stalled();
    test_lone_head();
    test_urgent_first();
    test_random("mixed", 1, 30, 70, 0, 0, 6000);
    test_random("mixed", 2, 60, 40, 0, 0, 6000);
    test_random("bad_frames", 3, 30, 60, 40, 0, 6000);
    test_random("faults", 4, 30, 60, 20, 5, 6000);
    finish_tests();
  end

  initial watchdog("tb_ud_egress", 200_000);

endmodule
