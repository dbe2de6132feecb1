// ============================================================================
// pa_trk_tb_tests_signals.svh : tests of each signal type and of all channels
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Adds a satellite that no channel tracks
function automatic void add_other_satellite(int port, real cn0);
  pa_trk_tb_signal other = new(
      SIGNAL_CA, 20 + rng.range(0, 10), port, real'(rng.range(-4000, 4000)), cn0, rng
  );
  pa_tb_satellite satellite = other.make_satellite(0, 0, rng.bits32());
  satellite.chip_phase = rng.uniform() * 1023.0;
  plant.add_satellite(satellite);
endfunction

// Random data symbols, one per `epochs` primary periods
function automatic void add_symbols(pa_tb_satellite satellite, int count, int epochs);
  satellite.symbols = new[count];
  foreach (satellite.symbols[s]) satellite.symbols[s] = rng.bits32() >> 31;
  satellite.symbol_epochs = epochs;
endfunction

// Places the signal in the plant and starts a channel with the given
// configuration, changed by the caller
task automatic track_config(input int channel, input pa_trk_tb_signal signal,
                            input pa_trk_tb_config cfg, input int epoch);
  plant.add_satellite(signal.make_satellite(cfg.start_sample, epoch, cfg.code_frac));
  host.configure(channel, cfg);
  host.start_ok(channel);
endtask

// Runs until `intervals` periods of `length` samples have passed after the
// start, then reads and checks every record
task automatic run_intervals(input longint start, input int intervals, input longint length);
  wait_samples(start + intervals * length + 600);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// signal_ca: GPS C/A with data symbols and a Doppler ramp, two channels on
// one satellite, the second with an epoch count that wraps
// ----------------------------------------------------------------------------
task automatic test_signal_ca();
  pa_trk_tb_signal ca;
  pa_trk_tb_config cfg;
  longint          start;
  setup(2_500_000);
  add_other_satellite(1, 44.0);
  ca    = new(SIGNAL_CA, 7, 1, -3100.0, 47.0, rng);
  start = block_ahead(3) + 99;
  cfg   = ca.channel_config(start, 40, 'h4000, 1, 3, 6);
  track_config(13, ca, cfg, 40);
  add_symbols(ca.satellite, 64, 1);

  // The satellite accelerates away, carrier and code together
  ca.satellite.doppler_ramp   = -900.0;
  ca.satellite.chip_rate_ramp = -900.0 * 1.023e6 / 1575.42e6;
  cfg.comp[0].spacing         = 'h8000;
  cfg.n                       = 2;
  cfg.shift                   = 4;
  cfg.tag                     = 7;
  cfg.start_epoch             = 'hFFFF;
  host.configure(46, cfg);
  host.start_ok(46);
  run_intervals(start, 3, INTERVAL_1MS);
  report_prompt(13);
  report_prompt(46);
endtask

// ----------------------------------------------------------------------------
// signal_l5: GPS L5 I and Q, combined, with XA's short cycle in every epoch,
// and the pilot alone
// ----------------------------------------------------------------------------
task automatic test_signal_l5();
  pa_trk_tb_signal l5;
  pa_trk_tb_config cfg;
  longint          start;
  setup(2_000_000);
  add_other_satellite(0, 44.0);
  l5 = new(SIGNAL_L5, 5, 0, 2700.0, 46.0, rng);
  load_signal(l5);
  start = block_ahead(3) + 255;
  cfg   = l5.channel_config(start, 7, 'h2000, 1, 3, 11);
  track_config(30, l5, cfg, 7);
  add_symbols(l5.satellite, 50, 1);

  // The pilot alone on a second channel
  cfg.data_en  = 0;
  cfg.combine  = 0;
  cfg.rotation = 3;
  cfg.tag      = 1;
  host.configure(9, cfg);
  host.start_ok(9);
  run_intervals(start, 3, INTERVAL_1MS);
  report_prompt(30);
  report_prompt(9);
endtask

// ----------------------------------------------------------------------------
// signal_e5a: Galileo E5a I and Q, combining on and off, with the 100-chip
// secondary code crossing a word and wrapping
// ----------------------------------------------------------------------------
task automatic test_signal_e5a();
  pa_trk_tb_signal e5a;
  pa_trk_tb_signal e5a_late;
  pa_trk_tb_config cfg;
  longint          start;
  setup(2_000_000);
  add_other_satellite(1, 44.0);
  e5a = new(SIGNAL_E5A, 2, 1, -1800.0, 46.0, rng);
  load_signal(e5a);

  // Pilot secondary index 30 at the start, so epochs 31 and 32 straddle a
  // word of the secondary code
  start = block_ahead(3) + 3;
  cfg   = e5a.channel_config(start, 30, 'h4000, 1, 3, 12);
  track_config(20, e5a, cfg, 30);
  add_symbols(e5a.satellite, 40, 1);

  // A second satellite at plant epoch 98, so its pilot's secondary code
  // wraps after two epochs. Combining is off and the data taps are wide.
  e5a_late = new(SIGNAL_E5A, 3, 1, 2200.0, 46.0, rng);
  load_signal(e5a_late);
  cfg                 = e5a_late.channel_config(start + 517, 98, 'h8000, 1, 2, 13);
  cfg.combine         = 0;
  cfg.rotation        = 0;
  cfg.comp[1].spacing = 'h2000;
  track_config(27, e5a_late, cfg, 98);
  run_intervals(start + 517, 3, INTERVAL_1MS);
  report_prompt(20);
  report_prompt(27);
endtask

// ----------------------------------------------------------------------------
// signal_e1: Galileo E1 B and C memory codes with BOC(1,1) and a 25-chip
// secondary code, the data code wrapping past the last code RAM word, and
// code RAM writes beside the running channel
// ----------------------------------------------------------------------------
task automatic test_signal_e1();
  pa_trk_tb_signal e1;
  pa_trk_tb_config cfg;
  longint          start;
  longint          interval = 4 * INTERVAL_1MS;
  setup(4_000_000);
  add_other_satellite(0, 44.0);
  e1 = new(SIGNAL_E1, 11, 0, 1300.0, 46.0, rng);
  next_code_word = CODE_WORDS - 60;
  load_signal(e1);
  start = block_ahead(3) + 128;
  cfg   = e1.channel_config(start, 23, 'h1000, 1, 4, 14);
  track_config(36, e1, cfg, 23);
  add_symbols(e1.satellite, 30, 1);

  // All taps on the prompt on a second channel
  cfg.comp[0].spacing = 0;
  cfg.comp[1].spacing = 0;
  cfg.tag             = 15;
  host.configure(37, cfg);
  host.start_ok(37);

  // Writes to unused words while the channel fetches
  wait_samples(start + interval / 2);
  for (int w = 0; w < 64; w++) host.write_ok(REG_CODE + 4 * (1024 + 17 * w), rng.bits32());
  run_intervals(start, 2, interval);
  report_prompt(36);
endtask

// ----------------------------------------------------------------------------
// mixed48: every channel, all signal types on both ports, each ending an
// interval in one block
// ----------------------------------------------------------------------------
task automatic test_mixed48();
  pa_trk_tb_signal signals[NUM_CHANNELS];
  longint          start;
  setup(3_000_000);
  start = block_ahead(60);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    pa_trk_tb_kind_e kind = pa_trk_tb_kind_e'((c + c / 4) % 4);
    int              prn = kind == SIGNAL_E5A ? c / 4 % 4 + 1 : c / 4 + 1;
    signals[c] =
        new(kind, prn, (c / 4) % 2, real'(rng.range(-5000, 5000)), 42.0 + rng.range(0, 6), rng);
    load_signal(signals[c]);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int n = signals[c].kind == SIGNAL_E1 ? 1 : 1 << rng.range(0, 2);
    pa_trk_tb_config cfg = signals[c].channel_config(
        start + c, c, 'h1000 * rng.range(1, 8), n, 4, c % 16
    );
    if (signals[c].kind == SIGNAL_E1) cfg.shift = 5;
    track_config(c, signals[c], cfg, c);
  end
  host.read_masks();
  wait_samples(start + BLOCK_PAIRS);
  host.read_masks();
  run_intervals(start, 4, INTERVAL_1MS);
  host.read_masks();
  for (int c = 0; c < NUM_CHANNELS; c += 11) report_prompt(c);
endtask
