// ============================================================================
// pa_mit_tb_tests_signals.svh : tone, pulse, window and random tests
// ============================================================================

// ----------------------------------------------------------------------------
// Settings of the signal tests
// ----------------------------------------------------------------------------
// A tone of TONE_30DB is 30 dB above the complex noise of NOISE_SIGMA.
// verilog_format: off
localparam real TONE_30DB      = 357.8;
localparam int  LOCK_SAMPLES   = 8184;
localparam int  NOTCH_STEP     = 4;
localparam int  NOTCH_LOCK_ON  = 58982;
localparam int  NOTCH_LOCK_OFF = 45875;
localparam real BAND_EDGE      = ADC_RATE / 2.0;
// verilog_format: on

// Every stage in AUTO at pole shift s
function automatic pa_mit_port_cfg_t notch_settings(int pole = 5, int gain = PLAIN_GAIN);
  pa_mit_port_cfg_t cfg = plain_settings(gain);
  for (int stage = 0; stage < NUM_STAGES; stage++)
  set_notch(cfg, stage, NOTCH_AUTO, pole, NOTCH_STEP, NOTCH_LOCK_ON, NOTCH_LOCK_OFF);
  return cfg;
endfunction

// Count of the first strobe of the next window end at least `margin` away
function automatic longint next_window_end(longint count, int shift, int margin = 0);
  longint size = longint'(1) << shift;
  longint last = (count | (size - 1));
  if (last - count < margin) last += size;
  return last;
endfunction

// Fails the test when a stage does not reach `state` within `samples`
task automatic expect_lock(pa_mit_tb_env env, int port, int stage, bit state, longint samples,
                           string what);
  longint seen_at;
  longint from = env.accepted;
  wait_lock(env, port, stage, state, samples, seen_at);
  if (seen_at < 0)
    pa_tb_log::error($sformatf(
                     "%s: port %0d stage %0d not %s within %0d samples",
                     what,
                     port,
                     stage,
                     state ? "locked" : "released",
                     samples
                     ));
  else
    pa_tb_log::info($sformatf(
                    "%s: port %0d stage %0d %s after %0d samples",
                    what,
                    port,
                    stage,
                    state ? "locked" : "released",
                    seen_at - from
                    ));
endtask

// ----------------------------------------------------------------------------
// tone_dc_edge: a tone at DC on port 0 and at the band edge on port 1
// ----------------------------------------------------------------------------
task automatic test_tone_dc_edge(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  begin_test(env, 200000);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 0.0);
  pattern.add_tone(1, TONE_30DB, BAND_EDGE);
  configure_both(env, notch_settings());
  fork
    expect_lock(env, 0, 0, 1, LOCK_SAMPLES, "tone at DC");
    expect_lock(env, 1, 0, 1, LOCK_SAMPLES, "tone at the band edge");
  join
  read_next_window(env);
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// two_tones: two tones 50 kHz apart on port 0, at 30 and 24 dB on port 1
// ----------------------------------------------------------------------------
task automatic test_two_tones(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  begin_test(env, 200000);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 1.7e6);
  pattern.add_tone(0, TONE_30DB / 2.0, 1.75e6);
  pattern.add_tone(1, TONE_30DB, 1.7e6);
  pattern.add_tone(1, TONE_30DB / 2.0, -0.6e6);
  configure_both(env, notch_settings(7));
  env.host.enable_irq(IRQ_ALL);
  expect_lock(env, 1, 0, 1, LOCK_SAMPLES, "first of two tones");
  expect_lock(env, 1, 1, 1, LOCK_SAMPLES, "second of two tones");
  for (int window = 0; window < 3; window++) read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// tone_on_off: a tone that appears and disappears, lock and release
// ----------------------------------------------------------------------------
task automatic test_tone_on_off(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  longint                  onset = 2000;
  longint                  stop = 14000;
  bit                      seen;
  begin_test(env, 300000);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 1.7e6, onset, stop);
  pattern.add_tone(1, TONE_30DB, -3.1e6, onset, stop);
  configure_both(env, notch_settings());
  env.host.enable_irq(32'(1) << IRQ_LOCK);
  env.wait_count(onset);
  fork
    expect_lock(env, 0, 0, 1, LOCK_SAMPLES, "tone switched on");
    expect_lock(env, 1, 0, 1, LOCK_SAMPLES, "tone switched on");
  join
  env.host.wait_event(IRQ_LOCK, 1000, seen);
  if (!seen) pa_tb_log::error("no LOCK event at the lock");
  read_all_snapshots(env);
  env.wait_count(stop);
  fork
    expect_lock(env, 0, 0, 0, LOCK_SAMPLES, "tone switched off");
    expect_lock(env, 1, 0, 0, LOCK_SAMPLES, "tone switched off");
  join
  env.host.wait_event(IRQ_LOCK, 1000, seen);
  if (!seen) pa_tb_log::error("no LOCK event at the release");
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// tone_drift: a tone drifting by 100 kHz per ms stays locked
// ----------------------------------------------------------------------------
// The tone drifts for 40,920 samples (0.5 ms, 50 kHz) after the lock.
task automatic test_tone_drift(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  longint                         last_count;
  bit                      [31:0] value;
  begin_test(env, 600000);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 1.0e6, 0, -1, 1.0e8);
  pattern.add_tone(1, TONE_30DB, -3.1e6, 0, -1, -1.0e8);
  configure_both(env, notch_settings());
  expect_lock(env, 0, 0, 1, LOCK_SAMPLES, "drifting tone");
  expect_lock(env, 1, 0, 1, LOCK_SAMPLES, "drifting tone");
  last_count = env.accepted + 40920;
  while (env.accepted < last_count) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      env.host.read_port(port, PORT_LIVE_LOCK, value, 0);
      if (!value[0])
        pa_tb_log::error($sformatf(
                         "drifting tone: port %0d released at sample %0d", port, env.accepted));
    end
    env.wait_cycles(2000);
  end
  read_all_snapshots(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// pulse_first: a pulse in the first sample after a port is enabled
// ----------------------------------------------------------------------------
task automatic test_pulse_first(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  bit                      [31:0] value;
  longint                         first;
  longint                         target;
  bit                             accepted;
  begin_test(env, 150000);
  env.source = pattern;
  set_fixed_blanking(cfg, 150, 20, 30);
  env.wait_strobes(50);

  // Port 0 by an APPLY in the cycle before the strobe of the pulse
  env.host.stage(0, cfg);
  env.plan_strobe(8, target, first);
  pattern.add_pulse(0, first, 1, 450.0);
  env.host.apply_at(0, target - 1, 0, accepted);
  if (!accepted) pa_tb_log::error("enabling APPLY refused");
  env.host.read_port(0, PORT_APPLIED_AT, value);
  check_marked(value, first);

  // Port 1 by an IMMEDIATE APPLY, with the pulse on the next strobe
  env.host.stage(1, cfg);
  env.plan_strobe(6, target, first);
  pattern.add_pulse(1, first, 1, 450.0);
  env.host.apply_at(1, target - 2, 1, accepted);
  env.host.read_port(1, PORT_APPLIED_AT, value);
  check_marked(value, first);
  env.wait_strobes(400);

  // Disable and enable again, the pulse in the first enabled sample, no P
  cfg.enable = 1'b0;
  env.host.stage(0, cfg);
  env.host.apply_ok(0);
  env.host.wait_idle(0);
  cfg.enable    = 1'b1;
  cfg.blank.pre = '0;
  env.host.stage(0, cfg);
  env.host.wait_idle(0);
  env.plan_strobe(8, target, first);
  pattern.add_pulse(0, first, 3, 450.0);
  env.host.apply_at(0, target - 1, 0, accepted);
  env.host.read_port(0, PORT_APPLIED_AT, value);
  check_marked(value, first);
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// pulse_window_end: pulses across window ends
// ----------------------------------------------------------------------------
task automatic test_pulse_window_end(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = plain_settings();
  longint                  end_count;
  begin_test(env, 150000);
  env.source = pattern;
  set_fixed_blanking(cfg, 150, 12, 40);
  configure_both(env, cfg);

  // Over samples on both sides of an end, and a window that only P reaches
  end_count = next_window_end(env.accepted, MIN_WINDOW, 200);
  pattern.add_pulse(0, end_count - 5, 10, 450.0);
  pattern.add_pulse(1, end_count + 1, 4, 450.0);
  pattern.add_pulse(0, end_count + 1024 + 6, 2, 450.0);
  pattern.add_pulse(1, end_count + 1024 - 30, 2, 450.0);
  for (int window = 0; window < 4; window++) read_next_window(env);

  // W changed in mid-window, up and then down
  env.wait_strobes(300);
  env.host.set_window(MIN_WINDOW + 2);
  read_next_window(env);
  env.wait_strobes(1500);
  env.host.set_window(MIN_WINDOW + 1);
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// pulse_pair: two pulses closer than H give one window and one pulse
// ----------------------------------------------------------------------------
task automatic test_pulse_pair(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t cfg = plain_settings();
  pa_mit_tb_snapshot snapshot;
  longint start;
  int offsets[$] = '{SNAP_OVER, SNAP_BLANKED, SNAP_PULSES};
  begin_test(env, 150000);
  env.source = pattern;
  set_fixed_blanking(cfg, 150, 8, 200);
  configure_both(env, cfg);

  // Port 0: a pair 150 apart inside H. Port 1: a pair 201 apart just past it.
  start = next_window_end(env.accepted, MIN_WINDOW, 300) + 300;
  pattern.add_pulse(0, start, 5, 450.0);
  pattern.add_pulse(0, start + 150, 5, 450.0);
  pattern.add_pulse(1, start, 1, 450.0);
  pattern.add_pulse(1, start + 210, 1, 450.0);
  read_next_window(env);
  read_next_window(env);
  for (int port = 0; port < NUM_PORTS; port++) begin
    env.host.read_snapshot(port, offsets, snapshot);
    pa_tb_log::info($sformatf(
                    "pulse pair: port %0d over %0d blanked %0d pulses %0d",
                    port,
                    snapshot.value(
                        SNAP_OVER
                    ),
                    snapshot.value(
                        SNAP_BLANKED
                    ),
                    snapshot.value(
                        SNAP_PULSES
                    )
                    ));
  end
  env.drain();
endtask

// ----------------------------------------------------------------------------
// pulse_long: a pulse longer than the delay line, at P = 127 and P = 0
// ----------------------------------------------------------------------------
task automatic test_pulse_long(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = plain_settings();
  longint                  start;
  begin_test(env, 150000);
  env.source = pattern;
  set_fixed_blanking(cfg, 150, 127, 60);
  env.host.stage(0, cfg);
  cfg.blank.pre  = '0;
  cfg.blank.hold = '0;
  env.host.stage(1, cfg);
  for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, 1);
  start = env.accepted + 300;
  pattern.add_pulse(0, start, 400, 450.0);
  pattern.add_pulse(1, start, 400, 450.0);
  pattern.add_pulse(1, start + 1200, 130, 450.0);
  read_next_window(env);
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// blank_whole_window: blanking that covers a whole window
// ----------------------------------------------------------------------------
task automatic test_blank_whole_window(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = plain_settings();
  longint                  end_count;
  bit                      seen;
  begin_test(env, 200000);
  env.source = pattern;

  // Port 0 by one pulse of 1,300 samples, port 1 by H = 4,095
  set_fixed_blanking(cfg, 150, 16, 16);
  env.host.stage(0, cfg);
  set_fixed_blanking(cfg, 150, 0, 4095);
  env.host.stage(1, cfg);
  for (int port = 0; port < NUM_PORTS; port++) begin
    env.host.apply_ok(port, 1);
    env.host.write_port(port, PORT_BLANK_LIMIT, 1024);
  end
  env.host.enable_irq(IRQ_ALL);
  end_count = next_window_end(env.accepted, MIN_WINDOW, 100);
  pattern.add_pulse(0, end_count - 100, 1300, 450.0);
  pattern.add_pulse(1, end_count - 50, 1, 450.0);
  for (int window = 0; window < 5; window++) read_next_window(env);
  env.host.wait_event(irq_bit(IRQ_BLANK_HIGH, 1), 100, seen);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// run_limit: a blanking run reaches L under a steady tone, then the tone is
// notched
// ----------------------------------------------------------------------------
task automatic test_run_limit(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = notch_settings();
  longint                  onset = 3000;
  bit                      seen;
  begin_test(env, 250000);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 1.7e6, onset);
  pattern.add_tone(1, TONE_30DB, -3.1e6, onset);
  set_adaptive_blanking(cfg, 64, 10, 6, 16, 55, 1000);
  set_gain_loop(cfg, GAIN_TARGET, 8, 2, PLAIN_GAIN);
  configure_both(env, cfg);
  env.host.enable_irq(IRQ_ALL);
  env.wait_count(onset);
  for (int port = 0; port < NUM_PORTS; port++) begin
    env.host.wait_event(irq_bit(IRQ_BLANK_LONG, port), 40000, seen);
    if (!seen) pa_tb_log::error($sformatf("run limit: no BLANK_LONG on port %0d", port));
  end
  fork
    expect_lock(env, 0, 0, 1, LOCK_SAMPLES - (env.accepted - onset), "tone after the run limit");
    expect_lock(env, 1, 0, 1, LOCK_SAMPLES - (env.accepted - onset), "tone after the run limit");
  join

  // With the mean on the tone, FACTOR 4 puts the threshold above every
  // envelope, so a whole window later no sample is over
  read_next_window(env);
  read_next_window(env);
  for (int port = 0; port < NUM_PORTS; port++) begin
    pa_mit_tb_snapshot snapshot;
    int                offsets  [$] = '{SNAP_OVER};
    env.host.read_snapshot(port, offsets, snapshot);
    if (snapshot.kept() && snapshot.value(SNAP_OVER) != 0)
      pa_tb_log::error($sformatf(
                       "run limit: port %0d has %0d samples over a window after the escape",
                       port,
                       snapshot.value(
                           SNAP_OVER
                       )
                       ));
  end
  env.drain();
endtask

// ----------------------------------------------------------------------------
// run_limit_max: runs reaching L = 65,535 and L = 32,768 under a steady tone
// ----------------------------------------------------------------------------
// The L-th over sample of a run is onset + L - 1, and BLANK_LONG is set five
// cycles after its strobe, so irq rises exactly then.
// verilog_format: off
localparam int RUN_LIMIT_TOP    = 65535;
localparam int RUN_LIMIT_HALF   = 32768;
localparam int RUN_EVENT_CYCLES = 5;
// verilog_format: on

task automatic test_run_limit_max(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t cfg = plain_settings();
  int limits[NUM_PORTS] = '{RUN_LIMIT_TOP, RUN_LIMIT_HALF};
  longint onset = 2000;
  longint stop = onset + RUN_LIMIT_TOP + 200;
  longint last_count = onset + RUN_LIMIT_TOP + 100;
  longint rise_cycles[NUM_PORTS] = '{-1, -1};
  bit [31:0] long_mask = 0;
  bit [31:0] status;
  bit [31:0] value;
  begin_test(env, STROBE_SPACING * (stop + 2000));
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 1.7e6, onset, stop);
  pattern.add_tone(1, TONE_30DB, -3.1e6, onset, stop);
  for (int port = 0; port < NUM_PORTS; port++) begin
    pattern.add_pulse(port, stop + 200, 20, 400.0);
    long_mask |= 32'(1) << irq_bit(IRQ_BLANK_LONG, port);
  end

  // Fixed threshold far below the tone's envelope and far above the noise
  for (int port = 0; port < NUM_PORTS; port++) begin
    set_fixed_blanking(cfg, 150, 8, 8, limits[port]);
    env.host.stage(port, cfg);
    env.host.read_port(port, PORT_BLANK_HOLD, value);
  end
  for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, 1);
  env.host.enable_irq(long_mask);
  if (env.accepted >= onset) pa_tb_log::error("run limit: settings applied after the onset");

  // Each rise of irq names its port by the new status bits
  while ((rise_cycles[0] < 0 || rise_cycles[1] < 0) && env.accepted < last_count) begin
    longint rise;
    @(posedge env.bus.clk);
    if (env.bus.irq !== 1'b1) continue;
    rise = env.bus.cycle;
    env.host.read_status(status);
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint reach = onset + limits[port] - 1;
      if (!status[irq_bit(IRQ_BLANK_LONG, port)] || rise_cycles[port] >= 0) continue;
      rise_cycles[port] = rise;
      if (reach >= env.accepted || rise != env.accept_cycle(reach) + RUN_EVENT_CYCLES)
        pa_tb_log::error($sformatf(
                         "run limit: BLANK_LONG of port %0d (L = %0d) in cycle %0d at strobe %0d, expected five cycles after strobe %0d",
                         port,
                         limits[port],
                         rise,
                         env.accepted,
                         reach
                         ));
      else
        pa_tb_log::info($sformatf(
                        "run limit: BLANK_LONG of port %0d (L = %0d) in cycle %0d, after strobe %0d",
                        port,
                        limits[port],
                        rise,
                        reach
                        ));
    end
    env.host.clear_status(status & long_mask);
  end
  for (int port = 0; port < NUM_PORTS; port++)
    if (rise_cycles[port] < 0)
      pa_tb_log::error($sformatf(
                       "run limit: no BLANK_LONG on port %0d (L = %0d) by strobe %0d",
                       port,
                       limits[port],
                       last_count
                       ));

  // Escapes end with the tone, then a pulse is blanked as usual
  env.wait_count(stop + 400);
  read_all_snapshots(env);
  for (int port = 0; port < NUM_PORTS; port++) env.host.read_port(port, PORT_BLANK_HOLD, value);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// pulses_tone: pulses on a locked tone, the state carried through each window
// ----------------------------------------------------------------------------
task automatic pulses_on_tone(pa_mit_tb_env env, int pole, int pulse_length, int pulse_gap,
                              int pulses);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = notch_settings(pole);
  longint                  start;
  begin_test(env, 100000 + 5 * pulses * pulse_gap + 20 * LOCK_SAMPLES);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, -3.1e6);
  pattern.add_tone(1, TONE_30DB, 1.7e6);
  set_fixed_blanking(cfg, 560, 16, 40);
  configure_both(env, cfg);
  expect_lock(env, 0, 0, 1, LOCK_SAMPLES, "tone before the pulses");
  expect_lock(env, 1, 0, 1, LOCK_SAMPLES, "tone before the pulses");
  start = env.accepted + 200;
  for (int pulse = 0; pulse < pulses; pulse++) begin
    pattern.add_pulse(0, start + pulse * pulse_gap, pulse_length, 400.0, 0.3e6);
    pattern.add_pulse(1, start + pulse * pulse_gap + pulse_gap / 3, pulse_length, 400.0, -0.9e6);
  end
  env.wait_count(start + pulses * pulse_gap + 200);
  for (int port = 0; port < NUM_PORTS; port++) expect_lock(env, port, 0, 1, 0, "after the pulses");
  read_next_window(env);
  env.drain();
endtask

task automatic test_pulses_tone(pa_mit_tb_env env);
  pulses_on_tone(env, 5, 60, 700, 12);
endtask

// MR-2: windows of about 740 samples at s = 7
task automatic test_blank_carry(pa_mit_tb_env env);
  pulses_on_tone(env, 7, 700, 1600, 4);
endtask

// ----------------------------------------------------------------------------
// z_bound: updates scaled back at the |z|^2 bound, at s = 5 and s = 7
// ----------------------------------------------------------------------------
// The two parts of live z are read in different cycles, so the bound is
// judged on the window snapshots, which copy both parts in one cycle.
task automatic test_z_bound(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, 0.5);
  pa_mit_port_cfg_t cfg;
  pa_mit_tb_snapshot snapshot;
  bit seen;
  longint largest[NUM_PORTS] = '{0, 0};
  longint bound = (longint'(1) << (2 * Z_FRAC)) - (longint'(1) << Z_FRAC);
  begin_test(env, 150000);
  env.source = pattern;
  pattern.add_tone(0, 480.0, 2.2e6);
  pattern.add_tone(1, 480.0, -1.3e6);
  cfg = notch_settings(5);
  for (int stage = 0; stage < NUM_STAGES; stage++) cfg.notch[stage].step = '0;
  env.host.stage(0, cfg);
  cfg = notch_settings(7);
  for (int stage = 0; stage < NUM_STAGES; stage++) cfg.notch[stage].step = '0;
  env.host.stage(1, cfg);
  for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, 1);
  for (int window = 0; window < 12; window++) begin
    env.host.wait_event(IRQ_WINDOW, 20000, seen);
    for (int port = 0; port < NUM_PORTS; port++) begin
      env.host.read_full_snapshot(port, snapshot);
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        longint re = longint'(signed'(snapshot.value(SNAP_Z_RE + SNAP_STAGE_STRIDE * stage)));
        longint im = longint'(signed'(snapshot.value(SNAP_Z_IM + SNAP_STAGE_STRIDE * stage)));
        if (!snapshot.kept()) continue;
        if (re * re + im * im > bound)
          pa_tb_log::error(
              $sformatf(
              "port %0d stage %0d: |z|^2 of (%0d, %0d) above the bound", port, stage, re, im));
        if (re * re + im * im > largest[port]) largest[port] = re * re + im * im;
      end
    end
  end
  for (int port = 0; port < NUM_PORTS; port++)
    pa_tb_log::info($sformatf(
                    "port %0d: largest |z|^2 read %0d, bound %0d", port, largest[port], bound));
  env.drain();
endtask

// ----------------------------------------------------------------------------
// change_p_s: P and s changed on a running port with a locked stage
// ----------------------------------------------------------------------------
task automatic change_settings(pa_mit_tb_env env, int port, pa_mit_port_cfg_t cfg, int pole,
                               int pre);
  for (int stage = 0; stage < NUM_STAGES; stage++) cfg.notch[stage].pole = POLE_W'(pole);
  cfg.blank.pre = PRE_W'(pre);
  env.host.wait_idle(port);
  env.host.stage(port, cfg);
  env.host.apply_ok(port);
endtask

task automatic test_change_p_s(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = notch_settings(5);
  longint                  start;
  begin_test(env, 300000);
  env.source = pattern;
  pattern.add_tone(0, TONE_30DB, 1.7e6);
  pattern.add_tone(1, TONE_30DB, -3.1e6);
  set_fixed_blanking(cfg, 560, 10, 20);
  configure_both(env, cfg);
  expect_lock(env, 0, 0, 1, LOCK_SAMPLES, "before the changes");
  start = env.accepted + 100;
  for (int pulse = 0; pulse < 40; pulse++) begin
    pattern.add_pulse(0, start + 300 * pulse, 3, 400.0);
    pattern.add_pulse(1, start + 300 * pulse + 17, 3, 400.0);
  end
  change_settings(env, 0, cfg, 7, 100);
  change_settings(env, 1, cfg, 2, 127);
  env.wait_strobes(1000);
  change_settings(env, 0, cfg, 5, 0);
  change_settings(env, 1, cfg, 6, 60);
  env.wait_strobes(1000);
  change_settings(env, 0, cfg, 2, 127);
  change_settings(env, 1, cfg, 5, 0);
  read_next_window(env);
  for (int port = 0; port < NUM_PORTS; port++) expect_lock(env, port, 0, 1, 0, "after the changes");
  env.drain();
endtask

// ----------------------------------------------------------------------------
// s_change: MR-7, s changed on a locked stage in both directions
// ----------------------------------------------------------------------------
// After each change the outputs of the next 64 samples must stay as small as
// before it: at most as many saturated outputs as in the 256 samples ahead.
task automatic test_s_change(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = notch_settings(7);
  int                             poles                               [] = '{5, 7, 2, 7, 6};
  bit                      [31:0] value;
  begin_test(env, 400000);
  env.source = pattern;
  env.record_outputs = 1;
  pattern.add_tone(0, TONE_30DB, 1.7e6);
  pattern.add_tone(1, TONE_30DB, -3.1e6);
  configure_both(env, cfg);
  expect_lock(env, 0, 0, 1, LOCK_SAMPLES, "before the change");
  expect_lock(env, 1, 0, 1, LOCK_SAMPLES, "before the change");
  env.wait_strobes(2000);
  foreach (poles[change]) begin
    longint marked;
    change_settings(env, 0, cfg, poles[change], 0);
    change_settings(env, 1, cfg, poles[(change+1)%poles.size()], 0);
    env.host.read_port(0, PORT_APPLIED_AT, value);
    marked = value;
    env.wait_count(marked + DELAY_SAMPLES + 200);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == 1) begin
        env.host.read_port(1, PORT_APPLIED_AT, value);
        marked = value;
      end
      check_transient(env, port, marked);
    end
    env.wait_strobes(1500);
  end
  env.drain();
endtask

task automatic check_transient(pa_mit_tb_env env, int port, longint marked);
  int saturated_before = 0;
  int saturated_after = 0;
  longint first = marked + DELAY_SAMPLES;
  for (longint k = first - 256; k < first; k++)
    if (k >= 0 && (env.output_i[port][k] inside {-7, 7} || env.output_q[port][k] inside {-7, 7}))
      saturated_before++;
  for (longint k = first; k < first + 64; k++)
    if (env.output_i[port][k] inside {-7, 7} || env.output_q[port][k] inside {-7, 7})
      saturated_after++;
  pa_tb_log::info($sformatf(
                  "port %0d: s change at %0d, %0d saturated in 64 after, %0d in 256 before",
                  port,
                  marked,
                  saturated_after,
                  saturated_before
                  ));
  if (saturated_after > saturated_before / 4 + 1)
    pa_tb_log::error($sformatf(
                     "port %0d: %0d saturated after the s change at %0d, %0d in 256 before",
                     port,
                     saturated_after,
                     marked,
                     saturated_before
                     ));
endtask

// ----------------------------------------------------------------------------
// two_p: MR-6, a different P on each port with a common pulse
// ----------------------------------------------------------------------------
task automatic test_two_p(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = plain_settings();
  longint                  start;
  begin_test(env, 150000);
  env.source = pattern;
  set_fixed_blanking(cfg, 150, 0, 20);
  env.host.stage(0, cfg);
  set_fixed_blanking(cfg, 150, 60, 20);
  env.host.stage(1, cfg);
  for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, 1);
  start = env.accepted + 300;
  for (int pulse = 0; pulse < 6; pulse++) begin
    pattern.add_pulse(0, start + 400 * pulse, 4, 450.0);
    pattern.add_pulse(1, start + 400 * pulse, 4, 450.0);
  end
  env.wait_count(start + 900);

  // P changes on the running ports while the pulses go on
  set_fixed_blanking(cfg, 150, 127, 20);
  env.host.stage(0, cfg);
  env.host.apply_ok(0);
  set_fixed_blanking(cfg, 150, 0, 0);
  env.host.stage(1, cfg);
  env.host.apply_ok(1);
  read_next_window(env);
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// snapshot_reads: MR-4, reads started in every cycle around a window end
// ----------------------------------------------------------------------------
// A kept read must equal the quiet read of the window that its SEQUENCE
// names, and every start cycle from 40 before the end strobe to past the
// last copy is used once at least.
task automatic test_snapshot_reads(pa_mit_tb_env env);
  localparam int EARLY = 40;
  localparam int LATE = DELAY_SAMPLES * STROBE_SPACING + OUTPUT_DELAY + 20;
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t cfg = plain_settings();
  pa_mit_tb_snapshot previous;
  pa_mit_tb_snapshot current;
  pa_mit_tb_snapshot reads[$];
  bit used[EARLY + LATE + 1];
  int offsets[$] = '{
      SNAP_IN_POWER_LO,
      SNAP_BLANKED,
      SNAP_REMOVED_LO + 3 * SNAP_STAGE_STRIDE,
      SNAP_OUT_POWER_LO
  };
  int torn = 0;
  int kept = 0;
  begin_test(env, 600000);
  env.source = pattern;
  set_fixed_blanking(cfg, 60, 4, 4);
  for (int stage = 0; stage < NUM_STAGES; stage++)
    set_notch(cfg, stage, NOTCH_MONITOR, 5, NOTCH_STEP, NOTCH_LOCK_ON, NOTCH_LOCK_OFF);
  configure_both(env, cfg);
  env.wait_count(next_window_end(env.accepted, MIN_WINDOW) + DELAY_SAMPLES + 10);
  env.host.read_snapshot(0, offsets, current);

  for (int phase = 0; phase < 24; phase++) begin
    longint end_count = next_window_end(env.accepted, MIN_WINDOW, 20);
    longint end_cycle;

    // Reads back to back from EARLY cycles before the end strobe, shifted
    // by one cycle in each window
    reads.delete();
    env.wait_count(end_count - 10);
    env.wait_cycles(10 * STROBE_SPACING - EARLY + phase);
    while (env.accepted < end_count + DELAY_SAMPLES + 12) begin
      pa_mit_tb_snapshot snapshot;
      env.host.read_snapshot(0, offsets, snapshot);
      reads.push_back(snapshot);
    end
    end_cycle = env.accept_cycle(end_count);
    foreach (reads[r]) begin
      longint offset = reads[r].first_cycle - end_cycle;
      if (offset >= -EARLY && offset <= LATE) used[offset+EARLY] = 1;
    end

    // The quiet read of this window, after its last copy
    previous = current;
    env.host.read_snapshot(0, offsets, current);
    if (!current.kept()) pa_tb_log::error("quiet snapshot read is torn");
    foreach (reads[r]) begin
      pa_mit_tb_snapshot reference = null;
      if (!reads[r].kept()) begin
        torn++;
        continue;
      end
      kept++;
      if (reads[r].first_sequence == current.first_sequence) reference = current;
      else if (reads[r].first_sequence == previous.first_sequence) reference = previous;
      if (reference == null) begin
        pa_tb_log::error(
            $sformatf(
            "kept read at %0d names sequence %0d", reads[r].first_cycle, reads[r].first_sequence));
        continue;
      end
      foreach (offsets[w])
      if (reads[r].values[w] != reference.values[w])
        pa_tb_log::error($sformatf(
                         "kept read at %0d (sequence %0d) word %h is %h, window reads %h",
                         reads[r].first_cycle,
                         reads[r].first_sequence,
                         offsets[w],
                         reads[r].values[w],
                         reference.values[w]
                         ));
    end
  end
  foreach (used[offset])
    if (!used[offset])
      pa_tb_log::error($sformatf("no read started %0d cycles from a window end", offset - EARLY));
  pa_tb_log::info($sformatf("snapshot reads: %0d kept, %0d torn", kept, torn));
  if (torn == 0) pa_tb_log::error("no read saw the copies of a window");
  env.drain();
endtask

// ----------------------------------------------------------------------------
// gain_limits: the gain loop at both ends of its range
// ----------------------------------------------------------------------------
// Port 0 sees zeros and port 1 a full-scale tone. The loop must reach
// GAIN_MAX on port 0 and GAIN_MIN on port 1, as the specification states.
task automatic test_gain_limits(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, 0.0);
  pa_mit_tb_array_source          arrays = new(0, pattern);
  pa_mit_port_cfg_t               cfg = plain_settings(0);
  bit                      [31:0] value;
  int                             limits                      [NUM_PORTS] = '{GAIN_MAX, GAIN_MIN};
  begin_test(env, 200000);
  env.source = arrays;
  pattern.add_tone(1, 2000.0, 3.3e6);
  set_gain_loop(cfg, GAIN_TARGET, 4, 0, 0);
  configure_both(env, cfg);
  env.host.enable_irq(IRQ_ALL);
  for (int port = 0; port < NUM_PORTS; port++) env.host.write_port(port, PORT_CLIP_LIMIT, 100);
  env.wait_strobes(400);
  for (int port = 0; port < NUM_PORTS; port++) begin
    env.host.read_port(port, PORT_GAIN, value);
    if (int'(signed'(value)) != limits[port])
      pa_tb_log::error(
          $sformatf("port %0d: GAIN reads %0d, limit %0d", port, int'(signed'(value)), limits[port]
          ));
  end
  read_next_window(env);

  // Held at the limits, then released by the other input
  pattern.add_tone(0, 2000.0, -0.8e6, env.accepted + 200);
  pattern.tones[0].stop = env.accepted + 200;
  read_next_window(env);
  for (int port = 0; port < NUM_PORTS; port++) env.host.read_port(port, PORT_GAIN, value);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// random_traffic: random settings, applies, reads and strobe spacing
// ----------------------------------------------------------------------------
task automatic test_random_traffic(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_tb_random_source         random = new(env.rng);
  pa_mit_port_cfg_t               cfg;
  bit                      [31:0] value;
  bit                             accepted;
  begin_test(env, 400000);
  env.source = pattern;
  for (int port = 0; port < NUM_PORTS; port++) begin
    pattern.add_tone(port, TONE_30DB / 4.0, env.rng.range(-3000, 3000) * 1.0e3, env.rng.range(
                     0, 4000), env.rng.range(6000, 30000));
    for (int pulse = 0; pulse < 30; pulse++)
    pattern.add_pulse(port, env.rng.range(200, 30000), env.rng.range(1, 200), 300.0 + env.rng.range(
                      0, 200));
  end
  configure_both(env, notch_settings());
  env.host.enable_irq(env.rng.bits32());

  while (env.total_accepted < 30000) begin
    int port = env.rng.range(0, NUM_PORTS - 1);
    case (env.rng.range(
        0, 15
    ))
      0, 1: begin
        cfg = random_settings(env.rng);
        cfg.enable = 1'b1;
        env.host.stage(port, cfg);
      end
      2: env.host.apply(port, 0, accepted);
      3: if (env.rng.range(0, 3) == 0) env.host.apply(port, 1, accepted);
      4: env.host.set_window(env.rng.range(MIN_WINDOW, MIN_WINDOW + 2));
      5: env.host.clear_status(env.rng.bits32());
      6: env.host.enable_irq(env.rng.bits32());
      7: read_all_snapshots(env);
      8: begin
        env.spacing = pa_mit_tb_spacing_e'(env.rng.range(0, 2));
        env.max_gap = env.rng.range(STROBE_SPACING, 3 * STROBE_SPACING);
      end
      9:
      if (env.rng.range(0, 7) == 0) begin
        env.stop();
        env.wait_cycles(env.rng.range(1, 3000));
        env.resume();
      end
      10: if (env.rng.range(0, 15) == 0) env.reset(env.rng.range(1, 12), 1, REG_SEQUENCE);
      11:
      env.host.write_port(port, env.rng.range(0, 1) ? PORT_BLANK_LIMIT : PORT_CLIP_LIMIT,
                          env.rng.range(0, 2000));
      12:
      if (env.rng.range(0, 3) == 0) env.source = random;
      else env.source = pattern;
      default: begin
        env.host.read_ok(REG_IRQ_STATUS, value);
        env.host.read_ok(REG_SAMPLE_COUNT, value);
        env.host.read_port(port, PORT_BUSY, value);
        env.wait_cycles(env.rng.range(0, 400));
      end
    endcase
  end
  env.spacing = SPACING_REGULAR;
  env.drain();
endtask

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
task automatic run_named_test(pa_mit_tb_env env, string name, output bit found);
  found = 1;
  case (name)
    "smoke":               test_smoke(env);
    "regs":                test_regs(env);
    "errors":              test_errors(env);
    "apply_edges":         test_apply_edges(env);
    "apply_busy":          test_apply_busy(env);
    "immediate_stopped":   test_immediate_stopped(env);
    "immediate_pair":      test_immediate_pair(env);
    "immediate_and_apply": test_immediate_and_apply(env);
    "rate":                test_rate(env);
    "reset":               test_reset(env);
    "status_clear":        test_status_clear(env);
    "tone_dc_edge":        test_tone_dc_edge(env);
    "two_tones":           test_two_tones(env);
    "tone_on_off":         test_tone_on_off(env);
    "tone_drift":          test_tone_drift(env);
    "pulse_first":         test_pulse_first(env);
    "pulse_window_end":    test_pulse_window_end(env);
    "pulse_pair":          test_pulse_pair(env);
    "pulse_long":          test_pulse_long(env);
    "blank_whole_window":  test_blank_whole_window(env);
    "run_limit":           test_run_limit(env);
    "run_limit_max":       test_run_limit_max(env);
    "pulses_tone":         test_pulses_tone(env);
    "blank_carry":         test_blank_carry(env);
    "z_bound":             test_z_bound(env);
    "change_p_s":          test_change_p_s(env);
    "s_change":            test_s_change(env);
    "two_p":               test_two_p(env);
    "snapshot_reads":      test_snapshot_reads(env);
    "gain_limits":         test_gain_limits(env);
    "random_traffic":      test_random_traffic(env);
    "reset_one_cycle":     test_reset_one_cycle(env);
    default:               found = 0;
  endcase
endtask
