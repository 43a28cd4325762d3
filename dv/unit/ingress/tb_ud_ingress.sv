// Ingress unit testbench

module tb_ud_ingress;
  import ud_pkg::*;
  import ud_ingress_ref_pkg::*;

  localparam int unsigned MaxReports = 12;

  // Random traffic settings
  typedef struct {
    string name;
    longint unsigned seed;
    int frames;
    int max_msgs;
    int long_pct;
    int gap_pct;
    int long_gap_pct;
    int len_err_pct;
    int reserved_err_pct;
    int cut_pct;
    int keep_err_pct;
    int user_pct;
    int reset_pct;
    int table_write_pct;
  } traffic_t;

  // Clock and feed
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic feed_tvalid = 1'b0;
  logic [FeedW-1:0] feed_tdata = '0;
  logic [FeedKeepW-1:0] feed_tkeep = '0;
  logic feed_tlast = 1'b0;
  logic feed_tuser = 1'b0;
  field_table_t fields;
  ud_ing_t ing;
  ud_port_evt_t port_evt;
  logic [NumTypes-1:0] type_busy;

  always #5 clk = ~clk;

  ud_ingress #(
      .ing_t(ud_ing_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .feed_tvalid_i(feed_tvalid),
      .feed_tdata_i (feed_tdata),
      .feed_tkeep_i (feed_tkeep),
      .feed_tlast_i (feed_tlast),
      .feed_tuser_i (feed_tuser),
      .fields_i     (fields),
      .ing_o        (ing),
      .port_evt_o   (port_evt),
      .type_busy_o  (type_busy)
  );

  // Scoreboard state
  ingress_ref model = new();
  exp_t exp_hold = ingress_ref::empty();
  beat_t beat_prev = '{default: 0};
  longint unsigned rng_state = 64'h1;
  int table_write_pct = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  string test_name;
  int test_errors;
  int test_updates;

  // Coverage tallies of the current test
  int n_frames;
  int n_bad_frames;
  int n_malformed;
  int n_messages;
  int n_truncated;
  int n_lane1;
  int n_partial;
  int n_absent;
  int n_gap_cycles;
  int n_resets;

  // Draw random numbers
  function automatic longint unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int range(int lo, int hi);
    longint unsigned span = 64'(unsigned'(hi - lo)) + 1;
    return lo + int'(rnd() % span);
  endfunction

  function automatic bit chance(int pct);
    return range(0, 99) < pct;
  endfunction

  function automatic ud_field_t random_entry();
    ud_field_t fd;
    int pick = range(0, 99);
    fd.valid = chance(85);
    fd.big_endian = chance(50);
    fd.is_signed = chance(50);
    fd.width_m1 = 2'(range(0, 3));
    if (pick < 10) fd.offset = 8'd0;
    else if (pick < 20) fd.offset = 8'd1;
    else if (pick < 55) fd.offset = 8'(range(0, 23));
    else if (pick < 85) fd.offset = 8'(range(0, 63));
    else fd.offset = 8'(range(0, 255));
    return fd;
  endfunction

  function automatic void random_table();
    for (int y = 0; y < NumTypes; y++) begin
      for (int f = 0; f < NumFields; f++) begin
        fields[y][f] = random_entry();
      end
    end
  endfunction

  // Compare the outputs with the expected update
  function automatic void report(string what);
    test_errors++;
    if (test_errors <= MaxReports) $display("  MISMATCH %s: %s", test_name, what);
  endfunction

  function automatic void check_lane(int i, exp_lane_t e);
    ud_msg_t m = ing.lane[i];
    string   at = $sformatf("lane %0d seq %0d", i, e.seq);
    if (m.start !== e.start) report($sformatf("%s start %0b expected %0b", at, m.start, e.start));
    if (m.done !== e.done) report($sformatf("%s done %0b expected %0b", at, m.done, e.done));
    if (int'(m.mtype) != e.mtype)
      report($sformatf("%s type %0d expected %0d", at, m.mtype, e.mtype));
    if (m.seq !== e.seq) report($sformatf("%s seq %0d", at, m.seq));
    if (m.frame_tag !== e.frame_tag)
      report($sformatf("%s frame_tag %0d expected %0d", at, m.frame_tag, e.frame_tag));
    if (int'(m.msg_no) != e.msg_no)
      report($sformatf("%s msg_no %0d expected %0d", at, m.msg_no, e.msg_no));
    if (e.done && m.absent !== e.absent)
      report($sformatf("%s absent %h expected %h", at, m.absent, e.absent));
    for (int f = 0; f < NumFields; f++) begin
      if (m.vec.landed[f] !== e.landed[f]) begin
        report($sformatf("%s field %0d landed %0b expected %0b", at, f, m.vec.landed[f], e.landed[f]
               ));
      end
      if (!e.present[f]) continue;
      if (int'(m.vec.known[f]) != e.known[f])
        report($sformatf("%s field %0d known %0d expected %0d", at, f, m.vec.known[f], e.known[f]));
      if (m.vec.key[f] !== e.key[f])
        report($sformatf("%s field %0d key %h expected %h", at, f, m.vec.key[f], e.key[f]));
    end
  endfunction

  function automatic void check(exp_t e);
    if (e.model_error) report($sformatf("reference model: %s", model.error_text));
    for (int i = 0; i < 2; i++) begin
      if (ing.lane[i].valid !== e.lane[i].valid) begin
        report($sformatf(
               "lane %0d valid %0b expected %0b (seq %0d)",
               i,
               ing.lane[i].valid,
               e.lane[i].valid,
               e.lane[i].seq
               ));
      end else if (e.lane[i].valid) begin
        test_updates++;
        check_lane(i, e.lane[i]);
        if (i == 1) n_lane1++;
        for (int f = 0; f < NumFields; f++) begin
          if (e.lane[i].partial[f] && e.lane[i].known[f] != 0) n_partial++;
          if (e.lane[i].absent[f]) n_absent++;
        end
      end
    end
    if (ing.frame.valid !== e.frame_valid) begin
      report($sformatf("frame valid %0b expected %0b", ing.frame.valid, e.frame_valid));
    end else if (e.frame_valid) begin
      test_updates++;
      if (ing.frame.bad !== e.frame_bad) report("frame bad flag");
      if (ing.frame.frame_tag !== e.frame_tag)
        report($sformatf("frame tag %0d expected %0d", ing.frame.frame_tag, e.frame_tag));
    end
    if (port_evt !== e.evt) report($sformatf("port events %b expected %b", port_evt, e.evt));
    if (type_busy !== e.busy) report($sformatf("type busy %h expected %h", type_busy, e.busy));
    n_frames += int'(e.evt.frame);
    n_bad_frames += int'(e.evt.bad_frame);
    n_malformed += int'(e.evt.malformed);
    n_messages += int'(e.evt.message);
    n_truncated += int'(e.evt.truncated);
  endfunction

  // Drive the feed from the stimulus queue, one item per cycle
  typedef struct {
    beat_t beat;
    bit    reset;
  } item_t;

  item_t stim[$];

  initial begin
    forever begin
      item_t item;
      @(negedge clk);
      check(exp_hold);
      if (table_write_pct != 0 && chance(table_write_pct)) begin
        fields[range(0, NumTypes-1)][range(0, NumFields-1)] = random_entry();
      end
      if (stim.size() != 0) begin
        item = stim.pop_front();
      end else begin
        item.beat  = '{default: 0};
        item.reset = 1'b0;
      end
      if (item.reset) begin
        rst_ni = 1'b0;
        model.reset();
        exp_hold = ingress_ref::empty();
      end else begin
        exp_hold = rst_ni ? model.step(beat_prev, fields) : ingress_ref::empty();
        rst_ni   = 1'b1;
      end
      feed_tvalid = item.beat.valid;
      feed_tdata  = item.beat.data;
      feed_tkeep  = item.beat.keep;
      feed_tlast  = item.beat.last;
      feed_tuser  = item.beat.user;
      beat_prev   = rst_ni ? item.beat : '{default: 0};
      if (!item.beat.valid) n_gap_cycles++;
    end
  end

  task automatic flush();
    wait (stim.size() == 0);
  endtask

  function automatic beat_t garbage(bit valid);
    beat_t b;
    b.valid = valid;
    b.data  = {32'(rnd()), 32'(rnd())};
    b.keep  = 8'(rnd());
    b.last  = chance(50);
    b.user  = chance(50);
    return b;
  endfunction

  function automatic void push(beat_t b, bit reset = 1'b0);
    item_t item;
    item.beat  = b;
    item.reset = reset;
    stim.push_back(item);
  endfunction

  function automatic void idle(int cycles);
    repeat (cycles) push(garbage(1'b0));
  endfunction

  function automatic void pulse_reset(int cycles);
    n_resets++;
    repeat (cycles) push(garbage(chance(50)), 1'b1);
  endfunction

  // Queue a frame beat by beat
  function automatic void send_frame(byte unsigned bytes[$], int gap_pct = 0, int bad_beat = -1,
                                     bit [FeedKeepW-1:0] bad_keep = '0, bit user = 1'b0,
                                     int reset_beat = -1);
    int beats = (bytes.size() + BeatBytes - 1) / BeatBytes;
    for (int k = 0; k < beats; k++) begin
      beat_t b;
      int kept = 0;
      if (k == reset_beat) pulse_reset(range(1, 3));
      while (gap_pct != 0 && chance(gap_pct)) idle(chance(10) ? range(2, 20) : 1);
      b = garbage(1'b1);
      for (int i = 0; i < BeatBytes; i++) begin
        if (k * BeatBytes + i < bytes.size()) begin
          b.data[8*i+:8] = bytes[k*BeatBytes+i];
          kept++;
        end
      end
      b.keep = 8'((32'h1 << kept) - 1);
      b.last = (k == beats - 1);
      b.user = b.last && user;
      if (k == bad_beat) b.keep = bad_keep;
      push(b);
    end
  endfunction

  // Build messages
  function automatic void add_message(ref byte unsigned q[$], input int len, input int mtype);
    q.push_back(8'(len));
    q.push_back(8'(mtype));
    for (int i = 2; i < len; i++) q.push_back(8'(rnd()));
  endfunction

  function automatic void cut(ref byte unsigned q[$], input int size);
    while (q.size() > size) void'(q.pop_back());
  endfunction

  function automatic int random_len(int long_pct);
    int pick = range(0, 99);
    if (pick < long_pct) return range(65, 255);
    if (pick < long_pct + 25) return range(25, 64);
    return range(8, 24);
  endfunction

  function automatic bit [FeedKeepW-1:0] bad_keep_pattern(bit last);
    bit [FeedKeepW-1:0] k;
    do begin
      k = chance(30) ? '0 : 8'(rnd());
    end while (ingress_ref::keep_allowed(
        k, last
    ));
    return k;
  endfunction

  // Start and end a test
  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    test_updates = 0;
    n_frames = 0;
    n_bad_frames = 0;
    n_malformed = 0;
    n_messages = 0;
    n_truncated = 0;
    n_lane1 = 0;
    n_partial = 0;
    n_absent = 0;
    n_gap_cycles = 0;
    n_resets = 0;
    model.held_starts = 0;
    model.keep_cuts = 0;
    table_write_pct = 0;
    $display("test %s: started", name);
    pulse_reset(2);
    flush();
  endtask

  task automatic end_test();
    idle(4);
    flush();
    @(negedge clk);
    $display(
        "  frames %0d (bad %0d, malformed %0d), messages %0d (truncated %0d, lane 1 starts %0d)",
        n_frames, n_bad_frames, n_malformed, n_messages, n_truncated, n_lane1);
    $display("  updates checked %0d, partial big-endian keys %0d, absent fields %0d, resets %0d",
             test_updates, n_partial, n_absent, n_resets);
    $display("  starts after a held length byte %0d, messages cut by byte enables %0d",
             model.held_starts, model.keep_cuts);
    if (test_errors == 0 && test_updates != 0 && n_messages != 0) begin
      tests_passed++;
      $display("test %s: passed", test_name);
    end else begin
      tests_failed++;
      $display("test %s: FAILED with %0d mismatches", test_name, test_errors);
    end
  endtask

  // Open with a frame that the parser discards after reset
  function automatic void sync_frame();
    byte unsigned q[$];
    add_message(q, 8, 0);
    send_frame(q);
  endfunction

  // Messages at every byte offset
  task automatic test_offsets();
    byte unsigned q[$];
    begin_test("offsets");
    rng_state = 64'h0123_4567_89ab_cdef;
    random_table();
    for (int f = 0; f < 8; f++) begin
      for (int y = 0; y < NumTypes; y++) begin
        fields[y][f] = '{
            valid: 1'b1,
            big_endian: f[0],
            is_signed: f[1],
            width_m1: 2'(f / 2),
            offset: 8'(f % 2)
        };
      end
    end
    sync_frame();

    // Lengths of nine walk the header through every byte
    q.delete();
    for (int m = 0; m < 24; m++) add_message(q, 9, m % NumTypes);
    send_frame(q);

    // Aligned eight-byte messages
    q.delete();
    for (int m = 0; m < 10; m++) add_message(q, 8, m % NumTypes);
    send_frame(q);

    // Length byte at byte 7 followed by eight-byte messages
    q.delete();
    add_message(q, 15, 3);
    for (int m = 0; m < 6; m++) add_message(q, 8, m);
    add_message(q, 9, 7);
    add_message(q, 17, 8);
    send_frame(q);

    // Longest messages
    q.delete();
    for (int m = 0; m < 4; m++) add_message(q, 255, 15 - m);
    add_message(q, 254, 2);
    send_frame(q, 20);

    // Mixed lengths with gaps
    for (int n = 0; n < 40; n++) begin
      q.delete();
      for (int m = 0; m < range(1, 12); m++) add_message(q, range(8, 40), range(0, 15));
      send_frame(q, 25, -1, '0, chance(20));
      if (chance(30)) idle(range(1, 5));
    end
    end_test();
  endtask

  // Malformed headers, cuts and byte enables
  task automatic test_errors_directed();
    byte unsigned q[$];
    begin_test("errors");
    rng_state = 64'h5555_0000_1234_9876;
    random_table();
    sync_frame();

    // Short length at byte 0
    q.delete();
    add_message(q, 20, 1);
    q[0] = 8'd5;
    add_message(q, 8, 2);
    send_frame(q);

    // Short length after a message
    q.delete();
    add_message(q, 11, 1);
    add_message(q, 12, 4);
    q[11] = 8'd7;
    add_message(q, 8, 2);
    send_frame(q);

    // Reserved bits at byte 0, mid-beat and after a held length byte
    q.delete();
    add_message(q, 10, 1);
    q[1] = 8'h21;
    send_frame(q);
    q.delete();
    add_message(q, 13, 1);
    add_message(q, 9, 2);
    q[14] = 8'h82;
    add_message(q, 9, 2);
    send_frame(q);
    q.delete();
    add_message(q, 15, 5);
    add_message(q, 9, 6);
    q[16] = 8'h16;
    add_message(q, 9, 2);
    send_frame(q);

    // Short length held over from byte 7
    q.delete();
    add_message(q, 23, 5);
    add_message(q, 9, 6);
    q[23] = 8'd2;
    send_frame(q);

    // Eight-byte message after a held length byte, then a bad length at byte 7
    q.delete();
    add_message(q, 15, 5);
    add_message(q, 8, 9);
    add_message(q, 8, 10);
    q[23] = 8'd4;
    send_frame(q);

    // Header cut by tlast at byte 7 and mid-beat
    q.delete();
    add_message(q, 15, 5);
    q.push_back(8'd30);
    send_frame(q);
    q.delete();
    add_message(q, 12, 5);
    q.push_back(8'd30);
    send_frame(q);
    q.delete();
    q.push_back(8'd9);
    send_frame(q);

    // Messages cut by tlast mid-field
    for (int n = 0; n < 30; n++) begin
      q.delete();
      add_message(q, range(8, 30), range(0, 15));
      add_message(q, range(20, 80), range(0, 15));
      cut(q, range(q.size() - 60 > 1 ? q.size() - 60 : 1, q.size() - 1));
      send_frame(q, 10);
    end

    // Byte enables not all ones mid-frame
    q.delete();
    add_message(q, 40, 3);
    add_message(q, 40, 4);
    send_frame(q, 0, 2, 8'h7f);
    q.delete();
    add_message(q, 40, 3);
    add_message(q, 40, 4);
    send_frame(q, 0, 4, 8'h00);
    q.delete();
    add_message(q, 15, 3);
    add_message(q, 40, 4);
    send_frame(q, 0, 2, 8'hfe);

    // Held length byte followed by bad byte enables
    q.delete();
    add_message(q, 15, 5);
    add_message(q, 20, 6);
    send_frame(q, 0, 2, 8'h3f);

    // Bad byte enables on the last beat
    q.delete();
    add_message(q, 20, 3);
    send_frame(q, 0, 2, 8'h00);
    q.delete();
    add_message(q, 20, 3);
    send_frame(q, 0, 2, 8'h05);
    q.delete();
    add_message(q, 16, 3);
    send_frame(q, 0, 1, 8'hf0, 1'b1);

    // Bad frames
    for (int n = 0; n < 10; n++) begin
      q.delete();
      for (int m = 0; m < range(1, 5); m++) add_message(q, range(8, 30), range(0, 15));
      send_frame(q, 20, -1, '0, 1'b1);
    end
    end_test();
  endtask

  // Message numbers saturate at 256
  task automatic test_msg_no();
    byte unsigned q[$];
    begin_test("msg_no");
    rng_state = 64'hfeed_beef_0000_0001;
    random_table();
    sync_frame();
    q.delete();
    for (int m = 0; m < 300; m++) add_message(q, 8, m % NumTypes);
    send_frame(q);
    q.delete();
    for (int m = 0; m < 3; m++) add_message(q, 9, m);
    send_frame(q);
    end_test();
  endtask

  // Reset in mid-frame and resynchronize
  task automatic test_reset();
    byte unsigned q[$];
    begin_test("reset");
    rng_state = 64'h7777_2222_aaaa_0101;
    random_table();

    // First frame after reset is discarded
    q.delete();
    for (int m = 0; m < 4; m++) add_message(q, 12, m);
    send_frame(q);
    for (int n = 0; n < 40; n++) begin
      q.delete();
      for (int m = 0; m < range(1, 8); m++) add_message(q, random_len(10), range(0, 15));
      send_frame(q, 10, -1, '0, 1'b0, chance(40) ? range(0, (q.size() + 7) / 8 - 1) : -1);
      if (chance(20)) begin
        idle(range(0, 3));
        pulse_reset(range(1, 4));
      end
    end
    end_test();
  endtask

  // Random traffic
  task automatic test_random(traffic_t t);
    byte unsigned q[$];
    begin_test(t.name);
    rng_state = t.seed;
    random_table();
    sync_frame();
    table_write_pct = t.table_write_pct;
    for (int n = 0; n < t.frames; n++) begin
      int msgs = range(1, t.max_msgs);
      int bad_beat = -1;
      int reset_beat = -1;
      bit [FeedKeepW-1:0] bad_keep = '0;
      q.delete();
      for (int m = 0; m < msgs; m++) begin
        int start = q.size();
        add_message(q, random_len(t.long_pct), range(0, 15));
        if (chance(t.len_err_pct)) q[start] = 8'(range(0, 7));
        if (chance(t.reserved_err_pct)) q[start+1] = q[start+1] | 8'(range(1, 15) << 4);
      end
      if (chance(t.cut_pct)) cut(q, range(1, q.size()));
      if (chance(t.keep_err_pct)) begin
        int beats = (q.size() + 7) / 8;
        bad_beat = range(0, beats - 1);
        bad_keep = bad_keep_pattern(bad_beat == beats - 1);
      end
      if (chance(t.reset_pct)) reset_beat = range(0, (q.size() + 7) / 8 - 1);
      send_frame(q, t.gap_pct, bad_beat, bad_keep, chance(t.user_pct), reset_beat);
      if (chance(t.gap_pct)) idle(chance(t.long_gap_pct) ? range(5, 40) : range(1, 3));
      if ((n + 1) % 500 == 0) begin
        flush();
        $display("  %0d frames sent", n + 1);
      end
    end
    end_test();
  endtask

  // Test list
  initial begin
    traffic_t t;
    for (int y = 0; y < NumTypes; y++) fields[y] = '0;
    test_offsets();
    test_errors_directed();
    test_msg_no();
    test_reset();

    t = '{
        name: "random_clean",
        seed: 64'd1001,
        frames: 1500,
        max_msgs: 10,
        long_pct: 5,
        gap_pct: 0,
        long_gap_pct: 0,
        len_err_pct: 0,
        reserved_err_pct: 0,
        cut_pct: 0,
        keep_err_pct: 0,
        user_pct: 0,
        reset_pct: 0,
        table_write_pct: 0
    };
    test_random(t);
    t = '{
        name: "random_gaps",
        seed: 64'd2002,
        frames: 1500,
        max_msgs: 10,
        long_pct: 10,
        gap_pct: 30,
        long_gap_pct: 10,
        len_err_pct: 0,
        reserved_err_pct: 0,
        cut_pct: 20,
        keep_err_pct: 0,
        user_pct: 10,
        reset_pct: 0,
        table_write_pct: 20
    };
    test_random(t);
    t = '{
        name: "random_errors",
        seed: 64'd3003,
        frames: 2000,
        max_msgs: 8,
        long_pct: 5,
        gap_pct: 15,
        long_gap_pct: 10,
        len_err_pct: 3,
        reserved_err_pct: 3,
        cut_pct: 30,
        keep_err_pct: 10,
        user_pct: 15,
        reset_pct: 0,
        table_write_pct: 10
    };
    test_random(t);
    t = '{
        name: "random_long",
        seed: 64'd4004,
        frames: 600,
        max_msgs: 6,
        long_pct: 60,
        gap_pct: 10,
        long_gap_pct: 5,
        len_err_pct: 1,
        reserved_err_pct: 1,
        cut_pct: 20,
        keep_err_pct: 5,
        user_pct: 5,
        reset_pct: 0,
        table_write_pct: 30
    };
    test_random(t);
    t = '{
        name: "random_reset",
        seed: 64'd5005,
        frames: 1000,
        max_msgs: 8,
        long_pct: 10,
        gap_pct: 10,
        long_gap_pct: 10,
        len_err_pct: 2,
        reserved_err_pct: 2,
        cut_pct: 20,
        keep_err_pct: 5,
        user_pct: 10,
        reset_pct: 8,
        table_write_pct: 10
    };
    test_random(t);
    t = '{
        name: "random_mix",
        seed: 64'd6006,
        frames: 2000,
        max_msgs: 12,
        long_pct: 15,
        gap_pct: 5,
        long_gap_pct: 20,
        len_err_pct: 1,
        reserved_err_pct: 1,
        cut_pct: 15,
        keep_err_pct: 3,
        user_pct: 10,
        reset_pct: 1,
        table_write_pct: 50
    };
    test_random(t);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
