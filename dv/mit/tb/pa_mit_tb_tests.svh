// ============================================================================
// pa_mit_tb_tests.svh : set-up, register and apply tests
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// Amplitudes of the directed tests in ADC LSB. The gain takes a noise of
// NOISE_SIGMA to about two output steps.
// verilog_format: off
localparam real NOISE_SIGMA = 8.0;
localparam int  PLAIN_GAIN  = -512;
localparam int  GAIN_TARGET = 48;
// verilog_format: on

// Reset values of the staging registers
function automatic pa_mit_port_cfg_t reset_settings();
  pa_mit_port_cfg_t cfg = '0;
  for (int stage = 0; stage < NUM_STAGES; stage++) cfg.notch[stage].pole = POLE_W'(MIN_POLE);
  return cfg;
endfunction

// Enabled port with blanking off, stages OFF and a set gain
function automatic pa_mit_port_cfg_t plain_settings(int gain = PLAIN_GAIN);
  pa_mit_port_cfg_t cfg = reset_settings();
  cfg.enable       = 1'b1;
  cfg.requant.mode = GAIN_SET;
  cfg.requant.gain = GAIN_W'(gain);
  return cfg;
endfunction

// Fixed threshold blanking with pre-blanking P and hold H
function automatic void set_fixed_blanking(ref pa_mit_port_cfg_t cfg, input int threshold,
                                           input int pre, input int hold, input int run_limit = 0);
  cfg.blank.enable    = 1'b1;
  cfg.blank.adaptive  = 1'b0;
  cfg.blank.threshold = ENV_W'(threshold);
  cfg.blank.pre       = PRE_W'(pre);
  cfg.blank.hold      = HOLD_W'(hold);
  cfg.blank.run_limit = RUN_W'(run_limit);
endfunction

// Adaptive blanking at factor/16 times the mean, which starts at mean_start
function automatic void set_adaptive_blanking(ref pa_mit_port_cfg_t cfg, input int factor,
                                              input int mean_start, input int mean_shift,
                                              input int pre, input int hold, input int run_limit);
  cfg.blank.enable     = 1'b1;
  cfg.blank.adaptive   = 1'b1;
  cfg.blank.factor     = FACTOR_W'(factor);
  cfg.blank.mean_start = ENV_W'(mean_start);
  cfg.blank.mean_shift = MEAN_SHIFT_W'(mean_shift);
  cfg.blank.pre        = PRE_W'(pre);
  cfg.blank.hold       = HOLD_W'(hold);
  cfg.blank.run_limit  = RUN_W'(run_limit);
endfunction

function automatic void set_notch(ref pa_mit_port_cfg_t cfg, input int stage,
                                  input pa_mit_notch_mode_e mode, input int pole, input int step,
                                  input int lock_on, input int lock_off);
  cfg.notch[stage].mode     = mode;
  cfg.notch[stage].freeze   = 1'b0;
  cfg.notch[stage].pole     = POLE_W'(pole);
  cfg.notch[stage].step     = STEP_W'(step);
  cfg.notch[stage].lock_on  = LOCK_W'(lock_on);
  cfg.notch[stage].lock_off = LOCK_W'(lock_off);
endfunction

function automatic void set_gain_loop(ref pa_mit_port_cfg_t cfg, input int target, input int period,
                                      input int step, input int gain);
  cfg.requant.mode   = GAIN_RUN;
  cfg.requant.target = TARGET_W'(target);
  cfg.requant.period = PERIOD_W'(period);
  cfg.requant.step   = LOOP_STEP_W'(step);
  cfg.requant.gain   = GAIN_W'(gain);
endfunction

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
// Strobes run from the first cycle, so strobes in reset are seen too
task automatic begin_test(pa_mit_tb_env env, longint limit, int window = MIN_WINDOW);
  env.cycle_limit = limit;
  env.resume();
  env.reset();
  env.host.set_window(window);
endtask

// Both ports with the same settings, applied at once
task automatic configure_both(pa_mit_tb_env env, pa_mit_port_cfg_t cfg, bit immediate = 1);
  for (int port = 0; port < NUM_PORTS; port++) env.host.stage(port, cfg);
  for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, immediate);
endtask

// Reads every snapshot word of both ports, and every live value
task automatic read_all_snapshots(pa_mit_tb_env env);
  pa_mit_tb_snapshot        snapshot;
  bit                [31:0] value;
  for (int port = 0; port < NUM_PORTS; port++) begin
    env.host.read_full_snapshot(port, snapshot);
    env.host.read_port(port, PORT_GAIN, value);
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      env.host.read_port(port, PORT_LIVE_Z_RE, value, stage);
      env.host.read_port(port, PORT_LIVE_Z_IM, value, stage);
      env.host.read_port(port, PORT_LIVE_LOCK, value, stage);
    end
  end
endtask

// Waits for the WINDOW event, reads every snapshot and clears the event
task automatic read_next_window(pa_mit_tb_env env, longint limit_cycles = 200000);
  bit seen;
  env.host.wait_event(IRQ_WINDOW, limit_cycles, seen);
  if (!seen) pa_tb_log::error("no WINDOW event");
  read_all_snapshots(env);
endtask

// Polls LIVE_LOCK of a stage until it reads `state`, within `samples` strobes
task automatic wait_lock(pa_mit_tb_env env, int port, int stage, bit state, longint samples,
                         output longint seen_at);
  bit [31:0] value;
  longint    limit = env.accepted + samples;
  seen_at = -1;
  while (env.accepted <= limit) begin
    env.host.read_port(port, PORT_LIVE_LOCK, value, stage);
    if (value[0] == state) begin
      seen_at = env.accepted;
      return;
    end
    env.wait_cycles(20);
  end
endtask

// ----------------------------------------------------------------------------
// smoke: both ports on noise through every unit, two windows
// ----------------------------------------------------------------------------
task automatic test_smoke(pa_mit_tb_env env);
  pa_mit_tb_pattern_source pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t        cfg = plain_settings();
  begin_test(env, 40000);
  env.source = pattern;
  pattern.add_pulse(0, 700, 20, 300.0);
  pattern.add_pulse(1, 1500, 5, 400.0);
  set_fixed_blanking(cfg, 100, 10, 20);
  configure_both(env, cfg);
  env.host.enable_irq(IRQ_ALL);
  read_next_window(env);
  read_next_window(env);
  env.drain();
endtask

// Legal settings drawn from the generator
function automatic pa_mit_port_cfg_t random_settings(pa_tb_rng rng);
  pa_mit_port_cfg_t cfg;
  cfg.enable           = rng.range(0, 3) != 0;
  cfg.blank.enable     = rng.range(0, 1);
  cfg.blank.adaptive   = rng.range(0, 1);
  cfg.blank.threshold  = ENV_W'(rng.range(0, (1 << ENV_W) - 1));
  cfg.blank.factor     = FACTOR_W'(rng.range(0, 255));
  cfg.blank.mean_start = ENV_W'(rng.range(0, (1 << ENV_W) - 1));
  cfg.blank.mean_shift = MEAN_SHIFT_W'(rng.range(0, 12));
  cfg.blank.pre        = PRE_W'(rng.range(0, 127));
  cfg.blank.hold       = HOLD_W'(rng.range(0, 4095));
  cfg.blank.run_limit  = RUN_W'(rng.range(0, 65535));
  for (int stage = 0; stage < NUM_STAGES; stage++) begin
    cfg.notch[stage].mode       = pa_mit_notch_mode_e'(rng.range(0, 3));
    cfg.notch[stage].freeze     = rng.range(0, 7) == 0;
    cfg.notch[stage].pole       = POLE_W'(rng.range(MIN_POLE, MAX_POLE));
    cfg.notch[stage].step       = STEP_W'(rng.range(0, 15));
    cfg.notch[stage].lock_on    = LOCK_W'(rng.range(0, 65535));
    cfg.notch[stage].lock_off   = LOCK_W'(rng.range(0, 65535));
    cfg.notch[stage].z_start.re = Z_W'(rng.range(-(1 << (Z_W - 1)), (1 << (Z_W - 1)) - 1));
    cfg.notch[stage].z_start.im = Z_W'(rng.range(-(1 << (Z_W - 1)), (1 << (Z_W - 1)) - 1));
  end
  cfg.requant.mode   = pa_mit_gain_mode_e'(rng.range(0, 2));
  cfg.requant.target = TARGET_W'(rng.range(0, 255));
  cfg.requant.period = PERIOD_W'(rng.range(0, 15));
  cfg.requant.step   = LOOP_STEP_W'(rng.range(0, 15));
  cfg.requant.gain   = GAIN_W'(rng.range(GAIN_MIN, GAIN_MAX));
  return cfg;
endfunction

// ----------------------------------------------------------------------------
// regs: reset values, read-back and read-only writes
// ----------------------------------------------------------------------------
task automatic read_every_register(pa_mit_tb_env env);
  bit [31:0] value;
  int        offsets[$];
  env.host.read_ok(REG_ID, value);
  env.host.read_ok(REG_SAMPLE_COUNT, value);
  env.host.read_ok(REG_WINDOW, value);
  env.host.read_ok(REG_SEQUENCE, value);
  env.host.read_ok(REG_IRQ_STATUS, value);
  env.host.read_ok(REG_IRQ_ENABLE, value);
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int offset = PORT_APPLY; offset <= PORT_REQUANT_GAIN; offset += 4) begin
      if (offset == 'h18 || offset == 'h1C) continue;
      env.host.read_port(port, offset, value);
    end
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      for (int offset = PORT_NOTCH_CTRL; offset <= PORT_NOTCH_Z_IM; offset += 4)
      env.host.read_port(port, offset, value, stage);
      for (int offset = PORT_LIVE_Z_RE; offset <= PORT_LIVE_LOCK; offset += 4)
      env.host.read_port(port, offset, value, stage);
    end
    snapshot_offsets(offsets);
    foreach (offsets[w]) env.host.read_ok(snapshot_register(port, offsets[w]), value);
  end
endtask

// Largest legal word of each staging register, from the register tables
// rather than the package widths, so that a narrowed width shows in a read
// verilog_format: off
localparam int        LARGEST_OFFSETS[7] = '{
    PORT_ENABLE, PORT_BLANK_CTRL, PORT_BLANK_LEVEL, PORT_BLANK_MEAN, PORT_BLANK_HOLD,
    PORT_REQUANT_CTRL, PORT_REQUANT_GAIN
};
localparam bit [31:0] LARGEST_WORDS[7] = '{
    32'h0000_0001,   // ENABLE
    32'h007F_0C03,   // PRE 127, MEAN_SHIFT 12, ADAPTIVE, ENABLE
    32'h00FF_03FF,   // FACTOR 255, THRESHOLD 1,023
    32'h0000_03FF,   // MEAN_START 1,023
    32'hFFFF_0FFF,   // RUN_LIMIT 65,535, HOLD 4,095
    32'hFF0F_0F02,   // TARGET 255, STEP 15, PERIOD 15, MODE SET
    32'h0000_03FF    // GAIN 1,023
};
localparam int        LARGEST_STAGE_OFFSETS[4] = '{
    PORT_NOTCH_CTRL, PORT_NOTCH_LOCK, PORT_NOTCH_Z_RE, PORT_NOTCH_Z_IM
};
localparam bit [31:0] LARGEST_STAGE_WORDS[4] = '{
    32'h000F_0713,   // STEP 15, POLE 7, FREEZE, MODE ON
    32'hFFFF_FFFF,   // LOCK_OFF and LOCK_ON 65,535
    32'h0001_FFFF,   // z real part 131,071
    32'h0001_FFFF    // z imaginary part 131,071
};
// verilog_format: on

task automatic test_regs(pa_mit_tb_env env);
  pa_mit_port_cfg_t        cfg;
  bit               [31:0] value;
  env.cycle_limit = 60000;

  // Reset values with no strobes
  env.stop();
  env.reset();
  read_every_register(env);

  // Read-back of every staging register, with random legal values
  for (int round = 0; round < 4; round++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg = random_settings(env.rng);
      env.host.stage(port, cfg);
      env.host.write_port(port, PORT_BLANK_LIMIT, env.rng.bits32());
      env.host.write_port(port, PORT_CLIP_LIMIT, env.rng.bits32());
    end
    env.host.set_window(env.rng.range(MIN_WINDOW, MAX_WINDOW));
    env.host.enable_irq(env.rng.bits32());
    read_every_register(env);

    // Live values hold the start values of the settings in force
    for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, 1);
    env.wait_cycles(10);
    read_every_register(env);
  end

  // Every staging field at its largest legal value. Signed fields take
  // their largest positive value, because all ones reads the same from a
  // field one bit narrower.
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (LARGEST_OFFSETS[w]) env.host.write_port(port, LARGEST_OFFSETS[w], LARGEST_WORDS[w]);
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      foreach (LARGEST_STAGE_OFFSETS[w])
      env.host.write_port(port, LARGEST_STAGE_OFFSETS[w], LARGEST_STAGE_WORDS[w], stage);
    end
    env.host.write_port(port, PORT_BLANK_LIMIT, 32'hFFFF_FFFF);
    env.host.write_port(port, PORT_CLIP_LIMIT, 32'hFFFF_FFFF);
  end
  env.host.set_window(MAX_WINDOW);
  read_every_register(env);
  for (int port = 0; port < NUM_PORTS; port++) env.host.apply_ok(port, 1);
  env.wait_cycles(10);
  read_every_register(env);

  // Bits that no field names, every bit of the global registers
  env.host.write_ok(REG_WINDOW, 32'hFFFF_FFE0 | 32'(MIN_WINDOW + 2));
  env.host.write_ok(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  env.host.write_ok(port_register(0, PORT_ENABLE), 32'hFFFF_FFFE);
  env.host.write_ok(port_register(1, PORT_NOTCH_Z_RE, 3), 32'hFFFF_FFFF);
  env.host.write_ok(port_register(1, PORT_NOTCH_Z_IM, 2), 32'h0002_0000);
  env.host.write_ok(port_register(0, PORT_REQUANT_GAIN), 32'hFFFF_F800);
  env.host.write_ok(port_register(1, PORT_REQUANT_GAIN), 32'h0000_03FF);
  read_every_register(env);

  // Read-only registers ignore writes without an error
  env.host.write_ok(REG_ID, 32'h0);
  env.host.write_ok(REG_SAMPLE_COUNT, 32'h1234);
  env.host.write_ok(REG_SEQUENCE, 32'h5);
  for (int port = 0; port < NUM_PORTS; port++) begin
    env.host.write_port(port, PORT_BUSY, 32'h1);
    env.host.write_port(port, PORT_APPLIED_AT, 32'hFFFF);
    env.host.write_port(port, PORT_GAIN, 32'h7);
    env.host.write_port(port, PORT_LIVE_Z_RE, 32'h100, 1);
    env.host.write_port(port, PORT_LIVE_LOCK, 32'h1, 3);
    env.host.write_ok(snapshot_register(port, SNAP_OVER), 32'h99);
    env.host.write_ok(snapshot_register(port, SNAP_REMOVED_HI, 3), 32'h99);
  end
  read_every_register(env);

  // Counters and live values with traffic, then a second reset
  env.resume();
  env.host.set_window(MIN_WINDOW);
  configure_both(env, plain_settings());
  env.wait_strobes(300);
  read_every_register(env);
  env.reset();
  read_every_register(env);
  env.drain();
  read_every_register(env);
endtask

// ----------------------------------------------------------------------------
// errors: every refusal of section 10 of the specification
// ----------------------------------------------------------------------------
task automatic test_errors(pa_mit_tb_env env);
  bit [      31:0] value;
  bit              accepted;
  int              unused_port[] = '{'h18, 'h1C, 'h3C, 'h8C, 'hC0, 'hFC};
  int              unused_snap[] = '{'h18, 'h1C, 'h30, 'h3C, 'hC0, 'hFC};
  bit [ADDR_W-1:0] outside    [] = '{'h0018, 'h00FC, 'h0300, 'h03FC, 'h0600, 'h8000, 'hFFFC};
  int              bad_windows[] = '{0, MIN_WINDOW - 1, MAX_WINDOW + 1, 31};
  begin_test(env, 60000);

  // Addresses outside the map and unused words inside it
  foreach (outside[a]) begin
    env.host.expect_error(1'b0, outside[a], 32'h0, "outside the map");
    env.host.expect_error(1'b1, outside[a], 32'h1, "outside the map");
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (unused_port[a]) begin
      env.host.expect_error(1'b0, port_register(port, unused_port[a]), 32'h0, "unused word");
      env.host.expect_error(1'b1, port_register(port, unused_port[a]), 32'h1, "unused word");
    end
    foreach (unused_snap[a]) begin
      env.host.expect_error(1'b0, snapshot_register(port, unused_snap[a]), 32'h0, "unused word");
      env.host.expect_error(1'b1, snapshot_register(port, unused_snap[a]), 32'h1, "unused word");
    end
  end

  // WINDOW out of range
  foreach (bad_windows[w])
    env.host.expect_error(1'b1, REG_WINDOW, 32'(bad_windows[w]), "WINDOW out of range");

  // Staging fields out of range
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int shift = 13; shift <= 15; shift++)
    env.host.expect_error(1'b1, port_register(port, PORT_BLANK_CTRL), 32'(shift) << 8,
                          "MEAN_SHIFT above 12");
    env.host.expect_error(1'b1, port_register(port, PORT_REQUANT_CTRL), 32'h3, "gain MODE 3");
    env.host.expect_error(1'b1, port_register(port, PORT_REQUANT_GAIN), 32'h0000_0400, "GAIN 1024");
    env.host.expect_error(1'b1, port_register(port, PORT_REQUANT_GAIN), 32'h0000_0FFF, "GAIN 4095");
    env.host.expect_error(1'b1, port_register(port, PORT_REQUANT_GAIN), 32'h0000_17FF,
                          "GAIN -2049");
    env.host.expect_error(1'b1, port_register(port, PORT_REQUANT_GAIN), 32'h0000_1000,
                          "GAIN -4096");
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      env.host.expect_error(1'b1, port_register(port, PORT_NOTCH_CTRL, stage), 32'h0000_0000,
                            "POLE 0");
      env.host.expect_error(1'b1, port_register(port, PORT_NOTCH_CTRL, stage), 32'h0000_0103,
                            "POLE 1");
    end
  end
  read_every_register(env);

  // APPLY while BUSY, then IMMEDIATE while BUSY, then APPLY once idle
  configure_both(env, plain_settings());
  env.wait_strobes(10);
  env.host.apply_ok(0);
  env.host.apply(0, 0, accepted);
  if (accepted) pa_tb_log::error("APPLY accepted while BUSY");
  env.host.read_port(0, PORT_BUSY, value);
  env.host.apply_ok(0, 1);
  env.host.apply_ok(0);
  env.host.wait_idle(0);
  env.host.apply_ok(0);
  env.host.apply_ok(1);
  env.host.apply(1, 0, accepted);
  if (accepted) pa_tb_log::error("APPLY accepted while BUSY");
  read_every_register(env);
  env.drain();
endtask

// The strobe that an APPLY aimed at a given cycle must mark, by the rule of
// section 6.2: the strobe of the cycle after the APPLY, or the next one.
function automatic void check_marked(bit [31:0] applied_at, longint count);
  if (applied_at != 32'(count))
    pa_tb_log::error($sformatf("APPLIED_AT reads %0d, the aimed strobe is %0d", applied_at, count));
endfunction

// ----------------------------------------------------------------------------
// apply_edges: APPLY completing in the cycle of a strobe and the cycle before
// ----------------------------------------------------------------------------
task automatic test_apply_edges(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  bit                      [31:0] value;
  bit                             accepted;
  begin_test(env, 80000);
  env.source = pattern;
  configure_both(env, cfg);
  env.wait_strobes(20);

  // Each APPLY changes the gain, so the output shows which sample it marked
  for (int round = 0; round < 8; round++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint target;
      longint count;
      cfg.requant.gain = GAIN_W'(PLAIN_GAIN + 64 * (round + 1) * (port == 0 ? 1 : -1));
      env.host.stage_requant(port, cfg.requant);
      env.host.wait_idle(port);
      env.plan_strobe(5, target, count);
      env.host.apply_at(port, target - (round % 2), 0, accepted);
      if (!accepted) pa_tb_log::error("APPLY aimed at a strobe refused");
      env.host.read_port(port, PORT_APPLIED_AT, value);
      check_marked(value, count + 1 - (round % 2));
      env.host.read_port(port, PORT_BUSY, value);
    end
  end

  // An APPLY that marks the strobe ending a window, and the one after it
  for (int round = 0; round < 2; round++) begin
    longint end_count = (env.accepted | ((longint'(1) << MIN_WINDOW) - 1));
    longint target;
    longint count;
    if (end_count - env.accepted < 20) end_count += longint'(1) << MIN_WINDOW;
    env.host.wait_idle(round);
    env.wait_count(end_count - 10);
    env.plan_strobe(int'(end_count - env.accepted) + round, target, count);
    env.host.apply_at(round, target - 1, 0, accepted);
    env.host.read_port(round, PORT_APPLIED_AT, value);
    check_marked(value, end_count + round);
  end
  read_next_window(env);

  // The same with IMMEDIATE set, at both edges
  for (int round = 0; round < 4; round++) begin
    longint target;
    longint count;
    env.plan_strobe(5, target, count);
    env.host.apply_at(round % NUM_PORTS, target - (round % 2), 1, accepted);
    env.host.read_port(round % NUM_PORTS, PORT_APPLIED_AT, value);
    check_marked(value, count + 1 - (round % 2));
    env.wait_strobes(140);
  end
  env.drain();
endtask

// ----------------------------------------------------------------------------
// apply_busy: refusal while BUSY, the end of BUSY, staging after APPLY
// ----------------------------------------------------------------------------
task automatic test_apply_busy(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  bit                      [31:0] value;
  bit                             accepted;
  begin_test(env, 120000);
  env.source = pattern;
  configure_both(env, cfg);
  env.wait_strobes(10);

  // Refused APPLYs through the whole BUSY time, polled every few cycles
  env.host.apply_ok(0);
  cfg.requant.gain = GAIN_W'(PLAIN_GAIN + 200);
  env.host.stage_requant(0, cfg.requant);
  do begin
    env.host.apply(0, 0, accepted);
    env.host.read_port(0, PORT_BUSY, value);
  end while (!accepted);
  env.host.read_port(0, PORT_APPLIED_AT, value);

  // Staging while BUSY leaves the pending settings alone
  cfg.requant.gain = GAIN_W'(PLAIN_GAIN - 300);
  env.host.stage_requant(0, cfg.requant);
  env.wait_strobes(200);
  env.host.apply_ok(0);

  // BUSY with strobes paused holds for the strobes, not for cycles
  env.host.wait_idle(0);
  env.host.apply_ok(1);
  env.wait_strobes(60);
  env.stop();
  env.wait_cycles(2000);
  env.host.apply(1, 0, accepted);
  if (accepted) pa_tb_log::error("APPLY accepted while BUSY with strobes paused");
  env.host.read_port(1, PORT_BUSY, value);
  env.resume();
  env.host.wait_idle(1);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// immediate_stopped: IMMEDIATE APPLY with strobes stopped and a mark in flight
// ----------------------------------------------------------------------------
task automatic test_immediate_stopped(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  bit                      [31:0] value;
  begin_test(env, 120000);
  env.source = pattern;
  pattern.add_tone(0, 150.0, 1.1e6);
  pattern.add_tone(1, 150.0, -2.3e6);
  configure_both(env, cfg);
  env.wait_strobes(300);

  // A mark in the delay line of port 0, then strobes stop
  cfg.requant.gain = GAIN_W'(PLAIN_GAIN - 256);
  set_fixed_blanking(cfg, 400, 20, 40);
  env.host.stage(0, cfg);
  env.host.apply_ok(0);
  env.wait_strobes(40);
  env.stop();
  env.wait_cycles(300);
  env.host.read_port(0, PORT_BUSY, value);

  // IMMEDIATE with new settings, while port 1 keeps its own
  cfg.requant.gain = GAIN_W'(PLAIN_GAIN + 128);
  env.host.stage(0, cfg);
  env.host.apply_ok(0, 1);
  env.host.read_port(0, PORT_BUSY, value);
  env.host.read_port(0, PORT_APPLIED_AT, value);
  env.host.read_port(0, PORT_GAIN, value);
  env.wait_cycles(100);
  env.resume();
  env.wait_strobes(400);

  // The same with a window mark in flight as well
  env.host.apply_ok(1);
  env.wait_count((env.accepted | 1023) + 20);
  env.stop();
  env.wait_cycles(200);
  env.host.apply_ok(1, 1);
  env.wait_cycles(50);
  env.resume();
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// immediate_pair: two IMMEDIATE APPLYs around the strobe of one sample n
// ----------------------------------------------------------------------------
// Port 0 is zero except samples N - 1, N and N + 1, of envelopes 100, 200 and
// 300 (powers 10,000, 40,000 and 90,000). Settings A (threshold 150) are in
// force and B (threshold 250) is staged. The first IMMEDIATE APPLY makes N
// its sample n, and a second one with B completes in the cycle of strobe N,
// so that its own n is N + 1. With `later` set, both come one strobe later.
// Two APB writes complete at least two cycles apart, so the first APPLY
// leads strobe N by two or three cycles.
task automatic immediate_pair_case(pa_mit_tb_env env, int lead, bit later, bit a_enabled);
  localparam int ENVELOPES[3] = '{100, 200, 300};
  pa_mit_tb_array_source        source;
  pa_mit_tb_snapshot            snapshot;
  pa_mit_port_cfg_t             settings_a = plain_settings();
  pa_mit_port_cfg_t             settings_b = plain_settings();
  longint                       window = longint'(1) << MIN_WINDOW;
  longint                       target;
  longint                       count;
  longint                       first_cycle;
  bit                           accepted;
  bit                    [31:0] value;

  set_fixed_blanking(settings_a, 150, 0, 0);
  set_fixed_blanking(settings_b, 250, 0, 0);
  settings_a.enable = a_enabled;
  env.host.configure(0, settings_a, 1);
  env.host.stage(0, settings_b);

  // Strobe N lies well inside a window
  env.wait_count((env.accepted | (window - 1)) + 1 + 200);
  env.plan_strobe(40, target, count);
  source = new(count - 1);
  foreach (ENVELOPES[s]) source.push(0, ENVELOPES[s], 0);
  env.source = source;

  first_cycle = later ? target : target - lead;
  env.host.apply_at(0, first_cycle, 1, accepted);
  if (!accepted) pa_tb_log::error("first IMMEDIATE APPLY refused");
  env.host.apply_at(0, first_cycle + (later ? STROBE_SPACING : lead), 1, accepted);
  if (!accepted) pa_tb_log::error("second IMMEDIATE APPLY refused");
  env.host.read_port(0, PORT_APPLIED_AT, value);
  check_marked(value, count + 1 + later);

  // The input figures of the window of sample N
  env.wait_count((count | (window - 1)) + DELAY_SAMPLES + 40);
  env.host.read_full_snapshot(0, snapshot);
  pa_tb_log::info($sformatf(
                  "N = %0d, first APPLY %0d cycles before strobe N%s, A %s: OVER %0d FULL_SCALE %0d IN_POWER %0d",
                  count, target - first_cycle, later ? " (one strobe later)" : "",
                  a_enabled ? "enabled" : "disabled", snapshot.value(SNAP_OVER),
                  snapshot.value(SNAP_FULL_SCALE), {snapshot.value(SNAP_IN_POWER_HI),
                                                    snapshot.value(SNAP_IN_POWER_LO)}));
  env.source = new();
  env.wait_strobes(DELAY_SAMPLES + 10);
endtask

task automatic test_immediate_pair(pa_mit_tb_env env);
  begin_test(env, 400000);
  configure_both(env, plain_settings());
  env.wait_strobes(20);
  for (int a_enabled = 1; a_enabled >= 0; a_enabled--) begin
    for (int lead = 2; lead <= 3; lead++) immediate_pair_case(env, lead, 0, a_enabled);
    immediate_pair_case(env, 0, 1, a_enabled);
  end
  env.drain();
endtask

// ----------------------------------------------------------------------------
// immediate_and_apply: an APPLY in the cycle of an IMMEDIATE APPLY's sample n
// ----------------------------------------------------------------------------
// Port 0 is zero except samples N - 1, N and N + 1, of envelopes 100, 200 and
// 300. Settings A (threshold 150) are in force and B is staged. An IMMEDIATE
// APPLY makes N its sample n, C is staged behind it, and an APPLY with C
// completes in the cycle of strobe N, so that it marks N + 1. C differs from
// B in the threshold, in the port enable, or in both. Where the enable
// changes, sample N is at full scale (511), so that FULL_SCALE tells which
// enable decided it.
typedef enum int {
  CHANGE_THRESHOLD,
  CHANGE_ENABLE,
  CHANGE_BOTH
} pa_mit_tb_change_e;

task automatic immediate_and_apply_case(pa_mit_tb_env env, pa_mit_tb_change_e change, int slack);
  localparam int ENVELOPES[3] = '{100, 200, 300};
  localparam int LEAD_STROBES = 10;
  pa_mit_tb_array_source        source;
  pa_mit_tb_snapshot            snapshot;
  pa_mit_port_cfg_t             settings_a = plain_settings();
  pa_mit_port_cfg_t             settings_b = plain_settings();
  pa_mit_port_cfg_t             settings_c;
  longint                       window = longint'(1) << MIN_WINDOW;
  int                           writes;
  int                           lead;
  int                           last_gap;
  longint                       target;
  longint                       count;
  longint                       first_cycle;
  bit                           accepted;
  bit                           error;
  bit                    [31:0] value;

  // Settings
  writes   = change == CHANGE_BOTH ? 2 : 1;
  lead     = 2 * writes + 2 + slack;
  last_gap = change == CHANGE_BOTH ? 8 : STROBE_SPACING;
  set_fixed_blanking(settings_a, 150, 0, 0);
  set_fixed_blanking(settings_b, 250, 0, 0);
  settings_b.enable = change != CHANGE_BOTH;
  settings_c = settings_b;
  if (change != CHANGE_ENABLE) settings_c.blank.threshold = ENV_W'(180);
  if (change != CHANGE_THRESHOLD) settings_c.enable = !settings_b.enable;
  env.host.configure(0, settings_a, 1);
  env.host.stage(0, settings_b);

  // Strobe N lies well inside a window. Each staging write between the two
  // APPLYs takes two cycles, so the IMMEDIATE APPLY completes four or five
  // cycles before strobe N, or six or seven with two registers to change.
  // With two registers, strobe N - 1 comes eight cycles before N, so that n
  // stays N.
  env.wait_count((env.accepted | (window - 1)) + 1 + 200);
  env.plan_strobe(0, target, count);
  repeat (LEAD_STROBES - 1) env.gaps.push_back(STROBE_SPACING);
  env.gaps.push_back(last_gap);
  target += longint'(LEAD_STROBES - 1) * STROBE_SPACING + last_gap;
  count += LEAD_STROBES;
  source = new(count - 1);
  foreach (ENVELOPES[s]) begin
    source.push(0, s == 1 && change != CHANGE_THRESHOLD ? ADC_MAX : ENVELOPES[s], 0);
  end
  env.source = source;

  // IMMEDIATE APPLY of B, staging of C, APPLY of C in the cycle of strobe N
  first_cycle = target - lead;
  env.host.apply_at(0, first_cycle, 1, accepted);
  if (!accepted) pa_tb_log::error("IMMEDIATE APPLY refused");
  if (change != CHANGE_ENABLE) begin
    env.host.write_at(port_register(0, PORT_BLANK_LEVEL), blank_level_word(settings_c.blank),
                      target - 2 * writes, error);
    if (error) pa_tb_log::error("staging write of BLANK_LEVEL refused");
  end
  if (change != CHANGE_THRESHOLD) begin
    env.host.write_at(port_register(0, PORT_ENABLE), 32'(settings_c.enable), target - 2, error);
    if (error) pa_tb_log::error("staging write of ENABLE refused");
  end
  env.host.apply_at(0, target, 0, accepted);
  if (!accepted) pa_tb_log::error("APPLY in the cycle of strobe N refused");
  env.host.read_port(0, PORT_APPLIED_AT, value);
  check_marked(value, count + 1);

  // Strobes N - 1 and N where they were aimed
  env.wait_strobes(2);
  if (env.accept_cycle(count) != target || env.accept_cycle(count - 1) > first_cycle)
    pa_tb_log::error($sformatf(
                     "strobes N - 1 and N accepted in cycles %0d and %0d, APPLYs in %0d and %0d",
                     env.accept_cycle(count - 1), env.accept_cycle(count), first_cycle, target));

  // The input figures of the window of sample N
  env.wait_count((count | (window - 1)) + DELAY_SAMPLES + 40);
  env.host.read_full_snapshot(0, snapshot);
  pa_tb_log::info($sformatf(
                  "N = %0d, IMMEDIATE APPLY %0d cycles before strobe N, change %s: OVER %0d FULL_SCALE %0d IN_POWER %0d",
                  count, lead, change.name(), snapshot.value(SNAP_OVER),
                  snapshot.value(SNAP_FULL_SCALE), {snapshot.value(SNAP_IN_POWER_HI),
                                                    snapshot.value(SNAP_IN_POWER_LO)}));
  env.source = new();
  env.wait_strobes(DELAY_SAMPLES + 10);
endtask

task automatic test_immediate_and_apply(pa_mit_tb_env env);
  pa_mit_tb_change_e changes[3] = '{CHANGE_THRESHOLD, CHANGE_ENABLE, CHANGE_BOTH};
  begin_test(env, 400000);
  configure_both(env, plain_settings());
  env.wait_strobes(20);
  foreach (changes[c]) begin
    for (int slack = 0; slack <= 1; slack++) immediate_and_apply_case(env, changes[c], slack);
  end
  env.drain();
endtask

// ----------------------------------------------------------------------------
// rate: strobes closer than five cycles in mid-traffic
// ----------------------------------------------------------------------------
task automatic test_rate(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  bit                      [31:0] value;
  begin_test(env, 120000);
  env.source = pattern;
  pattern.add_pulse(0, 500, 30, 400.0);
  set_fixed_blanking(cfg, 120, 16, 16);
  configure_both(env, cfg);
  env.host.enable_irq(32'(1) << IRQ_RATE);
  env.wait_strobes(200);

  // Each short gap from one to four cycles, then random spacing
  for (int gap = 1; gap < STROBE_SPACING; gap++) begin
    env.gaps.push_back(gap);
    env.gaps.push_back(STROBE_SPACING - gap);
    env.wait_strobes(20);
    env.host.read_status(value);
    env.host.clear_status(32'(1) << IRQ_RATE);
  end
  env.spacing      = SPACING_RATE;
  env.rate_percent = 20;
  env.wait_strobes(1200);
  read_all_snapshots(env);
  env.host.clear_status();
  env.spacing = SPACING_IRREGULAR;
  env.wait_strobes(400);
  env.spacing = SPACING_REGULAR;
  env.host.read_ok(REG_SAMPLE_COUNT, value);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// reset: reset in mid-traffic, with accesses in the first cycle after it
// ----------------------------------------------------------------------------
task automatic test_reset(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  bit                      [31:0] value;
  begin_test(env, 150000);
  env.source = pattern;
  pattern.add_tone(0, 120.0, 0.7e6);
  set_fixed_blanking(cfg, 200, 8, 8);
  configure_both(env, cfg);
  env.host.enable_irq(IRQ_ALL);

  // Reset with an apply mark and a window mark in flight
  env.wait_count(1023 + 30);
  env.host.apply_ok(0);
  env.wait_strobes(10);
  fork
    env.host.probe_reset(6, REG_SAMPLE_COUNT);
    env.reset(8, 1, REG_SAMPLE_COUNT);
  join
  read_every_register(env);

  // Reset a few cycles after the last, read of a staging register first
  env.host.set_window(MIN_WINDOW);
  configure_both(env, cfg);
  env.wait_strobes(700);
  env.reset(1, 1, port_register(1, PORT_BLANK_CTRL));
  env.host.read_ok(REG_SAMPLE_COUNT, value);
  read_every_register(env);

  // Reset with strobes in every cycle of the reset and right after it
  env.spacing = SPACING_RATE;
  env.reset(20, 1, REG_IRQ_STATUS);
  env.spacing = SPACING_REGULAR;
  read_every_register(env);
  env.host.set_window(MIN_WINDOW);
  configure_both(env, cfg);
  read_next_window(env);
  env.drain();
endtask

// ----------------------------------------------------------------------------
// status_clear: IRQ_STATUS cleared around the cycle that sets a bit
// ----------------------------------------------------------------------------
// Clears complete from two cycles before to two cycles after the cycle in
// which WINDOW or RATE is set. The model decides which clears win.
task automatic test_status_clear(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  bit                      [31:0] value;
  bit                             error;
  begin_test(env, 150000);
  env.source = pattern;
  configure_both(env, plain_settings());
  env.host.enable_irq(IRQ_ALL);

  // WINDOW is set D cycles after strobe c + 127, c being the window end
  for (int offset = -2; offset <= 2; offset++) begin
    longint end_count = (env.accepted | ((longint'(1) << MIN_WINDOW) - 1));
    longint target;
    longint count;
    if (end_count - env.accepted < 20) end_count += longint'(1) << MIN_WINDOW;
    env.wait_count(end_count + DELAY_SAMPLES - 10);
    env.plan_strobe(int'(end_count + DELAY_SAMPLES - env.accepted), target, count);
    env.host.write_at(REG_IRQ_STATUS, 32'(1) << IRQ_WINDOW, target + OUTPUT_DELAY + offset, error);
    env.host.read_status(value);
    env.host.clear_status();
  end

  // RATE is set in the cycle after an ignored strobe
  for (int offset = -2; offset <= 2; offset++) begin
    longint target;
    longint count;
    env.plan_strobe(0, target, count);
    env.gaps.push_back(2);
    env.gaps.push_back(STROBE_SPACING);
    env.host.write_at(REG_IRQ_STATUS, 32'(1) << IRQ_RATE, target + 3 + offset, error);
    env.host.read_status(value);
    env.host.clear_status();
    env.wait_strobes(10);
  end
  env.drain();
endtask
