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
- Two range pipelines on one radix-2² multipath delay-feedback FFT core of
  four lanes, 64 to 1,024 points at run time, back-to-back jobs of any sizes,
  window tables with two banks, per-stage scaling and sticky saturation flags.
- Cube writer with two chirp buffers per head, digit-reversed to natural
  order, segment writes per tile with `R_t` capped at `N`, and write-response
  counting per frame slot.
- Doppler engine: tile reads, column FFTs of 32 to 512 points, band powers,
  empty-band search for the DDMA shift, NCI rows and in-place VC write-back
  with a per-tile fence.
- Detection: per-head NCI line buffers, CA-CFAR along range (window sliding
  inward at the edges) and Doppler (circular), AND of both or one alone,
  per-head cell queues with the point limit.
- Angle engine: fenced gathers, calibration and geometry tables, azimuth and
  elevation FFTs, peaks refined by parabolic interpolation with a pipelined
  divider.
- Point output: 16-byte records two per beat, per-head rings with one entry
  kept for each frame's summary, write pointer moved after write responses.
- Scheduler: two frame slots per head with epochs and snapshots, range
  dispatch with the input-only lock, deficit-weighted round robins for the
  Doppler and angle engines with reserved shares, deadline monitors,
  engine-time counters, abort and drain that wait for every unit's busy bits.
- Memory fabric: read and write arbiters, AXI ID of client and head, 32 reads
  and 32 writes outstanding, beat-counting write arbitration with 80% for the
  cube writer, per-head address firewall, error attribution by ID.
- Control: APB4 bridge across clock domains with a toggle handshake that
  survives a reset of either domain alone, supervisor and head register pages,
  pending sets committed at frame start with per-table bank swaps and a
  configuration check, head error domains, interrupts, and a C header
  (`sw/sfr_regs.h`).
- Reference model in NumPy and SciPy, bit-accurate with a floating-point twin,
  and a top-level testbench with transceiver models, an AXI memory that checks
  the two-phase cube invariant, an APB host and a ring host.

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

- Token buckets (stream and job) are not built. Their registers are stored
  and the fabric's and scheduler's gates are always open, so review finding R1
  has no fix or test yet.
- Interference detection and tapered zeroing are not built (a taper of one
  sits in their place). The configuration check refuses `intf_enable`, and use
  case 5 is not tested.
- Order-statistic CFAR is not built. The configuration check refuses
  `range_os` and `doppler_os`.
- SECDED is not built. The RAM wrapper's error ports are tied off and
  `ECC_STATUS` reads zero.
- The coverage and formal targets (SymbiYosys proofs of the scheduler's
  progress bound and the firewall) are not built. `make pnr` has not been run.
- Timing is not closed in `make synth`. In the linked top, one detection
  path misses by 18 ps (line buffer `front_q` to the cell queue free count
  `push_line_queue_free`). It was not changed, because detection is being
  rebuilt for order-statistic CFAR. Detection timed alone misses by 374 ps on paths from the
  `sched_slot_epoch` input with its 705 ps budget.
- Arrays outside the RAM wrapper exceed the 4,096 bits that the layout flow
  accepts as flip-flops: ingest's channel-chirp metadata (64 x 71), the
  Doppler write-back beat queue (32 x 266) and the last twiddle ROM of each
  1,024-point and 512-point FFT (256 x 36 per lane).

Tests not written yet:

- Use case 2 (four heads, latency and shares over ten frames), the four-head
  peak-rate write stress of R8, and the top-level latency measurements of R10
  and R11. Use case 3 is tested with two heads for malformed markers, a
  stalled stream, SLVERR on a cube and a flooding head. DECERR, a firewall
  violation and more than two heads are not.
- The other head's latency under a fault is measured only in the flood test,
  against a run with the flooding head disabled: +52% (3,351 against 2,202
  cycles from frame end to summary). That comparison also changes the
  scheduler from one enabled head to reserved turns for two, so it does not
  isolate the fault's effect. No fair reference run exists yet.
- Three cases found by the ownership model (a frame-end marker before the
  last fence, a second frame during the first frame's last writes, both slots
  written) have no top-level test of their own.
- Point output has no unit test. Its purge, stale-epoch and error-response
  paths are exercised only as far as the top-level tests reach them.
- The Doppler engine's tile time is measured as the mean spacing of tile
  fences, which carries the memory model's response jitter. Single spacings
  reach 4,337 cycles.

- Mutant M27 (the order in which the Doppler engine's write-back contexts of
  one head take write responses) survives every test, including one with
  overlapping write-backs. It may be equivalent, which is not proved. It is
  listed in `dv/mutants/known_survivors.txt` and does not fail
  `make mutants`.

Known weaknesses of the design:

- The cube writer issues up to 16 bursts that were already queued after its
  slot's epoch changes. Memory ownership holds, because the slot stays busy
  until they complete, but the microarchitecture's tag rule says no further
  requests.
- A head whose chirps arrive faster than one per range-pipeline latency
  overflows the cube writer's chirp buffers, and the first chirp of each frame
  waits for the previous frame's range output. At 40 Msps per channel this
  does not happen. At 100 Msps per channel with four channels a frame was
  dropped for overflow.
- With 1 to 3 receive channels and many transmitters the VC write-back runs
  below four samples per cycle (about 15,100 cycles for a full tile at
  `N_rx = 1`, `N_c = 128`, `B = 8`, 7 transmitters).
- The tile height follows 16,384 samples per tile in every build, so a build
  with a smaller `TILE_SIZE` is wrong for settings whose tiles do not fit.
- While a firewall error completion is pending, the fabric grants no new
  request in that direction, and each client's requests are served in order.
  The effect on other heads' latency is not measured.
- Two virtual channels that land in the same grid lane cost the angle engine
  one extra cycle. A geometry where every pair does so would bring a 192-VC
  cell near the 200-cycle target (reasoned, not measured).
- Detection's RAMs are sized for four heads whatever `NUM_HEADS` is, and its
  line buffers total about 1.18 Mbit against the architecture's 0.96 Mbit.
- The FFT twiddle ROMs are full tables without symmetry folding.
- Engine-time counters add each job's cost at dispatch instead of counting
  engine cycles.
- The memory model accepts a gather beat that mixes VC data with range data
  not yet overwritten, and it does not check the tile fence itself.
- `rtl/ingest/sfr_ingest_head.sv` has about 850 lines, past the 600-line
  guideline. The RTL has not been run through Verible.
- The fabric testbench and the top-level testbench each have their own AXI
  memory model, both named `sfr_tb_axi_mem`, and they are not merged yet.
