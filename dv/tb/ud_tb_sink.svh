// Gateway sink

// Decode a record; the fields are copied out first to keep their widths
function automatic string record_image(bit [DecDestW-1:0] tdest, bit [DecW-1:0] tdata,
                                       bit [DecUserW-1:0] tuser);
  bit [23:0] seq = tdata[63:40];
  bit signed [23:0] sum = tdata[39:16];
  bit [15:0] margin = tdata[15:0];
  return $sformatf(
      "tenant %0d seq %0d sum %0d margin %0d class %0d cancel %0d fire %0d sat %0d",
      tdest,
      seq,
      sum,
      margin,
      tuser[2:0],
      tuser[3],
      tuser[4],
      tuser[5]
  );
endfunction

class ud_tb_rec;
  bit [DecW-1:0] tdata;
  bit [DecUserW-1:0] tuser;
  bit [DecDestW-1:0] tdest;
  bit tlast;
  longint unsigned first_cycle;
  longint latency = -1;

  // Matched expectation, filled in by the scoreboard
  int frame_id = -1;
  ud_exp_rec expected;

  function string image();
    return record_image(tdest, tdata, tuser);
  endfunction
endclass

class ud_tb_sink;
  virtual ud_tb_if vif;
  ud_rng rng;
  ud_tb_log log;
  ud_tb_rec received[$];

  int ready_pct = 100;
  bit holding;
  ud_tb_rec held;
  longint unsigned records;

  function new(virtual ud_tb_if vif, ud_rng rng, ud_tb_log log);
    this.vif = vif;
    this.rng = rng;
    this.log = log;
  endfunction

  function void capture(ud_tb_rec rec);
    rec.tdata = vif.dec_tdata;
    rec.tuser = vif.dec_tuser;
    rec.tdest = vif.dec_tdest;
    rec.tlast = vif.dec_tlast;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        holding = 1'b0;
      end else if (vif.dec_tvalid === 1'b1) begin
        // Open a record on its first presentation
        if (!holding) begin
          held = new();
          capture(held);
          held.first_cycle = vif.cycle;
          holding = 1'b1;
        end else if (vif.dec_tdata !== held.tdata || vif.dec_tuser !== held.tuser ||
                     vif.dec_tdest !== held.tdest || vif.dec_tlast !== held.tlast) begin
          log.error($sformatf("sink: record changed while stalled, was %s", held.image()));
          capture(held);
        end

        // Complete the handshake
        if (vif.dec_tready === 1'b1) begin
          received.push_back(held);
          records++;
          holding = 1'b0;
        end
      end else begin
        if (vif.dec_tvalid !== 1'b0) log.error("sink: dec_tvalid is unknown");
        if (holding) begin
          log.error($sformatf("sink: dec_tvalid dropped before the handshake of %s", held.image()));
          holding = 1'b0;
        end
      end

      // Drive ready for the next cycle
      vif.dec_tready <= (ready_pct >= 100) || rng.chance(ready_pct);
    end
  endtask
endclass
