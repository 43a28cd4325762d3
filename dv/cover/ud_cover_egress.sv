// Output-queue cover points

module ud_cover_egress
  import ud_pkg::*;
#(
    parameter int unsigned StoreDepth = OutDepth - 1,
    parameter int unsigned StoreW = $clog2(StoreDepth),
    parameter int unsigned EntryW = 1 + $bits(
        ud_drop_cause_e
    ) + CountW + 3 + FrameTagW + MsgNoW + $bits(
        ud_rec_t
    )
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input ud_frame_t                                              frame_i,
    input logic                                                   dec_valid,
    input logic      [ FrameTagW-1:0]                             dec_tag,
    input logic      [NumTenants-1:0]                             head_valid_q,
    input logic      [NumTenants-1:0][    EntryW-1:0]             head_q,
    input logic      [NumTenants-1:0][StoreDepth-1:0][EntryW-1:0] store_q,
    input logic      [NumTenants-1:0][    StoreW-1:0]             rd_ptr_q,
    input logic      [NumTenants-1:0][      StoreW:0]             count_q
);

  // Queue entry, laid out as in the output queues
  typedef struct packed {
    logic                 token;
    ud_drop_cause_e       cause;
    logic [CountW-1:0]    gap;
    logic                 void_msg;
    logic                 fault;
    logic                 urgent;
    logic [FrameTagW-1:0] frame_tag;
    logic [MsgNoW-1:0]    msg_no;
    ud_rec_t              rec;
  } entry_t;

  logic checks_off;
  logic closing_bad;
  logic head_hit;
  logic store_hit;

  assign checks_off  = !rst_ni;
  assign closing_bad = frame_i.valid && frame_i.bad;

  // Find queued records of the closing frame
  // Only the frame tag of an entry is read
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    head_hit  = 1'b0;
    store_hit = 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      entry_t head;
      head = head_q[t];
      if (head_valid_q[t] && (head.frame_tag == frame_i.frame_tag)) begin
        head_hit = 1'b1;
      end
      for (int i = 0; i < StoreDepth; i++) begin
        int age;
        entry_t stored;
        stored = store_q[t][i];
        age = (i >= int'(rd_ptr_q[t])) ? i - int'(rd_ptr_q[t]) : i + StoreDepth - int'(rd_ptr_q[t]);
        if ((age < int'(count_q[t])) && (stored.frame_tag == frame_i.frame_tag)) begin
          store_hit = 1'b1;
        end
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // Records of a bad frame at the output
  cp_bad_frame_arrival :
  cover property (@(posedge clk_i) disable iff (checks_off)
      closing_bad && dec_valid && (dec_tag == frame_i.frame_tag));

  cp_bad_frame_head :
  cover property (@(posedge clk_i) disable iff (checks_off) closing_bad && head_hit);

  cp_bad_frame_stored :
  cover property (@(posedge clk_i) disable iff (checks_off) closing_bad && store_hit);

endmodule

bind ud_egress ud_cover_egress u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .frame_i     (frame_i),
    .dec_valid   (dec_i.valid),
    .dec_tag     (dec_i.tag.frame_tag),
    .head_valid_q(head_valid_q),
    .head_q      (head_q),
    .store_q     (store_q),
    .rd_ptr_q    (rd_ptr_q),
    .count_q     (count_q)
);
