// Error count and end of test for the primitive testbenches

int errors = 0;

task automatic fail(string what);
  $display("%%Error: %s at %0t", what, $time);
  errors++;
endtask

task automatic finish_test();
  if (errors == 0) $display("TEST PASSED");
  else $fatal(1, "TEST FAILED with %0d errors", errors);
  $finish;
endtask

// values up to 64 bits, so an X in the actual value also fails
task automatic check_word(string what, logic [63:0] actual, logic [63:0] expected);
  if (actual !== expected) fail($sformatf("%s %h, expected %h", what, actual, expected));
endtask
