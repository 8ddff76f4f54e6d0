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
| `make coverage` | The same tests in Verilator: RTL line and branch coverage of each block against 90%, and every cover point of the test plan |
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
- Interrupts: a two-cycle hold of grants, releases, decisions, retirement and
  dispatch, then an accept that stops a multi-group arithmetic instruction, a
  load or a store at its written prefix, or lands after a reduction or another
  `no_stop` instruction, with vstart written on retirement. When no trap,
  trim or stopped entry is outstanding and no flush cancels the request, the
  accept comes 3 cycles after the request.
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
| Tests | all pass | 125 of 125 | `make test` |
| Replayed instructions that match QEMU | all | 85 of 85, 19 of them traps and trims | `make replay` |
| Commit-caused stalls, translations within 3 cycles | under 2% of FU busy cycles | 0.62% at most over three seeds | `make test TESTS=tb:commit_stall` |
| Trap answer after the settling translation report | at most 4 cycles | 4 cycles | `make test TESTS=tb:trap_latency` |
| Table empty and accepting dispatch after a trap at the head of a full table | at most 16 cycles | 4 cycles | `make test TESTS=tb:trap_full_table` |
| Interrupt accept behind arithmetic that is neither a reduction nor a memory access | within 12 cycles | 3 cycles over 546 and 788 accepts on two seeds | `make test TESTS=tb:irq_latency` |
| Flops enabled after 32 idle cycles, every request low | at most 5% | 171 of 8,738 (1.96%), counts that match the netlist | `make test TESTS=tb:power_idle` |
| RTL line and branch coverage over every test | 90% | 100% of 1,178 lines and of 250 branches, 5 exclusions | `make coverage` |
| Cover points of the test plan | all hit | 112 of 112 | `make coverage` |
| Memory address unit RTL line and branch coverage over its benches and `tb_sys` | 90% | 99.8% of 947 lines and 97.0% of 266 branches, no exclusions, the same without `tb_sys` | `make coverage TESTS="tb_mau tb_mau_walk tb_mau_report tb_sys"` |
| Memory address unit cover points of the test plan | all hit | 105 of 105 | `make coverage TESTS="tb_mau tb_mau_walk tb_mau_report tb_sys"` |
| Formal proofs on the reduced build (4 entries, 8 elements) | all proved | 4 of 6 proved unbounded: drain window (PDR), store release below the stop, grants behind cleared memory and flags over retired groups (k-induction, depth 4); retire order and idle drain not decided | `make formal` |
| Mutants killed or proved equivalent | every row but at most two waived | 39 rows: 35 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Memory address unit mutants killed or proved equivalent | every row but at most two waived | 22 rows: 19 killed, 2 waived, 1 survivor (`m47`) | `make mutants` |
| Worst setup slack at 400 MHz, slow corner, before placement | not negative | +18.8 ps | `make synth` |
| Area and flops before placement | none | 7,774.5 um2, 8,738 flops, 8,567 behind clock gates | `make synth` |
| Worst setup and hold slack after routing, slow corner (WC) | not negative | +43.8 ps and +68.7 ps | `make pnr` |
| Worst setup and hold slack after routing, fast corner (BC) | not negative | +281.8 ps and +31.0 ps | `make pnr` |
| Router DRC violations and unrouted nets | none | 0 and 0 of 67,796 nets | `make pnr` |
| Cells and area after routing, without fill and tap cells | none | 67,294 cells, 8,706.9 um2 | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist in the simulator | passes | `random_mix` seed 1 passes, and every control output is known after reset from unknown state, on the synthesized and the routed netlist | `make pnr` |

The block is laid out whole at full size, with one config,
`syn/pnr/config.mk`, and one SDC, `syn/avc_vcu.sdc`. It has 57,430 cells
after synthesis, past the 40,000 above which the requirements allow a layout
at reduced sizes, but the whole layout closed, so no reduced layout was made. `make pnr` took about 22 minutes on four cores, most of it
the gate-level run of `random_mix`.

## What was not run

- Since the memory address unit joined the coverage target, `make coverage`
  has not been run over the whole test list. The MAU figures above come from
  its own three benches and `tb_sys`, without the VCU's own bench, and the VCU
  figures are from an earlier run of the whole list.
- No DRC or LVS deck beyond the router's own checks was run, because the
  ASAP7 platform has no sign-off deck. The layout's GDS is merged by the flow
  but not checked by KLayout.
- One extraction corner serves both the slow and the fast corner, and the SDC
  sets no clock uncertainty or derating.
- `random_mix` runs on the synthesized netlist only, not on the routed one.
- The register header was compared with the package by reading both (error
  bits, retire outcomes, answer kinds and trap causes). No build step checks
  that they agree.

## Known issues

- Memory address unit mutant `m47`, the walk's reset value of `gen_first_r`,
  survives every test of the MAU benches, so `make mutants` fails. The value
  appears to be read only in one cycle while the walk is idle, but no
  equivalence proof was run.
- `tb_sys sys_reset_midtraffic` seed 1 fails since the latest walk and
  records changes were merged: after its fourth reset nothing is in flight,
  no instruction is dispatched any more, and the run ends at its 60,000-cycle
  limit. It fails the same way with the MAU bench as it was before the cover
  points were added. Seed 2 and the other system tests pass, and seed 1 passes
  in the Verilator coverage run.
- `mau_m2_kill_owed_lookup` passes only while the random stream of its seeds
  makes a retire record and a kill of one tag meet in one cycle. Any change to
  the order in which the MAU bench draws random numbers can make it fail. The
  cover points keep that order by saving the random state around their
  construction.

- An interrupt request waits while a trap or trim event is outstanding. When
  the trapping load sits behind a long arithmetic instruction, the accept can
  come far beyond 12 cycles after the request, because it waits for the load
  to retire (design review I2). Stopping inside the arithmetic instruction
  would make the scalar core withdraw a trap it has already been sent.
- A flush that kills an entry in either hold cycle cancels the interrupt
  request, which starts again. Flushes arriving every third cycle can delay the
  accept without bound, and a cancelled request delays a trap decision by up
  to two cycles, so the trap report can come 6 cycles after its settling
  report instead of 4 (design review I3 and I5).
- The block has no forward-progress rule for interrupts of its own. A scalar
  core that raised a new request before the interrupted program retired an
  instruction could kill the head again and again. The scalar model of the
  testbench waits for one retirement after each accept.
- Two of the six formal properties are not decided: the induction step of
  the retire-order property fails at depth 4, and the idle-progress property
  was not decided within 900 s. Both run in every simulation as bound
  assertions, and neither runs in CI (`formal/README.rst`).
- Timing margins are thin: +18.8 ps before placement, +43.8 ps at the slow
  corner after routing, and unrelated one-line changes have moved the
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
- The system bench (`tb_sys`) does not make loads wait for their data, so a
  load can retire in the VCU before the MAU has issued all its accesses. The
  MAU scoreboard then checks the accesses that still come but does not
  require them.
