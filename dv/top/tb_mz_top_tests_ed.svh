// Top-level tests of early decision

task automatic run_test_ed(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
