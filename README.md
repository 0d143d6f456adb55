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

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, stream format, number formats, memory layout, records, registers, errors |
| `doc/microarchitecture.rst` | Units and the rules of their internal interfaces |
| `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |
| `doc/test_plan.rst` | Tests, what they drive and check |
| `sw/sfr_regs.h` | C register header |

## Building and testing

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible's
formatter, Python 3 with NumPy and SciPy (`model/requirements.txt`), rumur
for the protocol model, and SymbiYosys with the yices and bitwuzla solvers for
the proofs.

| Command | What it does |
| --- | --- |
| `make ci` | The CI checks in turn: lint, test, elab, coverage, formal and mutants, each with its wall-clock time, and a failing one does not stop the rest. `.ci/run` installs the apt and Python packages (ccache, `model/requirements.txt`) and runs this with the job count from `nproc` |
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced build, then Verible's format check of every file under `rtl/`, which lists the files that are not formatted |
| `make format` | Formats every file under `rtl/` in place with Verible and the flags of `syn/verible_format.flags`, and stops at a file that Verible refuses or would change in more than whitespace |
| `python3 dv/mutants/run.py --follow` | After `make format`, moves every row of `dv/mutants/mutants.tsv` to its reformatted line, or lists the rows that cannot follow and leaves the table as it is |
| `make test` | Unit and top-level testbenches on the coverage build, `JOBS` at a time (`nproc` unless given) and the longest first, ending with `N passed, N failed`. `SFR_BUILD_JOBS` sets the compile jobs of a Verilator build. They default to the core count divided by `JOBS` for a unit testbench and to every core for the full top-level testbench, which every top-level test waits for, while the reduced and 4,096-sample tile builds take a quarter of the cores each. Verilator's output is compiled one file per piece (`--output-groups 0`), through ccache in `build/ccache` when it is installed |
| `make regress` | The stress variants kept out of CI (see below) |
| `make coverage` | Line and branch coverage of every RTL file and the test plan's cover points, from the data of the last `make test` on the same sources (it runs the tests first otherwise). Fails below 90% of the RTL's lines or branches, on a missed cover point, on an RTL file with code but no data, and on a test that left no data unless it is a listed failure. A miss of the figures listed as `make_coverage` in `dv/tests/known_failures.txt` is reported without failing. Exclusions and their reasons are in `dv/coverage/exclusions.txt` |
| `make elab` | Yosys elaboration of the whole design, failing on latches, loops, undriven or multiply driven nets |
| `make pipeline` | Yosys check of the whole design for multiplies without two pipeline stages, RAM-to-RAM paths through arithmetic within one cycle and flip-flop arrays over 4,096 bits (not in CI) |
| `make mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the repository and runs its test on the coverage build, `JOBS / 2` mutants at a time, and prints each mutant's wall-clock and CPU time and the totals. Run after `make test`, as in `make ci`, ccache then supplies every compiled object that the mutant leaves unchanged, so a top-level mutant recompiles only the one or two generated files that hold its line (M07 is the exception, see the known issues). A test run by `make mutants` ends at its first failure, because `SFR_STOP_AT_FIRST_ERROR` makes a top-level simulation stop at the first error that its testbench counts and the scheduler test stop at its first failing run. A row of `dv/mutants/equivalent.txt` that its test does not kill is proved equivalent with Yosys's equivalence passes instead. A mutant that does not build counts as not run. A top-level mutant is built by its test, and a unit mutant is linted as its own module (as the whole design for a package) before its unit testbench builds it |
| `make model` | Murphi model of frame-slot ownership (not in CI) |
| `make formal` | SymbiYosys proofs of the round robin's progress bound, the fabric's firewall and the write arbiter's share, each printing whether it is unbounded or its depth, and failing on a counterexample or an undecided proof |
| `make synth` | Yosys and OpenSTA on ASAP7 at 2,350 ps, every unit and the linked top of the full build (not in CI) |
| `make synth-reduced` | The same for the reduced build (not in CI) |
| `make pnr UNIT=<unit>` | The OpenROAD flow on ASAP7 for one unit of the reduced build, from `syn/pnr/config.mk` and `syn/constraints.sdc`, then `syn/pnr/report.py`, which prints cells, utilization, setup and hold slack at the WC and BC corners, unrouted nets and router DRC violations, and fails on a missing figure, an unparsed line or a violation (not in CI). It first runs `syn/pnr/check_ram.py`, which simulates RAM arrays mapped to register file macros against the RTL array |
| `make gate` | The reduced build's `top_reduced_build` on the top-level testbench with the netlists of the units in `GATE_UNITS` (`sfr_output` unless given) in place of their RTL, on the platform's combinational ASAP7 cell models, `dv/gate/sfr_gate_flops.v` for its flip-flops and `dv/gate/sfr_gate_ram.v` for the RAM macros. The flip-flop models are first simulated against the platform's own in Icarus Verilog. A unit without a netlist in `build/synth/reduced` is synthesized first (not in CI) |
| `make gate-unit` | The point output testbench (`dv/output`) with the `sfr_output` netlist of the reduced build in place of its RTL, at two heads, every test of its list on the same models as `make gate` (not in CI) |
| `make gate-reset` | Each netlist of `GATE_RESET_UNITS` alone in Icarus Verilog from X, where every valid, ready, `pready`, `pslverr` and interrupt output must be 0 or 1 in each of the 64 cycles after reset. A copy with one of them held at X must fail first (not in CI) |

The reduced build for place and route has two heads and a 256-point range
FFT (`NUM_HEADS=2`, `RANGE_FFT_SIZE=256`).

`make regress` runs the tests of the `REGRESS` table in `dv/run_tests.py`,
which stay out of CI to keep its time down. Each is another form of a test
that CI runs. Their last results, from `make regress` on commit `e91eb79`
(the RTL of this release), are:

| Test | Form of | Last result |
| --- | --- | --- |
| `top_isolation_markers`, `_stall`, `_slverr`, `_decerr`, `_flood` | `top_isolation4_*` with two heads | pass (five) |
| `top_doppler_rate_1rx`, `_2rx`, `_3rx` | `top_doppler_rate_3rx_pairs` and `_16rx` | pass (three) |
| `top_ecc_double_chirp`, `_stage` | `top_ecc_double_ingest` (head RAM) | pass (two) |
| `top_ecc_double_shared_more` | `top_ecc_double_shared` (shared state) | pass |
| `top_range_1024` | `top_range_sqnr_1024` | pass |
| `top_tile_size_4k` | the full build's tests, on its own 4,096-sample tile build | pass |

## Features

Only what runs in `make test` or `make model` is listed here.

- Four heads of 128-bit AXI4-Stream input with per-head stream checks (marker
  order, chirp length and count, link error, stall timeout, buffer overflow),
  whole-frame drops counted per cause, and DC removal. TREADY is never low out
  of reset.
- Interference detection per head and receive channel against the previous
  chirp's mean magnitude times a programmable factor, with a guard, a carry
  across the chirp boundary, raised-cosine tapers from a constant ROM, and a
  count of wide spans in `STATUS`, `INTF_WIDE` and the frame summary.
- Two range pipelines on one radix-2² multipath delay-feedback FFT core of
  four lanes, 64 to 1,024 points at run time, back-to-back jobs of any sizes,
  window tables with two banks, per-stage scaling and sticky saturation flags.
- Cube writer with four chirp buffer slots per head (three chirps of up to
  half the largest size or two larger ones), admission by slots reserved at
  dispatch so that a frame's first chirp does not wait for the previous
  frame's output, digit-reversed to natural order, segment writes per tile
  with `R_t` from `TILE_SIZE` capped at `N`, write-response counting per frame
  slot, and queued bursts of a stale slot retired without being issued.
- Doppler engine: tile reads, column FFTs of 32 to 512 points, band powers,
  empty-band search for the DDMA shift, NCI rows and in-place VC write-back
  with a per-tile fence, at four samples per cycle for every legal number of
  receive channels, transmitters and bands.
- Detection: per-head NCI line buffers in four row banks, CA- or OS-CFAR
  chosen per dimension with the rank from the head's settings, along range
  (window sliding inward at the edges, OS over up to 16 training cells) and
  Doppler (circular, OS over up to 32), AND of both or one alone, per-head
  cell queues with the point limit.
- Angle engine: fenced gathers, calibration and geometry tables, azimuth and
  elevation FFTs, peaks refined by parabolic interpolation with a pipelined
  divider.
- Point output: 16-byte records two per beat, per-head rings with one entry
  kept for each frame's summary, write pointer moved after write responses.
- Scheduler: two frame slots per head with epochs and snapshots, range
  dispatch to any ready pipeline under the input lock, deficit-weighted round robins for the
  Doppler and angle engines with reserved turns that a head keeps from its
  enable until software clears its `HEAD_ENABLE` bit (through drains, halts
  and soft resets), run down in every cycle from the turn's first
  engine-ready cycle, with a dispatch budget per turn that never exceeds the
  time left and is charged each job's estimate (at least two cycles, and
  two more for a Doppler tile while another head is a member),
  a first dispatch after the turn's first ready cycle only for a job that
  fits in the time left, and the engine time
  the jobs actually hold charged to the head (per-slot estimates at dispatch,
  hold reports from the engines, debts that shorten the head's own later
  turns), per-head job buckets
  debited at admission, deadline monitors, engine-time counters, abort and
  drain that wait for every unit's busy bits.
- Memory fabric: read and write arbiters, AXI ID of client and head, 32 reads
  and 32 writes outstanding, beat-counting write arbitration with 80% for the
  cube writer while it has a request or granted data waiting, a write
  credit regulator per head (the stream bucket's rate capped at 25 bytes per
  cycle shared among the heads in RUN, 6.25 with four, 64 KB deep) that
  holds a head's bursts above it in the head's own chirp buffer before the
  cube writer's shared queue, per-head
  address firewall with local error completions that never hold another
  head's requests, per-head stream buckets on the cube writer's segments,
  error attribution by ID (SLVERR and DECERR alike).
- SECDED on every RAM behind the wrapper: extended Hamming code words of at
  most 64 data bits, corrected in the wrapper's second read stage without a
  change of latency. Every RAM has a tap for `ECC_INJECT` and reports to
  `ECC_STATUS`, `ECC_FIRST` and `ECC_COUNT` through one port per RAM group,
  with copies that fail in the same cycle all counted and the lowest one
  captured. An uncorrectable error in a head's RAM halts that head (the head
  taken from the address where the group is shared by address), one in shared
  state raises the safety interrupt. Reads whose data a unit discards are
  not reported. `ECC_INJECT` flips one or two bits on the next write or on
  the next read of the chosen group, so a table that is written once can be
  injected without a rewrite. The write-data queues of the cube writer and
  point output keep no burst framing in RAM: the last beat comes from a count
  against the burst's length, so an uncorrectable error never breaks the AXI
  write framing. The strobes of both queues come from flip-flops: point
  output keeps two half enables per burst, and the cube writer the sample
  lanes of each burst's first and last beats, beside the length.
- Control: APB4 bridge across clock domains with a toggle handshake that
  survives a reset of either domain alone, supervisor and head register pages,
  pending sets committed at frame start with per-table bank swaps and a
  configuration check, head error domains, interrupts, and a C header
  (`sw/sfr_regs.h`).
- Reference model in NumPy and SciPy, bit-accurate with a floating-point twin,
  and a top-level testbench with transceiver models, an AXI memory that checks
  the two-phase cube invariant and every gather against its tile's fence, an
  APB host and a ring host. Unit testbenches for the FFT, the angle engine,
  the fabric, the scheduler, ingest, detection, point output and the RAM
  wrapper with its report taps and merges.

## Measured results

The figures of this table come from the make target named, in the `.ci/run`
of commit `74a4a82` (the RTL of this release) on a clean clone, unless the
row names another run. The ownership model did not change and was not run
again.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Range FFT SQNR, near-full-scale tone at 1,024 points, through the cube | 66 dB | 67.0 dB | `make test` (top_range_sqnr_1024) |
| Angle error against the floating-point model at 20 dB SNR | 0.1 bin | 0.015 bin over 8 estimates | `make test` (top_angle_accuracy) |
| Angle engine, sustained, N_az = 64, 8 rows, 192 VCs | 200 cycles per cell | 128 cycles per cell | `make test` (unit_angle) |
| Noise floor with a foreign chirp in every chirp and mitigation on, against the clean scene (median range-spectrum power over target-free bins) | within 3 dB | +2.13 dB (+36.00 dB with mitigation off) | `make test` (top_interference) |
| Doppler engine, full-height tiles back to back at 1, 2, 3 and 16 RX, one head at Doppler weight 1, engine time at the engine's ports (ready rises between the starts of tiles whose reads were back) | transform time, 4 samples per cycle | 24,576 cycles over 6 tiles at 1, 2 and 16 RX against 24,576, and 18,432 against 18,432 at 3 RX, alone and with split pairs | `make test` (top_doppler_rate_16rx, _3rx_pairs), `make regress` at `e91eb79` (_1rx, _2rx, _3rx) |
| Doppler engine, full 16,384-sample tiles, random memory latency, at the engine's ports | 4,096 cycles per tile | 49,152 cycles over 12 tiles | `make test` (top_uc1_long_range) |
| Doppler engine, 512-point Doppler FFT, random memory latency, at the engine's ports | 4,096 cycles per tile | 24,576 cycles over 6 tiles | `make test` (top_doppler_512) |
| Detection, range OS over 16 training cells (N = 128, D' = 64, range alone), 65,536 cells | one cell under test per cycle | 68,890 cycles including the testbench's dispatch gaps (105.1%; the test allows 110%) | `make test` (unit_detect, run `rate`) |
| Cube writer's share of write beats while backlogged (fabric alone) | 80% | 81.6% | `make test` (unit_fabric) |
| Cube writer's share of the write beats granted while it waits at the write arbiter (fabric alone, 4 seeds) | 80% | 85.3% to 85.4% | `make test` (unit_fabric) |
| Other clients' share of the write beats while one head floods the cube writer past its write credit (fabric alone, 4 seeds) | at least 40% (derived in the test plan) | 79.2% to 79.3% | `make test` (unit_fabric) |
| Bytes a head flooding without a stream bucket takes through its write credit regulator in 30,000 cycles, four heads in RUN (fabric alone, 4 seeds) | at most 6.25 bytes per cycle plus 64 KB and one burst (253,548) | 253,440 on every seed | `make test` (unit_fabric) |
| Four heads at peak input (16 RX, 40 Msps), no stream bucket: frames dropped, cube writer's share while waiting, highest ingest buffer fill, longest wait of another client's write | no drop, 80%, below 1,024 beats, 983 cycles (derived in the specification) | no drop; 88.6% over 223,586 waiting cycles; 77, 58, 42 and 84 beats; 117 cycles (Doppler engine) and 90 (point output) | `make test` (top_peak_rate) |
| Doppler and angle shares, all backlogged, weights 4:2:1:1 and 1:2:3:2 (scheduler alone) | ±5% of weight | Doppler 0.508, 0.238, 0.127, 0.127; angle 0.121, 0.249, 0.376, 0.253 | `make test` (unit_sched, run again alone after the charge change) |
| Other heads' mean frame Doppler latency while one head's tiles take three times their estimate (scheduler alone) | at most +5% | +1.0% | `make test` (unit_sched) |
| Engine-time counters against the cycles the scheduler testbench's engines worked | equal | equal in every cycle | `make test` (unit_sched) |
| Other heads' mean latency with 160 firewall violations of one head (fabric alone) | at most +5% | +0.1% (seed 1), +0.1% to +2.2% over 4 seeds | `make test` (unit_fabric) |
| Stream and job buckets, bytes taken over 40,000 cycles against the rate | within depth plus one burst or job | within 0.24% (stream) and 0.18% (job) on seed 1 | `make test` (unit_fabric) |
| Use case 2, last chirp to summary, worst of 10 frames of 4 heads (CI scene on head 0) | 600,000 cycles | 149,494 cycles | `make test` (top_uc2_four_heads) |
| Use case 2, shares of turn time over the whole rounds of the 10 frames, weights 4:2:1:1 | ±5% of weight | Doppler 0.4954, 0.2495, 0.1275, 0.1275 over 71 rounds; angle 0.4999, 0.2500, 0.1250, 0.1250 over 1,442 rounds | `make test` (top_uc2_four_heads) |
| Use case 2, Doppler shares of engine time over the whole rounds with every head backlogged | ±5% of weight | 0.4884, 0.2558, 0.1279, 0.1279 over 11 rounds | `make test` (top_uc2_four_heads) |
| Use case 2, angle shares of engine time over whole rounds with every head backlogged | ±5% of weight | not measured, the CI scene has no such round (see `top_angle_shares`) | `make test` (top_uc2_four_heads) |
| Angle shares over whole rounds with every cell queue occupied, angle weights 4:2:1:1, cells of 128 to 256 cycles, one frame per head (not the CI scene) | ±5% of weight | 0.5018, 0.2497, 0.1243, 0.1243 | `make test` (top_angle_shares) |
| Use case 3, other heads' latency growth per frame under one head's fault, four heads, against the same scene with that head running normal frames | at most +5%, records bit-identical | markers, stall, DECERR, DECERR on the ring, firewall and starved bucket +0.0%, flood +1.5%, overrun +0.2%, SLVERR +0.0% | `make test` (top_isolation4_*) |
| Other heads' latency growth per frame with one head's job bucket refilling about once a round, a head halted, a flood without and with a stream bucket (memory ready in half the cycles), and `HEAD_ENABLE` written 0 while a head is halted | at most +5%, records bit-identical | late admission +0.0%, halted +0.5%, flood without a bucket +10.9%, flood with a bucket +10.5%, `HEAD_ENABLE` 0 while halted +0.0% (the floods missed, see the known failures) | `make test` (top_turn_late_admission, top_turn_halted, top_flood_no_bucket, top_flood_stream_bucket, top_turn_disable_halted) |
| Other heads' latency growth per frame while one head is soft-reset in mid-frame and started again three times, four heads | at most +5%, records bit-identical | +0.0% | `make test` (top_turn_idle) |
| Other heads' latency growth per frame after a two-bit ECC error halts one head, four heads, against the same scene with `ECC_INJECT` written without a flip bit | at most +5% | ingest buffer +0.0%, chirp buffers +0.0%, record staging +0.0% | `make test` (top_ecc_double_ingest), `make regress` at `e91eb79` (top_ecc_double_chirp, top_ecc_double_stage) |
| A request that a fabric port lets pass lies inside its head's window (2 heads) | proved | proved by k-induction, unbounded | `make formal` |
| No AXI burst of the fabric leaves its head's window (4 heads) | proved | proved by k-induction (depth 2), unbounded | `make formal` |
| While the cube writer waits with a request or granted data, every grant of another client is covered by its granted beats at four credits per beat plus four per burst, and the cube writer is never granted through the other clients' round robin | proved | proved by k-induction, unbounded | `make formal` |
| Round robin, 2 and 3 heads, quanta of 4 to 12 cycles: a member's next turn starts within the other members' quanta `W_h` counted cycles, and within `W_h` plus `U` per other head in wall-clock cycles when the engine is never without ready for more than `U = 3` cycles | proved | proved by k-induction (depth 4), unbounded | `make formal` |
| Round robin, the same sizes with estimates of 0 to 7 cycles: a dispatch takes `max(e, 2)` from the turn's budget, or `e + 2` in a shared round of the Doppler variant, and the budget never exceeds the timer | proved | proved by k-induction (depth 4), unbounded, with two and with three heads, for both variants | `make formal` |
| Round robin, the same sizes: a member in RUN with a job ready dispatches in the first counted cycle of a turn loaded with two cycles or more, within `W_h + 1` counted cycles of its previous turn | proved | proved by k-induction (depth 4), unbounded | `make formal` |
| Frame-slot ownership model | no violation, no deadlock | 263,737 states, no error (not run again) | `make model` |
| Mutants killed by their tests | 30, at most 2 waived | 29 killed, M35 proved equivalent by Yosys's equivalence passes (its unit testbench refuses to build the mutant's width mismatch), none waived, in one run. Seven top-level mutants (M06 to M09, M25, M27, M30) are killed by their test's cycle watchdog | `make mutants` (in `.ci/run` at `74a4a82`) |
| `make mutants` after `make test`, 8 cores | | 9 min 43 s, 2,804 s of CPU time (M07 703 s, M27 265 s) | `make mutants` (in `.ci/run` at `cb6cefc`) |
| Line and branch coverage of the RTL from every unit and top-level test | 90% | 97.8% of 1,601 line points and 97.4% of 2,072 branch points, every one of the test plan's 17 cover points hit (the tests that stop on a listed failure leave no data) | `make coverage` (in `.ci/run` at `74a4a82`) |
| `.ci/run` wall-clock time on a clean clone with an empty HOME, 8 cores | about 45 minutes | 34 min 47 s (lint 0:50, test 21:13, elab 0:40, coverage 0:09, formal 2:11, mutants 9:43), 12,942 s of CPU time; 42 min 3 s and 13,666 s at `74a4a82` | `.ci/run` at `cb6cefc` |

Synthesis and timing (Yosys with `read_slang`, OpenROAD's pre-placement
buffering and OpenSTA, ASAP7 RVT slow corner, 2,350 ps, no wires, RAMs as
macros with the fakeram7 timing of the platform) of the full build. Each unit
is synthesized at the parameters the top passes it. The top is timed by
linking its own netlist with all ten buffered unit netlists, so paths across
unit boundaries are timed in full. A unit timed alone has 705 ps port budgets
on its inputs and outputs. Cells are counted after synthesis, before
buffering.

`make synth` ran in one run at commit `d0d8565` in 92 min 18 s, with three
units at a time on the shared machine, and every unit and the linked top met
2,350 ps. Since that commit the scheduler (the Doppler charge of a shared
round), the control unit (its SECDED status moved into `sfr_ctrl_ecc`), the
cube writer (strobes kept out of RAM), point output (half enables kept out of
RAM) and the top (its glue moved into `sfr_top_glue`) changed. These five
were synthesized again on the RTL of this release (commit `e91eb79`) with
`python3 syn/run_synth.py --config full --units sfr_sched sfr_ctrl
sfr_cube_writer sfr_output sfr_top`, in the folder of that run, and the top
was timed again linked with them and with the netlists of the other units,
whose sources are unchanged since `d0d8565`. Every figure below is therefore
of the RTL of this release, though not from one run.

| Unit | Cells | Worst setup slack | Worst path | Measured by |
| --- | --- | --- | --- | --- |
| `sfr_range` | 343,434 | +574 ps | twiddle ROM to a twiddle product | `make synth` at `d0d8565` |
| `sfr_doppler` | 301,178 | +287 ps | write-back context to the `doppler_fabric_req` output | `make synth` at `d0d8565` |
| `sfr_angle` | 264,982 | +631 ps | twiddle ROM to an azimuth twiddle product | `make synth` at `d0d8565` |
| `sfr_detect` | 242,105 | +111 ps | the OS rank stage's first-cell flag to a ranked-list register | `make synth` at `d0d8565` |
| `sfr_ingest` | 106,752 | +159 ps | `sched_range_dispatch` input to an early-beat register | `make synth` at `d0d8565` |
| `sfr_cube_writer` | 80,230 | +94 ps | `fabric_cube_stream_open` input to the `cube_fabric_stream_take` output | `run_synth.py --units` at `e91eb79` |
| `sfr_ctrl` | 59,990 | +453 ps | `unit_ctrl_evt` input to a drop counter | `run_synth.py --units` at `e91eb79` |
| `sfr_sched` | 52,157 | +226 ps | `detect_sched_cell` input to a job bucket level | `run_synth.py --units` at `e91eb79` |
| `sfr_fabric` | 30,529 | +255 ps | `ctrl_sup` input to a stream bucket level | `make synth` at `d0d8565` |
| `sfr_output` | 19,634 | +199 ps | `fabric_output_bresp_valid` input to a ring write pointer | `run_synth.py --units` at `e91eb79` |
| `sfr_top` | 1,501,095 | +111 ps | the detection path above, through the linked unit netlists | `run_synth.py --units` at `e91eb79` |

Every unit timed alone and the linked top meet 2,350 ps. The cube writer's
input-to-output path that missed by 216 ps at `33be870` now has +94 ps, and
the scheduler's job bucket rate path is registered. In `sfr_range` the largest
twiddle table left as flip-flops is 64 x 33 bits (2,112 bits), and no
flip-flop array over 4,096 bits remains.

`make pipeline` at commit `33be870` (not run again on this release) found no multiply without two
pipeline stages (351 multiplies), no path from a RAM's read data through
arithmetic into a RAM input within one cycle (189 RAMs) and no flip-flop
array over 4,096 bits (710 arrays outside the RAM wrapper). The
microarchitecture document gives the rules and what the check found before
the fixes.

The reduced build (`NUM_HEADS=2`, `RANGE_FFT_SIZE=256`) was last measured by
`make synth-reduced` on the RTL of commit `8233eff` (synthesized at commit
`c8a3731` and buffered and timed by the scripts of `564db36`). Its linked top
met the clock with +221 ps, and detection alone missed on its input budget.
It was not run again on the RTL of this release.

| Unit (reduced build, `8233eff`) | Cells | Worst setup slack | Make target |
| --- | --- | --- | --- |
| `sfr_range` | 239,480 | +500 ps | `make synth-reduced` |
| `sfr_doppler` | 281,944 | +259 ps | `make synth-reduced` |
| `sfr_angle` | 251,312 | +536 ps | `make synth-reduced` |
| `sfr_detect` | 76,445 | −93 ps | `make synth-reduced` |
| `sfr_ingest` | 52,400 | +217 ps | `make synth-reduced` |
| `sfr_cube_writer` | 40,134 | +542 ps | `make synth-reduced` |
| `sfr_ctrl` | 26,965 | +375 ps | `make synth-reduced` |
| `sfr_sched` | 15,402 | +395 ps | `make synth-reduced` |
| `sfr_fabric` | 18,441 | +437 ps | `make synth-reduced` |
| `sfr_output` | 11,063 | +557 ps | `make synth-reduced` |
| `sfr_top` | 1,013,644 | +221 ps | `make synth-reduced` |

Place and route runs the stock OpenROAD flow on one unit of the reduced
build at a time, on 2 cores. RAM wrapper arrays over 4,096 bits are mapped in
the flow's synthesis to the platform's `fakeregfile_128x64` macros (one read
and one write port, 128 words of 64 bits), tiled by depth and width, with a
bank select on the read data. The platform's single-port `fakeram7` macros
cannot serve the wrapper's simultaneous read and write. The Liberty model of
the register file gives timing only, so the simulation model in
`syn/pnr/sim` defines its behaviour: old data on a read of the word being
written, read data held while the read enable is low, and a write mask that
enables each bit when high. `syn/pnr/check_ram.py` simulates five mapped
shapes (64 x 170, 1,024 x 39, 512 x 121, 31 x 221 and an unmapped 64 x 64)
for 20,000 random cycles each against `sfr_ram_array` and passes with every
cycle equal. A wrong bank select and a write-through model, each planted in a
copy, failed it.

`sfr_output` ran from the start on the RTL and scripts of commit `d0d8565`
(`make pnr UNIT=sfr_output JOBS=3`, 106 minutes on the shared machine). It is
routed to the end with no unrouted net and no router DRC violation, and it
meets setup at both corners and hold at WC, but it fails hold at BC by
34.5 ps, so no unit passes `make pnr` yet. The other units ran on the RTL of
commit `c9dc3b1` and were not routed to the end.

| Unit | Stage reached | Cells | Utilization | WC setup / hold | BC setup / hold | Unrouted nets, DRC | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `sfr_output` (8 macros) | finish | 20,041 | 52.6% | +108.0 / +59.4 ps | +665.0 / -34.5 ps | 0, 0 | `make pnr UNIT=sfr_output` |

The slack of the table is from `syn/pnr/report.py` with the parasitics
extracted after the final stage. After global route the same script, with
placement parasitics, gave +184.1 / +20.2 ps at WC and +658.2 / +20.1 ps at
BC, and the flow's own figure was +130.0 ps setup and +20.0 ps hold at WC.
Synthesis to the end of global route took 42 minutes, of which pin access
took 19. Detailed routing took 63 minutes at a peak of 6.9 GB with 3
threads. Its passes left 4,053, 377, 185 and 8 violations, and the last ones
were cleared in the passes that followed.

The BC hold failures are all on output ports, which are timed against the
virtual clock `clk_port`. Its 250 ps source latency stands for the clock tree
on the other side of the port and is the same at both corners, while the
tree of the unit itself has a latency of about 137 ps at BC. The worst path
runs from the flop of `output_sched_summary[2]` through a hold buffer to the
port, and arrives at 215.5 ps against the required 250 ps. After global
route the BC hold slack was +20.1 ps with placement parasitics, so the
failure appeared only with the parasitics extracted after detailed routing.
A second run was not started, because one run takes about 106 minutes. The
constraints were left as they are.

The other units were not routed in the time. `sfr_sched` was started again
on the RTL of commit `d0d8565` after `sfr_output` had finished, with 35,565
cells and 51.8% utilization after floorplanning, and was stopped in global placement
at the end of the time. On the RTL of `c9dc3b1` `sfr_fabric` went through
synthesis (32,310 cells) only.
`sfr_ctrl`, `sfr_cube_writer`, `sfr_ingest` and `sfr_detect` did not start.
An earlier run of `sfr_sched` at commit `106ae73` went through global route
with WC setup +85.8 ps and hold +20.1 ps and BC +791.1 ps and +22.2 ps, and
its detailed routing was stopped by the out-of-memory killer at 10 GB.

Gate-level checks ran on netlists of the reduced build that `python3
syn/run_synth.py --build build/synth --config reduced --units <unit>` wrote,
for `sfr_output` from the RTL of commit `d0d8565` and for the other units from
that of commit `c9dc3b1`. They are the synthesis output before buffering,
with `dv/gate/sfr_gate_ram.v` for the RAM macros. Icarus Verilog simulates
them on the platform's ASAP7 cell models. Verilator uses the platform's
combinational cell models and `dv/gate/sfr_gate_flops.v` for the flip-flops
(see below). In the reset check each netlist
ran alone in Icarus Verilog with every flop and RAM word at X, inputs at 0 and
the resets held for 16 cycles. Every listed output was 0 or 1 in each of the
64 cycles after the release, and before each netlist a copy with its first
listed output XORed with a register that is never reset failed on that output.

Verilator does not order the platform's flip-flop primitives after the
nonblocking assignments of the same clock edge. A netlist flop's new value is
already visible to an `always` block that samples it on that edge, so the RAM
macro model took the next cycle's address, data and enables, and an RTL unit
next to a netlist saw the netlist's outputs one cycle early. In a small
Verilator run a platform flop that feeds a behavioural register on the same
clock shows it, because the register took the flop's new value in each of 997
cycles. On the platform's
models the point output testbench with the `sfr_output` netlist failed each
of the four tests that finished (`basic`, `backpressure`, `ring_full` and
`abort`) within 46 cycles, with a ring entry written in place of the first
record or a partial burst. The models in `sfr_gate_flops.v` keep the
platform's cell names and pins and use nonblocking assignments. Before each
Verilator build `run_gate.py` simulates each of the nine models against the
platform's cell in Icarus for 4,000 random cycles, with the asynchronous set
and reset moving between clock edges, and all 143,992 compared samples are
equal. A copy with a negative-edge flop on the rising edge and a copy with
the reset value inverted each failed the comparison. The set-reset model
does not cover both asynchronous inputs low at once, so a netlist whose
set-reset flops have neither input tied high is refused.

With these models `make gate-unit` passes all 12 tests of the point output
testbench on the `sfr_output` netlist of commit `d0d8565`, at two heads. The
unit's bound checker `sfr_output_checker` reads internal signals and is left
out of that build.

`make gate` then passes `top_reduced_build` with the `sfr_output` netlist of
commit `d0d8565` in place of its RTL. The run took 390,062 cycles with no APB,
memory or testbench error, and each head's ring held 6 entries (4 records and
2 summaries) equal to the model's. The testbench build took 34 minutes with
2 compile jobs on the shared machine. The failing run on the platform's
flip-flop models was not repeated at the top level.

A build of the top-level testbench with the `sfr_output`, `sfr_sched` and
`sfr_fabric` netlists of commit `d0d8565` (`make gate GATE_UNITS="sfr_output
sfr_sched sfr_fabric"`) was still compiling after 70 minutes and was stopped
at the end of the time, so the scheduler and fabric netlists have not run in
the top-level test.

| Unit | Cells | Outputs known after reset from X (`make gate-reset`) | In the top-level test (`make gate`) |
| --- | --- | --- | --- |
| `sfr_output` | 15,713 | `angle_output_ready`, `output_sched_summary_valid`, `output_fabric_req_valid`, `output_fabric_wdat_valid` | PASS: 390,062 cycles, both heads' rings match the model exactly |
| `sfr_ctrl` | 31,554 | `pready`, `pslverr`, `irq_head`, `irq_safety`, `ctrl_tbl_wr_valid` | elaborated with the `sfr_output` and `sfr_sched` netlists (`run_gate.py top --lint`), not built |
| `sfr_sched` | 30,060 | `sched_range_valid`, `sched_doppler_valid`, `sched_detect_pop_valid` | elaborated as above, not built |
| `sfr_fabric` | 28,179 | `m_axi_awvalid`, `m_axi_wvalid`, `m_axi_bready`, `m_axi_arvalid`, `m_axi_rready` and the client handshakes (9 outputs) | not run |
| `sfr_cube_writer` | 48,269 | `cube_sched_written_valid`, `cube_fabric_req_valid`, `cube_fabric_wdat_valid` | not run |
| `sfr_ingest` | 70,591 | `s_axis_tready`, `ingest_sched_cc_ready`, `ingest_sched_pipe_ready`, `ingest_range_valid` | not run |
| `sfr_detect` | 217,492 | `doppler_detect_ready`, `detect_sched_cell_valid`, `detect_angle_valid` | not run |
| `sfr_range`, `sfr_doppler`, `sfr_angle`, `sfr_top` | not synthesized for these checks | not run | not run |

With a netlist in place of a unit, the bound checkers that read its internals
cannot bind and are left out: `sfr_output_checker` for `sfr_output`, and
`sfr_sched_checker`, `sfr_sched_trace_checker` and `sfr_doppler_rate_checker`
for `sfr_sched`. `sfr_sched_dwrr_checker` and `sfr_sched_turn_trace_checker`
have no instance inside the scheduler's netlist, and `sfr_ram_checker` and
`sfr_ram_ecc_tap_checker` none on the RAMs inside a netlist.

## Known issues

Release 1.0 is not cut. The place and route of the reduced build and the
gate-level checks of the whole reduced netlist are not done, and the items
below are open.

Features and runs not finished:

- No unit passes `make pnr` (see above). `sfr_output` is routed with no
  DRC violation and meets setup, but fails hold at BC by 34.5 ps on its
  output ports against the virtual port clock, and no other unit was routed
  to the end. The mapped RAM arrays use the platform's `fakeregfile_128x64` rather than a
  `fakeram7` macro, and the
  behaviour of the simulation model (old data on a read during a write, held
  read data, active-high write mask) is assumed, because the Liberty model
  does not define it. A 1,024 x 39 array takes eight macros with 25 of 64
  bits unused in each. The write enable of a mapped array drives every bit
  of the write mask, a fanout of up to one pin per data bit that the flow
  has to buffer.
- The gate-level checks cover seven of the ten units of the reduced build, each
  alone (see above). Only `top_reduced_build` has run on a netlist, with
  `sfr_output` in place of its RTL, and it passed once the flip-flops were
  simulated on `dv/gate/sfr_gate_flops.v`. Under Verilator the platform's
  flip-flop models make a netlist's outputs visible one edge early to the RAM
  macro model and to the RTL around it. The earlier top-level failure was not
  run again on those models, so that this was its cause rests on the unit
  testbench, which failed on them and passes on the new ones. The range,
  Doppler and angle units (about
  240,000 to 280,000 cells each) were not synthesized for them, so the whole
  reduced netlist was neither run in the top-level test nor started from X in
  Icarus, and the top's own glue, its reset synchronizer included, was not
  checked from X. The reset check holds every input at 0, so it does not show
  that the outputs stay known while an input is X. The Verilator run is
  two-state and cannot show an X. The check that a netlist belongs to the
  checked-out RTL compares the commit of the last synthesis run in the folder,
  so a unit netlist left there by an older run is not told apart.
- Timing of this release's RTL comes from two runs: `make synth` at
  `d0d8565` for the six units unchanged since, and the five changed units
  and the linked top synthesized again at `e91eb79` (see above). Every unit
  meets 2,350 ps alone with its port budgets, and the linked top meets it.
- Coverage is Verilator's: a line point is a block of statements and a
  branch point one arm of an `if` or `case`, with every instance of a module
  merged. A test that stops on a listed failure writes no coverage data, and
  the tests of `make regress` add nothing to the figure. The cover point `c_start_without_slot` fires in every cycle
  in which a frame start waits, so it is loose.
- `.ci/run` took 35 minutes on 8 cores (see the results), but it used
  12,942 s of CPU time, so on a 2-core machine it would take at least 108
  minutes, close to the 120 that a run may take there. The test step is
  about 9,500 s of that, `make mutants` 2,804 s. The 2-core time was not
  measured. To keep the time down, 13 tests that are other forms of CI tests
  run in `make regress` only (listed above), a baseline run that several
  cases share is simulated once per testbench build, and a mutant's test
  stops at its first counted error. On 8 cores the test step ends with
  `top_uc2_four_heads` (1,032 s after the 233 s testbench build).
- `make mutants` still spends most of its time on two rows. M07 changes
  Verilator's generated class header, which every generated file includes,
  so its build recompiles the whole testbench (694 s of CPU time); no build
  flag was tried to keep the header stable. Seven top-level mutants hang the
  design and end only on their test's cycle watchdog (150,000 cycles for
  `top_smallest_sizes`, 500,000 for `top_writeback_order`, each about 2.5
  times a passing run). Every other top-level mutant recompiles one or two
  of the 181 generated files, and Verilator's own run (about 55 s) is most
  of its cost. No faster test that kills the hanging rows was found
  (`unit_detect` did not finish M06 in 190 s).
- `make formal` proves its properties at small sizes: the round robin with
  two and three heads, quanta of 4 to 12 cycles and estimates of up to 7
  cycles, and one fabric port with two heads (the whole fabric with four).
  The round robin's wall-clock bound assumes that the engine is never without
  ready for more than 3 cycles in a row, because the specification does not
  bound the memory time in that wait. Turns skipped for a debt of a quantum
  or more and turns loaded with one cycle are outside the proved dispatch
  bound. The range round robin and the scheduler's wiring of the ready
  signals are not proved. The fabric proof's base case is 2 cycles deep, so
  a fault would show as an undecided proof (which fails) rather than a trace.
- The review of the changed turn rules and write credit (the V rows of the
  design review) came after their RTL had been started. V2 and V8 are open.
  V6, V7, V9 and V10 have fixes in the specification and the RTL. Their
  merge still fails the two flood tests, which passed before it (listed
  below). V7 leaves the bias of the angle engine's item-counting ready. A
  review of the V10 charge from the specification alone, after its RTL,
  found V11 to V17, which are open: in a shared Doppler round a head whose
  first tile is admitted after its turn's first counted cycle (V11), or
  whose tiles do not fill `TILE_SIZE` (V12), or that carries a debt into a
  shared round (V13), still makes its own turns shorter by its own load,
  which moves the other heads' turns. No test places those cases.
- One RTL file is past the 600-line guideline: `sfr_top.sv` (649 lines).
  It holds only the ports, the nets between the ten units and the unit
  instances, and its logic (reset release, event merge, client tie-offs) is
  in `sfr_top_glue.sv`. The instances stay in one file because the synthesis
  script finds each unit as an instance directly under `sfr_top`, and the
  top's bound checkers read the nets between the units there, so a wrapper
  level would change both.
- Verible formats the RTL, with these departures from the house style. It
  does not align `localparam` groups, it puts a function's arguments on one
  line where they fit in 100 columns, and it wrote `sample ++` in one `for`
  loop of the Doppler write-back. The bound checkers under `dv/checkers` are
  neither formatted nor checked, because Verible breaks their concurrent
  assertions inside system function calls such as `$stable`.
  `verible-verilog-format --verify` exits 0 on a file that it cannot parse,
  so `make lint` also fails a file for which Verible prints any message.
- The fabric and top-level testbenches share one AXI memory model, which
  keeps the two response timings they had (`REPLAY_TIMING`). The top-level
  testbench does not give the memory the head windows, so there only
  `sfr_top_window_checker` checks them.
- Detection grew from 132,811 to 240,778 cells with range OS over 16
  training cells, most of it in the merge of four training values per cycle
  into each lane's sorted list. The detection testbench's rate run allows
  110% of one cycle per cell for its own dispatch gaps and measures 105.1%,
  so the gaps and any loss in the unit are not told apart.
- Range CA still reads one row per cycle, so the first row of a frame costs
  2T + 2 reads per word, and for D' of 2 or 4 range OS is slower than one
  cell per cycle.

Failing tests, listed in `dv/tests/known_failures.txt`:

- `top_flood_no_bucket` and `top_flood_stream_bucket`: the records stay
  bit-identical, but head 0's third frame grows by +10.9% and +10.5%
  against the baseline (12,425 and 12,386 cycles against 11,207). Both
  passed on the write credit regulator at the queue entry alone, and the
  Doppler charge of design review V10 does not change them. In the flood run
  without a bucket the Doppler turns around that frame are those of the
  baseline, and the growth is one angle round of 1,414 cycles. The
  baseline dispatches the frame's cells in head 0's angle turn with 28 cycles
  left, while in the flood run they are not dispatched in that turn and wait
  for the next one. The flood run's angle round runs 37 cycles behind the
  baseline's, which starts with a 4-cycle difference in one of head 3's
  angle turn loads. When the cells became ready in the flood run, and the
  run with a stream bucket, were not traced.
- `top_angle_shares_short`: at the use case 2 angle holds of 4 to 24
  cycles, weights 4:2:1:1 and every head backlogged in 15 rounds, the angle
  engine's time splits 0.7219, 0.1332, 0.1038 and 0.0411 against 0.5, 0.25,
  0.125 and 0.125, with the records exact. The angle engine's ready counts
  items and not cycles, so a head of short items loses counted cycles behind
  a head of longer ones (design review V7, not fixed).
- `top_isolation4_slow_writeback`: with head 1's Doppler write responses
  30,000 cycles late and every other memory rule as in the baseline, the
  other heads' frames take up to +1,659 % longer (head 0, 193,436 against
  10,996 cycles), and the third frames of heads 2 and 3 have no summary
  when the 700,000-cycle watchdog stops the run. Head 0's records stay
  bit-identical. The other heads' Doppler turns start with up to 110,679
  cycles that are not counted (0 in the baseline), which is the held
  write-back context of design review V2. Whether the other clients' 8
  shared write slots are also held by the slow write-back was not traced.

Known weaknesses of the design:

- A dispatch is charged its estimate (at least two cycles), which gives a
  backlogged engine's time to the heads by weight, but the angle engine's
  ready signal counts items and not cycles. A head of short items can
  therefore run fewer cycles ahead of the engine than a head of long items,
  and a head whose turn follows a head of longer items waits in its own
  counted cycles while those items are worked off (design review V7).
  `top_angle_shares_short` measures the shares at the use case 2 holds of 4
  to 24 cycles and fails (listed below). The CI scene never backlogs the
  angle engine, so `top_uc2_four_heads` does not see it.
- A frame's latency is quantized by its head's reserved turns. Work that
  becomes ready just after the head's turn has ended waits a whole round,
  which on the angle engine of the four-head isolation scene is 1,414
  cycles, about 12% of an 11,000-cycle frame. A delay of a few tens of cycles
  from another head's memory traffic can therefore move a frame by a whole
  round, which `top_flood_no_bucket` shows (listed below).
- A Doppler tile is charged two cycles more than its estimate while another
  head is a member, so a turn of weight `w` with full tiles takes exactly `w`
  tiles, and the two cycles per tile are reserved for the head but not
  worked (at most 0.4% of a tile). A lone member is charged the estimate,
  takes a second tile into the free tile buffer and pays the overdraw from
  its next turns. A turn whose last tile goes into the second tile buffer
  holds the engine up to one tile feed (4,096 cycles) into the next head's
  turn, which counts only from the next free tile buffer, so the not-ready
  stretch `U` at a Doppler turn start can reach one tile feed.
- A tile whose write-back waits on the memory keeps its Doppler context
  after its hold is reported, and the engine is not ready until the next
  context in ring order is free. The wait is neither counted nor charged, so
  a head with a slow write-back can delay the start of other heads' turns
  (V2). The wall-clock progress bound contains this not-ready time, which the
  specification does not bound while other heads share the port.
  `top_isolation4_slow_writeback` shows it with one head's Doppler write
  responses 30,000 cycles late (listed failure below).
- The write credit regulator holds a head's bursts above its rate in the
  head's own chirp buffer, before the cube writer's shared queue (V9).
  `top_flood_no_bucket` and `top_flood_stream_bucket` fail (listed below).
  A head that starts to flood still passes 64 KB beyond its rate,
  about 6,700 cycles at 16 bytes per cycle, while the Doppler engine and
  point output keep one fifth of the write beats (V8). With four heads in RUN
  a head driven faster than 6.25 bytes per cycle (above 40 Msps per channel)
  is held to that rate and can drop frames with cause 5. The cap rises only
  when fewer heads are in RUN. The lone-head Doppler rate tests at 1 RX and
  800 Msps and at 2 RX and 600 Msps drop no frame under the cap of 400,
  and `top_doppler_rate_3rx` passes.
  On the RTL with the Doppler charge of design review V10 every four-head
  isolation test but `top_isolation4_slow_writeback` was run and passes
  (`top_isolation4_flood` +1.5%, `top_isolation4_overrun` +0.2%, the others
  +0.0%).
- A head that has already dispatched in its turn may still dispatch a job
  admitted late in the turn, and its overdraw is charged, but the job holds
  the engine up to one job past the turn, which delays the next heads' work
  in that round.
- A head keeps its Doppler and angle turns from its enable until software
  writes 0 to its `HEAD_ENABLE` bit, through a halt and a soft reset. The
  turns of a halted or idle member run idle, so at weight 255 the Doppler
  engine idles for about a million cycles per round. `HEAD_ENABLE` reads 1
  only for heads in RUN, so a read-modify-write of it takes a soft-reset
  head out of the rounds, which moves the other heads' turns (design review
  V6).
- Range dispatch keeps a head's channel-chirps in order only because both
  paths from ingest to the cube writer have one fixed latency.
  `sfr_top_range_checker` asserts the order in every top-level test.
  The rule that a purge never cuts a channel-chirp short was written into the
  specification from the RTL. No test purges a head inside a channel-chirp on
  purpose, and the checker sees a channel-chirp cut short only when the
  head's next one starts.
- Up to 8 writes of other clients (128 beats) granted just before the cube
  writer starts to wait still go out ahead of its data. The specification's
  peak-rate derivation includes them.
- The Doppler rate checker measures a tile only when the tile and the next
  start back to back for one head with the tile's reads back, so it measures
  the engine alone. `top_full_rate_n64` measures no tile (its frames arrive
  farther apart than the engine needs), and the multi-head tests measure few
  or none, because another head's turn splits most pairs. In use case 2,
  where the check is off, 101 measured tiles took 413,987 cycles against
  413,696, the time lost after the reads (not traced).
- At 2 and 3 RX with 12 TX the Doppler engine's hold reports are one cycle
  per tile farther apart than the transform time, while the engine's ports
  show no loss. The extra cycle lies in when the report is made (not traced).
- The backlog-gated counters (`DOPPLER_BACKLOG_TIME`, `ANGLE_BACKLOG_TIME`)
  gate each hold report on the cycle it arrives in, as the specification
  defines them, which biases their shares toward the heads early in the
  round whenever a backlog window ends inside a round.
- A head's first cells of a frame wait in its cell queue until their tile is
  fenced. The angle backlog counts those cycles, but the head's turns run
  idle, which costs `top_angle_shares`' head 2 most of its shortfall.
- SECDED: a single-bit injection fires once in every armed copy of its
  group that the frame reaches, so the single-bit tests check that the
  count advances without predicting by how much, and a copy that is not
  reached stays armed until software writes `ECC_INJECT` without a flip bit.
  Neither write-data queue keeps strobes in RAM. RAM arrays are not cleared
  at reset, so a window or angle table that software never loaded reports
  errors when a
  frame reads it. The report paths were timed only inside each unit.
- Interference detection takes its threshold from the previous
  channel-chirp's level, disturbed samples included, so a channel-chirp that
  follows a wide burst can miss a burst of its own. Two bursts in one
  channel-chirp are zeroed as one span, and each channel's first
  channel-chirp after a head start is not mitigated.
- Detection's queue free count lags the queue by up to two cycles, and two
  virtual channels in the same angle grid lane cost one extra cycle
  (reasoned, not measured).
- The detection testbench dispatches tiles of one head at least three cycles
  apart, because its room flag shows a dispatch two cycles late, so tiles of
  one head back to back in consecutive cycles are not driven there. Tiles of
  different heads are.
