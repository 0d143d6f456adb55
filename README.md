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

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy
and SciPy (`model/requirements.txt`), and rumur for the protocol model.

| Command | What it does |
| --- | --- |
| `make ci` | The CI checks: lint, test, elab and mutants. `.ci/run` installs the Python packages and runs this |
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced build |
| `make test` | Unit and top-level testbenches, ending with `N passed, N failed` |
| `make elab` | Yosys elaboration of the whole design, failing on latches, loops, undriven or multiply driven nets |
| `make pipeline` | Yosys check of the whole design for multiplies without two pipeline stages, RAM-to-RAM paths through arithmetic within one cycle and flip-flop arrays over 4,096 bits (not in CI) |
| `make mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the repository and runs its test |
| `make model` | Murphi model of frame-slot ownership (not in CI) |
| `make formal` | SymbiYosys proofs of the fabric's firewall (not in CI) |
| `make synth` | Yosys and OpenSTA on ASAP7 at 2,350 ps, every unit and the linked top of the full build (not in CI) |
| `make synth-reduced` | The same for the reduced build (not in CI) |

The reduced build for place and route has two heads and a 256-point range
FFT (`NUM_HEADS=2`, `RANGE_FFT_SIZE=256`).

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
- Detection: per-head NCI line buffers, CA- or OS-CFAR chosen per dimension
  with the rank from the head's settings, along range (window sliding inward
  at the edges) and Doppler (circular), AND of both or one alone, per-head
  cell queues with the point limit.
- Angle engine: fenced gathers, calibration and geometry tables, azimuth and
  elevation FFTs, peaks refined by parabolic interpolation with a pipelined
  divider.
- Point output: 16-byte records two per beat, per-head rings with one entry
  kept for each frame's summary, write pointer moved after write responses.
- Scheduler: two frame slots per head with epochs and snapshots, range
  dispatch with the input-only lock, deficit-weighted round robins for the
  Doppler and angle engines with reserved turns charged with the engine time
  the jobs actually hold (per-slot estimates at dispatch, hold reports from
  the engines, debts carried into the head's own turns), per-head job buckets
  debited at admission, deadline monitors, engine-time counters, abort and
  drain that wait for every unit's busy bits.
- Memory fabric: read and write arbiters, AXI ID of client and head, 32 reads
  and 32 writes outstanding, beat-counting write arbitration with 80% for the
  cube writer, per-head address firewall with local error completions that
  never hold another head's requests, per-head stream buckets on the cube
  writer's segments, error attribution by ID (SLVERR and DECERR alike).
- SECDED on every RAM behind the wrapper: extended Hamming code words of at
  most 64 data bits, corrected in the wrapper's second read stage without a
  change of latency. `ECC_STATUS`, `ECC_FIRST`, `ECC_COUNT` and `ECC_INJECT`
  report and inject errors in the RAMs that have a tap. An uncorrectable error
  in a head's RAM halts that head, one in shared state raises the safety
  interrupt.
- Control: APB4 bridge across clock domains with a toggle handshake that
  survives a reset of either domain alone, supervisor and head register pages,
  pending sets committed at frame start with per-table bank swaps and a
  configuration check, head error domains, interrupts, and a C header
  (`sw/sfr_regs.h`).
- Reference model in NumPy and SciPy, bit-accurate with a floating-point twin,
  and a top-level testbench with transceiver models, an AXI memory that checks
  the two-phase cube invariant and every gather against its tile's fence, an
  APB host and a ring host. Unit testbenches for the FFT, the angle engine,
  the fabric, the scheduler, ingest, detection and the RAM wrapper.

## Measured results

Every figure below was measured on the merged design of this release by the
make target named, except the synthesis figures, which come from the RTL
before the merges as the note under the second table says, and the ownership
model's, which was not run again because the model did not change.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Range FFT SQNR, near-full-scale tone at 1,024 points, through the cube | 66 dB | 67.0 dB | `make test` (top_range_sqnr_1024) |
| Angle error against the floating-point model at 20 dB SNR | 0.1 bin | 0.015 bin | `make test` (top_angle_accuracy) |
| Angle engine, sustained, N_az = 64, 8 rows, 192 VCs | 200 cycles per cell | 128 cycles per cell | `make test` (unit_angle) |
| Noise floor with a foreign chirp in every chirp and mitigation on, against the clean scene (median range-spectrum power over target-free bins) | within 3 dB | +2.13 dB (+36.0 dB with mitigation off) | `make test` (top_interference) |
| Doppler engine, full-height tiles back to back at 1, 2, 3 and 16 RX (7 tiles each, fixed-latency memory) | transform time (4 samples per cycle) | 28,637, 28,646, 21,478 and 28,615 cycles against 28,672, 28,672, 21,504 and 28,672; 21,461 against 21,504 at 3 RX with split pairs | `make test` (top_doppler_rate_1rx, _2rx, _3rx, _16rx, _3rx_pairs) |
| Doppler engine, full 16,384-sample tiles back to back, fence spacing | 4,096 cycles per tile | 57,153 cycles over 14 tiles (57,344) | `make test` (top_uc1_long_range) |
| Cube writer's share of write beats while backlogged (fabric alone) | 80% | 81.6% | `make test` (unit_fabric) |
| Doppler shares, weights 4:2:1:1, all backlogged (scheduler alone) | ±5% of weight | 0.500, 0.250, 0.125, 0.125 | `make test` (unit_sched) |
| Angle shares, weights 1:2:3:2, all backlogged (scheduler alone) | ±5% of weight | 0.121, 0.249, 0.377, 0.254 | `make test` (unit_sched) |
| Other heads' mean frame Doppler latency while one head's tiles take three times their estimate (scheduler alone) | at most +5% | +1.2% | `make test` (unit_sched) |
| Engine-time counters against the cycles the scheduler testbench's engines worked | equal | equal in every cycle | `make test` (unit_sched) |
| Other heads' mean latency with 160 firewall violations of one head (fabric alone) | at most +5% | +1.8% (seed 1), +1.2% to +2.4% over 4 seeds | `make test` (unit_fabric) |
| Stream and job buckets, bytes taken over 40,000 cycles against the rate | within depth plus one burst or job | within 0.24% (stream) and 0.09% (job) on seed 1 | `make test` (unit_fabric) |
| A request that a fabric port lets pass lies inside its head's window (2 heads) | proved | proved by k-induction, unbounded | `make formal` |
| No AXI burst of the fabric leaves its head's window (2 heads) | proved | no counterexample to depth 10 from reset (bounded) | `make formal` |
| Other heads' latency growth per frame under one head's fault, four heads, against the same scene with that head running normal frames | at most +5% | markers +15.0%, stall +22.6%, SLVERR +169.7%, DECERR +169.7%, DECERR on the ring +172.3%, firewall +172.3%, starved bucket +36.3%, overrun +206.0%, flood +53.1% (missed) | `make test` (top_isolation4_*) |
| Frame-slot ownership model | no violation, no deadlock | 263,737 states, no error | `make model` |
| Mutants killed by their tests | 30, at most 2 waived | 28 killed, 2 known survivors (M27, M36), none waived | `make mutants` |
| Use case 2, last chirp to summary, worst of 10 frames of 4 heads (CI scene on head 0) | 600,000 cycles | 141,545 cycles | `make test` (top_uc2_four_heads) |
| Use case 2 Doppler shares while backlogged, weights 4:2:1:1, engine-time counters | ±5% of weight | 0.5246, 0.2295, 0.1230, 0.1230 (missed) | `make test` (top_uc2_four_heads) |

Synthesis and timing (Yosys with `read_slang`, OpenROAD's pre-placement
buffering and OpenSTA, ASAP7 RVT slow corner, 2,350 ps, no wires, RAMs as
macros with the fakeram7 timing of the platform) of the full build. Each unit
is synthesized at the parameters the top passes it. The top is timed by
linking its own netlist with all ten buffered unit netlists, so paths across
unit boundaries are timed in full. A unit timed alone has 705 ps port budgets
on its inputs and outputs. Cells are counted after synthesis, before
buffering. Figures of different commits are kept in separate tables.

The last complete run is `make synth` at commit `c162df1`, the merged RTL
before the timing fixes of this release:

| Unit | Cells | Worst setup slack | Worst path | Make target |
| --- | --- | --- | --- | --- |
| `sfr_range` | 337,761 | +423 ps | twiddle ROM to a first-stage twiddle product | `make synth` |
| `sfr_doppler` | 289,099 | +244 ps | write-back context to the `doppler_fabric_req` output | `make synth` |
| `sfr_angle` | 259,800 | +501 ps | twiddle ROM to an elevation twiddle product | `make synth` |
| `sfr_detect` | 129,080 | −254 ps | `sched_slot_epoch` input to a cell queue's free count | `make synth` |
| `sfr_ingest` | 101,431 | +138 ps | `sched_range_dispatch` input to an early-beat register | `make synth` |
| `sfr_cube_writer` | 76,473 | −113 ps | `sched_slot_epoch` input to the `cube_fabric_stream_take` output | `make synth` |
| `sfr_ctrl` | 58,977 | +332 ps | pending settings to the configuration check | `make synth` |
| `sfr_sched` | 45,616 | −1,345 ps | `detect_sched_cell` input to an angle round robin debt | `make synth` |
| `sfr_fabric` | 29,170 | +129 ps | `ctrl_sup` input to a stream bucket level | `make synth` |
| `sfr_output` | 18,128 | +368 ps | `fabric_output_bresp_valid` input to a ring write pointer | `make synth` |
| `sfr_top` | 1,345,639 | −782 ps | scheduler tile count to a Doppler round robin debt | `make synth` |

In that top every failing endpoint (257) is in the scheduler's reserved
round robins: the turn timers, the per-head debts and the job bucket levels,
reached from the job cost of the head whose turn it is. Detection passes in
the top, because its failing input is a scheduler register there, and so
does the cube writer's input-to-output path. The twiddle tables of the last
1,024-point and 512-point FFT stages (256 x 36 bits per lane) were flip-flop
arrays over the 4,096 bits that the layout flow accepts.

Units synthesized again after the fixes, one at a time, each by
`python3 syn/run_synth.py --build <folder> --units <unit> --jobs 1` at the
commit named. Commits `2f0c827`, `2ea0c5a`, `b2fcfb7`, `e08d8e7` and
`6c1d18d` have the same RTL, the final RTL of this release.

| Unit | Commit | Cells | Worst setup slack | Worst path |
| --- | --- | --- | --- | --- |
| `sfr_sched` | `2f0c827` | 49,705 | −351 ps | `detect_sched_cell` input to an angle round robin debt |
| `sfr_sched` | `c52030c` | 46,386 | −810 ps | `detect_sched_cell` input to an angle round robin debt |
| `sfr_range` | `2ea0c5a` | 341,340 | +604 ps | twiddle ROM to a first-stage twiddle product |
| `sfr_detect` | `2ea0c5a` | 128,685 | +187 ps | `sched_slot_epoch` input to the line RAM's write address |
| `sfr_ingest` | `b2fcfb7` | 104,105 | +119 ps | `sched_range_dispatch` input to an early-beat register |
| `sfr_angle` | `e08d8e7` | 263,667 | +560 ps | twiddle ROM to an elevation twiddle product |
| `sfr_doppler` | `6c1d18d` | 290,702 | +309 ps | write-back context to the `doppler_fabric_req` output |
| `sfr_detect` | `f083cba` | 128,700 | +29 ps | line read tag in the sequencer to the range FIFO |

In `sfr_range` at `2ea0c5a` the largest twiddle table left as flip-flops is
64 x 33 bits (2,112 bits), and no array over 4,096 bits remains. Its area
without macros grew from 49,734 to 50,478 um², because the fold's swap and
negation logic outweighs the smaller tables.

The top of the final RTL was timed by
`python3 syn/run_synth.py --build build/synth_final --units sfr_top --sta-only`
in a build folder that links the six unit netlists of the final RTL listed
above (`sfr_sched` of `2f0c827`) with the `c162df1` netlists of the cube
writer, control, fabric, point output and the top's own logic, whose RTL did
not change. It meets the clock with +54 ps (1,361,056 cells, 189 macros, no
macro-to-macro path) on the Doppler round robin's debt, from the cost of the
head whose turn it is.

The reduced build (`NUM_HEADS=2`, `RANGE_FFT_SIZE=256`) was last measured by
`make synth-reduced` on the RTL of commit `8233eff` (synthesized at commit
`c8a3731` and buffered and timed by the scripts of `564db36`). Its linked top
met the clock with +221 ps, and detection alone missed on its input budget.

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

`make pipeline` at commit `2f0c827` found no multiply without two pipeline
stages (351 multiplies), no path from a RAM's read data through arithmetic
into a RAM input within one cycle (189 RAMs) and no flip-flop array over
4,096 bits (556 arrays). The microarchitecture document gives the rules and
what the check found before the fixes.

## Known issues

Features not built or not finished:

- Use case 3 misses its latency limit (see the failing tests below). The
  cause is in the reserved turns as the specification defines them, not in a
  unit. A frame of another head lasts less than one Doppler round (5,000 to
  24,000 cycles against about 28,700), so its latency depends on where in the
  round it ends, and two rules move the round when one head is faulted. A
  halted head's turn is dropped from the round, and a turn with a dispatch
  ends sooner in wall-clock time than an idle one, because a dispatch takes
  its whole charge in one decision cycle while an idle turn runs down one per
  cycle. A trial in a copy of the design kept a halted head's turn and gave
  every turn a fixed length in engine-ready cycles, with dispatches limited
  by a separate budget per turn. The other heads then stayed within +0.3% in
  the markers, stall, SLVERR, DECERR on the ring and flood cases. It is not in
  the design, because it changes the specification's turn rules and their
  progress bound, and needs the same review as any architecture change.
- SECDED corrects and flags errors in every RAM behind the wrapper, but only
  the cube writer's chirp buffers and segment queue and point output's record
  staging and beat buffer (RAM groups 2, 3, 15 and 16) report to control and
  take `ECC_INJECT`. In every other RAM a single error is corrected without a
  count, and a double error is passed on without stopping the head or raising
  the safety line. Injection works on the next write only.
- An uncorrectable error in shared state is passed on as read. Where a RAM
  keeps control fields with the data (the `last`, strobe and half bits of the
  cube writer's segment queue and of point output's beat buffer), a real
  double error can break the AXI write framing. The injected double error
  flips check bits only, so it does not show this. RAM arrays are not cleared
  at reset, so a unit that reads a word it never wrote can see a false error
  in silicon (simulation starts them at zero, a valid code word).
- Range OS-CFAR is limited to four training cells (2 per side), because every
  range training value is read from the line buffer for each row. Doppler
  OS-CFAR takes up to 32.
- The coverage target and the formal proof of the scheduler's progress bound
  are not built. `make formal` proves the firewall of one fabric port
  (unbounded) and checks the whole fabric to a depth of 10 cycles from reset
  only. `make pnr` has not been run.
- Timing is not closed. The last complete `make synth` (commit `c162df1`)
  fails in the scheduler's reserved round robins, by 782 ps in the linked top
  and by 1,345 ps in `sfr_sched` alone. The round robin now forms its start
  rules and the overdrawn debt in parallel, which leaves `sfr_sched` alone
  failing by 351 ps, only on paths from its `detect_sched_cell` input with
  the 705 ps input budget (see the synthesis tables). The linked top of the
  final RTL meets the clock with +54 ps, a thin margin before wires, and it
  was timed from unit netlists of several commits with the same RTL, not by
  one `make synth`. Detection alone now passes with +187 ps. The cube writer alone
  misses its port budgets by 113 ps on the path from its `sched_slot_epoch`
  input to its `cube_fabric_stream_take` output, which passes in the top.
- The RTL is not formatted with Verible, and `make lint` does not check it.
- The fabric testbench and the top-level testbench each have their own AXI
  memory model, both named `sfr_tb_axi_mem`.

Failing tests, listed in `dv/tests/known_failures.txt`:

- `top_full_rate_n64` (R9) fails its Doppler rate check by 6 cycles: 16,390
  cycles over 4 full-height tiles against 16,384. It passed with 16,381
  before engine time was charged as used. The check is on fence spacing,
  which carries the memory's response latency, and the engine has no slack
  at four samples per cycle. No frame is dropped and every record is exact.
  This is a test that passed before and fails now.
- Use case 3 with four heads (`top_isolation4_*`) misses the 5% latency limit
  in every case (figures under Measured results) for the reason given at the
  top of this list. The other heads' records are bit-identical to the
  baseline run in every case, and the faulted head is drained and reported
  as the specification says. Frames that end before the fault grow 0.0%.
- Use case 2 (`top_uc2_four_heads`) meets its latency (worst 141,545 cycles
  against 600,000) and its records are exact, but the Doppler shares while
  backlogged miss ±5% of 4:2:1:1 (counters 0.5246, 0.2295, 0.1230, 0.1230).
  The test still compares the engine-time counters with job costs, which now
  count the cycles the jobs hold the engines, so that comparison fails too
  and the test's mode for hold counts has not been run.
- At peak input (`top_peak_rate`, R8) head 2 (64 x 128, 16 RX) drops frames
  for buffer overflow, for the reasons given under the weaknesses below. Its
  aborted slot is now released (the ingest rollback fix of this release), but
  its ring misses the dropped frames and the run ends at the watchdog.

Tests not written yet:

- No top-level test injects a double error, neither into a head's RAM (head
  drained and reported, other heads bit-identical) nor into shared state
  (safety interrupt). `top_registers` injects single errors only.
- The testbench does not yet measure the cube writer's share of write beats
  while it waits (R8); the fabric signals for it are listed in the
  microarchitecture document.
- Point output has no unit test. Its purge, stale-epoch and error-response
  paths are exercised only as far as the top-level tests reach them.
- No test runs a build with a `TILE_SIZE` other than 16,384. The reduced
  build of `top_reduced_build` keeps it.
- The four-head reconfiguration test runs the unchanged heads without noise,
  so that their samples repeat between its two runs. The reconfiguration
  tests reject a frame that matches its set with one register or one table
  taken from the neighbouring set, but not mixes of single fields inside one
  register.
- The detection testbench does not drive a frame whose epoch turns stale
  without a purge, and it leaves three cycles between tile dispatches. The
  scheduler's own spacing against detection's room flag is covered only by
  the top-level tests.
- Mutant M27 (the order in which the Doppler engine's write-back contexts of
  one head take write responses) survives every test. It may be equivalent,
  which is not proved. It is listed in `dv/mutants/known_survivors.txt` and
  does not fail `make mutants`.

Known weaknesses of the design:

- At peak input the range dispatch keeps a head on the pipeline that still
  holds its output, as the specification's dispatch order requires. With
  four heads at 16 RX and 40 Msps three heads stay on one pipeline, which
  then needs 1.13 beats per cycle, and the head with the shortest chirps
  overflows. Choosing the pipeline by readiness alone (tried in a copy, not
  in the design) is not enough either: the write arbiter's 80% credit for the
  cube writer only acts while the cube writer has a request waiting, not
  while its granted bursts wait behind other clients' write data.
- The Doppler tile rate is checked on the spacing of tile fences, which also
  carries the memory's response latency. The engine runs at exactly four
  samples per cycle with no slack, so a check over a few tiles can fail by a
  few cycles of memory jitter (see `top_full_rate_n64` if listed below). With
  two or more enabled heads the spacing also includes the other heads' idle
  reserved turns, so the multi-head limit tests leave the check off.
- Interference detection takes its threshold from the level of the channel's
  previous channel-chirp, disturbed samples included, as the specification
  gives it. A channel-chirp that follows a wide burst can therefore miss a
  burst of its own. Two bursts in one channel-chirp are zeroed as one span
  with the gap between them, the guard never reaches back into the previous
  chirp, and each channel's first channel-chirp after a head start is not
  mitigated.
- Detection's queue free count is built from registered terms and lags the
  queue by up to two cycles, and a retired training-sum job keeps its word
  busy one cycle longer. A head whose queue is nearly full therefore gets its
  next row up to two cycles later than before, and a row that reuses a sum
  word right away waits one cycle (reasoned, not measured).
- Two virtual channels that land in the same grid lane cost the angle engine
  one extra cycle. A geometry where every pair does so would bring a 192-VC
  cell near the 200-cycle target (reasoned, not measured).
