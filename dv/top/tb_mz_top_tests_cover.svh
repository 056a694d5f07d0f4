task automatic run_test_cover(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
