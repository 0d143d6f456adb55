// Testbench radar head transceiver

// Loop indices and counts are plain ints wider than the arrays they index.
/* verilator lint_off UNUSEDSIGNAL */

module sfr_tb_sensor
  import sfr_pkg::*;
#(
  parameter int HEAD = 0
) (
  input  logic         clk,
  input  logic         rst_n,
  output logic [127:0] tdata,
  output logic [3:0]   tuser,
  output logic         tlast,
  output logic         tvalid,
  input  logic         tready
);

  localparam real CLOCK_MHZ = 425.0;
  localparam real TWO_PI    = 6.283185307179586;
  localparam int  MAX_TARGETS = 16;
  localparam int  MAX_TRAINS  = 4;
  localparam real PASSBAND    = 0.4;
  localparam int  MAX_SAMPLES = RANGE_FFT_MAX;

  // Scene
  int  n_samples;
  int  n_chirps;
  int  n_rx;
  int  n_tx;
  int  n_bands;
  int  n_frames;
  int  n_az;
  int  n_el;
  int  n_targets;
  int  gap_percent;
  int  frame_gap;
  int  link_error_beat;
  int  fault_frame;
  int  fault_kind;
  int  fault_beat;
  int  fault_value;
  real rate_msps;
  real amplitude;
  real noise_rms;
  int  tx_band [TX_MAX];
  int  rx_col [RX_MAX];
  int  rx_row [RX_MAX];
  int  tx_col [TX_MAX];
  int  tx_row [TX_MAX];
  real tgt_range [MAX_TARGETS];
  real tgt_doppler [MAX_TARGETS];
  real tgt_az [MAX_TARGETS];
  real tgt_el [MAX_TARGETS];
  real tgt_amp [MAX_TARGETS];

  // Foreign chirp trains and the noise seed, both optional
  int  n_trains;
  int  noise_seed;
  int  train_frame [MAX_TRAINS];
  real train_time [MAX_TRAINS];
  real train_period [MAX_TRAINS];
  int  train_count [MAX_TRAINS];
  real train_sweep [MAX_TRAINS];
  real train_amp [MAX_TRAINS];
  real train_az [MAX_TRAINS];
  real train_phase [MAX_TRAINS];

  // Stream faults of one frame, by beat index inside the frame
  localparam int FAULT_NONE        = 0;
  localparam int FAULT_CHIRP_START = 1;
  localparam int FAULT_SHORT_CHIRP = 2;
  localparam int FAULT_LINK_ERROR  = 3;
  localparam int FAULT_STALL       = 4;

  // Per-chirp synthesis state
  real range_re [MAX_TARGETS][MAX_SAMPLES];
  real range_im [MAX_TARGETS][MAX_SAMPLES];
  real coef_re [MAX_TARGETS][RX_MAX];
  real coef_im [MAX_TARGETS][RX_MAX];

  longint unsigned cycle;
  longint unsigned beats_sent;
  bit              aborted;
  int              log_file;
  real             spare_normal;
  bit              spare_valid;
  longint unsigned seed_state;
  bit              own_random;
  longint unsigned random_seed;
  longint unsigned random_state;
  int unsigned     run_count;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    cycle = 0;
    beats_sent = 0;
    spare_valid = 1'b0;
    run_count = 0;
    own_random = $value$plusargs("sensor_seed=%d", random_seed);
  end

  // Draw 32 bits from the scene's own generator (splitmix64)
  function automatic int unsigned seeded_bits();
    longint unsigned mixed;
    seed_state += 64'h9e3779b97f4a7c15;
    mixed = seed_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58476d1ce4e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d049bb133111eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  // Draw 32 random bits. With +sensor_seed every head draws from its own generator, restarted
  // for each scene, so one head's samples and pacing never depend on another head's traffic.
  function automatic int unsigned draw();
    longint unsigned z;
    if (!own_random) return $urandom;
    random_state += 64'h9e37_79b9_7f4a_7c15;
    z = random_state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return 32'(z ^ (z >> 31));
  endfunction

  // Draw a uniform value in (0, 1]. A scene seed uses a generator of its own for the noise,
  // so the testbench's other random streams stay as they are.
  function automatic real uniform();
    int unsigned bits;
    bits = (noise_seed >= 0) ? seeded_bits() : draw();
    return (real'(bits) + 1.0) / 4294967296.0;
  endfunction

  // Draw a standard normal value (Box-Muller)
  function automatic real normal();
    real radius;
    real angle;
    if (spare_valid) begin
      spare_valid = 1'b0;
      return spare_normal;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = TWO_PI * uniform();
    spare_normal = radius * $sin(angle);
    spare_valid = 1'b1;
    return radius * $cos(angle);
  endfunction

  function automatic logic [15:0] quantize(input real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) rounded = 32767.0;
    if (rounded < -32768.0) rounded = -32768.0;
    return 16'($rtoi(rounded));
  endfunction

  // Read the scene file written by the test generator
  task automatic load_scene(input string path, output bit ok);
    int fd;
    string key;
    int code;
    int fields;
    int expected;
    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("SENSOR %0d ERROR: cannot open %s", HEAD, path);
      return;
    end
    fields = 0;
    code = $fscanf(fd, "%s %d %d %d %d %d", key, n_samples, n_chirps, n_rx, n_tx, n_bands);
    fields += code;
    code = $fscanf(fd, "%s %d %d %d %d", key, n_frames, gap_percent, frame_gap, link_error_beat);
    fields += code;
    code = $fscanf(fd, "%s %d %d %d %d", key, fault_frame, fault_kind, fault_beat, fault_value);
    fields += code;
    code = $fscanf(fd, "%s %f %f %f", key, rate_msps, amplitude, noise_rms);
    fields += code;
    code = $fscanf(fd, "%s %d %d", key, n_az, n_el);
    fields += code;
    for (int t = 0; t < n_tx; t++) begin
      code = $fscanf(fd, "%s %d %d %d", key, tx_band[t], tx_col[t], tx_row[t]);
      fields += code;
    end
    for (int r = 0; r < n_rx; r++) begin
      code = $fscanf(fd, "%s %d %d", key, rx_col[r], rx_row[r]);
      fields += code;
    end
    code = $fscanf(fd, "%s %d", key, n_targets);
    fields += code;
    for (int k = 0; k < n_targets; k++) begin
      code = $fscanf(fd, "%s %f %f %f %f %f", key, tgt_range[k], tgt_doppler[k], tgt_az[k],
                     tgt_el[k], tgt_amp[k]);
      fields += code;
    end
    expected = 6 + 5 + 5 + 4 + 3 + 4 * n_tx + 3 * n_rx + 2 + 6 * n_targets;

    // read the optional seed and foreign chirp lines up to the end line
    n_trains = 0;
    noise_seed = -1;
    code = $fscanf(fd, "%s", key);
    while (code == 1 && key != "end") begin
      if (key == "seed") begin
        code = $fscanf(fd, "%d", noise_seed);
        expected += 1;
      end else if (key == "foreign" && n_trains < MAX_TRAINS) begin
        code = $fscanf(fd, "%d %f %f %d %f %f %f %f", train_frame[n_trains],
                       train_time[n_trains], train_period[n_trains], train_count[n_trains],
                       train_sweep[n_trains], train_amp[n_trains], train_az[n_trains],
                       train_phase[n_trains]);
        expected += 8;
        n_trains++;
      end else begin
        code = 0;
      end
      fields += code;
      code = $fscanf(fd, "%s", key);
    end
    $fclose(fd);
    if (key != "end" || fields != expected || n_targets > MAX_TARGETS
        || n_samples > MAX_SAMPLES) begin
      $display("SENSOR %0d ERROR: malformed scene %s (last token %s)", HEAD, path, key);
      return;
    end
    ok = 1'b1;
  endtask

  // Range phasors of every target
  function automatic void prepare_range();
    for (int k = 0; k < n_targets; k++) begin
      for (int n = 0; n < n_samples; n++) begin
        real phase;
        phase = TWO_PI * tgt_range[k] * real'(n) / real'(n_samples);
        range_re[k][n] = $cos(phase);
        range_im[k][n] = $sin(phase);
      end
    end
  endfunction

  // Sum the transmitters' DDMA codes and the array phases for one chirp
  function automatic void prepare_chirp(input int chirp);
    for (int k = 0; k < n_targets; k++) begin
      for (int r = 0; r < n_rx; r++) begin
        real sum_re;
        real sum_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int t = 0; t < n_tx; t++) begin
          real phase;
          phase = TWO_PI * (real'(tx_band[t]) * real'(chirp) / real'(n_bands)
                  + tgt_doppler[k] * real'(chirp) / real'(n_chirps)
                  + tgt_az[k] * real'(tx_col[t] + rx_col[r]) / real'(n_az)
                  + tgt_el[k] * real'(tx_row[t] + rx_row[r]) / real'(n_el));
          sum_re += $cos(phase);
          sum_im += $sin(phase);
        end
        coef_re[k][r] = amplitude * tgt_amp[k] * sum_re;
        coef_im[k][r] = amplitude * tgt_amp[k] * sum_im;
      end
    end
  endfunction

  // Receiver anti-alias response at a beat frequency in cycles per sample
  function automatic real band_gain(input real freq);
    real f;
    f = (freq < 0.0) ? -freq : freq;
    if (f <= PASSBAND) return 1.0;
    if (f >= 0.5) return 0.0;
    return 0.5 + 0.5 * $cos(TWO_PI * 0.5 * (f - PASSBAND) / (0.5 - PASSBAND));
  endfunction

  // Add the beat of the foreign chirps against ours at frame sample time t. The chirps of a
  // frame are taken as back to back, so a crossing at a chirp's end runs on into the next.
  function automatic void add_foreign(input int frame, input int rx, input real t,
                                      inout real sum_re, inout real sum_im);
    for (int i = 0; i < n_trains; i++) begin
      real k;
      real dt;
      real gain;
      real phase;
      if (train_frame[i] >= 0 && train_frame[i] != frame) continue;
      k = $floor((t - train_time[i]) / train_period[i] + 0.5);
      if (k < 0.0) k = 0.0;
      if (k > real'(train_count[i] - 1)) k = real'(train_count[i] - 1);
      dt = t - (train_time[i] + k * train_period[i]);
      gain = band_gain(train_sweep[i] * dt);
      if (gain == 0.0) continue;
      phase = TWO_PI * 0.5 * train_sweep[i] * dt * dt + train_phase[i]
              + TWO_PI * train_az[i] * real'(rx_col[rx]) / real'(n_az);
      sum_re += train_amp[i] * gain * $cos(phase);
      sum_im += train_amp[i] * gain * $sin(phase);
    end
  endfunction

  function automatic logic [127:0] make_beat(input int frame, input int chirp, input int rx,
                                             input int first_sample);
    logic [127:0] beat;
    for (int lane = 0; lane < LANES; lane++) begin
      real sum_re;
      real sum_im;
      int n;
      n = first_sample + lane;
      sum_re = 0.0;
      sum_im = 0.0;
      for (int k = 0; k < n_targets; k++) begin
        sum_re += coef_re[k][rx] * range_re[k][n] - coef_im[k][rx] * range_im[k][n];
        sum_im += coef_re[k][rx] * range_im[k][n] + coef_im[k][rx] * range_re[k][n];
      end
      if (n_trains > 0) add_foreign(frame, rx, real'(chirp * n_samples + n), sum_re, sum_im);
      if (noise_rms > 0.0) begin
        sum_re += noise_rms * normal();
        sum_im += noise_rms * normal();
      end
      beat[32*lane +: 16] = quantize(sum_re);
      beat[32*lane + 16 +: 16] = quantize(sum_im);
    end
    return beat;
  endfunction

  // Present one beat and wait for its handshake
  task automatic send(input logic [127:0] data, input logic [3:0] user, input logic last);
    tdata  <= data;
    tuser  <= user;
    tlast  <= last;
    tvalid <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        tvalid <= 1'b0;
        return;
      end
    end while (!tready);
    beats_sent++;
    $fdisplay(log_file, "%h %h %h", user, last, data);
  endtask

  // Drive a scene's frames, paced at the scene's sample rate
  task automatic run(input string scene_path, input string log_path);
    bit ok;
    real interval;
    real next_time;
    int beats_per_rx;
    load_scene(scene_path, ok);
    if (!ok) return;
    log_file = $fopen(log_path, "w");
    aborted = 1'b0;

    // a scene seed makes the noise repeat exactly from scene to scene and head to head
    if (noise_seed >= 0) begin
      seed_state = 64'(noise_seed);
      spare_valid = 1'b0;
    end
    if (own_random) begin
      random_state = random_seed * 64'd1000003 + 64'(HEAD) * 64'd7919 + 64'(run_count);
      spare_valid = 1'b0;
    end
    run_count++;
    prepare_range();
    beats_per_rx = n_samples / LANES;
    interval = (rate_msps > 0.0) ? CLOCK_MHZ * LANES / (rate_msps * real'(n_rx)) : 0.0;

    // Start between rising edges. A run that begins in the time slot of a rising edge, right
    // after the previous run, can see that edge again in its first handshake and lose the beat.
    @(negedge clk);
    next_time = real'(cycle);
    $display("%t SENSOR %0d: %0d frames of %0d chirps x %0d RX x %0d samples, %0.2f cycles per beat",
             $time, HEAD, n_frames, n_chirps, n_rx, n_samples, interval);
    for (int frame = 0; frame < n_frames && !aborted; frame++) begin
      for (int chirp = 0; chirp < n_chirps && !aborted; chirp++) begin
        prepare_chirp(chirp);
        for (int rx = 0; rx < n_rx && !aborted; rx++) begin
          bit cut;
          cut = 1'b0;
          for (int beat = 0; beat < beats_per_rx && !aborted && !cut; beat++) begin
            logic [3:0] user;
            logic last;
            logic [127:0] data;
            int index;
            bit faulty;
            data = make_beat(frame, chirp, rx, beat * LANES);
            index = (chirp * n_rx + rx) * beats_per_rx + beat;
            faulty = (fault_kind != FAULT_NONE && frame == fault_frame && index == fault_beat);
            user[0] = (chirp == 0 && rx == 0 && beat == 0);
            user[1] = (rx == 0 && beat == 0);
            user[2] = (chirp == n_chirps - 1 && rx == n_rx - 1 && beat == beats_per_rx - 1);
            user[3] = (frame == 0 && index == link_error_beat);
            last = (rx == n_rx - 1 && beat == beats_per_rx - 1);

            // apply the scene's fault: a flipped chirp start, a chirp cut short after this
            // beat, a link error flag, or a silent stream before this beat
            if (faulty) begin
              $display("%t SENSOR %0d: fault %0d at beat %0d of frame %0d", $time, HEAD,
                       fault_kind, index, frame);
              case (fault_kind)
                FAULT_CHIRP_START: user[1] = !user[1];
                FAULT_SHORT_CHIRP: begin
                  last = 1'b1;
                  cut = 1'b1;
                end
                FAULT_LINK_ERROR: user[3] = 1'b1;
                FAULT_STALL: begin
                  tvalid <= 1'b0;
                  repeat (fault_value) @(posedge clk);
                  next_time = real'(cycle);
                end
                default: ;
              endcase
            end

            // pace to the sample rate and add random idle cycles
            while (real'(cycle) < next_time) begin
              tvalid <= 1'b0;
              @(posedge clk);
            end
            if (gap_percent > 0 && (draw() % 100) < gap_percent) begin
              tvalid <= 1'b0;
              repeat (1 + draw() % 4) @(posedge clk);
            end
            next_time += interval;
            send(data, user, last);
          end
        end
      end
      if (!aborted) begin
        // A TVALID drop and the next frame's first beat in one time step lose
        // that beat in Verilator, so TVALID drops only for a real gap
        if (frame_gap > 0) begin
          tvalid <= 1'b0;
          repeat (frame_gap) @(posedge clk);
        end
        next_time = real'(cycle);
      end
    end
    tvalid <= 1'b0;
    $fclose(log_file);
    $display("%t SENSOR %0d: %s after %0d beats", $time, HEAD, aborted ? "aborted" : "done",
             beats_sent);
  endtask

endmodule

/* verilator lint_on UNUSEDSIGNAL */
