// Failure log and verdict

class issue_scoreboard;
  int cycle;
  int errors;
  int max_errors = 20;
  int max_printed = 30;
  string first_failure;
  bit stop_requested;

  function void fail(string msg);
    errors++;
    if (first_failure == "") first_failure = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= max_printed) $error("cycle %0d: %s", cycle, msg);
    if (errors >= max_errors) stop_requested = 1'b1;
  endfunction

  function void check(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  function bit verdict();
    if (errors == 0) begin
      $display("TEST PASSED");
      return 1'b1;
    end
    $display("first failure: %s", first_failure);
    $display("TEST FAILED: %0d errors", errors);
    return 1'b0;
  endfunction
endclass
