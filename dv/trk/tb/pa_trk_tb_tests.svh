// ============================================================================
// pa_trk_tb_tests.svh : tests of the tracker testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Reset and set-up
// ----------------------------------------------------------------------------
localparam longint INTERVAL_1MS = 81840;
localparam longint DRAIN_CYCLES = 20000;

// A code rate of exactly 1023/4096 chip a sample makes every C/A epoch last
// 4,096 samples, 16 blocks, so interval ends keep their place in the block.
localparam bit [31:0] EXACT_RATE = 32'd1072693248;
localparam longint EXACT_EPOCH = 4096;

int next_code_word = 0;

// Releases rst_n on a falling edge with a strobe in the first cycle
task automatic release_reset();
  @(posedge clk);
  adc_restart = 1;
  @(negedge clk);
  rst_n = 1'b1;
  host.reset_state();
endtask

task automatic assert_reset(input int cycles);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
endtask

task automatic setup(input longint limit);
  cycle_limit = limit;
  adc_enable  = 1;
  rst_n       = 1'b0;
  repeat (8) @(posedge clk);
  release_reset();
  next_code_word = 0;
  host.reader_on = 1;
  host.load_families();
endtask

task automatic wait_samples(input longint count);
  while (samples.size() < count) @(posedge clk);
endtask

task automatic wait_cycles(input longint count);
  repeat (count) @(posedge clk);
endtask

// First sample of the block `blocks` ahead of the filling one
function automatic longint block_ahead(int blocks);
  return (samples.size() / BLOCK_PAIRS + blocks) * BLOCK_PAIRS;
endfunction

// Cycle of the strobe of sample n at the nominal rate from the last one
function automatic longint strobe_cycle(longint n);
  longint last = samples.size() - 1;
  return samples.edge_cycle[last] + STROBE_CYCLES * (n - last);
endfunction

// ----------------------------------------------------------------------------
// Signals and channels
// ----------------------------------------------------------------------------
// Loads the signal's memory and secondary codes into free code RAM words
task automatic load_signal(input pa_trk_tb_signal signal);
  next_code_word = signal.place(next_code_word);
  for (int c = 0; c < NUM_COMPS; c++) begin
    pa_tb_code code = signal.component_code(c);
    if (code == null) continue;
    if (signal.memory()) host.load_bits(signal.base[c], code.primary);
    if (code.secondary_length() > 1) host.load_bits(signal.sec_base[c], code.secondary);
  end
endtask

// Places the signal in the plant and starts a channel on it at `start`
task automatic track(input int channel, input pa_trk_tb_signal signal, input longint start,
                     input int epoch, input int spacing, input int n, input int shift,
                     input int tag);
  pa_trk_tb_config cfg = signal.channel_config(start, epoch, spacing, n, shift, tag);
  plant.add_satellite(signal.make_satellite(start, epoch, cfg.code_frac));
  host.configure(channel, cfg);
  host.start_ok(channel);
endtask

// Reads every record, then checks that none is missing and the states
task automatic finish_records();
  bit [47:0] lost;
  host.drain(DRAIN_CYCLES);
  host.stop_reader();
  host.read_lost(lost);
  scoreboard.final_check(cycle, 4000, lost);
  if (lost != 0) pa_tb_log::error($sformatf("LOST reads %h", lost));
  host.read_masks();
endtask

function automatic void report_prompt(int channel);
  pa_trk_tb_record record = scoreboard.last_record[channel];
  if (record == null) return;
  pa_tb_log::info($sformatf(
                  "channel %0d seq %0d: data E %0d P %0d L %0d, pilot P %0d, combined P %0d",
                  channel,
                  record.seq,
                  magnitude(
                      record.words[REC_DATA]
                  ),
                  magnitude(
                      record.words[REC_DATA+1]
                  ),
                  magnitude(
                      record.words[REC_DATA+2]
                  ),
                  magnitude(
                      record.words[REC_PILOT+1]
                  ),
                  magnitude(
                      record.words[REC_COMBINED+1]
                  )
                  ));
endfunction

function automatic int magnitude(bit [31:0] word);
  real value_i = real'($signed(word[15:0]));
  real value_q = real'($signed(word[31:16]));
  return int'($sqrt(value_i * value_i + value_q * value_q));
endfunction

// ----------------------------------------------------------------------------
// smoke: a C/A channel on port 0 and an E5a channel on port 1
// ----------------------------------------------------------------------------
task automatic test_smoke();
  pa_trk_tb_signal ca;
  pa_trk_tb_signal e5a;
  longint          start_ca;
  longint          start_e5a;
  setup(2_000_000);
  ca  = new(SIGNAL_CA, 3, 0, 1200.0, 45.0, rng);
  e5a = new(SIGNAL_E5A, 1, 1, -2500.0, 45.0, rng);
  load_signal(e5a);
  start_ca  = block_ahead(3) + 17;
  start_e5a = block_ahead(4) + 200;
  track(5, ca, start_ca, 7, 'h8000, 1, 3, 1);
  track(42, e5a, start_e5a, 3, 'h4000, 1, 3, 2);
  host.read_masks();
  wait_samples(start_e5a + 3 * INTERVAL_1MS + 1000);
  finish_records();
  report_prompt(5);
  report_prompt(42);
  if (scoreboard.records_checked < 6)
    pa_tb_log::error($sformatf("only %0d records read", scoreboard.records_checked));
endtask

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
task automatic run_test(input string name);
  case (name)
    "smoke":          test_smoke();
    "selfcheck":      test_selfcheck();
    "regs":           test_regs();
    "early_start":    test_early_start();
    "signal_ca":      test_signal_ca();
    "signal_l5":      test_signal_l5();
    "signal_e5a":     test_signal_e5a();
    "signal_e1":      test_signal_e1();
    "mixed48":        test_mixed48();
    "stamps":         test_stamps();
    "commits":        test_commits();
    "stop_start":     test_stop_start();
    "start_edges":    test_start_edges();
    "commit_gaps":    test_commit_gaps();
    "memory_start":   test_memory_start();
    "fetch_burst":    test_fetch_burst();
    "long_interval":  test_long_interval();
    "fifo_full":      test_fifo_full();
    "rate":           test_rate();
    "reset":          test_reset();
    "reset_one_cycle": test_reset_one_cycle();
    "reset_dump_wait": test_reset_dump_wait();
    "saturation":     test_saturation();
    "acc_saturation": test_acc_saturation();
    "random_traffic": test_random_traffic();
    "stop_missed":    test_stop_missed();
    "late_tap_start": test_late_tap_start();
    "fetch_burst48":  test_fetch_burst48();
    "block_edges":    test_block_edges();
    "long_commit":    test_long_commit();
    "trial_snr":      test_trial_snr();
    "closed_loop":    test_closed_loop();
    default:          pa_tb_log::error($sformatf("unknown test %s", name));
  endcase
endtask

`include "pa_trk_tb_selfcheck.svh"
`include "pa_trk_tb_tests_regs.svh"
`include "pa_trk_tb_tests_signals.svh"
`include "pa_trk_tb_tests_timing.svh"
`include "pa_trk_tb_tests_targets.svh"
`include "pa_trk_tb_tests_stops.svh"
`include "pa_trk_tb_tests_fetch.svh"
`include "pa_trk_tb_tests_edges.svh"
`include "pa_trk_tb_tests_commits.svh"
`include "pa_trk_tb_tests_resets.svh"
