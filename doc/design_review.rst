Design review
=============

The architecture plan was read by reviewers who had no part in it and who
were given only the requirements and the plan. Each finding below was shown
with a concrete failing case, and the plan was changed before the RTL was
written. The test column names the test in ``dv/tests.list`` that would fail
on the unfixed plan. A finding whose logic is not built yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A load with vl = 7 at e32 clears elements 0 to 6, but its only group
       spans elements 0 to 7. A rule that grants only groups wholly below the
       frontier never grants it, and the load hangs. Every strip-mine tail and
       every fractional-LMUL load hits this.
     - High
     - Group g of a load is granted once min((g+1)*E, evl) <= F.
     - ``dir_short_tail``, ``random_short_vl``
   * - R2
     - An interrupt behind a resolved LMUL=8 vadd does not stop its grants,
       a partly granted load chosen as the interrupt point hangs, and a
       stream of resolved vfmaccs keeps moving the point, so acceptance has
       no bound.
     - High
     - One-cycle global grant hold, then the point is chosen from the granted
       bitmaps and frozen. Loads and stores can stop at their granted or
       released prefix.
     - Not built yet (interrupt unit)
   * - R3
     - A consumer dispatched in the cycle its chaining producer retires is
       marked live. The slot is reused by a younger instruction chained on
       the consumer, and the two wait on each other forever.
     - High
     - A consumer is live only when its producer is valid and neither retiring
       nor killed in the dispatch cycle.
     - ``dir_chain_retire``
   * - R4
     - A trim, flush or interrupt accept decided in the cycle of a dispatch
       misses the new entry, which then runs with the old vl.
     - High
     - The kill applies to the table's next state and includes a same-cycle
       dispatch inside the killed suffix.
     - ``dir_kill_dispatch_trap``, ``dir_kill_dispatch_trim``,
       ``dir_kill_dispatch_flush``
   * - R5
     - vnsrl.wi at SEW 32 and vl 4 needs lanes 0 and 1 for its destination,
       but its 64-bit sources sit in lanes 2 and 3, which stay gated.
     - High
     - The lane mask covers evl times the widest of destination, source and
       index EEW. Permute-class entries use every lane.
     - ``power_lanes``
   * - R6
     - A load resumed with vstart = 10 and vl = 8 gets no reports, its
       frontier stays at 10, it never clears, and every younger grant waits.
     - High
     - An entry is cleared when every element in [vstart, evl) has cleared,
       which holds at dispatch when vstart >= evl.
     - ``dir_resume_vstart``
   * - R7
     - vl8re8.v with vl = 0 was sized by vl, had no groups and retired at once.
       vlm.v with vl = 256 touches 32 bytes, so its frontier never reached 256.
     - High
     - Dispatch supplies evl, and every element and group rule uses it.
     - ``dir_whole_mask``
   * - R8
     - vlseg2e8 writes two registers but was tracked as one group, so it
       retired early, and a fault at segment 40 could not be expressed as one
       prefix.
     - High
     - A segment access tracks nf*EMUL groups, numbered element-group-major.
     - ``dir_segment``, ``dir_segment_fault``
   * - R9
     - A full table whose head load faults at element 200 cannot be empty 16
       cycles after the trap report while its lower groups wait on L2.
     - High
     - A decided trap or trim at the head with owed groups moves to a reserved
       slot and the table accepts dispatch behind it.
     - ``dir_reserved_slot``, ``trap_full_table``
   * - R10
     - Answers one a cycle put a trap behind k cleared arithmetic entries at
       5 + k cycles, and settling through the frontier took a fifth stage.
     - High
     - The answer port carries a cannot-trap horizon plus one event, and
       settle is computed from the bitmap.
     - ``trap_latency``, ``dir_trap_behind_arith``
   * - R11
     - A younger vadd waited about two cycles per older load for its grant,
       and a full table lost a dispatch cycle per retirement.
     - High
     - The cleared bit is computed in the bitmap stage, grants follow within
       two cycles, a slot retiring in a cycle counts as free, and the head
       retires in the cycle after its last report is registered.
     - ``dir_grant_latency``, ``commit_stall``, ``full_table``
   * - R12
     - Derived and port registers updated every cycle left about 10.6% of the
       flops enabled at idle.
     - Medium
     - Derived per-entry and port registers are enabled only on change.
     - ``power_idle``

Second review
-------------

A second reading of the plan and the requirements found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An LMUL=8 vmacc with groups 0 to 2 granted is chosen as the interrupt
       point with stop at group 3. The freeze ended at the accept, so the FU
       was granted group 3 before the kill reached it, and the group was
       accumulated twice after the handler returned.
     - High
     - The interrupted entry is granted only below its stop until it
       retires.
     - Not built yet (interrupt unit); rule in the interface specification
   * - S2
     - vmv4r.v at SEW 32 with vl = 4 covered only group 0, and vmv.x.s with
       vl = 0 had no group, so their writes met a retired entry.
     - High
     - evl = NREG*VLEN/SEW for whole-register moves, and the scalar-result
       instructions take one group whatever vl is (``GRP_SCALAR``).
     - ``dir_moves``
   * - S3
     - A load with a settled fault at element 40 was interrupted with vstart
       64, so elements 40 to 63 were never loaded and the fault was lost.
     - High
     - The stop is capped at the decided fault, and such an entry counts as
       having work left.
     - Not built yet (interrupt unit); rule in the interface specification
   * - S4
     - A store whose groups had all completed retired in the cycle an
       interrupt hold blocked its release, and its data never reached memory.
     - High
     - A store retires only once its release limit has reached its stop
       point.
     - ``dir_store_release``
   * - S5
     - With a reduction as the youngest written entry, the interrupt was
       accepted at the next entry, which a mispredicted branch then flushed.
     - High
     - When the youngest written entry cannot stop, the interrupt is accepted
       after it, with its scalar tag and the ``after`` flag.
     - Not built yet (interrupt unit); rule in the interface specification
   * - S6
     - vcompress.vm interrupted at group 3 resumed with vstart = 96, which
       RVV 1.0 makes an illegal instruction.
     - High
     - vcompress.vm and viota.m are dispatched with ``no_stop`` and are
       never stopped mid-instruction.
     - Not built yet (interrupt unit); rule in the interface specification
