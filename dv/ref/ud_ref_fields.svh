// Field table, comparison keys and feed payloads

// Mask of the low 8*width bits
function automatic bit [31:0] ud_width_mask(int width);
  return (width >= 4) ? 32'hFFFF_FFFF : ((32'd1 << (8 * width)) - 32'd1);
endfunction

// Encode a raw field value as a comparison key
function automatic bit [31:0] ud_key_from_raw(bit [31:0] raw, int width, bit is_signed);
  bit [31:0] value;
  bit [31:0] mask;
  mask  = ud_width_mask(width);
  value = raw & mask;
  if (is_signed) begin
    if (width < 4 && value[8*width-1]) value |= ~mask;
    value[31] = ~value[31];
  end
  return value;
endfunction

// Decode a key back to the raw field bits
function automatic bit [31:0] ud_raw_from_key(bit [31:0] key, int width, bit is_signed);
  bit [31:0] value;
  value = key;
  if (is_signed) value[31] = ~value[31];
  return value & ud_width_mask(width);
endfunction

// Lowest key a field can produce
function automatic bit [31:0] ud_key_lo(int width, bit is_signed);
  if (!is_signed) return 32'd0;
  if (width >= 4) return 32'd0;
  return 32'h8000_0000 - (32'd1 << (8 * width - 1));
endfunction

// Highest key a field can produce
function automatic bit [31:0] ud_key_hi(int width, bit is_signed);
  if (!is_signed) return ud_width_mask(width);
  if (width >= 4) return 32'hFFFF_FFFF;
  return 32'h8000_0000 + (32'd1 << (8 * width - 1)) - 32'd1;
endfunction

// Build a field-table entry
function automatic bit [12:0] ud_field_entry(int offset, int width, bit is_signed, bit big_endian,
                                             bit valid = 1'b1);
  bit [12:0] entry;
  entry[7:0] = 8'(offset);
  entry[9:8] = 2'(width - 1);
  entry[10]  = is_signed;
  entry[11]  = big_endian;
  entry[12]  = valid;
  return entry;
endfunction

// Extract the key of a field of the message starting at payload byte first
function automatic bit [31:0] ud_extract_key(const ref byte unsigned bytes[$], input int first,
                                             input bit [12:0] entry);
  bit [31:0] raw;
  int width;
  int offset;
  width  = int'(entry[9:8]) + 1;
  offset = first + int'(entry[7:0]);
  raw    = 32'd0;
  for (int i = 0; i < width; i++) begin
    if (entry[11]) raw = (raw << 8) | 32'(bytes[offset+i]);
    else raw |= 32'(bytes[offset+i]) << (8 * i);
  end
  return ud_key_from_raw(raw, width, entry[10]);
endfunction

class ud_field_table;
  bit [12:0] entry[16][32];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (entry[y, f]) entry[y][f] = '0;
  endfunction

  function void copy_from(ud_field_table other);
    entry = other.entry;
  endfunction

  function void set_field(int type_, int field, int offset, int width, bit is_signed,
                          bit big_endian);
    entry[type_][field] = ud_field_entry(offset, width, is_signed, big_endian);
  endfunction

  function bit valid(int type_, int field);
    return entry[type_][field][12];
  endfunction

  function int offset(int type_, int field);
    return int'(entry[type_][field][7:0]);
  endfunction

  function int width(int type_, int field);
    return int'(entry[type_][field][9:8]) + 1;
  endfunction

  function bit is_signed(int type_, int field);
    return entry[type_][field][10];
  endfunction

  function bit big_endian(int type_, int field);
    return entry[type_][field][11];
  endfunction

  // One past the last byte of a field
  function int field_end(int type_, int field);
    return offset(type_, field) + width(type_, field);
  endfunction

  // Shortest message length in which every valid field lands
  function int min_length(int type_);
    int length;
    length = 8;
    for (int f = 0; f < 32; f++)
    if (valid(type_, f) && field_end(type_, f) > length) length = field_end(type_, f);
    return length;
  endfunction

  // Fill with random fields, most ending within the first 64 bytes
  function void randomize_table(ud_rng rng, int fit_percent = 90);
    int width_of;
    bit signed_of;
    bit order_of;
    bit shared;
    clear();
    for (int f = 0; f < 32; f++) begin
      shared    = rng.chance(50);
      width_of  = int'(rng.range(1, 4));
      signed_of = rng.chance(50);
      order_of  = rng.chance(50);
      for (int y = 0; y < 16; y++) begin
        int width_f;
        int offset_f;
        if (!rng.chance(85)) continue;
        width_f = shared ? width_of : int'(rng.range(1, 4));
        if (rng.chance(fit_percent)) offset_f = int'(rng.range(2, 32'(64 - width_f)));
        else offset_f = int'(rng.range(2, 32'(255 - width_f)));
        entry[y][f] = ud_field_entry(
            offset_f,
            width_f,
            shared ? signed_of : rng.chance(
                50
            ),
            shared ? order_of : rng.chance(
                50)
        );
      end
    end
  endfunction

  // Register writes for the whole table
  function void apb_writes(ref int unsigned addr[$], ref int unsigned data[$]);
    for (int y = 0; y < 16; y++)
    for (int f = 0; f < 32; f++) begin
      addr.push_back(RefRegFieldBase + 32'(4 * (32 * y + f)));
      data.push_back(32'(entry[y][f]));
    end
  endfunction

  // Write a key into a message at its field position
  function void place_key(ref byte unsigned msg[$], input int type_, input int field,
                          input bit [31:0] key);
    bit [31:0] raw;
    int w;
    int o;
    w   = width(type_, field);
    o   = offset(type_, field);
    raw = ud_raw_from_key(key, w, is_signed(type_, field));
    for (int i = 0; i < w; i++) begin
      int at;
      at = big_endian(type_, field) ? o + w - 1 - i : o + i;
      if (at < msg.size()) msg[at] = raw[8*i+:8];
    end
  endfunction

  // Read a field key from a message starting at byte 0
  function bit [31:0] read_key(const ref byte unsigned msg[$], input int type_, input int field);
    return ud_extract_key(msg, 0, entry[type_][field]);
  endfunction

  // Random message of a type, fields filled per the table
  function void build_message(ud_rng rng, int type_, int length, bit below_2p24, ud_model hint,
                              ref byte unsigned msg[$]);
    msg.delete();
    for (int i = 0; i < length; i++) msg.push_back(rng.next_byte());

    // Place field values, some near the hint's thresholds
    for (int f = 0; f < 32; f++) begin
      bit [31:0] key;
      bit [31:0] lo;
      bit [31:0] hi;
      if (!valid(type_, f) || field_end(type_, f) > length || offset(type_, f) < 2) continue;
      lo = ud_key_lo(width(type_, f), is_signed(type_, f));
      hi = ud_key_hi(width(type_, f), is_signed(type_, f));
      if (below_2p24 && !is_signed(type_, f) && hi > 32'h00FF_FFFF) hi = 32'h00FF_FFFF;
      key = rng.range(lo, hi);
      if (hint != null && hint.thresholds[f].size() > 0 && rng.chance(60)) begin
        bit [31:0] near;
        near = hint.thresholds[f][rng.range(0, 32'(hint.thresholds[f].size()-1))];
        case (rng.range(
            0, 2
        ))
          0: if (near > lo) near = near - 1;
          2: if (near < hi) near = near + 1;
          default: ;
        endcase
        if (near >= lo && near <= hi) key = near;
      end
      place_key(msg, type_, f, key);
    end

    // Clear the top byte of wide unsigned fields, since fields may overlap
    if (below_2p24)
      for (int f = 0; f < 32; f++) begin
        if (!valid(type_, f) || is_signed(type_, f) || width(type_, f) != 4) continue;
        if (field_end(type_, f) > length) continue;
        msg[big_endian(type_, f)?offset(type_, f) : offset(type_, f)+3] = 8'h00;
      end

    // Write the header last
    msg[0] = 8'(length);
    if (length > 1) msg[1] = 8'(type_);
  endfunction
endclass

// One message as bytes
class ud_msg;
  int msg_type;
  byte unsigned bytes[$];

  function new(int kind = 0);
    msg_type = kind;
  endfunction
endclass

// One frame of payload bytes
class ud_frame;
  byte unsigned payload[$];
  bit bad;

  function void append(ref byte unsigned msg[$]);
    foreach (msg[i]) payload.push_back(msg[i]);
  endfunction

  // Split the payload into feed beats, the last one with a partial keep
  function void beats(ref bit [63:0] data[$], ref bit [7:0] keep[$]);
    data.delete();
    keep.delete();
    for (int i = 0; i < payload.size(); i += 8) begin
      bit [63:0] word;
      bit [ 7:0] valid;
      word  = '0;
      valid = '0;
      for (int j = 0; j < 8 && i + j < payload.size(); j++) begin
        word[8*j+:8] = payload[i+j];
        valid[j] = 1'b1;
      end
      data.push_back(word);
      keep.push_back(valid);
    end
  endfunction

  // Pack messages back to back, starting a frame when the next one would pass max_bytes
  static function void pack(ud_msg msgs[$], int max_bytes, ref ud_frame frames[$]);
    ud_frame current;
    current = null;
    foreach (msgs[i]) begin
      if (current == null || current.payload.size() + msgs[i].bytes.size() > max_bytes) begin
        current = new();
        frames.push_back(current);
      end
      current.append(msgs[i].bytes);
    end
  endfunction
endclass

// Register writes for a tenant's partition and enable
function automatic void ud_tenant_apb_writes(int tenant, bit enable, int row_lo, int row_hi,
                                             int slot_lo, int slot_hi, int leaf_lo, int leaf_hi,
                                             ref int unsigned addr[$], ref int unsigned data[$]);
  int unsigned base;
  base = RefRegTenantBase + RefRegTenantStride * 32'(tenant);
  addr.push_back(base + RefTenRowRange);
  data.push_back(32'(row_lo & 'h1F) | (32'(row_hi & 'h1F) << 8));
  addr.push_back(base + RefTenSlotRange);
  data.push_back(32'(slot_lo & 'hF) | (32'(slot_hi & 'hF) << 8));
  addr.push_back(base + RefTenLeafRange);
  data.push_back(32'(leaf_lo & 'h1FF) | (32'(leaf_hi & 'h1FF) << 16));
  addr.push_back(base + RefTenCtrl);
  data.push_back(32'(enable));
endfunction

// Address of a tenant register
function automatic int unsigned ud_tenant_reg(int tenant, int unsigned offset);
  return RefRegTenantBase + RefRegTenantStride * 32'(tenant) + offset;
endfunction

// Address of a descriptor register
function automatic int unsigned ud_desc_reg(int tenant, int slot, int unsigned offset);
  return ud_tenant_reg(tenant, RefTenDescBase + RefTenDescStride * 32'(slot) + offset);
endfunction
