// Feed parser and field extraction

module ud_ingress
  import ud_pkg::*;
#(
    parameter type ing_t = ud_pkg::ud_ing_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          feed_tvalid_i,
    input  logic          [    FeedW-1:0] feed_tdata_i,
    input  logic          [FeedKeepW-1:0] feed_tkeep_i,
    input  logic                          feed_tlast_i,
    input  logic                          feed_tuser_i,
    input  ud_field_row_t                 fields_i     [NumTypes],
    output ing_t                          ing_o,
    output ud_port_evt_t                  port_evt_o,
    output logic          [ NumTypes-1:0] type_busy_o
);

  localparam int unsigned BeatBytes = FeedKeepW;
  localparam int unsigned ByteSelW = $clog2(BeatBytes);
  localparam int unsigned FieldBytes = KeyW / 8;
  localparam int unsigned LenW = 8;
  localparam int unsigned EndW = LenW + 1;
  localparam int unsigned PositionW = LenW + 2;
  localparam int unsigned MinLen = 8;
  localparam logic [MsgNoW-1:0] MsgNoMax = MsgNoW'(256);

  typedef enum logic [1:0] {
    ModeHunt,
    ModeRun,
    ModeSkip
  } mode_e;

  typedef logic [FieldBytes-1:0][7:0] field_bytes_t;
  typedef logic [FieldBytes-1:0][ByteSelW-1:0] field_lanes_t;

  // Feed input register
  logic                      beat_q;
  logic [BeatBytes-1:0][7:0] data_q;
  logic [BeatBytes-1:0]      keep_q;
  logic                      last_q;
  logic                      user_q;

  // Parser state
  mode_e mode_q, mode_d;
  logic active_q, active_d;
  logic [LenW-1:0] remain_q, remain_d;
  logic held_q, held_d;
  logic [LenW-1:0] held_len_q, held_len_d;
  logic [TypeW-1:0] cur_type_q, cur_type_d;
  logic [SeqW-1:0] cur_seq_q, cur_seq_d;
  logic [MsgNoW-1:0] cur_msg_no_q, cur_msg_no_d;
  logic [SeqW-1:0] seq_q, seq_d;
  logic [FrameTagW-1:0] tag_q, tag_d;
  logic [MsgNoW-1:0] msg_no_q, msg_no_d;

  // Latched field entries and bytes of the message in progress
  logic [NumFields-1:0] cur_valid_q;
  logic [NumFields-1:0] cur_big_endian_q;
  logic [NumFields-1:0] cur_signed_q;
  logic [NumFields-1:0][1:0] cur_width_m1_q;
  logic [NumFields-1:0][PositionW-1:0] cur_position_q;
  logic [NumFields-1:0][FieldBytes-1:0] cur_inside_q;
  field_bytes_t [NumFields-1:0] cur_bytes_q;
  logic [NumFields-1:0][2:0] cur_arrived_q;

  // Beat decode
  logic run;
  logic keep_ok;
  logic ongoing;
  logic idle;
  logic held_take;
  logic held_reserved_bad;
  logic held_start;

  // Header
  logic hdr_here;
  logic [ByteSelW-1:0] hdr_pos;
  logic [LenW-1:0] hdr_len;
  logic hdr_type_here;
  logic [7:0] hdr_type_byte;
  logic hdr_len_bad;
  logic hdr_reserved_bad;
  logic hdr_start;
  logic hdr_held;
  logic hdr_bad;

  // Start
  logic start;
  logic start0;
  logic start1;
  logic [ByteSelW:0] start_pos;
  logic [LenW-1:0] start_len;
  logic [TypeW-1:0] start_type;
  ud_field_row_t start_fields;

  // Lanes
  logic lane0;
  logic [EndW-1:0] end0;
  logic end0_len;
  logic done0;
  logic truncated0;
  logic [EndW-1:0] end1;
  logic [TypeW-1:0] type0;
  logic [SeqW-1:0] seq0;
  logic [MsgNoW-1:0] msg_no0;
  logic malformed;
  logic close;
  logic carry0;
  logic carry1;

  // Field placement
  logic signed [FieldBytes-1:0][ByteSelW+1:0] beat_limit;
  logic [FieldBytes-1:0][LenW:0] reach;
  logic [NumFields-1:0][PositionW-1:0] new_position;
  logic [NumFields-1:0][FieldBytes-1:0] new_inside;
  logic [NumFields-1:0][FieldBytes-1:0] new_in_beat;
  field_lanes_t [NumFields-1:0] new_lane;
  logic [NumFields-1:0] new_from_held;
  logic [NumFields-1:0][FieldBytes-1:0] cur_in_beat;
  field_lanes_t [NumFields-1:0] cur_lane;

  // Field extraction
  logic [NumFields-1:0] valid0;
  logic [NumFields-1:0] big_endian0;
  logic [NumFields-1:0] signed0;
  logic [NumFields-1:0][1:0] width_m1_0;
  logic [NumFields-1:0][PositionW-1:0] position0;
  logic [NumFields-1:0][FieldBytes-1:0] inside0;
  logic [NumFields-1:0][FieldBytes-1:0] in_beat0;
  field_lanes_t [NumFields-1:0] lane0_sel;
  field_bytes_t [NumFields-1:0] bytes0;
  logic [NumFields-1:0][2:0] arrived0;
  field_bytes_t [NumFields-1:0] bytes0_d;
  field_bytes_t [NumFields-1:0] bytes1_d;
  logic [NumFields-1:0][2:0] arrived0_d;
  logic [NumFields-1:0][2:0] arrived1_d;
  ud_fvec_t vec0;
  ud_fvec_t vec1;

  // Outputs
  ing_t ing_d, ing_q;
  logic [1:0] lane_valid_d, lane_valid_q;
  logic frame_valid_q;
  ud_port_evt_t port_evt_d, port_evt_q;
  logic [NumTypes-1:0] type_busy_d, type_busy_q;

  // Register the feed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      last_q <= 1'b0;
      user_q <= 1'b0;
    end else begin
      beat_q <= feed_tvalid_i;
      if (feed_tvalid_i) begin
        last_q <= feed_tlast_i;
        user_q <= feed_tuser_i;
      end
    end
  end

  // Beat payload and byte enables are read only while beat_q is set, so they are not reset.
  always_ff @(posedge clk_i) begin
    if (feed_tvalid_i) begin
      data_q <= feed_tdata_i;
      keep_q <= feed_tkeep_i;
    end
  end

  // Check the byte enables
  assign run = beat_q && (mode_q == ModeRun);
  assign keep_ok = last_q ? (keep_q != '0) && ((keep_q & (keep_q + 1'b1)) == '0) : &keep_q;

  // Classify lane 0
  assign ongoing = run && active_q;
  assign idle = run && !active_q && !held_q;
  assign held_take = run && held_q && keep_ok;
  assign held_reserved_bad = data_q[0][7:TypeW] != '0;
  assign held_start = held_take && !held_reserved_bad;

  // Find the next header
  always_comb begin
    hdr_here = 1'b0;
    if (ongoing) begin
      hdr_here = keep_ok && (remain_q < LenW'(BeatBytes)) && keep_q[remain_q[ByteSelW-1:0]];
    end else if (held_take) begin
      hdr_here = held_start && (held_len_q == LenW'(MinLen)) && keep_q[BeatBytes-1];
    end else if (idle) begin
      hdr_here = keep_ok;
    end
  end

  // Take the header position from the registers alone, because it selects the type byte.
  always_comb begin
    if (active_q) begin
      hdr_pos = remain_q[ByteSelW-1:0];
    end else if (held_q) begin
      hdr_pos = ByteSelW'(BeatBytes - 1);
    end else begin
      hdr_pos = '0;
    end
  end

  // Check the header
  assign hdr_len = data_q[hdr_pos];
  assign hdr_type_here = (hdr_pos != ByteSelW'(BeatBytes - 1)) && keep_q[hdr_pos+1'b1];
  assign hdr_type_byte = data_q[hdr_pos+1'b1];
  assign hdr_len_bad = hdr_len < LenW'(MinLen);
  assign hdr_reserved_bad = hdr_type_byte[7:TypeW] != '0;
  assign hdr_start = hdr_here && !hdr_len_bad && hdr_type_here && !hdr_reserved_bad;
  assign hdr_held = hdr_here && !hdr_len_bad && !hdr_type_here;
  assign hdr_bad = hdr_here && (hdr_len_bad || (hdr_type_here ? hdr_reserved_bad : last_q));

  // Select the starting message
  assign start = held_start || hdr_start;
  assign start0 = held_start || (hdr_start && idle);
  assign start1 = hdr_start && !idle;
  assign start_pos = held_q ? '1 : {1'b0, hdr_pos};
  assign start_len = held_q ? held_len_q : hdr_len;
  assign start_type = held_q ? data_q[0][TypeW-1:0] : hdr_type_byte[TypeW-1:0];
  assign start_fields = fields_i[start_type];

  // Place the message ends
  assign lane0 = ongoing || start0;
  always_comb begin
    if (ongoing) begin
      end0 = {1'b0, remain_q};
    end else if (held_q) begin
      end0 = {1'b0, held_len_q} - 1'b1;
    end else begin
      end0 = {1'b0, hdr_len};
    end
  end
  assign end0_len = keep_ok && (end0 <= EndW'(BeatBytes)) && keep_q[end0[ByteSelW-1:0]-1'b1];
  assign done0 = lane0 && (end0_len || last_q || !keep_ok);
  assign truncated0 = done0 && !end0_len;
  assign end1 = EndW'(hdr_pos) + EndW'(hdr_len);
  assign malformed = run && (!keep_ok || (held_take && held_reserved_bad) || hdr_bad);
  assign close = beat_q && last_q && (mode_q != ModeHunt);
  assign carry1 = start1 && !last_q;
  assign carry0 = lane0 && !done0 && !carry1;

  // Identify the lane 0 message
  assign type0 = start0 ? start_type : cur_type_q;
  assign seq0 = start0 ? seq_q : cur_seq_q;
  assign msg_no0 = start0 ? msg_no_q : cur_msg_no_q;

  // Bound the message offsets of this beat and of the new message
  // Field bytes of a new message are placed by comparing its offsets against these bounds, which
  // keeps the adder for the stored position off the path from the type byte.
  for (genvar k = 0; k < FieldBytes; k++) begin : g_bound
    assign beat_limit[k] = $signed((ByteSelW + 2)'(BeatBytes - 1 - k)) - $signed(start_pos);
    assign reach[k] = {1'b0, start_len} - (LenW + 1)'(k);
  end

  // Extract the fields of both lanes
  for (genvar f = 0; f < NumFields; f++) begin : g_field
    ud_field_t entry;

    // Place the new message's field
    assign entry = start_fields[f];
    assign new_position[f] = PositionW'($signed(start_pos)) + PositionW'(entry.offset);
    assign new_from_held[f] = held_q && (entry.offset == '0);
    for (genvar k = 0; k < FieldBytes; k++) begin : g_byte
      assign new_inside[f][k] = entry.valid && ({1'b0, entry.offset} < reach[k]);
      assign new_in_beat[f][k] = !beat_limit[k][ByteSelW+1]
          && (entry.offset <= LenW'(beat_limit[k]));
      assign new_lane[f][k] = start_pos[ByteSelW-1:0] + entry.offset[ByteSelW-1:0] + ByteSelW'(k);

      // Place the stored field
      logic [PositionW-1:0] at;
      assign at = cur_position_q[f] + PositionW'(k);
      assign cur_in_beat[f][k] = at[PositionW-1:ByteSelW] == '0;
      assign cur_lane[f][k] = at[ByteSelW-1:0];
    end

    // Feed lane 0 from the latched copy or the new entry
    assign valid0[f] = start0 ? entry.valid : cur_valid_q[f];
    assign big_endian0[f] = start0 ? entry.big_endian : cur_big_endian_q[f];
    assign signed0[f] = start0 ? entry.is_signed : cur_signed_q[f];
    assign width_m1_0[f] = start0 ? entry.width_m1 : cur_width_m1_q[f];
    assign position0[f] = start0 ? new_position[f] : cur_position_q[f];
    assign inside0[f] = start0 ? new_inside[f] : cur_inside_q[f];
    assign in_beat0[f] = start0 ? new_in_beat[f] : cur_in_beat[f];
    assign lane0_sel[f] = start0 ? new_lane[f] : cur_lane[f];
    assign bytes0[f] = start0 ? '0 : cur_bytes_q[f];
    assign arrived0[f] = start0 ? '0 : cur_arrived_q[f];

    ud_ingress_field u_field0 (
        .valid_i     (valid0[f]),
        .big_endian_i(big_endian0[f]),
        .is_signed_i (signed0[f]),
        .width_m1_i  (width_m1_0[f]),
        .inside_i    (inside0[f]),
        .in_beat_i   (in_beat0[f]),
        .lane_i      (lane0_sel[f]),
        .held_i      (start0 && new_from_held[f]),
        .bytes_i     (bytes0[f]),
        .arrived_i   (arrived0[f]),
        .take_i      (keep_ok),
        .keep_i      (keep_q),
        .beat_i      (data_q),
        .held_byte_i (held_len_q),
        .bytes_o     (bytes0_d[f]),
        .arrived_o   (arrived0_d[f]),
        .key_o       (vec0.key[f]),
        .known_o     (vec0.known[f]),
        .landed_o    (vec0.landed[f])
    );

    ud_ingress_field u_field1 (
        .valid_i     (entry.valid),
        .big_endian_i(entry.big_endian),
        .is_signed_i (entry.is_signed),
        .width_m1_i  (entry.width_m1),
        .inside_i    (new_inside[f]),
        .in_beat_i   (new_in_beat[f]),
        .lane_i      (new_lane[f]),
        .held_i      (1'b0),
        .bytes_i     ('0),
        .arrived_i   ('0),
        .take_i      (keep_ok),
        .keep_i      (keep_q),
        .beat_i      (data_q),
        .held_byte_i ('0),
        .bytes_o     (bytes1_d[f]),
        .arrived_o   (arrived1_d[f]),
        .key_o       (vec1.key[f]),
        .known_o     (vec1.known[f]),
        .landed_o    (vec1.landed[f])
    );

    // Keep the message that runs into the next beat
    always_ff @(posedge clk_i) begin
      if (carry1) begin
        cur_valid_q[f]      <= entry.valid;
        cur_big_endian_q[f] <= entry.big_endian;
        cur_signed_q[f]     <= entry.is_signed;
        cur_width_m1_q[f]   <= entry.width_m1;
        cur_position_q[f]   <= new_position[f] - PositionW'(BeatBytes);
        cur_inside_q[f]     <= new_inside[f];
        cur_bytes_q[f]      <= bytes1_d[f];
        cur_arrived_q[f]    <= arrived1_d[f];
      end else if (carry0) begin
        cur_valid_q[f]      <= valid0[f];
        cur_big_endian_q[f] <= big_endian0[f];
        cur_signed_q[f]     <= signed0[f];
        cur_width_m1_q[f]   <= width_m1_0[f];
        cur_position_q[f]   <= position0[f] - PositionW'(BeatBytes);
        cur_inside_q[f]     <= inside0[f];
        cur_bytes_q[f]      <= bytes0_d[f];
        cur_arrived_q[f]    <= arrived0_d[f];
      end
    end
  end

  // Advance the parser
  always_comb begin
    mode_d       = mode_q;
    active_d     = active_q;
    remain_d     = remain_q;
    held_d       = held_q;
    held_len_d   = held_len_q;
    cur_type_d   = cur_type_q;
    cur_seq_d    = cur_seq_q;
    cur_msg_no_d = cur_msg_no_q;
    seq_d        = seq_q;
    tag_d        = tag_q;
    msg_no_d     = msg_no_q;

    if (run) begin
      active_d   = carry1 || carry0;
      held_d     = hdr_held;
      held_len_d = hdr_len;
      if (carry1) begin
        remain_d     = LenW'(end1 - EndW'(BeatBytes));
        cur_type_d   = start_type;
        cur_seq_d    = seq_q;
        cur_msg_no_d = msg_no_q;
      end else if (carry0) begin
        remain_d     = LenW'(end0 - EndW'(BeatBytes));
        cur_type_d   = type0;
        cur_seq_d    = seq0;
        cur_msg_no_d = msg_no0;
      end
      if (malformed) begin
        mode_d = ModeSkip;
      end
    end

    if (start) begin
      seq_d = seq_q + 1'b1;
      if (msg_no_q != MsgNoMax) begin
        msg_no_d = msg_no_q + 1'b1;
      end
    end

    // Return to the start of a frame after every tlast
    if (beat_q && last_q) begin
      mode_d   = ModeRun;
      active_d = 1'b0;
      held_d   = 1'b0;
    end
    if (close) begin
      tag_d    = tag_q + 1'b1;
      msg_no_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= ModeHunt;
      active_q   <= 1'b0;
      remain_q   <= '0;
      held_q     <= 1'b0;
      held_len_q <= '0;
      seq_q      <= '0;
      tag_q      <= '0;
      msg_no_q   <= '0;
    end else begin
      mode_q     <= mode_d;
      active_q   <= active_d;
      remain_q   <= remain_d;
      held_q     <= held_d;
      held_len_q <= held_len_d;
      seq_q      <= seq_d;
      tag_q      <= tag_d;
      msg_no_q   <= msg_no_d;
    end
  end

  // The identity of the message in progress is read only while active_q is set, so it is not
  // reset.
  always_ff @(posedge clk_i) begin
    cur_type_q   <= cur_type_d;
    cur_seq_q    <= cur_seq_d;
    cur_msg_no_q <= cur_msg_no_d;
  end

  // Build the lane updates
  always_comb begin
    ing_d = '0;

    ing_d.lane[0].start = start0;
    ing_d.lane[0].done = done0;
    ing_d.lane[0].mtype = type0;
    ing_d.lane[0].seq = seq0;
    ing_d.lane[0].frame_tag = tag_q;
    ing_d.lane[0].msg_no = msg_no0;
    ing_d.lane[0].vec = vec0;
    for (int f = 0; f < NumFields; f++) begin
      ing_d.lane[0].absent[f] = done0 && !vec0.landed[f];
    end

    ing_d.lane[1].start = 1'b1;
    ing_d.lane[1].done = last_q;
    ing_d.lane[1].mtype = start_type;
    ing_d.lane[1].seq = seq_q;
    ing_d.lane[1].frame_tag = tag_q;
    ing_d.lane[1].msg_no = msg_no_q;
    ing_d.lane[1].vec = vec1;
    for (int f = 0; f < NumFields; f++) begin
      ing_d.lane[1].absent[f] = last_q && !vec1.landed[f];
    end

    ing_d.frame.bad = user_q;
    ing_d.frame.frame_tag = tag_q;
  end

  assign lane_valid_d = {start1, lane0};

  // Count the port events
  always_comb begin
    port_evt_d           = '0;
    port_evt_d.frame     = close;
    port_evt_d.bad_frame = close && user_q;
    port_evt_d.malformed = malformed;
    port_evt_d.message   = start;
    port_evt_d.truncated = truncated0 || (start1 && last_q);
  end

  // Mark the types being parsed
  always_comb begin
    type_busy_d = '0;
    if (active_d) begin
      type_busy_d[cur_type_d] = 1'b1;
    end
    if (lane0) begin
      type_busy_d[type0] = 1'b1;
    end
    if (start1) begin
      type_busy_d[start_type] = 1'b1;
    end
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q  <= '0;
      frame_valid_q <= 1'b0;
      port_evt_q    <= '0;
      type_busy_q   <= '0;
    end else begin
      lane_valid_q  <= lane_valid_d;
      frame_valid_q <= close;
      port_evt_q    <= port_evt_d;
      type_busy_q   <= type_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_q) begin
      ing_q <= ing_d;
    end
  end

  always_comb begin
    ing_o = ing_q;
    ing_o.lane[0].valid = lane_valid_q[0];
    ing_o.lane[1].valid = lane_valid_q[1];
    ing_o.frame.valid = frame_valid_q;
  end

  assign port_evt_o  = port_evt_q;
  assign type_busy_o = type_busy_q;

`ifndef SYNTHESIS
  // Checks
  // Take the disable condition from a net, so that lint does not count it as a synchronous use of
  // the reset.
  logic checks_off;
  assign checks_off = !rst_ni;

  a_one_start :
  assert property (@(posedge clk_i) disable iff (checks_off) !(start0 && start1));

  a_lane1_after_lane0 :
  assert property (@(posedge clk_i) disable iff (checks_off) start1 |-> lane0 && done0 && end0_len);

  a_hunt_quiet :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (mode_q != ModeRun) |-> !active_q && !held_q);

  a_active_or_held :
  assert property (@(posedge clk_i) disable iff (checks_off) !(active_q && held_q));

  a_remain_nonzero :
  assert property (@(posedge clk_i) disable iff (checks_off) active_q |-> remain_q != '0);

  a_held_len :
  assert property (@(posedge clk_i) disable iff (checks_off)
      held_q |-> held_len_q >= LenW'(MinLen));

  a_start_clean :
  assert property (@(posedge clk_i) disable iff (checks_off) start |-> keep_ok);

  for (genvar i = 0; i < 2; i++) begin : g_lane_check
    for (genvar f = 0; f < NumFields; f++) begin : g_field_check
      a_known_range :
      assert property (@(posedge clk_i) disable iff (checks_off)
          ing_o.lane[i].valid |-> ing_o.lane[i].vec.known[f] <= KnownW'(FieldBytes));

      a_landed_known :
      assert property (@(posedge clk_i) disable iff (checks_off)
          ing_o.lane[i].valid && ing_o.lane[i].vec.landed[f]
          |-> ing_o.lane[i].vec.known[f] == KnownW'(FieldBytes));

      a_absent_done :
      assert property (@(posedge clk_i) disable iff (checks_off)
          ing_o.lane[i].valid && ing_o.lane[i].absent[f] |-> ing_o.lane[i].done);
    end
  end

  a_out_lanes :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ing_o.lane[1].valid |-> ing_o.lane[0].valid && ing_o.lane[0].done && ing_o.lane[1].start);
`endif

endmodule
