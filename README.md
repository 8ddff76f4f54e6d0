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
| `doc/` | `interface.rst` (the port-level specification) and `design_review.rst` |
| `sw/` | `avc_regs.h`, the CSR numbers, trap causes and encodings that software sees |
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
deliberate test bugs applied to a copy of `rtl/` under `build/`.

## Features that work

- Dispatch at one instruction a cycle, with the group range, segment groups
  and lane mask decoded from vstart, evl and the element widths.
- The resolution horizon, completion tracking from five FUs, chaining outputs
  with the live rule.
- Element-cleared tracking from two translation reports a cycle, the frontier,
  write grants held behind unresolved or uncleared older memory entries, load
  grants by frontier, and store release in age order.
- The cannot-trap answer horizon, accrued flags per group, the settled query,
  and in-order retirement at one a cycle, with a slot retiring in a cycle
  counting as free for dispatch in that cycle.
- Sticky protocol error status.

## Not yet active

These ports are in place with their final types but their logic is not built.
Their outputs are held idle.

| Ports | Held at |
| --- | --- |
| `o_ans_event_valid`, `o_ans_event` (trap and trim answers) | low |
| `i_flush_valid`, `i_flush_stag` (scalar flush) | ignored |
| `o_kill_valid`, `o_kill_mask` | low |
| `i_irq_pending`, `o_irq_accept_valid`, `o_irq_accept` | ignored, low |
| `i_wake_valid`, `i_wake`, `o_fu_ce_req`, `i_fu_ce_ack`, `o_lane_ce_req`, `i_lane_ce_ack` | requests high from the first cycle after reset, acknowledges ignored |

## Measured results

| Figure | Value | Make target |
| --- | --- | --- |
| Tests | 35 of 35 pass | `make test` |

## Known issues

- No trap, trim, kill, flush, interrupt or clock-enable logic yet (see above).
- No synthesis run, formal proof or coverage goal yet.
