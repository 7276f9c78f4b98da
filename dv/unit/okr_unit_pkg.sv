// Random numbers and the result lines shared by the unit testbenches.
package okr_unit_pkg;

  // XORSHIFT
  function automatic int unsigned seed_state(int unsigned seed);
    int unsigned state;
    state = 32'h9E3779B9 ^ (seed * 32'h85EBCA6B);
    return (state == 0) ? 1 : state;
  endfunction

  function automatic int unsigned xorshift(inout int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // RESULT
  function automatic void report_stopped(string test_name, longint cycle);
    $display("TEST FAILED %s: simulation stopped at cycle %0d before the test ended", test_name,
             cycle);
  endfunction

  // The summary line is printed only for a passing test.
  function automatic void report_result(string test_name, int unsigned errors, string first_error,
                                        string summary);
    if (errors == 0) begin
      if (summary != "") $display("%s", summary);
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "test failed");
    end
  endfunction

endpackage
