// Further tests of hnt_dll_tb, dispatched by name from the test runner.

// EXTRA TEST DISPATCH
task automatic run_extra_test(input string name, output bit handled);
  handled = 1'b0;
endtask
