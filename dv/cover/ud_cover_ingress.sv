// Ingress cover points

module ud_cover_ingress
  import ud_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               run,
    input logic                               keep_ok,
    input logic                               last_q,
    input logic                               lane0,
    input logic                               start1,
    input logic                               truncated0,
    input logic                               held_start,
    input logic                               held_take,
    input logic                               held_reserved_bad,
    input logic                               hdr_here,
    input logic                               hdr_len_bad,
    input logic                               hdr_type_here,
    input logic                               hdr_bad,
    input logic          [NumFields-1:0]      valid0,
    input logic          [NumFields-1:0]      big_endian0,
    input logic          [NumFields-1:0]      signed0,
    input logic          [NumFields-1:0][1:0] width_m1_0,
    input logic          [NumFields-1:0][2:0] arrived0,
    input logic          [NumFields-1:0][2:0] arrived0_d,
    input logic          [NumFields-1:0]      landed0,
    input logic          [NumFields-1:0]      landed1,
    input ud_field_row_t                      start_fields
);

  logic checks_off;
  logic [3:0][1:0][1:0] landing;
  logic straddle;
  logic cut_field;

  assign checks_off = !rst_ni;

  // Sort the fields landing in this beat
  always_comb begin
    landing   = '0;
    straddle  = 1'b0;
    cut_field = 1'b0;
    for (int f = 0; f < NumFields; f++) begin
      logic [2:0] width;
      width = {1'b0, width_m1_0[f]} + 3'd1;
      if (lane0 && valid0[f] && landed0[f] && (arrived0[f] != width)) begin
        landing[width_m1_0[f]][signed0[f]][big_endian0[f]] = 1'b1;
        if (big_endian0[f] && (arrived0[f] != '0)) begin
          straddle = 1'b1;
        end
      end
      if (start1 && start_fields[f].valid && landed1[f]) begin
        landing[start_fields[f].width_m1][start_fields[f].is_signed][start_fields[f].big_endian] =
            1'b1;
      end
      if (truncated0 && last_q && keep_ok && valid0[f] && (arrived0_d[f] != '0)
          && (arrived0_d[f] < width)) begin
        cut_field = 1'b1;
      end
    end
  end

  // Field widths, signedness and byte order
  cp_field_width_1_unsigned_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[0][0][0]);
  cp_field_width_1_unsigned_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[0][0][1]);
  cp_field_width_1_signed_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[0][1][0]);
  cp_field_width_1_signed_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[0][1][1]);
  cp_field_width_2_unsigned_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[1][0][0]);
  cp_field_width_2_unsigned_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[1][0][1]);
  cp_field_width_2_signed_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[1][1][0]);
  cp_field_width_2_signed_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[1][1][1]);
  cp_field_width_3_unsigned_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[2][0][0]);
  cp_field_width_3_unsigned_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[2][0][1]);
  cp_field_width_3_signed_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[2][1][0]);
  cp_field_width_3_signed_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[2][1][1]);
  cp_field_width_4_unsigned_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[3][0][0]);
  cp_field_width_4_unsigned_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[3][0][1]);
  cp_field_width_4_signed_little :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[3][1][0]);
  cp_field_width_4_signed_big :
  cover property (@(posedge clk_i) disable iff (checks_off) landing[3][1][1]);

  // Fields and headers across beats
  cp_field_straddle :
  cover property (@(posedge clk_i) disable iff (checks_off) straddle);

  cp_two_messages_beat :
  cover property (@(posedge clk_i) disable iff (checks_off) start1);

  cp_header_split :
  cover property (@(posedge clk_i) disable iff (checks_off) held_start);

  // Cuts and feed errors
  cp_truncated_field :
  cover property (@(posedge clk_i) disable iff (checks_off) cut_field);

  cp_truncated_header :
  cover property (@(posedge clk_i) disable iff (checks_off)
      hdr_here && !hdr_len_bad && !hdr_type_here && last_q);

  cp_malformed_header :
  cover property (@(posedge clk_i) disable iff (checks_off)
      run && ((hdr_bad && (hdr_len_bad || hdr_type_here)) || (held_take && held_reserved_bad)));

  cp_malformed_keep :
  cover property (@(posedge clk_i) disable iff (checks_off) run && !keep_ok);

endmodule

bind ud_ingress ud_cover_ingress u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .run              (run),
    .keep_ok          (keep_ok),
    .last_q           (last_q),
    .lane0            (lane0),
    .start1           (start1),
    .truncated0       (truncated0),
    .held_start       (held_start),
    .held_take        (held_take),
    .held_reserved_bad(held_reserved_bad),
    .hdr_here         (hdr_here),
    .hdr_len_bad      (hdr_len_bad),
    .hdr_type_here    (hdr_type_here),
    .hdr_bad          (hdr_bad),
    .valid0           (valid0),
    .big_endian0      (big_endian0),
    .signed0          (signed0),
    .width_m1_0       (width_m1_0),
    .arrived0         (arrived0),
    .arrived0_d       (arrived0_d),
    .landed0          (vec0.landed),
    .landed1          (vec1.landed),
    .start_fields     (start_fields)
);
