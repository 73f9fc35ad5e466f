// memory side tests of the chain testbench

task automatic run_mem_test(string name, output bit found);
  found = 1'b0;
endtask
