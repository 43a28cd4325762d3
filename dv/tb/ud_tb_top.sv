// Uppsala-DTE top-level testbench

`timescale 1ps / 1ps

module ud_tb_top;
  import ud_tb_pkg::*;

  logic clk = 1'b0;
  always #(ClockPeriodPs / 2) clk = ~clk;

  ud_tb_if bus (.clk(clk));

  // Count cycles from time zero, never reset
  longint unsigned cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;
  assign bus.cycle = cycle_count;

  ud_top dut (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .feed_tvalid (bus.feed_tvalid),
      .feed_tdata  (bus.feed_tdata),
      .feed_tkeep  (bus.feed_tkeep),
      .feed_tlast  (bus.feed_tlast),
      .feed_tuser  (bus.feed_tuser),
      .dec_tvalid  (bus.dec_tvalid),
      .dec_tready  (bus.dec_tready),
      .dec_tdata   (bus.dec_tdata),
      .dec_tlast   (bus.dec_tlast),
      .dec_tuser   (bus.dec_tuser),
      .dec_tdest   (bus.dec_tdest),
      .apb_psel    (bus.apb_psel),
      .apb_penable (bus.apb_penable),
      .apb_pwrite  (bus.apb_pwrite),
      .apb_paddr   (bus.apb_paddr),
      .apb_pwdata  (bus.apb_pwdata),
      .apb_pstrb   (bus.apb_pstrb),
      .apb_pprot   (bus.apb_pprot),
      .apb_pready  (bus.apb_pready),
      .apb_prdata  (bus.apb_prdata),
      .apb_pslverr (bus.apb_pslverr),
      .load_awvalid(bus.load_awvalid),
      .load_awready(bus.load_awready),
      .load_awaddr (bus.load_awaddr),
      .load_awlen  (bus.load_awlen),
      .load_awsize (bus.load_awsize),
      .load_awburst(bus.load_awburst),
      .load_awid   (bus.load_awid),
      .load_wvalid (bus.load_wvalid),
      .load_wready (bus.load_wready),
      .load_wdata  (bus.load_wdata),
      .load_wstrb  (bus.load_wstrb),
      .load_wlast  (bus.load_wlast),
      .load_bvalid (bus.load_bvalid),
      .load_bready (bus.load_bready),
      .load_bresp  (bus.load_bresp),
      .load_bid    (bus.load_bid),
      .irq         (bus.irq)
  );

  // Outputs held at their reset values during reset
  property p_reset_outputs;
    @(posedge clk) !bus.rst_n |-> !bus.dec_tvalid && !bus.apb_pready && !bus.apb_pslverr &&
        !bus.load_awready && !bus.load_wready && !bus.load_bvalid && !bus.irq;
  endproperty
  a_reset_outputs :
  assert property (p_reset_outputs)
  else $error("output active during reset");

  // Records are single beats and hold while stalled
  a_dec_tlast :
  assert property (@(posedge clk) disable iff (!bus.rst_n) bus.dec_tvalid |-> bus.dec_tlast)
  else $error("dec_tlast low on a record");

  a_dec_hold :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.dec_tvalid && !bus.dec_tready |=> bus.dec_tvalid && $stable(
      bus.dec_tdata
  ) && $stable(
      bus.dec_tuser
  ) && $stable(
      bus.dec_tdest
  ))
  else $error("record changed while stalled");

  // AXI write response held until taken
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.load_bvalid && !bus.load_bready |=> bus.load_bvalid && $stable(
      bus.load_bresp
  ) && $stable(
      bus.load_bid
  ))
  else $error("write response changed while stalled");

  // Known outputs out of reset
  a_known :
  assert property (@(posedge clk) bus.rst_n |-> !$isunknown(
      {bus.dec_tvalid, bus.apb_pready, bus.load_awready, bus.load_wready, bus.load_bvalid, bus.irq}
  ))
  else $error("control output unknown out of reset");

  // Run the test named by +TEST under a cycle watchdog
  initial begin
    string name;
    longint unsigned seed;
    ud_tb_tests tests;
    bit passed;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(32'(seed));
    $display("test %s seed %0d", name, seed);

    tests = new(bus, seed);

    // Check the outputs at every edge in reset
    fork
      tests.env.watch_reset();
    join_none

    // Start with a reset edge, because the power-up level of rst_n is random
    tests.env.drive_idle();
    bus.rst_n = 1'b1;
    #1 bus.rst_n = 1'b0;

    fork
      tests.run(name);
      begin
        while (bus.cycle < tests.watchdog_limit) @(posedge clk);
        tests.env.log.error(
            $sformatf("watchdog: test %s still running after %0d cycles", name, tests.watchdog_limit
            ));
      end
    join_any

    passed = tests.env.finish(name);
    if (passed) begin
      $display("TEST %s PASSED", name);
      $finish;
    end else begin
      $display("TEST %s FAILED", name);
      $fatal(1, "test failed");
    end
  end
endmodule
