// Expected records and the block-level model

class ud_exp_rec;
  int tenant;
  int unsigned seq;
  int cls;
  int score;
  int unsigned margin;
  bit fire;
  bit sat;
  bit cancel;
  longint unsigned frame_byte_last_ref;

  // Early decision and the hold of late messages of an open frame
  longint unsigned frame_byte_settled;
  bit held;
  int frame_index;

  // Context of the message
  int msg_type;
  int msg_in_frame;
  longint unsigned msg_first_byte;
  bit frame_bad;
  longint sums[8];

  function bit [63:0] tdata();
    bit [63:0] word;
    word[63:40] = seq[23:0];
    word[39:16] = 24'(score);
    word[15:0]  = 16'(margin);
    return word;
  endfunction

  function bit [5:0] tuser();
    return {sat, fire, cancel, 3'(cls)};
  endfunction

  function bit [2:0] tdest();
    return 3'(tenant);
  endfunction

  // Cancel record for this decision
  function ud_exp_rec make_cancel();
    ud_exp_rec rec;
    rec = new();
    rec.tenant = tenant;
    rec.seq = seq;
    rec.cls = 0;
    rec.score = 0;
    rec.margin = 0;
    rec.fire = 1'b0;
    rec.sat = 1'b0;
    rec.cancel = 1'b1;
    rec.frame_byte_last_ref = frame_byte_last_ref;
    rec.frame_byte_settled = frame_byte_settled;
    rec.held = held;
    rec.frame_index = frame_index;
    rec.msg_type = msg_type;
    rec.msg_in_frame = msg_in_frame;
    rec.msg_first_byte = msg_first_byte;
    rec.frame_bad = frame_bad;
    for (int c = 0; c < 8; c++) rec.sums[c] = 0;
    return rec;
  endfunction

  function string sprint();
    return $sformatf(
        "t%0d seq %0d cls %0d score %0d margin %0d fire %0b sat %0b cancel %0b frame %0d byte %0d%s",
        tenant,
        seq,
        cls,
        score,
        margin,
        fire,
        sat,
        cancel,
        frame_index,
        frame_byte_last_ref,
        frame_bad ? " bad" : ""
    );
  endfunction
endclass

// Host action applied before the message starts of a given beat
class ud_event;
  typedef enum int {
    EvCommit,
    EvField,
    EvTenant,
    EvDesc,
    EvFault
  } kind_e;
  kind_e kind;
  int beat;
  int tenant;
  int type_;
  int field;
  bit [12:0] entry;
  bit flag;
  ud_model model;
endclass

// Evaluated feature vector for the independent check
class ud_vec_rec;
  ud_model model;
  int unsigned seq;
  bit [31:0] keys[32];
  longint sums[8];
endclass

class ud_ref;
  // Configuration
  bit [12:0] fields[16][32];
  bit enabled[8];
  bit fault_latched[8];
  int part_row_lo[8];
  int part_row_hi[8];
  int part_slot_lo[8];
  int part_slot_hi[8];
  int part_leaf_lo[8];
  int part_leaf_hi[8];
  ud_model desc[8][2];
  int active_slot[8];
  bit model_valid[8];
  bit commit_pending[8];

  // Parser
  bit out_of_frame;
  int unsigned seq;
  bit [15:0] frame_tag;
  int frame_count;
  ud_event events[$];

  // Port counters
  int unsigned frames;
  int unsigned bad_frames;
  int unsigned malformed;
  int unsigned messages;
  int unsigned truncated;

  // Tenant counters. Records of bad frames leave either as a decision and its cancel or as a
  // void drop, and absent-field drops of bad frames as either a truncated or a void drop, so
  // those are counted apart.
  int unsigned subscribed[8];
  int unsigned decisions[8];
  int unsigned drop_truncated[8];
  int unsigned void_records[8];
  int unsigned void_truncated[8];

  // Messages dropped because the tenant was faulted, and the rows and lanes of evaluated work.
  // Rows of drops that may end part way (absent field, fault) are only bounded from above.
  int unsigned fault_drops[8];
  longint unsigned rows_decided[8];
  longint unsigned lanes_decided[8];
  longint unsigned rows_void[8];
  longint unsigned lanes_void[8];
  longint unsigned rows_partial[8];
  longint unsigned lanes_partial[8];

  // Independent-check log
  bit onnx_log;
  ud_vec_rec vec_log[$];

  function new();
    onnx_log = 1'b0;
    reset();
  endfunction

  function void reset();
    for (int y = 0; y < 16; y++) for (int f = 0; f < 32; f++) fields[y][f] = '0;
    for (int t = 0; t < 8; t++) begin
      enabled[t] = 1'b0;
      fault_latched[t] = 1'b0;
      part_row_lo[t] = 0;
      part_row_hi[t] = 0;
      part_slot_lo[t] = 0;
      part_slot_hi[t] = 0;
      part_leaf_lo[t] = 0;
      part_leaf_hi[t] = 0;
      desc[t][0] = null;
      desc[t][1] = null;
      active_slot[t] = 1;
      model_valid[t] = 1'b0;
      commit_pending[t] = 1'b0;
      subscribed[t] = 0;
      decisions[t] = 0;
      drop_truncated[t] = 0;
      void_records[t] = 0;
      void_truncated[t] = 0;
      fault_drops[t] = 0;
      rows_decided[t] = 0;
      lanes_decided[t] = 0;
      rows_void[t] = 0;
      lanes_void[t] = 0;
      rows_partial[t] = 0;
      lanes_partial[t] = 0;
    end
    out_of_frame = 1'b1;
    seq = 0;
    frame_tag = '0;
    frame_count = 0;
    events.delete();
    frames = 0;
    bad_frames = 0;
    malformed = 0;
    messages = 0;
    truncated = 0;
  endfunction

  // Host writes taking effect at once
  function void write_field(int type_, int field, bit [12:0] entry);
    fields[type_][field] = entry;
  endfunction

  function void write_field_table(ud_field_table ft);
    fields = ft.entry;
  endfunction

  function void set_tenant(int tenant, bit enable, int row_lo = 0, int row_hi = 31, int slot_lo = 0,
                           int slot_hi = 15, int leaf_lo = 0, int leaf_hi = 511);
    enabled[tenant] = enable;
    part_row_lo[tenant] = row_lo;
    part_row_hi[tenant] = row_hi;
    part_slot_lo[tenant] = slot_lo;
    part_slot_hi[tenant] = slot_hi;
    part_leaf_lo[tenant] = leaf_lo;
    part_leaf_hi[tenant] = leaf_hi;
  endfunction

  function void set_enable(int tenant, bit enable);
    enabled[tenant] = enable;
  endfunction

  function void set_fault(int tenant, bit faulted);
    fault_latched[tenant] = faulted;
  endfunction

  // The model is kept by handle, so it must not change after this call
  function void write_desc(int tenant, ud_model m);
    desc[tenant][m.slot] = m;
  endfunction

  function void commit(int tenant);
    commit_pending[tenant] = 1'b1;
  endfunction

  // Result code of a commit of the shadow slot, from the descriptor, partition and field table
  function int commit_result(int tenant, bit shadow_in_flight);
    ud_model shadow;
    ud_model active;
    int code;
    shadow = desc[tenant][shadow_slot(tenant)];
    active = active_model(tenant);
    if (shadow == null) return 0;
    code = 7;
    for (int b = 0; b < RefNumBanks; b++) begin
      int first;
      int count;
      bit [15:0] trees;
      first = shadow.row_first[b] & 'h1F;
      count = shadow.row_count[b] & 'h3F;
      trees = shadow.tree_mask[b];
      if (count > 0 &&
          (first < part_row_lo[tenant] || first + count - 1 > part_row_hi[tenant] ||
           first + count - 1 > RefNumRows - 1) && code > 1)
        code = 1;
      for (int s = 0; s < 16; s++)
      if (trees[s] && (s < part_slot_lo[tenant] || s > part_slot_hi[tenant]) && code > 2) code = 2;
      if (active != null) begin
        int active_first;
        int active_count;
        active_first = active.row_first[b] & 'h1F;
        active_count = active.row_count[b] & 'h3F;
        if (count > 0 && active_count > 0 && first <= active_first + active_count - 1 &&
            active_first <= first + count - 1 && code > 5)
          code = 5;
        if ((trees & active.tree_mask[b]) != 0 && code > 5) code = 5;
      end
    end
    for (int f = 0; f < 32; f++)
    for (int y = 0; y < 16; y++)
    if (shadow.feature_mask[f] && shadow.type_mask[y] && !fields[y][f][12] && code > 4) code = 4;
    if (shadow_in_flight && code > 6) code = 6;
    return (code == 7) ? 0 : code;
  endfunction

  function int shadow_slot(int tenant);
    return 1 - active_slot[tenant];
  endfunction

  function ud_model active_model(int tenant);
    return model_valid[tenant] ? desc[tenant][active_slot[tenant]] : null;
  endfunction

  // STATUS bits 2:0 (model valid, active slot, commit pending)
  function bit [2:0] status(int tenant);
    return {commit_pending[tenant], active_slot[tenant] == 1, model_valid[tenant]};
  endfunction

  // Host actions accepted before the given beat of the next frame is taken
  function ud_event new_event(ud_event::kind_e kind, int beat, int tenant);
    ud_event ev;
    ev = new();
    ev.kind = kind;
    ev.beat = beat;
    ev.tenant = tenant;
    events.push_back(ev);
    return ev;
  endfunction

  function void commit_at(int tenant, int beat);
    void'(new_event(ud_event::EvCommit, beat, tenant));
  endfunction

  function void write_field_at(int type_, int field, bit [12:0] entry, int beat);
    ud_event ev;
    ev = new_event(ud_event::EvField, beat, 0);
    ev.type_ = type_;
    ev.field = field;
    ev.entry = entry;
  endfunction

  function void set_enable_at(int tenant, bit enable, int beat);
    ud_event ev;
    ev = new_event(ud_event::EvTenant, beat, tenant);
    ev.flag = enable;
  endfunction

  function void set_fault_at(int tenant, bit faulted, int beat);
    ud_event ev;
    ev = new_event(ud_event::EvFault, beat, tenant);
    ev.flag = faulted;
  endfunction

  function void write_desc_at(int tenant, ud_model m, int beat);
    ud_event ev;
    ev = new_event(ud_event::EvDesc, beat, tenant);
    ev.model = m;
  endfunction

  // Apply queued host actions up to a beat, in call order
  function void apply_events(int beat);
    while (events.size() > 0 && events[0].beat <= beat) begin
      ud_event ev;
      ev = events.pop_front();
      case (ev.kind)
        ud_event::EvCommit: commit(ev.tenant);
        ud_event::EvField: write_field(ev.type_, ev.field, ev.entry);
        ud_event::EvTenant: set_enable(ev.tenant, ev.flag);
        ud_event::EvDesc: write_desc(ev.tenant, ev.model);
        default: set_fault(ev.tenant, ev.flag);
      endcase
    end
  endfunction

  // Register value the model knows exactly; returns 0 when it depends on timing or is not modelled
  function bit expected_reg(int unsigned addr, output int unsigned value);
    int t;
    int unsigned offset;
    value = 0;
    case (addr)
      RefRegId: value = 32'h5544_5445;
      RefRegVersion: value = 32'h0001_0000;
      RefRegFrames: value = frames;
      RefRegBadFrames: value = bad_frames;
      RefRegMalformed: value = malformed;
      RefRegMessages: value = messages;
      RefRegTruncated: value = truncated;
      default: begin
        if (addr >= RefRegFieldBase && addr < RefRegFieldBase + 32'h800) begin
          value = 32'(fields[(addr-RefRegFieldBase)/128][((addr-RefRegFieldBase)/4)%32]);
          return 1'b1;
        end
        if (addr < RefRegTenantBase || addr >= RefRegTenantBase + 8 * RefRegTenantStride)
          return 1'b0;
        t = int'((addr - RefRegTenantBase) / RefRegTenantStride);
        offset = (addr - RefRegTenantBase) % RefRegTenantStride;
        case (offset)
          RefTenCtrl: value = 32'(enabled[t]);
          RefTenRowRange: value = 32'(part_row_lo[t] & 'h1F) | (32'(part_row_hi[t] & 'h1F) << 8);
          RefTenSlotRange: value = 32'(part_slot_lo[t] & 'hF) | (32'(part_slot_hi[t] & 'hF) << 8);
          RefTenLeafRange:
          value = 32'(part_leaf_lo[t] & 'h1FF) | (32'(part_leaf_hi[t] & 'h1FF) << 16);
          RefTenSubscribed: value = subscribed[t];
          RefTenDecisions: begin
            value = decisions[t];
            return void_records[t] == 0;
          end
          RefTenDropTruncated: begin
            value = drop_truncated[t];
            return void_truncated[t] == 0;
          end
          RefTenCancels, RefTenDropVoid: return void_records[t] == 0 && void_truncated[t] == 0;
          default: return 1'b0;
        endcase
      end
    endcase
    return 1'b1;
  endfunction

  // One frame with every beat well formed; the expected records are appended to recs
  function void frame(byte unsigned payload[$], bit bad, ref ud_exp_rec recs[$]);
    parse(payload, payload.size(), 1'b0, bad, recs);
  endfunction

  // One frame as feed beats, the last entry being the tlast beat
  function void frame_beats(bit [63:0] data[$], bit [7:0] keep[$], bit bad, ref ud_exp_rec recs[$]);
    byte unsigned payload[$];
    bit fault;
    fault = 1'b0;
    foreach (data[i]) begin
      int count;
      bit ok;
      count = 0;
      for (int j = 0; j < 8; j++) if (keep[i][j]) count++;
      if (i == data.size() - 1) ok = keep[i] != 0 && ((keep[i] & (keep[i] + 8'd1)) == 0);
      else ok = keep[i] == 8'hFF;
      if (!ok) begin
        fault = 1'b1;
        break;
      end
      for (int j = 0; j < count; j++) payload.push_back(data[i][8*j+:8]);
    end
    parse(payload, payload.size(), fault, bad, recs);
  endfunction

  // Parse a frame whose first limit bytes arrived; fault marks a bad tkeep beat after them
  function void parse(ref byte unsigned payload[$], input int limit, input bit fault, input bit bad,
                      ref ud_exp_rec recs[$]);
    int pos;
    int index;
    bit broken;

    // Skip the frame in progress after reset
    if (out_of_frame) begin
      out_of_frame = 1'b0;
      apply_events(32'h7FFF_FFFF);
      return;
    end

    frames++;
    if (bad) bad_frames++;
    pos = 0;
    index = 0;
    broken = fault;
    while (pos < limit) begin
      int length;
      byte unsigned kind;
      bit [12:0] entries[32];
      int stop;
      bit cut;

      // Check the header
      if (pos + 1 >= limit) begin
        broken = 1'b1;
        break;
      end
      length = int'(payload[pos]);
      kind   = payload[pos+1];
      if (length < 8 || kind[7:4] != 0) begin
        broken = 1'b1;
        break;
      end

      // Start the message
      apply_events((pos + 1) / 8);
      for (int t = 0; t < 8; t++)
      if (commit_pending[t]) begin
        commit_pending[t] = 1'b0;
        active_slot[t] = 1 - active_slot[t];
        model_valid[t] = 1'b1;
      end
      messages++;
      entries = fields[kind[3:0]];
      stop = pos + length;
      cut = stop > limit;
      if (cut) begin
        stop = limit;
        truncated++;
      end

      // Evaluate for every subscribed tenant
      for (int t = 0; t < 8; t++) begin
        ud_model m;
        m = active_model(t);
        if (!enabled[t] || m == null || !m.type_mask[int'(kind[3:0])]) continue;
        if (fault_latched[t]) begin
          fault_drops[t]++;
          rows_partial[t] += 64'(m.row_total());
          lanes_partial[t] += 64'(m.lane_total());
          continue;
        end
        subscribed[t]++;
        evaluate(t, m, payload, pos, stop, entries, int'(kind[3:0]), index, bad, recs);
      end

      seq++;
      index++;
      pos += length;
    end

    if (broken) malformed++;
    apply_events(32'h7FFF_FFFF);
    frame_tag++;
    frame_count++;
  endfunction

  // Last frame byte that every compare of the model needs. A big-endian field split across two
  // beats resolves its node at the end of the first beat when the leading bytes there already
  // differ from the threshold's, otherwise at its last byte.
  static function longint unsigned settled_byte(ud_model m, int first, bit [12:0] entries[32],
                                                bit [31:0] keys[32]);
    longint unsigned settled;
    settled = 64'(first + 1);
    foreach (m.trees[i])
    for (int p = 1; p < 64; p++) begin
      int f;
      int head;
      int tail;
      int width;
      longint unsigned node;
      if (!m.trees[i].is_node[p]) continue;
      f = m.trees[i].feature[p];
      width = int'(entries[f][9:8]) + 1;
      head = first + int'(entries[f][7:0]);
      tail = head + width - 1;
      node = 64'(tail);
      if (entries[f][11] && head / 8 != tail / 8) begin
        int known;
        int shift;
        int split;
        known = 8 - head % 8;
        shift = 8 * (width - known);
        split = head + known - 1;
        if ((keys[f] >> shift) != (m.trees[i].threshold[p] >> shift)) node = 64'(split);
      end
      if (node > settled) settled = node;
    end
    return settled;
  endfunction

  // Evaluate one subscribed message of payload bytes first..stop-1
  function void evaluate(int tenant, ud_model m, ref byte unsigned payload[$], input int first,
                         input int stop, input bit [12:0] entries[32], input int kind,
                         input int index, input bit bad, ref ud_exp_rec recs[$]);
    bit [31:0] keys[32];
    longint sums[8];
    longint sat_sums[8];
    longint last_ref;
    ud_exp_rec rec;
    int win;
    int run;
    longint margin;

    // Extract referenced keys, dropping the message when one is absent
    last_ref = longint'(first) + 64'sd1;
    for (int f = 0; f < 32; f++) begin
      int end_byte;
      keys[f] = '0;
      if (!m.feature_mask[f]) continue;
      end_byte = first + int'(entries[f][7:0]) + int'(entries[f][9:8]) + 1;
      if (!entries[f][12] || end_byte > stop) begin
        if (bad) void_truncated[tenant]++;
        else drop_truncated[tenant]++;
        rows_partial[tenant] += 64'(m.row_total());
        lanes_partial[tenant] += 64'(m.lane_total());
        return;
      end
      keys[f] = ud_extract_key(payload, first, entries[f]);
      if (longint'(end_byte) - 64'sd1 > last_ref) last_ref = longint'(end_byte) - 64'sd1;
    end

    // Sum the trees of each class exactly
    for (int c = 0; c < 8; c++) sums[c] = (c < m.nout) ? m.base_of(c) : 0;
    foreach (m.trees[i])
    if (m.trees[i].cls < m.nout) sums[m.trees[i].cls] += longint'(m.trees[i].value(keys));

    // Saturate once and rank
    rec = new();
    rec.sat = 1'b0;
    for (int c = 0; c < 8; c++) begin
      sat_sums[c] = sums[c];
      if (sums[c] > longint'(RefScoreMax)) sat_sums[c] = longint'(RefScoreMax);
      if (sums[c] < longint'(RefScoreMin)) sat_sums[c] = longint'(RefScoreMin);
      if (c < m.nout && sat_sums[c] != sums[c]) rec.sat = 1'b1;
    end
    win = 0;
    for (int c = 1; c < m.nout; c++) if (sat_sums[c] > sat_sums[win]) win = c;
    if (m.nout == 1) margin = longint'(RefMarginMax);
    else begin
      run = (win == 0) ? 1 : 0;
      for (int c = 0; c < m.nout; c++) if (c != win && sat_sums[c] > sat_sums[run]) run = c;
      margin = sat_sums[win] - sat_sums[run];
      if (margin > longint'(RefMarginMax)) margin = longint'(RefMarginMax);
    end

    // Fill the record
    rec.tenant = tenant;
    rec.seq = seq;
    rec.cls = win;
    rec.score = int'(sat_sums[win]);
    rec.margin = 32'(margin);
    rec.fire = m.fire_classes[win] && sat_sums[win] >= m.min_score() && margin >= m.min_margin();
    rec.cancel = 1'b0;
    rec.frame_byte_last_ref = 64'(last_ref);
    rec.frame_byte_settled = settled_byte(m, first, entries, keys);
    rec.held = index >= 256;
    rec.frame_index = frame_count;
    rec.msg_type = kind;
    rec.msg_in_frame = index;
    rec.msg_first_byte = 64'(first);
    rec.frame_bad = bad;
    rec.sums = sums;
    recs.push_back(rec);
    if (bad) begin
      void_records[tenant]++;
      rows_void[tenant] += 64'(m.row_total());
      lanes_void[tenant] += 64'(m.lane_total());
    end else begin
      decisions[tenant]++;
      rows_decided[tenant] += 64'(m.row_total());
      lanes_decided[tenant] += 64'(m.lane_total());
    end

    // Log the vector for the independent check
    if (onnx_log) begin
      ud_vec_rec vec;
      vec = new();
      vec.model = m;
      vec.seq = seq;
      vec.keys = keys;
      vec.sums = sums;
      vec_log.push_back(vec);
    end
  endfunction

  // Feature vectors and exact sums of the messages evaluated with model m
  function void dump_onnx_vectors(int fd, ud_model m);
    foreach (vec_log[i]) begin
      if (vec_log[i].model != m) continue;
      $fwrite(fd, "vec %0d", vec_log[i].seq);
      for (int f = 0; f < 32; f++) $fwrite(fd, " %0d", vec_log[i].keys[f]);
      $fwrite(fd, "\nsums %0d", vec_log[i].seq);
      for (int c = 0; c < m.nout; c++) $fwrite(fd, " %0d", vec_log[i].sums[c]);
      $fwrite(fd, "\n");
    end
  endfunction

  function void clear_onnx_log();
    vec_log.delete();
  endfunction
endclass
