// Test log

class ud_tb_log;
  virtual ud_tb_if vif;
  int errors;
  int checks;
  int max_print = 40;

  function new(virtual ud_tb_if vif);
    this.vif = vif;
  endfunction

  function void info(string text);
    $display("[%0d] %s", vif.cycle, text);
  endfunction

  function void error(string text);
    errors++;
    checks++;
    if (errors <= max_print) $display("[%0d] ERROR: %s", vif.cycle, text);
    else if (errors == max_print + 1)
      $display("[%0d] ERROR: further errors not printed", vif.cycle);
  endfunction

  function void check(bit ok, string text);
    if (ok) checks++;
    else error(text);
  endfunction

  function void check_equal(longint unsigned observed, longint unsigned expected, string what);
    if (observed == expected) checks++;
    else
      error($sformatf(
            "%s: observed %0d (0x%0h), expected %0d (0x%0h)",
            what,
            observed,
            observed,
            expected,
            expected
            ));
  endfunction
endclass
