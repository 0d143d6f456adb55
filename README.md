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
| `make synth` | Yosys and OpenSTA per unit on ASAP7 at 2,350 ps (not in CI) |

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

`make synth` (Yosys and OpenSTA, ASAP7 RVT slow corner, 2,350 ps) was run
unit by unit on an earlier commit than the one described here. Every unit it
finished met the clock, with the least slack in ingest (+130 ps) and the
Doppler engine (+350 ps). These figures leave out RAM access times, wiring and
the reset tree, so they are estimates of logic depth only. Detection did not
finish synthesis and the whole top was not synthesized. Ingest alone was
synthesized again after interference zeroing was added and its metadata moved
into the RAM wrapper: +198 ps at 92,001 cells.

## Known issues

Features not built yet:

- SECDED is not built. The RAM wrapper's error ports are tied off and
  `ECC_STATUS` reads zero.
- The coverage target and the formal proof of the scheduler's progress bound
  are not built. `make formal` covers only the firewall, and on the whole
  fabric only to a depth of 10 cycles from reset. `make pnr` has not been run.
- No top-level test starves a bucket, overruns a head's engine time or checks
  the engine-time counters yet. The hold reports of the Doppler and angle
  engines are checked only through the scheduler's testbench, which models
  the engines.
- Timing is not closed. `make synth` did not finish detection, did not run
  the whole top, and times RAM pins as flip-flops.

Tests not written yet:

- Three cases found by the ownership model (a frame-end marker before the
  last fence, a second frame during the first frame's last writes, both slots
  written) have no top-level test of their own.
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

- The Doppler engine stops when tiles of 256 chirps (64 x 256 x 4, 5 TX in
  8 bands) and of 32 chirps (512 x 32 x 4, 1 TX) are interleaved: no AXI
  request follows after about 229,000 cycles (`top_doppler_mixed_sizes`).
  The overrun test's faulted run (128-chirp tiles of one RX beside the other
  heads) also stops, with no summary after about 131,000 cycles. It was not
  analysed further.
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
- The starved-bucket and overrunning-head tests need the token buckets and
  the engine time charged as used.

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
