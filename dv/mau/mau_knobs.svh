// Test knobs

class mau_knobs;
  // Sources and the VCU
  rand int unsigned instr_gap_pct;
  rand int unsigned opnd_gap_pct;
  rand int unsigned dispatch_gap_pct;
  rand int unsigned resolve_delay_max;
  rand int unsigned release_pct;
  rand int unsigned retire_delay_max;
  rand int unsigned event_delay_max;
  rand int unsigned phantom_pct;

  // TLB and memory
  rand int unsigned tlb_ready_pct;
  rand int unsigned tlb_hit_pct;
  rand int unsigned tlb_miss_max;
  rand int unsigned mem_ready_pct;

  // Instruction mix
  rand int unsigned store_pct;
  rand int unsigned segment_pct;
  rand int unsigned masked_pct;
  rand int unsigned vstart_pct;
  rand int unsigned short_pct;
  rand int unsigned misalign_pct;
  rand int unsigned fault_pct;
  rand int unsigned weight_unit;
  rand int unsigned weight_strided;
  rand int unsigned weight_indexed;
  rand int unsigned weight_fof;
  rand int unsigned weight_whole;
  rand int unsigned weight_mask;

  // Kills and interrupts per thousand cycles, off unless a test sets them, and whether
  // killed instructions are fetched again
  int flush_pm;
  int irq_pm;
  bit refetch;

  // Instructions whose beats may come before the instruction is taken, off unless a test sets it
  int early_beat_pct;

  // Run control, set by the test
  int num_ops = 300;
  bit random_traffic = 1'b1;
  int max_cycles = 200000;
  int stall_cycles = 3000;
  int max_errors = 20;
  int progress_every = 1000;
  int reset_cycles = 4;
  int pages = 48;

  constraint c_vcu {
    instr_gap_pct inside {[0 : 50]};
    opnd_gap_pct inside {[0 : 50]};
    dispatch_gap_pct inside {[0 : 60]};
    resolve_delay_max inside {[0 : 20]};
    release_pct inside {[30 : 100]};
    retire_delay_max inside {[0 : 12]};
    event_delay_max inside {[0 : 2]};
    phantom_pct inside {[0 : 40]};
  }

  constraint c_ports {
    tlb_ready_pct inside {[40 : 100]};
    tlb_hit_pct inside {[20 : 95]};
    tlb_miss_max inside {[4 : 40]};
    mem_ready_pct inside {[30 : 100]};
  }

  constraint c_mix {
    store_pct inside {[0 : 60]};
    segment_pct inside {[0 : 40]};
    masked_pct inside {[0 : 50]};
    vstart_pct inside {[0 : 20]};
    short_pct inside {[10 : 60]};
    misalign_pct inside {[0 : 6]};
    fault_pct inside {[0 : 6]};
    weight_unit inside {[1 : 10]};
    weight_strided inside {[1 : 10]};
    weight_indexed inside {[1 : 10]};
    weight_fof inside {[0 : 6]};
    weight_whole inside {[0 : 4]};
    weight_mask inside {[0 : 4]};
  }

  function string describe();
    return $sformatf({"gaps instr %0d%% opnd %0d%% dispatch %0d%% resolve %0d release %0d%% retire %0d event %0d ",
                      "arith %0d%% tlb ready %0d%% hit %0d%% miss %0d mem %0d%% store %0d%% seg %0d%% masked %0d%% ",
                      "vstart %0d%% short %0d%% misalign %0d%% fault %0d%% mix %0d/%0d/%0d/%0d/%0d/%0d flush %0d irq %0d ",
                      "early beats %0d%%"},
                     instr_gap_pct, opnd_gap_pct, dispatch_gap_pct, resolve_delay_max, release_pct, retire_delay_max,
                     event_delay_max, phantom_pct, tlb_ready_pct, tlb_hit_pct, tlb_miss_max, mem_ready_pct,
                     store_pct, segment_pct, masked_pct, vstart_pct, short_pct, misalign_pct, fault_pct,
                     weight_unit, weight_strided, weight_indexed, weight_fof, weight_whole, weight_mask, flush_pm,
                     irq_pm, early_beat_pct);
  endfunction
endclass
