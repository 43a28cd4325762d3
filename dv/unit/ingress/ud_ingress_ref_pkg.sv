// Ingress reference model

package ud_ingress_ref_pkg;
  import ud_pkg::*;

  localparam int unsigned BeatBytes = FeedKeepW;
  localparam int unsigned MinLen = 8;
  localparam int unsigned MsgNoLimit = 256;

  typedef struct {
    bit                 valid;
    bit [FeedW-1:0]     data;
    bit [FeedKeepW-1:0] keep;
    bit                 last;
    bit                 user;
  } beat_t;

  typedef struct {
    bit                 valid;
    bit                 start;
    bit                 done;
    int                 mtype;
    bit [SeqW-1:0]      seq;
    bit [FrameTagW-1:0] frame_tag;
    int                 msg_no;
    bit [NumFields-1:0] present;
    bit [NumFields-1:0] absent;
    bit [NumFields-1:0] landed;
    bit [KeyW-1:0]      key[NumFields];
    int                 known[NumFields];
    bit [NumFields-1:0] big_endian;
    bit [NumFields-1:0] partial;
  } exp_lane_t;

  typedef struct {
    exp_lane_t          lane[2];
    bit                 frame_valid;
    bit                 frame_bad;
    bit [FrameTagW-1:0] frame_tag;
    ud_port_evt_t       evt;
    bit [NumTypes-1:0]  busy;
    bit                 model_error;
  } exp_t;

  typedef ud_field_row_t field_table_t[NumTypes];

  // Message as seen byte by byte
  class ref_msg;
    byte unsigned            bytes     [        $];
    int                      len;
    bit                      started;
    int                      mtype;
    bit           [SeqW-1:0] seq;
    int                      msg_no;
    ud_field_t               snap      [NumFields];
    bit                      start_now;
    bit                      done_now;
    bit                      trunc_now;
  endclass

  // Encode a field value as a comparison key
  function automatic bit [KeyW-1:0] encode(bit [KeyW-1:0] value, int width, bit is_signed);
    bit [KeyW-1:0] v = value;
    if (is_signed) begin
      if (width < 4 && v[8*width-1]) begin
        v = v | ~((32'h1 << (8 * width)) - 1);
      end
      v[KeyW-1] = ~v[KeyW-1];
    end
    return v;
  endfunction

  // Compute one field from the bytes received so far
  function automatic void field_state(ud_field_t fd, int len, const ref byte unsigned bytes[$],
                                      output bit [KeyW-1:0] key, output int known,
                                      output bit landed, output bit partial);
    int width = int'(fd.width_m1) + 1;
    int offset = int'(fd.offset);
    int have = bytes.size() - offset;
    bit [KeyW-1:0] v = '0;
    key = '0;
    known = 0;
    landed = 0;
    partial = 0;
    if (!fd.valid) return;
    if (have < 0) have = 0;
    if (have > width) have = width;
    landed = (have == width);
    if (fd.big_endian) begin
      if (have == 0 || offset + width > len) return;
      for (int k = 0; k < width; k++) begin
        v = (v << 8) | ((k < have) ? KeyW'(bytes[offset+k]) : '0);
      end
      v = encode(v, width, fd.is_signed);
      known = 4 - width + have;
      if (known < 4) v = v & ~(32'hFFFF_FFFF >> (8 * known));
      key = v;
      partial = !landed;
    end else if (landed) begin
      for (int k = 0; k < width; k++) begin
        v = v | (KeyW'(bytes[offset+k]) << (8 * k));
      end
      key   = encode(v, width, fd.is_signed);
      known = 4;
    end
  endfunction

  class ingress_ref;
    typedef enum {
      Hunt,
      Run,
      Skip
    } mode_e;

    mode_e                  mode;
    bit     [     SeqW-1:0] seq;
    bit     [FrameTagW-1:0] tag;
    int                     msg_count;
    ref_msg                 cur;
    string                  error_text;
    int                     held_starts;
    int                     keep_cuts;

    function new();
      reset();
    endfunction

    function void reset();
      mode = Hunt;
      seq = '0;
      tag = '0;
      msg_count = 0;
      cur = null;
    endfunction

    static function exp_t empty();
      exp_t e;
      for (int i = 0; i < 2; i++) begin
        e.lane[i].valid = 0;
        e.lane[i].start = 0;
        e.lane[i].done = 0;
        e.lane[i].mtype = 0;
        e.lane[i].seq = '0;
        e.lane[i].frame_tag = '0;
        e.lane[i].msg_no = 0;
        e.lane[i].present = '0;
        e.lane[i].absent = '0;
        e.lane[i].landed = '0;
        e.lane[i].big_endian = '0;
        e.lane[i].partial = '0;
        for (int f = 0; f < NumFields; f++) begin
          e.lane[i].key[f]   = '0;
          e.lane[i].known[f] = 0;
        end
      end
      e.frame_valid = 0;
      e.frame_bad = 0;
      e.frame_tag = '0;
      e.evt = '0;
      e.busy = '0;
      e.model_error = 0;
      return e;
    endfunction

    function bit [NumTypes-1:0] busy_now();
      bit [NumTypes-1:0] b = '0;
      if (cur != null && cur.started) b[cur.mtype] = 1'b1;
      return b;
    endfunction

    static function bit keep_allowed(bit [FeedKeepW-1:0] keep, bit last);
      if (!last) return keep == '1;
      if (keep == '0) return 0;
      for (int i = 1; i < FeedKeepW; i++) begin
        if (keep[i] && !keep[i-1]) return 0;
      end
      return 1;
    endfunction

    static function void touch(ref ref_msg list[$], input ref_msg m);
      foreach (list[i]) if (list[i] == m) return;
      list.push_back(m);
    endfunction

    function void build(ref_msg m, ref exp_lane_t l);
      l.valid = 1;
      l.start = m.start_now;
      l.done = m.done_now;
      l.mtype = m.mtype;
      l.seq = m.seq;
      l.frame_tag = tag;
      l.msg_no = m.msg_no;
      for (int f = 0; f < NumFields; f++) begin
        bit [KeyW-1:0] key;
        int known;
        bit landed;
        bit partial;
        field_state(m.snap[f], m.len, m.bytes, key, known, landed, partial);
        l.present[f] = m.snap[f].valid;
        l.big_endian[f] = m.snap[f].big_endian;
        l.key[f] = key;
        l.known[f] = known;
        l.landed[f] = landed;
        l.partial[f] = partial;
        l.absent[f] = m.done_now && !landed;
      end
    endfunction

    // Process one cycle of the feed
    function exp_t step(beat_t b, const ref field_table_t field_table);
      exp_t   e = empty();
      ref_msg touched     [$];
      bit     keep_ok;
      if (!b.valid) begin
        e.busy = busy_now();
        return e;
      end
      keep_ok = keep_allowed(b.keep, b.last);

      case (mode)
        Hunt: begin
          if (b.last) mode = Run;
          e.busy = busy_now();
          return e;
        end
        Skip: ;
        Run: begin
          if (!keep_ok) begin
            if (cur != null && cur.started) begin
              touch(touched, cur);
              cur.done_now  = 1;
              cur.trunc_now = 1;
              keep_cuts++;
            end
            e.evt.malformed = 1;
            cur = null;
            mode = Skip;
          end else begin
            for (int i = 0; i < BeatBytes && b.keep[i] && mode == Run; i++) begin
              byte unsigned x = b.data[8*i+:8];
              if (cur == null) begin
                cur = new();
                cur.len = int'(x);
                cur.bytes.push_back(x);
                if (int'(x) < MinLen) begin
                  e.evt.malformed = 1;
                  cur = null;
                  mode = Skip;
                end
              end else begin
                cur.bytes.push_back(x);
                if (!cur.started) begin
                  if (x[7:4] != 0) begin
                    e.evt.malformed = 1;
                    cur = null;
                    mode = Skip;
                    continue;
                  end
                  if (e.evt.message) begin
                    e.model_error = 1;
                    error_text = "two starts in one beat";
                  end
                  e.evt.message = 1;
                  if (i == 0) held_starts++;
                  cur.started = 1;
                  cur.start_now = 1;
                  cur.mtype = int'(x[3:0]);
                  cur.seq = seq;
                  seq++;
                  cur.msg_no = (msg_count < MsgNoLimit) ? msg_count : MsgNoLimit;
                  msg_count++;
                  for (int f = 0; f < NumFields; f++) cur.snap[f] = field_table[cur.mtype][f];
                end
                touch(touched, cur);
                if (cur.bytes.size() == cur.len) begin
                  cur.done_now = 1;
                  cur = null;
                end
              end
            end
            if (b.last && cur != null) begin
              if (cur.started) begin
                touch(touched, cur);
                cur.done_now  = 1;
                cur.trunc_now = 1;
              end else begin
                e.evt.malformed = 1;
              end
              cur = null;
            end
          end
        end
        default: ;
      endcase

      // Lanes in byte order
      if (touched.size() > 2) begin
        e.model_error = 1;
        error_text = "more than two messages in one beat";
      end
      foreach (touched[i]) begin
        if (i < 2) build(touched[i], e.lane[i]);
        e.busy[touched[i].mtype] = 1'b1;
        if (touched[i].trunc_now) e.evt.truncated = 1;
        touched[i].start_now = 0;
        touched[i].done_now  = 0;
        touched[i].trunc_now = 0;
      end
      e.busy |= busy_now();

      // Close the frame
      if (b.last) begin
        e.frame_valid = 1;
        e.frame_bad = b.user;
        e.frame_tag = tag;
        e.evt.frame = 1;
        e.evt.bad_frame = b.user;
        tag++;
        msg_count = 0;
        mode = Run;
        cur = null;
      end
      return e;
    endfunction
  endclass

endpackage
