// Corner cases of the requirements, included in the top-level testbench

task automatic run_corner_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    default: found = 1'b0;
  endcase
endtask
