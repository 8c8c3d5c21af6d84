task automatic run_robust_test(input string name, output bit known);
  known = 1'b0;
endtask
