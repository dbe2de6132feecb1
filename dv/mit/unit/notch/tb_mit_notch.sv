// ============================================================================
// tb_mit_notch.sv : unit testbench of the notch stage
// ============================================================================

module tb_mit_notch;
  import pa_mit_pkg::*;
  import pa_mit_notch_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int HALF_PERIOD = 1222;
  localparam int RESET_CYCLES = 8;
  localparam int FRAME_END = NOTCH_LATENCY + pa_mit_tb_notch::FRAME_CYCLES;
  localparam int RING = 16;
  localparam int WINDOW_SHIFT = 10;
  localparam int X_MAX = (1 << (STREAM_W - 1)) - 1;
  localparam real TWO_PI = 2.0 * 3.14159265358979323846;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // Lock thresholds of 0.9 and 0.8 in the unit of the mean of abs(z)^2
  localparam int LOCK_ON = 58_982;
  localparam int LOCK_OFF = 52_429;

  // A sample inside the stage, computed by the model as it leaves
  typedef struct {
    longint            entry;
    pa_mit_tb_sample_t value;
    pa_mit_notch_cfg_t cfg;
    bit                enable;
  } held_sample_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  longint cycle;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test %s still running after %0d cycles", test_name, cycle);
      finish_test();
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  pa_mit_stream_if in_stream ();
  pa_mit_stream_if out_stream ();
  pa_mit_notch_if unit ();

  pa_mit_notch dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_stream (in_stream.sink),
      .out_stream(out_stream.source),
      .unit      (unit.unit)
  );

  // The unit's own checker, bound as at the top level
  bind pa_mit_notch pa_mit_notch_check u_notch_check (.*);

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  longint unsigned   seed;
  pa_tb_rng          rng;
  pa_mit_tb_notch    model;
  int                errors;
  bit                checking;

  // ---- Settings as the unit sees them ----
  pa_mit_notch_cfg_t cfg;
  bit                port_enable;
  bit                apply_next;

  // ---- Stimulus ----
  // Amplitudes are in stream units, 1/16 of an ADC step
  longint            count;
  real               noise_sigma;
  real               tone_amplitude  [   2];
  real               tone_frequency  [   2];
  real               tone_drift;
  real               tone_phase      [   2];
  int                blank_left;
  real               blank_rate;
  int                blank_length;
  int                empty_left;
  int                gap_max;

  // ---- Samples inside, frames waiting, and an immediate load ----
  held_sample_t      held            [RING];
  int                held_head;
  int                held_size;
  longint            frame_cycles    [RING];
  int                frame_head;
  int                frame_size;
  bit                load_now;
  longint            unlock_cycle;
  longint            start_z_cycle;
  bit                changed_now;

  // ---- Counts ----
  longint            outputs_checked;
  longint            lock_changes;
  longint            windows_seen;
  longint            locked_samples;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int clip(real value);
    int level = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (level > X_MAX) return X_MAX;
    if (level < -X_MAX) return -X_MAX;
    return level;
  endfunction

  function automatic pa_mit_tb_sample_t next_sample();
    pa_mit_tb_sample_t value = '{default: 0};
    real               sum_i = noise_sigma * rng.gauss();
    real               sum_q = noise_sigma * rng.gauss();
    for (int t = 0; t < 2; t++) begin
      if (tone_amplitude[t] > 0.0) begin
        sum_i += tone_amplitude[t] * $cos(TWO_PI * tone_phase[t]);
        sum_q += tone_amplitude[t] * $sin(TWO_PI * tone_phase[t]);
      end
      tone_phase[t] += tone_frequency[t];
      tone_phase[t] -= $floor(tone_phase[t]);
    end
    tone_frequency[0] += tone_drift;
    if (blank_left == 0 && blank_rate > 0.0 && rng.uniform() < blank_rate)
      blank_left = blank_length;
    if (empty_left > 0) begin
      value.blank = 1;
      value.empty = 1;
      empty_left--;
    end else if (blank_left > 0) begin
      value.blank = 1;
      blank_left--;
    end else begin
      value.i = clip(sum_i);
      value.q = clip(sum_q);
    end
    return value;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  task automatic idle_cycles(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_stream.valid  = 1'b0;
      in_stream.apply  = 1'b0;
      in_stream.window = 1'b0;
      unit.load        = 1'b0;
    end
  endtask

  task automatic strobe();
    pa_mit_tb_sample_t        entering = next_sample();
    bit                [31:0] number = 32'(count);
    longint                   at;

    entering.apply  = apply_next && !entering.empty;
    entering.window = (number & ((32'd1 << WINDOW_SHIFT) - 1)) == ((32'd1 << WINDOW_SHIFT) - 1);

    @(negedge clk);
    at               = cycle;
    in_stream.valid  = 1'b1;
    in_stream.i      = STREAM_W'(entering.i);
    in_stream.q      = STREAM_W'(entering.q);
    in_stream.blank  = entering.blank;
    in_stream.empty  = entering.empty;
    in_stream.apply  = entering.apply;
    in_stream.window = entering.window;
    unit.load        = 1'b0;
    if (entering.apply) apply_next = 0;

    // The model takes the sample as it leaves
    held[(held_head+held_size)%RING] = '{at, entering, cfg, port_enable};
    held_size++;
    windows_seen += entering.window;
    count++;
  endtask

  task automatic run_samples(longint samples);
    repeat (samples) begin
      int gap = gap_max > STROBE_SPACING ? rng.range(STROBE_SPACING, gap_max) : STROBE_SPACING;
      idle_cycles(gap - 1);
      strobe();
    end
  endtask

  // A pause in the strobes, long enough for every frame to end
  task automatic pause(int cycles);
    idle_cycles(cycles);
  endtask

  // ---- Settings changes ----
  // The new settings are in place a cycle before the marked sample
  task automatic apply_marked(pa_mit_notch_cfg_t next_cfg, bit next_enable);
    idle_cycles(1);
    cfg              = next_cfg;
    port_enable      = next_enable;
    unit.cfg         = next_cfg;
    unit.port_enable = next_enable;
    apply_next       = 1;
  endtask

  // An immediate load in the next cycle, `after` cycles after the last
  // strobe when that is positive, or after every frame has ended
  task automatic apply_immediate(pa_mit_notch_cfg_t next_cfg, bit next_enable, int after = 0);
    idle_cycles(after > 0 ? after - 1 : FRAME_END + 2);
    @(negedge clk);
    in_stream.valid  = 1'b0;
    in_stream.apply  = 1'b0;
    in_stream.window = 1'b0;
    cfg              = next_cfg;
    port_enable      = next_enable;
    unit.cfg         = next_cfg;
    unit.port_enable = next_enable;
    unit.load        = 1'b1;
    load_now         = 1;
    apply_next       = 0;
    idle_cycles(1);
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================
  always @(posedge clk) begin
    if (checking) check_cycle();
  end

  // In each cycle: the changes of an earlier immediate load, the frames that
  // end, the sample that leaves, then an immediate load, as in the model of
  // the block
  function automatic void check_cycle();
    bit                expect_valid = 0;
    pa_mit_tb_sample_t want;

    // Changes of an immediate load
    changed_now = 0;
    if (cycle == unlock_cycle && model.live_locked) begin
      model.live_locked = 0;
      changed_now       = 1;
      lock_changes++;
    end
    if (cycle == start_z_cycle) model.live_z = model.start_z(model.load_cfg);

    // Frames ending
    while (frame_size > 0 && frame_cycles[frame_head] <= cycle) begin
      model.publish(frame_cycles[frame_head]);
      changed_now |= model.lock_changed;
      lock_changes += model.lock_changed;
      frame_head = (frame_head + 1) % RING;
      frame_size--;
    end
    locked_samples += model.live_locked;

    // Sample leaving
    if (held_size > 0 && held[held_head].entry + NOTCH_LATENCY == cycle) begin
      held_sample_t sample = held[held_head];
      want = model.take(
          sample.value,
          sample.cfg,
          sample.enable,
          sample.entry,
          model.load_cycle >= sample.entry && model.load_cycle < cycle
      );
      expect_valid = 1;
      held_head = (held_head + 1) % RING;
      held_size--;
      frame_cycles[(frame_head+frame_size)%RING] = sample.entry + FRAME_END;
      frame_size++;
    end

    // Immediate load at the end of this cycle
    if (load_now) begin
      load_now = 0;
      model.load_immediate(cfg, port_enable, cycle);
      unlock_cycle  = cycle + 1;
      start_z_cycle = cycle + 4;
    end

    // Output stream
    if (out_stream.valid !== expect_valid) begin
      fail($sformatf("out valid %b, model %b", out_stream.valid, expect_valid));
    end else if (expect_valid) begin
      outputs_checked++;
      if (out_stream.i !== STREAM_W'(want.i) || out_stream.q !== STREAM_W'(want.q) ||
          out_stream.blank !== want.blank || out_stream.empty !== want.empty ||
          out_stream.apply !== want.apply || out_stream.window !== want.window)
        fail($sformatf(
             "out (%0d, %0d) blank %b empty %b apply %b window %b, model (%0d, %0d) %b %b %b %b",
             out_stream.i,
             out_stream.q,
             out_stream.blank,
             out_stream.empty,
             out_stream.apply,
             out_stream.window,
             want.i,
             want.q,
             want.blank,
             want.empty,
             want.apply,
             want.window
             ));
    end

    // Live values and snapshot
    if (unit.z !== model.live_z || unit.locked !== model.live_locked)
      fail($sformatf(
           "live z (%0d, %0d) locked %b, model (%0d, %0d) %b",
           unit.z.re,
           unit.z.im,
           unit.locked,
           model.live_z.re,
           model.live_z.im,
           model.live_locked
           ));
    if (unit.lock_changed !== changed_now)
      fail($sformatf("lock_changed %b, model %b", unit.lock_changed, changed_now));
    if (unit.snapshot !== model.snapshot)
      fail($sformatf(
           "snapshot z (%0d, %0d) mean %0d locked %b removed %0d, model (%0d, %0d) %0d %b %0d",
           unit.snapshot.z.re,
           unit.snapshot.z.im,
           unit.snapshot.z_mean,
           unit.snapshot.locked,
           unit.snapshot.removed,
           model.snapshot.z.re,
           model.snapshot.z.im,
           model.snapshot.z_mean,
           model.snapshot.locked,
           model.snapshot.removed
           ));
  endfunction

  // ==========================================================================
  // Settings helpers
  // ==========================================================================
  function automatic pa_mit_notch_cfg_t stage_cfg(pa_mit_notch_mode_e mode, int pole, int step,
                                                  bit freeze = 0, int z_re = 0, int z_im = 0);
    pa_mit_notch_cfg_t next = '0;
    next.mode       = mode;
    next.freeze     = freeze;
    next.pole       = POLE_W'(pole);
    next.step       = STEP_W'(step);
    next.lock_on    = LOCK_W'(LOCK_ON);
    next.lock_off   = LOCK_W'(LOCK_OFF);
    next.z_start.re = Z_W'(z_re);
    next.z_start.im = Z_W'(z_im);
    return next;
  endfunction

  function automatic pa_mit_notch_cfg_t random_cfg();
    pa_mit_notch_cfg_t next = '0;
    next.mode       = pa_mit_notch_mode_e'(rng.range(0, 3));
    next.freeze     = rng.range(0, 5) == 0;
    next.pole       = POLE_W'(rng.range(MIN_POLE, MAX_POLE));
    next.step       = STEP_W'(rng.range(0, 15));
    next.lock_on    = LOCK_W'(rng.range(30_000, 65_535));
    next.lock_off   = LOCK_W'(rng.range(10_000, 60_000));
    next.z_start.re = Z_W'(rng.range(-(1 << (Z_W - 1)), (1 << (Z_W - 1)) - 1));
    next.z_start.im = Z_W'(rng.range(-(1 << (Z_W - 1)), (1 << (Z_W - 1)) - 1));
    return next;
  endfunction

  function automatic void tone(int index, real amplitude, real frequency);
    tone_amplitude[index] = amplitude;
    tone_frequency[index] = frequency;
  endfunction

  function automatic void blanking(real rate, int length);
    blank_rate   = rate;
    blank_length = length;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  // A stage in ON locks onto a tone 30 dB above the noise
  task automatic test_lock();
    noise_sigma = 64.0;
    tone(0, 2_000.0, 1.7e6 / 81.84e6);
    apply_immediate(stage_cfg(NOTCH_ON, 5, 2), 1);
    run_samples(8_184);
    if (!model.live_locked) fail("the model's stage did not lock onto the tone");
    tone(0, 0.0, 0.0);
    run_samples(3_000);
    if (model.live_locked) fail("the model's stage did not release after the tone");
  endtask

  // Large steps at s = 7 and s = 5 drive candidates past the bound, and a
  // start z outside the unit circle is scaled back
  task automatic test_bound();
    longint scaled_before = pa_mit_tb_notch::scale_backs;
    noise_sigma = 16.0;
    tone(0, 6_000.0, -3.1e6 / 81.84e6);
    apply_immediate(stage_cfg(NOTCH_ON, 7, 0, 0, 100_000, 60_000), 1);
    run_samples(4_000);
    apply_marked(stage_cfg(NOTCH_ON, 5, 0), 1);
    run_samples(4_000);
    apply_immediate(stage_cfg(NOTCH_AUTO, 5, 1, 0, -131_072, -131_072), 1);
    run_samples(2_000);
    if (pa_mit_tb_notch::scale_backs == scaled_before) fail("no candidate reached the bound");
    $display("INFO    %0d candidates scaled back", pa_mit_tb_notch::scale_backs - scaled_before);
  endtask

  // Steps from a start at z = 0 with a strong input clamp both parts of the
  // candidate, so its squared size is near 2 and the scale factor of the
  // bound is 0 (delta has its leading one at bit 31)
  task automatic test_bound_clamp();
    longint scaled_before = pa_mit_tb_notch::scale_backs;
    noise_sigma = 16.0;
    tone(0, 6_000.0, 0.01);
    for (int pole = MIN_POLE; pole <= MAX_POLE; pole += 5) begin
      apply_immediate(stage_cfg(NOTCH_ON, pole, 0), 1);
      run_samples(200);
      apply_immediate(stage_cfg(NOTCH_ON, pole, 4), 1);
      run_samples(200);
    end
    if (pa_mit_tb_notch::scale_backs == scaled_before) fail("no candidate reached the bound");
  endtask

  // Immediate loads one to nine cycles after a strobe, so that the last
  // sample is inside the stage or its frame is still running, with window
  // marks among them
  task automatic test_inflight();
    noise_sigma = 64.0;
    tone(0, 2_000.0, 1.7e6 / 81.84e6);
    apply_immediate(stage_cfg(NOTCH_ON, 5, 2), 1);
    run_samples(3_000);
    for (int after = 1; after <= 9; after++) begin
      run_samples(rng.range(300, 1_100));
      apply_immediate(stage_cfg(after % 2 ? NOTCH_ON : NOTCH_AUTO, 5, 2), 1, after);
      if (after % 3 == 0) begin
        run_samples(1);
        apply_immediate(stage_cfg(NOTCH_ON, 6, 2), 1, after);
      end
    end
    run_samples(2_000);
  endtask

  // Stages started on inputs of a few stream LSB, so that the level of f
  // is below the exponent's floor for the first samples after each start
  task automatic test_quiet();
    for (int start = 0; start < 40; start++) begin
      noise_sigma = real'(rng.range(1, 24));
      apply_immediate(stage_cfg(NOTCH_ON, rng.range(MIN_POLE, MAX_POLE), rng.range(0, 4)), 1);
      run_samples(40);
    end
  endtask

  // A locked stage carries the tone through blanking windows of about 740
  // samples, so the tone stays notched after each window
  task automatic test_blanking();
    noise_sigma = 64.0;
    tone(0, 2_000.0, -3.1e6 / 81.84e6);
    apply_immediate(stage_cfg(NOTCH_ON, 5, 2), 1);
    run_samples(6_000);
    blanking(0.0005, 740);
    run_samples(8_000);
    blanking(0.01, 30);
    run_samples(4_000);
  endtask

  // The pole shift changes in both directions on a locked stage
  task automatic test_pole();
    noise_sigma = 64.0;
    tone(0, 2_000.0, 1.7e6 / 81.84e6);
    apply_immediate(stage_cfg(NOTCH_ON, 7, 3), 1);
    run_samples(6_000);
    apply_marked(stage_cfg(NOTCH_ON, 5, 3), 1);
    run_samples(1_500);
    apply_marked(stage_cfg(NOTCH_ON, 7, 3), 1);
    run_samples(1_500);
    apply_marked(stage_cfg(NOTCH_AUTO, 2, 3), 1);
    run_samples(1_500);
    apply_marked(stage_cfg(NOTCH_AUTO, 6, 3), 1);
    run_samples(1_500);
  endtask

  // Bursts of samples with pauses between them, so each step waits in DZ
  // for the next sample, and single samples after long pauses
  task automatic test_delay();
    noise_sigma = 200.0;
    tone(0, 1_500.0, 0.05);
    apply_immediate(stage_cfg(NOTCH_ON, 4, 1), 1);
    for (int burst = 0; burst < 400; burst++) begin
      run_samples(rng.range(1, 6));
      pause(rng.range(1, 40));
    end
    gap_max = 4 * STROBE_SPACING;
    run_samples(3_000);
  endtask

  // Every mode, FREEZE, the port enable and a tone that comes and goes, with
  // lock and release through the hysteresis
  task automatic test_modes();
    noise_sigma = 64.0;
    tone(0, 2_000.0, 0.3);
    apply_immediate(stage_cfg(NOTCH_MONITOR, 5, 2), 1);
    run_samples(5_000);
    apply_marked(stage_cfg(NOTCH_AUTO, 5, 2), 1);
    run_samples(3_000);
    tone(0, 0.0, 0.3);
    run_samples(3_000);
    tone(0, 2_000.0, -0.2);
    run_samples(5_000);
    apply_marked(stage_cfg(NOTCH_AUTO, 5, 2, 1, 30_000, -40_000), 1);
    run_samples(1_000);
    apply_marked(stage_cfg(NOTCH_OFF, 5, 2), 1);
    run_samples(1_000);
    apply_marked(stage_cfg(NOTCH_ON, 6, 2), 1);
    run_samples(2_000);
    apply_marked(stage_cfg(NOTCH_ON, 6, 2), 0);
    run_samples(500);
    apply_marked(stage_cfg(NOTCH_AUTO, 3, 2), 1);
    run_samples(3_000);
  endtask

  // Two tones and a drifting tone, with a second immediate load and empty
  // samples after it, as the delay line gives them
  task automatic test_tones();
    noise_sigma = 64.0;
    tone(0, 2_000.0, 1.7e6 / 81.84e6);
    tone(1, 1_000.0, -0.6e6 / 81.84e6);
    apply_immediate(stage_cfg(NOTCH_ON, 6, 2), 1);
    run_samples(6_000);
    tone(1, 0.0, 0.0);
    tone_drift = 100.0e3 / 1.0e-3 / 81.84e6 / 81.84e6;
    run_samples(6_000);
    tone_drift = 0.0;
    apply_immediate(stage_cfg(NOTCH_AUTO, 6, 2), 1);
    empty_left = DELAY_SAMPLES;
    run_samples(4_000);
  endtask

  // Everything at random
  task automatic test_random();
    gap_max = 3 * STROBE_SPACING;
    for (int burst = 0; burst < 8; burst++) begin
      noise_sigma = rng.range(1, 600);
      tone(0, rng.range(0, 2) == 0 ? 0.0 : real'(rng.range(100, 20_000)), rng.uniform() - 0.5);
      tone(1, rng.range(0, 2) == 0 ? 0.0 : real'(rng.range(100, 5_000)), rng.uniform() - 0.5);
      blanking(0.0002 * rng.range(0, 10), rng.range(1, 900));
      apply_immediate(random_cfg(), rng.range(0, 5) != 0);
      if (rng.range(0, 1) == 0) empty_left = rng.range(1, DELAY_SAMPLES);
      run_samples(rng.range(300, 2_000));
      for (int change = 0; change < 3; change++) begin
        apply_marked(random_cfg(), rng.range(0, 5) != 0);
        run_samples(rng.range(50, 1_000));
        if (rng.range(0, 3) == 0) pause(rng.range(1, 30));
      end
    end
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  task automatic run_test(string name);
    case (name)
      "lock": test_lock();
      "bound": test_bound();
      "bound_clamp": test_bound_clamp();
      "inflight": test_inflight();
      "blanking": test_blanking();
      "pole": test_pole();
      "delay": test_delay();
      "modes": test_modes();
      "tones": test_tones();
      "random": test_random();
      "quiet": test_quiet();
      default: fail($sformatf("no test named %s", name));
    endcase
    idle_cycles(FRAME_END + 2);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lock";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("INFO    test %s seed %0d", test_name, seed);
    rng             = new(seed);
    model           = new();
    errors          = 0;
    checking        = 0;
    count           = 0;
    noise_sigma     = 64.0;
    tone_amplitude  = '{0.0, 0.0};
    tone_frequency  = '{0.0, 0.0};
    tone_phase      = '{0.0, 0.0};
    tone_drift      = 0.0;
    blank_left      = 0;
    empty_left      = 0;
    gap_max         = STROBE_SPACING;
    apply_next      = 0;
    held_head       = 0;
    held_size       = 0;
    frame_head      = 0;
    frame_size      = 0;
    load_now        = 0;
    unlock_cycle    = -1;
    start_z_cycle   = -1;
    changed_now     = 0;
    outputs_checked = 0;
    lock_changes    = 0;
    windows_seen    = 0;
    locked_samples  = 0;
    blanking(0.0, 1);

    // Reset with the reset settings, whose pole is the smallest
    cfg              = '0;
    cfg.pole         = POLE_W'(MIN_POLE);
    port_enable      = 0;
    rst_n            = 1'b0;
    in_stream.valid  = 1'b0;
    in_stream.i      = '0;
    in_stream.q      = '0;
    in_stream.blank  = 1'b0;
    in_stream.empty  = 1'b0;
    in_stream.apply  = 1'b0;
    in_stream.window = 1'b0;
    unit.cfg         = cfg;
    unit.port_enable = 1'b0;
    unit.load        = 1'b0;
    model.reset(cfg);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    checking = 1;

    run_test(test_name);
    finish_test();
  end

  task automatic finish_test();
    $display("INFO    %0d outputs compared, %0d lock changes, %0d samples locked, %0d windows",
             outputs_checked, lock_changes, locked_samples, windows_seen);
    $display("INFO    %0d cycles simulated", cycle);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

endmodule
