// Gate-level reset from X

`timescale 1ps / 1ps

module ud_gates_reset;

  localparam integer ClockPeriod = 2560;
  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 64;

  reg         clk = 1'b0;
  reg         rst_n;

  // Hold the handshake inputs idle and leave the data inputs unknown
  reg         feed_tvalid = 1'b0;
  reg  [63:0] feed_tdata = 64'bx;
  reg  [ 7:0] feed_tkeep = 8'bx;
  reg         feed_tlast = 1'bx;
  reg         feed_tuser = 1'bx;
  reg         dec_tready = 1'b0;
  reg         apb_psel = 1'b0;
  reg         apb_penable = 1'b0;
  reg         apb_pwrite = 1'bx;
  reg  [15:0] apb_paddr = 16'bx;
  reg  [31:0] apb_pwdata = 32'bx;
  reg  [ 3:0] apb_pstrb = 4'bx;
  reg  [ 2:0] apb_pprot = 3'bx;
  reg         load_awvalid = 1'b0;
  reg  [19:0] load_awaddr = 20'bx;
  reg  [ 7:0] load_awlen = 8'bx;
  reg  [ 2:0] load_awsize = 3'bx;
  reg  [ 1:0] load_awburst = 2'bx;
  reg  [ 3:0] load_awid = 4'bx;
  reg         load_wvalid = 1'b0;
  reg  [63:0] load_wdata = 64'bx;
  reg  [ 7:0] load_wstrb = 8'bx;
  reg         load_wlast = 1'bx;
  reg         load_bready = 1'b0;

  wire        dec_tvalid;
  wire [63:0] dec_tdata;
  wire        dec_tlast;
  wire [ 5:0] dec_tuser;
  wire [ 2:0] dec_tdest;
  wire        apb_pready;
  wire [31:0] apb_prdata;
  wire        apb_pslverr;
  wire        load_awready;
  wire        load_wready;
  wire        load_bvalid;
  wire [ 1:0] load_bresp;
  wire [ 3:0] load_bid;
  wire        irq;

  always #(ClockPeriod / 2) clk = ~clk;

  ud_top dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .feed_tvalid (feed_tvalid),
      .feed_tdata  (feed_tdata),
      .feed_tkeep  (feed_tkeep),
      .feed_tlast  (feed_tlast),
      .feed_tuser  (feed_tuser),
      .dec_tvalid  (dec_tvalid),
      .dec_tready  (dec_tready),
      .dec_tdata   (dec_tdata),
      .dec_tlast   (dec_tlast),
      .dec_tuser   (dec_tuser),
      .dec_tdest   (dec_tdest),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_pready  (apb_pready),
      .apb_prdata  (apb_prdata),
      .apb_pslverr (apb_pslverr),
      .load_awvalid(load_awvalid),
      .load_awready(load_awready),
      .load_awaddr (load_awaddr),
      .load_awlen  (load_awlen),
      .load_awsize (load_awsize),
      .load_awburst(load_awburst),
      .load_awid   (load_awid),
      .load_wvalid (load_wvalid),
      .load_wready (load_wready),
      .load_wdata  (load_wdata),
      .load_wstrb  (load_wstrb),
      .load_wlast  (load_wlast),
      .load_bvalid (load_bvalid),
      .load_bready (load_bready),
      .load_bresp  (load_bresp),
      .load_bid    (load_bid),
      .irq         (irq)
  );

  wire [9:0] control = {
    dec_tvalid,
    apb_pready,
    apb_pslverr,
    load_awready,
    load_wready,
    load_bvalid,
    load_bresp,
    irq,
    dec_tlast
  };

  integer cycle;
  integer unknown_cycles;

  // Check every control output at each edge once the reset has reached the flops
  task check_outputs(input [8*16-1:0] phase);
    begin
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        $display(
            "gates-reset: cycle %0d (%0s) unknown control outputs: dec_tvalid %b apb_pready %b apb_pslverr %b load_awready %b load_wready %b load_bvalid %b load_bresp %b irq %b",
            cycle, phase, dec_tvalid, apb_pready, apb_pslverr, load_awready, load_wready,
            load_bvalid, load_bresp, irq);
      end
    end
  endtask

  // Assert the reset from time zero, release it between edges, then run idle
  initial begin
    unknown_cycles = 0;
    rst_n = 1'b0;
    $display("gates-reset: reset asserted at time zero, every flop and RAM word unknown");
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #(ClockPeriod / 4);
      if (cycle > 0) check_outputs("in reset");
    end
    @(negedge clk) rst_n = 1'b1;
    $display("gates-reset: reset released after %0d cycles", ResetCycles);
    for (cycle = ResetCycles; cycle < ResetCycles + RunCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #(ClockPeriod / 4);
      check_outputs("idle");
    end
    if (unknown_cycles == 0) begin
      $display("gates-reset: every control output known for %0d cycles after reset", RunCycles);
      $display("gates-reset: PASSED");
    end else begin
      $display("gates-reset: FAILED, %0d cycles with an unknown control output", unknown_cycles);
    end
    $finish;
  end

endmodule
