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
formatter, Python 3 with NumPy and SciPy (`model/requirements.txt`), and rumur
for the protocol model.

| Command | What it does |
| --- | --- |
| `make ci` | The CI checks: lint, test, elab and mutants. `.ci/run` installs the Python packages and runs this |
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced build, then Verible's format check of every file under `rtl/`, which lists the files that are not formatted |
| `make format` | Formats every file under `rtl/` in place with Verible and the flags of `syn/verible_format.flags`, and stops at a file that Verible refuses or would change in more than whitespace |
| `python3 dv/mutants/run.py --follow` | After `make format`, moves every row of `dv/mutants/mutants.tsv` to its reformatted line, or lists the rows that cannot follow and leaves the table as it is |
| `make test` | Unit and top-level testbenches, ending with `N passed, N failed` |
| `make elab` | Yosys elaboration of the whole design, failing on latches, loops, undriven or multiply driven nets |
| `make pipeline` | Yosys check of the whole design for multiplies without two pipeline stages, RAM-to-RAM paths through arithmetic within one cycle and flip-flop arrays over 4,096 bits (not in CI) |
| `make mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the repository and runs its test |
| `make model` | Murphi model of frame-slot ownership (not in CI) |
| `make formal` | SymbiYosys proofs of the fabric's firewall and of the write arbiter's share (not in CI) |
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
  dispatch to any ready pipeline under the input lock, deficit-weighted round robins for the
  Doppler and angle engines with reserved turns that draining and halted
  heads keep, run down in engine-ready cycles and every cycle after the
  turn's first dispatch, with a dispatch budget per turn and the engine time
  the jobs actually hold charged to the head (per-slot estimates at dispatch,
  hold reports from the engines, debts that shorten the head's own later
  turns), per-head job buckets
  debited at admission, deadline monitors, engine-time counters, abort and
  drain that wait for every unit's busy bits.
- Memory fabric: read and write arbiters, AXI ID of client and head, 32 reads
  and 32 writes outstanding, beat-counting write arbitration with 80% for the
  cube writer while it has a request or granted data waiting, per-head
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
  not reported.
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

Every figure in this table was measured on the final RTL of this release by
the make target named, except the ownership model's, which was not run again
because the model did not change. The synthesis figures below say which
commit they come from.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Range FFT SQNR, near-full-scale tone at 1,024 points, through the cube | 66 dB | 67.0 dB | `make test` (top_range_sqnr_1024) |
| Angle error against the floating-point model at 20 dB SNR | 0.1 bin | 0.014 bin | `make test` (top_angle_accuracy) |
| Angle engine, sustained, N_az = 64, 8 rows, 192 VCs | 200 cycles per cell | 128 cycles per cell | `make test` (unit_angle) |
| Noise floor with a foreign chirp in every chirp and mitigation on, against the clean scene (median range-spectrum power over target-free bins) | within 3 dB | +2.13 dB (+36.0 dB with mitigation off) | `make test` (top_interference) |
| Doppler engine, full-height tiles back to back at 1, 2, 3 and 16 RX (7 tiles each, fixed-latency memory), fence spacing | transform time (4 samples per cycle) | 28,672, 28,646, 21,478 and 28,615 cycles against 28,672, 28,672, 21,504 and 28,672; 21,461 against 21,504 at 3 RX with split pairs | `make test` (top_doppler_rate_1rx, _2rx, _3rx, _16rx, _3rx_pairs) |
| Doppler engine, the same tiles, hold report spacing | transform time (4 samples per cycle) | 28,672, 28,679, 21,511 and 28,672 cycles against 28,672, 28,672, 21,504 and 28,672 (missed at 2 and 3 RX, not checked there); 21,504 against 21,504 at 3 RX with split pairs | `make test` (top_doppler_rate_1rx, _2rx, _3rx, _16rx, _3rx_pairs) |
| Doppler engine, full 16,384-sample tiles back to back, fence spacing | 4,096 cycles per tile | 57,181 cycles over 14 tiles (57,344) | `make test` (top_uc1_long_range) |
| Doppler engine at N = 64, 16 RX, full sensor rate, random memory latency, fence spacing | 4,096 cycles per tile | 16,360 cycles over 4 tiles (16,384) | `make test` (top_full_rate_n64) |
| Doppler engine at N = 64, 16 RX, full sensor rate, random memory latency, hold report spacing | 4,096 cycles per tile | 16,384 cycles over 4 tiles (16,384) | `make test` (top_full_rate_n64) |
| Cube writer's share of write beats while backlogged (fabric alone) | 80% | 81.6% | `make test` (unit_fabric) |
| Cube writer's share of the write beats granted while it waits at the write arbiter, whole run (fabric alone, 4 seeds) | 80% | 84.7% to 84.8% | `make test` (unit_fabric) |
| Cube writer's share of the write beats granted while it waits at the write arbiter, four heads at peak input, no frame dropped | 80% | 88.5% over 223,786 waiting cycles | `make test` (top_peak_rate) |
| Doppler shares, weights 4:2:1:1, all backlogged (scheduler alone) | ±5% of weight | 0.500, 0.250, 0.125, 0.125 | `make test` (unit_sched) |
| Angle shares, weights 1:2:3:2, all backlogged (scheduler alone) | ±5% of weight | 0.121, 0.249, 0.378, 0.252 | `make test` (unit_sched) |
| Other heads' mean frame Doppler latency while one head's tiles take three times their estimate (scheduler alone) | at most +5% | +1.2% | `make test` (unit_sched) |
| Engine-time counters against the cycles the scheduler testbench's engines worked | equal | equal in every cycle | `make test` (unit_sched) |
| Other heads' mean latency with 160 firewall violations of one head (fabric alone) | at most +5% | +1.8% (seed 1), +1.2% to +2.4% over 4 seeds | `make test` (unit_fabric) |
| Stream and job buckets, bytes taken over 40,000 cycles against the rate | within depth plus one burst or job | within 0.24% (stream) and 0.09% (job) on seed 1 | `make test` (unit_fabric) |
| A request that a fabric port lets pass lies inside its head's window (2 heads) | proved | proved by k-induction, unbounded | `make formal` |
| No AXI burst of the fabric leaves its head's window (2 heads) | proved | no counterexample to depth 10 from reset (bounded) | `make formal` |
| While the cube writer waits (request or granted data queued), every other client's write grant is covered by the cube writer's granted beats at four credits per beat plus four per burst | proved | proved by k-induction, unbounded | `make formal` |
| Other heads' latency growth per frame under one head's fault, four heads, against the same scene with that head running normal frames | at most +5% | markers +0.0%, stall +0.1%, SLVERR +0.1%, DECERR +0.1%, DECERR on the ring +0.1%, firewall +0.1%, starved bucket +0.0%, flood +1.1%, overrun +126.4% (missed) | `make test` (top_isolation4_*) |
| Other heads' latency growth per frame after a two-bit ECC error halts one head, four heads, against the same scene with `ECC_INJECT` written without a flip bit | at most +5% | ingest buffer +0.3%, chirp buffers +0.0%, record staging +0.0% | `make test` (top_ecc_double_ingest, top_ecc_double_chirp, top_ecc_double_stage) |
| Frame-slot ownership model | no violation, no deadlock | 263,737 states, no error | `make model` |
| Mutants killed by their tests | 30, at most 2 waived | 24 killed (M02 to M14, M17, M21 to M24, M28, M32, M34 to M37), none survived; M15, M25, M27, M29, M30 and M38 (top-level tests) were not run on the final RTL before this release was cut, and M27 is a known survivor from earlier runs | `make mutants`, run in part (`dv/mutants/run.py --only ...`) |
| Use case 2, last chirp to summary, worst of 10 frames of 4 heads (CI scene on head 0) | 600,000 cycles | 147,257 cycles | `make test` (top_uc2_four_heads) |
| Use case 2 Doppler shares over the 10 whole rounds with every head backlogged, weights 4:2:1:1 | ±5% of weight | 0.5000, 0.2500, 0.1250, 0.1250 | `make test` (top_uc2_four_heads) |
| Use case 2 angle shares over whole rounds with every head backlogged | ±5% of weight | not measured, no such round (missed) | `make test` (top_uc2_four_heads) |
| Angle shares over the 39 whole rounds (of 61) with every cell queue occupied, angle weights 4:2:1:1, cells of 256, 192, 128 and 128 cycles, one frame per head (not the CI scene) | ±5% of weight | 0.5005, 0.2406, 0.1305, 0.1283 | `make test` (top_angle_shares) |

Synthesis and timing (Yosys with `read_slang`, OpenROAD's pre-placement
buffering and OpenSTA, ASAP7 RVT slow corner, 2,350 ps, no wires, RAMs as
macros with the fakeram7 timing of the platform) of the full build. Each unit
is synthesized at the parameters the top passes it. The top is timed by
linking its own netlist with all ten buffered unit netlists, so paths across
unit boundaries are timed in full. A unit timed alone has 705 ps port budgets
on its inputs and outputs. Cells are counted after synthesis, before
buffering.

The units were synthesized by `make synth` at commit `357d695`. Between that
commit and the final one only the scheduler's round robins and job buckets
changed in logic (the rest changed in line breaks and spaces by the
formatter), so `sfr_sched` was synthesized again at the final commit
`33be870` by `python3 syn/run_synth.py --build build/synth --units sfr_sched`
in the same build folder, and the top was then timed again from all the
netlists by `python3 syn/run_synth.py --build build/synth --units sfr_top
--sta-only`. Every netlist of that top has the logic of the final RTL.

| Unit | Cells | Worst setup slack | Worst path | Measured by |
| --- | --- | --- | --- | --- |
| `sfr_range` | 342,210 | +590 ps | twiddle ROM to a twiddle product | `make synth` |
| `sfr_doppler` | 299,764 | +347 ps | write-back context to the `doppler_fabric_req` output | `make synth` |
| `sfr_angle` | 264,575 | +516 ps | twiddle ROM to an azimuth twiddle product | `make synth` |
| `sfr_detect` | 132,811 | +215 ps | `sched_slot_epoch` input to a line RAM's write address | `make synth` |
| `sfr_ingest` | 106,238 | +130 ps | `sched_range_dispatch` input to an early-beat register | `make synth` |
| `sfr_cube_writer` | 77,438 | −216 ps | `sched_slot_epoch` input to the `cube_fabric_stream_take` output | `make synth` |
| `sfr_ctrl` | 59,709 | +368 ps | `ingest_frame_accept` input to a head counter | `make synth` |
| `sfr_sched` | 54,747 | −15 ps | `ctrl_sup` job bucket rate input to a job bucket level | `run_synth.py --units sfr_sched` |
| `sfr_fabric` | 29,274 | +104 ps | `ctrl_sup` input to a stream bucket level | `make synth` |
| `sfr_output` | 18,233 | +283 ps | `fabric_output_bresp_valid` input to a ring write pointer | `make synth` |
| `sfr_top` | 1,385,103 | +113 ps | angle estimate queue pointer to an angle round robin debt | `run_synth.py --units sfr_top --sta-only` |

The linked top meets the clock, with no path from a RAM macro's read data
into a macro within one cycle. The two units that miss alone miss only on
paths from their inputs, with the 705 ps budget: the cube writer on a path
that runs through it from input to output, and the scheduler from the job
bucket rate, which is a control register in the top. The same `make synth`
at `357d695`, with the scheduler of that commit, missed in the top by
588 ps, and at `c162df1`, before this release's timing changes, by 782 ps,
both in the scheduler's round robins. In `sfr_range` the largest twiddle
table left as flip-flops is 64 x 33 bits (2,112 bits), and no flip-flop
array over 4,096 bits remains.

`make pipeline` at the final commit `33be870` found no multiply without two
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

## Known issues

Features not built or not finished:

- SECDED injection works on the next write only, so a RAM that is not
  written again (a table after it is loaded) cannot be injected until it is
  rewritten. The top-level SECDED tests inject into RAM groups 0, 2, 3, 4, 9,
  12, 15 and 16. The FFT testbench injects into the delay lines of each FFT
  core (group 17) and counts their reports, and the RAM wrapper testbench
  checks the tap and merge logic. No test injects into groups 1, 5 to 8, 10,
  11, 13 or 14, whose wiring is checked only by lint, elaboration, the tap
  checker and the unit testbenches' check that nothing is reported without
  an injection.
- The SECDED report paths were timed only as part of each unit in the
  synthesis below. Each merge stage adds at most eight 8-bit counts and
  picks the lowest of eight inputs between registers, and the injection of a
  RAM shared by address compares the write address with the head boundaries
  in the write cycle, in front of the array's data pins.
- An uncorrectable error in shared state is passed on as read. Where a RAM
  keeps control fields with the data (the `last`, strobe and half bits of the
  cube writer's segment queue and of point output's beat buffer), a real
  double error can break the AXI write framing. The injected double error
  flips check bits only, so it does not show this. RAM arrays are not cleared
  at reset. A tap reports only the reads whose data its unit uses, and the
  tap checker asserts in simulation, where the arrays start with random
  values, that each of them reads a written word. A read that no test makes
  could still report a false error. A window or angle table that software
  never loaded reports errors when a frame reads it.
- Range OS-CFAR is limited to four training cells (2 per side), because every
  range training value is read from the line buffer for each row. Doppler
  OS-CFAR takes up to 32.
- The coverage target and the formal proof of the scheduler's progress bound
  are not built. `make formal` proves the firewall of one fabric port
  (unbounded) and the write arbiter's share rule alone (unbounded), and
  checks the whole fabric to a depth of 10 cycles from reset only. `make pnr`
  has not been run. `make pipeline` and `make formal` are not in CI.
- Timing is not closed in one run. See the synthesis section above for what
  was measured on which RTL.
- The review of the revised turn rules and of the revised range dispatch
  and write credit (T1 to T8 and P1 to P6 in the design review) came after
  their RTL had been started, and most of its findings are open. The two
  serious ones are listed under the weaknesses below.
- Verible formats the RTL, with these departures from the house style. It
  does not align `localparam` groups, so their hand-aligned columns are lost.
  It puts a function's arguments on one line where they fit in 100 columns.
  It wrote `sample ++` in one `for` loop of the Doppler write-back. The bound
  checker modules under `dv/checkers` are neither formatted nor checked,
  because Verible breaks their concurrent assertions inside system function
  calls such as `$stable`.
- `verible-verilog-format --verify` exits 0 on a file that it cannot parse,
  so the check in `make lint` also fails a file for which Verible prints any
  message.
- The fabric testbench and the top-level testbench share one AXI memory
  model (`dv/tb/sfr_tb_axi_mem.sv`), but it keeps the two response timings
  they had, chosen by its `REPLAY_TIMING` parameter, so that the figures of
  both stay reproducible. The top-level testbench does not give the memory
  the head windows, so there only `sfr_top_window_checker` checks them.
- Mutants M31 (the old turn timer) and M33 (the old job bucket debit) left
  the mutant table because their lines are gone after the scheduler's
  rewrite. M37 and M38 were drawn to replace them (`draw.py --add --control 1
  --datapath 1 --seed 2028`) before any run.
- Several files are past the 600-line guideline after the SECDED taps
  (`sfr_angle_place.sv` 858 lines, `sfr_doppler.sv` 820, and
  `sfr_doppler_search.sv`, `sfr_ingest_head.sv` and `sfr_top.sv` just over
  600). They were not split.

Failing tests, listed in `dv/tests/known_failures.txt`:

- Use case 3 with four heads misses the 5% latency limit in
  `top_isolation4_overrun` only: the other heads' first frame grows by up to
  +126.4% and their later frames shrink by up to 66.9%. Head 1's hold reports
  equal its charges in both runs (its `DOPPLER_TIME` reads 6,144 cycles for 3
  tiles in each), so the scheduler's turns see the same charges and no debt.
  The delay must come from time that is not counted as hold. One candidate
  is review finding P1: the overrunning head's input keeps the cube writer
  waiting, the cube writer's write credit then holds the other clients, and
  the other heads' write-back waits in cycles nobody is charged for. This was
  not traced. The other heads' records are bit-identical to the baseline
  run, as in every other case.
- Use case 2 (`top_uc2_four_heads`) meets its latency (worst 147,257 cycles
  against 600,000), its records are exact, its Doppler shares over the 10
  whole rounds with every head backlogged are exactly 4:2:1:1, and its
  engine-time counters equal the hold reports. It fails because no angle
  share is measured: no whole round of the run has every head backlogged
  for the angle engine, since the scene's cells take 4 to 24 cycles and the
  queues empty as fast as the Doppler engine fills them. The angle share
  rule itself is measured by `top_angle_shares`, which passes on a scene of
  its own (four heads at 64 x 32 x 16 with 12 TX, one frame each, cells of
  128 to 256 cycles). That scene is not the CI scene and runs one frame
  rather than ten, so it does not meet the use case 2 acceptance in place of
  `top_uc2_four_heads`.
- `top_ecc_single_more` injects single errors into groups 0, 4, 9 and 12 in
  turn and re-arms the capture between them. Groups 0, 4 and 12 are counted
  and captured as specified. After the re-arm for group 9 (detection line
  buffers of head 2), `ECC_FIRST` still holds the group 4 capture of the
  step before, although the corrected count advances by 72. Whether group 4
  reported again after the re-arm or group 9 is not captured was not traced.
  Every record is exact.
- `top_interference` (use case 5) meets its figures (+2.13 dB with
  mitigation, +36.00 dB without, every target reported, rings and cubes
  equal to the model), but the Doppler rate checker stops the run at 41,194
  cycles over 10 full-height tiles against 40,960. Three heads are enabled,
  so the fence spacing includes the other heads' reserved turns, which the
  test plan's multi-head limit tests leave unchecked. This test passed before
  the turn rules changed. It was not traced further, and the check was left
  on.
- `top_doppler_512` fails its Doppler rate check on fence spacing: 28,724
  cycles over 7 full-height tiles against 28,672, while the hold reports of
  the same tiles are exactly 28,672 cycles apart. A fence waits for the
  write-back's responses, so the spacing carries the memory's latency and
  the write arbiter's order. The test passed before the write arbiter's
  credit was extended to granted cube data and the turn rules changed. This
  was not traced further, and the check was left as it is.
- Point output's unit test has one failing case (`unit_output_known`). In
  `stale_epoch` a slot's epoch advances without a purge, and the head's next
  summary counts the stale frame's records already written in its
  `points_written`. At the top level every epoch change of a slot that point
  output holds comes with a purge, which clears the count.

Tests not written yet:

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

- Range dispatch keeps a head's channel-chirps in order only because both
  paths from ingest to the cube writer have one fixed latency. A change to
  either pipeline's latency, or an egress that can stall, would break the
  order. `sfr_top_range_checker` asserts the order in every top-level test.
- The cube writer's four-fifths share holds over each wait. Up to 8 writes
  of other clients (128 beats) granted just before a wait starts still go
  out ahead of the cube writer's data. `top_peak_rate` drops nothing with
  this, at 10 to 80 cycles of memory latency, but its margin was not
  measured.
- A halted head keeps its Doppler and angle turns until software takes it to
  IDLE with the soft reset. Its turns run idle, so at weight 255 the Doppler
  engine idles for about a million cycles per round. Taking a head to IDLE or
  back moves the other heads' turns.
- A job admitted late in its head's turn is dispatched with the budget it
  has left and can hold the Doppler engine almost a tile past the turn
  without leaving a debt, so the next turns wait in cycles that are not
  counted (review finding T1, open). A halted head's angle turn counts only
  engine-ready cycles until it dispatches, so it can last longer in
  wall-clock time than a working turn when the angle engine is briefly not
  ready (T2, open). Neither case is in a test.
- A job that holds an engine longer than its charge delays the turns that
  follow it, and its head's debt gives the time back only in later rounds by
  shortening or skipping that head's turns. Time a job spends waiting inside
  an engine is not charged at all. Frames of other heads that are shorter
  than one round can feel either as a change of up to a round in wall-clock
  time.
- The Doppler tile rate is checked on the spacing of tile fences, which also
  carries the memory's response latency. The engine runs at exactly four
  samples per cycle with no slack, so a check over a few tiles can fail by a
  few cycles of memory jitter. The rate checker also measures the spacing of
  hold reports, which leaves the write responses out. `top_full_rate_n64`
  and the 1 RX, 3 RX split-pair and 16 RX rate tests check it. With
  two or more enabled heads the spacing also includes the other heads' idle
  reserved turns, so the multi-head limit tests leave the check off.
- At 2 RX with 12 TX and at 3 RX with 12 TX (`top_doppler_rate_2rx` and
  `_3rx`) the Doppler engine's hold reports are 4,097 and 3,073 cycles
  apart in every measured pair, one cycle per tile more than the transform
  time, while every report carries a hold time of exactly 4,096 or 3,072
  and the next tile's reads had returned more than 1,500 cycles earlier. One
  cycle per tile is therefore a wait that neither stage counts, although
  the microarchitecture document has the feed run without an idle cycle
  between tiles whose reads are complete. The fence spacing of those tests
  passes because the delay from hold report to fence shrinks by a cycle per
  tile and drops from 112 to 68 cycles at the end of the run. The two tests
  print the hold report spacing but do not check it, since they passed
  before the measurement was added.
- The backlog-gated counters (`DOPPLER_BACKLOG_TIME`, `ANGLE_BACKLOG_TIME`)
  gate each hold report on the cycle it arrives in, as the specification
  defines them. Their shares are biased toward the heads that come first in
  the round whenever a backlog window ends inside a round (0.5044, 0.2301,
  0.1327 and 0.1327 in use case 2, where the shares over whole rounds are
  exactly 4:2:1:1). Software that reads them sees shares off by up to a round
  per backlog window.
- A head's first cells of a frame sit in its cell queue for about 2,800
  cycles before their tile is fenced. The angle backlog counts those cycles,
  because the specification defines it by the queues, but the head's turns
  run idle since no cell is admitted. Rounds in that window therefore count
  against the head. In `top_angle_shares` head 1's first two counted rounds
  have no dispatch (cells queued from cycle 122,344, fence at 125,179), which
  is most of its 3.0% shortfall. The same scene with two frames per head
  (run once, not in the suite) gave head 1 0.2385 (-4.6%) over 81 rounds,
  with the transient at each frame start. Ten frames of use case 2 on such a
  scene would carry it ten times per head.
- The cube writer's write share is counted over the cycles in which it
  waits, which now include the cycles in which its granted bursts wait for
  their write data behind other clients' data. At peak input
  (`top_peak_rate`) it waited 223,786 cycles and had 88.5% of the beats
  granted in them. On the W channel it had 76.2% of the beats in windows
  with the channel at least 90% busy and other clients writing. The credit
  belongs to the cube writer as a whole, not to each head (review finding
  P1), so a head that floods its stream without a stream bucket takes the
  credit from the other heads' write-back and ring writes.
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
