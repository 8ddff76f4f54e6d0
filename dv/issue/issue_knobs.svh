// Test knobs

class issue_knobs;
  // VCU
  rand int unsigned dispatch_gap_pct;
  rand int unsigned retire_pct;

  // FUs, operand consumer and completion latency
  rand int unsigned fu_ready_pct;
  rand int unsigned opnd_ready_pct;
  rand int unsigned latency_min;
  rand int unsigned latency_max;
  rand int unsigned phantom_pct;

  // Instruction mix
  rand int unsigned masked_pct;
  rand int unsigned segment_pct;
  rand int unsigned vstart_pct;
  rand int unsigned empty_pct;
  rand int unsigned short_pct;
  rand int unsigned reg_window;
  rand int unsigned weight_arith;
  rand int unsigned weight_width;
  rand int unsigned weight_perm;
  rand int unsigned weight_end;
  rand int unsigned weight_load;
  rand int unsigned weight_store;

  // Notices per thousand cycles and odd shapes in percent, off unless a test sets them
  int flush_pm;
  int trap_pm;
  int irq_pm;
  int odd_pct;

  // Replacing dispatches and operand stalls per thousand cycles, with their shapes in percent,
  // off unless a test sets them
  int replace_pm;
  int replace_run_max = 1;
  int foreign_record_pct;
  int kill_after_replace_pct;
  int opnd_stall_pm;
  int opnd_stall_long_pct;

  // Run control, set by the test
  int num_instrs = 300;
  bit random_traffic = 1'b1;
  int max_cycles = 200000;
  int stall_cycles = 2000;
  int max_errors = 20;
  int progress_every = 2000;
  int reset_cycles = 3;
  int fu_ready_pct_of[NUM_FUS];
  int fu_latency_min[NUM_FUS];
  int fu_latency_max[NUM_FUS];

  constraint c_vcu {
    dispatch_gap_pct inside {[0 : 60]};
    retire_pct inside {[30 : 100]};
  }

  constraint c_ports {
    fu_ready_pct inside {[30 : 100]};
    opnd_ready_pct inside {[30 : 100]};
    latency_min inside {[1 : 4]};
    latency_max inside {[4 : 24]};
    phantom_pct inside {[0 : 50]};
  }

  constraint c_mix {
    masked_pct inside {[0 : 50]};
    segment_pct inside {[0 : 40]};
    vstart_pct inside {[0 : 25]};
    empty_pct inside {[0 : 10]};
    short_pct inside {[10 : 60]};
    reg_window inside {[0 : 2]};
    weight_arith inside {[1 : 10]};
    weight_width inside {[1 : 10]};
    weight_perm inside {[1 : 10]};
    weight_end inside {[1 : 10]};
    weight_load inside {[1 : 10]};
    weight_store inside {[1 : 10]};
  }

  // Spread the common FU knobs over the five FUs
  function void post_randomize();
    spread();
  endfunction

  function void spread();
    for (int f = 0; f < NUM_FUS; f++) begin
      fu_ready_pct_of[f] = fu_ready_pct == 100 ? 100 : urange(int'(fu_ready_pct), 100);
      fu_latency_min[f] = int'(latency_min);
      fu_latency_max[f] = urange(int'(latency_min), int'(latency_max));
    end
  endfunction

  function string describe();
    return $sformatf({"gap %0d%% retire %0d%% ready %0d%% (%0d/%0d/%0d/%0d/%0d) opnd %0d%% latency %0d..%0d ",
                      "phantom %0d%% masked %0d%% seg %0d%% vstart %0d%% empty %0d%% short %0d%% window %0d ",
                      "mix %0d/%0d/%0d/%0d/%0d/%0d flush %0d trap %0d irq %0d odd %0d"},
                     dispatch_gap_pct, retire_pct, fu_ready_pct, fu_ready_pct_of[0], fu_ready_pct_of[1],
                     fu_ready_pct_of[2], fu_ready_pct_of[3], fu_ready_pct_of[4], opnd_ready_pct, latency_min,
                     latency_max, phantom_pct, masked_pct, segment_pct, vstart_pct, empty_pct, short_pct, reg_window,
                     weight_arith, weight_width, weight_perm, weight_end, weight_load, weight_store, flush_pm,
                     trap_pm, irq_pm, odd_pct);
  endfunction
endclass
