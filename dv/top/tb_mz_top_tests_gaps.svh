// Top-level tests of corner cases shown at the ports

task automatic run_test_gaps(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
