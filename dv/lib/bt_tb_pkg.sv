// Error counting and the end-of-test report shared by the testbenches.
package bt_tb_pkg;

  int unsigned error_count = 0;
  int unsigned check_count = 0;

  function automatic void check(input bit condition, input string message);
    check_count++;
    if (!condition) begin
      error_count++;
      $error("%s", message);
    end
  endfunction

  // The runner looks for TEST PASSED, and for no line starting with %Error.
  function automatic void report(input string name);
    if (error_count == 0 && check_count > 0) begin
      $display("%s: %0d checks", name, check_count);
      $display("TEST PASSED");
    end else begin
      $display("%s: %0d errors in %0d checks", name, error_count, check_count);
      $display("TEST FAILED");
    end
  endfunction

endpackage
