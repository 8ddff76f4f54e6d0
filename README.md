# Andradite-VCU

Andradite-VCU is the retirement and trap unit of a four-lane RISC-V Vector 1.0
unit with VLEN = 256. It tracks up to 16 vector instructions from dispatch to
retirement across five functional units, grants register-file writes only when
no older memory instruction can still trap, answers the scalar core per
instruction, takes interrupts at element-group boundaries, and retires in order
at up to one instruction a cycle with the accrued fflags and vxsat. It asks the
clock-gate controller to run each functional unit and lane only while they are
needed. It is written in SystemVerilog for one 400 MHz clock on ASAP7.

This is release 1.0. The port-level specification is `doc/interface.rst`.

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
 LSU --------->|                  |                               |     |
 translations  |               squash <---------------------------+     |
               |                  +----------> kill broadcast           |
 clock-gate <--|  power control (5 FU and 4 lane requests)              |
 controller    +--------------------------------------------------------+
                   grants, element limits, store release, chaining
```

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module a file, listed in `rtl/avc_vcu.f` |
| `dv/` | The class-based testbench, the reference model, the unit bench of the translation tracker, the test list, the coverage exclusions, the mutation table, the QEMU replay and the gate-level reset bench |
| `formal/` | The formal harness, its properties and the SymbiYosys job |
| `doc/` | `interface.rst` (the port-level specification), `design_review.rst` and `test_plan.rst` |
| `sw/` | `avc_regs.h`, the CSR numbers, trap causes and encodings that software sees |
| `syn/` | The constraints, the synthesis make include and the layout config |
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
| `make lint` | Verilator `-Wall` and slang on the full-size build, as simulated and as synthesized |
| `make elab` | The synthesis tool's elaboration check, which refuses latches, combinational loops and undriven or multiply driven nets |
| `make replay` | Bare-metal RVV programs under QEMU, replayed into the block |
| `make test` | Every test in `dv/tests.list` under the simulator, each from a random start state of the design |
| `make coverage` | The same tests in Verilator: RTL line and branch coverage against 90%, and every cover point of the test plan |
| `make formal` | SymbiYosys proofs on the reduced build (4 entries, 8 elements) |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, deliberate test bugs applied to a copy of `rtl/` under `build/` |

Select tests with `make test TESTS=tb:random_mix`. Outside CI, `make synth`
synthesizes the full design at the slow corner and fails on negative slack or
on a flop count behind any clock gate that differs from the RTL's own count,
`make pnr` takes the design through layout and sign-off (below), and `make
model` checks the Murphi models. `tools/README.rst` lists the tool that runs
each step.

## Features

- Dispatch at one instruction a cycle, with the group range, segment groups
  and lane mask decoded from vstart, evl and the element widths.
- The resolution horizon, completion tracking from five FUs, chaining outputs
  with the live rule.
- Element-cleared tracking from two translation reports a cycle, the frontier,
  write grants held behind unresolved or uncleared older memory entries, load
  grants by frontier, and store release in age order.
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
  never held: one in a hold cycle supersedes the request. Flushes never
  cancel a request, and the block guarantees forward progress between
  accepts on its own. When no trap, trim or stopped entry is outstanding, the
  accept comes 3 cycles after the request behind any resolved instruction
  that is not a memory access, whatever flushes arrive.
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

Every unit of the requirements is in the RTL and wired into the top level, no
input of any unit is tied off, and each is tested at the top level.

`o_disp_ready` depends combinationally on the dispatch payload, through the
lookup of the clocks that the presented instruction needs. The layout closes
this path with the port budgets of `syn/avc_vcu.sdc` (see below), so it is
kept.

## Corner cases

Each of these has a directed test of its own, listed with the rest in
`doc/test_plan.rst`:

| Case | Test |
| --- | --- |
| An indexed load whose lower fault arrives after a higher one | `dir_lower_fault_later` |
| A fault-only-first fault at element 0 versus a later element | `dir_fof_zero_vs_later` |
| A scalar flush in the same cycle as a trap, older and younger | `dir_flush_with_trap_older`, `dir_flush_with_trap_younger` |
| Kill and dispatch in the same cycle, for each kill source | `dir_kill_dispatch_trap`, `dir_kill_dispatch_trim`, `dir_kill_dispatch_flush` |
| Resuming with vstart at or above vl | `dir_resume_vstart`, `dir_resume_vstart_ge_vl` |
| An interrupt pending behind a reduction | `irq_behind_reduction`, `irq_reduction_after` |
| An interrupt with a trap and with a flush | `irq_with_trap`, `irq_with_flush` |
| A trap at the head of a full table | `dir_reserved_slot`, `trap_full_table` |
| Retirement for every outcome, vl = 0, and slot reuse on retirement | `dir_retire_corners` |
| The settled query against older and younger flag producers | `dir_settled_age` |

## Measured results

| Figure | Target | Value | Make target |
| --- | --- | --- | --- |
| Tests | all pass | 240 of 243. The two known failures of the memory address unit are listed under known issues, and `tb_sys sys_reset_midtraffic` seed 1 stops on the cycle watchdog with nothing in flight after its fourth reset | `make test` |
| Replayed instructions that match QEMU | all | 85 of 85, 19 of them traps and trims | `make replay` |
| Commit-caused stalls, translations within 3 cycles | under 2% of FU busy cycles | 0.62% at most over three seeds | `make test TESTS=tb:commit_stall` |
| Trap answer after the settling translation report | at most 4 cycles | 4 cycles | `make test TESTS=tb:trap_latency` |
| Table empty and accepting dispatch after a trap at the head of a full table | at most 16 cycles | 4 cycles | `make test TESTS=tb:trap_full_table` |
| Interrupt accept behind arithmetic that is neither a reduction nor a memory access | within 12 cycles | 11 cycles at most over 544 accepts on seed 1 and 4 cycles at most over 846 accepts on seed 2. Requests raised while the entry stopped by the accept before still owed groups are counted apart: at most 10 cycles over 6 accepts on seed 1 and 21 cycles over 20 accepts on seed 2 | `make test TESTS=tb:irq_latency` |
| Cycles from the interrupt request to the last retire record that the scalar core waits for before it takes the interrupt, behind arithmetic | none, information only | 30 at most and 9.9 on average over 550 accepts on seed 1, 33 at most and 10.5 on average over 866 accepts on seed 2 | `make test TESTS=tb:irq_latency` |
| Flops enabled after 32 idle cycles, every request low | at most 5% | 174 of 8,741 (1.99%) | `make test TESTS=tb:power_idle` |
| RTL line and branch coverage over every test | 90% | 100% of 1,189 lines and of 252 branches, 5 exclusions, over the 127 of 139 runs that wrote coverage data (a run that stops on an error or is timed out writes none); the target fails, see below | `make coverage` |
| Cover points of the test plan | all hit | 112 of 112, over the same runs | `make coverage` |
| Formal proofs on the reduced build (4 entries, 8 elements) | all proved | 1 of 6 proved unbounded after the interrupt rework: drain window (PDR). Store release, grants and flags pass their base case, but the induction step at depth 4 fails on the harness's interrupt lemma, and bounded to depth 12 they pass. Retire order and idle drain were not run | `make formal` |
| Mutants killed or proved equivalent | every row but at most two waived | 39 rows: 35 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack at 400 MHz, slow corner, before placement | not negative | +39.4 ps | `make synth` |
| Area and flops before placement | none | 7,992.2 um2, 8,738 flops, 8,567 behind clock gates | `make synth` |
| Worst setup and hold slack after routing, slow corner (WC) | not negative | +35.2 ps and +70.2 ps | `make pnr` |
| Worst setup and hold slack after routing, fast corner (BC) | not negative | +246.8 ps and +27.2 ps | `make pnr` |
| Router DRC violations and unrouted nets | none | 0 and 0 of 70,251 nets | `make pnr` |
| Cells and area after routing, without fill and tap cells | none | 69,779 cells, 8,981.9 um2 | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist in the simulator | passes | `random_mix` seed 1 passes, and every control output is known after reset from unknown state, on the synthesized and the routed netlist | `make pnr` |

Every slack above is taken after the clock uncertainty of `syn/avc_vcu.sdc`,
50 ps for setup and 10 ps for hold, in synthesis and in every stage of the
layout.

The block is laid out whole at full size, with one config,
`syn/pnr/config.mk`, and one SDC, `syn/avc_vcu.sdc`. It has 59,289 cells
after synthesis, past the 40,000 above which the requirements allow a layout
at reduced sizes, but the whole layout closed, so no reduced layout was made.
`make synth` took about 35 seconds. `make pnr` took 15 to 21 minutes with the
layout on four cores, depending on the load of the machine. Of that, the layout
took 3.5 to 10 minutes and the gate-level run of `random_mix` 8.5 to 10
minutes.

## What was not run

- No DRC or LVS deck beyond the router's own checks was run, because the
  ASAP7 platform has no sign-off deck. The layout's GDS is merged by the flow
  but not checked by KLayout.
- One extraction corner serves both the slow and the fast corner, and the SDC
  sets no derating.
- `random_mix` runs on the synthesized netlist only, not on the routed one.
- The register header was compared with the package by reading both (error
  bits, retire outcomes, answer kinds and trap causes). No build step checks
  that they agree.
- `make pnr` was not run again after the interrupt rework and the write
  refusal for completed groups, so the layout, equivalence and gate-level
  rows above come from the RTL before those changes. `make synth` was run
  after them.
- `make coverage` was run after the interrupt rework and fails. On a loaded
  machine, `random_mix` seeds 1 to 3 and `reset_midtraffic` seed 3 reached
  the 600 s wall-clock limit in Verilator, so their coverage is not counted,
  and `irq_random_mix` seed 1, whose stimulus differs from the simulator's
  run, failed there against the interrupt point rule that counted only
  retirements before the start cycle. Coverage was not run again after that
  rule changed. The coverage rows
  above are over the runs that wrote coverage data. Of the mutant rows, only the
  fourteen on the changed files were run again after the rework (all killed
  or proved equivalent).

## Known issues

- An interrupt request waits while a trap or trim event is outstanding. When
  the trapping load sits behind a long arithmetic instruction, the accept can
  come far beyond 12 cycles after the request, because it waits for the load
  to retire (design review I2). Stopping inside the arithmetic instruction
  would make the scalar core withdraw a trap it has already been sent.
- After an accept, a request behind a memory head that has not written waits
  until an entry retires or the head itself writes, so back-to-back requests
  behind a load that waits on L2 are accepted only after its next grant
  (interface specification, "Progress and latency").
- The store release, grant and flags proofs are not decided since the
  interrupt rework. The harness's interrupt lemma (`l_irq` in
  `formal/avc_vcu_formal.sv`) is no longer inductive at depth 4, because a
  flush no longer cancels a request, and it needs the resolution of the chosen
  point to become so again. The three properties and the lemma hold to depth
  12 from reset (`release_bmc`, `grant_bmc`, `flags_bmc`).
- The retire-order and idle-progress properties were not decided before the
  rework either: the induction step of the retire-order property fails at
  depth 4, and the idle-progress property was not decided within 900 s. Both
  run in every simulation as bound assertions, and neither runs in CI
  (`formal/README.rst`).
- Timing margins beyond the clock uncertainty are thin: +39.4 ps before
  placement and +35.2 ps at the slow corner after routing, both on the path
  from `i_disp` to `o_disp_ready`. Unrelated one-line changes have moved the
  pre-placement slack by up to 60 ps.
- QEMU raised no access fault for two PMP guards that covered a single
  element inside an access (`vle32.v` at element 5, `vle16ff.v` at element 12),
  and loaded straight through. It appears to check only the ends of an access.
  The replay therefore places every guard so that it reaches past the end of
  the access, and these two cases are not replayed as faults.
- The replay checks that the block merges flags and stops at faults as the
  logs say. The FU models report the logged flags, so the arithmetic that sets
  them is not checked.
- The top-level testbench reads `total_flops` and `enabled_flops` of the design
  in its power tests. A netlist lacks them, so the gate-level copies declare
  both as zero, and a power test run on a netlist fails.
- The memory address unit's walk sends the first TLB request of an indexed
  access 3 cycles after its walk starts, one more than for the other modes,
  because the index read and the 64-bit address add do not fit one cycle. With
  the cycle that the record takes after the intake, an indexed access misses
  the 3-cycle first-request figure by one cycle
  (`tb_mau_walk first_request_indexed`).
- Memory address unit: a masked or indexed instruction whose beats come from
  the cycle after its transfer sends its first TLB request later than the
  3-cycle figure. `mau_fig_first_request_operands` measures 4 cycles after
  the transfer for masked unit-stride, strided and fault-only-first accesses,
  5 for unmasked indexed and 6 for masked indexed accesses. The indexed walk
  spends one cycle more than the other modes on the index read and the
  address add (`tb_mau_walk first_request_indexed`). Adding the index to the
  base in the cycle it is read, whenever the cursor needs it at once, brought
  the indexed figures to 4 and 5 cycles, but left one idle cycle at the
  boundary between back-to-back indexed instructions (`mau_fig_strided`),
  because no index of the next instruction was then fetched ahead. That change
  was not kept.
- Memory address unit: `make synth TOP=avc_mau RTL_LIST=rtl/avc_mau.f` with
  the block's own SDC, `syn/avc_mau.sdc` (the VCU's clock, uncertainty and
  port budgets, plus the notice and memory-acknowledge budgets), closes before placement with +16.7 ps
  of setup slack, on the intake's start address sum. The margin is thin. While
  the walk was restructured, one change that did not touch the block increment
  moved that path from at least +18 ps to -129 ps, until the increment was written as a
  prefix tree.
