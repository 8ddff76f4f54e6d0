// Translation tracker tests

task automatic test_smoke();
  // Load cleared in two halves
  do_alloc(3, make_entry(FU_LOAD, 0, 16), 16);
  next_cycle();
  expect_cleared(3, 0, "cycle after allocation");
  send(0, 3, 0, 0, 7);
  next_cycle();
  expect_cleared(3, 0, "one cycle after the first half");
  expect_frontier(3, 0, "two cycles after allocation");
  send(0, 3, 0, 8, 15);
  next_cycle();
  expect_cleared(3, 0, "first half registered");
  next_cycle();
  expect_cleared(3, 1, "two cycles after the second half");
  next_cycle();
  expect_frontier(3, 16, "three cycles after the second half");

  // Arithmetic and empty entries clear at once
  do_alloc(4, make_entry(FU_ALU, 0, 200), 16);
  next_cycle();
  expect_cleared(4, 1, "arithmetic, cycle after allocation");
  do_alloc(5, make_entry(FU_STORE, 0, 0), 16);
  next_cycle();
  expect_cleared(5, 1, "store with evl 0, cycle after allocation");
  next_cycle();
  expect_frontier(5, 0, "store with evl 0");

  // Store in four pieces, out of order, one port each
  do_alloc(6, make_entry(FU_STORE, 0, 32), 16);
  next_cycle();
  send(1, 6, 0, 24, 31);
  next_cycle();
  send(0, 6, 0, 8, 15);
  next_cycle();
  send(1, 6, 0, 0, 7);
  idle(3);
  expect_frontier(6, 16, "store with 24..31 and 0..15 cleared");
  expect_cleared(6, 0, "store missing 16..23");
  send(0, 6, 0, 16, 23);
  next_cycle();
  next_cycle();
  expect_cleared(6, 1, "store complete");
  idle(2);
  retire_all();
  idle(2);
  require("reports applied", model.applied);
endtask

task automatic test_same_entry_pair();
  // Two halves in one cycle
  do_alloc(7, make_entry(FU_LOAD, 0, 64), 16);
  next_cycle();
  send(0, 7, 0, 0, 31);
  send(1, 7, 0, 32, 63);
  next_cycle();
  expect_cleared(7, 0, "pair, one cycle later");
  next_cycle();
  expect_cleared(7, 1, "pair, two cycles later");
  next_cycle();
  expect_frontier(7, 64, "pair, three cycles later");

  // Overlapping pair
  do_alloc(8, make_entry(FU_STORE, 0, 40), 16);
  next_cycle();
  send(0, 8, 0, 10, 39);
  send(1, 8, 0, 0, 20);
  next_cycle();
  next_cycle();
  expect_cleared(8, 1, "overlapping pair");

  // The same range twice
  do_alloc(9, make_entry(FU_LOAD, 0, 10), 16);
  next_cycle();
  send(0, 9, 0, 0, 9);
  send(1, 9, 0, 0, 9);
  next_cycle();
  next_cycle();
  expect_cleared(9, 1, "identical pair");

  // One good and one bad report for the same entry
  do_alloc(10, make_entry(FU_LOAD, 4, 12), 16);
  next_cycle();
  send(0, 10, 0, 4, 12);
  send(1, 10, 0, 4, 11);
  next_cycle();
  next_cycle();
  expect_cleared(10, 1, "good report beside a bad one");

  // Pair leaves a gap
  do_alloc(11, make_entry(FU_LOAD, 0, 48), 16);
  next_cycle();
  send(0, 11, 0, 0, 15);
  send(1, 11, 0, 32, 47);
  next_cycle();
  next_cycle();
  next_cycle();
  expect_cleared(11, 0, "pair with a gap");
  expect_frontier(11, 16, "pair with a gap");
  send(1, 11, 0, 16, 31);
  next_cycle();
  next_cycle();
  expect_cleared(11, 1, "gap filled");
  retire_all();

  p_pair = 90;
  p_report = 90;
  run_random(6000, "pairs on one entry");
  require("pairs applied to one entry", model.pairs_same_entry);
endtask

task automatic test_boundary();
  // Elements 0 and 255 first
  do_alloc(0, make_entry(FU_LOAD, 0, MAX_ELEMS), 16);
  next_cycle();
  send(0, 0, 0, MAX_ELEMS - 1, MAX_ELEMS - 1);
  send(1, 0, 0, 0, 0);
  next_cycle();
  next_cycle();
  next_cycle();
  expect_cleared(0, 0, "ends of a full load");
  expect_frontier(0, 1, "ends of a full load");
  send(0, 0, 0, 1, MAX_ELEMS - 2);
  next_cycle();
  next_cycle();
  expect_cleared(0, 1, "full load");
  next_cycle();
  expect_frontier(0, MAX_ELEMS, "full load");

  // Only the last element owed
  do_alloc(1, make_entry(FU_STORE, MAX_ELEMS - 1, MAX_ELEMS), 16);
  next_cycle();
  next_cycle();
  expect_frontier(1, MAX_ELEMS - 1, "store from 255");
  send(1, 1, 0, MAX_ELEMS - 1, MAX_ELEMS - 1);
  next_cycle();
  next_cycle();
  expect_cleared(1, 1, "store from 255");

  // Whole range in one report
  do_alloc(2, make_entry(FU_LOAD, 0, MAX_ELEMS), 16);
  next_cycle();
  send(0, 2, 0, 0, MAX_ELEMS - 1);
  next_cycle();
  next_cycle();
  expect_cleared(2, 1, "one report for 256 elements");

  // Single element
  do_alloc(3, make_entry(FU_LOAD, 0, 1), 16);
  next_cycle();
  send(0, 3, 0, 0, 0);
  next_cycle();
  next_cycle();
  expect_cleared(3, 1, "evl 1");

  // One short of the top
  do_alloc(4, make_entry(FU_LOAD, 0, MAX_ELEMS - 1), 16);
  next_cycle();
  send(0, 4, 0, 0, MAX_ELEMS - 1);
  next_cycle();
  send(1, 4, 1, MAX_ELEMS - 1, 0);
  next_cycle();
  send(0, 4, 1, 0, 0);
  send(1, 4, 0, 0, MAX_ELEMS - 2);
  next_cycle();
  next_cycle();
  expect_cleared(4, 1, "evl 255");

  // vstart 1 with a report from 0
  do_alloc(5, make_entry(FU_STORE, 1, MAX_ELEMS), 16);
  next_cycle();
  send(0, 5, 0, 0, MAX_ELEMS - 1);
  next_cycle();
  send(0, 5, 0, 1, MAX_ELEMS - 1);
  next_cycle();
  next_cycle();
  expect_cleared(5, 1, "vstart 1");
  idle(2);
  retire_all();

  p_full = 50;
  run_random(4000, "full-length entries");
  require("element 0 cleared", model.first_elem_cleared);
  require("element 255 cleared", model.last_elem_cleared);
  require("range errors", model.err_range_reports);
endtask

task automatic test_evl_zero();
  entry_t entries[$];
  entries.push_back(make_entry(FU_LOAD, 0, 0));
  entries.push_back(make_entry(FU_STORE, 0, 0));
  entries.push_back(make_entry(FU_LOAD, 10, 8));
  entries.push_back(make_entry(FU_STORE, 8, 8));
  entries.push_back(make_entry(FU_LOAD, MAX_ELEMS - 1, MAX_ELEMS - 1));
  entries.push_back(make_entry(FU_MAC, 0, 0));
  entries.push_back(make_entry(FU_ALU, 20, 4));
  entries.push_back(make_entry(FU_PERM, 0, MAX_ELEMS));
  foreach (entries[i]) begin
    do_alloc(vcu_tag_t'(i), entries[i], 16);
    next_cycle();
    expect_cleared(vcu_tag_t'(i), 1, $sformatf("entry %0d, cycle after allocation", i));
  end
  next_cycle();
  foreach (entries[i])
    if (xlate_track_model::is_memory(entries[i]))
      expect_frontier(vcu_tag_t'(i), int'(entries[i].evl), $sformatf("entry %0d", i));

  // Every report to these entries is an error
  send(0, 0, 0, 0, 0);
  send(1, 1, 1, 0, 0);
  next_cycle();
  send(0, 2, 1, 8, 0);
  send(1, 3, 0, 8, 8);
  next_cycle();
  send(0, 4, 0, MAX_ELEMS - 1, MAX_ELEMS - 1);
  send(1, 5, 0, 0, 0);
  next_cycle();
  send(0, 6, 1, 0, 0);
  send(1, 7, 0, 0, 7);
  next_cycle();
  idle(3);
  foreach (entries[i]) expect_cleared(vcu_tag_t'(i), 1, $sformatf("entry %0d after errors", i));
  retire_all();

  p_empty = 40;
  p_arith = 30;
  p_error = 10;
  run_random(4000, "empty and arithmetic entries");
  require("empty memory entries", model.allocs_empty);
  require("arithmetic entries", model.allocs_arith);
  require("free-entry errors", model.err_free_reports);
  require("range errors", model.err_range_reports);
endtask

task automatic test_vstart_nonzero();
  do_alloc(2, make_entry(FU_LOAD, 10, 20), 16);
  next_cycle();
  next_cycle();
  expect_frontier(2, 10, "vstart 10");
  send(0, 2, 0, 10, 19);
  next_cycle();
  next_cycle();
  expect_cleared(2, 1, "vstart 10, evl 20");

  do_alloc(3, make_entry(FU_STORE, 100, 200), 16);
  next_cycle();
  send(0, 3, 0, 150, 199);
  next_cycle();
  send(1, 3, 1, 120, 0);
  next_cycle();
  next_cycle();
  next_cycle();
  expect_frontier(3, 100, "upper half of 100..199");
  expect_cleared(3, 0, "upper half of 100..199");
  send(0, 3, 0, 100, 149);
  next_cycle();
  next_cycle();
  expect_cleared(3, 1, "100..199");
  next_cycle();
  expect_frontier(3, 200, "100..199");
  retire_all();

  p_vstart = 60;
  p_error = 5;
  run_random(6000, "vstart above 0");
  require("entries with vstart above 0", model.allocs_vstart);
endtask

task automatic test_random_ranges();
  p_alloc = 60;
  p_report = 80;
  run_random(20000, "random ranges on many entries");
  require("reports applied", model.applied);
  require("pairs applied to one entry", model.pairs_same_entry);
  require("slots reused in their retire cycle", same_cycle_swaps);
endtask

task automatic test_errors_mixed();
  p_error = 25;
  p_abandon = 5;
  run_random(15000, "error reports mixed in");
  require("free-entry errors", model.err_free_reports);
  require("range errors", model.err_range_reports);
  require("in-range faults", model.faults_accepted);
endtask

task automatic test_drain();
  // Reports in the kill cycle still belong to a valid entry
  do_alloc(5, make_entry(FU_LOAD, 0, 64), 16);
  next_cycle();
  do_alloc(6, make_entry(FU_STORE, 0, 64), 16);
  send(0, 5, 0, 0, 15);
  next_cycle();
  kill_mask[5] = 1'b1;
  send(0, 5, 0, 16, 31);
  send(1, 6, 0, 0, 63);
  next_cycle();

  // Reports for the killed tag drop silently while the drain is open
  if (drain !== 1'b1) fail("drain window did not open");
  send(0, 5, 0, 32, 63);
  send(1, 5, 1, 40, 0);
  do_alloc(7, make_entry(FU_MAC, 0, 32), 16);
  next_cycle();

  // An arithmetic entry is no free entry, so the drain does not excuse it
  send(1, 7, 0, 0, 0);
  next_cycle();
  expect_cleared(6, 1, "store cleared during the drain");
  send(0, 5, 0, 0, 0);
  next_cycle();
  idle(2);
  if (drain !== 1'b0) fail("drain window still open");

  // After the drain the same report is an error
  send(0, 5, 0, 0, 0);
  next_cycle();
  idle(2);
  retire_all();

  p_kill = 20;
  p_abandon = 5;
  p_error = 5;
  run_random(15000, "kills and drain windows");
  require("kills", kills);
  require("reports dropped in a drain window", model.drain_drops);
endtask

task automatic test_reset_traffic();
  // A report accepted just before reset must not reach the next entry
  do_alloc(9, make_entry(FU_LOAD, 0, 8), 16);
  next_cycle();
  send(0, 9, 0, 0, 7);
  send(1, 9, 0, 0, 3);
  next_cycle();
  rst_n = 1'b0;
  next_cycle();
  rst_n = 1'b1;
  do_alloc(9, make_entry(FU_LOAD, 0, 8), 16);
  send(0, 9, 0, 0, 7);
  next_cycle();
  expect_cleared(9, 0, "entry allocated right after reset");
  next_cycle();
  next_cycle();
  expect_cleared(9, 0, "entry allocated right after reset");
  send(0, 9, 0, 0, 7);
  next_cycle();
  next_cycle();
  expect_cleared(9, 1, "entry allocated right after reset");
  retire_all();

  // Reset in mid-traffic
  p_reset = 4;
  p_error = 5;
  p_kill = 5;
  run_random(15000, "reset in mid-traffic");
  require("resets", model.resets);
  require("reports in the first cycle after reset", reports_after_reset);
endtask

task automatic test_realloc_race();
  // Retire after a report, reuse the slot in the next cycle
  do_alloc(6, make_entry(FU_LOAD, 0, 8), 16);
  next_cycle();
  send(0, 6, 0, 0, 7);
  do_retire(6);
  next_cycle();
  do_alloc(6, make_entry(FU_LOAD, 0, 8), 16);
  next_cycle();
  expect_cleared(6, 0, "reused slot after a late report");
  next_cycle();
  expect_cleared(6, 0, "reused slot after a late report");
  send(0, 6, 0, 0, 7);
  next_cycle();
  next_cycle();
  expect_cleared(6, 1, "reused slot");

  // Retire and reuse in one cycle, with reports on both sides
  send(0, 6, 0, 0, 3);
  next_cycle();
  do_retire(6);
  do_alloc(6, make_entry(FU_STORE, 0, 4), 16);
  send(0, 6, 0, 0, 3);
  next_cycle();
  expect_cleared(6, 0, "slot reused in its retire cycle");
  next_cycle();
  expect_cleared(6, 0, "slot reused in its retire cycle");
  next_cycle();
  expect_cleared(6, 0, "slot reused in its retire cycle");
  retire_all();

  realloc_race = 1;
  p_retire = 60;
  p_alloc = 70;
  run_random(10000, "slots reused right after a report");
  require("late reports overridden by allocation", model.realloc_overrides);
endtask

task automatic run_test(string name);
  if (name != "smoke" && name != "random_ranges") allow_protocol_errors();
  case (name)
    "smoke": test_smoke();
    "same_entry_pair": test_same_entry_pair();
    "boundary": test_boundary();
    "evl_zero": test_evl_zero();
    "vstart_nonzero": test_vstart_nonzero();
    "random_ranges": test_random_ranges();
    "errors_mixed": test_errors_mixed();
    "drain": test_drain();
    "reset_traffic": test_reset_traffic();
    "realloc_race": test_realloc_race();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
