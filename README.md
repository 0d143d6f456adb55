# Silverfish-RSP

Silverfish-RSP is a four-head 4D imaging-radar signal processor in
SystemVerilog. It takes the raw chirps of up to four FMCW radar heads on
AXI4-Stream and writes one point cloud per head and frame into rings in LPDDR
through one 256-bit AXI4 master. The engines and the memory port are shared,
and a head's faults are contained to that head.

```
 head 0..3          +--------+   +--------------+   +-------------+
 AXI4-Stream  ----> | ingest |-->| range FFT x2 |-->| cube writer |---+
 (128 b, clk)       +--------+   +--------------+   +-------------+   |
                        ^                                              v
                   +-----------+                      +---------------------+
                   | scheduler |  slots, DWRR,        | memory fabric       |<--> AXI4 256 b
                   |           |  admission           | arbiters, firewall, |     LPDDR
                   +-----------+                      | outstanding counts  |
                        |                             +---------------------+
                        v                                        ^
               +---------+  NCI rows  +-----------+  cells  +-------+  records  +--------------+
               | Doppler |----------->| detection |-------->| angle |---------->| point output |
               | engine  |            +-----------+         +-------+           +--------------+
               +---------+

 APB (pclk) --> control: registers, pending and active sets, tables, head error domains, interrupts
```

## Release

Release 1.0 is not cut, because not every block passes `make pnr` yet (see
Measured results), the whole reduced netlist has not run at gate level,
`make gate-reset` fails on two units, `.ci/run` does not fit two cores, and
the failing tests and open design review items of the known issues remain.

## Documents

| Document | File | Contents |
| --- | --- | --- |
| Interface specification | `doc/interface.rst` | Ports, stream format, number formats, memory layout, records, registers, errors |
| Microarchitecture | `doc/microarchitecture.rst` | Units and the rules of their internal interfaces, synthesis method |
| Design review | `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |
| Test plan | `doc/test_plan.rst` | Tests, what they drive and check |
| Implementation guide | `doc/implementation.rst` | Synthesis, timing, place and route and gate-level runs with their results |
| Register header | `sw/sfr_regs.h` | C register header |

## Building and testing

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible's
formatter, Python 3 with NumPy and SciPy (`model/requirements.txt`), rumur
for the protocol model, and SymbiYosys with the yices and bitwuzla solvers and
Yosys's ABC for the proofs.

| Command | What it does |
| --- | --- |
| `make ci` | The CI checks in turn: lint, test, elab, coverage, formal and mutants, each with its wall-clock and CPU time, and a failing one does not stop the rest. `.ci/run` installs the apt and Python packages (ccache, time, `model/requirements.txt`) and runs this with the job count from `nproc` |
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced build, then Verible's format check of every file under `rtl/`, which lists the files that are not formatted |
| `make format` | Formats every file under `rtl/` in place with Verible and the flags of `syn/verible_format.flags`, and stops at a file that Verible refuses or would change in more than whitespace |
| `python3 dv/mutants/run.py --follow` | After `make format`, moves every row of `dv/mutants/mutants.tsv` to its reformatted line, or lists the rows that cannot follow and leaves the table as it is |
| `make test` | Unit and top-level testbenches, `JOBS` at a time (`nproc` unless given) and the longest first, ending with `N passed, N failed`. The top-level tests run on the coverage build, except `top_uc2_four_heads`, the baseline run of every paired case and the long tests that hit no line, branch or cover point beyond the others (`UNINSTRUMENTED` in `dv/run_tests.py`, taken from each test's own coverage data in a full run). Those run on a second full build without coverage, which is built first, because coverage about doubles the simulation time. Every test except `top_uc2_four_heads` runs at nice 5, so that on a loaded machine the longest simulation keeps a core. `SFR_BUILD_JOBS` sets the compile jobs of a Verilator build. They default to the core count divided by `JOBS` for a unit testbench and to every core for the full top-level testbench, which every top-level test waits for, while the reduced and 4,096-sample tile builds take a quarter of the cores each. Verilator's output is compiled one file per piece (`--output-groups 0`), through ccache in `build/ccache` when it is installed |
| `make regress` | The stress variants kept out of CI (see below) |
| `make coverage` | Line and branch coverage of every RTL file and the test plan's cover points, from the data of the last `make test` on the same sources (it runs the tests first otherwise). Fails below 90% of the RTL's lines or branches, on a missed cover point, on an RTL file with code but no data, and on a test that left no data unless it is a listed failure. A miss of the figures listed as `make_coverage` in `dv/tests/known_failures.txt` is reported without failing. Exclusions and their reasons are in `dv/coverage/exclusions.txt` |
| `make elab` | Yosys elaboration of the whole design, failing on latches, loops, undriven or multiply driven nets, and on a flip-flop reset by another clock domain's reset, by a raw reset port other than its reset synchronizer, or by any stage of a reset synchronizer but the last |
| `make pipeline` | Yosys check of the whole design for multiplies without two pipeline stages, RAM-to-RAM paths through arithmetic within one cycle and flip-flop arrays over 4,096 bits (not in CI) |
| `make mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the repository and runs its test (a top-level test on the full build without coverage), one mutant per core with one build job each, and prints each mutant's wall-clock and CPU time and the totals. Run after `make test`, as in `make ci`, ccache then supplies every compiled object that the mutant leaves unchanged, so a top-level mutant recompiles only the one or two generated files that hold its line (M07 is the exception, see the known issues). A test run by `make mutants` ends at its first failure, because `SFR_STOP_AT_FIRST_ERROR` makes a top-level simulation stop at the first error that its testbench counts and the scheduler test stop at its first failing run. A row of `dv/mutants/equivalent.txt` that its test does not kill is proved equivalent with Yosys's equivalence passes instead. A mutant that does not build counts as not run. A top-level mutant is built by its test, and a unit mutant is linted as its own module (as the whole design for a package) before its unit testbench builds it |
| `make model` | Murphi model of frame-slot ownership (not in CI) |
| `make formal` | SymbiYosys proofs of the round robin's progress bound, the fabric's firewall and the write arbiter's share, each printing whether it is unbounded or its depth, and failing on a counterexample or an undecided proof |
| `make formal-bridge` | SymbiYosys proof of the APB bridge under resets of both domains, in the same way (not in CI, about 15 minutes of CPU time) |
| `make synth` | Yosys and OpenSTA on ASAP7 at 2,350 ps, every unit and the linked top of the full build (not in CI) |
| `make synth-reduced` | The same for the reduced build (not in CI) |
| `make pnr [UNIT=<unit> [BLOCK=<instance>] [CUT=<instances>]]` | The OpenROAD flow on ASAP7 for the reduced build, from `syn/pnr/config.mk` and `syn/constraints.sdc` (not in CI). Without `UNIT` it synthesizes every unit with its hierarchy kept, splits each unit past 40,000 cells with `syn/pnr/blocks.py`, lays out every distinct block, two flows at a time, and prints one line per block. With `UNIT` it lays out one block, which is the unit, the child instance at `BLOCK`, or with `CUT` what is left of it when the listed instances are cut out. After each flow `syn/pnr/report.py` gives cells, utilization, setup and hold slack at the WC and BC corners, unrouted nets and router DRC violations. The target fails on a missing figure, an unparsed line, a violation, a flow that stops or a block over the limit. It first runs `syn/pnr/check_ram.py`, which simulates RAM arrays mapped to register file macros against the RTL array |
| `make gate` | The reduced build's `top_reduced_build` on the top-level testbench with the netlists of the units in `GATE_UNITS` (`sfr_output` unless given) in place of their RTL, on the platform's combinational ASAP7 cell models, `dv/gate/sfr_gate_flops.v` for its flip-flops and `dv/gate/sfr_gate_ram.v` for the RAM macros. The flip-flop models are first simulated against the platform's own in Icarus Verilog. A unit without a netlist in `build/synth/reduced` is synthesized first (not in CI) |
| `make gate-unit` | The point output testbench (`dv/output`) with the `sfr_output` netlist of the reduced build in place of its RTL, at two heads, every test of its list on the same models as `make gate` (not in CI) |
| `make gate-reset` | Each netlist of `GATE_RESET_UNITS` (all ten units unless given) alone in Icarus Verilog from X, where every valid, ready, `pready`, `pslverr` and interrupt output must be 0 or 1 in each of the 64 cycles after reset. A copy with one of them held at X must fail first (not in CI) |

The design is past 40,000 cells, so `make pnr` runs on the reduced build,
which has two heads and a 256-point range FFT (`NUM_HEADS=2`,
`RANGE_FFT_SIZE=256`), unit by unit from one config and one SDC. A unit of
up to 40,000 cells is one block. A larger unit is split into child instances
and the rest of each split instance, which holds its own logic and the
children left in it, so that every cell is in exactly one block. A leaf
instance past 40,000 cells has no children to cut out, and it fails the
target. The block list is made again from the RTL on
every run. The place-and-route blocks document gives the method and the
list. `make synth-reduced` and the gate-level targets use the same build.
The implementation guide gives their runs and results.

`make regress` runs the tests of the `REGRESS` table in `dv/run_tests.py`,
which stay out of CI to keep its time down. Each is another form of a test
that CI runs. Their last results, from `make regress` on commit `e91eb79`
(the RTL of the results table), are:

| Test | Form of | Last result |
| --- | --- | --- |
| `top_isolation_markers`, `_stall`, `_slverr`, `_decerr`, `_flood` | `top_isolation4_*` with two heads | pass (five) |
| `top_doppler_rate_1rx`, `_2rx`, `_3rx` | `top_doppler_rate_3rx_pairs` and `_16rx` | pass (three) |
| `top_ecc_double_chirp`, `_stage` | `top_ecc_double_ingest` (head RAM) | pass (two) |
| `top_ecc_double_shared_more` | `top_ecc_double_shared` (shared state) | pass |
| `top_range_1024` | `top_range_sqnr_1024` | pass |
| `top_tile_size_4k` | the full build's tests, on its own 4,096-sample tile build | pass |

### CI time

`make ci` prints the wall-clock and CPU time of each target, and `make test`
lists the CPU time of every build and test, largest first. The requirements
aim at half an hour on 8 cores, and the project's target for `.ci/run` is 75
minutes on 2 cores, which is 9,000 s of CPU time. It is not met (see the
known issues).

Nearly all of the test step's time is spent in the Verilator model of the RTL.
A profile of `top_both_slots` puts about 85% of its simulation in the units'
logic, 9% in the sampled values of the bound checkers' assertions and under
5% in the testbench. Coverage makes a simulation about twice as long
(`top_soft_reset` 462 s of CPU time against 245 s, `top_peak_rate` 495 s
against 258 s, with the same figures), so the long tests that add no coverage
point (`COVERED_BY_SHORTER` in `dv/run_tests.py`) run on the build without
it, and `make coverage` still checks its figures without them. The full
builds keep the model code at `-Os`, which simulated 44% faster than `-O1`,
and the reduced build, used by two short tests, is compiled at `-O1`.

## Features

Only what runs in `make test` or `make model` is listed here.

- Four heads of 128-bit AXI4-Stream input with per-head stream checks,
  whole-frame drops counted per cause, and DC removal. TREADY is never low out
  of reset.
- Interference detection per head and channel against a programmable multiple
  of the previous chirp's mean magnitude, zeroed with raised-cosine tapers.
- Two range pipelines on one four-lane radix-2² multipath delay-feedback FFT
  core, 64 to 1,024 points at run time, with two-bank window tables,
  per-stage scaling and sticky saturation flags.
- Cube writer with four chirp buffer slots per head, reserved at dispatch so
  that a frame's first chirp does not wait for the previous frame's output.
- Doppler engine: tile reads, column FFTs of 32 to 512 points, DDMA
  empty-band search, NCI rows and in-place VC write-back with a per-tile
  fence, at four samples per cycle. A context retires when its write-back beats
  have left, and each head's responses and fences are counted in its own
  fence queue.
- Detection: CA- or OS-CFAR per dimension, along range (OS over up to 16
  training cells) and Doppler (circular, OS over up to 32).
- Angle engine: fenced gathers, calibration and geometry tables, azimuth and
  elevation FFTs, and parabolic peak interpolation.
- Point output: 16-byte records into per-head rings, with one entry kept for
  each frame's summary.
- Scheduler:
  - Each head has two frame slots with epochs and snapshots.
  - Range jobs go to any ready pipeline under the input lock.
  - The Doppler and angle engines each have a deficit-weighted round robin.
    A head keeps its reserved turns through drains, halts and soft resets
    until software clears its `HEAD_ENABLE` bit.
  - Every turn lasts its head's whole quantum in counted cycles, whatever
    the head's load or debt. A debt shortens only the turn's dispatch
    budget.
  - A Doppler turn counts from its first engine-ready cycle, an angle turn
    from the engine's work on the head's own items.
  - Each dispatch is charged its estimate (at least two cycles, two more for
    a Doppler tile while another head is a member, at least 32 for an angle
    item). A first dispatch must fit in the time left once the turn's grace
    of 1,024 cycles is spent.
  - The engine time that jobs actually hold is corrected into the head's
    debt, so a slow job costs only its own head.
  - Job buckets are debited at admission, and deadline monitors, engine-time
    counters, and abort and drain run per head.
- Memory fabric: 32 reads and 32 writes outstanding, 80% of the write beats
  for the cube writer while it waits, and per head a write credit regulator
  (the stream bucket's rate, capped at 25 bytes per cycle shared among the
  heads in RUN, 64 KB deep), an address firewall with local error completions
  and errors attributed by AXI ID.
- Per head, at most 16 reads, 4 of the 8 writes that the Doppler engine and
  point output share, and 6 cube-writer writes outstanding. Every AXI ID is
  timed against `RESP_LIMIT` (4,096 cycles after reset). A head whose
  response is late is halted with its own error cause, and the fabric
  answers its outstanding transactions at once and discards the late
  responses, so no other head waits on them.
- SECDED on every RAM behind the wrapper, with injection and error reports per
  RAM group. An uncorrectable error halts the head that owns the RAM, or
  raises the safety interrupt in shared state.
- Control: APB4 bridge across clock domains that survives a reset of either
  domain alone, pending sets committed whole between frames, head error
  domains and interrupts.
- Reference model in NumPy and SciPy, bit-accurate with a floating-point twin,
  a top-level testbench with transceiver models and an AXI memory that checks
  the cube invariant and every gather's fence, and unit testbenches for the
  FFT, angle engine, fabric, scheduler, ingest, detection, point output and
  RAM wrapper.

## Measured results

Each figure comes from the make target and the commit of its row. A row of
an earlier commit gives that commit's figure, not the current RTL's, but
every test of such a row passed (or failed as listed) in the `.ci/run` of
`2c9ba05`, which has the current RTL and testbench. The commits after it
change documents and the place-and-route scripts, which CI does not run.
A figure of `make test`, `make coverage`, `make formal` or `make mutants` is
from the `.ci/run` of the row's commit on a clean clone, unless the row
names another run. Commits `74a4a82`, `e91eb79` and `cb6cefc` have the same
RTL. The implementation guide gives the synthesis, place and route and
gate-level figures in full.

| Quantity | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Range FFT SQNR, near-full-scale tone at 1,024 points, through the cube | 66 dB | 67.0 dB | `make test` (top_range_sqnr_1024) | `74a4a82` |
| Angle error against the floating-point model at 20 dB SNR | 0.1 bin | 0.015 bin over 8 estimates | `make test` (top_angle_accuracy) | `74a4a82` |
| Angle engine, sustained, N_az = 64, 8 rows, 192 VCs | 200 cycles per cell | 128 cycles per cell | `make test` (unit_angle) | `74a4a82` |
| Noise floor with a foreign chirp in every chirp and mitigation on, against the clean scene (median range-spectrum power over target-free bins) | within 3 dB | +2.13 dB (+36.00 dB with mitigation off) | `make test` (top_interference) | `74a4a82` |
| Doppler engine, full-height tiles back to back at 16 RX and at 3 RX with split pairs, one head at Doppler weight 1, engine time at the engine's ports (ready rises between the starts of tiles whose reads were back) | transform time, 4 samples per cycle | 24,576 cycles over 6 tiles at 16 RX against 24,576, and 18,432 against 18,432 at 3 RX with split pairs | `make test` (top_doppler_rate_16rx, _3rx_pairs) | `74a4a82` |
| The same at 1, 2 and 3 RX | transform time, 4 samples per cycle | 24,576 cycles over 6 tiles at 1 and 2 RX against 24,576, and 18,432 against 18,432 at 3 RX | `make regress` (top_doppler_rate_1rx, _2rx, _3rx) | `e91eb79` |
| Doppler engine, full 16,384-sample tiles, random memory latency, at the engine's ports | 4,096 cycles per tile | 49,152 cycles over 12 tiles | `make test` (top_uc1_long_range) | `74a4a82` |
| Doppler engine, 512-point Doppler FFT, random memory latency, at the engine's ports | 4,096 cycles per tile | 24,576 cycles over 6 tiles | `make test` (top_doppler_512) | `74a4a82` |
| Detection, range OS over 16 training cells (N = 128, D' = 64, range alone), 65,536 cells | one cell under test per cycle | 68,890 cycles including the testbench's dispatch gaps (105.1%; the test allows 110%) | `make test` (unit_detect, run `rate`) | `74a4a82` |
| Cube writer's share of write beats while backlogged (fabric alone) | 80% | 81.6% | `make test` (unit_fabric) | `74a4a82` |
| Cube writer's share of the write beats granted while it waits at the write arbiter (fabric alone, 4 seeds) | 80% | 85.3% to 85.4% | `make test` (unit_fabric) | `74a4a82` |
| Other clients' share of the write beats while one head floods the cube writer past its write credit (fabric alone, 4 seeds) | at least 40% (derived in the test plan) | 79.2% to 79.3% | `make test` (unit_fabric) | `74a4a82` |
| Bytes a head flooding without a stream bucket takes through its write credit regulator in 30,000 cycles, four heads in RUN (fabric alone, 4 seeds) | at most 6.25 bytes per cycle plus 64 KB and one burst (253,548) | 253,440 on every seed | `make test` (unit_fabric) | `74a4a82` |
| Four heads at peak input (16 RX, 40 Msps), no stream bucket: frames dropped, cube writer's share while waiting, highest ingest buffer fill, longest wait of another client's write | no drop, 80%, below 1,024 beats, 983 cycles (derived in the specification) | no drop; 88.6% over 223,586 waiting cycles; 77, 58, 42 and 84 beats; 117 cycles (Doppler engine) and 90 (point output) | `make test` (top_peak_rate) | `74a4a82` |
| Doppler and angle shares, all backlogged, weights 4:2:1:1 and 1:2:3:2 (scheduler alone) | ±5% of weight | Doppler 0.508, 0.238, 0.127, 0.127; angle 0.121, 0.249, 0.376, 0.253 | `make test` (unit_sched, run alone after the charge change) | recorded at `d0d8565` |
| Other heads' mean frame Doppler latency while one head's tiles take three times their estimate (scheduler alone) | at most +5% | +5.9% on the full-quantum turn rule, a listed failure of `unit_sched` (+1.0% at `74a4a82`) | `make test` (unit_sched, run on the scheduler's branch) | `b940779` |
| Engine-time counters against the cycles the scheduler testbench's engines worked | equal | equal in every cycle | `make test` (unit_sched) | `74a4a82` |
| Other heads' mean latency with 160 firewall violations of one head (fabric alone) | at most +5% | +0.1% (seed 1), +0.1% to +2.2% over 4 seeds | `make test` (unit_fabric) | `74a4a82` |
| Stream and job buckets, bytes taken over 40,000 cycles against the rate | within depth plus one burst or job | within 0.24% (stream) and 0.18% (job) on seed 1 | `make test` (unit_fabric) | `74a4a82` |
| Use case 2, last chirp to summary, worst of 10 frames of 4 heads (CI scene on head 0) | 600,000 cycles | 150,021 cycles on head 0, 154,344 at worst over the four heads | `make test` (top_uc2_four_heads) | `4055e8c` |
| Use case 2, shares of turn time over the whole rounds of the 10 frames, weights 4:2:1:1 | ±5% of weight | Doppler 0.5000, 0.2500, 0.1250, 0.1250 over 70 rounds; angle 0.5000, 0.2500, 0.1250, 0.1250 over 1,434 rounds | `make test` (top_uc2_four_heads) | `4055e8c` |
| Use case 2, Doppler shares of engine time over the whole rounds with every head backlogged | ±5% of weight | 0.5000, 0.2500, 0.1250, 0.1250 over 12 rounds | `make test` (top_uc2_four_heads) | `4055e8c` |
| Use case 2, angle shares of engine time over whole rounds with every head backlogged | ±5% of weight | not measured, the CI scene has no such round (see `top_angle_shares`) | `make test` (top_uc2_four_heads) | `74a4a82` |
| Angle shares over whole rounds with every head backlogged, angle weights 4:2:1:1, cells of 128 to 256 cycles, one frame per head (not the CI scene) | ±5% of weight | 0.5040, 0.2486, 0.1226, 0.1249 over 35 rounds | `make test` (top_angle_shares) | `4055e8c` |
| Angle shares over whole rounds with every head backlogged, angle weights 4:2:1:1, cells of 4 to 24 cycles, one frame per head (not the CI scene) | ±5% of weight | 0.4993, 0.2511, 0.1255, 0.1241 over 14 rounds, where a head is backlogged while its next job is admissible (Engine ready) | `make test` (top_angle_shares_short) | `4055e8c` |
| Use case 3, other heads' latency growth per frame under one head's fault, four heads, against the same scene with that head running normal frames | at most +5%, records bit-identical | markers +0.5%, stall +0.2%, DECERR +0.0%, DECERR on the ring +0.0%, firewall +0.0%, starved bucket +0.3%, flood +4.8%, overrun +1.3%, SLVERR +0.0% | `make test` (top_isolation4_*) | `4055e8c` |
| Use case 3 with one head's memory late by 30,000 cycles (`RESP_LIMIT` 400): Doppler write responses, Doppler tile reads, angle gathers, cube writes, four heads, against the same scene with the normal memory | at most +5%, records bit-identical, the late head reported and drained | write-back +0.0%, Doppler reads +0.0%, gathers +2.1%, cube writes +0.0% | `make test` (top_isolation4_slow_writeback, top_isolation4_late_doppler_read, _late_angle_read, _late_cube_write) | `4055e8c` |
| Use case 3 with one head's responses slow but within `RESP_LIMIT` (each 3,920 cycles late, limit 4,096): Doppler write responses, gather data, four heads | at most +5%, records bit-identical, the slow head not reported | records bit-identical, the slow head clean, but +130.7% (write responses) and +21.3% (gathers), listed failures | `make test` (top_isolation4_slow_within_limit, top_isolation4_slow_gather_within_limit) | `35c880e` |
| Other heads' latency growth per frame with one head's job bucket refilling about once a round, a head halted, a flood without and with a stream bucket (memory ready in half the cycles), and `HEAD_ENABLE` written 0 while a head is halted | at most +5%, records bit-identical | late admission +0.0%, halted +0.2%, flood without a bucket +7.4%, flood with a bucket +6.9%, `HEAD_ENABLE` 0 while halted +0.0% (the floods missed, see the known failures) | `make test` (top_turn_late_admission, top_turn_halted, top_flood_no_bucket, top_flood_stream_bucket, top_turn_disable_halted) | `4055e8c` |
| Other heads' latency growth per frame while one head is soft-reset in mid-frame and started again three times, four heads | at most +5%, records bit-identical | +0.0% | `make test` (top_turn_idle) | `4055e8c` |
| Other heads' latency growth per frame after a two-bit ECC error halts one head, four heads, against the same scene with `ECC_INJECT` written without a flip bit | at most +5% | ingest buffer +0.1% (its comparison crashed in the `.ci/run` of `4055e8c` on a testbench fault, fixed at `cffd72e`, and this figure is from that commit's script on the same testbench build) | `make test` (top_ecc_double_ingest) | `cffd72e` |
| The same with the error in the chirp buffers and in the record staging | at most +5% | chirp buffers +0.0%, record staging +0.0% | `make regress` (top_ecc_double_chirp, top_ecc_double_stage) | `e91eb79` |
| A request that a fabric port lets pass lies inside its head's window (2 heads) | proved | proved by k-induction, unbounded | `make formal` | `74a4a82` |
| No AXI burst of the fabric leaves its head's window (4 heads) | proved | proved by k-induction (depth 2), unbounded | `make formal` | `74a4a82` |
| While the cube writer waits with a request or granted data, every grant of another client is covered by its granted beats at four credits per beat plus four per burst, and the cube writer is never granted through the other clients' round robin | proved | proved by k-induction, unbounded | `make formal` | `74a4a82` |
| Round robin, 2 and 3 heads, quanta of 4 to 12 cycles: a member's next turn starts within the other members' quanta `W_h` counted cycles, and within `W_h` plus `U` per other head in wall-clock cycles when the engine is never without ready for more than `U = 3` cycles | proved | proved by k-induction (depth 4), unbounded | `make formal` | `74a4a82` |
| Round robin, the same sizes with estimates of 0 to 7 cycles: a dispatch takes `max(e, 2)` from the turn's budget, or `e + 2` in a shared round of the Doppler variant, and the budget never exceeds the timer | proved | proved by k-induction (depth 4), unbounded, with two and with three heads, for both variants | `make formal` | `74a4a82` |
| Round robin, the same sizes: a member in RUN with a job ready dispatches in the first counted cycle of a turn loaded with two cycles or more, within `W_h + 1` counted cycles of its previous turn | proved | proved by k-induction (depth 4), unbounded | `make formal` | `74a4a82` |
| APB bridge on free clocks with a `clk` edge in every `pclk` cycle, `presetn` and `rst_n` asserted and released at any step and held for four cycles of both clocks, register answer in three `clk` cycles: every core request belongs to exactly one APB access and carries its payload, PREADY only in an access phase, OKAY only with the core's answer to that access, PSLVERR within six wait states for an access in core reset, every access with both resets high within 27 `pclk` cycles | proved | proved by IC3 (`abc pdr`), unbounded, 878 s of CPU time (28 min 22 s wall-clock on a loaded machine) | `make formal-bridge` | `0a4ba8d` |
| The same with the clock ratio free (`free_clocks`) or with a register answer after three or more `clk` cycles (`slow_register`) | proved | not proved: each has a counterexample in which an access after an APB reset is answered OKAY with the previous response (see the known issues) | `sby -f apb.sby free_clocks slow_register` in `formal/apb` | `2cc0826` (with the harness) |
| Frame-slot ownership model | no violation, no deadlock | 263,737 states, no error | `make model` | `5b697c2` (the model is unchanged since, not run again) |
| Frame summary of a frame with 8,192 detections beyond a point limit of 0 | `points_dropped` 8,191, `truncated` 1, `POINT_EXCESS` +8,192 | 8,191, 1, +8,192 | `make test` (top_points_dropped_saturate) | `35c880e` |
| Mutants killed by their tests | 30, at most 2 waived | 29 killed, M35 proved equivalent by eqy (its unit testbench refuses to build the mutant's width mismatch), none waived, in one run. Four top-level mutants (M06 to M09) are killed by their test's cycle watchdog | `make mutants` (in `.ci/run`) | `2c9ba05` |
| `make mutants` after `make test`, 8 cores |  | 11 min 43 s, 2,683 s of CPU time | `make mutants` (in `.ci/run`) | `2c9ba05` |
| Line and branch coverage of the RTL from the unit tests and the top-level tests on the coverage build (the long tests that add no point run without coverage) | 90% | 97.9% of 1,676 line points and 97.6% of 2,150 branch points; every cover point of the test plan hit but `c_two_contexts_waiting`, a listed miss | `make coverage` (in `.ci/run`) | `2c9ba05` |
| `.ci/run` wall-clock time on a clean clone with an empty HOME, 8 cores | about half an hour | `make ci` 46 min 10 s (lint 0:53, test 28:49, elab 1:07, coverage 0:08, formal 3:30, mutants 11:43), 14,576 s of CPU time (test 11,524 s), passed: 90 tests passed and the 7 listed failures failed, beside two place-and-route flows | `.ci/run` | `2c9ba05` |
| Timing of the full build at 2,350 ps, ASAP7 slow corner, no wires, every unit alone and the linked top: setup, hold, reset recovery and removal, the APB crossing bounded | no negative slack | passes: data paths +21.1 ps at worst (`sfr_ingest` alone), +89.2 ps in the linked top, recovery +1,454.6 ps, hold and removal +52.2 ps, the crossing +2,188.9 ps | `make synth` | `95bccc1` |
| The same for the reduced build | no negative slack | passes: data paths +105.1 ps at worst (`sfr_detect` alone and the linked top), recovery +1,451.7 ps, hold and removal +52.4 ps, the crossing +2,183.0 ps. Before the detection RTL was split into child instances (same outputs) and before the buffering kept to the platform's `dont_use` list | `make synth-reduced` | `4116f0e` |
| Place and route of the reduced build, every block of the list (68 blocks, 55 routes at `95bccc1`), with reset release and the APB crossing timed: every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | every block | 4 of the 55 routes pass: `sfr_output` (25,594 cells, WC setup +75.4 ps, BC hold +15.6 ps), `sfr_cube_writer`'s `u_wqueue` (22,107 cells, +294.5 ps, +13.7 ps), `sfr_sched` (52,827 cells, +107.5 ps, +14.1 ps) and `sfr_ctrl` with the APB bridge at the reduced top's `ECC_PORTS` of 20 (62,259 cells, +193.9 ps, +9.4 ps, the crossing +2,180.4 ps against its one-period bound), each with 0 unrouted nets, 0 DRC violations and positive recovery and removal slack, at a 60 ps hold margin. The earlier `sfr_ctrl` route (`9dff03d`) had `ECC_PORTS` = 1 and does not count. Detection's rank lane was ended in detailed routing (WC setup +141.3 ps and BC hold +60.0 ps after global route). The cube writer's `g_head[0].u_head` stopped in clock tree synthesis (DPL-0036) before the die rule for macro halos. The other routes were not run (place-and-route blocks document, Routed blocks) | `make pnr UNIT=sfr_output`, `make pnr UNIT=sfr_cube_writer BLOCK=u_wqueue`, `make pnr UNIT=sfr_sched`, `make pnr UNIT=sfr_ctrl` | `2cc0826`, `0dc4595`, `178acf6`, `bf6ad0d` (sources and constraints of each block unchanged since; `sfr_output` and `u_wqueue` were routed before the die rule for macro halos) |
| Reduced-build netlists in `top_reduced_build` | the whole netlist passes | pass with the `sfr_output` netlist alone (390,062 cycles) | `make gate` | `d0d8565` |
| Control outputs known after reset from X, reduced-build netlists in Icarus Verilog | every control output of the whole netlist | every listed output known in 8 of the 10 units, each alone. `sfr_range` and `sfr_doppler` fail (see the known issues) | `make gate-reset` | `4116f0e` |

## Known issues

Features and runs not finished:

- `make pnr` fails, because not every block of the reduced build has been
  laid out (first attempt of the whole list). A route takes one to three
  hours, and at most two fit in the machine's memory at once, so the 55
  routes take days. Four pass (see Measured results).
  The cube writer's `g_head[0].u_head` stopped in clock tree synthesis
  when its hold buffers found no rows (DPL-0036), which led to the die rule
  for macro halos, and it was not run again with the rule. Detection's rank
  lane was ended in detailed routing so that the `sfr_ctrl` route beside it
  kept enough memory.
  `sfr_fabric` was ended by the kernel's out-of-memory killer in detailed
  routing beside another route and not run again. The other routes were not
  run.
- The rests of `sfr_doppler`, `sfr_range` and `sfr_angle` have many ports
  behind few cells, as had the blocks that stopped at the hold repair's
  buffer limit (RSZ-0060) before they were put inside rests. They may stop
  the same way (reasoning from their counts, not run; place-and-route blocks
  document, Blocks with few cells behind many ports).
- The top's own logic (53 cells, its glue and core reset synchronizer) is in
  no block, so `make pnr` does not lay it out.
- The register file model of the mapped RAMs is assumed, because the Liberty
  model gives timing only (implementation guide, section RAM macros).
- The whole reduced netlist has not run at gate level. Each of the ten unit
  netlists has been started from X alone, and only the `sfr_output` netlist
  has run in the top-level test (implementation guide, section Open items).
- `make gate-reset` fails on `sfr_range` and `sfr_doppler`, whose valid
  outputs turn X 57 and 58 cycles after reset. The SECDED decode of an FFT
  delay word whose other bits were written as X turns its stored valid flag
  of 0 into X. In silicon those bits are written from known values, so this
  is taken to be X pessimism of the simulation, by reasoning only
  (implementation guide, Reset from X). Not mended.
- `make synth-reduced` was not run again after the detection split and the
  `dont_use` change of the pre-placement buffering; `make synth` was.
- Coverage counts Verilator's blocks and branch arms, merged over instances,
  without `make regress` or tests that stop on a listed failure.
  `c_start_without_slot` is loose, because it fires in every waiting cycle.
- `.ci/run` does not fit 75 minutes on 2 cores, a miss listed after its
  second attempt. The `.ci/run` of `2c9ba05` used 14,576 s of CPU time, more
  than the 9,000 s that two cores give in 75 minutes, and it was not run on
  two cores. The same run took 46 minutes on 8 cores, past the half hour
  that the requirements aim at. On a clean clone of `0f2385b` with an empty HOME
  under `taskset -c 0,1`, with the other six cores loaded, `make ci` had 34
  of its 86 tests and builds done at 74 minutes (8,376 s of CPU time in
  them), and it was stopped at 81 minutes with 38 done. The first attempt, at
  `b550e61`, was stopped at 80 minutes with 24 done. Running the long tests
  that add no coverage point on the build without coverage took about a
  quarter off the test step's CPU time, but the simulations are the RTL model
  itself (about 85% of a profiled run), so 75 minutes needs a decision on the
  CI test list or on coverage from fewer tests.
- The cover points of a commit refused in HALTED, after a drain and in the
  cycle of an enable are hit by `top_commit_refused_halted`,
  `top_commit_refused_after_drain` and `top_commit_refused_enable`. The last
  hits `c_enable_meets_refusal` only because its enable is written at a
  fixed core cycle that was found by runs. A change that moves the drain end
  or the APB timing by one cycle makes it miss, and the test then fails on
  the coverage build. A run without coverage data, as on the build that
  `make mutants` uses, cannot see the cycle and fails.
- The APB bridge's reset handling is proved by `make formal-bridge` only
  with a `clk` edge in every `pclk` cycle and a register answer in exactly
  three `clk` cycles (test plan, section APB bridge proof), which the
  specified clocks and the register file give. With `pclk` faster than `clk`
  (`free_clocks`) or a longer register access (`slow_register`), an access
  that follows an APB reset can be answered OKAY with the previous access's
  response without reaching the registers. Both tasks fail and stay in
  `formal/apb/apb.sby` outside every make target. The proof models no
  metastability. It takes about 900 s of CPU time, so it is not in `make ci`, and
  bounded checks of the harness were slower (`smtbmc` with yices reached 45
  steps in a minute, `abc bmc3` 68 in ten).
- The bridge proof's payload rule, its attribution of requests to accesses
  and its access bound have no concurrent assertion in
  `sfr_apb_bridge_checker`, so they do not run in Verilator. A copy of the
  bridge with `presetn` taken raw into the APB state register was neither
  proved nor refuted in 20 minutes of IC3, so the proof is not shown to
  catch that fault. A copy with reset payload registers fails it.
- `make elab` splits each reset synchronizer into its stages and fails on a
  flip-flop reset from any but the last stage, but it sees only the
  structure, not the release timing. The bridge's checker asserts the two
  assumptions of its reset handling (microarchitecture, APB bridge):
  `presetn` held across four rising edges of both `pclk` and `clk`, and a
  register access that ends in its third `clk` cycle. No CI test applies a
  shorter APB reset or another register latency, so these assertions have
  failed only in uncommitted probes. The specification's same four-cycle
  rule for `rst_n` has no assertion.
- `top_gather_abort_ecc` rests on a narrow timing. On the RTL of `1116297`
  (seed 71) a fixed read latency of 12 to 20 cycles made `a_report_written`
  fail and 10, 22 and 26 cycles did not. At the case's 16 cycles the failing
  reads were of gather slot 2 (`ECC_FIRST` word 0x20 of group 12, in a run
  continued past the first failure), and the head's third item had issued
  neither of its two bursts. The ports do not show which items hold slots, so
  the test prints the bursts issued per item but cannot tell when a change of
  the design's timing leaves it passing without the case.
- `top_apb_reset_first_cycle` bounds the first access after an APB reset by
  16 wait states, its own figure, because the specification says only that
  `PREADY` may stay low for a few cycles.
- The top-level testbench runs `pclk` at a period of 9,974 ps (100.26 MHz),
  just above the specified 100 MHz. Moving it changes the timing of every
  top-level test and the cycle that `top_commit_refused_enable` aims at, so
  it was left for a change that sweeps that test again.
- The cube writer's slot addressing for an `RX_NUM` that is not a power of
  two, which no shipped build has, is reasoned and linted at `RX_NUM=12`, and
  no test runs such a build.
- The mutant table holds 30 rows: M25, M27 and M30 left it when their lines
  in the Doppler writer went away, and M39 to M41 were drawn to replace them
  (seed 20261221). Four top-level mutants (M06 to M09) end only on their
  test's cycle watchdog.
- `make formal` proves at small sizes only (test plan, section Formal proofs)
  and does not prove the range round robin or the scheduler's ready wiring.
  The fabric proof's base case is 2 cycles deep, so a fault would show as an
  undecided proof (which fails) and not as a trace.
- The containment rules (design review V2, V7, V11 to V17) were specified
  and reviewed from the specification before their RTL, which added W1 to
  W12, and the later scheduler, backlog and write-back rules added X1 to X33.
  W4 (X8) is met in part: a request of a head at its cap does not hold
  the Doppler engine's request port, but a head whose write responses are
  each slow within `RESP_LIMIT` still holds the Doppler engine for every head
  while its write-back waits, and its gathers, cube writes and record writes
  still wait at their shared ports (X21). The write-back park that would take
  a slow head's write-back out of the engine is specified (microarchitecture,
  Write-back park) and not built. The open scheduler findings X1 to X4, X6,
  X7, X9, X10 and X12 to X14 are listed in the review table. A rule of fixed
  wall-clock turns with projected windows, which passed
  `top_turn_first_tile_4097` and `top_turn_join_debt` in a trial, is not in
  this release. Its own review found X25 to X33, and in the trial it left
  idle the reserved turns of heads without work, so `top_turn_halted`'s
  baseline dropped frames of its busiest head and `top_uc2_four_heads`
  missed its Doppler shares (heads 2 and 3 at -9.4%). V8 is open.
- `sfr_top.sv` is past the 600-line guideline (649 lines), because synthesis
  and the top's checkers need every unit directly under it. Its logic is in
  `sfr_top_glue.sv`.
- Verible departs from the house style (unaligned `localparam` groups, a
  function's arguments on one line, `sample ++` in one loop) and breaks the
  bound checkers' assertions, so those files are not formatted. Its `--verify`
  exits 0 on a file it cannot parse, so `make lint` fails on any message.
- The top-level memory model has no head windows, so only
  `sfr_top_window_checker` checks them there.
- Range OS brings detection to 240,778 cells (132,811 without it), and its rate
  test (105.1% of 110%) does not tell testbench gaps from loss.
- Range CA reads one row per cycle, so a frame's first row costs 2T + 2
  reads per word, and range OS is slower than one cell per cycle for D' of 2
  or 4.

Failing tests, with their traces in `dv/tests/known_failures.txt`, each
figure from the `.ci/run` of `35c880e` (each failed again in the `.ci/run`
of `2c9ba05`). The traces in that file quote the
figures of the runs that traced them, which differ from these by a few
cycles.

- `top_flood_no_bucket` and `top_flood_stream_bucket`: head 2's frames grow
  by up to +8.4% and +7.1% (its first and third frames), because its tile's
  fence comes later under the flood and its cells miss part of an angle turn
  (traced, second of the two attempts).
- `top_turn_first_tile_4097` (V11), `top_turn_short_tiles` (V12) and
  `top_turn_join_debt` (V13): every turn lasts its load in counted cycles, but
  the other heads' Doppler turns start thousands of cycles away from the
  baseline's, and their frames grow by up to +69.6%, +314.2% and +43.0%.
  This is the second of two attempts. The fixed-window rule of the trial
  (see above) is not in this release.
- `top_isolation4_slow_within_limit` and
  `top_isolation4_slow_gather_within_limit` (W4, X8): the other heads' records
  are bit-identical and the slow head finishes its frames without an error,
  but the other heads' frames grow by up to +130.7% and +21.3%, because the
  slow head's write-back holds the Doppler engine and its gathers hold angle
  gather slots.
- `make coverage` misses the cover point `c_two_contexts_waiting` (two tiles
  of one head in its fence queue, the front one waiting for its responses),
  listed as a coverage miss. With the per-head cap of 4 shared writes the
  state needs tiles of about 4 bursts or fewer, and no test has such a scene
  (reasoned, not run).
- `unit_sched`'s overrun check (other heads +5.9% while one head's tiles
  take three times their estimate) fails on the full-quantum turn rule and
  is listed in `dv/sched/run_sched.py`, because the overrunning head pays
  its debt in turns that no other head may use.
- `top_isolation4_flood` passes at +4.8%, close to its 5% limit.

Known weaknesses of the design:

- The active set is not checked again when it is not pending. A head in IDLE
  whose ring or window registers are then moved so that its active set would
  fail the check (a ring over a cube buffer, a cube buffer outside the
  window) is enabled on that set without a commit. A window change ends in a
  firewall error of that head alone, but a ring over its own cube buffer
  corrupts that head's cube and records (found by reading, not run).
- The Doppler engine's writer drops the beats of a tile that turns stale when
  no queued burst claims them, but a write request offered before the tile
  turned stale stays offered until the fabric takes it. If the tile turns
  stale in that window, that burst waits for beats that were dropped and
  holds the shared write channel (found by reading the writer, not shown by
  a simulation; a soft reset at ten points of a write-back with a slow memory
  did not reach it).
- A valid commit that a stopped head has not yet taken cannot be replaced
  without a frame, because a passing set stays pending until a frame start
  takes it. Only a head without an active set takes it earlier, at the
  enable that starts it.
- Latency is quantized by reserved turns, so a small delay can move a frame
  by a whole round (1,414 cycles, about 12%, on the isolation scene's angle
  engine).
- A shared Doppler tile is charged two unworked cycles (at most 0.4% of a
  tile), and a turn's last tile can run one tile feed (4,096 cycles) into the
  next turn, so `U` can too.
- A head with late responses holds up to its caps of the fabric's slots
  (16 reads, 4 shared writes, 6 cube writes) until its responses arrive, and
  the Doppler engine and the angle engine wait up to `RESP_LIMIT` plus a few
  cycles for it before it is stopped. A response that never arrives keeps the
  head draining until a core reset with the interconnect's reset.
- The shared-write cap of 4 keeps the Doppler engine at four samples per
  cycle only while write responses return within 128 cycles of their grant
  (W9).
- A flooding head still passes 64 KB beyond its rate, about 6,700 cycles at
  16 bytes per cycle (V8). With four heads in RUN a head is held to 6.25
  bytes per cycle and can drop frames.
- A job admitted late in a turn can hold the engine up to one job past it.
  Its overdraw is charged.
- A halted or idle head's turns run idle until `HEAD_ENABLE` is cleared
  (about a million Doppler cycles per round at weight 255), and a
  read-modify-write of it drops a soft-reset head from the rounds (V6).
- Range order per head rests on equal path latencies to the cube writer,
  which `sfr_top_range_checker` asserts. The purge rule is taken from the RTL,
  no test purges a head inside a channel-chirp, and the checker sees a cut
  only when the next channel-chirp starts.
- Up to 8 writes of other clients (128 beats) can go out ahead of a waiting
  cube writer, as the specification's peak-rate derivation allows.
- The Doppler rate checker measures only back-to-back tiles of one head. In
  use case 2, 101 tiles took 413,987 cycles against 413,696 (not traced).
- At 2 and 3 RX with 12 TX the Doppler hold reports are one cycle per tile
  farther apart than the transform time (not traced).
- The backlog-gated counters take only whole rounds of admitted backlog, so
  a scene with short stretches of backlog (one fence per tile, as in
  `top_angle_shares_short`, or the use case 2 angle engine) counts few rounds,
  and the latest round waits in the counters until the next one reports.
- A head's first cells wait for their tile's fence while its angle turns run
  idle, which costs `top_angle_shares`' head 2 most of its shortfall.
- A single-bit ECC injection fires in every armed copy that a frame reaches,
  so tests check only that the count advances, and an unreached copy stays
  armed until software disarms it.
- Neither write-data queue keeps its strobes in RAM, and no test flips a
  strobe bit.
- The head's purge reaches point output about eight cycles after an
  uncorrectable error in the record staging, so when the error is on a
  frame-end marker or on one of the two entries before it, the aborted
  frame's summary can still be written (reasoned from the RTL, not tested).
- RAMs are not cleared at reset, so an unloaded table reports errors when
  read, and the ECC report paths were timed only inside each unit.
- Interference detection takes its threshold from the previous
  channel-chirp, bursts included, so a burst right after a wide one can be
  missed. Two bursts in one channel-chirp are zeroed as one span.
- Each channel's first channel-chirp after a head start is not mitigated.
- Detection's queue free count lags by up to two cycles, and two virtual
  channels in one angle grid lane cost one extra cycle (reasoned, not
  measured).
- The detection testbench dispatches tiles of one head at least three cycles
  apart, because its room flag shows a dispatch two cycles late.
