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
       ``dir_drain_restart``, ``cover_flush_full_table``,
       ``cover_flush_with_trim``
     - Flushes mixed with traps, a flush in the cycle of a trap decision,
       older and younger, kill and dispatch in one cycle for each source, a
       kill during an open drain window, a flush that kills every entry of a
       full table, and a flush in the cycle of a trim decision, older and
       younger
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
     - ``dir_settled_age``, ``dir_retire_corners``, ``flags_at_stop``,
       ``dir_write_retiring``
     - The settled query against older and younger flag producers, retire
       records for every outcome, vl = 0 and slot reuse on retirement, flags
       raised in groups below, at and above a trap, trim and interrupt stop,
       and write requests for an entry in its retire cycle, for a completed
       group of the head of a full table whose slot a dispatch takes in the
       same cycle and for a trapped load that retires in its event cycle
   * - Commit stalls
     - ``commit_stall``
     - Write-grant waits and retire backpressure on a mix whose translations
       answer within three cycles, printed by the test. A stall is an FU cycle
       with a write request up and no grant, or a cycle in which a dispatch is
       refused because the table is full and its head has completed every
       group but not retired, and waits before the scalar core's horizon
       covers the entry are left out. An FU is busy in a cycle in which it
       has a request up, a group in its pipeline not yet granted, or a granted
       group whose completion is still to come.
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
     - ``irq_with_trap``, ``irq_with_flush``, ``irq_random_mix``,
       ``irq_trap_latency``, ``irq_faults_random``, ``irq_flush_storm``
     - A fault that settles in the start cycle or in a hold cycle, a trap
       flushed while the request waits, flushes in the start, hold and accept
       cycles, random traffic with interrupts, traps, trims and flushes, the
       trap and trim latency with the settling report and a flush each placed
       in every cycle from two before the start to the accept cycle, the
       worst trap latency of a random run with interrupts and faults, printed
       by the test, and flushes every cycle, every second and every third
       cycle around a request, and one flush in the start or a hold cycle
       that removes every unresolved entry, with the accept checked against
       3 cycles after the start
   * - Head after the reserved slot
     - ``irq_reserved_head``, ``irq_reserved_head_late``
     - A store that has released elements 0 and 1 after an accept killed
       the unwritten head before it, then traps at element 2 while a
       granted group is still owed, with an ALU instruction dispatched in
       the cycle of the trap event, or one cycle later, that becomes the
       head while the store holds the reserved slot. The store retires
       trapped once that group completes, and the next accept kills the
       unwritten ALU instruction. The test fails when the dispatch misses
       the event cycle or the store owes nothing by then
   * - Interrupt progress
     - ``irq_back_to_back``
     - The level raised again one cycle after every accept, or low in the
       accept cycle itself and high from the next, over a mix of loads,
       stores and arithmetic, with every instruction retired or squashed, the
       table drained and the watchdog quiet. Around the random run, directed
       cases take the progress rules one at a time: a retirement since the
       last accept, a first grant, a retirement while the level is high
       (the request starts in the next cycle) and the first request after
       reset (which kills the unwritten resolved head)
   * - Interrupt latency
     - ``irq_latency``
     - Cycles from the rise of ``i_irq_pending`` to the accept behind
       resolved arithmetic that is neither a reduction nor a memory access,
       printed by the test, which fails above 12. A request raised while the
       oldest entry is unresolved is counted from the first cycle in which it
       is resolved. Requests raised while the entry stopped by the accept
       before is outstanding are held to the same 12 cycles, and the test
       prints how many there were and the slowest of them. As information,
       the test also prints the cycles from the rise to the last retire
       record that the scalar core waits for before it takes the interrupt

The translation tracker has a bench of its own, ``tb_xlate_track``, with its
own model of the element bitmaps, the frontier and the fault record.

Memory address unit tests
-------------------------

The memory address unit has a bench of its own, ``tb_mau`` in ``dv/mau``. Its
reference model was written from the "Memory address unit" chapter of the
interface specification without the RTL. From each instruction and a page map
it computes every element's outcome (cleared, or the fault with its cause and
tval) and the ordered list of pieces with their physical block, byte mask,
element, field and last flag. The page map gives every page a random physical
page, and a page may fault for loads and stores or for stores only, with a
page fault or an access fault. The TLB model answers each request once, after
one cycle or after a random miss latency, in any order. The memory port model
applies backpressure and keeps loads in flight for 20 cycles, dropping the
data of killed tags as the load return path does. A VCU model sends the
notices by the VCU's rules: tags in order with roll-back on a kill, trap and
trim events once a fault settles, kills with their drain window, scalar
flushes of unresolved entries, interrupt accepts at the youngest entry that
has written, release updates in age order and retire records. Its instruction
and operand sources present a killed tag up to the broadcast cycle and never
after it.

The scoreboard takes reports in any order and merged. It checks that every
element in ``[vstart, f)`` is reported cleared once and the lowest fault f
once with its cause and tval, that an element above f is reported at most
once with its own outcome, and that nothing is reported for a record after its
stop notice or more than 2 cycles after its kill broadcast. It matches every
access against the next owed piece of the oldest instruction with that tag,
trimmed below a stop known in the cycle of the access, and fails an access
that passes an older instruction which still owes one, a store byte at or
above the release limit, and any access of a killed record from its broadcast
cycle on. Every test also has a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
     - What they show
   * - Review findings
     - ``mau_m1_flush_full_intake``, ``mau_m2_kill_owed_lookup``,
       ``mau_m3_segment_pages``, ``mau_m4_pmp_pages``,
       ``mau_m5_kill_load_in_flight``, ``mau_m6_gather_latency``,
       ``mau_m7_kill_mid_beats``
     - One test for each finding M1 to M7 of the design review, as named in
       its table
   * - Faults
     - ``mau_indexed_late_fault``, ``mau_fof_faults``
     - A lower indexed fault answered after a higher one, and fault-only-first
       with the fault at element 0, at a later element and below masked-off
       elements
   * - Shapes
     - ``mau_modes``, ``mau_stride``, ``mau_vstart``, ``mau_upper_addresses``
     - Every memory mode and EEW with and without segments and masks,
       negative and zero strides, vstart above 0 and at or above evl,
       addresses with bit 63 set and accesses that wrap at 2^64
   * - Ordering and queues
     - ``mau_store_release``, ``mau_full_queues``
     - A store waiting for its release with a younger load behind it, and full
       record, lookup slot and piece queues
   * - Reset and errors
     - ``mau_reset_first_cycle``, ``mau_reset_midtraffic``, ``mau_errors``
     - Reset in mid-traffic with an instruction in the first cycle after it,
       and every sticky error bit within 3 cycles
   * - Operand beats
     - ``mau_beats_after_retire``
     - A trapped indexed load that retires with beats still owed while a new
       indexed instruction takes its tag
   * - Random
     - ``mau_random_mix``, ``mau_random_kills``, ``mau_random_stress``
     - Random traffic on every port with backpressure, faults, flushes,
       interrupts and knobs that change during the run, killed instructions
       fetched again, and a slow TLB and memory port with long misses
   * - Figures
     - ``mau_fig_streaming``, ``mau_fig_strided``, ``mau_fig_first_request``,
       ``mau_fig_first_request_operands``, ``mau_fig_known_page``,
       ``mau_m6_gather_latency``, ``mau_fig_kill_cutoff``, ``mau_fig_finish``
     - The timing figures of the specification, printed by each test, which
       fails when one is missed. ``mau_fig_finish`` runs loads and segment
       shapes that hold the lookup slots long under the finish bound's
       conditions, prints how many instructions met them and the least slack
       to the bound, and fails when none met them

``tb_sys`` in ``dv/sys`` joins ``avc_vcu`` and ``avc_mau``. The VCU bench's
scalar core, functional-unit and clock-gate models drive the VCU, the MAU's
reports are the VCU's translation reports, and the VCU's notices drive the
MAU. Both scoreboards run, the MAU's following the real VCU's dispatches and
notices. The memory model returns load data 20 cycles after each access and
drops the data of killed accesses, and the load FU model completes a granted
group only once every access of its elements below the stop has returned, so
the MAU scoreboard requires every load access up to the stop. The scalar core
model holds a resumed instruction until its stopped point has retired. Every
trap and trim on the VCU's answer port must name the lowest fault that the
page map gives the instruction, with its cause and tval.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``sys_random_mix``, ``sys_faults``, ``sys_flush_irq``
     - Memory-heavy mixes with page and misalignment faults, flushes and
       interrupts
   * - ``sys_random_mem``
     - Loads and stores about three to one against arithmetic, page and
       misalignment faults, fault-only-first loads and unit-stride accesses
       that cross into a faulting page (trims and traps inside the
       instruction), resumed traps, flushes and interrupts
   * - ``sys_mem_from_zero``
     - The same mix with vstart 0 only and no resumed instruction
   * - ``sys_mem_backpressure``
     - The same mix behind a memory port ready in 10 to 25% of cycles and a
       TLB that mostly misses
   * - ``sys_reset_midtraffic``
     - The same mix with 4 to 6 resets of both blocks in mid-traffic and a
       dispatch in the first cycle after each
   * - ``sys_commit_stall``
     - The ``commit_stall`` program, run with the translation model and then,
       after a reset, through the MAU with TLB hits and a ready memory port,
       where load groups ask to write when their data returns. Both figures
       are printed side by side as information, because the target is defined
       with the translation model.

``make replay`` runs bare-metal RVV programs under QEMU and replays their
logged instruction streams and fault points into the block, which must match
the logged vstart, vl, fflags and vxsat.

Lane issue block tests
----------------------

The lane issue and chaining scoreboard has a bench of its own, ``tb_issue``
in ``dv/issue``. Its reference model was written from the "Lane issue and
chaining scoreboard" chapter of the interface specification without the RTL,
and computes every step's registers, element range and lane mask, and W and R
of every instruction, from the text alone. A dispatch source draws random
shapes over every operand use (per step at the same, half and double width,
whole group, first step only, mask, indexed, a destination per step or at the
end, segments with nf of 2 to 8 and fractional EMUL, LMUL 1/8 to 8, EEW 8 to
64, vstart above 0 and at or above evl). A VCU model retires in order once
every kept step has completed, sends the retire record a cycle later and
dispatches into the retiring slot in the same cycle, kills a youngest suffix
with its drain window, and sends trap, trim and interrupt stops at legal
points. Five FU models take steps under random ready, complete them after
random latency in any order and drop what the notices remove. A register file
model answers the read port, and an MAU model takes beats under random ready.

The scoreboard checks every cycle that each step of each surviving
instruction is presented exactly once and in order, that each FU keeps
program order, that no step is presented while a read-after-write,
write-after-write or write-after-read hold exists against an older
instruction, the step's fields and lane mask, the notice cutoffs, the order,
registers and data of the operand reads and beats (a beat must carry the
value its register held once every older writer had completed), the payload
stability of both handshakes and the sticky error bits. The specification
gives no cycle figure for an operand read, so the bench applies its own
liveness bound of 16 cycles to the next owed read while no older write of its
register is outstanding and a beat buffer entry is free. A discarded beat
counts as holding its entry until the beats ahead of it have left.

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
     - What they show
   * - Random traffic
     - ``smoke``, ``random_mix``, ``random_memory``, ``random_latency``
     - Every operand use with random FU ready, completion latency and
       out-of-order completion, memory instructions with mask and index
       reads
   * - Notices
     - ``random_kills``, ``kill_staged``, ``random_stops``,
       ``stop_presented``, ``stop_at_vstart``, ``retire_redispatch``,
       ``stray_notices``
     - Kills of a suffix and of the staged dispatch, trap, trim and interrupt
       stops, presented steps at a stop, stops at a vstart inside a group,
       retire records with a dispatch into the retiring slot, and notices
       that name nothing in the block
   * - Holds
     - ``hold_kinds``
     - Every FU held on each hold kind, and released
   * - Reset
     - ``reset_midtraffic``, ``reset_first_cycle``
     - Reset under traffic, nothing presented in reset, and a dispatch in the
       first cycle after it
   * - Errors
     - ``err_cpl_free``, ``err_cpl_reg``, ``err_shape``, ``err_replace``,
       ``err_job_overflow``, ``random_malformed``, ``malformed_hold``,
       ``malformed_index_wrap``
     - Each error bit, misaligned and overflowing register groups that are
       still sequenced, the registers a malformed shape holds, and a younger
       write of v0 held until a malformed indexed store has made its wrapped
       index read of v0
   * - Dropped operand jobs
     - ``ring_young_drop``, ``ring_young_drop_ready``, ``replace_youngest``,
       ``replace_middle``, ``replace_runs``, ``replace_throttle``,
       ``replace_full_tail``, ``replace_full_middle``, ``random_drops``,
       ``random_drops_full``, ``hole_replace_owing``,
       ``hole_replace_stray_kill``, ``hole_stray_kill``, ``hole_long_hold``,
       ``ring_stray_kill``, ``depth_replace_storm``, ``depth_hole_wait``
     - Memory instructions that owe reads behind a held or slow operand port,
       dropped by replacing dispatches with no retire record or with a record
       of another scalar tag, or by a kill of the dispatch into their slot
       with a record of another scalar tag, singly, in runs and next to
       kills, at every position of the job ring, with new memory
       instructions right behind the drops and while the ring wraps. Kills
       of the youngest one to four owing instructions beside a retire record
       of the oldest killed one's tag and another scalar tag, which names no
       instruction, at every ring position over two laps. New
       instructions fill the ring up to the job depth, which dropped
       instructions must not count towards, also when the replacing dispatch
       owes reads itself, when a kill of a free tag comes in the replacement
       or joining cycle, and when drops go on far past the job depth while
       reads are blocked. The wait of a read behind runs of 4 to 16 dropped
       instructions is printed.
   * - Job depth at a last read
     - ``depth_last_read``
     - A memory instruction that joins in the cycle of the oldest owing
       instruction's last read, one cycle earlier and one later, with
       ``JOB_DEPTH`` instructions owing reads
   * - Figures
     - ``fig_stream``, ``fig_dispatch``, ``fig_completion``, ``fig_war``,
       ``fig_kill``, ``power_idle``
     - One step per FU per cycle on all five FUs and one beat a cycle, the
       three latency figures, the kill cutoff, and the flops enabled after 32
       idle cycles

Note that the random source draws every malformed index range at v16, so
``malformed_index_wrap`` is the only test whose index range wraps onto v0.
That test drives the operand ready from a fixed pattern, high in 3 of every 10
cycles, so that its wrapped read is made late on every seed.

The bench that joins the blocks, ``tb_sys``, runs the VCU, the MAU and the
issue block together. FU models take their steps from the issue block, read
a register file model in the cycle after they take a step, compute simple
integer functions only in the lanes that the step names, write after the
VCU's grant and report completion after the write. Loads take their data from
the memory model, stores go through the MAU, and the issue block's operand
beats go to the MAU. At the end the register file and the memory are compared
with a sequential model of the same program, so a hazard shows as wrong
data.

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
     - What they show
   * - Programs
     - ``sys_chain``, ``sys_widen_narrow``, ``sys_reduce``, ``sys_gather``,
       ``sys_slide``, ``sys_compress``, ``sys_compare_short``,
       ``sys_segment``, ``sys_indexed``
     - Dependent chains across all five FUs, widening and narrowing,
       reductions, gathers, slides, compress, compares at short vl, segment
       loads and stores, and indexed accesses whose index comes from a
       preceding arithmetic instruction
   * - Stops and reset
     - ``sys_stops``, ``sys_trap_at_vstart``, ``sys_reset_traffic``
     - Traps, trims and interrupts in mid-chain, a trap at a resumed vstart,
       and reset under traffic
   * - Review findings
     - ``sys_review_i1`` to ``sys_review_i4``
     - The lane issue block review (``design_review.rst``)

Coverage
--------

``make coverage`` builds every bench in Verilator with line and user
coverage, runs every row of ``dv/tests.list`` on the same seeds as ``make
test``, merges the data and scores the RTL. Only the files of
``rtl/avc_vcu.f``, ``rtl/avc_mau.f`` and ``rtl/avc_issue.f`` count, without
their packages, so testbench code never adds to the figures. The three blocks
are scored apart, and the clock-gate wrapper counts with the VCU. The target
fails when a test fails, when a block has no data, when fewer than 90% of the
lines or of the branches of the VCU or the MAU are hit, or when any cover
point below is never hit. The lane issue block's figures are printed but not
yet held to the goal, because reaching it is part of that block's closure. It prints every
missed cover point by name. A branch is
one arm of an ``if`` or of a ``?:``. Lines and branches count once per source
line, however many instances of the module there are. You can find the sources
annotated with their counts in ``build/coverage/annotated``. The README gives
the figures.

Exclusions
~~~~~~~~~~

The target reads its exclusions from ``dv/coverage_exclusions.tsv``. Each row
names the text of its line. The target fails when a row no longer matches its
line, and when a test reaches an excluded line or branch, because its reason
then no longer holds.

.. list-table::
   :header-rows: 1

   * - File
     - Excluded
     - Reason
   * - ``avc_intake.sv``
     - ``if`` arm of the negative shift
     - Only the VLEN = 32 proof build has an EEW wider than VLEN / 8, so at
       full size the shift is never negative
   * - ``avc_write_grant.sv``
     - ``if`` arm of the negative shift
     - As above
   * - ``avc_irq_ctrl.sv``
     - ``if`` arm of the negative shift
     - As above
   * - ``avc_squash.sv``
     - ``if`` arm and line of an assertion helper
     - Assertion helper outside synthesis, reached only when
       ``a_kill_suffix`` fails

Cover points
~~~~~~~~~~~~

The cover points are covergroups of the testbench. They are sampled every
cycle from the ports and from what the testbench dispatched under each VCU
tag. Only the reserved slot and a flush that suppresses an event are taken
from the reference model, because no port shows them. Verilator ignores
``binsof``, so every cross is written over bins that can all occur, and a
combination that the interface specification rules out has no bin.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - Retire outcome by op class
     - Complete and interrupted for each of the five op classes, trapped for
       loads and stores, and trimmed for loads
   * - Memory access by fault
     - Unit-stride, strided, indexed, fault-only-first, whole-register, mask
       and segment accesses, each retiring trapped or trimmed and retiring
       complete
   * - Kill sources
     - A trap, a trim, a flush and an interrupt accept alone, a trap and a
       flush, a trim and a flush, and an accept and a flush in one cycle, a
       flush older than M in the cycle of M's decision, a kill while the drain
       window is open, and an interrupt pending in the cycle of a trap or trim
       decision
   * - Kill and dispatch in one cycle
     - The dispatched instruction killed by a trap, a trim or a flush
   * - Table
     - Empty and full, each with a dispatch, and the reserved slot held
       during a dispatch
   * - Drain window
     - A completion report, a translation report and a write request for a
       killed tag inside the window
   * - vstart at or above vl
     - vstart equal to a nonzero vl and vstart above vl for each op class,
       and a resume after a trap with vstart at or above vl
   * - Faults
     - A fault below one reported in an earlier cycle, for an indexed access
       and for any other, and a fault-only-first fault at element 0 and at a
       later element
   * - Interrupt point
     - An empty table, and a reduction, another ``no_stop`` instruction, a
       load, a store and an arithmetic instruction of more than one element
       group at the point
   * - Clock-enable handshake
     - Each phase of the handshake (both low, request alone, both high,
       acknowledge alone) for an FU and for a lane that a waiting dispatch
       needs
   * - Reset in mid-handshake
     - A reset after a cycle in which a request was rising, running or falling
   * - Settled query
     - ``o_flagq_settled`` high and low in the cycle after a query

No trap or trim is decided in the accept cycle of an interrupt, so an accept
never shares a cycle with a decision. The pair is covered by a request pending
in the decision cycle and by decisions in the hold cycles, which supersede the
request. Dispatch is held from the first hold
cycle to the accept cycle, so an accept never meets a dispatch.


Memory address unit cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The MAU bench samples its covergroups (``dv/mau/mau_coverage.svh``) every
cycle, before its models take the cycle in. Shapes, faults, answer order,
cutoffs and error bits come from the ports and the bench's own instructions.
Full records, full lookup slots, the piece queue's occupancy and a piece that
joins a slot of its own instruction show at no port, so ``tb_mau`` reads them
inside the design by hierarchical reference. ``tb_sys`` samples the same
covergroups without those internal events.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - Shape
     - Unit-stride, strided, indexed and fault-only-first accesses, by EEW 8,
       16, 32 and 64, with and without segments (32 bins)
   * - Whole-register and mask accesses
     - Whole-register accesses by EEW, and mask loads and stores
   * - Mask
     - Masked and unmasked for each of the four modes above, and the index
       EEW of indexed accesses
   * - Fault by piece kind
     - A contiguous, an element and a segment piece, each with the lowest
       fault a page fault, an access fault or a misaligned element
   * - Segment across two pages
     - The lowest faulting segment spans two pages, and its first page faults,
       or only its second
   * - Lookup slot
     - A piece joins a slot of its own instruction whose answer is pending,
       and one whose answer is in
   * - TLB answer order
     - An answer for the oldest owed request, and one that passes an older
       owed request
   * - Cutoff with pieces queued
     - A trap, a trim, an interrupt accept and a kill broadcast, each while
       the piece queue holds a piece
   * - Store release
     - A store whose next piece waits for its release limit, alone and with a
       younger load that still owes an access
   * - Full
     - All records, all lookup slots and the whole piece queue in use
   * - Error bits
     - Each of the four sticky error bits as it rises

Lane issue block cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane issue bench samples its covergroups (``dv/issue/issue_coverage.svh``)
from the ports and from its own instructions. They cover each operand kind
at each EEW, widening and narrowing kinds at their narrow EEW, register counts,
masked instructions, vstart above 0 and instructions with no steps (``shape``),
segment loads and stores for nf of 2 to 8 and each field size (``segment``),
each notice (``notice``), every FU held on each hold kind it can meet
(``hold``), each operand use including the mask, index reads and each
destination kind (``use``), each stop kind crossed with its effect (drops
every step, keeps steps, keeps a group with nothing to write) (``stop``),
replacing dispatches with and without a retire record, kills that find a
waiting step, operand reads held by a write, all five FUs issuing in one
cycle, ignored notices, stops of the dispatch stage and malformed shapes
(``event``), and each error bit (``error``).

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
``rtl/`` under ``build/mutants/`` and runs the row's tests on it. A row is
killed when one of its tests fails, including by the cycle watchdog. A build
error, a crash or a wall-clock time-out kills nothing. You can run single rows
with ``make mutants MUTANT_FLAGS="m47 m55"``. Each block may waive at most two
survivors, each with its reason in the row.

A row whose note says "proved equivalent" is proved instead of simulated. The
usual proof is the Yosys equivalence engine on the single module, which reads
``avc_pkg``, ``avc_mau_pkg`` for a MAU file, the clock gate and the row's
file. A file of the lane issue block reads instead the packages and the clock
gate of ``rtl/avc_issue.f`` and its own file. The block's top, ``avc_issue``,
reads every unit of that list too, because its outputs depend on them. The
engine did not finish within 30 minutes on the whole flattened block, so a row
of the top gets a miter in which every register of the two copies is cut into
an input that both share and an output for its next value. Identical logic
then merges, and one SAT proof must show that every output and every next
value agree in every state, reachable or not. This method was checked on a
copy with a deliberate test bug that drops ``i_opnd_ready`` from the top's
``opnd_ready``, which ``tb_issue:smoke`` kills and for which the proof fails
with a counterexample. A changed
reset value cannot pass that proof, because the two reset states differ, so a
row whose note says "proved equivalent from reset" gets a miter of the original
and the mutated module instead. Both copies start from one shared state with
reset low, then see the same inputs, including later resets, with
``i_test_en`` held low. SymbiYosys proves by k-induction to depth 3 that every
output and every register is equal in every cycle, except the mutated
register in the cycle after a reset. A failed base case or induction step, an
error or a time-out (30 minutes) fails the row. The method was checked on a
copy with a deliberate test bug, the reset value of the walk's ``busy_r``
changed to 1, for which the base case fails on the outputs in the cycle after
reset.

The lane issue block's first 30 rows were drawn with ``mutate.py draw`` across
its six files before any run. Two rows (``m71``, ``m74``) left the table because
they do not build. Of the 28 that remain, 23 were killed by the ``tb_issue``
tests of their first run. ``m78``, ``m86``, ``m87`` and ``m98`` survived every
test of that run. Each faults the reclaiming of the holes that dropped
operand jobs leave at the young end of the job ring, at a ring position that
the random tests rarely reached, so the directed ``ring_young_drop``, the
``replace_*`` tests and ``random_drops`` were written for them from the
specification. ``ring_young_drop`` seed 60 killed all four. Once the ring
closed the places of replaced instructions at once, no test left a run of
holes at the young end and the four survived again. Such a run is still left
by a kill of the youngest instructions beside a retire record that names the
oldest killed tag with another scalar tag, so ``ring_stray_kill`` was written
for them from the specification, and its seed 90 kills all four. Eight more
rows (``m104`` to ``m111``) were drawn from the operand unit with the ring that
closes dropped places, before any run, and all eight are killed. ``m72``, which
drops ``i_rst_n`` from the top's ``o_rf_read_valid``, survives every test and
is proved equivalent, because the operand unit already holds its read valid
low in reset. ``make mutants`` and ``make ci`` run every row of the table.

The memory address unit's 24 rows were drawn with ``mutate.py draw`` before
any run: 21 lines across the MAU files and 3 more from the operand unit, which
the first draw missed. Two rows left the table because they do not build. Of
the 22 that remain, 19 are killed. Six of these survived the test first named
for them and are killed by another test of the MAU benches. One of them is
``mau_upper_addresses``, written for ``m57`` from the address rule of the
specification. The reset values of ``m55`` (lookup translation) and
``m67`` (operand unit) are never read, so both rows are waived. ``m47`` (the
walk's reset value of ``gen_first_r``) survives every test of ``tb_mau``,
``tb_mau_walk`` and ``tb_mau_report`` and is proved equivalent from reset. The
register is read only while the walk is busy, and the first cycle after reset,
in which the walk is idle, rewrites it.

Rows have left the table because they did not build or because their line
had changed, and no row's fault has been rewritten. Rows that do not build
left at their first run: ``m18`` and ``m22`` of the VCU's intake and
``m40`` of its retirement unit (a zero assigned to an enumerated field), ``m28`` of the
operation table (an inverted size check that stops elaboration), ``m46`` of
the interrupt unit and ``m59`` of the MAU's report unit (an enumeration value
made equal to another), ``m46`` of the MAU's records and ``m71`` of the lane
issue table (a ``<=`` turned into ``<``, which leaves an expression as a
statement) and ``m74`` of the lane issue operand unit (an unbalanced
bracket). The draw numbers a new row after the highest row present, so
``m40`` and ``m46`` have each named two rows. ``m07`` and ``m12`` of the write
grant and ``m21`` of the completion tracker left after they had been killed,
because their lines were rewritten, and four rows (``m35`` to ``m38``) were
drawn to replace them and ``m28``. ``m64`` left when its statement moved and
came back on its new line.

Each of these faults was later applied to the line that now does the same
job and built with the simulator and lint. Only ``m22``'s fault builds on
today's line, the EEW thermometer of the intake, so it is back as ``m100``,
which ``tb:power_idle`` seed 2 kills. The other do-not-build rows still fail
to build. ``m07`` and ``m21`` had lost their lines only to a change of
spacing and ``m12``'s line now tests one bit per entry, so their faults are
back as ``m101``, ``m102`` and ``m103``. ``tb:random_mix`` seed 1 kills all
three.
