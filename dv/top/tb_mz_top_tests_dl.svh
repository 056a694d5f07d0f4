// Top-level tests of encode jobs

task automatic run_test_dl(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
