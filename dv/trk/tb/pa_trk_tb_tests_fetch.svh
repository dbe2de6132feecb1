// ============================================================================
// pa_trk_tb_tests_fetch.svh : memory-coded starts and fetch bursts
// ============================================================================

localparam int SHORT_CODE = 1023;
localparam bit [31:0] QUARTER_RATE = 32'h4000_0000;
localparam longint QUARTER_EPOCH = 4092;

// Random chips written to the code RAM from word `base` on
task automatic load_random_code(input int base, input int length);
  bit chips[];
  chips = new[length];
  foreach (chips[i]) chips[i] = rng.range(0, 1);
  host.load_bits(base, chips);
endtask

// Both components on 1,023-chip memory codes with BOC and secondary codes
// of 25 and 100 chips, at a quarter chip a sample
function automatic pa_trk_tb_config memory_pair_config(int port, longint start, int code_base,
                                                       int sec_base, int spacing, int tag);
  pa_trk_tb_config cfg = new();
  cfg.port         = port;
  cfg.data_en      = 1;
  cfg.pilot_en     = 1;
  cfg.boc          = 1;
  cfg.combine      = 1;
  cfg.rotation     = 2;
  cfg.code_len     = SHORT_CODE;
  cfg.n            = 1;
  cfg.shift        = 0;
  cfg.tag          = tag;
  cfg.start_sample = 32'(start);
  cfg.start_epoch  = rng.range(0, 65535);
  cfg.code_frac    = '0;
  cfg.carr_frac    = rng.bits32();
  cfg.carr_word    = 32'(rng.range(-200000, 200000));
  cfg.code_rate    = QUARTER_RATE;
  for (int c = 0; c < NUM_COMPS; c++) begin
    cfg.comp[c].memory    = 1;
    cfg.comp[c].base      = code_base + 32 * c;
    cfg.comp[c].sec_base  = sec_base + 4 * c;
    cfg.comp[c].sec_len   = c == COMP_DATA ? 25 : 100;
    cfg.comp[c].sec_start = rng.range(0, cfg.comp[c].sec_len - 1);
    cfg.comp[c].spacing   = spacing;
  end
  return cfg;
endfunction

// ----------------------------------------------------------------------------
// late_tap_start: twelve memory-coded channels, one in every lane's slot 0,
// started together at the first sample of block k + 2 with the late tap
// before S, so that their first samples read chip L - 1 and the secondary
// chip of epoch -1
// ----------------------------------------------------------------------------
task automatic test_late_tap_start();
  pa_trk_tb_config cfg;
  longint          block;
  setup(300_000);
  for (int l = 0; l < NUM_LANES; l++) begin
    load_random_code(64 * l, 2 * 32 * 32);
    load_random_code(1024 + 8 * l, 8 * 32);
  end
  block = samples.size() / BLOCK_PAIRS + 8;
  for (int l = 0; l < NUM_LANES; l++) begin
    cfg = memory_pair_config(l % 2, BLOCK_PAIRS * (block + 2), 64 * l, 1024 + 8 * l, 'h8000, l);
    cfg.code_frac = 32'(l) * 32'h0A00_0000;
    host.configure(NUM_SLOTS * l, cfg);
  end
  wait_samples(BLOCK_PAIRS * block + 2);
  for (int l = 0; l < NUM_LANES; l++) host.start_ok(NUM_SLOTS * l);
  if (samples.size() / BLOCK_PAIRS != block)
    pa_tb_log::error("the starts did not fall into one block");
  host.read_masks();
  run_intervals(BLOCK_PAIRS * (block + 2), 3, QUARTER_EPOCH);
  if (scoreboard.records_checked < 3 * NUM_LANES)
    pa_tb_log::error($sformatf("only %0d records read", scoreboard.records_checked));
endtask

// ----------------------------------------------------------------------------
// fetch_burst48: all 48 channels on one pair of memory codes with secondary
// codes on both components and one start sample, so that at every epoch
// every component of the slot's twelve lanes asks for a word and a
// secondary chip in the same cycle
// ----------------------------------------------------------------------------
task automatic test_fetch_burst48();
  pa_trk_tb_config cfg;
  longint          start;
  setup(700_000);
  load_random_code(0, 2 * 32 * 32);
  load_random_code(1024, 8 * 32);
  start = block_ahead(70);
  cfg   = memory_pair_config(0, start, 0, 1024, 'h0800, 0);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    cfg.port = c % 2;
    cfg.tag  = c % 16;
    host.configure(c, cfg);
    host.start_ok(c);
  end
  if (samples.size() >= start - 2 * BLOCK_PAIRS)
    pa_tb_log::error("the starts came too late for the common start sample");
  run_intervals(start, 4, QUARTER_EPOCH);
  if (scoreboard.records_checked < 4 * NUM_CHANNELS)
    pa_tb_log::error($sformatf("only %0d records read", scoreboard.records_checked));
endtask
