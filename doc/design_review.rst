Design review
=============

The architecture plan was read by reviewers who had no part in it and who
were given only the requirements and the plan. Each finding below was shown
with a concrete failing case, and the plan was changed before the RTL was
written. The test column names the test in ``dv/tests.list`` that would fail
on the unfixed plan.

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
     - A global hold of grants and releases while the point is chosen from
       the granted bitmaps and accepted. Loads and stores can stop at their
       granted or released prefix.
     - ``irq_behind_long_vadd``, ``irq_behind_partial_load``,
       ``irq_behind_vfmacc_stream``, ``irq_latency``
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
       dispatch inside the killed suffix. An interrupt accept holds dispatch
       from its first hold cycle to its accept cycle.
     - ``dir_kill_dispatch_trap``, ``dir_kill_dispatch_trim``,
       ``dir_kill_dispatch_flush``, ``irq_empty_table``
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
     - ``irq_vmacc_stop``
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
     - A request waits while a trap or trim event is outstanding, so the
       load retires trapped with vstart 40 before any point is chosen. The
       earlier fix, a stop capped at the decided fault, is no longer needed.
     - ``irq_load_trap_first``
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
     - ``irq_reduction_after``
   * - S6
     - vcompress.vm interrupted at group 3 resumed with vstart = 96, which
       RVV 1.0 makes an illegal instruction.
     - High
     - vcompress.vm and viota.m are dispatched with ``no_stop`` and are
       never stopped mid-instruction.
     - ``irq_no_stop``

Interrupt design review
-----------------------

The interrupt rules of the interface specification were read, against the
requirements, by a reviewer who had no part in them. The findings below were
each shown with a case worked cycle by cycle. I3 and I5 were fixed after the
first release (F3 and F1 below), and I2 stands in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - The specification did not say when the scalar core commits a vector
       instruction, nor that it must not take an interrupt on its own while
       a resolved entry is in flight. Either reading ran a scalar
       instruction twice or let a resolved entry write past the point.
     - High
     - The scalar core commits on the retire record and, while any vector
       instruction is in flight, takes interrupts only through the block.
     - ``irq_random_mix``, whose scalar model commits on retire records
   * - I2
     - An arithmetic head with eight slow groups, then a load whose trap is
       decided before the request: the request waits for the load to
       retire, which follows the whole arithmetic entry, far beyond 12
       cycles.
     - High
     - None in this release. Stopping inside the older arithmetic entry
       would make the scalar core withdraw a trap it has already been sent.
       Listed as a known issue.
     - None
   * - I3
     - Flushes that each kill one entry, arriving every third cycle, cancel
       every request in its hold cycles, so the accept is delayed without
       bound and releases and dispatch are held meanwhile.
     - Medium
     - None in the first release. Fixed by F3.
     - ``irq_flush_storm``
   * - I4
     - The arming rule read as armed only in the cycle after a low level,
       which hangs a request that first meets an outstanding event, and the
       scalar core was not bound to lower the level after every accept.
     - Medium
     - Arming is sticky until the next accept, and the scalar core lowers
       the level for at least one cycle after every accept.
     - ``irq_empty_table``, ``irq_with_trap``
   * - I5
     - A request cancelled by a flush in its second hold cycle holds a trap
       decision for two cycles, so the trap report comes 6 cycles after the
       settling report instead of 4.
     - Medium
     - None in the first release. Fixed by F1.
     - ``irq_trap_latency``
   * - I6
     - The accept answers the stopped entry ahead of an older arithmetic
       entry that the cannot-trap horizon has not reached yet.
     - Low
     - Older entries are still answered in order on the horizon, which may
       pass the stopped entry's tag but never names it.
     - ``irq_random_mix``
   * - I7
     - After an idle accept, an instruction waiting at dispatch was accepted
       in the next cycle and ran both before and after the handler.
     - Low
     - From the cycle after the accept the scalar core dispatches nothing
       younger than the point until it has taken the interrupt.
     - ``irq_empty_table``
   * - I8
     - The accept's vstart of an idle accept (0) could be written into the
       vstart CSR over a value set by software.
     - Low
     - The vstart CSR is written from retire records only, so an ``after``
       or ``idle`` accept leaves it as it is.
     - Specification only
   * - I9
     - The scalar core could not tell whether lowering the level before the
       accept cancelled a request.
     - Low
     - The level is held until the accept, and a request under way ends in
       an accept even if the level falls early.
     - ``irq_empty_table``

Interrupt and tag rework
------------------------

The cases below were found after the first release, F4 to F6 by the formal
proof work on the reduced build. Each changed the interface specification
and the RTL as shown.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A load's fault settles in the second hold cycle of a request that a
       flush then cancels. The decision is held for two cycles and the trap
       report comes 6 cycles after the settling report instead of 4. The
       specification hid this behind a sentence that stretched every latency
       budget by the three cycles of a request.
     - High
     - Trap and trim decisions are never held. A decision in the start cycle
       stops the start, and one in a hold cycle supersedes the request, which
       starts again once the decided entry has retired. No decision is made
       in the accept cycle, where every entry that could be decided is killed
       or stopped at or below its fault. The stretching sentence is gone.
     - ``irq_trap_latency``, ``irq_faults_random``, ``flags_at_stop``
   * - F2
     - A scalar core that raises the level again as soon as it may: a head
       store that has released nothing is killed by each accept as the point,
       dispatched again after the handler and killed by the next accept. The
       table never drains. The testbench's scalar model hid this by waiting
       for a retirement after every accept.
     - High
     - A progress condition in the start rule. An accept kills the oldest
       entry only when an entry has retired since the previous accept, and
       it places the point after a resolved arithmetic head that has not
       written, so the accept behind arithmetic still comes 3 cycles after
       the rise. The scalar core no longer waits for anything but one low
       cycle after the accept.
     - ``irq_back_to_back``
   * - F3
     - Flushes that each kill one entry, arriving every third cycle, cancel
       every request in its hold cycles, so the accept never comes while
       releases and dispatch are held.
     - Medium
     - A flush no longer cancels a request. It never removes a written entry
       or one older than it, and when no entry has written and it removes the
       head, the accept is ``idle``. The accept comes 3 cycles after the start
       whatever flushes arrive.
     - ``irq_flush_storm``
   * - F4
     - In the reduced build, where tags keep 4 bits for 4 entries, the
       completion tracker matched a report with tag 5 to entry 1 by its low
       bits while the flag merger compared the whole tag and dropped it, so
       the entry could retire without that group's flags.
     - Low
     - Every unit compares the whole tag. A tag of ``NUM_ENTRIES`` or more
       names no entry and is handled as a report for a free entry.
     - ``make formal`` on the reduced build, ``flags_at_stop`` at full size
   * - F5
     - An FU repeats a write request for a completed group in the cycle its
       entry retires. The request was granted, and the write reached a slot
       that was handed to a new instruction in the same cycle.
     - Medium
     - No request is granted for an entry that has completed every group it
       owes, which includes every entry in its retire cycle, and a request
       for a completed group sets the new sticky error bit
       ``ERR_WRITE_DONE``.
     - ``dir_write_retiring``
   * - F6
     - Found by the formal idle proof. A head store of one element waits for
       its release behind an integer instruction that has written. The level
       rises again in the cycle after each accept, and every request starts
       at once because the younger entry has written. Releases are held in
       every start, hold and accept cycle, so the store never releases and
       no entry retires.
     - High
     - The write that meets the progress condition must be the oldest
       entry's own, after the last accept that was not ``idle``. Until the
       head writes or an entry retires, no request starts behind a memory
       head, so its release is picked. A resolved arithmetic head still gets
       the accept 3 cycles after the rise.
     - ``irq_back_to_back``, ``make formal`` (``idle``)

Memory address unit review
--------------------------

The plan of the memory address unit was read, with the requirements, the
VCU's plan and its interface specification, by a reviewer who had no part in
it. Each finding below was shown with a concrete case, and the plan was
changed before the RTL was written. The tests are part of the unit's own
testbench (``tb_mau``) and run in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Load K (tag 5) waits at a full intake and a flush kills it. After the
       drain window tag 5 goes to load N, and the intake then takes K, which
       clears N's elements and hides N's fault.
     - High
     - The instruction and operand sources drop killed tags from the cycle
       after the broadcast, and the intake drops an instruction whose tag is
       killed in the transfer cycle or in the open drain window.
     - ``mau_m1_flush_full_intake``
   * - M2
     - Killed load L (tag 5) keeps its record while a TLB answer is owed,
       and tag 5 goes to store S. A release for tag 5 lands on L's dead
       record, S never issues and the in-order queue hangs.
     - High
     - Every notice applies to the one record of its tag that is neither
       retired nor dead, which an assertion checks, and a retire record
       applies before a kill in the same cycle.
     - ``mau_m2_kill_owed_lookup``
   * - M3
     - vlseg4e32 at 0x1FF8 spans two pages. The upper page answers first
       with an access fault and the lower one later with a page fault, and
       segment 0 was reported with cause 5 and tval 0x2000 instead of cause
       13 and tval 0x1FF8.
     - High
     - A segment that starts in an earlier piece is reported only when all
       its pieces are known, with the cause and tval of its lowest faulting
       piece in address order.
     - ``mau_m3_segment_pages``
   * - M4
     - A PMP boundary at 0x8000_1FC0 inside a page. One answer per page
       either traps vle32ff at 0x8000_1F80 at element 0 or loads elements 16
       to 31 from denied addresses.
     - High
     - The platform's PMP and PMA granularity must be 4 KiB (G = 10), so the
       TLB answers for the whole page.
     - ``mau_m4_pmp_pages``
   * - M5
     - Load K (tag 5) issues an access and is then killed, and tag 5 goes to
       load N. K's data returns about 20 cycles later under tag 5 and is
       written into N's register.
     - High
     - The access carries its record index, nothing issues for a killed
       record from the broadcast cycle on, and the load return path applies
       the broadcast to its accesses in flight.
     - ``mau_m5_kill_load_in_flight``
   * - M6
     - A response completes eight gathered elements that alternate with
       another page, so they cannot merge and the last report leaves at
       t + 5, not by t + 2.
     - Medium
     - The figure is the first two reports by t + 2 and two a cycle after.
     - ``mau_m6_gather_latency``
   * - M7
     - Beats of a killed indexed instruction still arrive in the drain
       window and set a false error or hang an operand unit that waits for
       them, and a walk stopped at a fault leaves its beats behind.
     - Medium
     - Beats of a tag killed in the open window are dropped silently, no
       unit waits for a killed record's beats, and beats of a stopped walk
       are taken and discarded.
     - ``mau_m7_kill_mid_beats``

Lane issue block review
-----------------------

The plan of the lane issue and chaining scoreboard was read, with the
requirements, the VCU and MAU plans and the VCU package, by a reviewer who had
no part in it. Each finding below was shown with a concrete case and the plans
were changed before the RTL was written. The tests run in the bench that
joins the three blocks (``tb_sys``), where the FU models compute on register
values and the final register file and memory are compared with a sequential
model of the program, so a fault shows as wrong data.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - ``vlseg3e8.v v8`` at m1 counted nf*EMUL = 3 registers and required a
       base that is a multiple of 3, so the dispatch was flagged and dropped,
       and the table hung on an instruction the VCU had accepted.
       ``vlseg4e8.v v4`` at mf2 put fields 2 and 3 in the wrong registers, so
       a following ``vadd.vv v10, v6, v7`` read v6 and v7 before the load
       wrote them.
     - High
     - A segment has nf fields of G = max(EMUL, 1) registers, field f of
       group g is base + f*G + g, the base is aligned to G, and dispatch
       sends G. A malformed shape sets an error bit and is still sequenced.
     - ``sys_review_i1`` (nf = 3, 5 and 7 and fractional EMUL, with
       dependent readers of every field)
   * - I2
     - ``vnsrl.wi v1, v2, 0`` at e8 with vl = 8 took its lane mask from the
       destination range (lane 0), but source elements 4 to 7 at EEW 16 lie
       in lane 1, so destination elements 4 to 7 came out wrong. The same
       held for ``vrgather.vi`` at e64 with vl = 1 and for ``vmseq`` at e8 m4
       with vl = 72 (result bits 64 to 71 in lane 1).
     - High
     - The lane mask is the union over the destination, every per-step
       source at its own EEW and the mask-result bits. Whole-group sources
       and the permute unit use every lane.
     - ``sys_review_i2`` (short-vl narrowing, widening, gather, slide,
       compress and compare, checked on data with the FU models computing
       only in the lanes a step names)
   * - I3
     - Eight stores waiting for release filled the MAU's records. The mask
       beat of masked load L9 reached the MAU before L9 did, was taken as
       unexpected and dropped, and L9's walk later waited for it forever, so
       every younger grant stayed blocked.
     - High
     - The MAU keeps its operand ready low while no record owes a beat,
       except for a beat of a tag killed in the current drain window, which
       it takes and drops.
     - ``sys_review_i3``, and in the MAU's own bench ``mau_i3_early_beats``,
       ``mau_i3_killed_beat``, ``mau_i3_hold_early_beat`` and
       ``mau_i3_kill_cycle_ready``
   * - I4
     - The VCU plan said that an interrupted point P is killed in the FUs
       once its lower groups complete. Killing a store whose released pieces
       below the stop still wait behind memory backpressure would make the
       MAU drop them, so bytes below the resume point would never be written.
       The released VCU kills only the entries younger than P, so the fault
       was in the plan's wording.
     - High (plan)
     - P is never killed. Its work at or above S is dropped on the accept
       notice, and it retires interrupted once its groups below S complete.
     - ``sys_review_i4`` (an interrupt that stops an LMUL = 8 store with
       released pieces queued behind memory backpressure; every byte below S
       is checked in memory, and none at or above it is written)
