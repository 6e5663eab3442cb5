// ---------------------------------------------------------------------------
// tb_unit_pkg.sv  Cycle and mismatch counts of the unit testbenches
// ---------------------------------------------------------------------------

package tb_unit_pkg;

  localparam int MAX_ERRORS = 10;

  int cycle = 0;
  int errors = 0;
  int watchdog_limit = 0;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("MISMATCH at cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  endtask

  function automatic string build_folder();
    string build;
    if (!$value$plusargs("build=%s", build)) begin
      $display("TEST FAILED: no +build=DIR given");
      $fatal(1, "no build folder");
    end
    return build;
  endfunction

endpackage
