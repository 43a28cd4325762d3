// Feed source

class ud_tb_frame;
  int id;
  bytes_t payload;
  bit bad;
  bit [FeedKeepW-1:0] keep_override[int];
  int gap_before[int];
  longint unsigned beat_cycle[$];
  bit sent;

  function int beats();
    return (payload.size() + FeedBytes - 1) / FeedBytes;
  endfunction
endclass

class ud_tb_feed;
  virtual ud_tb_if vif;
  ud_rng rng;

  ud_tb_frame pending[$];
  ud_tb_frame frames[int];

  // Pacing
  int gap_pct = 0;
  int max_gap = 4;
  int wire_carry = 0;
  int frame_overhead = FrameOverhead;

  bit busy;
  longint unsigned beats_sent;

  function new(virtual ud_tb_if vif, ud_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void push(ud_tb_frame frame);
    frames[frame.id] = frame;
    pending.push_back(frame);
  endfunction

  // Drop queued frames, but not the one on the wire
  function void flush();
    pending.delete();
  endfunction

  function bit idle();
    return pending.size() == 0 && !busy;
  endfunction

  // Return once the last beat has been taken
  task wait_idle();
    while (!idle()) @(posedge vif.clk);
    @(posedge vif.clk);
  endtask

  // Drive one idle cycle with junk on the data lines
  task idle_cycle();
    @(posedge vif.clk);
    vif.feed_tvalid <= 1'b0;
    vif.feed_tdata  <= {rng.next(), rng.next()};
    vif.feed_tkeep  <= FeedKeepW'(rng.next());
    vif.feed_tlast  <= 1'(rng.next());
    vif.feed_tuser  <= 1'(rng.next());
  endtask

  task drive_frame(ud_tb_frame frame);
    int nbeats = frame.beats();
    for (int beat = 0; beat < nbeats; beat++) begin
      logic [FeedW-1:0] data;
      logic [FeedKeepW-1:0] keep;
      bit last = (beat == nbeats - 1);

      // Insert random gaps inside the frame
      if (gap_pct > 0) begin
        while (rng.chance(
            gap_pct
        )) begin
          int unsigned gap = rng.range(1, max_gap);
          repeat (gap) idle_cycle();
        end
      end

      // Pack the bytes of this beat, junk past the end
      data = {rng.next(), rng.next()};
      keep = '0;
      for (int lane = 0; lane < FeedBytes; lane++) begin
        int index = beat * FeedBytes + lane;
        if (index < frame.payload.size()) begin
          data[8*lane+:8] = frame.payload[index];
          keep[lane] = 1'b1;
        end
      end

      if (frame.keep_override.exists(beat)) keep = frame.keep_override[beat];

      // Hold a planned gap before this beat
      if (frame.gap_before.exists(beat)) repeat (frame.gap_before[beat]) idle_cycle();

      @(posedge vif.clk);
      vif.feed_tvalid <= 1'b1;
      vif.feed_tdata  <= data;
      vif.feed_tkeep  <= keep;
      vif.feed_tlast  <= last;
      // Drive junk on tuser before the last beat, because only tlast samples it
      vif.feed_tuser  <= last ? frame.bad : 1'(rng.next());
      frame.beat_cycle.push_back(vif.cycle + 1);
      beats_sent++;
    end
    frame.sent = 1'b1;
  endtask

  // Idle beats that 25GbE framing puts between two payloads
  function int spacing_beats(ud_tb_frame frame);
    int wire_bytes;
    int wire_beats;
    wire_bytes = frame.payload.size() + frame_overhead + wire_carry;
    wire_beats = wire_bytes / FeedBytes;
    wire_carry = wire_bytes % FeedBytes;
    return (wire_beats > frame.beats()) ? wire_beats - frame.beats() : 0;
  endfunction

  task run();
    forever begin
      if (pending.size() != 0) begin
        ud_tb_frame frame = pending.pop_front();
        int spacing;
        busy = 1'b1;
        drive_frame(frame);
        spacing = spacing_beats(frame);
        repeat (spacing) idle_cycle();
        busy = 1'b0;
      end else begin
        idle_cycle();
      end
    end
  endtask
endclass
