// Signal and sample-path scenarios

  // Run a scenario of this group when it names one
  task signal_cases(output bit handled);
    handled = 1'b1;
    case (env.scenario)
      default: handled = 1'b0;
    endcase
  endtask
