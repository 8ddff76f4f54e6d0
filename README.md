# Andradite-VCU

Andradite-VCU is the retirement and trap unit of a four-lane RISC-V Vector 1.0
unit with VLEN = 256. It tracks up to 16 vector instructions from dispatch to
retirement across five functional units, grants register-file writes only when
no older memory instruction can still trap, answers the scalar core per
instruction, takes interrupts at element-group boundaries, and retires in order
at up to one instruction a cycle with the accrued fflags and vxsat. It asks the
clock-gate controller to run each functional unit and lane only while they are
needed.

Its companion block, the memory address unit (`avc_mau`), walks the element
addresses of every vector memory instruction, translates them page by page
through the TLB, sends the VCU its translation reports and issues the physical
accesses to the memory port in program order.

The second companion, the lane issue and chaining scoreboard (`avc_issue`),
holds every vector instruction from its VCU dispatch until it retires, splits
it into steps of one element group and sends the steps to the five FUs in
program order per FU, as soon as the registers they read are written and no
older instruction still reads or writes the registers they write. It also
reads the mask and index registers of memory instructions for the MAU. All
three blocks are written in SystemVerilog for one 400 MHz clock on ASAP7.

The release covers the VCU and the memory address unit, which have passed
the closure steps (coverage, formal checks, mutants and layout). The lane
issue block is built, joined to both and tested, and meets 400 MHz in
synthesis, but its closure (coverage goal, proofs and layout) is not done
yet. What is open is listed under "Known issues". The
port-level specification of all three blocks is `doc/interface.rst`.

```
                 dispatch   resolve   flush   settled query   interrupt
                     |         |        |            |            |
 scalar core   +-----v---------v--------v------------v------------v------+
 <-- answers --|  intake -> op table (16 entries, head, tail)     irq   |
 <-- retire ---|     |           |            |            |     ctrl   |
 <-- accept ---|  completion   translation   write grant   flag    |     |
 FUs (5) ----->|  tracker      tracker       and release   merger  |     |
 requests,     |     |           |            |            |      |     |
 completions   |     +----> fault horizon --> retirement <-+      |     |
 MAU or LSU -->|                  |                               |     |
 translations  |               squash <---------------------------+     |
               |                  +----------> kill broadcast           |
 clock-gate <--|  power control (5 FU and 4 lane requests)              |
 controller    +--------------------------------------------------------+
                   grants, element limits, store release, chaining

          instructions     mask and index beats      VCU notices
                |                  |                      |
 avc_mau  +-----v------------------v----------------------v--------+
          |  intake --> records (8) <---------------------+         |
          |                |            operands (2 deep)           |
          |              walk <-------------+                       |
          |                |                                        |
 TLB <----|  lookup slots (8) ----> piece queue (16) --> access ----|--> memory port
 TLB ---->|                            |                            |
          |                          reports (2 a cycle) -----------|--> VCU translation reports
          +---------------------------------------------------------+

            dispatch     completions     VCU notices      register read
                |             |               |                 |
 avc_issue +----v-------------v---------------v-----------------v------+
           |  intake --> table (16 entries, age order, step positions) |
           |                |                                          |
           |  board: W and R of every entry, unions over older ones    |
           |                |                             |            |
 FUs (5) <-|  sequencers, one per FU (issue register)     operand reads|--> MAU operand beats
           +-----------------------------------------------------------+
```

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module a file, listed in `rtl/avc_vcu.f`, `rtl/avc_mau.f` and `rtl/avc_issue.f` |
| `dv/` | The VCU's class-based testbench and reference model (`dv/tb`), the MAU's (`dv/mau`), the lane issue block's (`dv/issue`), the bench that joins the three blocks (`dv/sys`), the unit benches (`dv/unit`), the test list, the coverage exclusions, the mutation table, the QEMU replay and the gate-level reset benches |
| `formal/` | The formal harnesses of both blocks, their properties and the SymbiYosys jobs |
| `doc/` | `interface.rst` (the port-level specification), `design_review.rst` and `test_plan.rst` |
| `sw/` | `avc_regs.h`, the CSR numbers, trap causes, encodings and error bits that software sees |
| `syn/` | The constraints of each block, the synthesis make include and the layout configs |
| `model/` | The Murphi models of the commit protocol |
| `tools/` | Everything that names the synthesis, layout, simulation and equivalence tools, with their versions and the tool behind each step (`tools/README.rst`) |

## Running

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs, in order:

| Target | What it checks |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three blocks at full size, as simulated and as synthesized |
| `make elab` | The synthesis tool's elaboration check on the three blocks, which refuses latches, combinational loops and undriven or multiply driven nets |
| `make replay` | Bare-metal RVV programs under QEMU, replayed into the VCU |
| `make test` | Every test in `dv/tests.list` under the simulator, each from a random start state of the design |
| `make coverage` | The same tests in Verilator: RTL line and branch coverage of the VCU and the MAU against 90% (the lane issue block's figures are printed, its goal is not yet enforced), and every cover point of the test plan |
| `make formal` | SymbiYosys on the reduced builds: proofs of the VCU (4 entries, 8 elements) and proofs and bounded checks of the MAU (2 records, 2 lookup slots, 4 pieces) |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, deliberate test bugs applied to a copy of `rtl/` under `build/` |

Select tests with `make test TESTS=tb:random_mix` or `make test
TESTS='tb_mau:*'`. Outside CI, `make synth` synthesizes the three blocks at full
size at the slow corner and fails on negative slack or on a flop count behind
any clock gate that differs from the RTL's own count, `make pnr` takes both
blocks through layout and sign-off (below, `make pnr-avc_vcu` and `make
pnr-avc_mau` for one block; the lane issue block has no layout yet), and `make
model` checks the Murphi models.
`tools/README.rst` lists the tool that runs each step.

## Features

VCU:

- Dispatch at one instruction a cycle, with the group range, segment groups
  and lane mask decoded from vstart, evl and the element widths.
- The resolution horizon, completion tracking from five FUs, chaining outputs
  with the live rule.
- Element-cleared tracking from two translation reports a cycle, the frontier,
  write grants held behind unresolved or uncleared older memory entries, load
  grants by frontier, and store release in age order. A request for an entry
  that has completed every group it owes is never granted.
- The lowest fault of every memory entry, settled straight from the element
  bitmap, and trap and trim answers in program order behind the cannot-trap
  horizon. Grants, store release and accrued flags stop at the faulting
  element.
- One age-compare kill for traps, trims, scalar flushes and interrupt
  accepts, applied to the table's next state, with the kill broadcast and the
  drain window. A trapping or interrupted entry that still owes lower groups
  retires from a reserved slot while the table accepts new instructions.
- Interrupts: a two-cycle hold of grants, releases, retirement and dispatch,
  then an accept that stops a multi-group arithmetic instruction, a load or a
  store at its written prefix, or lands after a reduction or another `no_stop`
  instruction, with vstart written on retirement. Trap and trim decisions are
  never held, and one in a hold cycle supersedes the request. Flushes never
  cancel a request. The block itself guarantees that the oldest instruction
  retires, writes or releases between two accepts, so a scalar core may raise
  its request again as early as the level rules allow. Behind a resolved
  instruction that is not a memory access, with no trap, trim or stopped
  entry outstanding, the accept comes 3 cycles after the request, whatever
  flushes arrive.
- Accrued flags per group, the settled query, and in-order retirement at one a
  cycle with the complete, trapped, trimmed and interrupted outcomes. A slot
  retiring in a cycle counts as free for dispatch in that cycle.
- Clock-enable requests for the five FUs and four lanes, each with a
  four-phase handshake, raised by wake hints, by entries that use them and by
  a waiting dispatch, and dropped 16 cycles after the last need. Dispatch waits
  for the clocks it needs. Nearly every register sits behind a clock gate that
  is off at idle.
- Sticky protocol error status.
- A cross-check replay: bare-metal RVV programs run under QEMU, and their logs
  are replayed into the block, which must match the logged vstart, vl, fflags
  and vxsat. QEMU stands in for Spike in the cross-check, because no Spike
  package is available to the project. `make replay` runs the programs on
  `qemu-system-riscv64 -machine virt -cpu rv64,v=true,vlen=256` with PMP, and
  replays its UART and exception logs in place of Spike's commit log.

Memory address unit:

- Every memory mode the VCU knows: unit-stride, strided (negative and zero
  strides included), ordered and unordered indexed at every index EEW,
  fault-only-first, whole-register and mask accesses, each with or without
  segments and masks, and vstart above 0 through a pipelined start multiply.
- One piece a cycle: the bytes of an access up to each 32-byte block boundary
  for contiguous modes, one element or one segment part for strided and
  indexed ones. Misaligned elements fault without a lookup, and masked-off
  elements are never translated or accessed.
- Eight lookup slots with page reuse within an instruction, pending or done,
  one TLB request a cycle and answers in any order.
- Translation reports, two a cycle, merged where they are adjacent, each
  element exactly once up to the lowest fault. A segment that crosses a page
  is reported once, with the cause and tval of its lowest faulting piece.
- In-order accesses from a 16-piece queue, none at or above a fault, stores
  only below their release limit, pieces trimmed at a trap, trim or interrupt
  stop, and nothing for a killed record from the broadcast cycle on.
- Notices from the VCU applied to the one live record of a tag, retire before
  kill, and records held until their last piece and owed lookup are gone.
- Sticky error bits for an unknown TLB answer, an unexpected operand beat, an
  inconsistent instruction and a memory-port handshake violation.

Lane issue and chaining scoreboard:

- A dispatch stage that decodes the operand shapes sent by the scalar core
  into register masks and step parameters: per-step operands at the same, half
  and double width, whole-group sources, a first-step scalar, the mask, index
  sources, and a destination per step or written at the end. Segments have nf
  fields of G = max(EMUL, 1) registers, LMUL runs from 1/8 to 8 and EEW from 8
  to 64, with vstart above 0 and evl = 0.
- Sixteen entries by VCU tag in dispatch order, with the step positions of
  each entry, kills (the staged dispatch included), trap, trim and interrupt
  stops by the first element of each group, retire records matched by scalar
  tag, and a dispatch that replaces an entry retiring in the same cycle.
- W and R of every entry, completion and read updates, and the three hold
  rules (read after write, write after write, write after read) against every
  older entry, with chaining at register granularity.
- One sequencer per FU that sends the oldest entry's next step, with its
  registers, element range, lane mask and first and last flags, one step a
  cycle per FU in program order.
- Mask and index reads for the MAU in program order through a register read
  port with a fixed one-cycle return, a three-beat buffer and the MAU's
  operand handshake. The MAU keeps its operand ready low while no record owes
  a beat, so beats can come before their instruction.
- Sticky error bits for a completion of a free entry, a completion of a
  register not owed, a malformed shape (still sequenced), a replacing dispatch
  without a retire record and a full operand job ring.

Every unit of the three blocks is in the RTL and wired into its top level, no
input of any unit is tied off, and each is tested at the top level.

`o_disp_ready` of the VCU depends combinationally on the dispatch payload,
through the lookup of the clocks that the presented instruction needs. The
MAU's notice inputs withdraw a report or an access in the cycle in which they
arrive, so they reach `o_xlate_valid` and `o_mem_valid` combinationally, and
`i_mem_ready` answers `o_mem_valid` in the same cycle. The layout closes these
paths with the port budgets of `syn/avc_vcu.sdc` and `syn/avc_mau.sdc`.

## Corner cases

Each of these has a directed test of its own, listed with the rest in
`doc/test_plan.rst`:

| Case | Test |
| --- | --- |
| An indexed load whose lower fault arrives after a higher one | `dir_lower_fault_later`, `mau_indexed_late_fault` |
| A fault-only-first fault at element 0 versus a later element | `dir_fof_zero_vs_later`, `mau_fof_faults` |
| A scalar flush in the same cycle as a trap, older and younger | `dir_flush_with_trap_older`, `dir_flush_with_trap_younger` |
| Kill and dispatch in the same cycle, for each kill source | `dir_kill_dispatch_trap`, `dir_kill_dispatch_trim`, `dir_kill_dispatch_flush` |
| Resuming with vstart at or above vl | `dir_resume_vstart`, `dir_resume_vstart_ge_vl`, `mau_vstart` |
| An interrupt pending behind a reduction | `irq_behind_reduction`, `irq_reduction_after` |
| An interrupt with a trap and with a flush | `irq_with_trap`, `irq_with_flush`, `irq_trap_latency`, `irq_flush_storm` |
| Interrupt requests raised again as early as allowed | `irq_back_to_back` |
| Flags in groups at and above a trap, trim and interrupt stop | `flags_at_stop` |
| A write request for an entry that retires in the same cycle | `dir_write_retiring` |
| A trap at the head of a full table | `dir_reserved_slot`, `trap_full_table` |
| Retirement for every outcome, vl = 0, and slot reuse on retirement | `dir_retire_corners` |
| The settled query against older and younger flag producers | `dir_settled_age` |
| The MAU review findings M1 to M7 | `mau_m1_flush_full_intake` to `mau_m7_kill_mid_beats` |
| Every memory mode and EEW, with and without segments and masks, and negative and zero strides | `mau_modes`, `mau_stride` |
| A store waiting for release with a younger load behind it | `mau_store_release` |
| Full record, slot and piece queues | `mau_full_queues` |
| Reset in mid-traffic and an instruction in the first cycle after reset | `mau_reset_midtraffic`, `mau_reset_first_cycle` |
| The lane issue block review findings I1 to I4, checked on data | `sys_review_i1` to `sys_review_i4` |
| Beats that reach the MAU before their instruction | `mau_i3_early_beats`, `mau_i3_killed_beat`, `mau_i3_hold_early_beat`, `mau_i3_kill_cycle_ready` |
| A stop at a vstart inside a group, and a stop of a presented step | `stop_at_vstart`, `stop_presented`, `sys_trap_at_vstart` |
| A kill of the staged dispatch, and a dispatch into a retiring slot | `kill_staged`, `retire_redispatch` |
| Reset in mid-traffic and a dispatch in the first cycle after reset, lane issue block | `reset_midtraffic`, `reset_first_cycle`, `sys_reset_traffic` |

## Measured results

### VCU

| Figure | Target | Value | Make target |
| --- | --- | --- | --- |
| Tests of the three blocks | all pass | 358 of 365 runs, and the 7 known runs below: the 2 known MAU figure tests, `irq_latency` seed 2 and `depth_last_read` seeds 80 and 81 fail, and `irq_latency` seed 1 and `tb_sys sys_mem_from_zero` seed 3 pass here and fail only in the coverage build | `make test` |
| Replayed instructions that match QEMU | all | 85 of 85, 19 of them traps and trims | `make replay` |
| Commit-caused stalls, translations within 3 cycles | under 2% of FU busy cycles | 0.62% at most over three seeds | `make test TESTS=tb:commit_stall` |
| Trap answer after the settling translation report | at most 4 cycles | 4 cycles | `make test TESTS=tb:trap_latency` |
| Trap and trim answer with interrupt requests and flushes in every cycle around the settling report | at most 4 cycles | 4 cycles | `make test TESTS=tb:irq_trap_latency` |
| Table empty and accepting dispatch after a trap at the head of a full table | at most 16 cycles | 4 cycles | `make test TESTS=tb:trap_full_table` |
| Interrupt accept behind resolved arithmetic that is neither a reduction nor a memory access, counted from the rise or from the oldest entry's resolution, whichever is later | within 12 cycles | missed: 21 cycles at most over 866 accepts on seed 2, and 10 over 550 accepts on seed 1. Every accept over 3 cycles came for a request raised while the entry stopped by the accept before was outstanding (6 requests on seed 1, 20 on seed 2). The coverage build's runs of the same seeds gave 24 and 15 cycles (`make coverage`). A request raised while the oldest entry was still unresolved is counted from its resolution (8 requests on seed 1, which took up to 11 cycles from the rise, and 3 on seed 2, up to 4) | `make test TESTS=tb:irq_latency` |
| Cycles from the interrupt request to the last retire record that the scalar core waits for before it takes the interrupt, behind arithmetic | none, information only | 30 at most and 9.9 on average over 550 accepts on seed 1, 33 at most and 10.5 on average over 866 accepts on seed 2 | `make test TESTS=tb:irq_latency` |
| Interrupt accept with flushes every cycle, every second and every third cycle | 3 cycles after the start, as specified | 3 cycles | `make test TESTS=tb:irq_flush_storm` |
| Flops enabled after 32 idle cycles, every request low | at most 5% | 179 of 8,746 (2.05%) | `make test TESTS=tb:power_idle` |
| RTL line and branch coverage over every test | 90% | 100.0% of 1,197 lines and 100.0% of 254 branches, 5 exclusions | `make coverage` |
| Cover points of the test plan | all hit | 112 of 112 (429 of 429 over the three blocks) | `make coverage` |
| Formal proofs on the reduced build (4 entries, 8 elements) | all proved | 6 of 6 proved unbounded: drain window (PDR), retire order, store release below the stop, grants behind cleared memory and flags over retired groups (k-induction, depth 4), idle progress (k-induction, depth 10) | `make formal` |
| Mutants killed or proved equivalent | every row but at most two waived | 43 rows: 39 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack at 400 MHz, slow corner, before placement | not negative | +50.0 ps | `make synth` |
| Area and flops before placement | none | 8,093.5 um2, 8,746 flops | `make synth` |
| Worst setup and hold slack after routing, slow corner (WC) | not negative | +21.1 ps and +72.0 ps | `make pnr-avc_vcu` |
| Worst setup and hold slack after routing, fast corner (BC) | not negative | +246.0 ps and +26.9 ps | `make pnr-avc_vcu` |
| Router DRC violations and unrouted nets | none | 0 and 0 of 72,404 nets | `make pnr-avc_vcu` |
| Cells and area after routing, without fill and tap cells | none | 71,932 cells, 9,169.4 um2 | `make pnr-avc_vcu` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-avc_vcu` |
| Synthesized netlist in the simulator | passes | `random_mix` seed 1 passes, and every control output is known after reset from unknown state, on the synthesized and the routed netlist | `make pnr-avc_vcu` |

### Memory address unit

| Figure | Target | Value | Make target |
| --- | --- | --- | --- |
| Unit-stride and whole-register streams, TLB hits and a ready port | one 32-byte access a cycle | 128 accesses in 128 cycles each | `make test TESTS=tb_mau:mau_fig_streaming` |
| Mask (`vlm.v`) streams | one access a cycle | 64 accesses in 64 cycles | `make test TESTS=tb_mau:mau_fig_streaming` |
| Strided, indexed and strided segment accesses | one element or segment piece a cycle | 512 in 512, 512 in 512 and 288 in 288 cycles | `make test TESTS=tb_mau:mau_fig_strided` |
| Instruction to its first TLB request, vstart = 0, no operand beats | at most 3 cycles | 3 cycles | `make test TESTS=tb_mau:mau_fig_first_request` |
| Instruction to its first TLB request, beats from the next cycle | at most 3 cycles | missed: 4 cycles for masked contiguous and strided accesses, 5 for indexed, 6 for masked indexed | `make test TESTS=tb_mau:mau_fig_first_request_operands` |
| Piece on an already translated page to its report | by 2 cycles after its walk | 2 cycles | `make test TESTS=tb_mau:mau_fig_known_page` |
| TLB answer to its reports, alternating-page gathers | first two by 2 cycles, then two a cycle | met, no report late | `make test TESTS=tb_mau:mau_m6_gather_latency` |
| Kill broadcast to the last report or access of the killed tag | by 2 cycles | no report or access in or after the broadcast cycle | `make test TESTS=tb_mau:mau_fig_kill_cutoff` |
| Finish of an instruction under the conditions of "Finish time" | within its bound | every one of 555 instructions on two seeds, least slack 1 cycle | `make test TESTS=tb_mau:mau_fig_finish` |
| RTL line and branch coverage | 90% | 99.8% of 1,014 lines and 97.2% of 286 branches, no exclusions | `make coverage` |
| Cover points of the test plan | all hit | 105 of 105 | `make coverage` |
| Formal checks on the reduced build (2 records, 2 lookup slots, 4 pieces, 8 elements) | all proved, a bounded proof with its depth | 11 of 11 pass. Unbounded (k-induction): access order, kill cutoff, report cutoff and the access pipeline invariants. Bounded from reset: reports once (depth 9), reports complete up to the lowest fault (12), access limits (10), a step every 8 cycles (16), the finish bound for instructions of at most 2 elements and 2 fields (21), and two cover tasks. About 10 minutes, most of it the finish check, and the VCU's six proofs about 1.5 more | `make formal` |
| Mutants killed or proved equivalent | every row but at most two waived | 22 rows: 19 killed, 1 proved equivalent from reset (`m47`), 2 waived | `make mutants` |
| Worst setup slack at 400 MHz, slow corner, before placement | not negative | +4.9 ps | `make synth` |
| Area and flops before placement | none | 5,197.1 um2, 7,957 flops | `make synth` |
| Worst setup and hold slack after routing, slow corner (WC) | not negative | +55.5 ps and +32.3 ps | `make pnr-avc_mau` |
| Worst setup and hold slack after routing, fast corner (BC) | not negative | +261.5 ps and +11.3 ps | `make pnr-avc_mau` |
| VCU notices to `o_xlate_valid` and `o_mem_valid`, slow corner | not negative | +68.4 ps at worst | `make pnr-avc_mau` |
| Router DRC violations and unrouted nets | none | 0 and 0 of 43,616 nets | `make pnr-avc_mau` |
| Cells and area after routing, without fill and tap cells | none | 41,692 cells, 5,954.0 um2 | `make pnr-avc_mau` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-avc_mau` |
| Synthesized netlist in the simulator | passes | `mau_modes` seed 1 passes, and every control output is known after reset from unknown state, on the synthesized and the routed netlist | `make pnr-avc_mau` |

### Lane issue and chaining scoreboard

| Figure | Target | Value | Make target |
| --- | --- | --- | --- |
| Steps with no holds and every FU ready | one step per FU per cycle, all five FUs at once | 96 steps in 96 cycles on each of the five FUs, all five in 92 of those cycles | `make test TESTS=tb_issue:fig_stream` |
| Operand beats with no holds and the MAU ready | one beat a cycle | 108 beats in 108 cycles | `make test TESTS=tb_issue:fig_stream` |
| Dispatch in cycle t of an instruction with no hold to its first step on the port | by t + 3 | t + 3 | `make test TESTS=tb_issue:fig_dispatch` |
| Completion report in t that clears the last register a step waits for, to that step | by t + 3 | t + 3 | `make test TESTS=tb_issue:fig_completion` |
| Older reader's step taken in t, to the held writer's step | by t + 3 | t + 2 | `make test TESTS=tb_issue:fig_war` |
| Kill broadcast in t | nothing of a killed tag from t + 1 | none from t + 1 (9 steps and 2 beats presented in t) | `make test TESTS=tb_issue:fig_kill` |
| Flops enabled after 32 idle cycles | at most 5% | 36 of 5,951 (0.60%) | `make test TESTS=tb_issue:power_idle` |
| RTL line and branch coverage | 90%, not yet enforced | 99.4% of 640 lines and 100.0% of 164 branches, no exclusions, and every cover point of its test-plan section hit | `make coverage` |
| Mutants killed or proved equivalent | every row, at most two waived | 36 rows: 35 killed, 1 proved equivalent (`m72`), none waived | `make mutants` |
| Worst setup slack at 400 MHz, slow corner, before placement | not negative | +2.5 ps | `make synth-avc_issue` |
| Area, cells and flops before placement | none | 8,095.9 um2, 64,956 cells, 5,951 flops (5,915 behind clock gates, every gate's count equal to the RTL's) | `make synth-avc_issue` |

### Blocks joined

| Figure | Target | Value | Make target |
| --- | --- | --- | --- |
| Commit-caused stalls of the VCU through the MAU, TLB hits, beside the translation model | none, information only (the VCU's target uses its translation model) | 11.91% through the MAU, 0.47% with the translation model, on the same program | `make test TESTS=tb_sys:sys_commit_stall` |

Through the MAU the memory port carries 0.96 accesses a cycle and the walk
waits on the full piece queue, so translation trails access issue and younger
arithmetic waits on older memory entries that are still translating.

Every slack above is taken after the clock uncertainty of both SDCs, 50 ps for
setup and 10 ps for hold, in synthesis and in every stage of the layout. Each
block is laid out whole at full size, with its own config
(`syn/pnr/config.mk`, `syn/pnr/avc_mau.mk`) and SDC. The VCU has 60,283 cells
after synthesis, past the 40,000 above which the requirements allow a layout
at reduced sizes, but the whole layout closed, so no reduced layout was made.
`make pnr-avc_vcu` took about 12 minutes in its last run (about 5 of them in layout on three cores, 6 in the gate-level runs) and `make pnr-avc_mau` about 19 minutes of layout in its last run, both on a machine shared with other runs.

## What was not run

- No DRC or LVS deck beyond the router's own checks was run, because the
  ASAP7 platform has no sign-off deck. The layout's GDS is merged by the flow
  but not checked by KLayout.
- One extraction corner serves both the slow and the fast corner, and the SDCs
  set no derating.
- The gate-level test (`random_mix`, `mau_modes`) runs on the synthesized
  netlist only, not on the routed one.
- The register header was compared with the packages by reading them (error
  bits, retire outcomes, answer kinds and trap causes). No build step checks
  that they agree.
- The lane issue block was synthesized only. No layout, equivalence check or
  gate-level run of it was made, and it has no formal harness.
- The MAU's `access_within` proof (the evl, stop and release half of
  `access_limits`, unbounded) runs only when named, because it takes about 25
  minutes: `make formal-mau MAU_FORMAL_TASKS=access_within
  MAU_FORMAL_TIMEOUT=2700`. It passed once, outside CI.

## Known issues

- The lane issue block's closure is not done. `make coverage` prints its line
  and branch figures but does not hold them to the 90% goal yet, it has no
  formal proofs, and `make pnr` does not lay it out, so its layout, the
  equivalence check of a routed netlist and its gate-level runs have not been
  made. Its timing is known only from synthesis.
- A memory instruction that joins the lane issue block in the cycle in which
  the oldest owing instruction makes its last read gets `IERR_JOB_OVERFLOW`
  when `JOB_DEPTH` instructions owed reads at the start of that cycle, and
  its reads are not made. The block's full check leaves out the last read of
  that cycle, which keeps the read off the push path. The reference model of
  `tb_issue` counts the instructions owing reads after that cycle's read, so
  `depth_last_read` (seeds 80 and 81) fails and is listed as known in
  `dv/tests.list`. The specification ("finds `JOB_DEPTH` instructions with
  outstanding reads") does not say whether a read made in the joining cycle
  still counts.
- The specification does not say whether a kill that names a tag in the
  cycle in which a dispatch replaces that tag without a retire record also
  drops the old instruction. The VCU model of `tb_issue` never sends such a
  kill, so this case is not tested.
- A malformed shape at the lane issue block (see "Dispatch" in the
  specification) holds its registers conservatively, and an index range past
  index group 7 is read modulo 8. The MAU refuses such an instruction, so its
  beats reach the MAU as unexpected beats and set `MERR_OPERAND` there.
  The random source of `tb_issue` draws every malformed index range at v16,
  so only the directed `malformed_index_wrap` has a range that wraps onto v0,
  and `random_malformed` runs with the block's assertions off.
- The random source of `tb_issue` can draw vstart 256 for an instruction
  with evl 256 (the range it draws from for vstart at or above evl ends at
  255, below its start). The 8-bit vstart port then carries 0, while the
  models keep 256, so the block rightly issues every group and the models
  expect none. `random_drops` seed 117, which is not in `dv/tests.list`,
  fails on this, and so does the same seed on the design before the job
  ring change. The block was not at fault in that run. Seeds 100 to 140 of
  `random_drops` were run, and 117 is the only one of them that fails.
- When a retire record with the right scalar tag and a kill of the same tag
  arrive in one cycle and no instruction of that tag is in the dispatch
  stage, the reference model of `tb_issue` both frees and kills the old
  instruction. By the specification the record frees it and its reads go
  on, and the block made those reads in the one probe run of this case. The
  VCU model never sends such a pair, so no listed test has it.
- Some seeds outside `dv/tests.list` fail a test's own check that its
  stimulus reached enough cases (for example "only N ... sent"), not a check
  of the block: `random_kills` seed 112 and `stray_notices` seeds 107, 109
  and 113, here and on the design before the job ring change.
- In the bench that joins the three blocks, a step's registers and lane mask
  are checked only through the data they produce. `tb_issue` checks every
  field directly.
- The gate-level run of `tb_mau` defines `AVC_GATE_NETLIST`, which leaves the
  bench's probes of internal signals at zero, so the cover points and the
  operand ready check of the kill broadcast cycle that need them do not run on
  a netlist.
- `tb_sys sys_mem_from_zero` seed 3 fails in the coverage build, whose random
  stream differs from the simulator's, on the MAU bench's check of operand
  ready in a kill broadcast cycle (added in this release, and run in the
  joined bench since it connects the MAU's probes). The oldest owing record
  was killed in that cycle after its walk had ended or it was stopped, so the bench took it to
  discard its beats and expected ready high, and the MAU held ready low. The
  specification ("Operands") reads that need from the record's state at the
  start of the cycle, so a walk end or stop in the cycle changes ready only
  from the next cycle. Whether the bench's check follows that rule in this
  case has not been examined, so the test stays listed as known, and it passes
  in `make test`.
- The MAU's `finish` formal task took 2,227 s in one run on a loaded machine
  after this release's walk changes, against a time-out of 2,700 s for the
  MAU's tasks.

- An interrupt request waits while a trap or trim event is outstanding. When
  the trapping load sits behind a long arithmetic instruction, the accept can
  come far beyond 12 cycles after the request, because it waits for the load
  to retire (design review I2). Stopping inside the arithmetic instruction
  would make the scalar core withdraw a trap it has already been sent.
- After a non-idle accept, a new request waits until an entry retires or the
  oldest entry writes or releases, so back-to-back requests behind a load
  that waits on L2 are accepted only after its next grant. The specification
  gives no fixed bound behind such a memory head ("Progress and latency").
- Two MAU figure tests fail and are listed as known in `dv/tests.list`:
  `mau_fig_first_request_operands` and `tb_mau_walk first_request_indexed`
  (below).
- The 12-cycle accept figure is counted from the first cycle in which the
  oldest entry is resolved when that comes after the rise, as the
  specification's "Progress and latency" states, because the block cannot stop
  an unresolved entry again without breaking the progress rule. After an
  accept that killed an unwritten head, the scalar core's own resolution time
  then decides the latency: in the coverage build's `irq_latency` seed 1, 639
  requests were raised behind an unresolved oldest entry and the slowest
  accept came 42 cycles after the rise, 3 cycles after the resolution.
- A request raised while the entry stopped by the accept before is still
  outstanding waits for that entry to retire (start condition 3 of "Start
  rule"), and the entry retires only after every older entry has completed
  its groups, which the FUs decide. The block puts no bound on this wait.
  Behind resolved arithmetic the accept then misses the 12 cycles of the
  requirements. For example, the slowest such accept of `irq_latency` came 21
  cycles after the rise under the simulator (seed 2) and 24 in the coverage
  build (seed 1). Both seeds are listed as known in
  `dv/tests.list`. Meeting the figure would need a second accept that moves a
  point already given to the scalar core, which the block does not do.
- Timing margins beyond the clock uncertainty are thin. Before placement
  (`make synth`) the VCU closes at +50.0 ps (the path from `i_disp` to
  `o_disp_ready`), the MAU at +4.9 ps (the report unit's path from `i_ret`)
  and the lane issue block at +2.5 ps (the path from an entry's shape
  register through a sequencer's lane mask to its step register). After routing the VCU's slow-corner setup
  slack is +21.1 ps (`make pnr-avc_vcu`) and the MAU's fast-corner hold slack
  is +11.3 ps (`make pnr-avc_mau`). Unrelated one-line changes have moved
  pre-placement slack by up to 60 ps in the VCU and 130 ps in the MAU, and
  equivalent restructures by up to 200 ps in the lane issue block.
- The MAU sends the first TLB request of a masked or indexed instruction
  whose beats come in the cycle after it 4 to 6 cycles after the instruction,
  against 3. The indexed walk spends one cycle more than the other modes on
  the index read and the address add (`tb_mau_walk first_request_indexed`).
  Adding the index in the cycle it is read brought the indexed figures to 4
  and 5 cycles but cost one idle cycle between back-to-back indexed
  instructions, so it was not kept.
- Of the MAU's formal checks, `access_order`, `access_kill`, `report_cutoff`
  and the access pipeline invariants are unbounded proofs. `report_once`
  (depth 9), `report_complete` (12), `access_limits` (10), `progress` (16) and
  `finish` (21) are bounded checks from reset that reach only the first
  instruction or two. Every check leaves out masked and indexed instructions,
  because the harness has no model of the operand source
  (`formal/README.rst`).
- The finish bound of the specification ("Finish time") is checked by
  `finish` only for instructions of at most 2 elements and 2 fields, as far as
  depth 21 reaches, and at full size only on the simulated traces, where the
  least slack is 1 cycle. It is stated for unmasked, non-indexed instructions
  without faults, and no bound is given for the others.
- The proof that MAU mutant `m47` is equivalent from reset assumes that scan
  enable (`i_test_en`) is low. With it high during reset the mutated value
  reaches the walk's element address register, and whether that can be seen
  at the outputs was not checked.
- `mau_m2_kill_owed_lookup` passes only while the random stream of its seeds
  makes a retire record and a kill of one tag meet in one cycle. Any change to
  the order in which the MAU bench draws random numbers can make it fail.
- QEMU raised no access fault for two PMP guards that covered a single
  element inside an access (`vle32.v` at element 5, `vle16ff.v` at element 12),
  and loaded straight through. It appears to check only the ends of an access.
  The replay therefore places every guard so that it reaches past the end of
  the access, and these two cases are not replayed as faults.
- The replay checks that the block merges flags and stops at faults as the
  logs say. The FU models report the logged flags, so the arithmetic that sets
  them is not checked.
- The VCU testbench reads `total_flops` and `enabled_flops` of the design in
  its power tests. A netlist lacks them, so the gate-level copies declare both
  as zero, and a power test run on a netlist fails.
