Test plan
=========

Every test runs under the simulator from a random two-state start of the
design, on the fixed seeds listed in ``dv/tests.list``, with the design's
assertions on. The top-level tests share one transaction-level reference model
that was written from the interface specification alone. It checks every
answer, kill, grant, release and retire record, and the three invariants:
every dispatched instruction retires or is squashed exactly once and in order,
no store element at or past a trap point is released and no younger write is
granted ahead of an unresolved older memory entry, and the accrued flags equal
the OR over the retired element groups. A test passes when the simulator exits
0 and the log ends with ``TEST PASSED``.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
     - What they show
   * - Main path
     - ``random_mix``, ``random_short_vl``, ``full_table``
     - Random traffic on all five FUs with backpressure, short tails and
       fractional LMUL, and a full table with dispatch on retirement
   * - Reset
     - ``reset_midtraffic``
     - Reset under traffic several times, no transfer during reset, outputs
       low, and a dispatch in the first cycle after reset
   * - Group ranges
     - ``dir_short_tail``, ``dir_resume_vstart``, ``dir_resume_vstart_ge_vl``,
       ``dir_whole_mask``, ``dir_segment``, ``dir_moves``
     - Short tails at each EEW, vstart above zero and at or above vl for every
       class, whole-register and mask accesses with vl = 0, short and full,
       segment accesses, whole-register and scalar-result moves
   * - Grants and release
     - ``dir_grant_latency``, ``dir_store_release``, ``dir_chain_retire``
     - Grant within two cycles of the clearing report, stores retiring only
       after their release, and a chained consumer dispatched as its producer
       retires on a full table
   * - Faults and answers
     - ``random_faults``, ``dir_lower_fault_later``, ``dir_fof_zero_vs_later``,
       ``trap_latency``, ``dir_trap_behind_arith``
     - Faults on every memory mode, a lower fault after a higher one,
       fault-only-first at element 0, at a later element and at vstart, and
       the trap latency, printed by the test
   * - Stop point
     - ``dir_segment_fault``, ``dir_store_trap_release``
     - Per-field stop of a segment access, the element limit, and release
       below the trap point
   * - Kills and recovery
     - ``random_flush``, ``dir_flush_with_trap_older``,
       ``dir_flush_with_trap_younger``, ``dir_kill_dispatch_trap``,
       ``dir_kill_dispatch_trim``, ``dir_kill_dispatch_flush``,
       ``dir_drain_restart``
     - Flushes mixed with traps, a flush in the cycle of a trap decision,
       older and younger, kill and dispatch in one cycle for each source, and
       a kill during an open drain window
   * - Reserved slot
     - ``trap_full_table``, ``dir_reserved_slot``
     - A trap at the head of a full table with lower groups in flight, the
       empty-table latency printed by the test, a second decided trap waiting
       at the head, and grants held behind the reserved entry
   * - Protocol errors
     - ``dir_protocol_errors``, ``dir_segment_range``
     - Every sticky error bit, with the other entries unaffected, and segment
       accesses past group 7
   * - Flags and retirement
     - ``dir_settled_age``, ``dir_retire_corners``
     - The settled query against older and younger flag producers, and retire
       records for every outcome, vl = 0 and slot reuse on retirement
   * - Commit stalls
     - ``commit_stall``
     - Write-grant waits and retire backpressure on a mix whose translations
       answer within three cycles, printed by the test
   * - Model counterexamples
     - ``dir_model_stop_grant``, ``dir_model_horizon_pullback``,
       ``dir_model_report_above_fault``, ``dir_model_store_order``,
       ``dir_model_withdraw``
     - One test for each counterexample that the Murphi models found
   * - Clock enables
     - ``power_idle``, ``power_wake``, ``power_lanes``, ``power_reset``,
       ``power_errors``
     - Every request low and the enabled-flop figure after 32 idle cycles,
       wake-hint timing, lanes for narrowing, gather and indexed instructions
       at short vl after idle, reset in mid-handshake, and illegal
       acknowledges
   * - Interrupt requests
     - ``irq_behind_reduction``, ``irq_behind_long_vadd``,
       ``irq_behind_partial_load``, ``irq_behind_vfmacc_stream``,
       ``irq_empty_table``, ``irq_reset``, ``irq_horizon_forget``
     - The accept three cycles after the rise behind each kind of
       instruction and with an empty table, arming only after a low level,
       a level lowered during the hold, reset with the level high, and
       reused tags that wait for a new horizon after the accept
   * - Interrupt points
     - ``irq_vmacc_stop``, ``irq_load_trap_first``, ``irq_reduction_after``,
       ``irq_no_stop``, ``irq_store_point``, ``irq_segment_point``
     - An LMUL=8 vmacc stopped after group 2 while group 2 is outstanding,
       a load with a decided fault at 40 that retires trapped before the
       request starts, a reduction accepted with the after flag,
       ``vcompress.vm`` and ``viota.m`` never stopped, stores stopped at
       their release limit and segment accesses at an element group, with
       the owed groups, the reserved slot and the retire record
   * - Interrupts with traps and flushes
     - ``irq_with_trap``, ``irq_with_flush``, ``irq_random_mix``
     - A fault that settles in the start cycle or in a hold cycle, a trap
       flushed while the request waits, flushes in the start, hold and accept
       cycles, and random traffic with interrupts, traps, trims and flushes
   * - Interrupt latency
     - ``irq_latency``
     - Cycles from the rise of ``i_irq_pending`` to the accept behind
       arithmetic that is neither a reduction nor a memory access, printed by
       the test, which fails above 12

The translation tracker has a bench of its own, ``tb_xlate_track``, with its
own model of the element bitmaps, the frontier and the fault record.

``make replay`` runs bare-metal RVV programs under QEMU and replays their
logged instruction streams and fault points into the block, which must match
the logged vstart, vl, fflags and vxsat.
