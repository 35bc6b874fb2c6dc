// Error, recovery and register tests, included in sph_tb_tests.svh

// Runs the named test, or reports a name it does not know
task automatic run_error_test(string name, output bit known);
  known = 1'b0;
endtask
