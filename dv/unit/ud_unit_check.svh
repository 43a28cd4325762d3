  // Unit testbench case bookkeeping

  int    tests_passed = 0;
  int    tests_failed = 0;
  int    test_errors = 0;
  string test_name;
  int    test_seed;
  string test_label;

  // Start a case, with its seed where it draws random stimulus
  task automatic begin_test(input string name, input int seed = -1);
    test_name   = name;
    test_seed   = seed;
    test_errors = 0;
    test_label  = (seed < 0) ? name : $sformatf("%s seed %0d", name, seed);
    $display("[%0t] %s: running", $time, test_label);
  endtask

  // Print a failure without the time, so that the test runner finds the case name
  task automatic end_test();
    if (test_errors == 0) begin
      tests_passed++;
      $display("[%0t] %s: pass", $time, test_label);
    end else begin
      tests_failed++;
      if (test_seed < 0) begin
        $display("test %s: FAIL with %0d errors", test_name, test_errors);
      end else begin
        $display("test %s: FAIL with %0d errors on seed %0d", test_name, test_errors, test_seed);
      end
    end
  endtask

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      test_errors++;
      if (test_errors <= 12) begin
        $display("[%0t]   error in %s: %s", $time, test_name, message);
      end
    end
  endfunction

  // Print the closing line that the test runner counts
  task automatic finish_tests();
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish(0);
  endtask

  // Count a run that outlives its cycle budget as one more failure
  task automatic watchdog(input string bench, input int cycles);
    repeat (cycles) @(posedge clk);
    $display("[%0t] %s: watchdog expired", $time, bench);
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish(0);
  endtask
