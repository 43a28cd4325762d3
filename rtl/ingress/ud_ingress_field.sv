// Ingress field extractor

module ud_ingress_field
  import ud_pkg::*;
#(
    parameter int unsigned FieldBytes = KeyW / 8,
    parameter int unsigned ByteSelW   = $clog2(FeedKeepW)
) (
    input  logic                                valid_i,
    input  logic                                big_endian_i,
    input  logic                                is_signed_i,
    input  logic [           1:0]               width_m1_i,
    input  logic [FieldBytes-1:0]               inside_i,
    input  logic [FieldBytes-1:0]               in_beat_i,
    input  logic [FieldBytes-1:0][ByteSelW-1:0] lane_i,
    input  logic                                held_i,
    input  logic [FieldBytes-1:0][         7:0] bytes_i,
    input  logic [           2:0]               arrived_i,
    input  logic                                take_i,
    input  logic [ FeedKeepW-1:0]               keep_i,
    input  logic [ FeedKeepW-1:0][         7:0] beat_i,
    input  logic [           7:0]               held_byte_i,
    output logic [FieldBytes-1:0][         7:0] bytes_o,
    output logic [           2:0]               arrived_o,
    output logic [      KeyW-1:0]               key_o,
    output logic [    KnownW-1:0]               known_o,
    output logic                                landed_o
);

  logic [FieldBytes-1:0] here;
  logic fits;
  logic [2:0] width;
  logic [1:0] pad;
  logic sign;
  logic [7:0] extension;

  // Pick up the bytes in this beat
  for (genvar k = 0; k < FieldBytes; k++) begin : g_byte
    logic from_held;

    // Byte 0 of a message whose type byte opens the beat was held over from the previous beat.
    if (k == 0) begin : g_held
      assign from_held = held_i;
    end else begin : g_not_held
      assign from_held = 1'b0;
    end

    assign here[k] = take_i && inside_i[k] && (3'(k) < width)
        && (in_beat_i[k] && keep_i[lane_i[k]] || from_held);
    assign bytes_o[k] = !here[k] ? bytes_i[k] : from_held ? held_byte_i : beat_i[lane_i[k]];
  end

  // Count arrived bytes
  always_comb begin
    arrived_o = arrived_i;
    for (int k = 0; k < FieldBytes; k++) begin
      if (here[k]) begin
        arrived_o = 3'(k + 1);
      end
    end
  end

  // Build the key
  // A big-endian field that runs past the message length never lands, so it shows no prefix either.
  assign width = {1'b0, width_m1_i} + 3'd1;
  assign fits = inside_i[width_m1_i];
  assign pad = ~width_m1_i;
  assign landed_o = valid_i && (arrived_o == width);
  assign sign = big_endian_i ? bytes_o[0][7] : bytes_o[width_m1_i][7];
  assign extension = {8{is_signed_i && sign}};

  always_comb begin
    key_o   = '0;
    known_o = '0;
    if (valid_i && big_endian_i && fits && (arrived_o != '0)) begin
      known_o = KnownW'(pad) + arrived_o;
      for (int t = 0; t < FieldBytes; t++) begin
        if (t < int'(pad)) begin
          key_o[KeyW-1-8*t-:8] = extension;
        end else if (t - int'(pad) < int'(arrived_o)) begin
          key_o[KeyW-1-8*t-:8] = bytes_o[t-int'(pad)];
        end
      end
      key_o[KeyW-1] = key_o[KeyW-1] ^ is_signed_i;
    end else if (valid_i && !big_endian_i && landed_o) begin
      known_o = KnownW'(FieldBytes);
      for (int t = 0; t < FieldBytes; t++) begin
        if (t < int'(pad)) begin
          key_o[KeyW-1-8*t-:8] = extension;
        end else begin
          key_o[KeyW-1-8*t-:8] = bytes_o[FieldBytes-1-t];
        end
      end
      key_o[KeyW-1] = key_o[KeyW-1] ^ is_signed_i;
    end
  end

`ifndef SYNTHESIS
  // Checks
  logic consistent;
  assign consistent = valid_i && (arrived_i <= width) && (arrived_i != width || fits);

  a_arrived_width :
  assert final (!consistent || arrived_o <= width);
  a_landed_known :
  assert final (!consistent || !landed_o || known_o == KnownW'(FieldBytes));
`endif

endmodule
