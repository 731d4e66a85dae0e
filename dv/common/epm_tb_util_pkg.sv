// ============================================================================
// epm_tb_util_pkg.sv  Random source, watchdog and checks of unit tests
// ============================================================================

package epm_tb_util_pkg;

  // ==========================================================================
  // Random source
  // ==========================================================================

  // Xorshift on a fixed seed, so that a failing run repeats exactly without
  // depending on the simulator's own generator.
  // verilator lint_off DECLFILENAME
  class epm_rng;
    local int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'd1 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function longint unsigned next64();
      return {next(), next()};
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function int range(int low, int high);
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned failures = 0;

  // Counts a failed check and goes on, so that one run lists every mismatch
  function automatic void fail(input string text);
    failures++;
    $display("FAIL %s", text);
  endfunction

  function automatic void check(input bit condition, input string text);
    if (!condition) fail(text);
  endfunction

  function automatic void check_eq(input string what, input logic [127:0] seen,
                                   input logic [127:0] expected);
    if (seen !== expected) fail($sformatf("%s: %h, expected %h", what, seen, expected));
  endfunction

  // A random test that never reached a case proves nothing about it
  function automatic void check_stimulus(input string what, input longint seen,
                                         input longint floor);
    if (seen < floor) fail($sformatf("stimulus too weak: %s %0d, needs %0d", what, seen, floor));
  endfunction

  // ==========================================================================
  // Watchdog and end of test
  // ==========================================================================

  task automatic watchdog(input string name, input longint limit);
    // verilator lint_off ZERODLY
    #(limit);
    // verilator lint_on ZERODLY
    $fatal(1, "%s: watchdog expired", name);
  endtask

  task automatic finish_test();
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("TEST PASSED");
    $finish;
  endtask

endpackage
