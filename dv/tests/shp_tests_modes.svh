task automatic run_modes_test(input string name, output bit known);
  known = 1'b0;
endtask
