// Top-level tests: partitioning and counters

  // Run a test of this group, or return 0 when the name is not one of them
  task automatic run_test_part(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
