# Andradite-VCU

Andradite-VCU is the retirement and trap unit of a four-lane RISC-V Vector 1.0
unit with VLEN = 256. It tracks up to 16 vector instructions from dispatch to
retirement across five functional units, grants register-file writes only when
no older memory instruction can still trap, answers the scalar core per
instruction, and retires in order at up to one instruction a cycle with the
accrued fflags and vxsat. It is written in SystemVerilog for one 400 MHz clock
on ASAP7.

```
                 dispatch   resolve   flush      settled query
                     |         |        |              |
 scalar core   +-----v---------v--------v--------------v-----------+
 <-- answers --|  intake -> op table (16 entries, head, tail)       |
 <-- retire ---|     |           |            |            |        |
               |  completion   translation   write grant   flag     |
 FUs (5) ----->|  tracker      tracker       and release   merger   |
 requests,     |     |           |            |            |        |
 completions   |     +----> fault horizon --> retirement <-+        |
 LSU --------->|                  |                                 |
 translations  |               squash --------> kill broadcast      |
               +----------------------------------------------------+
                   grants, element limits, store release, chaining
```

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module a file, listed in `rtl/avc_vcu.f` |
| `dv/` | The class-based testbench, the reference model, the unit bench of the translation tracker, the test list and the mutation table |
| `doc/` | `interface.rst` (the port-level specification), `design_review.rst` and `test_plan.rst` |
| `sw/` | `avc_regs.h`, the CSR numbers, trap causes and encodings that software sees |
| `syn/` | The constraints and the synthesis make include |
| `model/` | The Murphi models of the commit protocol |
| `tools/` | Everything that names the synthesis, layout, simulation and equivalence tools, with their versions (`tools/README.rst`) |

## Running

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the full-size build, as
simulated and as synthesized), `make elab` (the synthesis tool's elaboration
check, which refuses latches, combinational loops and undriven or multiply
driven nets), the mutants marked for CI, and `make test` (every test in
`dv/tests.list` under the simulator, each from a random start state of the
design). Select tests with `make test TESTS=tb:random_mix`. `make coverage`
builds the same tests in Verilator and reports line and branch coverage.
`make mutants` runs every row of `dv/mutants/mutants.tsv`, which lists
deliberate test bugs applied to a copy of `rtl/` under `build/`. Outside CI,
`make synth` synthesizes the full design at the slow corner and fails on
negative slack, and `make model` checks the Murphi models. The tools that run
each step are listed in `tools/README.rst`.

## Features that work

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
- One age-compare kill for traps, trims and scalar flushes, applied to the
  table's next state, with the kill broadcast and the drain window. A trapping
  load that still owes lower groups retires from a reserved slot while the
  table accepts new instructions.
- Accrued flags per group, the settled query, and in-order retirement at one a
  cycle with the complete, trapped and trimmed outcomes. A slot retiring in a
  cycle counts as free for dispatch in that cycle.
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
| A trap at the head of a full table | `dir_reserved_slot`, `trap_full_table` |
| Retirement for every outcome, vl = 0, and slot reuse on retirement | `dir_retire_corners` |
| The settled query against older and younger flag producers | `dir_settled_age` |

## Not yet active

These ports are in place with their final types but their logic is not built.

| Ports | Held at |
| --- | --- |
| `i_irq_pending`, `o_irq_accept_valid`, `o_irq_accept` | ignored, low |

## Measured results

| Figure | Target | Value | Make target |
| --- | --- | --- | --- |
| Tests | all pass | 96 of 96 | `make test` |
| Replayed instructions that match QEMU | all | 85 of 85, 19 of them traps and trims | `make replay` |
| Commit-caused stalls, translations within 3 cycles | under 2% of FU busy cycles | 0.57% at most over three seeds | `make test TESTS=tb:commit_stall` |
| Trap answer after the settling translation report | at most 4 cycles | 4 cycles | `make test TESTS=tb:trap_latency` |
| Table empty and accepting dispatch after a trap at the head of a full table | at most 16 cycles | 4 cycles | `make test TESTS=tb:trap_full_table` |
| Flops enabled after 32 idle cycles, every request low | at most 5% | 166 of 8,953 (1.85%) | `make test TESTS=tb:power_idle` |
| Worst setup slack at 400 MHz, slow corner, before placement | not negative | +22.7 ps | `make synth` |
| Area before placement | none | 7,572 um2 | `make synth` |
| Flops, and those behind clock gates | none | 8,639 and 8,473 | `make synth` |
| RTL line and branch coverage over every test | 90% | 99.6% of lines, 99.3% of branches | `make coverage` |
| Mutants killed or proved equivalent | every row but at most two waived | 36 rows: 33 killed, 1 proved equivalent, 2 waived | `make mutants` |

The synthesis figures come from the synthesis tool's own estimate of the
layout, with ideal clocks. Place and route has not been run.

## Known issues

- No interrupt logic yet (see above).
- The idle test counts flops from the `FLOPS` parameter of every clock-gate
  instance and from a count of ungated flops declared in each unit. These were
  compared with the synthesized netlist once, by a script that is not part of
  the project, and matched, except that the op table's entry gates declare 72
  flops where synthesis keeps 52 or 53, so the count errs high. No make target
  repeats that comparison.
- The dispatch payload now reaches `o_disp_ready` combinationally, through the
  lookup of the clocks that the instruction needs. This is a second path
  through the block beside the write grant.
- Formal proofs are not built yet, and the test plan has no cover points
  yet, so `make coverage` scores lines and branches alone. Coverage is not
  part of CI yet.
- QEMU raised no access fault for two PMP guards that covered a single
  element inside an access (`vle32.v` at element 5, `vle16ff.v` at element 12),
  and loaded straight through. It appears to check only the ends of an access.
  The replay therefore places every guard so that it reaches past the end of
  the access, and these two cases are not replayed as faults.
- The replay checks that the block merges flags and stops at faults as the
  logs say. The FU models report the logged flags, so the arithmetic that sets
  them is not checked.
- The setup slack before placement is 22.7 ps, and unrelated one-line
  changes moved it by up to 60 ps while the power work was built, so the
  margin for the layout is thin.
