// Tenant models: trees, rows and load writes

// Depth of a heap position
function automatic int ud_level(int pos);
  int d;
  d = 0;
  while ((2 << d) <= pos) d++;
  return d;
endfunction

// Load port address of entry index of a table
function automatic longint unsigned ud_load_addr(longint unsigned base, int index);
  longint unsigned offset;
  offset = 64'(unsigned'(index));
  return base + 8 * offset;
endfunction

class ud_tree;
  int id;
  int depth;
  int cls;
  int leaf_base;
  bit is_node[64];
  int feature[64];
  bit [31:0] threshold[64];
  shortint leaf[64];

  function new(int tree_id, int tree_depth, int tree_cls);
    id = tree_id;
    depth = tree_depth;
    cls = tree_cls;
    leaf_base = 0;
    for (int p = 0; p < 64; p++) begin
      is_node[p] = 1'b0;
      feature[p] = 0;
      threshold[p] = '0;
      leaf[p] = '0;
    end
  endfunction

  function int bank();
    return id % RefNumBanks;
  endfunction

  function int tree_slot();
    return id / RefNumBanks;
  endfunction

  function int sub_bank();
    return (id / RefNumBanks) % 2;
  endfunction

  function int words();
    return 1 << depth;
  endfunction

  function bit node_at(int pos);
    return pos >= 1 && pos < 64 && is_node[pos];
  endfunction

  function int node_count();
    int n;
    n = 0;
    for (int p = 1; p < 64; p++) if (is_node[p]) n++;
    return n;
  endfunction

  function void set_node(int pos, int feat, bit [31:0] thr);
    if (pos < 1 || pos >= (1 << depth))
      $fatal(1, "tree %0d: node position %0d outside depth %0d", id, pos, depth);
    is_node[pos]   = 1'b1;
    feature[pos]   = feat;
    threshold[pos] = thr;
  endfunction

  // Write a leaf at heap position pos into every word beneath it
  function void set_leaf(int pos, shortint value);
    int d;
    int first;
    d = ud_level(pos);
    if (d > depth) $fatal(1, "tree %0d: leaf position %0d below depth %0d", id, pos, depth);
    first = (pos - (1 << d)) << (depth - d);
    for (int w = 0; w < (1 << (depth - d)); w++) leaf[first+w] = value;
  endfunction

  // Walk from the root and return the leaf word index
  function int walk(const ref bit [31:0] keys[32]);
    int pos;
    int d;
    pos = 1;
    d   = 0;
    while (d < depth && is_node[pos]) begin
      pos = 2 * pos + ((keys[feature[pos]] > threshold[pos]) ? 1 : 0);
      d++;
    end
    return (pos - (1 << d)) << (depth - d);
  endfunction

  // Exit slot in depth-6 numbering, QuickScorer style
  function int exit_slot(const ref bit [31:0] keys[32]);
    longint unsigned live;
    live = '1;
    for (int p = 1; p < 64; p++) begin
      int d;
      if (!is_node[p] || keys[feature[p]] <= threshold[p]) continue;
      d = ud_level(p);
      live &= ~(((64'd1 << (32 >> d)) - 64'd1) << ((2 * p - (2 << d)) << (5 - d)));
    end
    for (int s = 0; s < 64; s++) if (live[s]) return s;
    return 63;
  endfunction

  function shortint value(const ref bit [31:0] keys[32]);
    return leaf[walk(keys)];
  endfunction

  function bit [63:0] table_word();
    bit [63:0] word;
    word = '0;
    word[8:0] = 9'(leaf_base);
    word[18:16] = 3'(cls);
    word[26:24] = 3'(depth);
    return word;
  endfunction
endclass

// One node row of a bank
class ud_row;
  int index;
  bit hdr_valid[4];
  int hdr_slot[4];
  int ntrees;
  bit [63:0] lane[32];
  int nlanes;

  function new(int row_index = 0);
    index  = row_index;
    ntrees = 0;
    nlanes = 0;
    for (int k = 0; k < 4; k++) begin
      hdr_valid[k] = 1'b0;
      hdr_slot[k]  = 0;
    end
    for (int l = 0; l < 32; l++) lane[l] = '0;
  endfunction

  // Header entry of a tree slot, added when there is room, else -1
  function int select(int tree_slot);
    for (int k = 0; k < ntrees; k++) if (hdr_slot[k] == tree_slot) return k;
    if (ntrees == 4) return -1;
    hdr_valid[ntrees] = 1'b1;
    hdr_slot[ntrees]  = tree_slot;
    ntrees++;
    return ntrees - 1;
  endfunction

  function bit [63:0] header();
    bit [63:0] word;
    word = '0;
    for (int k = 0; k < 4; k++) begin
      word[(RefSlotW+1)*k+RefSlotW] = hdr_valid[k];
      for (int b = 0; b < RefSlotW; b++) word[(RefSlotW+1)*k+b] = hdr_slot[k][b];
    end
    return word;
  endfunction

  static function bit [63:0] node_word(bit [31:0] thr, int feat, int pos, int sel);
    bit [63:0] word;
    word = '0;
    word[31:0] = thr;
    word[36:32] = 5'(feat);
    word[45:40] = 6'(pos);
    word[49:48] = 2'(sel);
    word[63] = 1'b1;
    return word;
  endfunction
endclass

class ud_model;
  int tenant;
  int slot;
  int nout;
  int type_mask;
  bit [31:0] feature_mask;
  int base[8];
  int fire_classes;
  int fire_min_score;
  int fire_min_margin;

  // Placement in the banks
  int row_first[8];
  int row_count[8];
  bit [15:0] tree_mask[8];
  ud_tree trees[$];
  ud_row bank_rows[8][$];

  // Thresholds per feature, used to aim message values
  bit [31:0] thresholds[32][$];

  // Generation knobs
  int max_field_end;
  int max_features;
  int leaf_small_percent;
  int full_depth_percent;
  int complete_percent;
  bit random_row_start;
  int prunes;

  function new(int tenant_id = 0, int slot_id = 0);
    tenant = tenant_id;
    slot = slot_id;
    nout = 1;
    type_mask = 0;
    feature_mask = '0;
    fire_classes = 0;
    fire_min_score = 0;
    fire_min_margin = 0;
    for (int c = 0; c < 8; c++) base[c] = 0;
    for (int b = 0; b < 8; b++) begin
      row_first[b] = 0;
      row_count[b] = 0;
      tree_mask[b] = '0;
    end
    max_field_end = 256;
    max_features = 12;
    leaf_small_percent = 60;
    full_depth_percent = 60;
    complete_percent = 34;
    random_row_start = 1'b1;
    prunes = 0;
  endfunction

  function ud_tree add_tree(int id, int depth, int cls);
    ud_tree tree;
    tree = new(id, depth, cls);
    trees.push_back(tree);
    return tree;
  endfunction

  function ud_tree find_tree(int id);
    foreach (trees[i]) if (trees[i].id == id) return trees[i];
    return null;
  endfunction

  // Sign-extended 24-bit register values
  function longint base_of(int c);
    return longint'(signed'(24'(base[c])));
  endfunction

  function longint min_score();
    return longint'(signed'(24'(fire_min_score)));
  endfunction

  function longint min_margin();
    bit [15:0] value;
    value = 16'(fire_min_margin);
    return longint'(value);
  endfunction

  // Fields valid in every subscribed type, within reach and optionally unsigned
  function void candidate_features(ud_field_table ft, bit unsigned_only, ref int cand[$]);
    cand.delete();
    for (int f = 0; f < 32; f++) begin
      bit ok;
      ok = 1'b1;
      for (int y = 0; y < 16; y++) begin
        if (!type_mask[y]) continue;
        if (!ft.valid(y, f) || ft.field_end(y, f) > max_field_end) ok = 1'b0;
        if (unsigned_only && ft.is_signed(y, f)) ok = 1'b0;
      end
      if (ok) cand.push_back(f);
    end
  endfunction

  // Pick subscribed types that share at least one usable field
  function void pick_types(ud_rng rng, ud_field_table ft, bit below_2p24, ref int cand[$]);
    for (int attempt = 0; attempt < 64; attempt++) begin
      int ntypes;
      ntypes = (attempt < 32) ? int'(rng.range(1, 3)) : 1;
      type_mask = 0;
      for (int i = 0; i < ntypes; i++) type_mask |= 1 << rng.range(0, 15);
      candidate_features(ft, below_2p24, cand);
      if (cand.size() > 0) return;
    end
  endfunction

  // Threshold within the key range of the field in one subscribed type
  function bit [31:0] random_threshold(ud_rng rng, ud_field_table ft, int feat, bit below_2p24);
    int types[$];
    int y;
    bit [31:0] lo;
    bit [31:0] hi;
    for (int t = 0; t < 16; t++) if (type_mask[t]) types.push_back(t);
    y  = types[rng.range(0, 32'(types.size()-1))];
    lo = ud_key_lo(ft.width(y, feat), ft.is_signed(y, feat));
    hi = ud_key_hi(ft.width(y, feat), ft.is_signed(y, feat));
    if (below_2p24 && hi > 32'h00FF_FFFE) hi = 32'h00FF_FFFE;
    if (rng.chance(10)) return rng.chance(50) ? lo : hi;
    return rng.range(lo, hi);
  endfunction

  function shortint random_leaf(ud_rng rng);
    if (rng.chance(32'(leaf_small_percent))) return shortint'(rng.irange(-2000, 2000));
    return shortint'(rng.irange(-32768, 32767));
  endfunction

  // Random tree structure within the tree depth and the node budget
  function void grow_tree(ud_rng rng, ud_field_table ft, ud_tree tree, ref int feats[$],
                          input int budget, input bit below_2p24);
    int expand;
    int count;
    if (tree.depth > 0 && feats.size() > 0 && budget > 0) begin
      if (rng.chance(32'(complete_percent))) expand = 100;
      else expand = rng.chance(50) ? 85 : 65;
      count = 0;
      for (int pos = 1; pos < (1 << tree.depth); pos++) begin
        int feat;
        if (pos > 1 && !tree.is_node[pos/2]) continue;
        if (pos > 1 && !rng.chance(32'(expand))) continue;
        if (count == budget) break;
        feat = feats[rng.range(0, 32'(feats.size()-1))];
        tree.set_node(pos, feat, random_threshold(rng, ft, feat, below_2p24));
        count++;
      end
    end

    // Give every reachable leaf a value
    for (int pos = 1; pos < (2 << tree.depth); pos++) begin
      bit parent;
      parent = (pos == 1) || tree.node_at(pos / 2);
      if (parent && !tree.node_at(pos)) tree.set_leaf(pos, random_leaf(rng));
    end
  endfunction

  // Turn the deepest node whose children are leaves into a leaf of the largest tree of a bank
  function void prune(int bank);
    ud_tree tree;
    tree = null;
    foreach (trees[i])
    if (trees[i].bank() == bank && (tree == null || trees[i].node_count() > tree.node_count()))
      tree = trees[i];
    if (tree == null || tree.node_count() == 0) $fatal(1, "prune: bank %0d has no node left", bank);
    for (int p = 63; p >= 1; p--) begin
      if (!tree.is_node[p] || tree.node_at(2 * p) || tree.node_at(2 * p + 1)) continue;
      tree.is_node[p] = 1'b0;
      tree.set_leaf(p, tree.leaf[(p-(1<<ud_level(p)))<<(tree.depth-ud_level(p))]);
      return;
    end
  endfunction

  // Argument names follow the shared testbench API and hide the members on purpose
  /* verilator lint_off VARHIDDEN */
  function void generate_random(ud_rng rng, ud_field_table ft, int tenant, int slot, int ntrees,
                                int max_depth, int part_row_lo, int part_row_hi, int part_slot_lo,
                                int part_slot_hi, int part_leaf_lo, int part_leaf_hi,
                                bit below_2p24);
    /* verilator lint_on VARHIDDEN */
    int cand[$];
    int feats[$];
    int ids[$];
    int per_sub[16];
    int cap[16];
    int per_bank[8];
    int budget[8];
    int words;
    int rows_avail;
    int count;
    int rot;
    int overflow;

    this.tenant = tenant;
    this.slot   = slot;
    trees.delete();

    // Choose types and features
    pick_types(rng, ft, below_2p24, cand);
    for (int i = cand.size() - 1; i > 0; i--) begin
      int j;
      int swap;
      j = int'(rng.range(0, 32'(i)));
      swap = cand[i];
      cand[i] = cand[j];
      cand[j] = swap;
    end
    if (cand.size() > 0) begin
      count = int'(rng.range(1, 32'((cand.size() < max_features) ? cand.size() : max_features)));
      for (int i = 0; i < count; i++) feats.push_back(cand[i]);
    end

    // Choose outputs, bases and the fire rule
    nout = int'(rng.range(1, 8));
    for (int c = 0; c < 8; c++) begin
      case (rng.range(
          0, 9
      ))
        0, 1: base[c] = rng.irange(RefScoreMin, RefScoreMax);
        2:
        base[c] = rng.chance(50) ? RefScoreMax - rng.irange(0, 100000) :
            RefScoreMin + rng.irange(0, 100000);
        default: base[c] = rng.irange(-5000, 5000);
      endcase
      if (c >= nout) base[c] = 0;
    end
    fire_classes = int'(rng.range(0, 255));
    fire_min_score = rng.irange(-3000, 3000);
    fire_min_margin = int'(rng.range(0, 2000));

    // Spread tree ids over banks, alternating slot parity within a bank
    count = 8 * (part_slot_hi - part_slot_lo + 1);
    if (ntrees < count) count = ntrees;
    rot = int'(rng.range(0, 7));
    for (int i = 0; i < count; i++) ids.push_back((part_slot_lo + i / 8) * 8 + (i + rot) % 8);

    // Cap depths to the leaf words of each sub-bank
    words = part_leaf_hi - part_leaf_lo + 1;
    for (int s = 0; s < 16; s++) per_sub[s] = 0;
    for (int b = 0; b < 8; b++) per_bank[b] = 0;
    foreach (ids[i]) begin
      per_sub[2*(ids[i]%8)+(ids[i]/8)%2]++;
      per_bank[ids[i]%8]++;
    end
    for (int s = 0; s < 16; s++) begin
      cap[s] = max_depth;
      while (cap[s] > 0 && per_sub[s] * (1 << cap[s]) > words) cap[s]--;
      if (per_sub[s] > words)
        $fatal(1, "generate_random: %0d leaf words hold no %0d trees", words, per_sub[s]);
    end

    // Node budget per tree from the rows of its bank
    rows_avail = part_row_hi - part_row_lo + 1;
    for (int b = 0; b < 8; b++) budget[b] = (per_bank[b] > 0) ? (rows_avail * 32) / per_bank[b] : 0;

    // Build trees
    foreach (ids[i]) begin
      ud_tree tree;
      int depth;
      depth = cap[2*(ids[i]%8)+(ids[i]/8)%2];
      if (depth > 0 && !rng.chance(32'(full_depth_percent))) depth = int'(rng.range(0, 32'(depth)));
      tree = add_tree(ids[i], depth, int'(rng.range(0, 32'(nout - 1))));
      grow_tree(rng, ft, tree, feats, budget[ids[i]%8], below_2p24);
    end

    // Lay out, pruning until every bank fits its rows
    prunes   = 0;
    overflow = layout(ft, part_row_lo, part_row_hi, part_leaf_lo, part_leaf_hi, rng);
    while (overflow >= 0) begin
      prune(overflow);
      prunes++;
      overflow = layout(ft, part_row_lo, part_row_hi, part_leaf_lo, part_leaf_hi, rng);
    end
  endfunction

  // Landing end of each field over the subscribed types
  function void landing(ud_field_table ft, ref int land[32]);
    for (int f = 0; f < 32; f++) begin
      land[f] = 0;
      for (int y = 0; y < 16; y++)
      if (type_mask[y] && ft.valid(y, f) && ft.field_end(y, f) > land[f])
        land[f] = ft.field_end(y, f);
    end
  endfunction

  // Fill rows of a bank with nodes in landing order, four trees a row at most
  function void pack_bank(int bank, ref int land[32]);
    int bucket[260][$];
    int remaining[$];
    bank_rows[bank].delete();
    foreach (trees[i]) begin
      if (trees[i].bank() != bank) continue;
      for (int p = 1; p < 64; p++)
      if (trees[i].is_node[p]) bucket[land[trees[i].feature[p]]].push_back(64 * i + p);
    end
    for (int k = 0; k < 260; k++) foreach (bucket[k][j]) remaining.push_back(bucket[k][j]);

    while (remaining.size() > 0) begin
      ud_row row;
      int left[$];
      row = new();
      foreach (remaining[j]) begin
        ud_tree tree;
        int pos;
        int sel;
        tree = trees[remaining[j]/64];
        pos  = remaining[j] % 64;
        sel  = (row.nlanes < RefNumLanes) ? row.select(tree.tree_slot()) : -1;
        if (sel < 0) begin
          left.push_back(remaining[j]);
          continue;
        end
        row.lane[row.nlanes] = ud_row::node_word(tree.threshold[pos], tree.feature[pos], pos, sel);
        row.nlanes++;
      end
      bank_rows[bank].push_back(row);
      remaining = left;
    end
  endfunction

  // Assign leaf words, tree masks, feature mask and rows; return a bank whose rows overflow, or -1
  function int layout(ud_field_table ft, int row_lo, int row_hi, int leaf_lo, int leaf_hi,
                      ud_rng rng = null);
    int next_word[16];
    int land[32];
    int avail;
    feature_mask = '0;
    for (int b = 0; b < 8; b++) tree_mask[b] = '0;
    for (int s = 0; s < 16; s++) next_word[s] = leaf_lo;
    for (int f = 0; f < 32; f++) thresholds[f].delete();

    foreach (trees[i]) begin
      int s;
      s = 2 * trees[i].bank() + trees[i].sub_bank();
      trees[i].leaf_base = next_word[s];
      next_word[s] += trees[i].words();
      if (next_word[s] - 1 > leaf_hi)
        $fatal(1, "layout: tree %0d leaves pass word %0d", trees[i].id, leaf_hi);
      tree_mask[trees[i].bank()][trees[i].tree_slot()] = 1'b1;
      for (int p = 1; p < 64; p++)
      if (trees[i].is_node[p]) begin
        feature_mask[trees[i].feature[p]] = 1'b1;
        thresholds[trees[i].feature[p]].push_back(trees[i].threshold[p]);
      end
    end

    landing(ft, land);
    avail = row_hi - row_lo + 1;
    for (int b = 0; b < RefNumBanks; b++) begin
      int count;
      pack_bank(b, land);
      count = bank_rows[b].size();
      if (count > avail) return b;
      row_first[b] = row_lo;
      if (random_row_start && rng != null) row_first[b] += int'(rng.range(0, 32'(avail - count)));
      row_count[b] = count;
      foreach (bank_rows[b][r]) bank_rows[b][r].index = row_first[b] + r;
    end
    return -1;
  endfunction

  // Table writes through the load port: rows, tree entries, then leaf words
  function void axi_writes(ref longint unsigned addr[$], ref longint unsigned data[$]);
    for (int b = 0; b < RefNumBanks; b++)
    foreach (bank_rows[b][r]) begin
      for (int l = 0; l < RefNumLanes; l++)
      if (bank_rows[b][r].lane[l][63]) begin
        addr.push_back(ud_load_addr(RefLoadStaging, l));
        data.push_back(bank_rows[b][r].lane[l]);
      end
      addr.push_back(ud_load_addr(RefLoadRowCommit, RefNumRows * b + bank_rows[b][r].index));
      data.push_back(bank_rows[b][r].header());
    end
    foreach (trees[i]) begin
      addr.push_back(ud_load_addr(RefLoadTreeTable, RefNumSlots * trees[i].bank() + trees[i].tree_slot()));
      data.push_back(trees[i].table_word());
    end
    foreach (trees[i])
    for (int w = 0; w < trees[i].words(); w++) begin
      addr.push_back(
          ud_load_addr(
          RefLoadLeaf, RefNumLeafWords * (2 * trees[i].bank() + trees[i].sub_bank()) + trees[i].leaf_base + w));
      data.push_back(64'(16'(trees[i].leaf[w])));
    end
  endfunction

  // Descriptor register writes of the model slot
  function void apb_writes(ref int unsigned addr[$], ref int unsigned data[$]);
    addr.push_back(ud_desc_reg(tenant, slot, RefDescTypeMask));
    data.push_back(32'(type_mask) & 32'hFFFF);
    addr.push_back(ud_desc_reg(tenant, slot, RefDescNout));
    data.push_back(32'(nout) & 32'hF);
    addr.push_back(ud_desc_reg(tenant, slot, RefDescFeatureMask));
    data.push_back(feature_mask);
    addr.push_back(ud_desc_reg(tenant, slot, RefDescFireClasses));
    data.push_back(32'(fire_classes) & 32'hFF);
    addr.push_back(ud_desc_reg(tenant, slot, RefDescFireMinScore));
    data.push_back(32'(fire_min_score) & 32'hFF_FFFF);
    addr.push_back(ud_desc_reg(tenant, slot, RefDescFireMinMargin));
    data.push_back(32'(fire_min_margin) & 32'hFFFF);
    for (int b = 0; b < RefNumBanks; b++) begin
      addr.push_back(ud_desc_reg(tenant, slot, RefDescRows + 32'(4 * b)));
      data.push_back(32'(row_first[b] & 'h1F) | (32'(row_count[b] & 'h3F) << 8));
    end
    for (int b = 0; b < RefNumBanks; b++) begin
      addr.push_back(ud_desc_reg(tenant, slot, RefDescTrees + 32'(4 * b)));
      data.push_back(32'(tree_mask[b]));
    end
    for (int c = 0; c < 8; c++) begin
      addr.push_back(ud_desc_reg(tenant, slot, RefDescBase + 32'(4 * c)));
      data.push_back(32'(base[c]) & 32'hFF_FFFF);
    end
  endfunction

  // Highest message byte offset of a referenced field, or 1 when none is referenced
  function int last_ref_byte(int msg_type, ud_field_table ft);
    int last;
    last = 1;
    for (int f = 0; f < 32; f++)
    if (feature_mask[f] && ft.valid(msg_type, f) && ft.field_end(msg_type, f) - 1 > last)
      last = ft.field_end(msg_type, f) - 1;
    return last;
  endfunction

  // Rows granted and valid lanes compared for one fully evaluated message
  function int row_total();
    int n;
    n = 0;
    for (int b = 0; b < 8; b++) n += row_count[b];
    return n;
  endfunction

  function int lane_total();
    int n;
    n = 0;
    for (int b = 0; b < 8; b++)
    foreach (bank_rows[b][r]) for (int l = 0; l < 32; l++) if (bank_rows[b][r].lane[l][63]) n++;
    return n;
  endfunction

  // Number of threshold nodes in the model
  function int node_count();
    int n;
    n = 0;
    foreach (trees[i]) n += trees[i].node_count();
    return n;
  endfunction

  // Check the placement rules and a partition; return an empty string when all hold
  function string check(ud_field_table ft, int row_lo, int row_hi, int slot_lo, int slot_hi,
                        int leaf_lo, int leaf_hi);
    bit [15:0] named[8];
    if (nout < 1 || nout > 8) return $sformatf("nout %0d", nout);
    for (int b = 0; b < 8; b++) begin
      named[b] = '0;
      if (row_count[b] > 0 && (row_first[b] < row_lo || row_first[b] + row_count[b] - 1 > row_hi))
        return $sformatf(
            "bank %0d rows %0d+%0d outside %0d..%0d", b, row_first[b], row_count[b], row_lo, row_hi
        );
      foreach (bank_rows[b][r]) begin
        for (int k = 0; k < 4; k++)
        if (bank_rows[b][r].hdr_valid[k]) begin
          if (!tree_mask[b][bank_rows[b][r].hdr_slot[k]])
            return $sformatf("bank %0d row %0d names slot %0d", b, r, bank_rows[b][r].hdr_slot[k]);
          named[b][bank_rows[b][r].hdr_slot[k]] = 1'b1;
        end
        for (int l = 0; l < 32; l++) begin
          bit [63:0] word;
          word = bank_rows[b][r].lane[l];
          if (!word[63]) continue;
          if (!bank_rows[b][r].hdr_valid[word[49:48]])
            return $sformatf("bank %0d row %0d lane %0d selects an empty entry", b, r, l);
          if (!feature_mask[word[36:32]])
            return $sformatf(
                "bank %0d row %0d lane %0d feature %0d unmasked", b, r, l, word[36:32]
            );
        end
      end
      for (int s = 0; s < 16; s++)
      if (tree_mask[b][s] && (s < slot_lo || s > slot_hi))
        return $sformatf("bank %0d slot %0d outside partition", b, s);
    end
    foreach (trees[i]) begin
      if (trees[i].leaf_base < leaf_lo || trees[i].leaf_base + trees[i].words() - 1 > leaf_hi)
        return $sformatf("tree %0d leaves outside partition", trees[i].id);
      for (int p = 1; p < 64; p++) begin
        if (!trees[i].is_node[p]) continue;
        if (p >= trees[i].words())
          return $sformatf("tree %0d node %0d below its depth", trees[i].id, p);
        if (p > 1 && !trees[i].is_node[p/2])
          return $sformatf("tree %0d node %0d has no parent", trees[i].id, p);
        for (int y = 0; y < 16; y++)
        if (type_mask[y] && !ft.valid(y, trees[i].feature[p]))
          return $sformatf(
              "tree %0d feature %0d absent in type %0d", trees[i].id, trees[i].feature[p], y
          );
        if (trees[i].node_count() > 0 && !named[trees[i].bank()][trees[i].tree_slot()])
          return $sformatf("tree %0d in no row header", trees[i].id);
      end
    end
    return "";
  endfunction

  // Model part of the independent-check file
  function void dump_onnx(int fd);
    $fwrite(fd, "model %0d %0d", tenant, nout);
    for (int c = 0; c < 8; c++) $fwrite(fd, " %0d", base_of(c));
    $fwrite(fd, "\n");
    foreach (trees[i]) begin
      if (trees[i].cls >= nout) continue;
      $fwrite(fd, "tree %0d %0d %0d\n", trees[i].id, trees[i].cls, trees[i].depth);
      for (int p = 1; p < 64; p++)
      if (trees[i].is_node[p])
        $fwrite(
            fd, "node %0d %0d %0d %0d\n", trees[i].id, p, trees[i].feature[p], trees[i].threshold[p]
        );
      for (int w = 0; w < trees[i].words(); w++)
      $fwrite(fd, "leaf %0d %0d %0d\n", trees[i].id, w, trees[i].leaf[w]);
    end
  endfunction
endclass
