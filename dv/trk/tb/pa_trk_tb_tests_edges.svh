// ============================================================================
// pa_trk_tb_tests_edges.svh : interval ends at the edges of a block
// ============================================================================

localparam int EDGE_INTERVALS = 3;
localparam int EDGE_PAIRS = 5;

// One channel and the place of its interval ends, a block offset from the
// test's base block and a sample position in that block
typedef struct {
  int lane;
  int slot;
  int port;
  int block;
  int position;
} block_edge_s;

// ----------------------------------------------------------------------------
// Interval ends from the code NCO
// ----------------------------------------------------------------------------
// Last sample m_e of interval `index` while the start words stay in force:
// m_e + 1 is the first m with CODE_FRAC + m R >= (index + 1) N L 2^32
function automatic longint interval_last(int index, int n, int code_len, bit [31:0] code_frac,
                                         bit [31:0] rate);
  longint boundary = (longint'(index + 1) * n * code_len) << 32;
  longint steps = (boundary - longint'(code_frac) + longint'(rate) - 1) / longint'(rate);
  return steps - 1;
endfunction

// Exact-rate C/A channel with a random code fraction whose first interval
// ends at sample `last`
function automatic pa_trk_tb_config edge_config(int channel, int port, longint last, int n);
  pa_trk_tb_signal signal = new(
      SIGNAL_CA, channel % 32 + 1, port, real'(rng.range(-3000, 3000)), 50.0, rng
  );
  bit [31:0] code_frac = rng.bits32();
  longint start = last - interval_last(0, n, 1023, code_frac, EXACT_RATE);
  pa_trk_tb_config cfg;
  signal.chip_rate = real'(EXACT_RATE) / 4294967296.0 * ADC_RATE;
  cfg              = signal.channel_config(start, 0, 'h8000, n, 2, channel % 16);
  cfg.code_rate    = EXACT_RATE;
  cfg.code_frac    = code_frac;
  plant.add_satellite(signal.make_satellite(start, 0, cfg.code_frac));
  return cfg;
endfunction

// ----------------------------------------------------------------------------
// block_edges: pairs of a slot-3 and a slot-0 channel whose intervals end on
// either side of a block edge or at both ends of one block
// ----------------------------------------------------------------------------
task automatic test_block_edges();
  // Each pair is a slot-3 channel, then a slot-0 channel
  block_edge_s edges[2*EDGE_PAIRS] = '{
      '{0, 3, 0, 0, 255},
      '{0, 0, 0, 1, 10},
      '{11, 3, 1, 2, 255},
      '{11, 0, 1, 3, 0},
      '{1, 3, 0, 4, 0},
      '{1, 0, 1, 4, 255},
      '{6, 3, 1, 7, 0},
      '{6, 0, 0, 6, 255},
      '{4, 3, 0, 8, 255},
      '{10, 0, 1, 9, 10}
  };
  string cases[EDGE_PAIRS] = '{
      "slot 3 on sample 255 of block b, slot 0 on sample 10 of block b + 1 in the same lane",
      "slot 3 on sample 255 of block b, slot 0 on sample 0 of block b + 1",
      "slot 3 on sample 0 and slot 0 on sample 255 of one block",
      "slot 0 on sample 255 of block b, slot 3 on sample 0 of block b + 1",
      "slot 3 on sample 255 of block b, slot 0 on sample 10 of block b + 1 in another lane"
  };
  int channels[2*EDGE_PAIRS];
  int epochs[2*EDGE_PAIRS];
  longint ends[2*EDGE_PAIRS][EDGE_INTERVALS];
  longint planned[2*EDGE_PAIRS][EDGE_INTERVALS];
  longint base_block;
  longint last_end = 0;
  pa_trk_tb_config cfg;
  setup(400_000);

  // Ends from the configuration, which must land on the planned samples
  base_block = samples.size() / BLOCK_PAIRS + 44;
  for (int p = 0; p < EDGE_PAIRS; p++) begin
    int n = rng.range(1, 2);
    epochs[2*p]   = n;
    epochs[2*p+1] = n;
  end
  foreach (edges[e]) begin
    channels[e] = 4 * edges[e].lane + edges[e].slot;
    for (int j = 0; j < EDGE_INTERVALS; j++)
    planned[e][j] = BLOCK_PAIRS * (base_block + edges[e].block) + edges[e].position +
        j * epochs[e] * EXACT_EPOCH;
    cfg = edge_config(channels[e], edges[e].port, planned[e][0], epochs[e]);
    for (int j = 0; j < EDGE_INTERVALS; j++) begin
      ends[e][j] = longint'(cfg.start_sample) +
          interval_last(j, epochs[e], cfg.code_len, cfg.code_frac, cfg.code_rate);
      if (ends[e][j] != planned[e][j])
        pa_tb_log::error($sformatf(
                         "channel %0d: interval %0d ends on sample %0d, planned %0d",
                         channels[e],
                         j,
                         ends[e][j],
                         planned[e][j]
                         ));
      if (ends[e][j] > last_end) last_end = ends[e][j];
    end
    host.configure(channels[e], cfg);
    host.start_ok(channels[e]);
    if (model.current(channels[e]).missed)
      pa_tb_log::error($sformatf("channel %0d missed its start", channels[e]));
  end
  host.read_masks();

  wait_samples(last_end + 2 * BLOCK_PAIRS);
  finish_records();

  // The model's records must end where the test planned them, and every one
  // of them must have been read and compared
  foreach (edges[e]) begin
    pa_trk_tb_life life = model.lives[channels[e]][0];
    if (life.records.size() < EDGE_INTERVALS || life.taken < EDGE_INTERVALS) begin
      pa_tb_log::error($sformatf(
                       "channel %0d: %0d records in the model, %0d read",
                       channels[e],
                       life.records.size(),
                       life.taken
                       ));
      continue;
    end
    for (int j = 0; j < EDGE_INTERVALS; j++) begin
      pa_trk_tb_record record = life.records[j];
      if (record.last_sample != ends[e][j] || record.last_sample != planned[e][j])
        pa_tb_log::error($sformatf(
                         "%s: the model ends it on sample %0d, the test on %0d, planned %0d",
                         record.describe(),
                         record.last_sample,
                         ends[e][j],
                         planned[e][j]
                         ));
    end
  end
  for (int p = 0; p < EDGE_PAIRS; p++)
    pa_tb_log::info(
        $sformatf(
        "channels %0d and %0d, N = %0d: %s", channels[2*p], channels[2*p+1], epochs[2*p], cases[p]
        ));
endtask
