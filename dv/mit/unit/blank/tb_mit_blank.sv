// ============================================================================
// tb_mit_blank.sv : unit testbench of the pulse blanker
// ============================================================================

module tb_mit_blank;
  import pa_mit_pkg::*;
  import pa_mit_blank_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int HALF_PERIOD = 1222;
  localparam int RESET_CYCLES = 8;
  localparam int DECIDE_CYCLES = 3;
  localparam int OUTPUT_CYCLES = BLANK_LATENCY;
  localparam int RING = 16;
  localparam int WINDOW_SHIFT = 10;
  localparam int CODE_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int CODE_MIN = -(1 << (ADC_W - 1));
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    longint            cycle;
    pa_mit_tb_sample_t value;
  } expected_output_t;

  typedef struct {
    longint            cycle;
    pa_mit_blank_fig_t snapshot;
  } expected_snapshot_t;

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
  pa_mit_stream_if #(.WIDTH(ADC_W)) in_stream ();
  pa_mit_stream_if out_stream ();
  pa_mit_blank_if unit ();

  pa_mit_blank dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_stream (in_stream.sink),
      .out_stream(out_stream.source),
      .unit      (unit.unit)
  );

  // The unit's own checker, bound as at the top level
  bind pa_mit_blank pa_mit_blank_check u_blank_check (.*);

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  longint unsigned    seed;
  pa_tb_rng           rng;
  pa_mit_tb_blank     model;
  int                 errors;
  bit                 checking;

  // ---- Settings as the unit sees them ----
  pa_mit_blank_cfg_t  cfg;
  bit                 port_enable;
  bit                 apply_next;
  longint             last_apply;

  // ---- Stimulus ----
  longint             count;
  real                noise_sigma;
  real                tone_amplitude;
  real                tone_frequency;
  longint             tone_start;
  longint             tone_stop;
  real                pulse_rate;
  real                pulse_amplitude;
  int                 pulse_min;
  int                 pulse_max;
  int                 pulse_left;
  int                 gap_max;

  // ---- Expectations ----
  expected_output_t   outputs         [RING];
  int                 output_head;
  int                 output_size;
  longint             run_end_cycles  [RING];
  int                 run_end_head;
  int                 run_end_size;
  expected_snapshot_t snapshots       [RING];
  int                 snapshot_head;
  int                 snapshot_size;
  pa_mit_blank_fig_t  snapshot_now;

  // ---- Counts ----
  longint             outputs_checked;
  longint             blanked_seen;
  longint             run_ends_seen;
  longint             windows_seen;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int clip(real value);
    int level = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (level > CODE_MAX) return CODE_MAX;
    if (level < CODE_MIN) return CODE_MIN;
    return level;
  endfunction

  function automatic void next_codes(output int code_i, output int code_q);
    real two_pi = 2.0 * 3.14159265358979323846;
    real sum_i = noise_sigma * rng.gauss();
    real sum_q = noise_sigma * rng.gauss();
    if (tone_amplitude > 0.0 && count >= tone_start && count < tone_stop) begin
      real angle = two_pi * tone_frequency * real'(count - tone_start);
      sum_i += tone_amplitude * $cos(angle);
      sum_q += tone_amplitude * $sin(angle);
    end
    if (pulse_left == 0 && pulse_rate > 0.0 && rng.uniform() < pulse_rate)
      pulse_left = rng.range(pulse_min, pulse_max);
    if (pulse_left > 0) begin
      real angle = two_pi * rng.uniform();
      sum_i += pulse_amplitude * $cos(angle);
      sum_q += pulse_amplitude * $sin(angle);
      pulse_left--;
    end
    code_i = clip(sum_i);
    code_q = clip(sum_q);
  endfunction

  function automatic pa_mit_port_cfg_t pending_port();
    pa_mit_port_cfg_t port = '0;
    port.enable = port_enable;
    port.blank  = cfg;
    return port;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Inputs change on the falling edge, so a strobe driven there belongs to
  // the cycle that the next rising edge ends.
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
    pa_mit_tb_sample_t        entering = '{default: 0};
    pa_mit_tb_sample_t        leaving;
    int                       code_i;
    int                       code_q;
    bit                [31:0] number = 32'(count);
    longint                   at;

    next_codes(code_i, code_q);
    entering.i      = code_i;
    entering.q      = code_q;
    entering.apply  = apply_next;
    entering.window = (number & ((32'd1 << WINDOW_SHIFT) - 1)) == ((32'd1 << WINDOW_SHIFT) - 1);

    @(negedge clk);
    at               = cycle;
    in_stream.valid  = 1'b1;
    in_stream.i      = ADC_W'(code_i);
    in_stream.q      = ADC_W'(code_q);
    in_stream.blank  = 1'b0;
    in_stream.empty  = 1'b0;
    in_stream.apply  = entering.apply;
    in_stream.window = entering.window;
    unit.load        = 1'b0;
    if (apply_next) last_apply = count;
    apply_next = 0;

    // Model
    model.take_input(entering, cfg, port_enable);
    if (model.run_ended) push_run_end(at + DECIDE_CYCLES);
    leaving = model.take_output(pending_port());
    if (entering.window) model.publish_input();
    if (entering.window || leaving.window) push_snapshot(at + OUTPUT_CYCLES);
    push_output(at + OUTPUT_CYCLES, leaving);
    count++;
  endtask

  // Strobes at regular or random spacing, never closer than the stream allows
  task automatic run_samples(longint samples);
    repeat (samples) begin
      int gap = gap_max > STROBE_SPACING ? rng.range(STROBE_SPACING, gap_max) : STROBE_SPACING;
      idle_cycles(gap - 1);
      strobe();
    end
  endtask

  // ---- Settings changes ----
  // A marked change waits until the previous mark has left the delay line,
  // as the control unit's busy rule makes it. The new settings are in place a
  // cycle before the marked sample.
  task automatic apply_marked(pa_mit_blank_cfg_t next_cfg, bit next_enable);
    while (count - last_apply <= DELAY_DEPTH) run_samples(1);
    idle_cycles(1);
    cfg              = next_cfg;
    port_enable      = next_enable;
    unit.cfg         = next_cfg;
    unit.port_enable = next_enable;
    apply_next       = 1;
  endtask

  // An immediate load, given while no sample is inside the unit
  task automatic apply_immediate(pa_mit_blank_cfg_t next_cfg, bit next_enable);
    idle_cycles(OUTPUT_CYCLES + 2);
    @(negedge clk);
    in_stream.valid  = 1'b0;
    cfg              = next_cfg;
    port_enable      = next_enable;
    unit.cfg         = next_cfg;
    unit.port_enable = next_enable;
    unit.load        = 1'b1;
    model.load_input(cfg, port_enable, 1);
    model.load_output(cfg, port_enable, 1);
    model.empty_line();
    apply_next = 0;
    last_apply = count - DELAY_DEPTH - 1;
    idle_cycles(1);
  endtask

  // ==========================================================================
  // Expectations
  // ==========================================================================
  function automatic void push_output(longint at, pa_mit_tb_sample_t value);
    int slot = (output_head + output_size) % RING;
    outputs[slot].cycle = at;
    outputs[slot].value = value;
    output_size++;
  endfunction

  function automatic void push_run_end(longint at);
    run_end_cycles[(run_end_head+run_end_size)%RING] = at;
    run_end_size++;
  endfunction

  function automatic void push_snapshot(longint at);
    int slot = (snapshot_head + snapshot_size) % RING;
    snapshots[slot].cycle    = at;
    snapshots[slot].snapshot = model.snapshot;
    snapshot_size++;
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================
  always @(posedge clk) begin
    if (checking) check_cycle();
  end

  function automatic void check_cycle();
    bit expect_valid = output_size > 0 && outputs[output_head].cycle == cycle;
    bit expect_run_end = run_end_size > 0 && run_end_cycles[run_end_head] == cycle;

    // Output stream
    if (out_stream.valid !== expect_valid) begin
      fail($sformatf("out valid %b, model %b", out_stream.valid, expect_valid));
    end else if (expect_valid) begin
      pa_mit_tb_sample_t want = outputs[output_head].value;
      outputs_checked++;
      blanked_seen += want.blank && !want.empty;
      if (out_stream.i !== STREAM_W'(want.i) || out_stream.q !== STREAM_W'(want.q) ||
          out_stream.blank !== want.blank || out_stream.empty !== want.empty ||
          out_stream.apply !== want.apply || out_stream.window !== want.window)
        fail($sformatf(
             "sample %0d out (%0d, %0d) blank %b empty %b apply %b window %b, model (%0d, %0d) %b %b %b %b",
             count - 1,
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
    if (expect_valid) begin
      output_head = (output_head + 1) % RING;
      output_size--;
    end

    // Run limit
    if (unit.run_ended !== expect_run_end)
      fail($sformatf("run_ended %b, model %b", unit.run_ended, expect_run_end));
    if (expect_run_end) begin
      run_ends_seen++;
      run_end_head = (run_end_head + 1) % RING;
      run_end_size--;
    end

    // Snapshot
    while (snapshot_size > 0 && snapshots[snapshot_head].cycle <= cycle) begin
      snapshot_now  = snapshots[snapshot_head].snapshot;
      snapshot_head = (snapshot_head + 1) % RING;
      snapshot_size--;
      windows_seen++;
    end
    if (unit.snapshot !== snapshot_now)
      fail($sformatf(
           "snapshot over %0d blanked %0d pulses %0d full %0d power %0d, model %0d %0d %0d %0d %0d",
           unit.snapshot.over,
           unit.snapshot.blanked,
           unit.snapshot.pulses,
           unit.snapshot.full_scale,
           unit.snapshot.power,
           snapshot_now.over,
           snapshot_now.blanked,
           snapshot_now.pulses,
           snapshot_now.full_scale,
           snapshot_now.power
           ));
  endfunction

  // ==========================================================================
  // Settings helpers
  // ==========================================================================
  function automatic pa_mit_blank_cfg_t fixed_cfg(int threshold, int pre, int hold);
    pa_mit_blank_cfg_t next = '0;
    next.enable    = 1;
    next.threshold = ENV_W'(threshold);
    next.pre       = PRE_W'(pre);
    next.hold      = HOLD_W'(hold);
    return next;
  endfunction

  function automatic pa_mit_blank_cfg_t adaptive_cfg(int factor, int mean_start, int shift, int pre,
                                                     int hold, int run_limit);
    pa_mit_blank_cfg_t next = '0;
    next.enable     = 1;
    next.adaptive   = 1;
    next.factor     = FACTOR_W'(factor);
    next.mean_start = ENV_W'(mean_start);
    next.mean_shift = MEAN_SHIFT_W'(shift);
    next.pre        = PRE_W'(pre);
    next.hold       = HOLD_W'(hold);
    next.run_limit  = RUN_W'(run_limit);
    return next;
  endfunction

  function automatic pa_mit_blank_cfg_t random_cfg();
    pa_mit_blank_cfg_t next = '0;
    next.enable     = rng.range(0, 7) != 0;
    next.adaptive   = rng.range(0, 1);
    next.threshold  = ENV_W'(rng.range(20, 400));
    next.factor     = FACTOR_W'(rng.range(16, 255));
    next.mean_start = ENV_W'(rng.range(0, 60));
    next.mean_shift = MEAN_SHIFT_W'(rng.range(0, 12));
    next.pre        = PRE_W'(rng.range(0, 3) == 0 ? 127 : rng.range(0, 127));
    next.hold       = HOLD_W'(rng.range(0, 3) == 0 ? rng.range(0, 4095) : rng.range(0, 60));
    next.run_limit  = RUN_W'(rng.range(0, 2) == 0 ? 0 : rng.range(1, 400));
    return next;
  endfunction

  function automatic void pulses(real rate, real amplitude, int shortest, int longest);
    pulse_rate      = rate;
    pulse_amplitude = amplitude;
    pulse_min       = shortest;
    pulse_max       = longest;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Blank rule with no pre- or post-blanking: only over samples are blanked
  task automatic test_zero();
    pulses(0.01, 300.0, 1, 6);
    apply_immediate(fixed_cfg(120, 0, 0), 1);
    run_samples(12_000);
    apply_marked(fixed_cfg(60, 0, 0), 1);
    run_samples(8_000);
  endtask

  // P and H at their maxima, with pulses far enough apart that every window
  // ends: 127 samples before and 4,095 after each pulse are blanked
  task automatic test_maxima();
    pulses(0.0002, 300.0, 1, 3);
    apply_immediate(fixed_cfg(120, 127, 4095), 1);
    run_samples(30_000);
    apply_marked(fixed_cfg(120, 127, 0), 1);
    run_samples(3_000);
    apply_marked(fixed_cfg(120, 0, 4095), 1);
    run_samples(10_000);
  endtask

  // A steady tone under the adaptive threshold: the run reaches L, the
  // escape lets the mean rise above the tone, and blanking resumes
  task automatic test_run_limit();
    noise_sigma    = 4.0;
    tone_amplitude = 116.0;
    tone_frequency = 0.0208;
    tone_start     = 3_000;
    tone_stop      = 40_000;
    pulses(0.0005, 400.0, 2, 8);
    apply_immediate(adaptive_cfg(64, 4, 6, 16, 55, 2_000), 1);
    run_samples(16_000);
    if (run_ends_seen == 0) fail("no run reached its limit under the tone");
    apply_marked(adaptive_cfg(64, 4, 4, 16, 55, 0), 1);
    run_samples(4_000);
  endtask

  // The end of an escape at half the threshold. A tone whose envelope
  // ripples across the threshold keeps an escape going, and blanking comes
  // back only once the envelope is at most half the threshold.
  task automatic test_escape();
    pa_mit_blank_cfg_t next = fixed_cfg(200, 8, 10);
    longint            ends_before;
    longint            blanked_before;
    next.run_limit = RUN_W'(1_000);
    noise_sigma    = 1.0;
    tone_frequency = 0.0208;
    tone_start     = 0;
    tone_stop      = 1 << 30;

    // Tone well over the threshold until the run reaches L
    tone_amplitude = 300.0;
    apply_immediate(next, 1);
    run_samples(1_500);
    if (run_ends_seen != 1) fail($sformatf("%0d runs ended under the tone, want 1", run_ends_seen));

    // Envelope from 190 to 212, across the threshold and over half of it
    tone_amplitude = 190.0;
    ends_before    = run_ends_seen;
    blanked_before = blanked_seen;
    run_samples(3_000);
    if (run_ends_seen != ends_before || blanked_seen != blanked_before)
      fail("the escape ended while the envelope was over half the threshold");

    // Envelope below half the threshold ends the escape, and pulses blank
    tone_amplitude = 80.0;
    pulses(0.002, 400.0, 2, 6);
    blanked_before = blanked_seen;
    run_samples(3_000);
    if (blanked_seen == blanked_before) fail("no pulse blanked after the escape");

    // The rippling tone starts new runs once no escape holds it
    pulses(0.0, 0.0, 1, 1);
    tone_amplitude = 190.0;
    ends_before    = run_ends_seen;
    run_samples(3_000);
    if (run_ends_seen == ends_before) fail("no run reached its limit under the rippling tone");

    // Adaptive threshold from a low mean: the escape lasts until the mean
    // reaches half the envelope, so the ripple starts no second run
    tone_amplitude = 300.0;
    apply_immediate(adaptive_cfg(64, 40, 6, 8, 10, 1_000), 1);
    ends_before = run_ends_seen;
    run_samples(4_000);
    if (run_ends_seen != ends_before + 1)
      fail($sformatf(
           "%0d runs ended under the adaptive threshold, want 1", run_ends_seen - ends_before));
  endtask

  // Fixed threshold with marked changes of the threshold, P, H and enable
  task automatic test_fixed();
    pulses(0.003, 250.0, 1, 40);
    apply_immediate(fixed_cfg(150, 10, 30), 1);
    run_samples(5_000);
    for (int change = 0; change < 12; change++) begin
      pa_mit_blank_cfg_t next = fixed_cfg(rng.range(60, 400), rng.range(0, 127), rng.range(0, 300));
      apply_marked(next, change % 5 != 4);
      run_samples(rng.range(200, 1_500));
    end
  endtask

  // Adaptive threshold with pulses, marked changes and irregular strobes
  task automatic test_adaptive();
    gap_max = 2 * STROBE_SPACING;
    pulses(0.004, 200.0, 1, 30);
    apply_immediate(adaptive_cfg(80, 8, 5, 20, 40, 500), 1);
    run_samples(6_000);
    for (int change = 0; change < 10; change++) begin
      pa_mit_blank_cfg_t next = adaptive_cfg(
          rng.range(
              24, 255
          ),
          rng.range(
              0, 40
          ),
          rng.range(
              0, 12
          ),
          rng.range(
              0, 127
          ),
          rng.range(
              0, 200
          ),
          rng.range(
              0, 600)
      );
      apply_marked(next, 1);
      run_samples(rng.range(200, 2_000));
    end
  endtask

  // Everything at random, with immediate loads between bursts
  task automatic test_random();
    gap_max = 3 * STROBE_SPACING;
    for (int burst = 0; burst < 6; burst++) begin
      noise_sigma    = rng.range(1, 40);
      tone_amplitude = rng.range(0, 2) == 0 ? real'(rng.range(20, 300)) : 0.0;
      tone_frequency = rng.uniform() - 0.5;
      tone_start     = count + rng.range(0, 2_000);
      tone_stop      = tone_start + rng.range(500, 5_000);
      pulses(0.0005 * rng.range(0, 20), real'(rng.range(50, 500)), 1, rng.range(1, 200));
      apply_immediate(random_cfg(), rng.range(0, 5) != 0);
      run_samples(rng.range(500, 2_500));
      for (int change = 0; change < 3; change++) begin
        apply_marked(random_cfg(), rng.range(0, 5) != 0);
        run_samples(rng.range(100, 1_000));
      end
    end
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  task automatic run_test(string name);
    case (name)
      "zero": test_zero();
      "maxima": test_maxima();
      "run_limit": test_run_limit();
      "escape": test_escape();
      "fixed": test_fixed();
      "adaptive": test_adaptive();
      "random": test_random();
      default: fail($sformatf("no test named %s", name));
    endcase
    run_samples(DELAY_DEPTH + 1);
    idle_cycles(OUTPUT_CYCLES + 2);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "zero";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("INFO    test %s seed %0d", test_name, seed);
    rng             = new(seed);
    model           = new();
    errors          = 0;
    checking        = 0;
    count           = 0;
    noise_sigma     = 20.0;
    tone_amplitude  = 0.0;
    tone_frequency  = 0.0;
    tone_start      = 0;
    tone_stop       = 0;
    pulse_left      = 0;
    gap_max         = STROBE_SPACING;
    apply_next      = 0;
    last_apply      = -DELAY_DEPTH - 1;
    output_head     = 0;
    output_size     = 0;
    run_end_head    = 0;
    run_end_size    = 0;
    snapshot_head   = 0;
    snapshot_size   = 0;
    outputs_checked = 0;
    blanked_seen    = 0;
    run_ends_seen   = 0;
    windows_seen    = 0;
    pulses(0.0, 0.0, 1, 1);

    // Reset with the reset settings
    cfg              = '0;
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
    snapshot_now = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    checking = 1;

    run_test(test_name);
    finish_test();
  end

  task automatic finish_test();
    $display("INFO    %0d outputs compared, %0d blanked, %0d runs ended, %0d snapshots",
             outputs_checked, blanked_seen, run_ends_seen, windows_seen);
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
