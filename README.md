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
  the two-phase cube invariant, an APB host and a ring host. Unit testbenches
  for the FFT, the angle engine, the fabric, the scheduler and detection.

## Measured results

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Range FFT SQNR, near-full-scale tone at 1,024 points, through the cube | 66 dB | 67.0 dB | `make test` (top_range_sqnr_1024) |
| FFT core SQNR, full-scale tone on a bin at 1,024 points | 66 dB | 92.9 dB | `make test` (unit_fft) |
| Angle error against the floating-point model at 20 dB SNR | 0.1 bin | 0.015 bin | `make test` (top_angle_accuracy) |
| Angle engine, sustained, N_az = 64, 8 rows, 192 VCs | 200 cycles per cell | 128 cycles per cell | `make test` (unit_angle) |
| Cube writer's share of write beats while backlogged | 80% | 81.6% | `make test` (unit_fabric) |
| Doppler engine shares, weights 4:2:1:1, all backlogged | ±5% of weight | 0.500, 0.250, 0.125, 0.125 | `make test` (unit_sched) |
| Angle engine shares, weights 1:2:3:2, all backlogged | ±5% of weight | 0.121, 0.250, 0.376, 0.253 | `make test` (unit_sched) |
| Quiet head's mean Doppler job latency while another head floods, against the other head idle (scheduler alone) | at most +5% | +0.0% | `make test` (unit_sched) |
| Noise floor with a foreign chirp in every chirp and mitigation on, against the clean scene (median range-spectrum power over target-free bins) | within 3 dB | +2.1 dB (+36.0 dB with mitigation off) | `make test` (top_interference) |
| Doppler engine, full-height tiles back to back at 1, 2, 3 and 16 RX (7 tiles each after the first, fixed-latency memory) | transform time, 4 samples per cycle | 28,637, 28,646, 21,478 and 28,615 cycles against 28,672, 28,672, 21,504 and 28,672; 21,461 against 21,504 at 3 RX with split pairs | `make test` (top_doppler_rate_1rx, _2rx, _3rx, _16rx, _3rx_pairs) |
| Use case 2, last chirp to summary, worst of 10 frames of 4 heads (CI scene on head 0) | 600,000 cycles | 196,369 cycles (head 0: 155,262) | `make test` (top_uc2_four_heads) |
| Use case 2 Doppler shares while backlogged, weights 4:2:1:1, counters and ports alike | ±5% of weight | 0.4925, 0.2687, 0.1194, 0.1194 (missed) | `make test` (top_uc2_four_heads) |
| Use case 2 angle shares while backlogged, weights 4:2:1:1, counters | ±5% of weight | 0.4283, 0.2933, 0.1462, 0.1322 (missed) | `make test` (top_uc2_four_heads) |
| Four heads at 16 RX and 40 Msps with write-back running, frames dropped | none | 2 of 12 (head 2, overflow) | `make test` (top_peak_rate) |
| Other heads' latency growth per frame under one head's fault, four heads, against the same scene with that head running normally | at most +5% | markers +21.5%, stall +11.9%, SLVERR +46.5%, DECERR +46.5%, DECERR on the ring +49.9%, firewall +49.9%, flood +58.3% | `make test` (top_isolation4_*) |
| Doppler engine, full 16,384-sample tiles back to back, mean fence spacing | 4,096 cycles per tile | 4,090 cycles over 14 tiles | `make test` (top_uc1_long_range) |
| Other heads' mean frame Doppler latency while head 0's tiles take three times their estimate, against nominal (scheduler alone) | at most +5% | +1.2% | `make test` (unit_sched) |
| Engine-time counters against the cycles the testbench's engines worked | equal | equal in every cycle of every run | `make test` (unit_sched) |
| Other heads' mean latency with head 0's firewall violations (4 per client every 2,000 cycles), against none (fabric alone) | at most +5% | +1.2% to +2.4% over 4 seeds | `make test` (unit_fabric) |
| Stream and job buckets, bytes taken over 40,000 cycles against the rate | within depth plus one burst or job | within 0.8% (stream), 0.2% (job) | `make test` (unit_fabric) |
| A request that a fabric port lets pass lies inside its head's window (2 heads) | proved | proved by k-induction, unbounded | `make formal` |
| No AXI burst of the fabric leaves its head's window (2 heads) | proved | no counterexample to depth 10 from reset (bounded) | `make formal` |
| Doppler engine, full 16,384-sample tiles back to back, mean fence spacing | 4,096 cycles per tile | 4,075 cycles over 14 tiles | `make test` (top_uc1_long_range) |
| Frame-slot ownership model | no violation, no deadlock | 263,737 states, no error | `make model` |
| Mutants killed by their tests | 30, at most 2 waived | 27 killed, 2 waived (M01, M28), 1 survivor (M27) | `make mutants` |

Synthesis and timing (Yosys with `read_slang`, OpenROAD's pre-placement
buffering and OpenSTA, ASAP7 RVT slow corner, 2,350 ps, no wires, RAMs as
macros with the fakeram7 timing of the platform) of the full build, measured
by `make synth`. The units were synthesized from the RTL of commit `8233eff`
and buffered and timed by the scripts of commit `564db36`. Each unit is
synthesized at the parameters the top passes it. The top is timed by linking
its own netlist with all ten buffered unit netlists, so paths across unit
boundaries are timed in full. A unit timed alone has 705 ps port budgets on
its inputs and outputs. Cells are counted after synthesis, before buffering.

| Unit | Cells | Worst setup slack | Worst path | Make target |
| --- | --- | --- | --- | --- |
| `sfr_range` | 322,289 | +410 ps | twiddle ROM to a first-stage twiddle product | `make synth` |
| `sfr_doppler` | 283,009 | +321 ps | write-back context to the `doppler_fabric_req` output | `make synth` |
| `sfr_angle` | 252,816 | +490 ps | twiddle ROM to an azimuth twiddle product | `make synth` |
| `sfr_detect` | 93,054 | −374 ps | `sched_slot_epoch` input to a cell queue's free count | `make synth` |
| `sfr_ingest` | 96,298 | +191 ps | `sched_range_valid` input to a chirp counter | `make synth` |
| `sfr_cube_writer` | 64,401 | +256 ps | `sched_slot_epoch` input to a segment index | `make synth` |
| `sfr_ctrl` | 52,912 | +425 ps | `ingest_frame_accept` input to a head counter | `make synth` |
| `sfr_sched` | 29,147 | +538 ps | `detect_sched_cell` input to the angle round robin | `make synth` |
| `sfr_fabric` | 20,673 | +410 ps | `ctrl_sup` input to a port's window end | `make synth` |
| `sfr_output` | 14,472 | +244 ps | `fabric_output_bresp_valid` input to a ring write pointer | `make synth` |
| `sfr_top` | 1,229,171 | −18 ps | detection line buffer to a cell queue's free count | `make synth` |

In the top, one endpoint in detection fails by 18 ps and every other path
passes. The detection paths that fail when the unit is timed alone start at
an input that is a scheduler register in the top. No path runs from a RAM
macro's read data into a macro within one cycle. The microarchitecture
document gives the method, the path and the list of multiplies.

The reduced build (`NUM_HEADS=2`, `RANGE_FFT_SIZE=256`), measured by
`make synth-reduced` (synthesized at commit `c8a3731`, which has the RTL of
`8233eff`, and buffered and timed by the scripts of `564db36`), meets the
clock in its linked top with +221 ps. Detection alone misses on its input
budget.

| Unit (reduced build) | Cells | Worst setup slack | Make target |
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

Features not built yet:

- The coverage target and the formal proof of the scheduler's progress bound
  are not built. `make formal` covers only the firewall, and on the whole
  fabric only to a depth of 10 cycles from reset. `make pnr` has not been run.
- No top-level test starves a bucket, overruns a head's engine time or checks
  the engine-time counters yet. The hold reports of the Doppler and angle
  engines are checked only through the scheduler's testbench, which models
  the engines.
- SECDED corrects and flags errors in every RAM, but only the cube writer's
  chirp buffers and segment queue and point output's record staging and beat
  buffer (RAM groups 2, 3, 15 and 16) report to control and take
  `ECC_INJECT`. In every other RAM a single error is corrected without a
  count, and a double error is passed on without stopping the head or raising
  the safety line.
- An uncorrectable error in shared state is passed on as read. Where a RAM
  keeps control fields with the data (the `last`, strobe and half bits of the
  cube writer's segment queue and of point output's beat buffer), a real
  double error can break the AXI write framing, which the fabric's checker
  reports. The injected double error flips check bits only, so it does not
  show this.
- The synthesis stub replaces the whole RAM wrapper, so the SECDED encoder
  and decoder are neither synthesized nor timed. The stub should replace the
  array (`sfr_ram_array`) instead.
- The coverage and formal targets (SymbiYosys proofs of the scheduler's
  progress bound and the firewall) are not built. `make pnr` has not been run.
- Timing is not closed in `make synth`. In the linked top, one detection
  path misses by 18 ps (line buffer `front_q` to the cell queue free count
  `push_line_queue_free`). It was not changed, because detection is being
  rebuilt for order-statistic CFAR. Detection timed alone misses by 374 ps on paths from the
  `sched_slot_epoch` input with its 705 ps budget.
- The synthesis figures were measured on the RTL before this release's
  merges (order-statistic CFAR, interference mitigation, the Doppler
  write-back, the buckets and charging, SECDED). `make synth` has not been
  run on the merged RTL. Its RAM mapping expects the wrapper's array named
  `mem` inside `sfr_ram_1r1w`, and SECDED moved the array into
  `sfr_ram_array`, so the mapping script must follow before the next run.
- The last twiddle ROM of each 1,024-point and 512-point FFT (256 x 36 per
  lane) is a flip-flop array over the 4,096 bits that the layout flow
  accepts.

Tests not written yet:

- Three cases found by the ownership model (a frame-end marker before the
  last fence, a second frame during the first frame's last writes, both slots
  written) have no top-level test of their own.
- No top-level test injects a double error, neither into a head's RAM (head
  drained and reported, other heads bit-identical) nor into shared state
  (safety interrupt). `top_registers` injects single errors only.
- Point output has no unit test. Its purge, stale-epoch and error-response
  paths are exercised only as far as the top-level tests reach them.
- The Doppler engine's tile time is measured as the spacing of tile fences,
  which carries the memory model's response jitter. In top_uc1_long_range
  single spacings reach 4,156 cycles.
- The transceivers of all heads draw noise from one random stream, so a
  head's noise depends on the other heads' traffic. The four-head
  reconfiguration test therefore runs the unchanged heads without noise, which
  is what lets it compare them bit for bit with a run without the changes.
- The reconfiguration tests reject a frame that matches its set with one
  register or one table taken from the neighbouring set. Mixes of single
  fields inside one register (the two CFAR thresholds, for example) are not
  told apart.
- The detection testbench does not drive a frame whose epoch turns stale
  without a purge, and it leaves three cycles between tile dispatches. With two cycles between
  dispatches and each decision taken from the room flag of the cycle after
  the previous dispatch, the line buffer overflowed (checker `a_held`),
  because the flag shows a dispatch two cycles after the dispatch cycle.
  The scheduler's own spacing against that flag is covered only by the
  top-level tests.

- Mutant M27 (the order in which the Doppler engine's write-back contexts of
  one head take write responses) survives every test, including one with
  overlapping write-backs. It may be equivalent, which is not proved. It is
  listed in `dv/mutants/known_survivors.txt` and does not fail
  `make mutants`.

Failing tests, listed in `dv/tests/known_failures.txt`:

- At peak input head 2 (64 x 128, 16 RX) drops two frames for buffer
  overflow (`top_peak_rate`). Both aborted slots are released and return to
  FREE. Head 2 alone, and the other three heads without it, drop nothing.
- Use case 2 misses the share target as given above. Its backlog windows
  end when the first head runs out of tiles, about four rounds after they
  open, so the partial rounds at the ends of each window count for some
  heads and not for others. The counters and the ports agree exactly, and
  the tile order at the ports shows full rounds of four, two, one and one
  tiles.
- Use case 3 with four heads fails the requirement's 5% latency limit in
  every case that changes the faulted head's load (figures under Measured
  results). The other heads' records are bit-identical to the baseline run
  in every case, and the faulted head is drained and reported as the
  specification says. Frames that end before the fault show 0.0% growth, so
  the growth comes from the fault and not from the memory's timing. Two
  causes follow from the specification's turn rules (reasoned, not observed
  inside the design). A halted or draining head has no turn, so the round
  shortens and the other heads' turns move (SLVERR, DECERR, firewall). A turn
  timer counts only cycles in which the engine is ready, so a head's turn
  lasts longer in wall-clock time while its own jobs hold the engine, and a
  head that stops sending work (dropped frames, a stall, a flood) shortens
  its turns and moves the others'. The token-bucket and charged-as-used
  specification keeps both rules.
- The flood's growth against the fair baseline (the flooding head enabled
  and running its normal frames) is +58.3%, against +52% measured before
  against a run with that head disabled.
- The starved-bucket test needs the token buckets and the engine time
  charged as used.
- The overrunning-head test (`top_isolation4_overrun`, 128-chirp tiles of one
  RX beside the other heads) runs to the end and the other heads' records
  are bit-identical to the baseline, but their latency per frame grows up to
  +206.0% against the limit of 5%.

Known weaknesses of the design:

- The chirp buffers are sized for the specification's fastest chirps
  (40 Msps per channel) by a calculation that assumes the write channel
  serves each head's segments within one chirp time. The four-head peak-rate
  stress test that would measure this is not written.
- The Doppler rate tests measure fence spacing with a fixed-latency memory
  without backpressure. With the random memory of the other tests (70% ready,
  10 to 100 cycles) the 16 RX case came out 28,682 cycles over 7 tiles
  against 28,672, because the last write response of a tile moves with the
  memory's latency. Configurations whose extraction exactly matches the
  transform (`N_rx` of 2 or 3 with `B = 16`) have no slack, so a memory that
  holds back write data for long stretches slows their tiles.
- The reference model and the angle-case generator still assume 16,384
  samples per tile, so no test runs a build with a smaller `TILE_SIZE`.
- While a firewall error completion is pending, the fabric grants no new
  request in that direction, and each client's requests are served in order.
  The effect on other heads' latency is not measured.
- Two virtual channels that land in the same grid lane cost the angle engine
  one extra cycle. A geometry where every pair does so would bring a 192-VC
  cell near the 200-cycle target (reasoned, not measured).
- Detection's RAMs are sized for four heads whatever `NUM_HEADS` is, and its
  line buffers total about 1.18 Mbit against the architecture's 0.96 Mbit.
- With three heads streaming (4 RX at 40 Msps each) while their Doppler tiles
  run, the Doppler engine took 4,197 cycles per full tile on average over 10
  tiles (target 4,096, at most 4,959) with the memory ready 70% of cycles and
  10 to 80 cycles of latency, and its rate checker failed. With 90% and 10 to
  60 cycles it took 4,056. `top_interference` runs with the faster memory.
- Interference detection takes its threshold from the level of the channel's
  previous channel-chirp, disturbed samples included, as the specification
  gives it. A channel-chirp that follows a wide burst therefore has a high
  threshold and can miss a burst of its own. In `top_interference_boundary`
  a burst at the end of the chirp after a wide one is left in place (the
  design and the model agree on it).
- The FFT twiddle ROMs are full tables without symmetry folding.
- Engine-time counters add each job's cost at dispatch instead of counting
  engine cycles.
- The memory model accepts a gather beat that mixes VC data with range data
  not yet overwritten, and it does not check the tile fence itself.
- `rtl/ingest/sfr_ingest_head.sv` has about 850 lines, past the 600-line
  guideline. The RTL has not been run through Verible.
- The fabric testbench and the top-level testbench each have their own AXI
  memory model, both named `sfr_tb_axi_mem`, and they are not merged yet.
