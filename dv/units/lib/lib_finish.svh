// Reset, watchdog and the result line shared by the library tests
int total_errors;

initial begin
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
end

initial begin
  wait (&done);
  total_errors = 0;
  foreach (errors[i]) total_errors += errors[i];
  if (total_errors == 0) $display("TEST PASSED");
  else begin
    $display("TEST FAILED: %0d errors", total_errors);
    $error("library test failed");
  end
  $finish;
end

initial begin
  #2000000;
  $display("TEST FAILED: watchdog");
  $error("watchdog");
  $finish;
end
