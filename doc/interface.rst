Andradite-VCU interface
=======================

Andradite-VCU (``avc_vcu``) is the commit logic of a four-lane RISC-V vector
unit with VLEN = 256. It holds up to 16 vector instructions between dispatch
from the scalar core and retirement, and decides for each one whether it traps,
trims vl or completes. The functional units (FUs), the load-store unit (LSU)
and the clock-gate controller sit outside it and talk to it through the ports
below. This document gives everything that can be seen at those ports, so that
you can build a model of the block from it alone. The types are in
``rtl/avc_pkg.sv``.

Clock and reset
---------------

The block has one clock, ``i_clk`` (400 MHz), and one synchronous active-low
reset, ``i_rst_n``. Every port is sampled on the rising edge of ``i_clk``.

A cycle in which ``i_rst_n`` is low is a reset cycle. At the end of a reset
cycle every control state is cleared: the op table is empty, no entry is
resolved, the resolution horizon and the answer horizon are forgotten, every
sticky error bit is low, and every clock-enable handshake is idle. During a reset
cycle no port accepts a transfer and every valid, grant, request and accept
output is low, whatever the inputs. The first cycle in which ``i_rst_n`` is
high is an ordinary cycle with an empty table. Every port accepts transfers in
it. A dispatch presented in it raises the clock-enable requests it needs and
is accepted once its clocks run (see "Clock-enable requests"), because every
request is low in a reset cycle. The first instruction after reset gets VCU
tag 0 and later ones take consecutive tags, wrapping at ``NUM_ENTRIES``,
except that a kill rolls the next tag back to the oldest killed one. Storage
that is written only at dispatch (entry fields, bitmaps, flags) is not reset
and is never read before it is written.

Inputs from the other side must still obey their own rules across a reset: any
instruction dispatched before the reset is gone, and reports, requests and
translations for tags from before the reset must not be sent after it.

Parameters and sizes
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``VLEN``
     - 256
     - Bits in one vector register, which is one element group
   * - ``NUM_ENTRIES``
     - 16
     - Op table entries; the VCU tag is the entry index (4 bits)
   * - ``MAX_GROUPS``
     - 8
     - Groups one entry can track
   * - ``MAX_ELEMS``
     - 256
     - Elements one entry can track; vl is 9 bits, vstart 8 bits
   * - ``NUM_FUS``
     - 5
     - Load, store, multiply-add, integer, permute and reduction
   * - ``NUM_LANES``
     - 4
     - 64-bit lanes
   * - ``XLATE_PORTS``
     - 2
     - Translation reports a cycle
   * - ``KILL_DRAIN``
     - 4
     - Cycles after a kill in which reports for killed tags may still arrive
   * - ``SCALAR_TAG_W``
     - 7
     - Scalar reorder-buffer tag, with its wrap bit

Every unit also builds with 4 entries and 8 elements (``NUM_ENTRIES = 4``,
``VLEN = 32``, ``MAX_GROUPS = 2``), the size meant for formal proofs. Struct
fields keep their full widths in that build and the unused upper bits are
zero. Every unit matches a VCU tag against the whole tag field, so in that
build a tag of ``NUM_ENTRIES`` or more names no entry, and a report or request
that carries one is handled as one for a free entry.

Scalar tags
~~~~~~~~~~~

A scalar tag ``a`` is older than ``b`` when ``a[5:0] < b[5:0]`` and the wrap
bits are equal, or ``a[5:0] > b[5:0]`` and the wrap bits differ. The scalar
core keeps every tag that it sends within 64 of every tag in flight, so the
compare is always valid. In every cycle, one span of 64 consecutive tags holds
the tags of the instructions in flight, of a dispatch, flush or horizon
presented in that cycle, and of the last horizon presented since reset. An
instruction counts as in flight here from its dispatch up to and including the
cycle of its retire record or of the kill broadcast that names it.

Functional units and op classes
-------------------------------

An instruction's op class names the FU that executes it, and the FU ports are
indexed by the same number.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Executes
   * - 0
     - ``FU_LOAD``
     - Vector loads
   * - 1
     - ``FU_STORE``
     - Vector stores
   * - 2
     - ``FU_MAC``
     - Multiply, multiply-add and floating point
   * - 3
     - ``FU_ALU``
     - Integer, fixed point, mask and move
   * - 4
     - ``FU_PERM``
     - Permute, gather, slide, compress and reductions

Loads and stores are memory entries. Every other class is arithmetic. The
scalar core dispatches only these five classes, and each FU sends write
requests only for entries of its own class.

Groups and elements
-------------------

An entry covers the element groups that hold its destination, or for a store
its data, at the effective element width EEW given at dispatch. One group holds
``E = VLEN / EEW`` elements, so group ``g`` holds elements ``[g*E, (g+1)*E)``.
Every rule on elements and groups uses the effective length ``evl`` given at
dispatch. The architectural ``vl`` is used only for the retire record and the
trim.

The scalar core computes ``evl`` as follows:

.. list-table::
   :header-rows: 1

   * - Instruction
     - evl
   * - Ordinary instructions
     - vl
   * - Whole-register loads and stores (``vl<nf>re<eew>``, ``vs<nf>r``)
     - NFIELDS * VLEN / EEW
   * - Whole-register moves (``vmv<nr>r.v``)
     - NREG * VLEN / SEW
   * - Mask loads and stores (``vlm.v``, ``vsm.v``)
     - ceil(vl / 8), with EEW = 8

The group mode given at dispatch sets the range of groups:

.. list-table::
   :header-rows: 1

   * - Group mode
     - Used for
     - Groups
   * - ``GRP_RANGE``
     - Everything else
     - ``vstart / E`` to ``(evl - 1) / E``; none when ``vstart >= evl``
   * - ``GRP_SINGLE``
     - Reductions and mask-producing instructions
     - Group 0 when ``vstart < evl``; none otherwise
   * - ``GRP_SCALAR``
     - ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m``
     - Group 0 always, because these write their scalar result whatever vl is

A segment access with ``nf`` fields (``nf_m1 = nf - 1``) tracks ``nf`` groups
for each element group, numbered element-group-major as ``g*nf + field``. The
scalar core never dispatches a segment access whose last tracked group number
exceeds 7, and one that does is a protocol error. FUs and the LSU name a group
by its element group and field, so for every access that is not a segment
access the field is 0.

An entry with no groups has no elements, is cleared at dispatch and has
completed all its groups at dispatch.

The lanes of an entry cover its destination and every source: the number of
bits is ``evl`` times the widest of EEW, ``src_eew`` and ``idx_eew``, and the
entry uses the lowest ``ceil(bits / 64)`` lanes, or all four from 256 bits up.
Permute-class entries use every lane, and a ``GRP_SCALAR`` entry always uses
lane 0, because it reads element 0 whatever evl is.

Ports
-----

Every payload type below is a packed struct of ``avc_pkg``. Every port has a
valid bit, except the level signals noted.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Vector unit clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_test_en``
     - in
     - 1
     - Opens every clock gate for scan; low in function
   * - ``i_disp_valid``
     - in
     - 1
     - Dispatch request
   * - ``i_disp``
     - in
     - ``dispatch_t``
     - Instruction to dispatch
   * - ``o_disp_ready``
     - out
     - 1
     - Dispatch accepted in this cycle when valid is high
   * - ``o_disp_tag``
     - out
     - ``vcu_tag_t``
     - VCU tag given to the accepted instruction
   * - ``i_resolve_valid``
     - in
     - 1
     - New resolution horizon
   * - ``i_resolve_stag``
     - in
     - ``scalar_tag_t``
     - Every instruction at or older than this tag is resolved
   * - ``i_flush_valid``
     - in
     - 1
     - Scalar branch flush
   * - ``i_flush_stag``
     - in
     - ``scalar_tag_t``
     - Every instruction younger than this tag is removed
   * - ``i_wr_req_valid``
     - in
     - ``[NUM_FUS]``
     - Write request from each FU
   * - ``i_wr_req``
     - in
     - ``write_req_t [NUM_FUS]``
     - Tag, group and field of the request
   * - ``o_wr_grant``
     - out
     - ``[NUM_FUS]``
     - Request granted in the same cycle
   * - ``o_wr_elem_limit``
     - out
     - ``[NUM_FUS][VL_W]``
     - Elements at or above this index must not be written
   * - ``i_cpl_valid``
     - in
     - ``[NUM_FUS]``
     - Completion report from each FU
   * - ``i_cpl``
     - in
     - ``complete_t [NUM_FUS]``
     - Tag, group, field, fflags and vxsat of the completed group
   * - ``i_xlate_valid``
     - in
     - ``[XLATE_PORTS]``
     - Translation report from the LSU
   * - ``i_xlate``
     - in
     - ``xlate_t [XLATE_PORTS]``
     - Cleared range, or one faulting element with cause and tval
   * - ``o_ans_valid``
     - out
     - 1
     - Cannot-trap horizon moved
   * - ``o_ans_stag``
     - out
     - ``scalar_tag_t``
     - Every instruction up to and including this tag cannot trap
   * - ``o_ans_event_valid``
     - out
     - 1
     - Trap or trim for the instruction just past the horizon
   * - ``o_ans_event``
     - out
     - ``answer_t``
     - Kind, scalar tag, cause, tval, vstart and vl of the event
   * - ``o_ret_valid``
     - out
     - 1
     - Retire record
   * - ``o_ret``
     - out
     - ``retire_t``
     - Scalar tag, VCU tag, outcome, vstart, vl and accrued flags
   * - ``o_kill_valid``
     - out
     - 1
     - Kill broadcast
   * - ``o_kill_mask``
     - out
     - ``[NUM_ENTRIES]``
     - VCU tags killed
   * - ``o_rel_valid``
     - out
     - 1
     - Store release update
   * - ``o_rel``
     - out
     - ``release_t``
     - Store tag and element limit released to memory
   * - ``o_chain_live``
     - out
     - ``[NUM_ENTRIES]``
     - Level: the entry's chaining producer is still in flight
   * - ``o_chain_groups``
     - out
     - ``[NUM_ENTRIES][MAX_GROUPS]``
     - Level: groups of the producer that have completed
   * - ``i_flagq_valid``
     - in
     - 1
     - Scalar access to fflags, vxsat, vcsr or fcsr is waiting
   * - ``i_flagq_stag``
     - in
     - ``scalar_tag_t``
     - Scalar tag of that access
   * - ``o_flagq_settled``
     - out
     - 1
     - No older flag producer is in flight
   * - ``i_irq_pending``
     - in
     - 1
     - Level: an interrupt waits on the vector unit
   * - ``o_irq_accept_valid``
     - out
     - 1
     - Interrupt accepted
   * - ``o_irq_accept``
     - out
     - ``irq_accept_t``
     - Scalar tag, VCU tag, after and idle flags and vstart of the
       interrupt point
   * - ``i_wake_valid``
     - in
     - 1
     - Wake hint from scalar decode
   * - ``i_wake``
     - in
     - ``wake_t``
     - Op class and lane mask of the coming instruction
   * - ``o_fu_ce_req``
     - out
     - ``[NUM_FUS]``
     - Level: clock-enable request for each FU
   * - ``i_fu_ce_ack``
     - in
     - ``[NUM_FUS]``
     - Level: clock-enable acknowledge for each FU
   * - ``o_lane_ce_req``
     - out
     - ``[NUM_LANES]``
     - Level: clock-enable request for each lane
   * - ``i_lane_ce_ack``
     - in
     - ``[NUM_LANES]``
     - Level: clock-enable acknowledge for each lane
   * - ``o_err_status``
     - out
     - ``[ERR_W]``
     - Level: sticky protocol error bits

Dispatch
--------

The scalar core presents instructions in program order, one a cycle, with
``i_disp_valid``. A presented instruction's scalar tag is younger than the tag
of every instruction in flight (see "Scalar tags") except those named by the
kill broadcast of the same cycle, and its vl and evl are at most
``MAX_ELEMS``. A transfer takes place in a cycle in which both
``i_disp_valid`` and ``o_disp_ready`` are high, and the instruction then owns
the VCU tag ``o_disp_tag`` of that cycle. ``o_disp_ready`` never depends on
``i_disp_valid``. It is high when an entry is free, no drain window is open and
the block is not in reset. A slot whose entry retires in the same cycle counts
as free. Dispatch is speculative: the scalar core may still flush it.

.. list-table::
   :header-rows: 1

   * - Field of ``dispatch_t``
     - Meaning
   * - ``stag``
     - Scalar tag
   * - ``op_class``
     - FU that executes it
   * - ``mem_mode``
     - Unit-stride, strided, indexed, fault-only-first, whole-register or
       mask; read only for memory entries
   * - ``nf_m1``
     - Fields minus one of a segment access, else 0
   * - ``eew``
     - Destination or data EEW
   * - ``src_eew``
     - Widest source EEW (2*SEW for narrowing)
   * - ``idx_eew``
     - Index EEW of an indexed access, else equal to ``eew``
   * - ``vl``
     - Architectural vl, 0 to 256
   * - ``evl``
     - Effective length, as above
   * - ``vstart``
     - vstart at dispatch
   * - ``group_mode``
     - Group range rule, as above
   * - ``no_stop``
     - Never stopped mid-instruction by an interrupt (reductions,
       ``vcompress.vm``, ``viota.m``)
   * - ``flag_fp``
     - Can set fflags
   * - ``flag_sat``
     - Can set vxsat
   * - ``chain_valid``
     - The instruction reads the result of an in-flight producer
   * - ``chain_tag``
     - VCU tag of that producer

A chained instruction is live when its named producer is valid and is neither
retiring nor killed in the dispatch cycle. Otherwise the producer has already
left and every group reads as ready. While the consumer is live,
``o_chain_live`` is high for its tag and ``o_chain_groups`` gives the
producer's completed groups. When the producer retires or is killed,
``o_chain_live`` falls in the next cycle and ``o_chain_groups`` reads all ones.
A consumer that is not live, or an entry that names no producer, reads all
ones, and while the consumer is live, the groups that do not belong to the
producer read 1. For a free entry both outputs are 0.

Resolution
----------

``i_resolve_stag`` with ``i_resolve_valid`` moves the resolution horizon. Every
entry whose scalar tag is at or older than the horizon is resolved, and an
entry dispatched later with a tag at or older than the last horizon is resolved
from its dispatch cycle. The scalar core only moves the horizon forward. The
block forgets its stored horizon in the cycle in which it decides a trap or
trim event for an entry M, because the scalar core gives the tags after M to
new instructions. A horizon presented in that cycle still resolves the entries
in the table but is not kept, so an instruction dispatched later is resolved
only by a later horizon. Only resolved entries change architectural state.
A resolved entry is never flushed.

Timing: an entry is resolved, for the write grant and retirement, from the
cycle after the horizon that covers it is presented (or from the cycle after
its dispatch, whichever is later).

Translation reports
-------------------

The LSU sends up to two translation reports a cycle for memory entries, in any
element order and any mix of entries. A report with ``fault`` low clears the
elements ``[lo, hi]``. A report with ``fault`` high names the single faulting
element ``lo``, with ``cause`` and ``tval``, and ``hi`` is ignored. The LSU
reports every element in ``[vstart, evl)`` exactly once, masked-off elements as
cleared, and need not report elements above a fault. Two reports in one cycle
may name the same entry.

A memory entry is cleared when every element in ``[vstart, evl)`` has cleared.
An entry with no elements is cleared at dispatch. Arithmetic entries count as
cleared.

A report for a free entry, or one that reaches outside ``[vstart, evl)``, is a
protocol error. It is dropped, sets a sticky error bit and fires an assertion.

Write grant
-----------

Each FU presents a write request (VCU tag, element group, field) when it has a
group ready to write to the register file. ``o_wr_grant`` answers in the same
cycle and is a function of the request and of registered state only. A granted
group must be written and then reported complete. An FU may hold a request
across cycles or withdraw it. A group is never requested again after its grant.
Each FU presents its requests in the age order of their entries: it does not
hold a request for one entry while it has an ungranted group of an older entry
ready, so that a blocked younger request never stands in front of an older
entry that could be granted.

An entry is write-enabled when it is resolved and every older memory entry is
cleared. A request is granted when its entry is valid, the named group belongs
to the entry, and:

.. list-table::
   :header-rows: 1

   * - FU
     - Granted when
   * - Store
     - Always. Handing data to the store buffer changes no architectural state,
       because only the store release lets data reach memory.
   * - Multiply-add, integer, permute
     - The entry is write-enabled.
   * - Load
     - The entry is write-enabled, and ``min((g+1)*E, evl) <= F`` for element
       group ``g``, where F is the frontier below. For a segment load the rule
       applies to element group ``g`` of every field.

The frontier F of a memory entry is the lowest element at or above vstart that
has not cleared, capped at evl. A cleared load therefore has all its groups,
including a short last group.

``o_wr_elem_limit`` gives, for a granted request, the element index from which
the group must not be written. It is evl while no trap or trim is decided for
the entry, and the stop point after that.

Latency: when a translation report in cycle t clears the last older memory
entry of a resolved entry, a request for that entry is granted in cycle t + 2
at the latest. When a report in cycle t moves F far enough for a load group, a
request for that group is granted in cycle t + 3 at the latest.

``o_wr_grant`` is low for an FU that presents no request.

A request for a free entry or for a group that does not belong to its entry is
a protocol error: it is not granted, sets a sticky error bit and fires an
assertion.

A request for a group that has already completed is a protocol error
(``ERR_WRITE_DONE``), because a group is never requested again after its
grant. No request is granted for an entry that has completed every group it
owes (see "Retirement" and "Stop point"), whatever group it names, and
otherwise the rules above apply. An entry retires only in that state, so a
request for an entry that retires in the same cycle is never granted. It names
either a completed group, which sets ``ERR_WRITE_DONE``, or a group at or
above a decided stop.

Completion reports
------------------

After writing a granted group, or after handing a store group to the store
buffer, the FU sends a completion report with the group's fflags and vxsat.
Reports from the five FUs arrive in any order. A completed group is visible to
chained consumers on ``o_chain_groups`` from the cycle after the report.

A report for a free entry, for a group outside the entry or for a group that
has already completed is a protocol error. It is dropped, sets a sticky error
bit and fires an assertion.

Answers
-------

The block answers every instruction exactly once, in program order, on the
answer port. ``o_ans_stag`` with ``o_ans_valid`` is the cannot-trap horizon:
every instruction dispatched up to and including that tag cannot trap, and any
number of instructions may be answered in one cycle. The horizon pulses only
when it moves, and only to the tag of a valid entry.

An entry can be answered cannot-trap when every older entry has been answered
and it is either arithmetic or a cleared memory entry.

Latency: an arithmetic entry whose older entries are all answered is answered
on the port 1 to 2 cycles after its dispatch, or after the cycle in which the
last older entry is answered. A memory entry whose older entries are answered
is answered at most 4 cycles after the translation report that clears it.

Store release
-------------

The block releases a store's elements to memory in age order, one release
update a cycle, as an element limit that only grows. ``o_rel`` names the store
and the limit: elements below it may be written to memory. A store is released
only when it is resolved, every older memory entry is cleared and every older
store has been released up to its stop point, so all of an older store reaches
memory before any of a younger one. The limit is the store's frontier F. The first release update of a store has a limit above
its vstart. A store with no elements needs no release.

Retirement
----------

The head entry retires when it is resolved, answered, every group below its
stop point has completed and, for a store, its release limit has reached its
stop point. For an entry that completes the stop point is evl. At most one
entry retires a cycle. ``o_ret_valid`` pulses with the record at most 2 cycles
after the completion report of the head's last group, and at most 1 cycle after
the last of the other conditions was met.

.. list-table::
   :header-rows: 1

   * - Field of ``retire_t``
     - Complete
   * - ``stag``
     - Scalar tag of the entry
   * - ``tag``
     - VCU tag of the entry
   * - ``outcome``
     - ``RET_COMPLETE``
   * - ``vstart``
     - 0
   * - ``vl``
     - The dispatched vl
   * - ``fflags``
     - OR of the fflags of every completed group
   * - ``vxsat``
     - OR of the vxsat of every completed group

The scalar core applies the record to its CSRs (vstart, vl, fflags, vxsat and,
through them, vcsr and fcsr). An entry retires in cycle R and its record is on
``o_ret_valid`` in cycle R + 1. Its slot counts as free in cycle R itself, so a
dispatch in cycle R can take its VCU tag, and from cycle R + 1 the chaining
outputs of that tag belong to the new instruction. The last release update of
a store is on the port before its retire record.

Settled query
-------------

A scalar access to fflags, vxsat, vcsr or fcsr presents its scalar tag on
``i_flagq_stag`` with ``i_flagq_valid`` and holds it until it sees
``o_flagq_settled``. ``o_flagq_settled`` is high in the cycle after a query
when no entry that is valid in the query's cycle and older than the query's
tag has ``flag_fp`` or ``flag_sat`` set. An entry that retires in the query's
cycle still counts for that query. Younger entries never hold it, because they cannot resolve before the
access itself executes. In a cycle that follows no query ``o_flagq_settled``
is low.

Error status
------------

``o_err_status`` holds a sticky bit for each kind of protocol error. A bit is
set at most 3 cycles after the offending input and stays high until reset. None of these errors changes any other entry.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``ERR_REPORT_FREE``
     - Completion report or write request for a free entry outside a drain
       window
   * - 1
     - ``ERR_DUP_COMPLETE``
     - Completion report for a group that has already completed
   * - 2
     - ``ERR_XLATE_RANGE``
     - Translation report outside ``[vstart, evl)`` of its entry
   * - 3
     - ``ERR_FLUSH_RESOLVED``
     - Flush that names a resolved entry
   * - 4
     - ``ERR_REDUCE_VSTART``
     - Reduction (``no_stop`` with ``GRP_SINGLE``) dispatched with vstart
       not 0
   * - 5
     - ``ERR_CE_HANDSHAKE``
     - Clock-enable acknowledge that breaks the four-phase handshake
   * - 6
     - ``ERR_GROUP_RANGE``
     - Write request or completion report for a group outside its entry
   * - 7
     - ``ERR_XLATE_FREE``
     - Translation report for a free entry or for an arithmetic entry
   * - 8
     - ``ERR_SEGMENT_RANGE``
     - Segment access whose last tracked group number exceeds 7; it is
       accepted, and its groups above 7 are not tracked
   * - 9
     - ``ERR_WRITE_DONE``
     - Write request for a group of a valid entry that has already
       completed

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Dispatch and retirement of the head into the same slot (full table)
     - Both take place. The retiring entry's record is sent and the new
       instruction owns the slot from the next cycle.
   * - Two translation reports for one entry in one cycle
     - Both apply. Overlap between them is not an error in that cycle.
   * - Translation report and dispatch of the same tag in one cycle
     - The report belongs to an entry from before and is dropped as a report
       for a free entry.
   * - Completion report and retirement of its entry in one cycle
     - Cannot occur: an entry retires only after its last report is
       registered.
   * - Write request and retirement of its entry in one cycle
     - The request is not granted. It names a completed group
       (``ERR_WRITE_DONE``) or a group at or above a decided stop.
   * - Completion reports from several FUs for one entry in one cycle
     - All apply.
   * - Write request and the report that lets it be granted
     - The grant follows within the latency above, never in the cycle of the
       report.
   * - Dispatch of a chained consumer and retirement of its producer
     - The consumer is not live.
   * - Resolution horizon and dispatch in one cycle
     - The dispatched entry is resolved if the new horizon covers it.
   * - Settled query and dispatch in one cycle
     - The dispatched entry is not counted by that query.
   * - Report or request for an entry killed in the same cycle
     - The report applies and is lost with the entry. No error is raised.
       A write request is never granted to an entry that a kill can remove,
       because such an entry is unresolved or younger than an uncleared
       memory entry.
   * - Kill and dispatch in one cycle
     - The dispatched instruction is killed when it falls in the suffix.
   * - Trap or trim decision and a flush in one cycle
     - The older kill point wins. A flush older than M suppresses M's event.
   * - Fault report and clear report for one entry in one cycle
     - Both apply. The fault is settled by the later cycle's state.
   * - Write grant and frontier update in one cycle
     - The grant uses the frontier from before the update.
   * - Translation report and retirement of its entry in one cycle (a report
       above f in the cycle of M's event)
     - The report is lost with the entry and raises no error.
   * - Trap or trim decision for M and a resolution horizon past M
     - The block forgets its stored horizon, because the scalar core gives the
       tags after M to new instructions, which must not read as resolved.

Faults, traps and trims
-----------------------

For each memory entry the block keeps the lowest faulting element f with its
cause and tval. A fault report replaces the record when no fault is recorded
yet or when its element is below f, so a lower fault that arrives after a
higher one wins. A fault report at or above the recorded f is dropped without
an error. The fault is settled when every element in ``[vstart, f)`` has
cleared. A memory entry with a recorded fault never becomes cleared, because
its faulting element is never reported cleared.

When the oldest unanswered entry M is a memory entry with a settled fault, the
block decides its answer and sends it as an event:

.. list-table::
   :header-rows: 1

   * - Entry
     - Event
     - Fields
   * - Not fault-only-first, or fault-only-first with f = 0
     - ``ANS_TRAP``
     - cause and tval of f, vstart = f, vl = the dispatched vl
   * - Fault-only-first with f > 0
     - ``ANS_TRIM``
     - vl = f, vstart = 0, cause and tval 0

``o_ans_event`` also carries M's scalar tag and VCU tag. Its kind is always
``ANS_TRAP`` or ``ANS_TRIM``, because ``ANS_INTR`` marks an interrupted entry
inside the block only. In the cycle of the
event the horizon may move up to the entry just older than M, never past it.
An instruction answered by an event is not answered again when the horizon
later moves past its tag. The event can come before M is resolved, so that
the scalar core can redirect fetch early.

Latency: the event is on the port at most 4 cycles after the translation
report that settles the fault or, when an older memory entry was still
translating, after the report that clears the last one. This holds with two
reports in one cycle, behind any number of answered entries, and whatever
interrupt requests and flushes arrive.

Stop point
~~~~~~~~~~

The event for a decision in cycle X is on the port in cycle X + 1, together
with the kill broadcast when the decision kills anything. A decision that
finds nothing younger to kill sends no broadcast and opens no drain window.
From cycle X + 1 on, M stops at element f. A group of M is then granted only
when its first element is below f, and ``o_wr_elem_limit`` is f, so the
partial group is written only below f. For a load this replaces the frontier
rule, because every element below f has cleared once the fault is settled, so
the group that holds f is granted too. For a segment access the element is the segment index, and the rule
applies to element group g of every field. This limit applies to the store FU
too. A request for a group at or above the stop is never granted, and the FU
must withdraw it from the cycle after the event. A group's first element is
g*E even when vstart lies inside the group, so a fault at vstart inside a
group still grants that group, with a limit that lets nothing be written. A store's release limit stops at f.
The LSU sends no translation report for M after the cycle in which M's event
is on the port, because M can retire in the next cycle and its tag can then be
given to a new instruction.

M's owed groups are the groups below its stop together with every group
granted before the decision. M retires once it is resolved and every owed
group has completed, and a store also once its release limit has reached f.
Its retire record comes no earlier than the cycle after its event and has
outcome ``RET_TRAPPED`` with vstart = f and the
dispatched vl, or ``RET_TRIMMED`` with vstart = 0 and vl = f. Its flags are
the OR over its completed groups whose first element is below f.

Reserved slot
~~~~~~~~~~~~~

A decided M at the head that owes nothing retires from the head. When M is at
the head, resolved and decided, and still owes groups or store elements, it
moves out of the table into the reserved slot: the head pointer
moves past it, and its tag stays allocated until it retires, so the table holds
at most ``NUM_ENTRIES - 1`` other entries meanwhile. M keeps its tag, and the
FUs and the LSU go on reporting under it. While the reserved slot is held, no
table entry is granted a write or a store release, because M counts as an
older memory entry that has not cleared. This holds for the store FU too, so
that no younger store data is accepted while M still owes groups. A second decided entry that reaches
the head waits there until the reserved slot is free. The reserved entry
retires before any table entry, at most one entry retiring a cycle.

Kills and the drain window
--------------------------

Three sources request a kill, and each names a suffix of the table in age order:

.. list-table::
   :header-rows: 1

   * - Source
     - Kills
   * - Trap or trim event for M
     - Every entry younger than M
   * - Scalar flush with tag T
     - Every entry whose scalar tag is younger than T
   * - Interrupt accept at point P
     - Every entry younger than P, or the head and every younger entry
       when no entry has written (see "Interrupts")

A kill decided in cycle X applies to the state at the end of X, and includes an
instruction dispatched in cycle X when it falls inside the killed suffix. Two
kills in one cycle are merged, so the oldest kill point wins. A flush whose
tag T is older than M in the cycle of M's decision also removes M, and M's
event is not sent. The tail rolls back to the oldest killed slot.

``o_kill_valid`` pulses in cycle X + 1 with ``o_kill_mask``, the VCU tags
killed at the end of X. The cycles from X + 1 to X + ``KILL_DRAIN`` form the
drain window: ``o_disp_ready`` is low, and reports, requests and translations
for free entries are dropped without an error. A kill during an open window
starts the window again. The FUs and the LSU must send nothing for a killed
tag after the window, and must withdraw pending requests for killed tags when
they see the broadcast.

Scalar flush
~~~~~~~~~~~~

``i_flush_stag`` with ``i_flush_valid`` in cycle X kills every entry valid in
X, and the instruction dispatched in X, whose scalar tag is younger than T. A
flush never removes a resolved entry: a flush that would kill a resolved entry
is a protocol error (``ERR_FLUSH_RESOLVED``) and is ignored whole. A flush that
kills nothing has no effect and opens no drain window.

Clock-enable requests
---------------------

The block asks the clock-gate controller to run each FU and each lane only
while it is needed. Each of the five FUs and each of the four lanes has its own
request and acknowledge, with a four-phase handshake:

.. list-table::
   :header-rows: 1

   * - Signal
     - May rise
     - May fall
   * - ``o_fu_ce_req[f]``, ``o_lane_ce_req[l]``
     - Only while its acknowledge is low
     - Only while its acknowledge is high
   * - ``i_fu_ce_ack[f]``, ``i_lane_ce_ack[l]``
     - Only while its request is high
     - Only while its request is low

An acknowledge that moves against these rules is a protocol error
(``ERR_CE_HANDSHAKE``). The block ignores it and the request keeps its own
rules. A unit or lane is running while both its request and its acknowledge
are high.

A unit or lane is needed while any valid entry uses it (the reserved entry
included), while a dispatch waits for it, or for ``CE_HOLD_OFF`` = 16 cycles
after a wake hint that names it. An entry uses the FU of its op class and the
lanes of its lane mask. ``i_wake`` names an op class and a lane mask at least
one cycle ahead of the dispatch, so that the clock can be running when the
instruction arrives. The request rises in the cycle after the need appears
(when its acknowledge is low), stays high while the need lasts, and falls
``CE_HOLD_OFF`` cycles after the need ends unless it is needed again
meanwhile. Every request is therefore low at most 17 cycles after the last
entry that used it retires, and after 32 idle cycles every request is low.

Dispatch waits for the clocks it needs. ``o_disp_ready`` is high only when the
FU of the presented instruction and every lane of its lane mask are running,
on top of the conditions under "Dispatch". ``o_disp_ready`` therefore depends
on the payload of ``i_disp`` but still never on ``i_disp_valid``. A presented
instruction whose clocks are not running raises their requests as a wake hint
would.

In a reset cycle every request is low. A handshake that was under way at the
reset finishes on the controller's side: the acknowledge falls after the
reset, and the request does not rise again until it has.

Interrupts
----------

The scalar core commits a vector instruction when its retire record arrives.
While any vector instruction is in flight, the scalar core takes an interrupt
only through the block. It raises ``i_irq_pending`` and keeps the level high
until ``o_irq_accept_valid`` pulses for one cycle with the point at which the
scalar core takes the interrupt. The block picks the point so that every
entry older than it completes, the entry at the point writes only below its
stop, and every younger entry is killed. An instruction with ``no_stop`` is
never stopped mid-instruction.

From the cycle after the accept, the scalar core dispatches nothing younger
than the point until it has taken the interrupt, and it takes the interrupt
once every entry older than the point, and a stopped point itself, has
retired. The accept's vstart names the element at which the point resumes.
The scalar core writes its vstart CSR from the retire records as usual, so an
``after`` or ``idle`` accept leaves the CSR as it is.

Level rules
~~~~~~~~~~~

The block is armed after reset. It is disarmed at the end of an accept cycle
in which ``i_irq_pending`` is high, and it is armed at the end of every cycle
in which ``i_irq_pending`` is low. The scalar core may raise the level in any
cycle and must keep it high until the accept, unless it gives the interrupt
up. A level lowered before the accept does not stop a request that has
already started, which ends in an accept unless a trap or trim decision
supersedes it (below).

After an accept in cycle A, the scalar core must drive the level low in at
least one cycle from A on, and it may raise it again in the next cycle. It
does not wait for a retirement or for a stopped entry to retire, because the
block holds a request back itself until the start rule below is met. The
earliest new request therefore starts in A + 1 when the level is low in A,
and in A + 2 when the level is high in A and low in A + 1.

Start rule
~~~~~~~~~~

A cycle T starts a request when all of these hold in T:

1. ``i_irq_pending`` is high and the block is armed.
2. No request is under way, that is T is not a hold or accept cycle of an
   earlier request.
3. No trap or trim event and no stopped entry is outstanding.
4. No trap or trim is decided.
5. The progress condition holds, which is true when at least one of these
   holds:

   a. An entry has retired after the last accept cycle that was not
      ``idle`` and before T. A reset counts as such a retirement, so the
      first request after reset meets this condition. A retirement in T
      itself counts from T + 1.
   b. A table entry has written (see "Interrupt point").
   c. The oldest table entry is resolved and is not a memory entry.
   d. The table is empty and no instruction is dispatched in T.

An event is outstanding from its decision cycle (the cycle before it is on
``o_ans_event``, or the cycle of a decision that a same-cycle flush
suppresses) up to and including the cycle in which its entry retires (the
cycle before its retire record) or is killed (the cycle before the broadcast
that names it). A stopped entry is outstanding from the accept cycle up to
and including its retire cycle. The reserved slot is only ever held by an
outstanding entry.

Hold and accept
~~~~~~~~~~~~~~~

Cycles T + 1 and T + 2 are the hold cycles and T + 3 is the accept cycle, in
which ``o_irq_accept_valid`` is high. In all three cycles no write request is
granted, no entry retires and ``o_disp_ready`` is low. No store release is
picked from T to T + 3, so ``o_rel_valid`` is low from T + 1 to T + 4. A
release is also not picked in any cycle that meets conditions 1, 2, 3 and 5,
with 5d read without its dispatch clause, even when condition 4 or a dispatch
then stops the start. ``o_rel_valid`` is low in the cycle after such a
cycle.

A grant or retirement that falls due in a hold or accept cycle takes place in
the first later cycle that is neither. The grant and retirement latencies
under "Write grant" and "Retirement" count only cycles that are neither hold
nor accept cycles. Translation and completion reports, resolution, cannot-trap
answers, trap and trim decisions and flushes go on as usual in hold cycles,
and the trap and trim latency under "Faults, traps and trims" holds with no
exception. A cannot-trap answer decided in the second hold cycle can name the
point on ``o_ans_stag`` in the accept cycle.

The table below gives the outcome when a trap or trim decision or a flush
meets a request. A flush that kills nothing changes nothing.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Trap or trim decision for M
     - Flush that kills entries
   * - T
     - The request does not start. It can start once M's event is no longer
       outstanding.
     - Applies as usual. The request starts and the point is chosen from the
       entries left.
   * - T + 1, T + 2
     - Supersedes the request, which is cancelled at the end of that cycle.
       No accept follows, the hold ends with the cycle, and M's event and kill
       go out as usual. A new request can start once M's event is no longer
       outstanding.
     - Applies as usual and does not cancel or delay the request. If no
       entry has written and the flush removes the head, and with it every
       table entry, the accept is ``idle``.
   * - T + 3
     - Cannot occur. No trap or trim is decided in an accept cycle. Every
       entry that could be decided in it is either killed by the accept or is
       the point, stopped at an element at or below its lowest fault, so none
       of them is decided later.
     - Merged with the interrupt kill, so the older kill point wins. The
       accept goes out as chosen.

A flush never removes the point or any entry older than it, except the head
of a point chosen with no written entry, because every entry up to a written
entry is resolved.

Progress and latency
~~~~~~~~~~~~~~~~~~~~

The start rule guarantees progress without any help from the scalar core. An
accept kills the oldest table entry only when an entry has retired since the
last accept that was not ``idle``. In every other accept the table is empty, or the oldest
entry completes before the interrupt is taken (it lies before a written entry
or is the point of an ``after`` accept), or it is stopped above its vstart
(it has written). Between two accepts the oldest
instruction therefore retires or writes or releases at least one element
group, and a table of stores drains under any request pattern.

The rise below is the first cycle in which the level is high and the block is
armed. Let T0 be the first cycle at or after the rise that meets every start
condition. The accept comes in T0 + 3 whatever flushes arrive, unless a
decision in T0 + 1 or T0 + 2 supersedes the request.

.. list-table::
   :header-rows: 1

   * - Situation
     - Accept
   * - No event or stopped entry outstanding, and the progress condition met
       at the rise
     - 3 cycles after the rise, with or without flushes in any cycle
   * - The oldest entry is resolved and is not a memory entry, and no event
       or stopped entry is outstanding
     - 3 cycles after the rise, with or without flushes in any cycle
   * - Progress condition not met at the rise, no event or stopped entry
       outstanding
     - 3 cycles after the first cycle that meets it: the retire cycle of an
       entry (the cycle before its record), the cycle after a grant to a
       table entry, the cycle of a release update on ``o_rel``, the first
       cycle in which the oldest entry is resolved and not a memory entry,
       or a cycle with an empty table and no dispatch
   * - An event or a stopped entry outstanding at the rise, or a decision
       that supersedes the request
     - At the earliest 4 cycles after the retire cycle of that entry, or 4
       cycles after the cycle in which it is killed

Behind an instruction that is neither a reduction nor a memory access, which
is resolved because the scalar core's commit point waits on it, the accept
therefore comes 3 cycles after the rise, within the 12 cycles that the
requirements set.

Interrupt point
~~~~~~~~~~~~~~~

The point is chosen from the entries valid in T + 1, with the groups granted
up to T and the release limits of that cycle. An entry has written when it is
resolved and either is not a store and has a granted group, or is a store
whose release limit is above its vstart. Data handed to the store buffer does not count,
because it changes no architectural state. Y is the youngest entry that has
written.

An entry can stop mid-instruction when it is a load or a store, or when it
is arithmetic with ``no_stop`` low and more than one element group in its
range. Its stop S is the first element of the element group after the highest
element group with a granted group (any field of a segment access), or for a
store its release limit. A group below the highest granted one that is not
granted yet still counts as below S.

.. list-table::
   :header-rows: 1

   * - Case
     - ``o_irq_accept``
     - Killed in the accept cycle
   * - Y can stop and S < evl
     - ``stag`` and ``tag`` of Y, ``after`` low, ``vstart`` S
     - Every entry younger than Y
   * - Any other written Y, every ``no_stop`` entry included
     - ``stag`` and ``tag`` of Y, ``after`` high, ``vstart`` 0
     - Every entry younger than Y
   * - No entry has written, no entry has retired since the last accept, and
       the head is resolved and not a memory entry
     - ``stag`` and ``tag`` of the head, ``after`` high, ``vstart`` 0
     - Every entry younger than the head
   * - No entry has written, an entry has retired since the last accept, and
       the table is not empty at the end of T + 2
     - ``stag``, ``tag`` and ``vstart`` of the head, ``after`` low
     - The head and every younger entry
   * - No entry has written and the table is empty at the end of T + 2
     - ``idle`` high, ``after`` low, ``stag``, ``tag`` and ``vstart`` 0
     - Nothing

"Since the last accept" in the third and fourth rows means since the last
accept that was not ``idle``, counts retirements before T, and counts a reset
as a retirement. The kill follows the rules under "Kills and the drain
window", with its broadcast in the cycle after the accept. It names only the
entries still valid in the accept cycle, so when a flush has already removed
all of them no broadcast follows. In the accept cycle the block forgets its
stored resolution horizon, as it does for a trap decision, because the scalar
core gives the tags after the point to new instructions.

Interrupted entry
~~~~~~~~~~~~~~~~~

When the accept stops Y at S, Y is handled from the cycle after the accept
like an entry with a decided event at S (see "Stop point"): a group is granted
only when its first element is below S, ``o_wr_elem_limit`` is S, the release
limit stays at S, and the FUs must withdraw requests for groups at or above S
from the cycle after the accept. Y's owed groups are the groups below S
together with every group granted before the accept. Y is answered by the
accept, so it gets no cannot-trap answer or event later, and no trap or trim
is decided for it. Older entries are still answered in program order on the
cannot-trap horizon, which may move past Y's tag later but never names it.
The LSU sends no translation report for Y after the accept
cycle. Y moves into the reserved slot as a decided entry does.

.. list-table::
   :header-rows: 1

   * - Field of ``retire_t``
     - Interrupted
   * - ``outcome``
     - ``RET_INTERRUPTED``
   * - ``vstart``
     - S
   * - ``vl``
     - The dispatched vl
   * - ``fflags``, ``vxsat``
     - OR over the completed groups whose first element is below S

``no_stop`` is set for reductions, ``vcompress.vm`` and ``viota.m``, which
RVV 1.0 requires to run with vstart 0, so they either finish before the
interrupt point or are killed whole.

Unit boundaries
---------------

The top level ``avc_vcu`` joins the units below. Every unit takes ``i_clk``,
``i_rst_n`` and ``i_test_en``, and is parameterized by ``NUM_ENTRIES``,
``VLEN``, ``MAX_GROUPS`` and ``MAX_ELEMS`` (defaults from ``avc_pkg``). Per-entry
vectors are indexed by VCU tag. An entry's age is its distance from the head
pointer, ``(tag - head) mod NUM_ENTRIES``. Signals marked "comb" are
combinational in the cycle named; every other output is a register.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``alloc``, ``alloc_tag``, ``alloc_entry``
     - intake, op table
     - every unit
     - Comb: an instruction is accepted into entry ``alloc_tag`` with the
       decoded ``entry_t``; each unit writes its own per-entry state for it
   * - ``valid[N]``
     - op table
     - every unit
     - Entry holds an instruction
   * - ``entry[N]``
     - op table
     - every unit
     - Decoded fields (``entry_t``) of every entry
   * - ``head``, ``tail``
     - op table
     - every unit
     - Oldest entry and the next entry to allocate
   * - ``resolved[N]``
     - op table
     - write grant, retire, interrupt
     - Entry is resolved
   * - ``kill_mask[N]``
     - squash
     - every unit
     - Comb: entries valid in this cycle that are removed at the end of it
   * - ``kill_dispatch``
     - squash
     - op table
     - Comb: this cycle's dispatch falls in the killed suffix and is dropped.
       It is kept out of ``kill_mask`` so that a slot refilled on a full
       table never reads as killed, and the broadcast adds it.
   * - ``drain``
     - squash
     - every unit
     - The drain window is open
   * - ``retire``, ``retire_tag``
     - retire
     - every unit, interrupt
     - Comb: the entry ``retire_tag`` (the reserved entry or the head)
       retires at the end of this cycle
   * - ``reserved_valid``, ``reserved_tag``
     - op table
     - write grant, fault horizon, retire, squash
     - The reserved slot is held by entry ``reserved_tag``
   * - ``decide_valid``, ``decide_tag``
     - fault horizon
     - squash
     - Comb: a trap or trim is decided for ``decide_tag`` in this cycle,
       before any suppression by a same-cycle kill
   * - ``decided[N]``, ``decided_kind[N]``, ``stop[N]``
     - fault horizon
     - op table, write grant, retire, interrupt
     - A trap or trim has been sent for the entry, its kind, and the stop
       element (evl until decided)
   * - ``keep_groups[N]``, ``owed_groups[N]``
     - write grant
     - completion, flag merge
     - Groups whose first element is below the stop, and those together
       with every group granted before the decision
   * - ``done_groups[N][MAX_GROUPS]``
     - completion
     - retire, flag merge, write grant
     - Groups completed, with groups outside the entry set
   * - ``finished[N]``
     - completion
     - retire, write grant
     - Comb: every group of the entry has completed, counting the reports
       registered in the previous cycle
   * - ``cleared[N]``
     - translation tracker
     - write grant, fault horizon
     - Memory entry has cleared every element, or entry is arithmetic
   * - ``frontier[N]``
     - translation tracker
     - write grant
     - Frontier F of the entry
   * - ``answered[N]``
     - fault horizon
     - retire
     - Entry has been answered
   * - ``release_done[N]``
     - write grant
     - retire
     - Store's release limit has reached its stop point; high for every
       other entry
   * - ``retire_fflags``, ``retire_vxsat``
     - flag merge
     - retire
     - Comb: accrued flags of the head over its groups below the stop point
   * - ``granted_groups[N]``
     - write grant
     - interrupt
     - Groups granted up to the previous cycle
   * - ``release_limit[N]``, ``released[N]``
     - write grant
     - interrupt
     - Release limit, which starts at vstart for every entry and moves only
       with a store's releases, and whether a store has had a release
   * - ``kill_other[N]``
     - squash
     - write grant, fault horizon, interrupt
     - Comb: the entries that a flush or an interrupt accept removes at the
       end of this cycle, without a same-cycle trap or trim decision
   * - ``irq_hold``
     - interrupt
     - write grant, retire, intake
     - A hold or accept cycle of an interrupt request: no grant, retirement
       or dispatch
   * - ``irq_release_hold``
     - interrupt
     - write grant
     - Comb: no release is picked, in the hold and accept cycles and in a
       cycle in which a request could start but for a decision or dispatch
   * - ``irq_point_valid``, ``irq_point_mask[N]``
     - interrupt
     - squash
     - Accept cycle: the entries that the accept kills, built in the second
       hold cycle from the entries a flush leaves, and masked again by the
       squash unit with the entries still valid
   * - ``irq_stop_valid``, ``irq_stop_tag``, ``irq_stop``
     - interrupt
     - fault horizon
     - Accept cycle: the entry stops at ``irq_stop`` and is recorded as
       decided with kind ``ANS_INTR``, answered, and owing its groups below
       the stop
   * - ``irq_accept_valid``
     - interrupt
     - op table, fault horizon
     - The accept cycle, which makes the op table forget its stored
       resolution horizon and in which no trap or trim is decided
   * - ``retire_ready``
     - retire
     - intake
     - Comb: an entry would retire in this cycle if no hold were on, so
       that its slot counts as free without the hold on the path
   * - ``fu_running[NUM_FUS]``, ``lane_running[NUM_LANES]``
     - power control
     - intake
     - The clock-enable request and acknowledge of the FU or lane are both
       high
   * - ``error`` pulses
     - each unit
     - top
     - One pulse per ``err_bit_e`` kind, gathered into the sticky status
