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

  // A run stops at this many failures, so that a broken unit does not print
  // a line a cycle. Zero lets every failure through.
  int unsigned failure_limit = 0;

  // Cycle and phase named in each failure, where the testbench keeps them
  longint unsigned check_cycle = 0;
  string           check_phase = "";

  // Counts a failed check and goes on, so that one run lists every mismatch
  function automatic void fail(input string text);
    failures++;
    if (check_phase != "") $display("FAIL cycle %0d (%s): %s", check_cycle, check_phase, text);
    else $display("FAIL %s", text);
    if (failure_limit != 0 && failures >= failure_limit) finish_test();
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
  // Watchdogs and end of test
  // ==========================================================================

  task automatic watchdog(input string name, input longint limit);
    // verilator lint_off ZERODLY
    #(limit);
    // verilator lint_on ZERODLY
    $fatal(1, "%s: watchdog expired", name);
  endtask

  // Cycle watchdog of a unit that must make progress while work waits
  class epm_stall_watchdog;
    local string           name;
    local longint unsigned limit;
    local longint unsigned last;

    function new(input string unit_name, input longint unsigned cycle_limit);
      name  = unit_name;
      limit = cycle_limit;
      last  = 0;
    endfunction

    function void progress(input longint unsigned cycle);
      last = cycle;
    endfunction

    // Fails and ends the run after limit cycles without progress
    function void check(input longint unsigned cycle, input bit waiting);
      if (!waiting || cycle - last <= limit) return;
      fail($sformatf("%s: no progress for %0d cycles (watchdog)", name, cycle - last));
      finish_test();
    endfunction
  endclass

  function automatic void finish_test();
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("TEST PASSED");
    $finish;
  endfunction

endpackage
