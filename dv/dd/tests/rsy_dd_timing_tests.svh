task automatic run_timing_tests(input string name, output bit handled);
  handled = 1;
  case (name)
    default: handled = 0;
  endcase
endtask
