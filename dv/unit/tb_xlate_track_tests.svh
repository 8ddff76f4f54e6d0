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
  send(1, 3, 1, 99, 0);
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

task automatic test_fault_order();
  // Lower fault after a higher one
  $display("cycle %0d: lower fault after a higher one", cycle);
  do_alloc(2, make_entry(FU_LOAD, 0, 64), 16);
  next_cycle();
  send_fault(0, 2, 40, CAUSE_LOAD_PAGE, 64'h0000_7fff_0000_4000);
  next_cycle();
  expect_fault(2, 0, 0, "one cycle after the first fault");
  next_cycle();
  expect_fault(2, 1, 40, "two cycles after the first fault");
  expect_cleared(2, 0, "fault at 40 recorded");
  send_fault(1, 2, 12, CAUSE_LOAD_ACCESS, 64'h0000_7fff_0000_1200);
  next_cycle();
  expect_fault(2, 1, 40, "one cycle after the lower fault");
  next_cycle();
  expect_fault(2, 1, 12, "two cycles after the lower fault");
  if (fault_cause[2] !== CAUSE_LOAD_ACCESS || fault_tval[2] !== 64'h0000_7fff_0000_1200)
    fail($sformatf("lower fault: cause %0d tval %h, expected the lower fault's", fault_cause[2],
                   fault_tval[2]));

  // Faults at and above the record are dropped without an error
  send_fault(0, 2, 30, CAUSE_LOAD_PAGE, 64'h3000);
  send_fault(1, 2, 12, CAUSE_LOAD_MISALIGNED, 64'h1201);
  next_cycle();
  send_fault(0, 2, 63, CAUSE_LOAD_PAGE, 64'h6300);
  idle(3);
  expect_fault(2, 1, 12, "faults at and above 12");
  if (fault_cause[2] !== CAUSE_LOAD_ACCESS) fail("an equal fault replaced the record");

  // Settle three cycles after [0, 12) clears
  send(0, 2, 0, 13, 39);
  send(1, 2, 0, 41, 62);
  idle(3);
  expect_settled(2, 0, "only elements above the fault cleared");
  send(0, 2, 0, 0, 11);
  next_cycle();
  next_cycle();
  expect_settled(2, 0, "two cycles after [0, 12) cleared");
  next_cycle();
  expect_settled(2, 1, "three cycles after [0, 12) cleared");
  expect_cleared(2, 0, "settled fault");
  idle(3);
  expect_settled(2, 1, "settled fault holds");
  expect_cleared(2, 0, "settled fault holds");

  // Two faults in one cycle, the lower on either port
  $display("cycle %0d: two faults in one cycle", cycle);
  do_alloc(3, make_entry(FU_STORE, 0, 32), 16);
  next_cycle();
  send_fault(0, 3, 20, CAUSE_STORE_PAGE, 64'h20);
  send_fault(1, 3, 7, CAUSE_STORE_ACCESS, 64'h7);
  do_alloc(4, make_entry(FU_LOAD, 0, 32), 16);
  next_cycle();
  send_fault(0, 4, 5, CAUSE_LOAD_PAGE, 64'h5);
  send_fault(1, 4, 9, CAUSE_LOAD_ACCESS, 64'h9);
  next_cycle();
  expect_fault(3, 1, 7, "pair with the lower fault on port 1");
  next_cycle();
  expect_fault(4, 1, 5, "pair with the lower fault on port 0");
  send(0, 3, 0, 0, 6);
  send(1, 4, 0, 0, 4);
  idle(3);
  expect_settled(3, 1, "store settled at 7");
  expect_settled(4, 1, "load settled at 5");
  retire_all();
  idle(2);

  p_fault = 15;
  run_random(6000, "frequent faults");
  require("faults recorded", model.faults_recorded);
  require("lower faults replacing a record", model.faults_lowered);
  require("faults at or above the record dropped", model.faults_ignored_higher);
  require("settles", model.settles);
  require("faulted entries at the end of a run", faulted_at_finish);
endtask

task automatic test_fault_clear_pair();
  // Fault and the clear below it in one cycle
  $display("cycle %0d: fault and clear in one cycle", cycle);
  do_alloc(5, make_entry(FU_LOAD, 0, 48), 16);
  next_cycle();
  send_fault(0, 5, 16, CAUSE_LOAD_PAGE, 64'h16);
  send(1, 5, 0, 0, 15);
  next_cycle();
  next_cycle();
  expect_fault(5, 1, 16, "fault beside its clear");
  expect_settled(5, 0, "two cycles after the pair");
  expect_cleared(5, 0, "fault beside its clear");
  next_cycle();
  expect_settled(5, 1, "three cycles after the pair");

  // Ports swapped, with vstart above 0
  do_alloc(6, make_entry(FU_STORE, 8, 40), 16);
  next_cycle();
  send(0, 6, 0, 8, 20);
  send_fault(1, 6, 21, CAUSE_STORE_PAGE, 64'h21);
  next_cycle();
  next_cycle();
  expect_fault(6, 1, 21, "fault on port 1 beside its clear");
  expect_settled(6, 0, "two cycles after the swapped pair");
  next_cycle();
  expect_settled(6, 1, "three cycles after the swapped pair");

  // Pair leaves one element below the fault
  do_alloc(7, make_entry(FU_LOAD, 0, 64), 16);
  next_cycle();
  send_fault(0, 7, 30, CAUSE_LOAD_ACCESS, 64'h30);
  send(1, 7, 0, 0, 28);
  idle(5);
  expect_settled(7, 0, "element 29 still owed");
  send(0, 7, 0, 29, 29);
  next_cycle();
  next_cycle();
  expect_settled(7, 0, "two cycles after element 29");
  next_cycle();
  expect_settled(7, 1, "three cycles after element 29");

  // Lower fault settles at once beside the clear below it
  do_alloc(8, make_entry(FU_LOAD, 0, 64), 16);
  next_cycle();
  send_fault(0, 8, 50, CAUSE_LOAD_PAGE, 64'h50);
  send(1, 8, 0, 11, 49);
  idle(4);
  expect_settled(8, 0, "fault at 50 with [0, 11) owed");
  send_fault(1, 8, 10, CAUSE_LOAD_ACCESS, 64'h10);
  send(0, 8, 0, 0, 9);
  next_cycle();
  next_cycle();
  expect_fault(8, 1, 10, "lower fault beside the last clear");
  expect_settled(8, 0, "two cycles after the lower fault and clear");
  next_cycle();
  expect_settled(8, 1, "three cycles after the lower fault and clear");

  // Lower fault completes a settle that the higher one never had
  do_alloc(9, make_entry(FU_STORE, 0, 64), 16);
  next_cycle();
  send_fault(0, 9, 40, CAUSE_STORE_PAGE, 64'h40);
  send(1, 9, 0, 0, 11);
  next_cycle();
  send(0, 9, 0, 13, 39);
  idle(4);
  expect_settled(9, 0, "element 12 owed below the fault at 40");
  send_fault(0, 9, 12, CAUSE_STORE_ACCESS, 64'h12);
  next_cycle();
  next_cycle();
  expect_settled(9, 0, "two cycles after the fault at 12");
  next_cycle();
  expect_settled(9, 1, "three cycles after the fault at 12");
  retire_all();
  idle(2);

  p_fault = 10;
  p_pair = 90;
  p_report = 90;
  run_random(6000, "faults paired with clears");
  require("pairs applied to one entry", model.pairs_same_entry);
  require("faults recorded", model.faults_recorded);
  require("settles", model.settles);
endtask

task automatic test_fault_vstart();
  // Fault at vstart above 0 settles with nothing cleared
  $display("cycle %0d: faults at vstart and at element 0", cycle);
  do_alloc(8, make_entry(FU_LOAD, 10, 40), 16);
  next_cycle();
  send_fault(0, 8, 10, CAUSE_LOAD_PAGE, 64'h10);
  next_cycle();
  next_cycle();
  expect_fault(8, 1, 10, "fault at vstart 10");
  expect_settled(8, 0, "two cycles after the fault at vstart");
  next_cycle();
  expect_settled(8, 1, "three cycles after the fault at vstart");
  expect_cleared(8, 0, "fault at vstart");

  // Fault at element 0, the only element
  do_alloc(9, make_entry(FU_STORE, 0, 1), 16);
  next_cycle();
  send_fault(1, 9, 0, CAUSE_STORE_ACCESS, 64'h0);
  next_cycle();
  next_cycle();
  expect_fault(9, 1, 0, "fault at element 0 of one");
  next_cycle();
  expect_settled(9, 1, "fault at element 0 of one");
  idle(4);
  expect_cleared(9, 0, "fault at element 0 of one");

  // Fault at element 0 beside a clear of every other element
  do_alloc(10, make_entry(FU_LOAD, 0, MAX_ELEMS), 16);
  next_cycle();
  send(0, 10, 0, 1, MAX_ELEMS - 1);
  send_fault(1, 10, 0, CAUSE_LOAD_PAGE, 64'hffff_ffff_ffff_f000);
  next_cycle();
  next_cycle();
  next_cycle();
  expect_settled(10, 1, "fault at 0 of 256");
  expect_cleared(10, 0, "fault at 0 of 256");
  next_cycle();
  expect_frontier(10, 0, "fault at 0 of 256");

  // Fault in the first cycle after allocation, at the last element
  do_alloc(11, make_entry(FU_LOAD, 0, 8), 16);
  next_cycle();
  send_fault(0, 11, 7, CAUSE_LOAD_MISALIGNED, 64'h7);
  send(1, 11, 0, 0, 6);
  idle(3);
  expect_settled(11, 1, "fault at the last element");

  // Faults outside [vstart, evl) are range errors and leave the record alone
  do_alloc(12, make_entry(FU_LOAD, 10, 20), 16);
  next_cycle();
  send_fault(0, 12, 9, CAUSE_LOAD_PAGE, 64'h9);
  send_fault(1, 12, 20, CAUSE_LOAD_PAGE, 64'h20);
  next_cycle();
  send_fault(0, 12, MAX_ELEMS - 1, CAUSE_LOAD_PAGE, 64'hff);
  idle(3);
  expect_fault(12, 0, 0, "faults outside [10, 20)");
  send(0, 12, 0, 10, 19);
  idle(2);
  expect_cleared(12, 1, "faults outside [10, 20) ignored");

  // Fault for a cleared entry is dropped
  do_alloc(13, make_entry(FU_STORE, 0, 8), 16);
  next_cycle();
  send(0, 13, 0, 0, 7);
  idle(4);
  send_fault(0, 13, 3, CAUSE_STORE_PAGE, 64'h3);
  idle(4);
  expect_fault(13, 0, 0, "fault after the entry cleared");
  expect_cleared(13, 1, "fault after the entry cleared");
  retire_all();
  idle(2);

  p_vstart = 60;
  p_fault = 12;
  run_random(6000, "faults with vstart above 0");
  require("entries with vstart above 0", model.allocs_vstart);
  require("faults recorded", model.faults_recorded);
  require("faults on cleared entries dropped", model.faults_on_cleared);
endtask

task automatic test_fault_kill();
  // Kill a settled entry and send it more reports in the kill cycle and the drain
  $display("cycle %0d: kill of a faulted entry", cycle);
  do_alloc(5, make_entry(FU_LOAD, 0, 64), 16);
  next_cycle();
  send_fault(0, 5, 20, CAUSE_LOAD_PAGE, 64'h20);
  send(1, 5, 0, 0, 19);
  idle(3);
  expect_settled(5, 1, "before the kill");
  kill_mask[5] = 1'b1;
  send_fault(0, 5, 3, CAUSE_LOAD_ACCESS, 64'h3);
  send(1, 5, 0, 21, 63);
  next_cycle();
  if (drain !== 1'b1) fail("drain window did not open");
  send_fault(0, 5, 1, CAUSE_LOAD_ACCESS, 64'h1);
  send(1, 5, 0, 0, 0);
  next_cycle();
  while (drain) next_cycle();

  // A new load in the slot starts with no fault and no settle
  do_alloc(5, make_entry(FU_LOAD, 0, 16), 16);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_fault(5, 0, 0, $sformatf("%0d cycles after reuse of a killed faulted slot", i));
    expect_settled(5, 0, $sformatf("%0d cycles after reuse of a killed faulted slot", i));
    expect_cleared(5, 0, $sformatf("%0d cycles after reuse of a killed faulted slot", i));
  end
  send(0, 5, 0, 0, 15);
  idle(2);
  expect_cleared(5, 1, "reused slot cleared");

  // Kill in the cycle of the fault report, then an arithmetic entry in the slot
  do_alloc(6, make_entry(FU_STORE, 0, 32), 16);
  next_cycle();
  send(0, 6, 0, 0, 9);
  next_cycle();
  kill_mask[6] = 1'b1;
  send_fault(0, 6, 10, CAUSE_STORE_PAGE, 64'h10);
  next_cycle();
  while (drain) next_cycle();
  do_alloc(6, make_entry(FU_MAC, 0, 32), 16);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_fault(6, 0, 0, $sformatf("arithmetic entry %0d cycles into a killed faulted slot", i));
    expect_settled(6, 0, $sformatf("arithmetic entry %0d cycles into a killed faulted slot", i));
    expect_cleared(6, 1, $sformatf("arithmetic entry %0d cycles into a killed faulted slot", i));
  end

  // Retire with a fault in flight, slot reused in the next cycle
  do_alloc(7, make_entry(FU_LOAD, 0, 8), 16);
  next_cycle();
  send(0, 7, 0, 0, 3);
  next_cycle();
  send_fault(0, 7, 4, CAUSE_LOAD_PAGE, 64'h4);
  do_retire(7);
  next_cycle();
  do_alloc(7, make_entry(FU_LOAD, 0, 8), 16);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_fault(7, 0, 0, $sformatf("%0d cycles after reuse behind a late fault", i));
    expect_settled(7, 0, $sformatf("%0d cycles after reuse behind a late fault", i));
  end
  retire_all();
  idle(2);

  p_fault = 15;
  p_kill = 20;
  p_abandon = 5;
  run_random(8000, "kills of faulted entries");
  require("kills", kills);
  require("faults recorded", model.faults_recorded);
  require("reports dropped in a drain window", model.drain_drops);
endtask

task automatic test_stale_dispatch();
  // Previous occupant cleared every element; a stale full clear and a fault meet the dispatch
  $display("cycle %0d: stale reports in the dispatch cycle", cycle);
  do_alloc(6, make_entry(FU_LOAD, 0, 32), 16);
  next_cycle();
  send(0, 6, 0, 0, 31);
  idle(3);
  expect_cleared(6, 1, "previous occupant cleared");
  do_retire(6);
  next_cycle();
  do_alloc(6, make_entry(FU_LOAD, 0, 32), 16);
  send(0, 6, 0, 0, 31);
  send_fault(1, 6, 5, CAUSE_LOAD_PAGE, 64'h5);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_cleared(6, 0, $sformatf("new load %0d cycles after a stale report at dispatch", i));
    expect_fault(6, 0, 0, $sformatf("new load %0d cycles after a stale fault at dispatch", i));
    expect_settled(6, 0, $sformatf("new load %0d cycles after a stale fault at dispatch", i));
  end
  expect_frontier(6, 0, "new load after a stale report at dispatch");
  send(0, 6, 0, 0, 30);
  idle(3);
  expect_cleared(6, 0, "new load owes element 31");
  expect_frontier(6, 31, "new load owes element 31");
  send(1, 6, 0, 31, 31);
  next_cycle();
  next_cycle();
  expect_cleared(6, 1, "new load cleared by its own reports");

  // Same, with retirement and dispatch in one cycle
  do_retire(6);
  do_alloc(6, make_entry(FU_STORE, 0, 32), 16);
  send(0, 6, 0, 0, 31);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_cleared(6, 0, $sformatf("store reusing its slot in the retire cycle, %0d cycles on", i));
  end
  expect_frontier(6, 0, "store reusing its slot in the retire cycle");
  send(0, 6, 0, 0, 31);
  idle(2);
  expect_cleared(6, 1, "store cleared by its own report");

  // Previous occupant with a settled fault; the new load must not inherit the settle
  do_retire(6);
  next_cycle();
  do_alloc(6, make_entry(FU_LOAD, 0, 16), 16);
  next_cycle();
  send_fault(0, 6, 8, CAUSE_LOAD_PAGE, 64'h8);
  send(1, 6, 0, 0, 7);
  idle(4);
  expect_settled(6, 1, "previous occupant settled");
  do_retire(6);
  do_alloc(6, make_entry(FU_LOAD, 0, 16), 16);
  send_fault(0, 6, 2, CAUSE_LOAD_ACCESS, 64'h2);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_fault(6, 0, 0, $sformatf("load after a settled occupant, %0d cycles on", i));
    expect_settled(6, 0, $sformatf("load after a settled occupant, %0d cycles on", i));
    expect_cleared(6, 0, $sformatf("load after a settled occupant, %0d cycles on", i));
  end

  // Arithmetic entry into a cleared slot, with a stale clear and a stale fault
  send(0, 6, 0, 0, 15);
  idle(3);
  retire_all();
  do_alloc(6, make_entry(FU_ALU, 0, 16), 16);
  send(0, 6, 0, 0, 15);
  send_fault(1, 6, 0, CAUSE_LOAD_PAGE, 64'h0);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_cleared(6, 1, $sformatf("arithmetic entry %0d cycles after stale reports", i));
    expect_fault(6, 0, 0, $sformatf("arithmetic entry %0d cycles after stale reports", i));
    expect_settled(6, 0, $sformatf("arithmetic entry %0d cycles after stale reports", i));
  end

  // Arithmetic entry into the slot of a faulted load, in its retire cycle
  do_retire(6);
  do_alloc(6, make_entry(FU_LOAD, 0, 16), 16);
  next_cycle();
  send_fault(0, 6, 4, CAUSE_LOAD_PAGE, 64'h4);
  idle(3);
  expect_fault(6, 1, 4, "load faulted at 4");
  do_retire(6);
  do_alloc(6, make_entry(FU_PERM, 0, 16), 16);
  send_fault(0, 6, 1, CAUSE_LOAD_PAGE, 64'h1);
  send(1, 6, 0, 0, 0);
  for (int i = 1; i <= 4; i++) begin
    next_cycle();
    expect_cleared(6, 1, $sformatf("arithmetic entry in a faulted slot, %0d cycles on", i));
    expect_fault(6, 0, 0, $sformatf("arithmetic entry in a faulted slot, %0d cycles on", i));
    expect_settled(6, 0, $sformatf("arithmetic entry in a faulted slot, %0d cycles on", i));
  end
  retire_all();
  idle(2);

  realloc_race = 1;
  p_retire = 60;
  p_alloc = 70;
  p_fault = 10;
  p_error = 10;
  run_random(8000, "slots reused beside stale reports and faults");
  require("late reports overridden by allocation", model.realloc_overrides);
  require("faults recorded", model.faults_recorded);
  require("free-entry errors", model.err_free_reports);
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
    "fault_order": test_fault_order();
    "fault_clear_pair": test_fault_clear_pair();
    "fault_vstart": test_fault_vstart();
    "fault_kill": test_fault_kill();
    "stale_dispatch": test_stale_dispatch();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
