// shift path tests of the chain testbench

task automatic run_shift_test(string name, output bit found);
  found = 1'b0;
endtask
