  // dispatch of the register, statistics and error-path tests
  task automatic run_regs(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
