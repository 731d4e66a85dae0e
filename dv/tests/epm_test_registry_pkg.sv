// ============================================================================
// epm_test_registry_pkg.sv  Test selection by name
// ============================================================================

package epm_test_registry_pkg;

  import epm_env_pkg::*;
  import epm_test_base_pkg::*;

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test test;
    test = epm_tests_pkg::make_test(name, env);
    if (test == null) test = epm_tests_errlog_pkg::make_test(name, env);
    if (test == null) test = epm_tests_perf_pkg::make_test(name, env);
    if (test == null) test = epm_tests_feature_pkg::make_test(name, env);
    if (test == null) test = epm_tests_corner_pkg::make_test(name, env);
    if (test == null) test = epm_tests_port_pkg::make_test(name, env);
    if (test == null) test = epm_tests_qos_pkg::make_test(name, env);
    if (test == null) test = epm_tests_maint_pkg::make_test(name, env);
    if (test == null) test = epm_tests_sched_pkg::make_test(name, env);
    if (test == null) test = epm_tests_stress_pkg::make_test(name, env);
    if (test == null) test = epm_tests_edge_pkg::make_test(name, env);
    if (test == null) test = epm_tests_check_pkg::make_test(name, env);
    return test;
  endfunction

endpackage
