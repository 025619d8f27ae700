<!-- ==========================================================================
     README.md : Headway-LSU overview, build and results
     ========================================================================== -->

# Headway-LSU

Headway-LSU is the load-store unit of a 64-bit, eight-wide out-of-order RISC-V
core. It has a 64-entry load queue, a 48-entry store queue, two load pipes, two
store address pipes, store-set dependence prediction and a 16-line committed
store buffer (CSB). Loads run ahead of older stores whose addresses are not yet
known, and a wrong guess is repaired by a flush from the load's ROB entry. The
memory model is a build parameter (`MemModel`): the RVWMO build lets the CSB
merge into any open entry of a line and drain in any order, and the RVTSO build
drains strictly first in, first out and squashes an executed, uncommitted load
whose line is invalidated.

```
                      rename and dispatch (4 a cycle)
                                  |
                 +----------------+----------------+
                 | dispatch D0   store sets D1     |
                 +----------------+----------------+
                          |                |
  load issue x2 ---> +---------+     +---------+ <--- store address x2, data x2
                     | LQ  64  |     | SQ  48  |
                     +---------+     +---------+
                      |  ^   ^         |   |  ^
              replay  v  |   | search  |   |  | S1 address
                 +-----------+  +-----+   |  +-------------+
                 | load pipe |--| fwd |   |  | store pipe  |
                 | L0 to L4  |  +-----+   |  | S0 to S3    |
                 |   x2      |<--------------| violation   |
                 +-----------+      +----------+ search    |
                   |    ^           | CSB 16   |-----------+
                   v    |           +----------+   +----------+
                 L1D load, miss     | line write   | ordering | <--> ROB
                                    v              +----------+
                 ===================== L1D ======================
```

## Features

- Dispatch of four memory operations a cycle, with allocation at the LQ and SQ
  tails and a registered group ready.
- Two load pipes with a 4-cycle hit and contained-forward latency, speculative
  wakeup in L2 and data or cancel in L4, and a late port for miss data and
  atomic results.
- Two-cycle store queue search on the page offset and then the physical page,
  forwarding to naturally aligned loads that one older store covers, and
  forwarding from the youngest covering CSB entry.
- Store violation search over the LQ and the loads in L2 and L3, in which a
  load that parks without data is dropped in S3 and the oldest remaining
  violator is sent to the ROB as a replay request.
- Store-set prediction with a 2,048-entry SSIT in four one-port RAMs, a 64-entry
  LFST read and written in slot order, set-resolved ordering of the stores of
  a set, training that holds dispatch one cycle per SSIT write, periodic
  clearing and three modes (store-set, conservative, speculative).
- Replay of waiting loads from the LQ with level-based wakes and wake-event
  bits carried through the pipe, and a response-owed bit per LQ index. A load
  held by an older barrier is stopped in L0 and sends no L1D request.
- A CSB of 16 lines that takes two stores a cycle, holds a new entry back
  while stores still merge into it, and sends one 64-byte masked write a cycle
  without a bubble. The RVWMO build merges into the unsent entry of a line and
  sends the oldest ready entry, passing entries that still coalesce. The RVTSO
  build merges into the youngest entry only and sends first in, first out.
  With a ready L1D every entry is accepted within 80 cycles of its allocation.
- FENCE, FENCE.TSO, FENCE.I, LR, SC and AMO at the ROB head, precise page,
  access and misalignment faults, and a head-busy flag for atomics.
- Loads and stores that cross a doubleword, executed at the ROB head as two
  aligned halves through pipe 0, with the second page translated there and
  two CSB inserts at commit.
- Invalidation search for both builds (RVWMO marks compared on the physical
  doubleword, RVTSO squash), control and status registers and event counters
  (`sw/hw_lsu_regs.h`).

The port-level specification is `doc/interface.rst`, the microarchitecture is
`doc/microarchitecture.rst`, the design review table is `doc/design_review.rst`
and the Murphi models are described in `doc/model.rst`.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, file list `rtl/hw_lsu.f` |
| `dv/` | top-level testbench, behavioral models, reference model and tests |
| `dv/unit/` | unit testbenches of the SQ with forwarding and of the LQ, and the two-hart litmus testbench |
| `dv/tests/cases/` | RISC-V test programs, their trace generator and the committed Spike traces |
| `dv/mutants/` | the mutant table (deliberate test bugs) |
| `model/` | Murphi message and pipeline models |
| `doc/` | specifications in reStructuredText |
| `syn/` | ORFS configuration and SDC for ASAP7 |
| `sw/` | C register header |

## Build and test

The test command is `make test`. Continuous integration runs `.ci/run`, which
calls `make lint`, `make elab`, `make test` and `make mutants` in that order.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | every top-level, unit and litmus test on both builds under Verilator with assertions, ending with one `N passed, N failed` line |
| `make elab` | Yosys elaboration of both builds, failing on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the mutant rows of the units listed in `dv/mutants/ci_units.txt`, each in its own copy of the RTL |
| `make model` | the Murphi models (outside CI, needs the Debian package rumur) |
| `make -C syn synth BUILD=RVWMO` | ORFS synthesis on ASAP7 and OpenSTA timing at the WC and BC corners (outside CI) |
| `make -C dv/tests/cases check` | rebuilds the test programs, reruns them on Spike and compares the traces with the committed ones (outside CI) |

The simulation models are compiled with clang where it is installed, because
it compiles the generated C++ in about two thirds of the time that g++ takes.
`.ci/run` installs the Debian package clang when no clang is found and prints
the time of each make target at the end.

## Measured results

The figures in the table below were measured on this repository's RTL by the
make target named in each row. The target tests are also pass criteria of
`make test`.

| Item | Required | RVWMO | RVTSO | Measured by |
|---|---|---|---|---|
| Target 1: unaliased all-hit mix, 10,000 cycles | 1.9 loads and 0.95 stores a cycle | 2.000 and 1.000 | 2.000 and 1.000 | `make test` (`target1_hit_mix`) |
| Target 2: 8-byte sequential store stream | 1.8 stores retired a cycle | 2.000 | 2.000 | `make test` (`target2_store_stream`, 5,000-cycle window) |
| Store stream with 12-cycle write misses | 1.8 stores a cycle | 2.000 | 2.000 | `make test` (`dr11_store_miss`, 5,000-cycle window) |
| Stores to distinct lines | 0.95 line writes a cycle | 1.000 | 1.000 | `make test` (`dr13_line_writes`, 5,000-cycle window) |
| Target 4: contained forward from the SQ and the CSB | 4 cycles | 4 | 4 | `make test` (`target4_forward`) |
| Target 3: store-set squashes and false waits | 1 per 1,000 loads, 2% | not measured | not measured | none yet |
| Top-level tests | all pass | 47 pass | 46 pass, 1 known | `make test` |
| Mutants of the units in CI (deliberate test bugs) | none survives unwaived | 26 killed, 2 pending | | `make mutants` |
| Murphi message model | no error | 63,231 states, 2 s | 41,034 states, 1 s | `make model` |
| Murphi pipeline model | no error | not run (RVTSO only) | 115,830 states, 48 s | `make model` |

Synthesis was run once, on an RTL snapshot taken before the last fixes of
this release (the violation-search exclusion, the RVWMO late-port check and
the flop-driven miss-data ready), by `make -C syn synth BUILD=RVWMO` and
`BUILD=RVTSO`. The timing is before placement, with ideal clocks and no
wires, and each build took about 1.5 hours.

| Figure | RVWMO | RVTSO |
|---|---|---|
| Cells | 524,819 | 497,219 |
| Flops | 38,085 | 37,891 |
| Area | 74,630 um2 | 71,827 um2 |
| RAM macros | 4 x fakeram7_2048x39 | 4 x fakeram7_2048x39 |
| Worst setup slack, WC, 2,500 ps | +205.9 ps | +173.4 ps |
| Worst hold slack, BC | -7.8 ps (144 endpoints) | -7.8 ps (145 endpoints) |

The worst setup paths of RVWMO start at `dtlb_rsp_i` and end at the LQ
entries' drop flags, and those of RVTSO run from `rob_head_id_i` to the LQ
squash register. The worst register-to-register paths are the 64-bit event
counters (+549 ps). Every failing hold path starts at an input port with a
minimum input delay of zero.

## Known issues

Each entry below is one known issue, with its reason.

1. Loads and stores that cross a doubleword run only at the ROB head, one at
   a time, after the store buffers drain (loads) or the SQ holds no committed
   store (stores). No test crosses a page, faults in a second half or makes
   the CSB take only the first half of a split store (DR-16, DR-25, DR-26),
   and the halves of a split load are not compared with the RVWMO marked
   loads. The test `crossing` fails on the RVTSO build, because the
   reference model's write-order check does not accept the two line writes
   of a store that crosses a line, and it is listed in
   `dv/tests/known_issues.txt`. The reference model also translates only the
   first byte of an access, so it cannot check a page crossing.
2. Target 3 is not measured, and the store-set predictor has no test of its
   own. Its mutant rows are not in CI, and rows M11 and M18 of other units
   wait for that test (`dv/mutants/pending.txt`). The false-wait counter
   counts every written-back load that was replayed after a predicted
   dependence in store-set mode, so it can count too many.
3. A training of the store-set predictor holds dispatch for two or three
   cycles, one more than a write alone needs, because the one-port SSIT is
   read before it is written.
4. The synthesized design has about 525,000 cells and 38,000 flops, against
   the plan's estimate of 200,000 cells and 33,000 flops. The LQ, SQ and CSB
   hold most of the logic. The figures come from an older RTL snapshot, no
   layout has been run, and `make pnr` does not exist yet.
5. Hold fails at the BC corner by up to 7.8 ps on paths from input ports,
   because the SDC sets a minimum input delay of zero. The `rst_ni` path is a
   false path, so recovery and removal are not timed.
6. The flush and ROB-head inputs have about 1.7 ns of logic behind them
   (`flush_rob_id_i` into the SQ completion select, `rob_head_id_i` into the
   LQ squash select), which leaves little room if the ROB drives them late.
7. The violation search still matches a load in L2 that parks later for a
   reason found only in L3 (data not yet written, partial overlap, a CSB
   overlap, MSHRs busy, a barrier), and a load parked for the ROB head (LR,
   split). Such a load is squashed without need.
8. The RVWMO marked-load check compares only the page offset and the byte
   mask, so a load of another page can squash a marked load without need.
9. Both builds send CSB entries oldest first. An entry stops taking stores
   when it becomes the next to send, so with an always-ready L1D a sequential
   store stream makes about four writes per line.
10. Loads younger than a barrier (a fence, or an acquire LR, SC or AMO) send
    an L1D request that is killed in L2.
11. Mutant M19 is still listed in `dv/mutants/waivers.txt`, but the pipe
    assertion `a_tlb_request_live` now kills it in `random_mix`. Mutants run
    on the RVWMO build unless a row names RVTSO.
12. Two-instance litmus tests, Spike traces, coverage, formal proofs and
    layout are not built yet.
13. `.ci/run` took 13 minutes 45 seconds on the 8-core machine it was
    measured on, over the ten-minute aim, mostly in the mutant builds. It was
    not measured on a 2-core machine.
