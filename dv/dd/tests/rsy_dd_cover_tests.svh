task automatic run_cover_tests(input string name, output bit handled);
  handled = 1;
  case (name)
    default: handled = 0;
  endcase
endtask
