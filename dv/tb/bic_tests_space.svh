  // dispatch of the allocator and space tests
  task automatic run_space(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
