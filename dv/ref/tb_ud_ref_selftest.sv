// Reference model self-test

module tb_ud_ref_selftest;
  import ud_ref_pkg::*;

  // The image decoder reads only some bits of each table word, and a helper class sits in this file
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  typedef byte unsigned ud_frame_bytes[$];

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Table images rebuilt from the load and register writes
  class ud_image;
    bit [63:0] staging[32];
    bit [63:0] lanes[8][32][32];
    bit [63:0] headers[8][32];
    bit [63:0] tree_table[8][16];
    bit [15:0] leaves[8][2][512];
    int unsigned regs[int unsigned];

    function new();
      for (int l = 0; l < 32; l++) staging[l] = '0;
      for (int b = 0; b < 8; b++) begin
        for (int r = 0; r < 32; r++) begin
          headers[b][r] = '0;
          for (int l = 0; l < 32; l++) lanes[b][r][l] = '0;
        end
        for (int s = 0; s < 16; s++) tree_table[b][s] = '0;
        for (int h = 0; h < 2; h++) for (int w = 0; w < 512; w++) leaves[b][h][w] = '0;
      end
    endfunction

    function void axi(longint unsigned addr, longint unsigned data);
      longint unsigned index;
      if (addr < 64'h100) staging[addr[7:3]] = data;
      else if (addr >= 64'h8000 && addr < 64'h8800) begin
        index = (addr - 64'h8000) >> 3;
        headers[index[7:5]][index[4:0]] = data;
        lanes[index[7:5]][index[4:0]] = staging;
        for (int l = 0; l < 32; l++) staging[l] = '0;
      end else if (addr >= 64'h10000 && addr < 64'h10400) begin
        index = (addr - 64'h10000) >> 3;
        tree_table[index[6:4]][index[3:0]] = data;
      end else if (addr >= 64'h20000 && addr < 64'h30000) begin
        index = (addr - 64'h20000) >> 3;
        leaves[index[12:10]][index[9]][index[8:0]] = data[15:0];
      end else $fatal(1, "image: load address %h outside the map", addr);
    endfunction

    function int unsigned reg_of(int unsigned addr);
      return regs.exists(addr) ? regs[addr] : 0;
    endfunction

    // Check the descriptor rules on the encoded tables
    function string check_desc(int tenant, int slot);
      int unsigned base;
      bit [31:0] features;
      base = 32'h2000 + 32'h400 * 32'(tenant) + 32'h100 + 32'h80 * 32'(slot);
      features = reg_of(base + 32'h08);
      for (int b = 0; b < 8; b++) begin
        int unsigned rows;
        bit [15:0] mask;
        rows = reg_of(base + 32'h20 + 32'(4 * b));
        mask = 16'(reg_of(base + 32'h40 + 32'(4 * b)));
        for (int r = int'(rows[4:0]); r < int'(rows[4:0]) + int'(rows[13:8]); r++) begin
          for (int k = 0; k < 4; k++)
          if (headers[b][r][5*k+4] && !mask[headers[b][r][5*k+:4]])
            return $sformatf(
                "bank %0d row %0d header entry %0d names slot %0d", b, r, k, headers[b][r][5*k+:4]
            );
          for (int l = 0; l < 32; l++) begin
            bit [63:0] word;
            bit [63:0] entry;
            word = lanes[b][r][l];
            if (!word[63]) continue;
            if (!headers[b][r][5*int'(word[49:48])+4])
              return $sformatf("bank %0d row %0d lane %0d selects an empty entry", b, r, l);
            if (!features[word[36:32]])
              return $sformatf("bank %0d row %0d lane %0d feature outside the mask", b, r, l);
            entry = tree_table[b][headers[b][r][5*int'(word[49:48])+:4]];
            if (int'(word[45:40]) >= (1 << entry[26:24]))
              return $sformatf("bank %0d row %0d lane %0d below the tree depth", b, r, l);
          end
        end
      end
      return "";
    endfunction

    // QuickScorer evaluation of descriptor slot of a tenant
    function void evaluate(int tenant, int slot, bit [31:0] keys[32], ref longint sums[8]);
      int unsigned base;
      int nout;
      base = 32'h2000 + 32'h400 * 32'(tenant) + 32'h100 + 32'h80 * 32'(slot);
      nout = int'(reg_of(base + 32'h04) & 32'hF);
      for (int c = 0; c < 8; c++) begin
        bit [23:0] raw;
        raw = 24'(reg_of(base + 32'h60 + 32'(4 * c)));
        sums[c] = (c < nout) ? longint'(signed'(raw)) : 0;
      end
      for (int b = 0; b < 8; b++) begin
        int unsigned rows;
        bit [15:0] mask;
        longint unsigned live[16];
        rows = reg_of(base + 32'h20 + 32'(4 * b));
        mask = 16'(reg_of(base + 32'h40 + 32'(4 * b)));
        for (int s = 0; s < 16; s++) live[s] = '1;
        for (int r = int'(rows[4:0]); r < int'(rows[4:0]) + int'(rows[13:8]); r++)
        for (int l = 0; l < 32; l++) begin
          bit [63:0] word;
          int sel;
          int pos;
          int d;
          int first;
          word = lanes[b][r][l];
          sel  = int'(word[49:48]);
          if (!word[63] || !headers[b][r][5*sel+4]) continue;
          if (keys[word[36:32]] <= word[31:0]) continue;
          pos = int'(word[45:40]);
          d   = 0;
          while ((2 << d) <= pos) d++;
          first = (2 * pos - (2 << d)) << (5 - d);
          live[headers[b][r][5*sel+:4]] &= ~(((64'd1 << (32 >> d)) - 1) << first);
        end
        for (int s = 0; s < 16; s++) begin
          bit [63:0] entry;
          bit [8:0] word;
          int exit_slot;
          if (!mask[s]) continue;
          entry = tree_table[b][s];
          exit_slot = 0;
          while (!live[s][exit_slot]) exit_slot++;
          word = 9'(int'(entry[8:0]) + (exit_slot >> (6 - int'(entry[26:24]))));
          if (int'(entry[18:16]) < nout)
            sums[entry[18:16]] += longint'(signed'(leaves[b][s%2][word]));
        end
      end
    endfunction
  endclass

  // Zero-filled message with its header
  function automatic void new_msg(ref byte unsigned q[$], input int length, input int type_);
    q.delete();
    for (int i = 0; i < length; i++) q.push_back(8'h00);
    q[0] = 8'(length);
    q[1] = 8'(type_);
  endfunction

  function automatic void append(ref byte unsigned frame[$], ref byte unsigned msg[$]);
    foreach (msg[i]) frame.push_back(msg[i]);
  endfunction

  // New model state with the after-reset frame consumed
  function automatic ud_ref fresh_ref();
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned dummy[$];
    r = new();
    new_msg(dummy, 8, 0);
    r.frame(dummy, 1'b0, recs);
    return r;
  endfunction

  // Model with one depth-0 tree per entry of leaves
  function automatic ud_model flat_model(ud_field_table ft, int tenant, int slot, int type_mask,
                                         int nout, int classes[$], int values[$]);
    ud_model m;
    ud_tree  tree;
    m = new(tenant, slot);
    m.type_mask = type_mask;
    m.nout = nout;
    foreach (classes[i]) begin
      tree = m.add_tree(i, 0, classes[i]);
      tree.set_leaf(1, shortint'(values[i]));
    end
    void'(m.layout(ft, 0, 31, 0, 511));
    return m;
  endfunction

  // Check a record field by field
  function automatic void check_rec(ud_exp_rec rec, int tenant, int unsigned seq, int cls,
                                    int score, int unsigned margin, bit fire, bit sat, string what);
    check(
        rec != null && rec.tenant == tenant && rec.seq == seq && rec.cls == cls && rec.score == score &&
          rec.margin == margin && rec.fire == fire && rec.sat == sat && !rec.cancel,
        $sformatf("%s: got %s", what, (rec == null) ? "none" : rec.sprint()));
  endfunction

  // Field extraction, every width, signedness and byte order
  task automatic test_keys();
    ud_field_table ft;
    ud_model m;
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned msg[$];
    byte unsigned pre[$];
    byte unsigned frame[$];
    bit [31:0] expect_key[20];
    byte unsigned bytes[24] = '{
        8'd24,
        8'd3,
        8'h80,
        8'h80,
        8'h34,
        8'h12,
        8'hFF,
        8'hFE,
        8'h01,
        8'h00,
        8'h80,
        8'h7F,
        8'hFF,
        8'h7F,
        8'h80,
        8'h00,
        8'h00,
        8'h01,
        8'hEF,
        8'hBE,
        8'hAD,
        8'hDE,
        8'h05,
        8'hAA
    };
    $display("test keys");
    ft = new();
    ft.set_field(3, 0, 2, 1, 0, 0);
    ft.set_field(3, 1, 3, 1, 1, 0);
    ft.set_field(3, 2, 4, 2, 0, 0);
    ft.set_field(3, 3, 4, 2, 0, 1);
    ft.set_field(3, 4, 6, 2, 1, 1);
    ft.set_field(3, 5, 8, 3, 1, 0);
    ft.set_field(3, 6, 8, 3, 0, 1);
    ft.set_field(3, 7, 18, 4, 0, 0);
    ft.set_field(3, 8, 18, 4, 1, 0);
    ft.set_field(3, 9, 14, 4, 1, 1);
    ft.set_field(3, 10, 22, 1, 0, 1);
    ft.set_field(3, 11, 12, 2, 1, 0);
    ft.set_field(3, 12, 10, 2, 1, 1);
    ft.set_field(3, 13, 15, 3, 0, 0);
    ft.set_field(3, 14, 20, 3, 1, 1);
    ft.set_field(3, 15, 0, 1, 0, 0);
    ft.set_field(3, 16, 13, 4, 0, 1);
    ft.set_field(3, 17, 23, 1, 1, 1);
    ft.set_field(3, 18, 16, 2, 1, 0);
    ft.set_field(3, 19, 22, 2, 0, 0);
    ft.set_field(3, 20, 23, 2, 0, 0);
    expect_key = '{
        32'h0000_0080,
        32'h7FFF_FF80,
        32'h0000_1234,
        32'h0000_3412,
        32'h7FFF_FFFE,
        32'h7F80_0001,
        32'h0001_0080,
        32'hDEAD_BEEF,
        32'h5EAD_BEEF,
        32'h0000_0001,
        32'h0000_0005,
        32'h8000_7FFF,
        32'h7FFF_807F,
        32'h0001_0000,
        32'h7FAD_DE05,
        32'h0000_0018,
        32'h7F80_0000,
        32'h7FFF_FFAA,
        32'h8000_0100,
        32'h0000_AA05
    };
    foreach (bytes[i]) msg.push_back(bytes[i]);
    for (int f = 0; f < 20; f++)
      check(ud_extract_key(msg, 0, ft.entry[3][f]) == expect_key[f], $sformatf(
            "key of field %0d = %h", f, ud_extract_key(msg, 0, ft.entry[3][f])));

    // Round trip through place_key
    for (int f = 0; f < 20; f++) begin
      byte unsigned copy[$];
      new_msg(copy, 24, 3);
      ft.place_key(copy, 3, f, expect_key[f]);
      check(ft.read_key(copy, 3, f) == expect_key[f], $sformatf("place_key field %0d", f));
    end

    // Same keys through the parser, at payload offsets 0 and 13
    r = fresh_ref();
    r.write_field_table(ft);
    r.onnx_log = 1'b1;
    m = flat_model(ft, 0, 0, 32'h0008, 1, '{0}, '{7});
    m.feature_mask = 32'h000F_FFFF;
    r.set_tenant(0, 1'b1);
    r.write_desc(0, m);
    r.commit(0);
    new_msg(pre, 13, 5);
    append(frame, msg);
    append(frame, pre);
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 2, "two records from the key frame");
    check(r.vec_log.size() == 2, "two vectors logged");
    for (int n = 0; n < 2 && n < r.vec_log.size(); n++)
      for (int f = 0; f < 32; f++)
        check(r.vec_log[n].keys[f] == ((f < 20) ? expect_key[f] : 32'd0), $sformatf(
              "parsed key %0d of message %0d = %h", f, n, r.vec_log[n].keys[f]));
    if (recs.size() == 2) begin
      check(recs[0].frame_byte_last_ref == 23, $sformatf(
            "last referenced byte %0d, expected 23", recs[0].frame_byte_last_ref));
      check(recs[1].frame_byte_last_ref == 60, $sformatf(
            "last referenced byte %0d, expected 60", recs[1].frame_byte_last_ref));
      check(recs[0].seq == 0 && recs[1].seq == 2,
            "sequence numbers count the unsubscribed message");
      check(recs[1].msg_in_frame == 2, "message index within the frame");
    end
    check(r.messages == 3 && r.subscribed[0] == 2, "messages and subscriptions of the key frame");

    // A referenced field past the message length is absent
    m.feature_mask = 32'h001F_FFFF;
    recs.delete();
    r.frame(msg, 1'b0, recs);
    check(recs.size() == 0 && r.drop_truncated[0] == 1 && r.truncated == 0,
          "field past the message length drops the message");
  endtask

  // Full-depth tree walked by hand, path LRRLRL to leaf 26
  function automatic ud_model full_tree_model(ud_field_table ft, int tenant, int min_score);
    ud_model m;
    ud_tree tree;
    int on_path[64];
    for (int p = 0; p < 64; p++) on_path[p] = -1;
    on_path[1] = 0;
    on_path[2] = 1;
    on_path[5] = 1;
    on_path[11] = 0;
    on_path[22] = 1;
    on_path[45] = 0;
    m = new(tenant, 0);
    m.type_mask = 32'h0002;
    m.nout = 1;
    m.base[0] = 100;
    m.fire_classes = 1;
    m.fire_min_score = min_score;
    m.fire_min_margin = 65535;
    tree = m.add_tree(13, 6, 0);
    for (int p = 1; p < 64; p++) begin
      int d;
      d = ud_level(p);
      if (on_path[p] == 0) tree.set_node(p, d, 32'(1000 + d));
      else if (on_path[p] == 1) tree.set_node(p, d, 32'(999 + d));
      else tree.set_node(p, d, (p % 2 == 0) ? 32'h0 : 32'hFFFF_FFFF);
    end
    for (int i = 0; i < 64; i++) tree.set_leaf(64 + i, shortint'(3 * i - 50));
    void'(m.layout(ft, 4, 9, 100, 300));
    return m;
  endfunction

  task automatic test_trees();
    ud_field_table ft;
    ud_model m0;
    ud_model m1;
    ud_tree tree;
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned msg[$];
    bit [31:0] keys[32];
    $display("test trees");
    ft = new();
    for (int d = 0; d < 6; d++) ft.set_field(1, d, 2 + 2 * d, 2, 0, 0);
    m0 = full_tree_model(ft, 0, 128);
    m1 = full_tree_model(ft, 1, 129);
    check(m0.check(ft, 4, 9, 0, 15, 100, 300) == "", "full tree placement rules");
    check(m0.feature_mask == 32'h3F, "full tree feature mask");
    check(m0.row_count[5] == 2 && m0.row_first[5] == 4, "63 nodes in two rows of bank 5");

    // Walk and exit slot directly
    for (int f = 0; f < 32; f++) keys[f] = (f < 6) ? 32'(1000 + f) : 32'd0;
    tree = m0.trees[0];
    check(tree.walk(keys) == 26, $sformatf("walk reaches word %0d, expected 26", tree.walk(keys)));
    check(tree.exit_slot(keys) == 26, $sformatf("exit slot %0d, expected 26", tree.exit_slot(keys)
          ));
    check(tree.value(keys) == 28, "leaf value of word 26");

    // Through the parser on two tenants
    r = fresh_ref();
    r.write_field_table(ft);
    r.set_tenant(0, 1'b1);
    r.set_tenant(1, 1'b1);
    r.write_desc(0, m0);
    r.write_desc(1, m1);
    r.commit(0);
    r.commit(1);
    new_msg(msg, 16, 1);
    for (int d = 0; d < 6; d++) begin
      msg[2+2*d] = 8'(8'hE8 + d);
      msg[3+2*d] = 8'h03;
    end
    r.frame(msg, 1'b0, recs);
    check(recs.size() == 2, "one record per tenant");
    if (recs.size() == 2) begin
      check_rec(recs[0], 0, 0, 0, 128, 65535, 1, 0, "full tree tenant 0");
      check_rec(recs[1], 1, 0, 0, 128, 65535, 0, 0, "full tree tenant 1 below fire score");
      check(recs[0].tdata() == 64'h0000_0000_0080_FFFF, $sformatf("tdata %h", recs[0].tdata()));
      check(recs[0].tuser() == 6'h10 && recs[1].tuser() == 6'h00, "tuser of the full tree records");
      check(recs[1].tdest() == 3'd1, "tdest of tenant 1");
      check(recs[0].frame_byte_last_ref == 13, "last referenced byte of the full tree");
    end

    // Unbalanced depth-3 tree with nodes 1, 3 and 6
    m0   = new(0, 0);
    tree = m0.add_tree(0, 3, 0);
    tree.set_node(1, 0, 10);
    tree.set_node(3, 0, 100);
    tree.set_node(6, 0, 50);
    tree.set_leaf(2, 7);
    tree.set_leaf(7, 9);
    tree.set_leaf(12, 11);
    tree.set_leaf(13, 13);
    check(
        tree.leaf[0] == 7 && tree.leaf[3] == 7 && tree.leaf[4] == 11 && tree.leaf[5] == 13 &&
          tree.leaf[6] == 9 && tree.leaf[7] == 9,
        "unbalanced leaves replicated");
    keys[0] = 50;
    check(tree.walk(keys) == 4 && tree.exit_slot(keys) == 32, "unbalanced walk at key 50");
    keys[0] = 5;
    check(tree.walk(keys) == 0 && tree.exit_slot(keys) == 0, "unbalanced walk at key 5");
    keys[0] = 101;
    check(tree.walk(keys) == 6 && tree.exit_slot(keys) == 48 && tree.value(keys) == 9,
          "unbalanced walk at key 101");
  endtask

  // Ties, saturation, single output and negative fire score
  task automatic test_scores();
    ud_field_table ft;
    ud_model m;
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned msg[$];
    $display("test scores");
    ft = new();
    new_msg(msg, 8, 4);

    // Equal top scores, lower class wins
    r = fresh_ref();
    r.onnx_log = 1'b1;
    m = flat_model(ft, 2, 0, 32'h0010, 4, '{1, 2, 5, 3}, '{300, 500, 10000, 0});
    m.base[0] = 100;
    m.base[1] = 200;
    m.base[2] = 0;
    m.base[3] = 499;
    m.fire_classes = 32'h02;
    m.fire_min_score = 500;
    m.fire_min_margin = 0;
    r.set_tenant(2, 1'b1);
    r.write_desc(2, m);
    r.commit(2);
    r.frame(msg, 1'b0, recs);
    check(recs.size() == 1, "tie record");
    if (recs.size() == 1) begin
      check_rec(recs[0], 2, 0, 1, 500, 0, 1, 0, "equal top scores");
      check(recs[0].tuser() == 6'h11 && recs[0].tdata() == 64'h0000_0000_01F4_0000,
            "tie record encoding");
      check(recs[0].frame_byte_last_ref == 1, "no referenced field points at the header");
    end

    // Exact sums saturate once to the 24-bit range
    m = flat_model(ft, 2, 1, 32'h0010, 2, '{0, 0, 0, 1}, '{32767, 32767, 32767, -1});
    m.base[0] = 8388000;
    m.base[1] = -8388608;
    r.write_desc(2, m);
    r.commit(2);
    recs.delete();
    r.frame(msg, 1'b0, recs);
    if (recs.size() == 1) begin
      check_rec(recs[0], 2, 1, 0, 8388607, 65535, 0, 1, "saturated sums");
      check(recs[0].tuser() == 6'h20 && recs[0].tdata() == 64'h0000_017F_FFFF_FFFF,
            "saturated encoding");
      check(recs[0].sums[0] == 8486301 && recs[0].sums[1] == -8388609,
            "exact sums before saturation");
    end else check(0, "saturated record");

    // A sum that only passes the range on the way is not saturated
    m = flat_model(ft, 2, 0, 32'h0010, 2, '{0, 0}, '{32767, -32767});
    m.base[0] = 8388600;
    m.base[1] = 8318600;
    r.write_desc(2, m);
    r.commit(2);
    recs.delete();
    r.frame(msg, 1'b0, recs);
    if (recs.size() == 1)
      check_rec(recs[0], 2, 2, 0, 8388600, 65535, 0, 0, "saturated once at the end");
    else check(0, "saturate-once record");

    // Two classes saturated to the top tie
    m = flat_model(ft, 2, 1, 32'h0010, 3, '{0, 1}, '{1, 5});
    m.base[0] = 8388607;
    m.base[1] = 8388607;
    m.fire_classes = 32'h01;
    m.fire_min_score = 8388607;
    m.fire_min_margin = 0;
    r.write_desc(2, m);
    r.commit(2);
    recs.delete();
    r.frame(msg, 1'b0, recs);
    if (recs.size() == 1) check_rec(recs[0], 2, 3, 0, 8388607, 0, 1, 1, "saturated tie");
    else check(0, "saturated tie record");

    // Single output with a negative score and fire threshold
    m = flat_model(ft, 2, 0, 32'h0010, 1, '{0, 3}, '{-100, 77});
    m.base[0] = -4900;
    m.fire_classes = 32'h01;
    m.fire_min_score = 32'h00FF_EC78;
    m.fire_min_margin = 65535;
    r.write_desc(2, m);
    r.commit(2);
    recs.delete();
    r.frame(msg, 1'b0, recs);
    if (recs.size() == 1) begin
      check_rec(recs[0], 2, 4, 0, -5000, 65535, 1, 0, "single output negative score");
      check(recs[0].tdata() == 64'h0000_04FF_EC78_FFFF, $sformatf(
            "negative score encoding %h", recs[0].tdata()));
    end else check(0, "single output record");
    check(r.vec_log.size() == 5 && r.vec_log[1].sums[0] == 8486301, "vectors log exact sums");
  endtask

  // Truncation, malformed headers, tkeep faults and bad frames
  task automatic test_errors();
    ud_field_table ft;
    ud_model m0;
    ud_model m1;
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned msg[$];
    byte unsigned frame[$];
    bit [63:0] data[$];
    bit [7:0] keep[$];
    $display("test errors");
    ft = new();
    ft.set_field(2, 0, 4, 2, 0, 0);
    ft.set_field(2, 1, 24, 2, 0, 0);
    r = fresh_ref();
    r.write_field_table(ft);
    m0 = new(0, 0);
    m0.type_mask = 32'h0004;
    m0.add_tree(0, 1, 0).set_node(1, 0, 32'hFFFF);
    m0.trees[0].set_leaf(2, 5);
    m0.trees[0].set_leaf(3, 6);
    void'(m0.layout(ft, 0, 31, 0, 511));
    m1 = new(1, 0);
    m1.type_mask = 32'h0004;
    m1.add_tree(1, 1, 0).set_node(1, 1, 32'hFFFF);
    m1.trees[0].set_leaf(2, 8);
    m1.trees[0].set_leaf(3, 9);
    void'(m1.layout(ft, 0, 31, 0, 511));
    check(m0.feature_mask == 32'h1 && m1.feature_mask == 32'h2, "feature masks from the nodes");
    r.set_tenant(0, 1'b1);
    r.set_tenant(1, 1'b1);
    r.write_desc(0, m0);
    r.write_desc(1, m1);
    r.commit(0);
    r.commit(1);

    // Cut by tlast at byte 20 of 40: field 0 landed, field 1 absent
    new_msg(msg, 40, 2);
    msg = msg[0:19];
    r.frame(msg, 1'b0, recs);
    check(
        recs.size() == 1 && recs[0].tenant == 0 && recs[0].score == 5 && recs[0].frame_byte_last_ref == 5,
        "truncated message keeps the landed field");
    check(
        r.truncated == 1 && r.drop_truncated[1] == 1 && r.drop_truncated[0] == 0 && r.decisions[0] == 1,
        "truncated message drops the tenant of the absent field");

    // Field 1 ends past a length of 25
    recs.delete();
    new_msg(msg, 25, 2);
    r.frame(msg, 1'b0, recs);
    check(recs.size() == 1 && r.drop_truncated[1] == 2 && r.truncated == 1, "field past length 25");

    // Field 1 lands on the last byte of a truncated message
    recs.delete();
    new_msg(msg, 40, 2);
    msg = msg[0:25];
    r.frame(msg, 1'b0, recs);
    check(
        recs.size() == 2 && r.truncated == 2 && recs[1].tenant == 1 && recs[1].score == 8 &&
          recs[1].frame_byte_last_ref == 25,
        "field on the last byte of a cut message lands");
    check(r.messages == 3 && r.frames == 3 && r.malformed == 0, "port counters after truncation");

    // Length 5 is malformed and skips the rest of the frame
    recs.delete();
    frame.delete();
    new_msg(msg, 16, 2);
    append(frame, msg);
    new_msg(msg, 8, 2);
    msg[0] = 8'd5;
    append(frame, msg);
    new_msg(msg, 16, 2);
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 1 && r.messages == 4 && r.malformed == 1 && r.drop_truncated[1] == 3,
          "length below 8 skips the frame");

    // Nonzero reserved bits
    recs.delete();
    frame.delete();
    new_msg(msg, 16, 2);
    append(frame, msg);
    msg[1] = 8'h12;
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 1 && r.messages == 5 && r.malformed == 2, "reserved bits skip the frame");

    // Header cut after its length byte
    recs.delete();
    frame.delete();
    new_msg(msg, 16, 2);
    append(frame, msg);
    frame.push_back(8'd16);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 1 && r.messages == 6 && r.malformed == 3 && r.truncated == 2,
          "header cut after the length byte");

    // Header complete at the frame end starts a truncated message
    recs.delete();
    frame.push_back(8'd2);
    r.frame(frame, 1'b0, recs);
    check(
        recs.size() == 1 && r.messages == 8 && r.malformed == 3 && r.truncated == 3 &&
          r.drop_truncated[0] == 1 && r.subscribed[0] == 8,
        "header-only message is truncated");
    check(r.seq == 8, "sequence after eight messages");

    // Partial keep on a middle beat ends the message before that beat
    recs.delete();
    data = '{64'h0000_FFFF_0000_0210, 64'h0, 64'h0};
    keep = '{8'hFF, 8'h0F, 8'h01};
    r.frame_beats(data, keep, 1'b0, recs);
    check(
        recs.size() == 1 && recs[0].score == 5 && r.truncated == 4 && r.malformed == 4 && r.messages == 9,
        "tkeep fault truncates and skips");

    // Gapped keep on the last beat drops only that beat
    recs.delete();
    data = '{64'h0000_0000_0000_0210, 64'h0, 64'h0};
    keep = '{8'hFF, 8'hFF, 8'h05};
    r.frame_beats(data, keep, 1'b0, recs);
    check(recs.size() == 1 && r.truncated == 4 && r.malformed == 5 && r.messages == 10,
          "gapped last keep");

    // Empty keep on the last beat
    recs.delete();
    keep = '{8'hFF, 8'hFF, 8'h00};
    r.frame_beats(data, keep, 1'b0, recs);
    check(recs.size() == 1 && r.malformed == 6 && r.frames == 10, "empty last keep");

    // Good last keep, a second header complete on it
    recs.delete();
    data = '{64'h0000_0000_0000_0210, 64'h0, 64'h0000_0000_0000_0210};
    keep = '{8'hFF, 8'hFF, 8'h03};
    r.frame_beats(data, keep, 1'b0, recs);
    check(recs.size() == 1 && r.malformed == 6 && r.messages == 13 && r.truncated == 5,
          "contiguous last keep, two messages");

    // Bad frame records are void candidates
    recs.delete();
    new_msg(msg, 40, 2);
    r.frame(msg, 1'b1, recs);
    check(
        recs.size() == 2 && recs[0].frame_bad && recs[1].frame_bad && r.bad_frames == 1 &&
          r.void_records[0] == 1 && r.void_records[1] == 1,
        "bad frame records");
    if (recs.size() == 2)
      check(
          recs[1].make_cancel().tuser() == 6'h08 && recs[1].make_cancel().tdata() == {recs[1].seq[23:0], 40'h0},
          "cancel record encoding");
  endtask

  // Reset discards the first frame, commits swap at message starts
  task automatic test_commit();
    ud_field_table ft;
    ud_model a;
    ud_model b;
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned msg[$];
    byte unsigned frame[$];
    $display("test commit");
    ft = new();
    ft.set_field(2, 3, 20, 1, 0, 0);
    a = new(0, 0);
    a.type_mask = 32'h0004;
    a.add_tree(0, 1, 0).set_node(1, 3, 32'hFF);
    a.trees[0].set_leaf(2, 111);
    a.trees[0].set_leaf(3, 0);
    void'(a.layout(ft, 0, 15, 0, 255));
    b = new(0, 1);
    b.type_mask = 32'h0004;
    b.add_tree(8, 1, 0).set_node(1, 3, 32'hFF);
    b.trees[0].set_leaf(2, 222);
    b.trees[0].set_leaf(3, 0);
    void'(b.layout(ft, 16, 31, 256, 511));

    // First frame after reset is not parsed
    r = new();
    r.write_field_table(ft);
    r.set_tenant(0, 1'b1);
    r.write_desc(0, a);
    check(r.status(0) == 3'b010, "status after reset: no model, active slot 1");
    r.commit(0);
    check(r.status(0) == 3'b110, "commit pending");
    new_msg(msg, 24, 2);
    frame.delete();
    append(frame, msg);
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 0 && r.frames == 0 && r.messages == 0 && r.status(0) == 3'b110,
          "first frame after reset discarded");
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 2 && r.frames == 1 && r.messages == 2 && r.status(0) == 3'b001,
          "commit taken at the first message start");
    if (recs.size() == 2) begin
      check(
          recs[0].seq == 0 && recs[0].frame_index == 0 && recs[0].score == 111 && recs[1].score == 111,
          "model A after the first commit");
      check(recs[1].frame_byte_last_ref == 44, "last referenced byte of the second message");
    end

    // Commit before beat 3 reaches the message starting on beat 3, not the one in flight
    r.write_desc(0, b);
    r.commit_at(0, 3);
    recs.delete();
    frame.delete();
    append(frame, msg);
    append(frame, msg);
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 3 && recs[0].score == 111 && recs[1].score == 222 && recs[2].score == 222,
          "message in flight finishes on the old model");
    check(r.status(0) == 3'b011 && recs[0].frame_index == 1, "slot 1 active");

    // Commit before beat 4 misses the start on beat 3
    r.commit_at(0, 4);
    recs.delete();
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 3 && recs[0].score == 222 && recs[1].score == 222 && recs[2].score == 111,
          "commit after a start waits for the next one");

    // A second commit while one is pending has no effect
    r.write_desc(0, b);
    r.commit(0);
    r.commit(0);
    recs.delete();
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 3 && recs[0].score == 222 && recs[1].score == 222 && recs[2].score == 222,
          "repeated commit swaps once");

    // Without a message start a commit stays pending
    r.commit(0);
    recs.delete();
    new_msg(msg, 8, 2);
    msg[0] = 8'd4;
    r.frame(msg, 1'b0, recs);
    check(r.status(0) == 3'b111 && r.malformed == 1, "commit pending across a frame with no start");
    new_msg(msg, 24, 2);
    r.frame(msg, 1'b0, recs);
    check(recs.size() == 1 && recs[0].score == 111 && r.status(0) == 3'b001,
          "pending commit taken");

    // Field-table write during a message applies from the next start
    recs.delete();
    frame.delete();
    new_msg(msg, 48, 2);
    append(frame, msg);
    append(frame, msg);
    r.write_field_at(2, 3, ud_field_entry(30, 1, 0, 0), 1);
    r.frame(frame, 1'b0, recs);
    check(
        recs.size() == 2 && recs[0].frame_byte_last_ref == 20 && recs[1].frame_byte_last_ref == 78,
        "field copy taken at the message start");

    // Disabled tenant is not subscribed
    r.set_enable_at(0, 1'b0, 0);
    recs.delete();
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 0 && r.subscribed[0] == 14 && r.messages == 16, "disabled tenant");

    // Reset clears the state and discards the next frame again
    r.reset();
    check(r.status(0) == 3'b010 && r.frames == 0 && r.seq == 0, "reset clears counters and models");
  endtask

  // Random models against the table images and the placement rules
  task automatic test_random();
    ud_rng rng;
    ud_rng twin;
    ud_field_table ft;
    ud_ref r;
    ud_model models[8];
    ud_image image;
    ud_exp_rec recs[$];
    int records;
    int walks;
    int mismatches;
    int fd;
    $display("test random");

    // Generator values from an independent calculation
    rng = new(1);
    check(rng.next() == 32'h24b8_9d23 && rng.next() == 32'hb584_971a && rng.next() == 32'h1df7_614b,
          "xorshift64* sequence of seed 1");
    rng  = new(12345);
    twin = new(12345);
    check(rng.next() == 32'h305c_f5b8, "xorshift64* sequence of seed 12345");
    void'(twin.next());
    for (int i = 0; i < 100; i++)
      check(rng.range(3, 9) == twin.range(3, 9), "same seed, same stream");

    for (int round = 0; round < 6; round++) begin
      bit below;
      below = (round % 2) == 1;
      rng = new(64'(1000 + round));
      ft = new();
      ft.randomize_table(rng);
      r = fresh_ref();
      r.write_field_table(ft);
      r.onnx_log = 1'b1;
      image = new();

      // Eight tenants, each with a quarter of the rows and slots of every bank
      for (int t = 0; t < 8; t++) begin
        int rlo;
        int slo;
        int llo;
        int unsigned addr[$];
        int unsigned data[$];
        longint unsigned laddr[$];
        longint unsigned ldata[$];
        string problem;
        rlo = 4 * t;
        slo = 2 * t;
        llo = 64 * t;
        models[t] = new();
        models[t].max_field_end = (round < 2) ? 64 : 256;
        models[t].generate_random(rng, ft, t, 0, int'(rng.range(1, 16)), 6, rlo, rlo + 3, slo,
                                  slo + 1, llo, llo + 63, below);
        problem = models[t].check(ft, rlo, rlo + 3, slo, slo + 1, llo, llo + 63);
        check(problem == "", $sformatf("round %0d tenant %0d placement: %s", round, t, problem));
        models[t].axi_writes(laddr, ldata);
        foreach (laddr[i]) image.axi(laddr[i], ldata[i]);
        models[t].apb_writes(addr, data);
        foreach (addr[i]) image.regs[addr[i]] = data[i];
        for (int b = 0; b < 8; b++)
        foreach (models[t].bank_rows[b][k]) begin
          int full;
          full = 0;
          for (int l = 0; l < 32; l++) if (models[t].bank_rows[b][k].lane[l][63]) full++;
          if (k + 1 < models[t].bank_rows[b].size() && full < 32 && models[t].bank_rows[b][k].ntrees < 4)
            check(0, $sformatf("round %0d tenant %0d bank %0d row %0d is not full", round, t, b, k
                  ));
        end
        if (below) begin
          foreach (models[t].trees[i])
          for (int p = 1; p < 64; p++)
          if (models[t].trees[i].is_node[p] && models[t].trees[i].threshold[p] >= 32'h0100_0000)
            check(0, "threshold above 2^24");
        end
        r.set_tenant(t, 1'b1, rlo, rlo + 3, slo, slo + 1, llo, llo + 63);
        r.write_desc(t, models[t]);
        r.commit(t);
      end

      // Check the descriptor rules on the tables as loaded
      for (int t = 0; t < 8; t++) begin
        string problem;
        problem = image.check_desc(t, 0);
        check(problem == "", $sformatf("round %0d tenant %0d tables: %s", round, t, problem));
      end

      // Random messages in random frames
      records = 0;
      walks = 0;
      mismatches = 0;
      for (int n = 0; n < 60; n++) begin
        ud_msg   msgs  [$];
        ud_frame frames[$];
        for (int k = 0; k < 6; k++) begin
          ud_msg msg;
          int type_;
          int length;
          ud_model hint;
          hint  = models[rng.range(0, 7)];
          type_ = int'(rng.range(0, 15));
          if (rng.chance(70)) for (int y = 0; y < 16; y++) if (hint.type_mask[y]) type_ = y;
          length = ft.min_length(type_);
          if (round < 2 && length > 64) length = 64;
          if (length > 255) length = 255;
          length = int'(rng.range(32'(length), 255));
          msg = new(type_);
          ft.build_message(rng, type_, length, below, hint, msg.bytes);
          msgs.push_back(msg);
        end
        ud_frame::pack(msgs, 400, frames);
        foreach (frames[i]) begin
          int cut;
          cut = frames[i].payload.size();
          if (rng.chance(10)) cut = int'(rng.range(1, 32'(cut)));
          while (frames[i].payload.size() > cut) void'(frames[i].payload.pop_back());
          r.frame(frames[i].payload, 1'b0, recs);
        end
      end

      // Compare every logged vector with the table images and the exit-slot form
      foreach (r.vec_log[i]) begin
        longint  sums[8];
        ud_model m;
        m = r.vec_log[i].model;
        image.evaluate(m.tenant, m.slot, r.vec_log[i].keys, sums);
        for (int c = 0; c < m.nout; c++) if (sums[c] != r.vec_log[i].sums[c]) mismatches++;
        foreach (m.trees[j]) begin
          walks++;
          if ((m.trees[j].walk(
                  r.vec_log[i].keys
              ) << (6 - m.trees[j].depth)) != (m.trees[j].exit_slot(
                  r.vec_log[i].keys
              ) & ~((1 << (6 - m.trees[j].depth)) - 1)))
            mismatches++;
        end
        if (below)
          for (int f = 0; f < 32; f++) if (r.vec_log[i].keys[f] >= 32'h0100_0000) mismatches++;
      end
      records = r.vec_log.size();
      check(mismatches == 0, $sformatf(
            "round %0d: %0d mismatches over %0d vectors", round, mismatches, records));
      check(records > 100, $sformatf("round %0d: %0d vectors evaluated", round, records));
      for (int t = 0; t < 8; t++)
      check(r.subscribed[t] == r.decisions[t] + r.drop_truncated[t], $sformatf(
            "round %0d tenant %0d accounting", round, t));
      foreach (recs[i])
      if (recs[i].frame_byte_last_ref != recs[i].msg_first_byte + 64'(models[recs[i].tenant].last_ref_byte(
              recs[i].msg_type, ft
          )))
        check(0, "last referenced byte against the model");
      begin
        int fires;
        int sats;
        int drops;
        fires = 0;
        sats  = 0;
        drops = 0;
        foreach (recs[i]) begin
          fires += int'(recs[i].fire);
          sats += int'(recs[i].sat);
        end
        for (int t = 0; t < 8; t++) drops += int'(r.drop_truncated[t]);
        $display(
            "  round %0d: %0d messages, %0d records (%0d fire, %0d saturated), %0d drops, %0d tree walks",
            round, r.messages, records, fires, sats, drops, walks);
      end

      // Independent-check file
      if (round == 1) begin
        fd = $fopen("onnx_selftest.txt", "w");
        for (int t = 0; t < 8; t++) begin
          models[t].dump_onnx(fd);
          r.dump_onnx_vectors(fd, models[t]);
        end
        $fclose(fd);
      end
      recs.delete();
    end
  endtask

  // One tenant owning every row, slot and leaf word with 128 depth-6 trees
  task automatic test_full();
    ud_rng rng;
    ud_field_table ft;
    ud_model m;
    ud_ref r;
    ud_image image;
    ud_exp_rec recs[$];
    int unsigned addr[$];
    int unsigned data[$];
    longint unsigned laddr[$];
    longint unsigned ldata[$];
    int mismatches;
    int unsigned value;
    string problem;
    $display("test full");
    rng = new(77);
    ft  = new();
    ft.randomize_table(rng);
    m = new();
    m.full_depth_percent = 100;
    m.complete_percent = 100;
    m.generate_random(rng, ft, 5, 1, 128, 6, 0, 31, 0, 15, 0, 511, 1'b0);
    problem = m.check(ft, 0, 31, 0, 15, 0, 511);
    check(problem == "", {"full model placement: ", problem});
    check(m.trees.size() == 128, "128 trees");
    $display("  %0d nodes after %0d prunes", m.node_count(), m.prunes);
    check(m.node_count() > 7000, "full model keeps most nodes");
    image = new();
    m.axi_writes(laddr, ldata);
    foreach (laddr[i]) image.axi(laddr[i], ldata[i]);
    m.apb_writes(addr, data);
    foreach (addr[i]) image.regs[addr[i]] = data[i];
    problem = image.check_desc(5, 1);
    check(problem == "", {"full model tables: ", problem});

    // Slot 1 is the shadow after the first commit
    r = fresh_ref();
    r.write_field_table(ft);
    r.onnx_log = 1'b1;
    r.set_tenant(5, 1'b1, 0, 31, 0, 15, 0, 511);
    r.write_desc(5, m);
    r.commit(5);
    r.frame(image_frame(rng, ft, m), 1'b0, recs);
    r.commit(5);
    for (int n = 0; n < 40; n++) r.frame(image_frame(rng, ft, m), 1'b0, recs);
    mismatches = 0;
    foreach (r.vec_log[i]) begin
      longint sums[8];
      image.evaluate(5, 1, r.vec_log[i].keys, sums);
      for (int c = 0; c < m.nout; c++) if (sums[c] != r.vec_log[i].sums[c]) mismatches++;
    end
    check(r.vec_log.size() > 40 && mismatches == 0, $sformatf(
          "full model: %0d mismatches over %0d vectors", mismatches, r.vec_log.size()));
    check(r.expected_reg(ud_tenant_reg(5, RefTenSubscribed), value
          ) && value == r.subscribed[5] && value > 40, "subscribed counter register");
    check(r.expected_reg(RefRegId, value) && value == 32'h5544_5445, "ID register");
    check(r.expected_reg(ud_tenant_reg(5, RefTenRowRange), value) && value == 32'h1F00,
          "row range register");
    check(!r.expected_reg(ud_tenant_reg(5, RefTenDropOverflow), value),
          "overflow drops are not modelled");
  endtask

  // Prefix settling of split big-endian fields, and the hold of message 256 on
  task automatic test_prefix();
    ud_field_table ft;
    ud_model m;
    ud_ref r;
    ud_exp_rec recs[$];
    byte unsigned msg[$];
    byte unsigned frame[$];
    $display("test prefix");
    ft = new();
    ft.set_field(3, 0, 6, 4, 1'b0, 1'b1);
    ft.set_field(3, 1, 7, 3, 1'b1, 1'b1);
    ft.set_field(3, 2, 3, 2, 1'b0, 1'b0);
    ft.set_field(4, 0, 6, 4, 1'b0, 1'b0);
    r = fresh_ref();
    r.write_field_table(ft);
    m = new(2, 0);
    m.type_mask = 32'h0018;
    m.add_tree(0, 1, 0).set_node(1, 0, 32'h1234_5678);
    m.trees[0].set_leaf(2, 1);
    m.trees[0].set_leaf(3, 2);
    void'(m.layout(ft, 0, 31, 0, 511));
    r.set_tenant(2, 1'b1);
    r.write_desc(2, m);
    r.commit(2);

    // Leading bytes 12 35 settle at byte 7, 12 34 tie and wait for byte 9
    new_msg(msg, 16, 3);
    ft.place_key(msg, 3, 0, 32'h1235_0000);
    append(frame, msg);
    new_msg(msg, 16, 3);
    ft.place_key(msg, 3, 0, 32'h1234_9999);
    append(frame, msg);
    new_msg(msg, 16, 4);
    ft.place_key(msg, 4, 0, 32'h1235_0000);
    append(frame, msg);
    new_msg(msg, 8, 3);
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 3 && recs[0].frame_byte_settled == 7 && recs[0].frame_byte_last_ref == 9,
          "split big-endian field settled by its leading bytes");
    check(recs.size() == 3 && recs[1].frame_byte_settled == 25 && recs[1].score == 2,
          "split big-endian field tied on its leading bytes");
    check(recs.size() == 3 && recs[2].frame_byte_settled == 41,
          "little-endian field never settles");

    // A signed three-byte field: one leading byte carries the sign
    m = new(2, 1);
    m.type_mask = 32'h0008;
    m.add_tree(8, 1, 0).set_node(1, 1, ud_key_from_raw(32'h7F_0000, 3, 1'b1));
    m.trees[0].set_leaf(2, 1);
    m.trees[0].set_leaf(3, 2);
    void'(m.layout(ft, 0, 31, 0, 511));
    r.write_desc(2, m);
    r.commit(2);
    recs.delete();
    frame.delete();
    new_msg(msg, 16, 3);
    msg[7] = 8'h80;
    append(frame, msg);
    new_msg(msg, 16, 3);
    msg[7] = 8'h7F;
    msg[8] = 8'h55;
    append(frame, msg);
    r.frame(frame, 1'b0, recs);
    check(recs.size() == 2 && recs[0].frame_byte_settled == 7 && recs[0].score == 1,
          "negative signed field settled by its sign byte");
    check(recs.size() == 2 && recs[1].frame_byte_settled == 25 && recs[1].score == 2,
          "signed field tied on its leading byte");

    // Messages 256 and later of a frame are held
    m = new(2, 0);
    m.type_mask = 32'h0008;
    m.add_tree(16, 0, 0).set_leaf(1, 3);
    m.add_tree(24, 1, 0).set_node(1, 2, 32'h0100);
    m.trees[1].set_leaf(2, 1);
    m.trees[1].set_leaf(3, 2);
    void'(m.layout(ft, 0, 31, 0, 511));
    r.write_desc(2, m);
    r.commit(2);
    recs.delete();
    frame.delete();
    for (int n = 0; n < 258; n++) begin
      new_msg(msg, 8, 3);
      append(frame, msg);
    end
    r.frame(frame, 1'b1, recs);
    check(
        recs.size() == 258 && !recs[255].held && recs[256].held && recs[257].held &&
          recs[257].msg_in_frame == 257,
        "hold from message 256 of a frame");
  endtask

  // Frame of three messages of the model's first subscribed type
  function automatic ud_frame_bytes image_frame(ud_rng rng, ud_field_table ft, ud_model m);
    ud_frame_bytes payload;
    int type_;
    type_ = 0;
    for (int y = 15; y >= 0; y--) if (m.type_mask[y]) type_ = y;
    for (int k = 0; k < 3; k++) begin
      byte unsigned msg[$];
      ft.build_message(rng, type_, 255, 1'b0, m, msg);
      foreach (msg[i]) payload.push_back(msg[i]);
    end
    return payload;
  endfunction

  initial begin
    test_keys();
    test_trees();
    test_scores();
    test_errors();
    test_prefix();
    test_commit();
    test_random();
    test_full();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
