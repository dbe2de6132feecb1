// ============================================================================
// pa_mit_tb_tests_resets.svh : one-cycle resets and late IMMEDIATE APPLYs
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
// rst_n low in cycle `at` alone, with a read of `address` whose setup phase
// is the first cycle after it
task automatic reset_at(pa_mit_tb_env env, longint at, bit [ADDR_W-1:0] address);
  @(negedge env.pins.clk);
  if (env.pins.cycle > at - 1)
    pa_tb_log::error($sformatf("reset for cycle %0d asked at cycle %0d", at, env.pins.cycle));
  while (env.pins.cycle < at - 1) @(negedge env.pins.clk);
  env.reset(1, 1, address);
endtask

// Settings, window and interrupts again after a reset
task automatic restart_after_reset(pa_mit_tb_env env, pa_mit_port_cfg_t cfg);
  read_every_register(env);
  env.host.set_window(MIN_WINDOW);
  configure_both(env, cfg);
  env.host.enable_irq(IRQ_ALL);
  env.wait_strobes(20);
endtask

// ----------------------------------------------------------------------------
// reset_one_cycle: rst_n low for one cycle while BUSY is set and at each copy
// of a window, and IMMEDIATE APPLYs that complete one or two cycles before
// the output of a marked sample leaves
// ----------------------------------------------------------------------------
task automatic test_reset_one_cycle(pa_mit_tb_env env);
  pa_mit_tb_pattern_source        pattern = new(env.rng, NOISE_SIGMA);
  pa_mit_port_cfg_t               cfg = plain_settings();
  // Cycles after strobe c that ends a window (its odd step, the blanker's
  // input copy and the delay line), and after t' = t_(c+127) (the copies of
  // the blanker's output, notch stages 0 and 2, the requantizer, the exit)
  int                             entry_offsets[] = '{1, 9, 200};
  int                             exit_offsets [] = '{9, 17, 23, 26, OUTPUT_DELAY};
  bit                      [31:0] value;
  bit                             accepted;
  begin_test(env, 400000);
  env.source = pattern;
  pattern.add_tone(0, 120.0, 0.7e6);
  pattern.add_pulse(1, 900, 40, 300.0);
  set_fixed_blanking(cfg, 200, 8, 8);
  configure_both(env, cfg);
  env.host.enable_irq(IRQ_ALL);
  env.wait_strobes(20);

  // One cycle of reset 100 to 400 cycles after an APPLY, while BUSY is set
  for (int round = 0; round < 4; round++) begin
    int port = round % NUM_PORTS;
    int delay = env.rng.range(100, 400);
    longint target;
    longint count;
    env.plan_strobe(5, target, count);
    env.host.apply_at(port, target - 1, 0, accepted);
    if (!accepted) pa_tb_log::error("APPLY refused");
    pa_tb_log::info($sformatf("port %0d: reset %0d cycles after an APPLY", port, delay));
    reset_at(env, target - 1 + delay, port_register(port, PORT_BUSY));
    restart_after_reset(env, cfg);
  end

  // One cycle of reset at each copy of a window, with SEQUENCE read after it
  foreach (entry_offsets[k]) begin
    longint end_count = (env.accepted | ((longint'(1) << MIN_WINDOW) - 1));
    longint target;
    longint count;
    if (end_count - env.accepted < 20) end_count += longint'(1) << MIN_WINDOW;
    env.wait_count(end_count - 10);
    env.plan_strobe(int'(end_count - env.accepted), target, count);
    reset_at(env, target + entry_offsets[k], REG_SEQUENCE);
    restart_after_reset(env, cfg);
  end
  foreach (exit_offsets[k]) begin
    longint end_count = (env.accepted | ((longint'(1) << MIN_WINDOW) - 1));
    longint target;
    longint count;
    if (end_count - env.accepted < 20) end_count += longint'(1) << MIN_WINDOW;
    env.wait_count(end_count + DELAY_SAMPLES - 10);
    env.plan_strobe(int'(end_count + DELAY_SAMPLES - env.accepted), target, count);
    reset_at(env, target + exit_offsets[k], snapshot_register(k % NUM_PORTS, SNAP_OVER));
    restart_after_reset(env, cfg);
  end

  // IMMEDIATE APPLY completing two cycles and one cycle before the output of
  // the marked sample leaves, on both ports
  for (int round = 0; round < 4; round++) begin
    int port = 1 - round % NUM_PORTS;
    int early = 2 - round / NUM_PORTS;
    longint target;
    longint count;
    longint exit_cycle;
    cfg.requant.gain = GAIN_W'(PLAIN_GAIN + 32 * (round + 1));
    env.host.stage_requant(port, cfg.requant);
    env.host.wait_idle(port);
    env.plan_strobe(5, target, count);
    env.host.apply_at(port, target - 1, 0, accepted);
    if (!accepted) pa_tb_log::error("APPLY refused");
    exit_cycle = target + longint'(DELAY_SAMPLES) * STROBE_SPACING + OUTPUT_DELAY;
    env.host.apply_at(port, exit_cycle - early, 1, accepted);
    if (!accepted) pa_tb_log::error("IMMEDIATE APPLY refused");
    env.host.read_port(port, PORT_BUSY, value);
    if (value[0]) pa_tb_log::error("BUSY set after an IMMEDIATE APPLY");
    env.wait_strobes(20);
  end

  // The same followed by one cycle of reset in the load cycle
  begin
    longint target;
    longint count;
    longint exit_cycle;
    env.host.wait_idle(1);
    env.plan_strobe(5, target, count);
    env.host.apply_at(1, target - 1, 0, accepted);
    exit_cycle = target + longint'(DELAY_SAMPLES) * STROBE_SPACING + OUTPUT_DELAY;
    fork
      env.host.apply_at(1, exit_cycle - 1, 1, accepted);
      reset_at(env, exit_cycle, port_register(1, PORT_BUSY));
    join
    restart_after_reset(env, cfg);
  end
  read_next_window(env);
  env.drain();
endtask
