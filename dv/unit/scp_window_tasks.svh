  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, message);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // inputs change at the falling edge and outputs are sampled just before the rising one
  task automatic cycle();
    @(negedge clk);
    drive();
    #4;
    sample ();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) cycle();
  endtask
