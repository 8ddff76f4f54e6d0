// Test knobs, randomized once per run

class avc_knobs;
  // Scalar core
  rand int unsigned disp_gap_pct;
  rand int unsigned disp_gap_max;
  rand int unsigned stag_gap_max;
  rand int unsigned resolve_delay_max;
  rand int unsigned resolve_pct;
  rand int unsigned query_pct;

  // Functional units
  rand int unsigned fu_wait_max;
  rand int unsigned fu_cpl_delay_max;
  rand int unsigned fu_withdraw_pct;
  rand int unsigned fu_hold_max;
  rand int unsigned fu_oldest_pct;

  // Load-store unit
  rand int unsigned lsu_delay_max;
  rand int unsigned lsu_port_pct;
  rand int unsigned lsu_in_order_pct;
  rand int unsigned lsu_split_pct;
  rand bit lsu_fast;

  // Clock-gate controller
  rand int unsigned ce_delay_max;

  // Traffic mix in relative weights and percentages
  rand int unsigned weight_load;
  rand int unsigned weight_store;
  rand int unsigned weight_mac;
  rand int unsigned weight_alu;
  rand int unsigned weight_perm;
  rand int unsigned short_vl_pct;
  rand int unsigned frac_lmul_pct;
  rand int unsigned vstart_pct;
  rand int unsigned segment_pct;
  rand int unsigned chain_pct;
  rand int unsigned flag_pct;

  // Faults, flushes and kills, off unless a test sets them
  int fault_pct;
  int fault_start_pct;
  int fault_lower_late_pct;
  int stop_above_pct;
  int flush_pct;
  int flush_taken_pct;
  int branch_delay_max = 20;
  int junk_pct;
  int resume_wait_pct;
  int resume_past_vl_pct;

  // Functional-unit requests in the age order of their entries, the only legal order
  bit fu_age_order = 1'b1;

  // Interrupts, off unless a test sets them. A raise waits irq_gap cycles after the last accept,
  // then comes with irq_pct a cycle, in busy placement only once irq_busy_min instructions are in
  // flight. irq_drop_pct lowers a raised level early, and irq_linger_max keeps it high after the accept.
  int irq_pct;
  int irq_gap_min = 1;
  int irq_gap_max = 40;
  int irq_busy_pct;
  int irq_busy_min = 4;
  int irq_drop_pct;
  int irq_linger_max;
  bit no_stop_off;

  // Run control, set by the test
  int num_instrs = 2000;
  bit random_traffic = 1'b1;
  int max_cycles = 400000;
  int stall_cycles = 4000;
  int max_errors = 20;
  int progress_every = 5000;
  int reset_cycles = 4;
  bit dispatch_after_reset = 1'b0;

  // Wake hint this many cycles ahead of each dispatch, none when negative. Ten cycles cover a
  // request that is falling when the hint arrives: the acknowledge must fall and rise again
  // with the default delays before a timed dispatch finds its clocks running.
  int wake_lead = 10;

  constraint c_scalar {
    disp_gap_pct inside {[0 : 60]};
    disp_gap_max inside {[1 : 6]};
    stag_gap_max inside {[1 : 3]};
    resolve_delay_max inside {[0 : 30]};
    resolve_pct inside {[20 : 100]};
    query_pct inside {[1 : 10]};
  }

  constraint c_fu {
    fu_wait_max inside {[0 : 12]};
    fu_cpl_delay_max inside {[0 : 8]};
    fu_withdraw_pct inside {[0 : 10]};
    fu_hold_max inside {[4 : 60]};
    fu_oldest_pct inside {[50 : 100]};
  }

  constraint c_lsu {
    lsu_delay_max inside {[0 : 20]};
    lsu_port_pct inside {[30 : 100]};
    lsu_in_order_pct inside {[0 : 100]};
    lsu_split_pct inside {[0 : 60]};
    lsu_fast dist {1'b0 := 3, 1'b1 := 1};
  }

  // Short acknowledge delays unless a test sets longer ones
  constraint c_ce {ce_delay_max inside {[0 : 2]};}

  constraint c_mix {
    weight_load inside {[1 : 10]};
    weight_store inside {[1 : 10]};
    weight_mac inside {[1 : 10]};
    weight_alu inside {[1 : 10]};
    weight_perm inside {[1 : 10]};
    short_vl_pct inside {[5 : 40]};
    frac_lmul_pct inside {[0 : 30]};
    vstart_pct inside {[0 : 15]};
    segment_pct inside {[0 : 25]};
    chain_pct inside {[0 : 40]};
    flag_pct inside {[10 : 80]};
  }

  function string describe();
    return $sformatf({"gap %0d%%/%0d resolve %0d%%/%0d query %0d%% fu wait %0d cpl %0d withdraw %0d%% hold %0d ",
                      "lsu delay %0d port %0d%% fast %0d ce %0d wake %0d mix %0d/%0d/%0d/%0d/%0d short %0d%% frac %0d%% ",
                      "vstart %0d%% seg %0d%% chain %0d%%"},
                     disp_gap_pct, disp_gap_max, resolve_pct, resolve_delay_max, query_pct, fu_wait_max,
                     fu_cpl_delay_max, fu_withdraw_pct, fu_hold_max, lsu_delay_max, lsu_port_pct,
                     lsu_fast, ce_delay_max, wake_lead, weight_load, weight_store, weight_mac, weight_alu,
                     weight_perm, short_vl_pct, frac_lmul_pct, vstart_pct, segment_pct, chain_pct);
  endfunction
endclass
