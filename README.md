<!-- ==========================================================================
     README.md : Headway-LSU overview, build and results
     ========================================================================== -->

# Headway-LSU

Headway-LSU is the load-store unit of a 64-bit, eight-wide out-of-order RISC-V
core. It has a 64-entry load queue, a 48-entry store queue, two load pipes, two
store address pipes, store-set dependence prediction and a 16-line committed
store buffer (CSB). Loads run ahead of older stores whose addresses are not yet
known, and a wrong guess is repaired by a flush from the load's ROB entry. The
memory model is a build parameter (`MemModel`). The RVWMO build lets the CSB
coalesce stores and send its lines out of order, and the RVTSO build drains it
strictly first in, first out and squashes an executed, uncommitted load whose
line is invalidated.

This is release 1.0. Every feature of the specification is built and runs
at the top level on both builds. The figures of the release are given under
Measured results, and what it does not yet meet, among them the routed
layout, is listed under Known issues.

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
  held by an older barrier is stopped in L0 and sends no L1D request. Replays
  close each load and store issue port for at most three cycles in a row, so
  the scheduler always gets a port for its oldest operation.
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
  two CSB inserts at commit. A load that crosses a page first probes its
  first page, so that no half reads the L1D before both pages translate.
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
installs missing tools from Debian where a package exists and starts
`make lint`, `make elab` and `make formal` beside the model builds. The
mutants start when the models without coverage are built, and `make test`
starts when the test models are built. The coverage report is made from the
data of that regression. The run fails if any target fails or a tool is
missing, and it prints the elapsed time of each target at the end.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make build` | the top-level, unit and litmus testbench models of both builds with coverage, and the top-level models without coverage that the mutants start from |
| `make test` | every top-level, unit and litmus test on both builds under Verilator with assertions, ending with one `N passed, N failed` line |
| `make coverage` | `make test`, then line and branch coverage of the RTL per unit and per build and the test plan cover points of `dv/tb/tb_cover.sv`, exclusions with reasons in `dv/coverage_exclusions.txt`, report in `build/coverage/report.txt` |
| `make elab` | Yosys elaboration of both builds, failing on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of store-to-load forwarding, LQ, SQ and CSB entry accounting, CSB write order, and the CSB write, SQ drain, LQ retirement, LQ replay, miss-data wait and ordering unit bounds at small queue sizes (scope in the Headway-LSU Interface Specification, Section 9), one line per proof, failing on any proof that fails, times out or is undecided |
| `make mutants` | the mutant rows of the units listed in `dv/mutants/ci_units.txt`, each built in its own copy of the RTL and run on its catching test |
| `make equiv REF=rev MODULES='...'` | compares the synthesis text of the whole file list with that of revision REF, and proves each named module equivalent to its text at REF with eqy on both builds at full and layout sizes (outside CI) |
| `make model` | the Murphi models (outside CI, needs the Debian package rumur) |
| `make -C syn synth BUILD=RVWMO` | ORFS synthesis on ASAP7 and OpenSTA timing at the WC and BC corners (outside CI) |
| `make pnr` | ORFS synthesis, floorplan, placement, clock tree, routing and finish of the RVWMO build and then, when that layout passes its report, of the RVTSO build at the layout sizes, each followed by the layout report (outside CI) |
| `make place` | ORFS synthesis, floorplan and placement of the full-size RVWMO build, then the report in placement mode (outside CI) |
| `make gls` | the layout netlist from reset with unknown flops under Icarus, and one top-level test on the RTL and on the netlist at the layout sizes under Verilator (outside CI) |
| `make -C dv/tests/cases check` | rebuilds the test programs, reruns them on Spike and compares the traces with the committed ones (outside CI) |

Every test model counts Verilator line, branch and cover point coverage, so
`make coverage` reports on the data of the same regression and fails below
90% of the line or branch points of `rtl/`, on a missing data file or unit,
on a line it cannot parse and on an exclusion that matches no point.

Every run of `make test` starts with each flop and memory of its model at a
random value. The models are built with `--x-initial unique`, and
`dv/run_tests.sh` adds `+verilator+rand+reset+2` and `+verilator+seed+N` to
each run, where N is the test seed of its line in `dv/tests/test_list.txt`.
The first line of each log in `build/dv/logs` is the command of the run,
seed included, so the run can be repeated exactly. A model started without
these options begins with every value at zero.

The simulation models are compiled with clang where it is installed, because
it compiles the generated C++ in about two thirds of the time that g++ takes.
`.ci/run` installs the Debian package clang when no clang is found. Verilator
writes each model into a staging folder, and only the files whose text
changed are copied into the model folder. A mutant copy starts from the
objects of the product model of its build, which is built without coverage
in `build/dv_plain`, so only the generated files that its fault changes are
compiled again. The time limit of a simulation is 600 s of processor time,
with a wall-clock limit three times longer, so that a loaded machine does not
fail a test.

## Measured results

The figures in the table below were measured on this repository's RTL by the
make target named in each row. The target tests are also pass criteria of
`make test`.

| Item | Required | RVWMO | RVTSO | Measured by |
|---|---|---|---|---|
| Target 1: unaliased all-hit mix, 10,000 cycles | 1.9 loads and 0.95 stores a cycle | 2.000 and 1.000 | 2.000 and 1.000 | `make test` (`target1_hit_mix`) |
| Target 2: 8-byte sequential store stream | 1.8 stores retired a cycle | 2.000 | 2.000 | `make test` (`target2_store_stream`, 5,000-cycle window) |
| Line writes of that stream with a ready L1D | one per full line | 1.000 | 1.000 | `make test` (`csb_stream_one_write`, 1,437 lines) |
| Store stream with 12-cycle write misses | 1.8 stores a cycle | 2.000 | 2.000 | `make test` (`dr11_store_miss`, `csb_stream_miss_wmo`) |
| Stores to distinct lines | 0.95 line writes a cycle | 1.000 | 1.000 | `make test` (`dr13_line_writes`, 5,000-cycle window) |
| Target 3: violation squashes per 1,000 loads | at most 1 | 0.000 | 0.000 | `make test` (`target3_store_sets`, 20,000 loads after a warm-up of 800) |
| Target 3: loads with a false wait | at most 2% | 0.000% | 0.000% | `make test` (`target3_store_sets`) |
| Target 4: contained forward from the SQ and the CSB | 4 cycles | 4 | 4 | `make test` (`target4_forward`, `dr12_csb_youngest`) |
| CSB entry accepted after its allocation, ready L1D | at most 80 cycles | 66 | not measured | `make test` (`csb_hot_line`, measured from retirement) |
| Tests (top level, unit and litmus) | all pass | 265 pass | 265 pass | `make test` |
| RTL line points hit, both builds | at least 90% | 472 of 472 (100.0%) | 477 of 477 (100.0%) | `make coverage` |
| RTL branch points hit, both builds | at least 90% | 538 of 540 (99.6%) | 541 of 543 (99.6%) | `make coverage` |
| Test plan cover points hit | every point hit or listed | 326 of 327 hit, 1 excluded | 327 of 328 hit | `make coverage` (Known issues, item 13) |
| Formal proofs at small sizes | the five properties | 13 proofs, 3 cover checks and the elaboration check pass, property 5 per unit (Known issues, item 12) | | `make formal` |
| Mutants of the units in CI (deliberate test bugs) | none survives unwaived | 35 killed, 1 waived (M47), none survived or not run | | `make mutants` |
| `.ci/run` on the 8-core machine | half an hour | 22 min 21 s (formal 409 s, test 856 s, mutants 887 s) | | `.ci/run` |
| Murphi message model, with the CSB hold-back and drain | no error | 182,369 states, 12 s | 83,758 states, 6 s | `make model` |
| Murphi pipeline model | no error | not run (RVTSO only) | 115,830 states, 59 s | `make model` |

The target 3 trace repeats a loop of 200 loads and 100 stores with fixed PCs,
in which ten load and store pairs alias in every iteration (5% of the loads)
and each aliasing store's address arrives 10 cycles late. The test checks
`CNT_VIOLATIONS`, `CNT_FALSE_WAITS`, `CNT_PRED_WAITS` and `CNT_LOADS` against
the testbench's own count of the same events.

### Two-hart litmus tests

Two LSU instances share one coherent memory model (`dv/unit/litmus`), and
each test runs 175 iterations of one shape with random timing. The ordering
shapes MP, SB, LB, IRIW and 2+2W run plain, with fences, with FENCE.TSO and
with `.aq`/`.rl` (AMOSWAP.rl and LR.aq). For IRIW the two LSUs are the
readers and the memory model injects the two writes. MP and SB also run with
byte and word accesses (in a quarter of the iterations x and y share a
doubleword) and with a word that crosses a doubleword. The coherence shapes
CoRR, CoRW, CoWR and CoWW put every access on one doubleword, from one hart
or from both. In `lrsc_increment` each hart runs three LR and SC pairs on one
counter, each SC writing its LR's value plus one, and the final count must
equal the number of SCs that returned success. In `lrsc_store` the other hart
stores to the reserved doubleword. In `mp_fault` the writer also stores to a
location z on a page that is read-only for it, and the reader loads z.

Three tests set their timing so that the relaxed outcome is reached. In
`mp_drain` and `2p2w_drain` each writer stores to its first location, fills
the line of its second location with eight doubleword stores (the last of
them to the location itself), and stores to another doubleword of the first
line between those eight and 40 times after them. The first line's CSB entry
keeps taking stores, so it is still held back when the full line's entry
becomes ready, and the RVWMO CSB sends the younger entry first. The stores
to bytes that no thread reads are left out of the axiomatic model. The
`mp_drain` reader orders its two loads with FENCE R,R and starts 12 to 28
cycles after the writer. In `iriw_miss` the loads have no fence, each reader
holds only the line of its second load, miss data comes 20 to 28 cycles
after the miss, and the writes are injected 4 to 30 cycles into the
iteration, so in most iterations the second load hits before the writes and
the first reads after them. These three tests issue oldest first with full
dispatch groups and no stalls, and their L1D neither stalls writes nor
evicts.

The relaxed outcome of LB cannot occur in either build. A store becomes
visible only when its CSB entry is written to the L1D, which is after the
store has retired, and the store retires only after the older load. A load
retires only after its data has returned. Each load therefore has its value
before the store after it in its hart is visible, and for both loads to
read 1 each would have to return after the other hart's store became
visible, which is a cycle.

The allowed outcomes come from an axiomatic model of each build in the same
testbench. It is checked first against the published tables and against
outcomes of the coherence and LR/SC shapes worked out by hand. Each SC is
enumerated both as a success and as a failure, and a successful SC must meet
the atomicity axiom. A faulting access takes no part in the outcome, and a
crossing access is split into the two doubleword parts that the LSU
performs. The memory model fails an SC whose line leaves the L1D while the
SC is on the atomic channel. It reports an error for an SC sent after an
invalidation of its reserved line, and for a line write to bytes of a
location that the writing hart has no plain store to. No forbidden outcome
was seen. The table below gives the relaxed outcome of the ordering shapes,
as reported by `make test` (`litmus/*`).

| Shape | RVWMO | RVTSO |
|---|---|---|
| MP | allowed, seen | forbidden, not seen |
| SB | allowed, seen | allowed, seen |
| LB | allowed, not seen (cannot occur) | forbidden, not seen |
| IRIW | allowed, not seen | forbidden, not seen |
| 2+2W | allowed, not seen | forbidden, not seen |
| MP, bytes | allowed, seen | forbidden, not seen |
| MP, words | allowed, seen | forbidden, not seen |
| MP, crossing word | allowed, not seen | forbidden, not seen |
| MP with a fault | allowed, not seen | forbidden, not seen |
| SB, bytes | allowed, seen | allowed, seen |
| SB, words | allowed, seen | allowed, seen |
| SB, crossing words | allowed, not seen | allowed, not seen |
| MP, CSB drain (`mp_drain`) | allowed, seen in 73 of 175 | forbidden, not seen |
| 2+2W, CSB drain (`2p2w_drain`) | allowed, seen in 174 of 175 | forbidden, not seen |
| IRIW, first loads missing (`iriw_miss`) | allowed, seen in 139 of 175 | forbidden, not seen |

In the RVTSO build of `iriw_miss` the invalidation of a line that a reader
has already read squashes that load, which then reads the new value (297
flushes in 175 iterations).

The outcomes of the other shapes are given in the table below, with the
number of allowed outcomes and how many of them each build showed.

| Test | Allowed | Seen, RVWMO | Seen, RVTSO | Notes |
|---|---|---|---|---|
| `corr` | 3 | 3 | 3 | |
| `corw` | 3 | 3 | 3 | |
| `cowr` | 3 | 2 | 2 | the load never read the other hart's store |
| `coww` | 6 | 6 | 5 | |
| `lrsc_increment` | 847 | 26 | 26 | 151 SCs failed in the L1D (RVWMO) |
| `lrsc_store` | 4 | 4 | 4 | an SC failed after its LR read 0 in 87 iterations |
| `mp_cross` | 8 and 5 | 4 | 4 | x read with only its low half written, in both builds |
| `sb_cross` | 16 | 5 | 5 | |
| `mp_fault` | 4 and 3 | 3 | 3 | every iteration took the fault |

### Spike traces

Debian has no Spike package. The PyPI package `spike` 0.0.5.dev20 carries
the Spike simulator with `--log-commits`, and it was used to make the
traces. Four bare-metal programs in `dv/tests/cases/` are built with
`riscv64-unknown-elf-gcc -march=rv64ima_zifencei -mabi=lp64` and run on it.
`make_trace.py` turns each commit log into a memory trace, and the traces
are committed as generated files. `make -C dv/tests/cases check` rebuilds
them and compares (it needs gcc-riscv64-unknown-elf, device-tree-compiler
and the PyPI package, and is not part of CI). The testbench replays each
trace with random issue order and timing, and every load, LR, SC and AMO
value must equal Spike's.

| Test | Program | Operations | Values checked |
|---|---|---|---|
| `trace_sizes` | `sizes.c` | 2,940 | 2,156 |
| `trace_copy_list` | `copy_list.c` | 4,065 | 2,108 |
| `trace_hash_sort` | `hash_sort.c` | 3,919 | 2,096 |
| `trace_atomics` | `atomics.c` | 672 | 295 |

### Synthesis

Synthesis was run by `make -C syn synth BUILD=...` on commit 2945c34, with
`RUN=place` so that the placement run below could start from the same
netlist, and with each unit kept as its own module so that the report
counts cells per unit. The timing is before placement, with ideal clocks and
no wires. Later commits changed the RTL without a synthesis at full size:
the S3 replay request prepared for each outcome of the two L3 loads, a
FENCE that waits for the L1D to come online, the typed link field of the LQ
entry, pointer adders with a count one bit wider, the move of the picks
to a shared find-first module and of the CSB hold-back to a module of its
own, the cap on closed issue port cycles, the RVTSO window slots that keep
the retire counts off the violation search, the address of a head
operation taken from the LQ only at the ROB head, the replay requests
arranged by the L1D response flags with their select kept as a module, and
the half fields dropped by every pipe but pipe 0. The figures in this table
were also timed with the SDC of that commit, in which the retire counts
arrived at 500 ps and the replay request could leave at 2,000 ps, not with
the budgets of the *Headway-LSU Interface Specification*, Section 3.6. The
first two layout runs below took the RTL of commit a4e502f at reduced sizes
and the third that of commit f1db6e4. `make gls` was run on the netlists of
the second and third runs and on a netlist of the release 1.0 RTL at the
same sizes. `make synth` passed on a clean checkout of commit 1bd7aeb in 62
minutes on an 8-core machine, and its figures were not kept.

| Figure | RVWMO | RVTSO |
|---|---|---|
| Cells | 528,076 | 495,164 |
| Flops | 38,769 | 38,583 |
| Area, with the four RAM macros | 76,074 um2 | 72,039 um2 |
| RAM macros | 4 x fakeram7_2048x39 | 4 x fakeram7_2048x39 |
| Worst setup slack, WC, 2,500 ps | +36.1 ps (0 failing endpoints) | +42.1 ps (0 failing endpoints) |
| Worst hold slack, BC | +22.2 ps | +23.7 ps |
| Worst hold slack, WC | +16.9 ps | +20.0 ps |
| L1D response to replay request, WC | +36.1 ps | +42.1 ps |
| Worst register to register setup slack, WC | +442.3 ps | +559.6 ps |

The cells of each unit are given in the table below.

| Unit | RVWMO cells | RVTSO cells |
|---|---|---|
| LQ | 207,192 | 179,380 |
| CSB | 119,770 | 113,864 |
| SQ | 117,185 | 117,896 |
| Store-set predictor | 36,973 | 36,670 |
| Forwarding | 18,872 | 18,872 |
| Registers and counters | 8,577 | 8,726 |
| Load pipes (two) | 7,913 | 7,913 |
| Ordering unit | 5,432 | 5,544 |
| Store pipes (two) | 5,223 | 5,360 |
| Dispatch | 734 | 734 |

The LQ, CSB and SQ hold 83% to 84% of the cells, most of it logic around
their entry flops rather than the flops themselves. The LQ repeats per entry
the store violation compare for two store pipes and two L2 loads, the RVWMO
marked-load compares (two in each entry, one for each half of a split
load's late result), the invalidation compare, the age tests and the wake
test, which is why it is 28,000 cells larger in RVWMO. The CSB writes each of
its 16 x 64 data bytes from two insert ports and reads them out through a
16-to-1 line-wide mux. The SQ reads its 48 entries through several ports.

The violation search takes no ROB port in S2. The inputs of its pick that
carried the flush kill of their own cycle (the loads in L2, the store
searches, the L4 outcome of each load pipe, the ordering unit's held late
result and the miss data of a waiting entry) are shown to it before that
kill, and S3 drops a candidate that the flush of S2 or S3 killed. Retirement
and the ROB head remove the oldest entries, so they are never applied by a
drop. The violation and RVWMO marked-load compares need neither, because
every candidate there is younger than an operation that has not retired. The
RVTSO invalidation squash picks the four oldest entries apart, masked by the
retire count and the ROB head, beside the 64-entry pick
(*Headway-LSU Microarchitecture Specification*, Sections 7.1, 7.2 and 9.2).
The worst setup endpoints of this run are the replay request outputs, which
S3 decides from the L1D response of its cycle, at 14 gates from the
response. The prepared S3 request of the later commits cuts this path from
21 to 15 levels of generic gates to `replay_rob_id_o` and from 16 to 9 to
`replay_valid_o`, counted on the Yosys netlists before mapping.

Every port has a minimum delay from a model of the neighbour's flop (a 30 ps
clock-to-output time at the BC corner for inputs, a 10 ps hold time for
outputs), and hold is met at both corners. The reset release keeps the
input budgets, and its recovery and removal checks are reported apart,
because before placement its net reaches every control flop unbuffered.
They are timed with the rest once the flow buffers the net in layout.

The time of each flow step, taken from the flow's logs of this run, is given
in the table below. Both builds ran side by side on the 8-core machine at a
raised scheduling priority (`nice -n -10`), while test runs shared it.

| Step | RVWMO | RVTSO |
|---|---|---|
| Front end (`1_1_yosys_canonicalize`) | 10 s | 8 s |
| Yosys synthesis (`1_2_yosys`) | 58 min | 35 min |
| OpenROAD database (`1_synth`) | 30 s | 29 s |
| Timing script (`syn/timing.tcl`) | 2.3 min | 2.5 min |

ABC takes most of the Yosys time. It maps each kept unit as one module, and
the LQ and the CSB, at 100,000 to 200,000 cells each, take the longest. No
flow setting was changed.

### Place and route

Layout runs at reduced queue sizes. At full size the design has about
530,000 cells (Synthesis), and the reduced sizes keep the run within the
memory of the 23 GB build machine. The layout sizes are given in the table
below. The SSIT keeps its 2,048 entries in the four fakeram7_2048x39
macros, and every other size is as in the product.

| Package define | Product | Layout |
|---|---|---|
| `HW_LSU_LQ_DEPTH` | 64 | 8 |
| `HW_LSU_SQ_DEPTH` | 48 | 9 |
| `HW_LSU_CSB_DEPTH` | 16 | 4 |
| `HW_LSU_LFST_DEPTH` | 64 | 8 |

`make pnr` runs the stock ORFS flow through `finish` for the RVWMO build in
`build/syn/pnr_RVWMO` and then for the RVTSO build in `build/syn/pnr_RVTSO`,
with the configuration and SDC of synthesis. After each layout it runs
`make -C syn pnr-report BUILD=...`, which can also run alone on a finished
layout and writes `layout_report.log` beside the flow's reports (or into
`REPORT_DIR`). The loop stops at the first build whose layout or report
fails, so the RVTSO build is laid out only when the RVWMO layout passes its
report. `make -C syn pnr BUILD=RVTSO` lays it out alone. Every unit is in
the layout at the sizes above, kept as its own module as in synthesis.
Detailed routing runs with four threads (`ROUTE_JOBS`, or `JOBS` when that
is lower) because the router's memory grows with its threads, and every
other step runs with `JOBS`, which is the number of cores unless given.
Four threads did not keep the router within the machine's memory in two
runs (below).

The flow's repair steps aim 50 ps past zero setup slack and 20% inside the
slew and capacitance limits (`SETUP_SLACK_MARGIN`, `SLEW_MARGIN` and
`CAP_MARGIN` in `syn/config.mk`), because detailed routing lengthens the
nets that placement and global routing estimate. The margins steer the
repair only, and the report checks the limits themselves.

The report script (`syn/pnr_report.tcl`) reads the flow's results, reports
and logs in OpenROAD and prints the cells, flops, macros, die and core area,
utilization, routed wire length, router violations, the time and peak memory
of each flow step, and the worst setup and hold slack with its endpoint and
the total negative slack at the WC and BC corners at 2,500 ps. The routed
parasitics (`6_final.spef`) are read for each corner, and the fakeram model
is timed as is at both corners because it has one. Recovery and removal
checks are enabled, and the checks from `rst_ni` through the buffered reset
tree are reported apart.

For each corner the script also prints the number of pins over the maximum
slew, capacitance and fanout limits of the libraries and the SDC, with the
worst pin, its value and its limit (the pin with the least margin when none
is over). The default slew limit of the libraries is 320 ps in most ASAP7
cell libraries, 4,000 ps in the WC (SS) library of the SIMPLE cells (the
AND, OR, NAND, NOR, majority and adder cells) and 227 ps in the fakeram
model. The capacitance limits are given per output pin in the libraries. Neither the
libraries nor `syn/hw_lsu.sdc` set a fanout limit, so the fanout lines say
so and count nothing. OpenSTA's own count of violators over both corners
must lie between the larger corner count and the sum of the two.

In layout mode the script fails on a missing file or section, a line it
cannot parse, an unrouted net, any violation of the detailed router or in
its DRC report, negative setup, hold, recovery or removal slack at either
corner, no recovery or removal check found on `rst_ni`, any pin over a
slew, capacitance or fanout limit at either corner, and a port without both
a minimum and a maximum delay in `syn/hw_lsu.sdc`. The port check records
the delays that the SDC sets while it is read, and OpenSTA's own check of
ports without delays and unconstrained endpoints must also be clean.

`make place` runs synthesis, floorplan and placement (global placement, the
resizer's repair of the design and detailed placement) of the full-size
build in `build/syn/place_RVWMO`, with no clock tree and no routing. It takes
synthesis again, about 80 minutes at full size (Synthesis), and needs the
machine alone. Its report (`make -C syn place-report`) times the WC setup and
BC hold with placement parasitics and an ideal clock, lists the worst path of
each unit's path group as `syn/timing.tcl` does, and prints the slew,
capacitance and fanout figures as in layout mode. It fails only on a missing
or unparsed file or report line, a missing port delay or a missing reset
check. `PLACE_ODB` names another database of the run, and one taken from
clock tree synthesis on is timed with its propagated clock.

The full-size RVWMO build was placed once, on commit 2945c34, which has
none of the RTL changes listed under Synthesis. It ran as `make place` runs
it, in two parts: `make -C syn synth RUN=place` and then the flow's `place`
step with the report (`make -C syn place-report`), at a raised priority with
nothing else large on the machine. The RVTSO build has not been placed. The
figures are given in the table below. All but the slew row were read by the
report script from the run's database, reports and logs. The script had no
slew check then, so it did not print the slew row, and the report has not
been run again on that placement.

| Figure | RVWMO, full size, placed |
|---|---|
| Cells without taps, flops, macros | 523,573, 38,193, 4 x fakeram7_2048x39 |
| Die and core area, utilization | 154,687 um2 and 151,439 um2, 51.0% |
| Worst setup slack, WC, and total negative slack | -1,165.7 ps, -126,539 ps |
| Worst hold slack, BC and WC | +31.2 ps, +66.7 ps |
| Reset recovery and removal, 8,278 checks | +824.3 ps and +121.7 ps at worst |
| Pins over the 320 ps slew limit | 263, the worst 2,455 ps in load pipe 1 |
| Peak memory | 6.6 GB, in global placement |

The worst setup path of each unit's path group at WC is given in the table
below. Every failing path ends in the S2 candidate flops of the violation
search (`u_search.cand_q`) or at the replay request outputs, apart from one
SQ path.

| Path group | Slack | From | To |
|---|---|---|---|
| Inputs | -1,165.7 ps | `l1d_inv_line_i` | S2 candidate of the violation search |
| Clock, between units | -758.3 ps | CSB `l1d_online_o` | S2 candidate of the violation search |
| Outputs | -591.1 ps | `l1d_ld_rsp_i` | `replay_rob_id_o` |
| LQ | -539.6 ps | LQ head pointer | S2 candidate of the violation search |
| SQ | -12.3 ps | SQ drain head select | SQ entry valid |
| Store-set predictor | +438.5 ps | D1 slot | SSIT macro enable |
| CSB | +689.8 ps | entry valid | L1D write data |
| Ordering unit | +1,052.0 ps | late result valid | head completion |
| Load pipes | +1,188.2 ps | L3 stage | L4 data |

The invalidation path spends 380 ps on the wire from the port to the LQ and
then runs the line compare of 64 entries and the S2 pick in the same cycle.
The 64-entry S2 pick fed by the LQ head and the L1D online flag fails by
540 to 760 ps with wires, where synthesis without wires gave +442 ps. The
replay outputs fail on the RTL before the prepared S3 request. The time of
each step is given in the table below.

| Step | Time |
|---|---|
| Synthesis (`1_2_yosys`) | 58 min |
| Floorplan (`2_1` to `2_4`) | 18 min |
| Global placement (`3_1` and `3_3`) | 86 min |
| Repair of the design (`3_4`) | 22 min |
| Detailed placement (`3_5`) | 27 min |
| Report (`make -C syn place-report`) | 3.5 min |

`make gls` takes the synthesized netlist of the layout run
(`1_2_yosys.v`, or `GLS_NETLIST`) and fails when it or a cell model is
missing. This netlist has none of the buffers and resized cells of
placement and clock tree synthesis. The routed netlist (`6_final.v`) can be
given as `GLS_NETLIST` but has not been simulated. The netlist runs with the
platform's RVT cell models and `empty.v`, and with a model of the SSIT
macro (`dv/gls/fakeram7_2048x39.v`) that gives read data only in the cycle
after a read and unknown data otherwise. The Icarus run starts with every
flop unknown, holds `rst_ni` low for four cycles with the clock running and
idle inputs, and checks that every valid, ready, request, replay and busy
output of the top level is 0 or 1 in each of the 32 cycles after the
release. The Verilator run builds the top-level testbench at the layout
sizes and runs `smoke` (seed 11), first on the RTL and then on the netlist.

Verilator parses the platform's flop models with their UDP tables, but the
testbench's assertions then saw their outputs from before or after the
clock edge depending on the optimization level, and the netlist failed
`smoke`. The Verilator run therefore takes minimal models of the two flops
that the netlist uses (`dv/gls/asap7_seq_cells.v`, nonblocking updates as
in RTL) and the platform's models of every other cell, while the Icarus run
keeps the platform's flops. Only the specify blocks and timescales of the
cell models are waived. The define `HW_LSU_GLS` drops the memory model
parameter of the DUT, which the netlist fixes, and the cover points of
`dv/tb/tb_cover.sv`, which read internal names, are left out as in every
build without coverage.

The port delays of `syn/hw_lsu.sdc` are taken from the clock pin of one
flop of the block (the DTLB request flop of load pipe 0), because the
neighbours' flops sit on the same clock tree. In the first layout run they
were taken from the clock port, and after clock tree synthesis the tree's
insertion delay of about 700 ps at WC was charged to every output and
credited to every input, which failed the DTLB request outputs by 554 ps
and every input's hold check by up to 590 ps. Before clock tree synthesis
the clock is ideal and the reference changes nothing, so the synthesis
figures above hold as they were. The L1D load response inputs and the
replay request outputs are placed on one edge (`syn/hw_lsu_io.tcl`).

Every layout run was made at the sizes above. The current RTL has not been
routed, and the RVTSO build has never been routed.

The first three runs were of the RVWMO build. The first, at 40% core
utilization and with port delays from the clock port, was stopped in clock
tree synthesis after the failures above. The second, at 50% utilization
with the fixes above, on commit a4e502f, reached global routing, and the
detailed router was then killed by the kernel at a peak of 23.8 GB in its
first iteration, with seven threads and a `.ci/run` sharing the machine.
The third ran `make pnr` on commit f1db6e4, with the prepared
S3 request, the issue port cap, the RVTSO window slots, the head operation
address fix and the port budgets of Section 3.6 of the *Headway-LSU
Interface Specification*, at 50% utilization and with four router threads.
The third run shared the machine with one `.ci/run` from global placement
to global routing and with another during detailed routing. Its detailed
router was killed by the kernel at a peak of 23.3 GB after 22 min 53 s, 10%
into its first iteration.

Two later changes leave the synthesized logic of the third run as it was.
The move of the issue port cap into the shared module `hw_issue_cap` was
shown equal to it by a Yosys equivalence check of `hw_lsu_lq_select` and
`hw_lsu_sq` at the proof sizes. The changes after commit 227e541 touch
assertions only, and `make equiv REF=227e541 MODULES="hw_lsu_order_split
hw_lsu_csr"` found the synthesis text of the whole file list unchanged at
full and layout sizes and proved both modules equivalent on both builds at
both sizes.

The figures of the second and third runs are given in the table below. The
third run's placement and global route figures were printed by the report
script in place mode on the global route database
(`make -C syn RUN=pnr REPORT_MODE=place report PLACE_ODB=5_1_grt.odb`),
which times it with placement parasitics and the propagated clock, and the
others were taken from the flow's logs and metrics.

| Figure | Second run, a4e502f | Third run, f1db6e4 |
|---|---|---|
| Cells after synthesis, flops, macros | 135,356, 13,305, 4 x fakeram7_2048x39 | 136,069 (133,442 and 13,082 flops on the global route database), 4 x fakeram7_2048x39 |
| Instances after global routing | 137,319 | 138,122 |
| Die and core area, utilization | 62,509 um2 and 60,422 um2, 50.6% | 62,767 um2 and 60,687 um2, 50.6% |
| Replay request output budget | leaves by 2,000 ps | leaves by 1,750 ps |
| Worst setup slack, WC, after placement, CTS and global routing | -174.1 ps, -81.6 ps, -90.6 ps | -250.6 ps, -212.5 ps, -198.5 ps (-206.0 ps in the report) |
| Path of the worst setup slack | `l1d_ld_rsp_valid_i` to `replay_rob_id_o` | `l1d_ld_rsp_i` to `replay_rob_id_o` |
| Worst setup slack from the retire counts, WC, global routing | not timed (arrival at 500 ps) | +70.8 ps (LQ head), +78.0 ps (SQ entry) |
| Worst hold slack, after CTS and global routing | +0.5 ps, +17.0 ps | +0.5 ps, +18.5 ps (BC +25.2 ps, WC +55.6 ps in the report) |
| Reset recovery and removal slack | positive at 5,200 checks, after placement | +1,135.1 ps and +90.6 ps at worst over 5,209 checks, global routing |
| Pins over the slew limit, WC and BC, global routing | not counted | 105 (worst 756.9 ps in load pipe 1) and 90 |
| Pins over the capacitance limit | not counted | none at either corner |
| Global route wire length | 1,211,334 um | 1,247,014 um |
| Detailed routing, router violations, routed slack | not reached | not reached, router killed at 23.3 GB 10% into its first iteration |

The worst setup path of the third run starts at the L1D load response of the
cycle, which arrives at 1,250 ps, and ends at the replay request, which must
leave by 1,750 ps. The retire count paths behind it meet their share. The
time and peak memory of each flow step of the third run are given in the
table below.

| Step | Time | Peak memory |
|---|---|---|
| Yosys synthesis (`1_2_yosys`) | 8 min 36 s | 0.5 GB |
| Floorplan (`2_1` to `2_4`) | 4 min 41 s | 1.0 GB |
| Global placement (`3_1` and `3_3`) | 15 min 2 s | 2.2 GB |
| Repair of the design (`3_4`) | 4 min 52 s | 1.5 GB |
| Detailed placement (`3_5`) | 6 min 33 s | 1.6 GB |
| Clock tree synthesis and repair (`4_1`) | 8 min 19 s | 2.1 GB |
| Global routing and repair (`5_1`) | 18 min 3 s | 3.9 GB |
| Detailed routing (`5_2`), killed | 22 min 53 s | 23.3 GB |

A fourth run, of `make pnr` on a clean checkout of commit 1bd7aeb on an
8-core machine of 24 GiB, routed the RVWMO build in 3.8 hours with the
default of four threads for every step. It is the only run that reached
the end of detailed routing. Its report failed on WC setup (-37.7 ps), on
137 pins over the slew limit at WC (the worst 655.5 ps in load pipe 1) and
on 99 at BC. Only the end of its output was kept, so its other figures are
not given. The global route figures of commit 1bd7aeb and of the runs after
it are given in the table below. Their figures were read from the flow's
global route report (`5_global_route.rpt`), which times the propagated
clock with global route parasitics at WC.

| Run | Worst setup slack, WC, RVWMO | Worst setup slack, WC, RVTSO | Pins over the slew limit | Path of the worst slack |
|---|---|---|---|---|
| Commit 1bd7aeb | routed (above), global route figure not kept | -93.5 ps | 106, on two constant nets | `l1d_ld_rsp_i` to `replay_rob_id_o` |
| RTL of commit 67359dc with the units flattened in synthesis, a change not kept | -180.1 ps | -255.9 ps | none | `l1d_ld_rsp_valid_i` or `l1d_ld_rsp_i` to `replay_rob_id_o` |
| Commit a83073c | -93.8 ps | -87.5 ps | none | `l1d_ld_rsp_i` to `replay_rob_id_o` |
| Commit f6a30ff | -85.2 ps | -1.7 ps | none | `rob_head_id_i` to `replay_rob_id_o` (RVWMO), `dtlb_rsp_i` to the searched flag of an LQ entry (RVTSO) |

Every slew violation of commit 1bd7aeb was on a constant net of load pipe 1
or store pipe 1, fed by a tie cell through a port of the kept unit. These
nets carry the half fields of a pipe 1 replay, which are always zero, and
from commit a83073c on every pipe but pipe 0 drops them. Flattening the
units removed the constant nets too, but ABC then merged the L1D response
into the request logic, so it was not kept. Commit a83073c also arranges
the four prepared replay requests by the response flags, and commit
f6a30ff keeps the four-way select of that request as a module of its own
in synthesis. ABC maps a module as if every input arrived at once, and it
had built the select as a chain of five gates with the response flags near
its start. The runs of commits a83073c and f6a30ff reported no hold,
capacitance or fanout violation.

The RVTSO run of commit 1bd7aeb had the flow settings of that commit and
shared the machine with another layout. Its detailed router, with four
threads, was killed by the kernel at a peak of 23.4 GB of its own after
8 min 54 s of its first iteration, 20% through it. The same global route
with two router threads reached 10% of that iteration at 6.2 GB in 3 min
53 s and was then stopped to free the machine, so the memory of two threads
over a whole run is not known.

`make gls` was run on the synthesized netlist of the third run (RTL of
commit f1db6e4), with the testbench and RTL model of commit a2e3fbd, and
gave the figures in the table below. The netlist of the second run gave the
same figures with 1,782 cycles.

| Figure | Third run's netlist | Measured by |
|---|---|---|
| Control outputs known after reset, from unknown flops | 19 of 19, in each of 32 cycles | `make gls` |
| `smoke` on the netlist | pass, 600 operations in 1,860 cycles as on the RTL | `make gls` |

No later netlist has been run by `make gls`.

## Known issues

Each entry below is one known issue, with its reason.

1. Loads and stores that cross a doubleword run only at the ROB head, one at
   a time, after the store buffers drain (loads) or the SQ holds no committed
   store (stores). The RVWMO compare of a split load's late result on both
   halves also takes a marked load that overlaps a half which read the L1D
   before the mark was set, and such a load is replayed without need. In
   RVWMO, miss data that the LQ head entry drops counts as a late result when
   that entry is not at the ROB head, so the younger marked loads that
   overlap it are replayed early.
2. Timing is met at full size before placement only, with ideal clocks and
   no wires (Synthesis). The one full-size placement, of the RVWMO build on
   the RTL before the prepared S3 request, fails WC setup by 1,165.7 ps
   (Place and route). Every failing path but one ends in the S2 candidate
   flops of the violation search (from the invalidation line input, the LQ
   head and the L1D online flag) or at the replay request outputs, and 263
   pins exceed the slew limit. The cure, not yet made, is to take the
   invalidation compare and the 64-entry S2 pick apart across a flop
   boundary, which changes the cycle in which an invalidation squash is
   found and needs the interface rules of Section 4.6 reviewed first. The
   RVTSO build has not been placed. No full-size synthesis or placement has
   been run with the port budgets of the *Headway-LSU Interface
   Specification*, Section 3.6, or with the RTL changes since commit
   2945c34, so the full-size figures of the replay request and the retire
   count paths under those budgets are not known.
3. `make pnr` does not pass (Place and route). On the current RTL (commit
   f6a30ff), laid out through global routing, the RVWMO build fails WC
   setup by 85.2 ps from `rob_head_id_i`, which arrives at 500 ps, to
   `replay_rob_id_o`, which must leave by 1,750 ps. That path runs through
   the flush kill of the S3 candidates, their keep and win terms and the
   request. The RVTSO build fails by 1.7 ps at one endpoint, from the DTLB
   response to the searched flag of an LQ entry. Every other check that
   global routing can show is met on both builds: no pin is over a slew,
   capacitance or fanout limit, hold is met, and the RVTSO replay request
   meets its budget. The routed RVWMO layout of commit 1bd7aeb failed by
   37.7 ps, so routing costs setup slack beyond these figures, which the
   50 ps repair margin is meant to cover. The current RTL has not been
   routed, because its layouts reached global routing too late to route
   them, and the RVTSO build has never been routed. The detailed router
   took 23.4 GB with four threads 20% into its first iteration on the
   RVTSO build of commit 1bd7aeb and was killed by the kernel, while the
   RVWMO run of the same commit routed with four threads on the same
   machine, so `ROUTE_JOBS` may need to be lower for RVTSO. Synthesis maps
   each kept unit without the arrival times of its inputs, so the replay
   request, decided in the cycle of the L1D response and of the ROB head
   it is compared with, depends on how ABC orders its logic. A cure of the
   RVWMO path would take the ROB head of the cycle off the S3 flush
   compare, which needs the flush rules reviewed first, or give the LSU a
   larger share of the cycle in Section 3.6 of the *Headway-LSU Interface
   Specification*. Neither was tried.
4. The design has about 495,000 to 530,000 cells at full size and 135,000 at
   the layout sizes, past the 40,000 cells at which the flow is run at
   reduced sizes, and the SSIT's 2,048 valid bits alone take about 20,000
   cells at the layout sizes.
5. Some CSB hold-back rules cannot be isolated at the ports: the drain
   request of a head operation and the rule for fewer than two free entries.
   Their cover points count the condition while an entry is held, not as the
   only cause. The CSB assertion on the done order of one line checks the
   L1D's contract, which the testbench L1D keeps, so it never fires. No test
   reaches the case that the four-cycle reuse delay of a freed entry covers
   (CSB-5, cover point `c_csb5_reuse_with_waiter` not hit).
   `csb_reuse_waiter` places a load's L1 in each cycle from three before to
   two after the done response of the last free entry while a committed
   store waits for it. The store takes the entry in its first free cycle,
   but the wake carried through the load pipe ends the wait no later than
   two cycles after the done response, three cycles before the entry can be
   reused, so the case of the review row appears unreachable in the RTL. The
   80-cycle bound is measured from a store's retirement, with 4 cycles of
   slack.
6. The write-miss stream tests see no write miss at the write port, because
   the store pipes' prefetches hide them. An L1D that drops the prefetch hint
   would give the RVTSO build far less than target 2 on a missing stream.
7. A load that waits on the younger store of its set is counted as a false
   wait even when the older store of the set aliased it, as the definition
   of a false wait gives. The count misses a wait whose store's SQ entry is
   reused before the load's next pass reaches L2, and it counts the replay
   pass of a waiting load that a flush kills in L2. A waiting pass that a
   flush kills in L3 still sets the dependence record. The testbench check
   of `CNT_MISSES` accepts an uncounted miss within two cycles of any flush,
   whether or not the flush kills its load.
8. A violation candidate that a flush kills in S2 or S3 is dropped with its
   store-set training.
9. The litmus memory model is one shared image, so a store becomes visible
   to both readers at once. The relaxed outcome of IRIW is seen only through
   readers whose loads a miss reorders, never through stores seen in
   different orders. The relaxed outcomes of MP with a crossing word or with
   a fault were not seen. The axiomatic model splits a crossing access into
   its two doubleword parts, as the LSU performs it, which is stricter than
   RVWMO's split into any parts, and no litmus access crosses a line or a
   page. The only fault is a store page fault, the only AMO is AMOSWAP, and
   LR and SC are doublewords. The LR/SC shapes run a fixed number of
   attempts, so a retry loop's forward progress is not tested. The drain
   tests check outcomes only, and the CSB's send order was read from traces.
10. The Spike traces run on one hart with no invalidation, forced SC failure
    or flush of a reservation, so they never show a failing SC.
11. The SQ and LQ unit testbenches record where the specification leaves an
    output open, and accept either reading there (comments in
    `dv/unit/sq` and `dv/unit/lq`).
12. `make formal` proves each property on the unit that decides it, not on
    the whole LSU (*Headway-LSU Interface Specification*, Section 9). Property
    5 is proven per unit: committed stores in the SQ and the CSB, a finished
    load at the ROB head, the wake and replay of a parked load, a ready load
    behind older ones, the miss-data wait and the ordering unit at the ROB
    head. The bound from dispatch to retirement or flush (Section 9.5) is
    composed from them by reasoning and checked in simulation by the
    protocol checker, where it comes to about 1.9 million cycles with the
    default knobs, so that check finds only an operation that never
    finishes. The ready-load bound rests on an environment bound on how
    often an older load comes back ready, which the RTL does not limit, and
    the ordering unit proof leaves out accesses that cross a doubleword.
    The rule that a store issue port is never closed for more than three
    cycles in a row is checked only by its assertion in simulation, because
    the SQ proofs take no DTLB miss and so make no replay.
    Properties 1 and 2 take the SQ view of the forwarding unit
    as a free input. The SQ proofs take plain stores only, and the LQ and SQ
    proofs take ROB ids without gaps. The proofs read the RTL with
    `SYNTHESIS` defined, so the RTL's own concurrent assertions run only in
    simulation. The proofs use an SQ of 9 entries. An SQ of 4 or 8 entries
    elaborates, and `smoke` passes on the RVWMO build with an SQ of 8 at the
    other layout sizes (the `rtl-test` target of `dv/gls` with `SIZES` set),
    but neither size has been proven. An SQ of 4 used to lose an advance by
    four entries, because `sq_ptr_add` cut its count to the 2-bit index.
    The pointer adders now take a count one bit wider than the index, and
    `smoke` passed on an SQ of 4 with that change before it was merged,
    but the testbench needs `-Wno-UNSIGNED` at that size (an SQ as deep as
    the dispatch width makes one of its size checks constant), so no
    target runs an SQ of 4.
13. Coverage counts Verilator's line points, one per straight-line block
    (about 440 per build for about 7,700 lines of RTL), and its branch
    points. Continuous assignments have no point, and there is no expression
    or toggle coverage.
    Exclusions name source lines, so an RTL edit that moves them fails
    `make coverage` until the exclusion file is moved with it. Two cover
    points are not hit on either build: `c_csb5_reuse_with_waiter` (item 5)
    and the RTL cover `c_arm_cancelled` of the ordering unit, which the
    interface rules appear to leave unreachable because the head-busy flag
    is already high in that state. Four branch points are not hit: an
    atomic response in the cycle its request is accepted, the ordering
    unit's writeback state held by the late port, a write of the reserved
    mode value 3 and, in RVTSO, a flush that kills all 48 SQ entries.
14. `.ci/run` took 22 minutes 21 seconds on the 8-core machine, on a clean
    clone of commit 0aafac3 with an empty HOME and nothing else large on
    the machine, and the targets used 161 minutes of processor time. On
    commit 3f94701 it had taken 15 minutes 2 seconds and 112 minutes, and
    the cause of the rise was not looked into. An earlier run beside the
    detailed router of `make pnr` took 29 minutes 25 seconds, so a busy
    machine can miss the half-hour aim. The mutants and test targets are
    the longest (887 s and 856 s), and the test models, built with
    coverage, take about 1.7 times as long to run as models without it.
15. The Murphi message model releases held-back CSB entries at any time, so
    the hold-back counters, the 80-cycle bound, the write registers, the L1D
    going offline, byte masks and the reuse delay are not modelled. In RVTSO
    only the youngest entry can be held back, so first in, first out and
    oldest ready pick the same entry, and a fault that sent a held entry
    early would pass the model. The drain programs were cut to two
    operations on the second hart to stay under five minutes.
16. A replay request for a load that the ROB would retire in the same cycle
    is covered by a rule on the ROB (*Headway-LSU Interface Specification*,
    Section 3.6), which the testbench ROB keeps. The RVTSO case is run by
    `s2_inval_window` and `replay_retire_window`. The RVWMO request for a
    marked load comes in the cycle in which an older load writes back on the
    late port, and `replay_retire_window` reaches it in its two rounds with
    miss data, with a testbench ROB that retires the older load in that
    cycle (`retire_at_completion`). An LR result cannot be counted in its
    writeback cycle, so the two LR rounds check the request and the flush
    only. `replay_retire_broken` shows on both builds that the protocol
    checker reports a ROB that breaks the rule. The LSU lets the ROB count
    only a store completion and the miss data of a load that does not cross
    a doubleword in their own cycle. The LQ marks an entry finished one
    cycle after a pipe-port writeback, an ordering unit result or a head
    completion, and a ROB that retires those in their own cycle fails
    `a_retire_undone`. The random and litmus tests listed with
    `+RETIRE_AT_COMPLETION` let the testbench ROB and the litmus harts plan
    such operations before they complete, in the given share of their
    decisions.
    The flush that follows a request within *F* = 8 cycles is asserted in
    every top-level and litmus test except `squash_random` and
    `squash_cross_page`, which hold each flush until the load has written
    back and waive the check. Head advance, retirement and a flush in one
    cycle, an entry freed in S2 and allocated again in S3 and a split load
    half in S3 were worked through the rules only. An invalidation squash
    beside a store violation is run by `replay_pick_rounds`, in which both
    store pipes resolve in one cycle over loads placed in the LQ and in L2
    to L4 of both load pipes, with a chosen L1D response for each load,
    forwarding stores, flushes in S2 and S3 and evictions from S0 to S3,
    and more loosely by `replay_pick_random`. Only these two tests check
    that a request never names the ROB head outside the RVTSO squash, nor
    a load that the flush of its cycle kills. A request whose load is
    killed before it writes back, or whose miss data is dropped after the
    store's address write, is not judged against the true violations, and
    a request is taken as explained by any invalidation of its load's line
    after the load's first issue.
17. A mutant is counted as killed only by its test's FAIL line or by the
    failure message of the project's assertion macros. An assertion that
    prints another message, or a `$fatal`, is reported as not run, which
    fails `make mutants` rather than passing it. A draw leaves out every
    line of an assertion or cover macro. M47 is the one waived row.
18. The behavioural model of the SSIT RAM drives unknown data in every cycle
    that does not follow a read, but Verilator turns it into one random value
    for the whole run, so a use of stale read data that happens to equal that
    value is not seen. `reset_traffic` skips its check that the L1D reads as
    offline after a reset when the L1D went idle within two cycles of the
    reset ending, which happened in 3 of 82 seeds of the release soak.
19. A release reading of the RTL left these points open. Four files pass 600
    lines (`hw_lsu_lq.sv`, `hw_lsu_lq_search.sv`, `hw_lsu_ld_pipe.sv` and
    `hw_lsu_order.sv`, 610 to 784 lines with comments and assertions). The
    combinational modules (the LQ and SQ picks, the DTLB port,
    `hw_onehot_mux` and `hw_find_first`) carry a clock and reset for their
    assertions only.
20. A reading of every RTL assertion, the protocol checker and the formal
    harnesses for properties that refuse legal input left these points.
    The protocol checker lets a dispatch group or an issue offer drop in
    and after any cycle with a flush request, even one held back by
    `head_busy_o` or one that does not kill the offer, because the
    scheduler and dispatch models withdraw offers on such a request. The
    CSB harness keeps the L1D offline for at most one cycle after a reset
    and takes no done response while it is offline, the ordering unit
    harness holds the SQ head view in the cycle after its done pulse and
    takes no atomic response outside the request and response states, not
    even one owed from before a reset, so `make formal` does not cover
    those sequences. The interrupt tests of a split access cannot see the
    half request, so they do not measure the two-cycle wait of the
    *Headway-LSU Interface Specification*, Section 9.5.1.
