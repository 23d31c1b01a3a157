task automatic run_uvp_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
