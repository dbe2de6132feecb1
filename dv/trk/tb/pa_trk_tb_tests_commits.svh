// ============================================================================
// pa_trk_tb_tests_commits.svh : commit of the longest interval
// ============================================================================

// ----------------------------------------------------------------------------
// long_commit: a C/A channel with 1 ms intervals takes a commit of N = 32,
// which applies from its second interval, and a STOP ends the channel inside
// that 32 ms interval, so the first interval gives the only record
// ----------------------------------------------------------------------------
task automatic test_long_commit();
  pa_trk_tb_signal ca;
  pa_trk_tb_config cfg;
  pa_trk_tb_words  words = new();
  longint          start;
  setup(1_500_000);
  ca    = new(SIGNAL_CA, 9, 0, 2500.0, 45.0, rng);
  start = block_ahead(4) + 29;
  cfg   = ca.channel_config(start, 0, 'h8000, MIN_N, 3, 1);
  track_config(7, ca, cfg, 0);

  wait_samples(start + 1000);
  words.carr_word = cfg.carr_word;
  words.code_rate = cfg.code_rate;
  words.n         = MAX_N;
  words.shift     = 8;
  words.tag       = 2;
  host.commit_ok(7, words);

  wait_samples(start + 2 * INTERVAL_1MS + 1000);
  host.stop_ok(7);
  finish_records();
  if (scoreboard.records_checked != 1)
    pa_tb_log::error($sformatf("%0d records read, expected 1", scoreboard.records_checked));
endtask
