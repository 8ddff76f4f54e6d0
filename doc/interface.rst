Andradite-VCU interface
=======================

Andradite-VCU (``avc_vcu``) is the commit logic of a four-lane RISC-V vector
unit with VLEN = 256. It holds up to 16 vector instructions between dispatch
from the scalar core and retirement, and decides for each one whether it traps,
trims vl or completes. The functional units (FUs), the load-store unit (LSU)
and the clock-gate controller sit outside it and talk to it through the ports
below. This document gives everything that can be seen at those ports, so that
you can build a model of the block from it alone. The types are in
``rtl/avc_pkg.sv``. The companion memory address unit (``avc_mau``) is
specified in the last chapter, "Memory address unit".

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
4. No trap or trim is decided, including a decision whose event a flush in
   the same cycle suppresses, which no port shows.
5. The progress condition holds, which is true when at least one of these
   holds:

   a. An entry has retired after the last accept cycle that was not
      ``idle`` and before T. A reset counts as such a retirement, so the
      first request after reset meets this condition. A retirement in T
      itself counts from T + 1.
   b. The oldest table entry has written in a cycle after the last accept
      cycle that was not ``idle``, up to and including T. A store writes in
      the cycle of a release update on ``o_rel`` that names it, and any other
      entry in the cycle after one of its write requests is granted. A grant
      to the store FU is no write, and writes by younger entries do not
      count.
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
       go out as usual. This holds also for a decision whose event a flush in
       the same cycle suppresses, and then only the flush's kill goes out. A
       new request can start once M's event is no longer outstanding.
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
(it has written). After an accept that is not ``idle``, the next request waits
until an entry retires or the oldest entry writes, unless the oldest entry is
resolved and not a memory entry, in which case every accept places the point
after it and it completes. A release is held back only in cycles that meet
condition 5, so writes by younger entries never keep the oldest store from
releasing. Between two accepts the oldest instruction therefore
retires, is granted a write or releases at least one element, unless it is a
resolved arithmetic entry that no accept can kill, and a table of stores
drains under any request pattern.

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
       entry (the cycle before its record), the cycle after a grant to the
       oldest entry, the cycle of a release update on ``o_rel`` that names
       the oldest entry, the first cycle in which the oldest entry is
       resolved and not a memory entry, or a cycle with an empty table and no
       dispatch
   * - An event or a stopped entry outstanding at the rise, or a decision
       that supersedes the request
     - At the earliest 4 cycles after the retire cycle of that entry, or 4
       cycles after the cycle in which it is killed

When the oldest entry is resolved and is neither a reduction nor a memory
access, and no trap or trim event and no stopped entry is outstanding, the
accept comes 3 cycles after the rise, within the 12 cycles that the
requirements set. While an event or a stopped entry is outstanding, the
request waits for that entry (the last row of the table), even behind such
arithmetic. A stopped entry retires only after every older entry has
completed, so such an accept can come more than 12 cycles after the rise. The
scalar core's commit point reaches a vector
instruction only once the instruction is resolved, so the 12 cycles are counted
from the rise or from the first cycle in which the oldest entry is resolved,
whichever is later. A request raised while the oldest entry is unresolved is
accepted 3 cycles after the first cycle that meets the progress condition
(see the table above). When no entry has retired since the last accept that
was not ``idle`` and the oldest entry is arithmetic, that is the first cycle
in which the oldest entry is resolved, and the scalar core decides when it
comes.

Behind a memory entry at the head, a request that follows an accept that was
not ``idle`` waits for that entry's next write or for a retirement. Its
latency then depends on translation and the memory system, and the block sets
no bound for it.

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
accept that was not ``idle``, counts a reset as a retirement, and counts
retirements up to and including T. Note that the start rule (5a) counts a
retirement in T only from T + 1, while the point counts it in T itself. The kill follows the rules under "Kills and the drain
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

Memory address unit
-------------------

The memory address unit (``avc_mau``) turns each vector memory instruction
into element addresses, translates them page by page, reports every element's
translation to the VCU and issues the physical accesses to the memory port in
program order. It serves every memory mode of the VCU (unit-stride, strided,
indexed, fault-only-first, whole-register and mask accesses), each with or
without segments and masked or not. The TLB with its page walker, PMP and PMA
checks, the data cache and store buffer, the load return path and the
register-file read path sit outside it and are testbench models.

``avc_mau`` has the VCU's clock, ``i_clk`` at 400 MHz, and its own
synchronous active-low reset ``i_rst_n``. Every port is sampled on the rising
edge of ``i_clk``. The types are in ``rtl/avc_mau_pkg.sv``, which imports
``avc_pkg``. Element numbers, vstart, evl, EEW, nf and the VCU tag mean
exactly what they mean at the VCU's ports. For a segment access the element
is the segment index.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``VA_W``
     - 64
     - Virtual address bits; pages are numbered by bits 63:12
   * - ``PA_W``
     - 56
     - Physical address bits
   * - ``PAGE_W``
     - 12
     - 4 KiB pages; the TLB answers superpages at this granularity
   * - ``BLOCK_BYTES``
     - 32
     - One access lies inside one aligned 32-byte block
   * - ``NUM_RECORDS``
     - 8
     - Instruction records (queued, walking or draining)
   * - ``NUM_LOOKUPS``
     - 8
     - Lookup slots, which are also the TLB request IDs
   * - ``PIECE_DEPTH``
     - 16
     - Pieces held between the walk and the memory port
   * - ``XLATE_PORTS``
     - 2
     - Translation reports a cycle, as in ``avc_pkg``
   * - ``KILL_DRAIN``
     - 4
     - The VCU's drain window, as in ``avc_pkg``

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_test_en``
     - in
     - 1
     - Opens every clock gate for scan; low in function
   * - ``i_instr_valid``
     - in
     - 1
     - Memory instruction presented
   * - ``i_instr``
     - in
     - ``mau_instr_t``
     - Tag, shape, base and stride of the instruction
   * - ``o_instr_ready``
     - out
     - 1
     - Instruction taken in this cycle when valid is high
   * - ``i_opnd_valid``
     - in
     - 1
     - Mask or index beat presented
   * - ``i_opnd``
     - in
     - ``mau_operand_t``
     - VCU tag and 256 data bits
   * - ``o_opnd_ready``
     - out
     - 1
     - Beat taken in this cycle when valid is high
   * - ``o_tlb_req_valid``
     - out
     - 1
     - Page lookup request
   * - ``o_tlb_req``
     - out
     - ``tlb_req_t``
     - Lookup ID, virtual page number, load or store
   * - ``i_tlb_req_ready``
     - in
     - 1
     - The TLB takes the request in this cycle
   * - ``i_tlb_rsp_valid``
     - in
     - 1
     - Lookup answer
   * - ``i_tlb_rsp``
     - in
     - ``tlb_rsp_t``
     - Lookup ID, physical page number, fault and access-fault flags
   * - ``o_xlate_valid``
     - out
     - ``[XLATE_PORTS]``
     - Translation report, to the VCU's ``i_xlate_valid``
   * - ``o_xlate``
     - out
     - ``xlate_t [XLATE_PORTS]``
     - Cleared range, or one faulting element with cause and tval
   * - ``i_kill_valid``, ``i_kill_mask``
     - in
     - 1, ``[NUM_ENTRIES]``
     - The VCU's kill broadcast
   * - ``i_ans_event_valid``, ``i_ans_event``
     - in
     - 1, ``answer_t``
     - The VCU's trap or trim event
   * - ``i_irq_accept_valid``, ``i_irq_accept``
     - in
     - 1, ``irq_accept_t``
     - The VCU's interrupt accept
   * - ``i_rel_valid``, ``i_rel``
     - in
     - 1, ``release_t``
     - The VCU's store release update
   * - ``i_ret_valid``, ``i_ret``
     - in
     - 1, ``retire_t``
     - The VCU's retire record
   * - ``o_mem_valid``
     - out
     - 1
     - Memory access presented
   * - ``o_mem``
     - out
     - ``mem_access_t``
     - Physical block, byte mask and identity of the access
   * - ``i_mem_ready``
     - in
     - 1
     - The memory side takes the access in this cycle
   * - ``o_err_status``
     - out
     - ``[MAU_ERR_W]``
     - Level: sticky protocol error bits

The VCU notice inputs are driven straight from the VCU's outputs of the same
names (``o_kill_valid``, ``o_ans_event``, ``o_irq_accept``, ``o_rel``,
``o_ret``), in the cycle in which the VCU drives them.

Instructions
~~~~~~~~~~~~

The instruction source presents every memory instruction that the VCU
dispatches, in program order, one a cycle, no earlier than the cycle after its
VCU dispatch. A transfer takes place in a cycle in which ``i_instr_valid`` and
``o_instr_ready`` are both high. ``i_instr_valid`` and ``i_instr`` stay stable
until the transfer, with one exception: from the cycle after a kill broadcast
the source presents no instruction whose tag the broadcast named, so such an
instruction is withdrawn. ``o_instr_ready`` depends on neither
``i_instr_valid`` nor ``i_instr``. It is high when the block is not in reset
and a record is free or is freed at the end of the cycle.

.. list-table::
   :header-rows: 1

   * - Field of ``mau_instr_t``
     - Meaning
   * - ``tag``
     - VCU tag given at dispatch
   * - ``store``
     - Store when high, load when low
   * - ``mem_mode``
     - ``MEM_UNIT``, ``MEM_STRIDED``, ``MEM_INDEXED``, ``MEM_FOF``,
       ``MEM_WHOLE`` or ``MEM_MASK``
   * - ``nf_m1``
     - Fields minus one of a segment access, else 0
   * - ``eew``
     - Data EEW (``EEW_8`` for mask accesses)
   * - ``idx_eew``
     - Index EEW; read only for indexed accesses
   * - ``evl``
     - Effective length, as the VCU computes it
   * - ``vstart``
     - vstart at dispatch
   * - ``masked``
     - The instruction reads ``v0`` as its mask
   * - ``base``
     - rs1
   * - ``stride``
     - rs2 in bytes, two's complement; read only for strided accesses

Every transfer is taken, and one of three things then happens to the
instruction:

.. list-table::
   :header-rows: 1

   * - Case, checked in this order
     - Outcome
   * - The tag is named by a kill broadcast in the transfer cycle or earlier
       in the current drain window
     - Dropped silently. The VCU dispatches nothing in its drain window, so
       the instruction must be the killed one.
   * - The fields are inconsistent (see below)
     - Dropped, ``MERR_INSTR_FIELDS`` is set and an assertion fires
   * - vstart >= evl
     - Dropped silently. It has no elements, and the VCU may already have
       retired it.
   * - Anything else
     - Becomes a record in the transfer cycle

The current drain window of a broadcast in cycle b is the cycles b to
b + ``KILL_DRAIN`` - 1. A broadcast inside an open window starts it again, and
every tag named since the window opened stays killed until it closes.

The fields are inconsistent when any of these holds, with ``E = 32 >> eew``
and ``Ei = 32 >> idx_eew`` the elements of one 256-bit register:

- ``mem_mode`` is not one of the six modes,
- evl is above 256,
- ``nf * ceil(evl / E)`` is above 8,
- an indexed access has ``ceil(evl / Ei)`` above 8,
- a whole-register or mask access has ``nf_m1`` not 0 or ``masked`` high,
- a mask access has ``eew`` other than ``EEW_8``.

Addresses
~~~~~~~~~

With ``w`` the EEW in bytes, ``n = nf_m1 + 1`` and field ``k``, the virtual
address of field ``k`` of element ``i`` is, modulo 2^64:

.. list-table::
   :header-rows: 1

   * - Mode
     - Address
   * - Unit-stride, fault-only-first
     - ``base + i*n*w + k*w``
   * - Whole-register, mask
     - ``base + i*w``
   * - Strided
     - ``base + i*stride + k*w``
   * - Indexed
     - ``base + index[i] + k*w``, with ``index[i]`` zero-extended from
       ``idx_eew`` bits

An element occupies its ``n*w`` bytes (``w`` bytes without segments). It is
active when ``masked`` is low or its mask bit is set. Only active elements in
``[vstart, evl)`` are translated and accessed.

The address of element vstart is computed once per instruction, before its
walk, by a pipelined multiply. An instruction with vstart = 0, and every
indexed instruction, starts from ``base`` at no cost. Any other instruction
with vstart > 0 waits for the multiply before its walk (see "Timing"). No
divide is used.

Pieces
~~~~~~

The block walks one instruction at a time, in program order, and cuts its
bytes into pieces. A piece is at most one memory access and lies inside one
aligned 32-byte block, so inside one page.

.. list-table::
   :header-rows: 1

   * - Mode
     - Pieces
   * - Unit-stride, fault-only-first, whole-register and mask, with or
       without segments
     - The bytes from the address of element vstart, field 0, up to the end
       of element evl - 1, cut at every 32-byte boundary
   * - Strided and indexed without segments
     - One element each
   * - Strided and indexed segment accesses
     - The ``n*w`` bytes of one segment, cut at every 32-byte boundary, so
       one to three pieces a segment

Pieces are in element order, which for a negative stride is descending
address order. The bytes of a piece are its active bytes: bytes of masked-off
elements are left out, and a piece with no active byte needs no lookup and
issues no access.

An active element whose address (field 0) is not a multiple of ``w`` is
misaligned. It faults with cause 4 (load) or 6 (store) and tval equal to its
address, and it needs no lookup and makes no access. Every other active
element needs the translation of each page that holds one of its bytes.

Once the block knows a fault of an instruction, misaligned or from the TLB,
it walks no further piece of it. The walk stops at the next element boundary,
so every element that has a byte in a walked piece gets all its pieces.

Operands
~~~~~~~~

An instruction with elements (vstart < evl) owes beats on the operand port,
in this order:

1. one mask beat when ``masked`` is high, in which bit ``i`` belongs to
   element ``i``,
2. for an indexed access, the index register groups ``g`` from
   ``vstart / Ei`` to ``(evl - 1) / Ei`` in ascending order, where group
   ``g`` holds ``index[i]`` for ``i`` in ``[g*Ei, (g+1)*Ei)`` at bits
   ``(i mod Ei)*8*2^idx_eew`` upwards.

Other instructions owe nothing. The operand source sends the beats that each
instruction owes, in program order. It can present a beat before the block
has taken the beat's instruction, for example while every record is held by a
store that waits for its release. It sends the beats even after the
instruction has faulted, trapped, been trimmed or stopped, or retired, and it
sends none for a killed tag from the cycle after the broadcast.
``i_opnd_valid`` and ``i_opnd`` stay stable until the transfer, except that a
beat of a killed tag is withdrawn.

A record owes its beats from the cycle after its instruction's transfer. The
block holds two mask beats and two index beats. ``o_opnd_ready`` is low in
reset, and otherwise follows the owing records:

- While a record owes a beat, ``o_opnd_ready`` depends on neither
  ``i_opnd_valid`` nor ``i_opnd``. It is low while the oldest record that owes
  a beat needs a buffer that is full.
- While no record owes a beat, ``o_opnd_ready`` is high only when
  ``i_opnd_valid`` is high and the tag of ``i_opnd`` was killed in this
  cycle's broadcast or earlier in the current drain window. Any other beat
  waits until a record owes a beat.

Which records owe a beat, and whether the oldest owing record needs a
buffer, is read from their state at the start of the cycle. A record whose
walk had ended, or that was stopped, before the cycle needs none, and its beat
is taken and discarded. A walk end, stop or kill in the cycle changes
``o_opnd_ready`` only from the next cycle. In the broadcast cycle that kills
the oldest owing record, ``o_opnd_ready`` therefore still follows that
record's buffer, and a beat taken then carries a
killed tag and is dropped silently. This keeps the kill broadcast off the
path to ``o_opnd_ready``.

Each beat that is taken is classified, in this order:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Its tag is the tag of the oldest record that owes a beat, and that
       record is not killed in this cycle
     - The record's next beat. It is kept, or discarded when the record's
       walk has ended, it is stopped or it is killed.
   * - Its tag was killed in this cycle's broadcast or earlier in the current
       drain window
     - Dropped silently
   * - Anything else, which is taken only while a record owes a beat
     - Dropped, ``MERR_OPERAND`` is set and an assertion fires

The oldest owing record is matched first, because a trapped instruction that
has retired can still owe beats while its tag belongs to a new instruction.
Index elements are zero-extended to 64 bits at every index EEW. A killed
record keeps no beat from its broadcast cycle on and owes nothing from the
next cycle, so no part of the block ever waits for the beats of a killed
instruction.

TLB port
~~~~~~~~

``o_tlb_req_valid`` and ``i_tlb_req_ready`` form an ordinary valid/ready
handshake, and ready may depend on valid. A presented request stays stable
until it is taken. The TLB answers every request exactly once on
``i_tlb_rsp_valid``, one answer a cycle, in any order, no earlier than the
cycle after it took the request. The TLB is reset with the block, so no
answer to a request from before a reset arrives after it.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tlb_req_t.id``
     - Lookup slot, 0 to ``NUM_LOOKUPS`` - 1; never reused while an answer is
       owed
   * - ``tlb_req_t.vpn``
     - Virtual address bits 63:12
   * - ``tlb_req_t.store``
     - The lookup is for a store
   * - ``tlb_rsp_t.id``
     - ID of the request answered
   * - ``tlb_rsp_t.ppn``
     - Physical page number (physical address bits 55:12), read only when
       ``fault`` is low
   * - ``tlb_rsp_t.fault``
     - The page may not be accessed
   * - ``tlb_rsp_t.access``
     - With ``fault``: an access fault (cause 5 or 7) when high, a page fault
       (cause 13 or 15) when low

The TLB checks permissions, PMP and PMA for the whole 4 KiB page. The
platform's PMP and PMA granularity must be 4 KiB (PMP G = 10), so that one
answer holds for every byte of the page.

A lookup slot holds one page of one instruction. A piece whose page matches a
slot of its own instruction uses that slot, pending or answered. Any other
piece takes a free slot and sends one request. Slots are never shared across
instructions. A slot is freed once its answer has arrived and no held piece
uses it, and a slot of a killed instruction stays taken until its answer
arrives. The walk waits while no slot is free. One instruction can therefore
send several requests for one page, but never two while the first is owed.

An answer whose ID has no owed request is dropped, sets ``MERR_TLB_ID`` and
fires an assertion.

Translation reports
~~~~~~~~~~~~~~~~~~~

A piece is known once the answer for its page is in, or at once when it
needs no lookup. Answers come back in any order, so pieces become known, and
reports leave, in any element order.

When a piece becomes known, it reports the elements that it completes: those
whose last byte lies in it, masked-off elements counted by position. An
element whose bytes span several pieces is reported once, by the first of its
pieces whose page faulted as soon as that piece and the pieces before it are
known, or otherwise by its last piece once all its pieces are known. Its
outcome is:

- cleared, when it is masked off or every page of its bytes answered without
  a fault,
- misaligned, as under "Pieces",
- otherwise a fault whose cause comes from the lowest of its pieces, in
  address order, whose page faulted, and whose tval is the virtual address of
  the element's lowest byte inside that page.

A segment across two pages whose upper page answers first with a fault
therefore still reports the lower page's fault when the lower page faults
too, with the segment's own address as tval.

.. list-table::
   :header-rows: 1

   * - Field of ``xlate_t``
     - Cleared report
     - Fault report
   * - ``tag``
     - VCU tag of the record
     - VCU tag of the record
   * - ``fault``
     - 0
     - 1
   * - ``lo``, ``hi``
     - Every element in ``[lo, hi]`` is cleared
     - ``lo`` is the faulting element and ``hi`` equals ``lo``
   * - ``cause``, ``tval``
     - 0
     - As above

Known pieces that follow one another in one instruction may be merged into
one cleared range, and a report never names two instructions. Up to two
reports leave a cycle, on either port and in any mix of instructions. When
more pieces are ready than the ports take, the oldest pieces in program order
report first. A burst
that is larger waits in a short queue, which holds the walk when it fills.

Let f be the lowest active element in ``[vstart, evl)`` that faults. Every
element in ``[vstart, f)`` is reported cleared exactly once, f is reported
exactly once with its fault, and an element above f is reported at most once,
with its own outcome. Without a fault every element in ``[vstart, evl)`` is
reported cleared exactly once. These hold unless a cutoff below ends the
instruction first.

Memory accesses
~~~~~~~~~~~~~~~

The memory port has its own handshake. ``i_mem_ready`` is the memory side's
acknowledge: an access transfers in a cycle in which ``o_mem_valid`` and
``i_mem_ready`` are both high. The memory side may raise ``i_mem_ready`` only
in a cycle in which ``o_mem_valid`` is high, and may hold it low for any time.
``i_mem_ready`` high while ``o_mem_valid`` is low is a handshake violation: it
is ignored, sets ``MERR_MEM_HANDSHAKE`` and fires an assertion.
``o_mem_valid`` and ``o_mem`` stay stable until the transfer, except that an
access is withdrawn in the cycle in which its record is killed or stopped.
That is the only case in which ``o_mem_valid`` falls without a transfer.

.. list-table::
   :header-rows: 1

   * - Field of ``mem_access_t``
     - Meaning
   * - ``store``
     - Store when high
   * - ``paddr``
     - Physical address of the 32-byte block, bits 4:0 zero
   * - ``bytes``
     - Bit ``j`` set: byte ``paddr + j`` is accessed
   * - ``tag``
     - VCU tag of the record
   * - ``rec``
     - Record index, which tells apart two records with one tag
   * - ``elem``
     - Lowest element with a byte in the access
   * - ``field``
     - Field of the lowest byte in the access
   * - ``last``
     - The piece that ends the walk of an instruction walked up to evl

Accesses leave one a cycle, strictly in program order and, within an
instruction, in piece order. A piece issues once it is known without a fault
and every earlier piece of its instruction has been issued or needed no
access. A piece that faulted is dropped with every later piece of its
instruction. An instruction whose final piece has no active byte, or which
stops, faults or is killed before its final piece, sends no access with
``last`` set.

- A load piece issues once known.
- A store piece issues only when every active element in it is below its
  record's release limit.
- Once a record is stopped at element s, a piece that holds only elements at
  or above s is dropped, and a piece that straddles s issues with ``bytes``
  trimmed to the elements below s.
- No piece of a killed record issues from its broadcast cycle on.

The release limit and the stop reach the issue decision after a delay. With
a release update in cycle t, a unit-stride, fault-only-first, whole-register
or mask store piece can be decided from t + 3 and a strided or indexed store
piece from t + 1. The access is presented in the cycle after the decision.
With a stop notice in cycle t, the record's pieces are not decided in cycle t
or in the two cycles after it, so a trimmed access is presented at t + 4 at the
earliest.

No access therefore holds a byte of an element above the lowest fault f. A
load may still read the bytes of f that lie in a piece before its faulting
piece (a segment across two pages), because that piece issues as soon as it
is known. No store byte at or above the release limit, or at or above a stop,
is ever issued.

Because issue is in order, a load never passes an older store. A younger
load waits behind an older store until that store is released, because
release never depends on younger instructions.

The load return path applies every kill broadcast to the load accesses that
it holds and drops their data, because load data outlives the drain window
and its tag. Every access of a killed record was issued before the broadcast
cycle, so the broadcast covers all of them.

VCU notices
~~~~~~~~~~~

A record lives from its instruction's transfer until its walk has ended and
its last piece, lookup and owed beat are gone. A released store can therefore
outlive its VCU entry, and a killed record can outlive its drain window while
a lookup answer is owed. In both cases its tag can already belong to a new
instruction.

.. list-table::
   :header-rows: 1

   * - Notice
     - Applies to
     - Effect
   * - Retire record (``i_ret.tag``)
     - The live record of the tag
     - The record is retired. Its remaining store pieces still issue.
   * - Kill broadcast (``i_kill_mask``)
     - The live record of each named tag, after this cycle's retire record
     - The record is dead from this cycle on. Nothing more of it is walked,
       reported or issued, and its beats are dropped.
   * - Trap event (``ANS_TRAP``)
     - The live record of ``i_ans_event.tag``
     - Stopped at ``i_ans_event.vstart``
   * - Trim event (``ANS_TRIM``)
     - The live record of ``i_ans_event.tag``
     - Stopped at ``i_ans_event.vl``
   * - Interrupt accept with ``after`` and ``idle`` low
     - The live record of ``i_irq_accept.tag``
     - Stopped at ``i_irq_accept.vstart``
   * - Release update (``i_rel``)
     - The live record of ``i_rel.tag``
     - Release limit set to ``i_rel.limit``

A record is live while it is neither retired nor dead, and at most one record
of a tag is live at a time. A notice that finds no live record is ignored. An
interrupt accept with ``after`` or ``idle`` high stops nothing, and answer
events of other kinds are ignored. A record's release limit starts at its
vstart. A stopped record walks nothing further and issues no access of an
element at or above its stop.

The cutoffs at the report port are:

- nothing for a record after the cycle in which its trap or trim event, or
  the interrupt accept that stops it, is on the notice inputs,
- nothing for a killed record later than 2 cycles after the broadcast (the
  VCU allows ``KILL_DRAIN``).

The access port issues nothing for a killed record from the broadcast cycle
on, and nothing that a stop excludes from the cycle after the stop notice.

The block meets a stricter kill cutoff than the rule above. The report unit
gates its outputs with the kill and stop notices of the same cycle, so no
report of a killed record leaves in or after the broadcast cycle. The rule of
2 cycles stays the contract of the port, and a design that uses the slack
still meets it.

Errors
~~~~~~

``o_err_status`` holds one sticky bit for each kind of protocol error. A bit
is set at most 3 cycles after the offending input and stays high until reset.
The offending transfer is dropped, and none of these errors changes any other
instruction.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``MERR_TLB_ID``
     - TLB answer whose ID has no owed request
   * - 1
     - ``MERR_OPERAND``
     - Operand beat, taken while a record owes a beat, that is neither the
       oldest owing record's next beat nor of a tag killed in the current
       drain window
   * - 2
     - ``MERR_INSTR_FIELDS``
     - Instruction with inconsistent fields
   * - 3
     - ``MERR_MEM_HANDSHAKE``
     - ``i_mem_ready`` high while ``o_mem_valid`` is low

The beats of an instruction dropped for its fields belong to no record. They
wait while no record owes a beat, and set ``MERR_OPERAND`` when they are taken
because a later record owes one.

Reset
~~~~~

A cycle in which ``i_rst_n`` is low is a reset cycle. At its end every
record, lookup slot, piece and buffered beat is dropped, every sticky error
bit is low and the drain window is closed. In a reset cycle ``o_instr_ready``,
``o_opnd_ready``, ``o_tlb_req_valid``, ``o_xlate_valid`` and ``o_mem_valid``
are low whatever the inputs, and ``i_tlb_rsp_valid`` and ``i_mem_ready`` are
ignored. The first cycle after reset accepts an instruction. The block has
one reset, which the TLB shares. Inputs must obey their rules across a reset:
no instruction, beat, answer or notice from before the reset is presented
after it. Storage written only at intake, on walk or on an answer is not
reset and is never read before it is written.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Figure
   * - Unit-stride, whole-register and mask streaming, TLB hits, memory
       ready
     - One 32-byte access a cycle
   * - Strided or indexed, TLB hits, memory ready
     - One element, or one segment piece, a cycle
   * - Instruction transfer with vstart = 0 (TLB ready, a slot free) to its
       first TLB request
     - ``o_tlb_req_valid`` at most 3 cycles later
   * - Piece on a page already answered, walked in cycle t, to its report
     - By t + 2
   * - TLB answer in cycle t to its reports
     - The first two by t + 2, then two a cycle
   * - Kill broadcast in cycle t to the last report of a killed record
     - By t + 2

The first-request figure counts from the transfer of the instruction, or
from the transfer of the beat that the first element needs (the mask beat,
then the first index beat) when that beat comes later. For an instruction
that needs both, the later of the two counts. For an instruction with vstart > 0 that needs
the multiply, the multiply adds 3 cycles for the unit-stride,
fault-only-first, whole-register and mask modes and 2 cycles for strided
accesses.

Finish time
~~~~~~~~~~~

An instruction has finished when every element of ``[vstart, evl)`` has been
reported and its access with ``last`` set has transferred, so that every
access of it has transferred. Its finish time is counted from its transfer or,
when an earlier instruction is still held and has not finished, from the cycle
in which the last such instruction finishes. With a count that starts in
cycle t, the instruction finishes no later than cycle t + B, where

  B = 6 + P + S * Q, plus 3 when vstart > 0

with P the pieces and Q the lookups of the instruction from the table below,
and S = ceil(6 / ``NUM_LOOKUPS``) - 1. S is 0 with the 8 lookup slots of this
block and 2 in the proofs' reduced build with 2 slots.

.. list-table::
   :header-rows: 1

   * - Mode
     - Pieces P
     - Lookups Q
   * - Unit-stride, fault-only-first, whole-register, mask
     - 32-byte blocks that hold a byte from element vstart, field 0, to the
       end of element evl - 1
     - 4 KiB pages that hold a byte of the same span
   * - Strided without segments
     - evl - vstart
     - evl - vstart
   * - Strided segments
     - The sum over the segments of the 32-byte blocks that each segment
       touches
     - The sum over the segments of the pages that each segment touches

The bound holds when, from the transfer of the instruction until it has
finished, all of the following are true:

- the TLB takes every request in the cycle in which it is presented and
  answers each one without a fault in the cycle after it took it,
- ``i_mem_ready`` is high in every cycle in which ``o_mem_valid`` is high,
- no kill broadcast, trap or trim event, or interrupt accept that stops a
  record arrives (retire records and release updates may),
- the instruction is neither masked nor indexed, and its base, and for a
  strided access its stride, is a multiple of the EEW in bytes,
- a store is released up to evl in its transfer cycle, so its release limit
  never holds an access.

The terms come from the pipeline. The walk hands on one piece a cycle, and 6
cycles cover the transfer to the first piece and the last piece to its access
and report. A lookup slot is held for 6 cycles from the walk of the first
piece on its page (request, answer, known, access, queue pop, slot free), so
with fewer than 6 slots each lookup can hold up the walk by S cycles. The
start-address multiply for vstart > 0 adds 3 cycles. A strided element is
counted as a lookup of its own even when it shares a page with the one before,
which only loosens the bound. For example, a strided load of 8 elements, each
on a page of its own, finishes within 14 cycles in this block and within 30
cycles in the reduced build.

The assertion ``a_finish_in_time`` checks the bound in every simulation of the
block, for each instruction whose environment met the conditions, and
``make formal-mau`` checks it on the reduced build (see "Formal proofs",
section "Memory address unit"). Each simulation prints how many instructions
met the conditions and the least slack between bound and finish. In
``make test TESTS=tb_mau`` the least slack was 1 cycle, in the loads of the
``mau_fig_finish`` test.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Retire record and kill broadcast for one tag in one cycle
     - The retire record applies first. The kill then names the instruction
       dispatched into the freed VCU slot, and leaves the retired record
       alone.
   * - Retire record for a tag and the transfer of a new instruction with
       that tag
     - The retire record applies to the old record. The new record is live
       from the next cycle.
   * - Kill broadcast naming the tag of the instruction being transferred
     - The instruction is dropped.
   * - Trap, trim or stopping interrupt notice, or release update, naming the
       tag of the instruction being transferred
     - It applies to the new record. The VCU's rules make it impossible for
       an older record of that tag to be live.
   * - Two stops for one record
     - The lower one is kept. The VCU sends at most one.
   * - Stop and release update for one record in one cycle
     - Both apply.
   * - Notice for a tag whose only records are retired or dead
     - Ignored.
   * - Kill of a record in the cycle its access is presented
     - The access is withdrawn and never issued.
   * - Stop of a record in the cycle its access is presented
     - The access is withdrawn. From the next cycle it issues trimmed, or is
       dropped when it holds no element below the stop.
   * - Kill of a record with a lookup answer owed
     - The slot stays taken until the answer arrives, which is then
       consumed. The record stays allocated meanwhile but is never live.
   * - Two pieces of one instruction on one page
     - They share one slot and one request.
   * - Pieces of two instructions on one page
     - Each instruction has its own slot and request.
   * - TLB answer and a new piece for the same pending slot in one cycle
     - The piece joins the slot and is known with the answer.
   * - Beat of a killed tag and the oldest owing record with that tag (a
       retired, trapped record)
     - The beat belongs to the owing record, because beats arrive in program
       order.
   * - Beat presented before the cycle after its instruction's transfer
     - It waits, because no record owes a beat until then. It is taken from
       the cycle after the transfer, as the record's first beat.
   * - Beat of a tag killed in the current drain window while no record owes
       a beat
     - Taken and dropped silently.
   * - Beat in the cycle its record is killed
     - Dropped silently.
   * - Beat for a record whose walk has ended or that is stopped
     - Taken and discarded.
   * - Two reports for one instruction in one cycle
     - Both are sent, on the two ports, in either order.
   * - Fault known for an instruction while a lower piece is pending
     - The walk stops. The lower piece is still reported, and a lower fault
       found later is reported too and wins at the VCU.
   * - Memory-port handshake violation and an access in one cycle
     - An ``i_mem_ready`` in a cycle without ``o_mem_valid`` transfers
       nothing, and the next access waits for its own acknowledge.

Unit boundaries
~~~~~~~~~~~~~~~

The top level ``avc_mau`` joins seven units, each in its own file, and holds
the sticky error register. Every unit takes ``i_clk``, ``i_rst_n`` and
``i_test_en``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Owns
   * - Intake
     - ``avc_mau_intake``
     - Instruction handshake, field checks, the drop of killed
       instructions, the start offset multiply
   * - Records
     - ``avc_mau_records``
     - The records (tag, shape, start address, release limit, stop, dead,
       retired, walk done), their program order, the VCU notices and the
       drain window
   * - Operands
     - ``avc_mau_operand``
     - Mask and index beats, two deep each, and the index element of the
       walk's current element
   * - Walk
     - ``avc_mau_walk``
     - The address walk, one piece a cycle, misalignment and mask checks,
       the stop of the walk at a known fault
   * - Translation
     - ``avc_mau_xlate``
     - Lookup slots, page reuse within an instruction, TLB requests and
       answers, the known state of every piece
   * - Reports
     - ``avc_mau_report``
     - The element ranges of known pieces, segments across pages, merging,
       the two report ports and their cutoffs
   * - Access
     - ``avc_mau_access``
     - The piece queue, in-order issue, store release, stop trimming and
       kill drop

Per-record vectors are indexed by record index. Signals marked "comb" are
combinational in the cycle named. Every other output comes from registered
state.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``alloc``, ``alloc_rec``, ``alloc_record``
     - intake
     - records, operand, access
     - Comb: the instruction becomes record ``alloc_rec`` with the
       ``mau_record_t`` given, whose start is ``base`` for now
   * - ``alloc_start_wait``
     - intake
     - records
     - Comb: the record's start comes later from the multiply
   * - ``start_valid``, ``start_rec``, ``start_addr``
     - intake
     - records
     - The start address of a record with vstart > 0
   * - ``free_valid``, ``free_rec``
     - records
     - intake
     - Comb: a record is free or is freed in this cycle, and the lowest such
       record
   * - ``rec[NUM_RECORDS]``
     - records
     - every unit
     - Fields written at allocation (``mau_record_t``); start is the
       address of element vstart, field 0, or ``base`` for indexed
       accesses
   * - ``rec_state[NUM_RECORDS]``
     - records
     - every unit
     - ``rec_state_t``: valid, dead, retired, walk done, stop, release
       limit, and ``report_cut``, set from the cycle after a stop or a
       kill
   * - ``rec_older[NUM_RECORDS]``
     - records
     - operand
     - Bit s of row r: record s is older than record r
   * - ``rec_kill_now``
     - records
     - every unit
     - Comb: the record is killed by this cycle's broadcast (valid, not
       retired after this cycle's retire record, not dead, its tag named)
   * - ``rec_stop_now``
     - records
     - every unit
     - Comb: this cycle's trap or trim event or interrupt accept stops the
       record
   * - ``drain_killed[NUM_ENTRIES]``
     - records
     - intake, operand
     - Comb: VCU tags killed by this cycle's broadcast or earlier in the
       current drain window
   * - ``walk_valid``, ``walk_rec``
     - records
     - walk, operand
     - The oldest record whose walk has not ended, once its start address
       is written. The walk serves only this record.
   * - ``walk_next_valid``, ``walk_next_rec``
     - records
     - walk
     - The record after ``walk_rec`` in program order whose walk has not
       ended, once its start address is written. The walk reads its mask,
       index and start while it finishes ``walk_rec``, so ``opnd_rec`` can
       name it before ``walk_rec`` ends.
   * - ``walk_end``, ``walk_end_rec``
     - walk
     - records, operand
     - Comb: the walk of the record is over, because every piece was handed
       to translation, or it stopped at a fault, a stop or a kill. A dead,
       stopped or retired record at the walk is ended. A record killed or
       stopped while it is not ``walk_rec`` is ended by the records unit.
   * - ``xlate_rec_busy``
     - xlate
     - records
     - A lookup slot is taken for the record or a piece of it is inside
       translation
   * - ``access_rec_busy``
     - access
     - records
     - A piece of the record is in the piece queue or the report path
   * - ``opnd_rec_busy``
     - operand
     - records
     - The record owes beats or holds buffered beats
   * - ``opnd_rec``, ``idx_req_valid``, ``idx_req_elem``
     - walk
     - operand
     - Comb: the record whose operands the walk reads (``walk_rec`` or
       ``walk_next_rec``) and the element whose index it needs
   * - ``mask_valid``, ``mask``
     - operand
     - walk
     - Comb: the mask beat of ``opnd_rec`` is present, bit i for element i
   * - ``idx_valid``, ``idx_value``
     - operand
     - walk
     - Comb: the index of ``idx_req_elem`` is present, zero-extended to
       ``VA_W``
   * - ``walk_start``, ``walk_start_rec``
     - walk
     - xlate
     - Comb: the walk takes up the record
   * - ``piece_valid``, ``piece``, ``piece_ready``
     - walk, xlate
     - xlate, walk
     - One ``piece_t`` a cycle from the walk into translation
   * - ``rec_fault_known``
     - xlate
     - walk
     - A fault of the record is known, so the walk stops
   * - ``queue_push``, ``queue_piece``, ``queue_slot``, ``queue_ready``
     - xlate, access
     - access, xlate
     - One ``piece_t`` a cycle into the piece queue; ``queue_ready`` comes
       from the queue's registered occupancy
   * - ``slot[NUM_LOOKUPS]``
     - xlate
     - report, access
     - ``slot_state_t`` of each slot, stable while a held piece uses it
   * - ``piece_pop``, ``pop_slot``, ``pop_lookup``
     - access
     - xlate, report
     - A piece left the queue, and its slot's use count falls by one when
       ``pop_lookup`` is high
   * - ``entry_valid``, ``entry_piece``, ``entry_slot``, ``queue_head``,
       ``queue_pushed``, ``push_index``
     - access
     - report
     - The piece queue as the report unit reads it: each entry, the oldest
       entry, and the entry written in this cycle
   * - ``report_owed``
     - report
     - access
     - The entry's report has not left yet, so the entry stays in the queue
   * - error pulses
     - intake, operand, xlate, access
     - top
     - ``MERR_INSTR_FIELDS``, ``MERR_OPERAND``, ``MERR_TLB_ID`` and
       ``MERR_MEM_HANDSHAKE``, gathered into ``o_err_status``

The walk waits while a mask or index that it needs is not present. The
operand unit frees an index beat once the walk asks for an element of a
later group, and drops every buffered beat of a record on its walk end, kill
or stop.

A record is freed at the end of a cycle in which it is valid, its walk has
ended (registered), and ``xlate_rec_busy``, ``access_rec_busy`` and
``opnd_rec_busy`` are all low. Whether it is live, retired or dead does not
matter. A record freed in a cycle can take the instruction transferred in that
cycle, so its valid bit need not fall between two instructions. The access
unit therefore restarts its release and stop lags on ``alloc`` rather than on
a falling valid bit. The busy bits must cover, from the cycle after it is handed over,
every piece that the walk handed to translation up to and including the
cycle of ``walk_end``.

``piece_t`` describes one piece. ``bytes`` holds its active bytes.
``lookup`` says it has an active byte and is not misaligned, so it needs the
slot ``queue_slot``. ``misaligned`` marks the misaligned fault of
``fault_elem``, known at once. ``completes``, ``elem_lo`` and ``elem_hi``
give the elements whose last byte lies in the piece, and ``chain`` says that
``elem_lo`` began in an earlier piece of the same record, which must be known
before ``elem_lo`` is reported. ``fault_elem`` and ``fault_vaddr`` are the
lowest active element with a byte in the piece and the address of its first
byte in the piece. ``field`` is the field of the first active byte and
``last`` marks the final piece of a walk up to evl.

Lane issue and chaining scoreboard
----------------------------------

The lane issue and chaining scoreboard (``avc_issue``) holds every vector
instruction from its VCU dispatch until it retires or is killed, splits it into
steps of one element group each and sends the steps to the five FUs, in
program order for each FU. A step leaves as soon as every older instruction
has written the registers that it reads (chaining at register granularity) and
no older instruction still has to read or write the registers that it writes.
The block also reads the mask and index registers of vector memory
instructions and sends them to the memory address unit as operand beats. It
decodes no RVV opcode: the scalar core's decode sends the shape of every
operand with the instruction.

``avc_issue`` has the VCU's clock, ``i_clk`` at 400 MHz, and its synchronous
active-low reset ``i_rst_n``. Every port is sampled on the rising edge of
``i_clk``. The types are in ``rtl/avc_issue_pkg.sv``, which imports
``avc_pkg``. The operand beat is the MAU's ``mau_operand_t``. Elements, EEW,
evl, vstart, nf, VCU tags and scalar tags mean what they mean at the VCU's
ports.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``NUM_ENTRIES``
     - 16
     - Entries, one for each VCU tag, as in ``avc_pkg``
   * - ``NUM_REGS``
     - 32
     - Vector registers; register masks have one bit each
   * - ``NUM_SRCS``
     - 3
     - Source operands besides the mask (vs1, vs2, and vd or vs3 as a source)
   * - ``NUM_LANES``
     - 4
     - Lane ``l`` holds bits ``64l`` to ``64l + 63`` of every register
   * - ``JOB_DEPTH``
     - 32
     - Memory instructions whose operand reads are outstanding
   * - ``BEAT_DEPTH``
     - 3
     - Operand beats buffered between the register read and the MAU
   * - ``KILL_DRAIN``
     - 4
     - The VCU's drain window, as in ``avc_pkg``

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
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
     - An instruction is dispatched in this cycle
   * - ``i_disp``
     - in
     - ``issue_disp_t``
     - Tags, FU, lengths and operand shapes of the instruction
   * - ``o_step_valid``
     - out
     - ``[NUM_FUS]``
     - A step is presented to each FU
   * - ``o_step``
     - out
     - ``issue_step_t [NUM_FUS]``
     - The step
   * - ``i_step_ready``
     - in
     - ``[NUM_FUS]``
     - The FU takes the step in this cycle
   * - ``i_cpl_valid``
     - in
     - ``[NUM_FUS]``
     - Completion report of each FU, as sent to the VCU
   * - ``i_cpl``
     - in
     - ``complete_t [NUM_FUS]``
     - Tag, group and field of the report; the flags are not read
   * - ``i_kill_valid``, ``i_kill_mask``
     - in
     - 1, ``[NUM_ENTRIES]``
     - The VCU's kill broadcast
   * - ``i_ans_event_valid``, ``i_ans_event``
     - in
     - 1, ``answer_t``
     - The VCU's trap or trim event
   * - ``i_irq_accept_valid``, ``i_irq_accept``
     - in
     - 1, ``irq_accept_t``
     - The VCU's interrupt accept
   * - ``i_ret_valid``, ``i_ret``
     - in
     - 1, ``retire_t``
     - The VCU's retire record
   * - ``o_rf_read_valid``
     - out
     - 1
     - Register read for an operand beat
   * - ``o_rf_read_reg``
     - out
     - ``vreg_t``
     - Register to read
   * - ``i_rf_read_data``
     - in
     - ``[VLEN]``
     - The register's value, in the cycle after the read
   * - ``o_opnd_valid``
     - out
     - 1
     - Operand beat presented, to the MAU's ``i_opnd_valid``
   * - ``o_opnd``
     - out
     - ``mau_operand_t``
     - VCU tag and 256 data bits
   * - ``i_opnd_ready``
     - in
     - 1
     - The MAU takes the beat in this cycle
   * - ``o_err_status``
     - out
     - ``[ISSUE_ERR_W]``
     - Level: sticky protocol error bits

The notice inputs are driven from the VCU's outputs of the same names in the
cycle in which the VCU drives them, as at the MAU. ``o_step_valid`` and
``o_opnd_valid`` never depend on the ready inputs of the same cycle, and
``o_rf_read_valid`` never depends on ``i_opnd_ready``.

Dispatch
~~~~~~~~

The scalar core sends every instruction that the VCU accepts on
``i_disp_valid`` in the cycle of its VCU transfer, with the VCU tag that the
VCU gives it. There is no ready: entries are indexed by VCU tag, and the VCU
never hands out a tag that is in use, except in the cycle in which it retires
the tag's entry (see "Freeing").

.. list-table::
   :header-rows: 1

   * - Field of ``issue_disp_t``
     - Meaning
   * - ``tag``
     - VCU tag
   * - ``stag``
     - Scalar tag, matched against retire records
   * - ``fu``
     - FU that executes the steps (``op_class_e``)
   * - ``evl``, ``vstart``
     - Effective length and vstart, as sent to the VCU
   * - ``eew``
     - Step EEW, which sets the element groups that the steps follow: the
       destination EEW, or for an instruction whose destination is written
       at the end, the EEW of the source that it steps over
   * - ``nf_m1``
     - Fields minus one of a segment access, else 0
   * - ``masked``
     - Every step reads v0, and a memory instruction owes a mask beat
   * - ``dst``
     - Destination shape (``issue_dst_t``)
   * - ``src[3]``
     - Source shapes (``issue_src_t``): vs1, vs2, and vd or vs3 read as a
       source, in any slot order

Each operand shape has a ``kind``, a ``base`` register, a ``count`` (log2 of
its register count: 1, 2, 4 or 8 registers, or for a segment field G =
max(EMUL, 1)) and its own ``eew``, which the lane mask and the index reads
use and which is not read for an end destination. Write ``G`` for
``2^count``, ``E = 256 / step EEW`` for the elements of a group, and ``E_i =
256 / eew`` of an index source for the elements of an index register.

.. list-table::
   :header-rows: 1

   * - Kind
     - Registers read or written by step (g, f)
   * - ``SRC_STEP``, ``DST_STEP``
     - ``base + f*G + g`` (``f = 0`` outside a segment)
   * - ``SRC_HALF``
     - ``base + (g >> 1)``: a widening source at half the step EEW
   * - ``SRC_DOUBLE``
     - ``base + 2g`` and ``base + 2g + 1``: a narrowing source at twice the
       step EEW. At fractional LMUL the wide source fits one register, and
       the decoder sends it as ``SRC_STEP``.
   * - ``SRC_WHOLE``
     - Every register of the group, by every step (gathers, slides,
       compress)
   * - ``SRC_FIRST``
     - ``base``, by the first step only (the scalar operand of a reduction)
   * - ``SRC_INDEX``
     - None: the index register groups are read for operand beats
   * - ``DST_END``, ``DST_MASK``
     - ``base``, counted as written by every step and written by the
       completion of group 0 (reductions, and mask-producing instructions
       for ``DST_MASK``)
   * - ``SRC_NONE``, ``DST_NONE``
     - None

Register numbers are taken modulo 32. The offset ``f*G + g`` (and ``2g + 1``)
is taken modulo 8.

A shape is well-formed when every operand's base is a multiple of its ``G``,
no operand runs past v31, every register offset above is below 8 before the
modulo, and the group range below has at most 8 groups. A dispatch that is not
well-formed is still taken and sequenced, because the VCU has already accepted
it, and it sets ``IERR_SHAPE``. One that fails the last two conditions is
malformed. Its group range ends at group 7 at the latest, and it has no steps,
and holds nothing, when its first group is above 7. It holds all eight offset registers of its
``DST_STEP`` destination in W until it is freed, and all eight offset
registers of each per-step and whole-group source in R until its last step is
taken, so that a younger instruction can only wait longer behind it. An
operand runs past v31 when its base plus its declared register count (``nf*G``
for a segment field) exceeds 32. An index range that reaches index group 8
or more, or spans more than 8 registers, also makes the shape malformed. Only
the first 8 index groups of its range are then read, and the index offset is taken modulo 8 like the other offsets, so
index group k is read from ``base + (k mod 8)``.

Steps
~~~~~

An instruction has steps when vstart < evl. Its groups run from ``vstart / E``
to ``(evl - 1) / E``, and each group has ``nf_m1 + 1`` steps, in the order
(g, 0), (g, 1), ... (g, nf_m1), then group g + 1. An instruction with no
steps issues nothing and is never held, and its W and R are empty.

.. list-table::
   :header-rows: 1

   * - Field of ``issue_step_t``
     - Meaning
   * - ``tag``
     - VCU tag
   * - ``group``, ``field``
     - Element group at the step EEW, and segment field
   * - ``elem_lo``, ``elem_hi``
     - The step's part of [vstart, evl): from ``max(vstart, g*E)`` to
       ``min(evl, (g+1)*E) - 1``; the segment index for a segment access
   * - ``lanes``
     - Lane mask, below
   * - ``first``
     - The instruction's first step, (vstart / E, 0)
   * - ``last``
     - The step at the end of the group range as it stood when the step was
       formed; a stop can remove the steps after a step that was presented
       with ``last`` low
   * - ``dst_reg``
     - First register that the step writes, or ``dst.base``
   * - ``src_reg[3]``
     - First register that the step reads from each source, or its base
   * - ``read_regs``, ``write_regs``
     - Every register that the step reads (v0 included when ``masked``) and
       writes

The lane mask is the union of these lanes. A register holds elements at
``2^k`` bits each, and element ``i`` of a per-step operand sits at bits
``(i * 2^k) mod 256`` of its register, so the lanes that hold elements
``[lo, hi]`` are the lanes of bits ``lo * 2^k`` to ``(hi + 1) * 2^k - 1``,
modulo 256, or every lane when that span is 256 bits or more.

- ``DST_STEP``: the step's elements at ``dst.eew``.
- ``DST_MASK``: the step's elements at one bit each (the result bits).
- ``DST_END``: lane 0.
- ``SRC_STEP``, ``SRC_HALF``, ``SRC_DOUBLE``: the step's elements at the
  source's own ``eew``.
- ``SRC_FIRST``: lane 0 on the first step.
- ``masked``: the step's elements at one bit each (the mask bits in v0).
- ``SRC_WHOLE``, or ``fu`` of ``FU_PERM``: every lane.

For example, ``vnsrl.wi v1, v2, 0`` at e8 with vl = 8 has lanes 0 and 1,
because its source elements 4 to 7 at EEW 16 lie in lane 1.

A step on ``o_step`` stays stable until the FU takes it, unless it is dropped
by a kill, a stop or a retire record (below), which can withdraw it. For each
FU, the steps of an instruction leave in order, and a step of an instruction
leaves only after every step of every older instruction of the same FU has
been taken or dropped. A load step is the permit to write its destination
register. An FU reads the register file in the cycle after it takes a step.

Scoreboard
~~~~~~~~~~

For every instruction D in the block, W(D) is the set of registers that D
still has to write and R(D) the set that it still has to read. A step s of
instruction C is presented only when, for every D that is older than C (in
dispatch order):

- the registers that s reads are not in W(D) (read after write),
- the registers that s writes are not in W(D) (write after write),
- the registers that s writes are not in R(D) (write after read).

A younger instruction never holds an older one back, and an instruction's own
steps are never checked against each other. Because every hold points to an
older instruction, the oldest instruction with steps left is never held.

.. list-table::
   :header-rows: 1

   * - Set
     - Holds
     - A register leaves it
   * - W(D)
     - The registers written by D's steps
     - When the completion report that writes it arrives: the report of
       (g, f) for ``DST_STEP``, of group 0 for an end destination. Also when
       a stop drops every step that writes it.
   * - R(D), steps
     - The registers read by the steps that D has still to have taken
     - In the cycle after the FU takes the last step that reads it, or drops
       that step. v0 and a whole-group source leave with the last step.
   * - R(D), operands
     - v0 and the index registers that the operand reads of a memory
       instruction still have to read
     - In the cycle after its register read

A completion report in cycle t removes its register from W no earlier than
cycle t + 1, and a step that waits for it follows within the figure under
"Timing". Registers of steps that are dropped by a stop leave W and R no
earlier than the cycle after the stop. A killed or freed instruction has
empty W and R from the cycle after the notice.

Operand reads
~~~~~~~~~~~~~

A memory instruction (``fu`` of ``FU_LOAD`` or ``FU_STORE``) with steps owes
operand beats when it is masked or has a ``SRC_INDEX`` source. Its reads are,
in order: v0 when masked, then the index registers ``base + k`` for ``k`` from
``vstart / E_i`` to ``(evl - 1) / E_i``. This is exactly the beat order of the
MAU's operand port.

Reads are served one instruction at a time in program order, one read a
cycle. The instruction's reads may start in the cycle after its dispatch. A
read waits while its register is in W of any instruction older than its own
and still in the block. Once an instruction has retired, its remaining reads
wait for nothing: the MAU discards the beats of a stopped instruction above
its stop, and a retired instruction needs no others. The reads of a retired
instruction are still made and their beats still sent, because the MAU
expects every owed beat.

``i_rf_read_data`` must hold the value of the register named in the previous
cycle's read, as it stood before the writes of the read cycle. The scoreboard
never reads a register that can be written in that cycle. The value goes into a beat buffer of ``BEAT_DEPTH`` entries and
is presented from the next cycle, so a read in cycle t can reach
``o_opnd_valid`` in t + 2. A read is made only when a buffer entry is free for
its data at the start of the cycle, counting the read still in flight, so
nothing is lost while ``i_opnd_ready`` is low. The third entry covers the beat
that leaves in the same cycle, so that one beat a cycle flows without the read
waiting on ``i_opnd_ready``. Beats leave in read order. A beat that a kill or a
replacing dispatch discards can keep its entry until the beats ahead of it
have left, so while ``i_opnd_ready`` is low such entries can hold back the
reads behind them.

Notices
~~~~~~~

The block applies the VCU's notices in the cycle they arrive.

.. list-table::
   :header-rows: 1

   * - Notice
     - Applies to
     - Effect
   * - Kill broadcast
     - Every instruction named by ``i_kill_mask``, including one dispatched
       in the previous cycle (see "Timing")
     - Dropped. From the next cycle no step, read or beat of it is
       presented, its outstanding read's data is discarded, and its W and R
       are empty.
   * - Trap event (``ANS_TRAP``), trim event (``ANS_TRIM``)
     - The instruction with ``i_ans_event.tag``
     - Stopped at ``i_ans_event.vstart`` or at ``i_ans_event.vl``
   * - Interrupt accept with ``after`` and ``idle`` low
     - The instruction with ``i_irq_accept.tag``
     - Stopped at ``i_irq_accept.vstart``
   * - Retire record
     - The instruction with ``i_ret.tag`` whose scalar tag is ``i_ret.stag``
     - Freed. Any step of it still presented is withdrawn from the next
       cycle.

A notice that names no instruction in the block is ignored, and so is a stop
that names the instruction in the dispatch stage. The VCU never sends one,
because it decides a stop only for an instruction that it dispatched at least
two cycles before.

A stop at element S drops every step whose group starts at or above S (g*E
at or above S, for every field of a segment), including one that is
presented: from the next cycle no such step is presented. This is the VCU's
rule for the groups that a stopped instruction still owes (see "Stop point"),
so the steps of the groups below S still issue, because those groups must
complete before the instruction retires. A group whose first element g*E is
below S keeps its step even when vstart or S lies inside it, and the FU then
writes only the elements below ``o_wr_elem_limit``, which can be none. A stop
at 0 drops every step. Stops do not change operand reads. An FU or the MAU drops what it takes for a
killed tag in the broadcast cycle itself. An FU drops a taken step at or
above a stop unless the VCU has already granted its write, because the VCU
still owes every group granted before the stop (see "Stop point"), and the FU
then completes it.

Freeing
~~~~~~~

An instruction is freed by its retire record, which the VCU sends one cycle
after it retires the entry. Because the VCU can dispatch into a slot in the
cycle in which it retires the slot's entry, a dispatch can name a tag whose
entry is still in the block. The new instruction then replaces the old one in
the block's dispatch stage in the cycle after its dispatch, which is the
cycle of the old entry's retire record, and the record, matched by scalar
tag, frees only the old entry. By then the old entry has no steps, writes or
reads left in the scoreboard. Its operand reads, if any are still owed,
continue in program order.

Errors
~~~~~~

Every error sets a sticky bit in ``o_err_status`` within 3 cycles of the
input that causes it and fires an assertion, and none of them changes another
instruction. A dispatch that a kill drops in its dispatch stage sets no error
bit.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Case and handling
   * - 0
     - ``IERR_CPL_FREE``
     - Completion report for a tag with no instruction, outside a drain
       window. Ignored. The block times ``KILL_DRAIN`` cycles from each kill
       broadcast itself, the broadcast cycle first, and reports in those
       cycles for tags with no instruction are ignored silently.
   * - 1
     - ``IERR_CPL_REG``
     - Completion report whose register is not in W of its instruction (a
       repeated report, a group without a destination register, or a group
       dropped by a stop). Ignored. Reports of an instruction with
       ``DST_NONE`` are never checked.
   * - 2
     - ``IERR_SHAPE``
     - Dispatch that is not well-formed (see "Dispatch"). Sequenced as
       described there.
   * - 3
     - ``IERR_REPLACE``
     - Dispatch that replaces an instruction for which no retire record
       arrives in the replacement cycle. The old instruction is dropped as if
       killed.
   * - 4
     - ``IERR_JOB_OVERFLOW``
     - A memory instruction that owes beats finds ``JOB_DEPTH`` instructions
       with outstanding reads. Its reads are not made. v0 and its index
       registers stay in its R until it is freed. This can only happen when
       the MAU keeps its operand ready low for a long time.

Reset
~~~~~

A cycle with ``i_rst_n`` low drops every instruction, step, read and beat and
clears the error bits. In it no valid output is high and no transfer takes
place, and a dispatch is ignored. The first cycle with ``i_rst_n`` high takes
a dispatch. Operand storage that is written before it is read is not reset.

Timing
~~~~~~

A dispatch in cycle t is held in the dispatch stage in cycle t + 1 and joins
the scoreboard at the end of t + 1. A kill broadcast in t + 1 that names it
drops it there. The VCU's rules make sure that a kill never names a tag
dispatched in the broadcast cycle itself.

.. list-table::
   :header-rows: 1

   * - Path
     - Figure
   * - Steps of instructions with no holds, every FU ready
     - One step per FU per cycle, all five FUs at once, and one operand
       beat a cycle
   * - Dispatch in cycle t of an instruction with no hold to its first step
       on ``o_step_valid``
     - By t + 3
   * - Completion report in cycle t that removes the last register a step
       waits for, to that step on ``o_step_valid``
     - By t + 3, when the step is the next of its FU
   * - Older reader's step taken in cycle t, to a held writer's step on
       ``o_step_valid``
     - By t + 3, when the step is the next of its FU
   * - Kill broadcast in cycle t
     - Nothing of a killed tag presented from t + 1

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Dispatch stage and retire record for one tag in one cycle
     - The record is matched by scalar tag. It frees the old entry, and the
       new instruction takes the slot.
   * - Kill broadcast naming the instruction in the dispatch stage
     - The instruction is dropped and never presents anything.
   * - Completion report and kill broadcast for one tag in one cycle
     - The kill wins. The report is ignored without an error.
   * - Stop and a presented step of the same instruction in one cycle
     - A step whose group starts below the stop stays presented. Any other
       step can be taken in that cycle, and the FU drops it. From the next
       cycle it is withdrawn.
   * - Stop and kill of one instruction in one cycle
     - The kill wins.
   * - Trap or trim event and interrupt accept for one instruction in one
       cycle
     - The lower stop wins. The VCU sends at most one.
   * - An older step that reads a register taken in cycle t, and a younger
       step that writes it
     - The register leaves R(D) in t + 1, so the writer can be presented
       from t + 1 at the earliest.
   * - An older step that writes a register, and a younger step that reads
       it
     - The reader waits for the completion report; it can be presented from
       the cycle after the report at the earliest.
   * - Beat or read of a tag killed in this cycle
     - A beat presented in the broadcast cycle can be taken by the MAU, which
       drops it. A read made in that cycle, and the data of a read made in the
       previous cycle, are discarded.
   * - Retire record for an instruction with operand reads left
     - The reads continue, and a later kill of the same tag names the new
       instruction only.
   * - Retire record and kill broadcast for one tag in one cycle
     - The record applies first and frees the old instruction, whose operand
       reads continue. The kill names only the instruction in the dispatch
       stage.
   * - Completion report for one register from two FUs in one cycle
     - One removes it and the other finds it gone; ``IERR_CPL_REG`` is set.

Unit boundaries
~~~~~~~~~~~~~~~

The top level ``avc_issue`` joins five units, one sequencer for each FU, and
holds the sticky error register. Every unit takes ``i_clk``, ``i_rst_n`` and
``i_test_en``. Per-entry vectors are indexed by VCU tag. Signals marked
"comb" are combinational in the cycle named; every other output is a
register.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``alloc_valid``, ``alloc_tag``, ``alloc_shape``, ``alloc_end``
     - intake
     - table, seq
     - Comb: the staged instruction joins entry ``alloc_tag`` at the end of
       this cycle, with its ``issue_shape_t`` and one past its last group
       (``first_group`` when it has no steps). Low when a kill of this cycle
       names it.
   * - ``alloc_write_regs``, ``alloc_opnd_regs``
     - intake
     - board
     - Comb: W of the new entry, and the registers its operand reads will
       read, written into the board with ``alloc_valid`` and ``alloc_tag``
   * - ``alloc_job_valid``, ``alloc_job``
     - intake
     - operand
     - Comb: the new entry owes operand beats, with its ``issue_job_t``
   * - ``entry_valid[N]``, ``entry_shape[N]``
     - table
     - every unit
     - The entry holds an instruction, and its shape
   * - ``entry_older[N][N]``
     - table
     - board, seq
     - ``entry_older[c][d]``: entry d is valid and older than entry c
   * - ``entry_form[N]``, ``entry_accept[N]``, ``entry_end[N]``
     - table
     - board, seq
     - ``step_pos_t`` of the next step to form into an issue register and of
       the next step not yet taken or dropped, and one past the last group
       that still issues
   * - ``entry_cut[N]``
     - table
     - seq, operand
     - Comb: the entry is killed, freed or replaced in this cycle
   * - ``entry_free[N]``
     - table
     - board, operand
     - Comb: the entry is freed by its retire record in this cycle
   * - ``entry_stop[N]``
     - table
     - seq
     - Comb: ``stop_t`` of this cycle's notices for the entry
   * - ``drain_open``
     - table
     - board
     - Comb: a kill broadcast arrived in this cycle or one of the previous
       ``KILL_DRAIN - 1`` cycles
   * - ``form_valid[F]``, ``form_tag[F]``
     - seq
     - table, board
     - Comb: the sequencer loads the entry's next step into its issue
       register; the form position advances by one step
   * - ``take_valid[F]``, ``take_tag[F]``
     - seq
     - table
     - Comb: the FU takes the presented step; the accept position advances
       by one step
   * - ``cand_valid[F]``, ``cand_tag[F]``, ``cand_read[F]``, ``cand_write[F]``
     - seq
     - board
     - Comb: the step that the sequencer would load, with its register masks
   * - ``cand_hold[F]``
     - board
     - seq
     - Comb: a hold exists for the candidate step
   * - ``read_cand_valid``, ``read_cand_tag``, ``read_cand_live``,
       ``read_cand_reg``
     - operand
     - board
     - Comb: the next operand read, whose entry is in the block when
       ``read_cand_live`` is high
   * - ``read_hold``
     - board
     - operand
     - Comb: the register is in W of an entry older than the read's entry
   * - ``read_fire``, ``read_tag``, ``read_reg``
     - operand
     - board
     - Comb: a read of a live entry is made; its register leaves the entry's
       operand R from the next cycle. Low for the v0 read of a job whose index
       registers include v0, and for a job whose entry is cut in this cycle.
   * - error pulses
     - intake, table, board, operand
     - top
     - ``IERR_SHAPE``, ``IERR_REPLACE``, ``IERR_CPL_FREE``,
       ``IERR_CPL_REG`` and ``IERR_JOB_OVERFLOW``, gathered into
       ``o_err_status``

The table frees the accept position with the form position: when a sequencer
drops its presented step on a stop, the accept position stays at that step,
which lies at or above the new end, so the entry has no step left. The board
keeps W and the operand R as registers, and derives the step R of each entry
from its shape, accept position and end group (``range_read_regs``), so that
R always covers exactly the steps not yet taken. ``avc_issue_pkg`` holds the
functions that every unit uses for the register masks, element range and lane
mask of a step, and for the end group after a stop, so that the units agree
by construction.
