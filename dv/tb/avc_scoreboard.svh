// Scoreboard: failures and counts

class avc_scoreboard;
  int cycle;
  int errors;
  int max_errors = 20;
  int max_printed = 30;
  string first_failure;
  bit stop_requested;

  int dispatched;
  int retired;
  int discarded;
  int squashed;
  int grants;
  int answers;
  int releases;
  int queries;
  int xlates;
  int completions;
  int resets;

  function void fail(string msg);
    errors++;
    if (first_failure == "") first_failure = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= max_printed) $error("cycle %0d: %s", cycle, msg);
    if (errors >= max_errors) stop_requested = 1'b1;
  endfunction

  function void check(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  function string counts();
    return $sformatf("dispatched %0d retired %0d discarded %0d squashed %0d grants %0d answers %0d releases %0d xlates %0d completions %0d queries %0d resets %0d",
                     dispatched, retired, discarded, squashed, grants, answers, releases, xlates, completions,
                     queries, resets);
  endfunction

  // Print the verdict; returns 1 on a pass
  function bit report(string extra_failure = "");
    if (extra_failure != "") fail(extra_failure);
    $display("summary: %s errors %0d", counts(), errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      return 1'b1;
    end
    $display("TEST FAILED: %s", first_failure);
    return 1'b0;
  endfunction
endclass
