// Verdict and watchdog of a unit testbench

task automatic end_test(int error_count);
  if (error_count == 0) $display("TEST PASSED");
  else $display("TEST FAILED with %0d errors", error_count);
  $finish;
endtask

task automatic watchdog(int cycles);
  repeat (cycles) @(negedge clk);
  $fatal(1, "watchdog timeout");
endtask
