// ============================================================================
// pa_trk_tb_tests_targets.svh : trials of the loss, gain and loop targets
// ============================================================================

// ----------------------------------------------------------------------------
// Record capture
// ----------------------------------------------------------------------------
// Every record that the host reads over APB, taken from the pins as the POP
// completes, so a trial keeps exactly the words that the design gave.
bit                     trial_capture = 0;
bit              [31:0] trial_head        [RECORD_WORDS];
bit              [15:0] trial_head_read;
pa_trk_tb_record        trial_read        [           $];

always @(posedge clk) begin
  pa_trk_tb_record record;
  if (trial_capture && rst_n === 1'b1 && bus.psel === 1'b1 && bus.penable === 1'b1 &&
      bus.pready === 1'b1 && bus.pslverr === 1'b0) begin
    if (!bus.pwrite && bus.paddr >= REG_RECORD && bus.paddr < REG_RECORD + 4 * RECORD_WORDS) begin
      trial_head[(bus.paddr-REG_RECORD)/4]      = bus.prdata;
      trial_head_read[(bus.paddr-REG_RECORD)/4] = 1'b1;
    end else if (bus.pwrite && bus.paddr == REG_POP) begin
      record = new();
      if (trial_head_read != '1)
        pa_tb_log::error($sformatf("record popped with words %h unread", ~trial_head_read));
      record.words = trial_head;
      record.channel = trial_head[REC_HEAD][5:0];
      record.seq = trial_head[REC_HEAD][31:16];
      trial_read.push_back(record);
      trial_head_read = '0;
    end
  end
end

// ----------------------------------------------------------------------------
// Trial folder
// ----------------------------------------------------------------------------
function automatic string trial_folder();
  string folder;
  if (!$value$plusargs("TRIAL_DIR=%s", folder)) begin
    pa_tb_log::error($sformatf("%s needs +TRIAL_DIR", test_name));
    return "";
  end
  return folder;
endfunction

function automatic int trial_open(string folder, string name, string mode);
  int handle = $fopen({folder, "/", name}, mode);
  if (handle == 0) pa_tb_log::error($sformatf("cannot open %s/%s", folder, name));
  return handle;
endfunction

// Family table, code RAM words written since reset and channel configurations
function automatic void trial_write_setup(int handle, pa_trk_tb_config configs[$], int channels[$]);
  for (int f = 0; f < NUM_FAMILIES; f++)
  $fwrite(
      handle,
      "family %0d %08h %08h\n",
      f,
      scoreboard.families[f].word(
          0
      ),
      scoreboard.families[f].word(
          1
      )
  );
  for (int w = 0; w < CODE_WORDS; w++) begin
    bit [31:0] word = '0;
    if (!scoreboard.code_written[w]) continue;
    for (int i = 0; i < 32; i++) word[i] = scoreboard.code_ram[32*w+i];
    $fwrite(handle, "code %0d %08h\n", w, word);
  end
  foreach (configs[c]) begin
    $fwrite(handle, "channel %0d", channels[c]);
    for (int w = 0; w < CFG_WORDS; w++) $fwrite(handle, " %08h", configs[c].word(w));
    $fwrite(handle, "\n");
  end
endfunction

// Records as read, one a line
function automatic void trial_write_records(string folder);
  int handle = trial_open(folder, "records.txt", "w");
  if (handle == 0) return;
  foreach (trial_read[r]) begin
    foreach (trial_read[r].words[w])
    $fwrite(handle, "%s%08h", w == 0 ? "" : " ", trial_read[r].words[w]);
    $fwrite(handle, "\n");
  end
  $fclose(handle);
endfunction

// Unquantized samples first to last of one port, I and Q as little-endian
// doubles
function automatic void trial_write_samples(string folder, int port, longint first, longint last);
  int handle = trial_open(folder, $sformatf("samples_%0d.f64", port), "wb");
  if (handle == 0) return;
  if (plant.analog_i[port].size() <= last)
    pa_tb_log::error($sformatf(
                     "port %0d: %0d analog samples kept, the trial needs %0d",
                     port,
                     plant.analog_i[port].size(),
                     last + 1
                     ));
  for (longint k = first; k <= last && k < plant.analog_i[port].size(); k++) begin
    bit [63:0] value_i = $realtobits(plant.analog_i[port][k]);
    bit [63:0] value_q = $realtobits(plant.analog_q[port][k]);
    $fwrite(handle, "%u%u%u%u", value_i[31:0], value_i[63:32], value_q[31:0], value_q[63:32]);
  end
  $fclose(handle);
endfunction

// ----------------------------------------------------------------------------
// Signals of the trials
// ----------------------------------------------------------------------------
// A satellite of the same kind that shares the codes of `first`, so the
// code RAM holds them once
function automatic pa_trk_tb_signal trial_twin(pa_trk_tb_signal first, int port, real doppler);
  pa_trk_tb_signal twin = new(first.kind, first.prn, port, doppler, first.cn0, rng);
  twin.data_code  = first.data_code;
  twin.pilot_code = first.pilot_code;
  twin.base       = first.base;
  twin.sec_base   = first.sec_base;
  return twin;
endfunction

function automatic pa_trk_tb_kind_e trial_kind(string name);
  case (name)
    "ca":    return SIGNAL_CA;
    "l5":    return SIGNAL_L5;
    "e5a":   return SIGNAL_E5A;
    "e1":    return SIGNAL_E1;
    default: pa_tb_log::error($sformatf("unknown signal %s", name));
  endcase
  return SIGNAL_CA;
endfunction

// Channel numbers spread over every lane, then over the slots
function automatic int trial_channel(int index);
  return NUM_SLOTS * (index % NUM_LANES) + index / NUM_LANES;
endfunction

// ----------------------------------------------------------------------------
// trial_snr: prompt SNR of one signal type at 40 dB-Hz with the NCOs at the
// true rates, for the loss and combining-gain targets
// ----------------------------------------------------------------------------
// verilog_format: off
localparam real TRIAL_CN0           = 40.0;
localparam real TRIAL_DOPPLER       = 5000.0;
localparam int  TRIAL_CHANNELS      = 48;
localparam int  TRIAL_INTERVALS_1MS = 10;
localparam int  TRIAL_INTERVALS_4MS = 6;
localparam int  TRIAL_STAGGER       = 331;
localparam int  TRIAL_PRNS_CA       = 32;
localparam int  TRIAL_PRNS_L5       = 12;
localparam int  TRIAL_PRNS_E5A      = 4;
localparam int  TRIAL_PRNS_E1       = 12;
// verilog_format: on

task automatic test_trial_snr();
  string           folder = trial_folder();
  string           signal_name;
  pa_trk_tb_kind_e kind;
  pa_trk_tb_signal signals                        [$];
  pa_trk_tb_signal firsts                         [int];
  pa_trk_tb_config configs                        [$];
  int              channels                       [$];
  int              intervals;
  int              channel_count = TRIAL_CHANNELS;
  int              prns;
  longint          interval_length;
  longint          start;
  longint          last;
  int              handle;
  if (folder == "") return;
  if (!$value$plusargs("SIGNAL=%s", signal_name)) begin
    pa_tb_log::error("trial_snr needs +SIGNAL=ca, l5, e5a or e1");
    return;
  end
  kind = trial_kind(signal_name);
  intervals = kind == SIGNAL_E1 ? TRIAL_INTERVALS_4MS : TRIAL_INTERVALS_1MS;
  case (kind)
    SIGNAL_CA:  prns = TRIAL_PRNS_CA;
    SIGNAL_L5:  prns = TRIAL_PRNS_L5;
    SIGNAL_E5A: prns = TRIAL_PRNS_E5A;
    default:    prns = TRIAL_PRNS_E1;
  endcase
  interval_length   = kind == SIGNAL_E1 ? 4 * INTERVAL_1MS : INTERVAL_1MS;

  plant.keep_analog = 1;
  setup(longint'(intervals + 2) * interval_length * STROBE_CYCLES + 2_000_000);
  trial_capture = 1;

  // Half the channels on each port. Satellites of one PRN share its codes,
  // so that the E1 codes fit the code RAM.
  for (int c = 0; c < channel_count; c++) begin
    int              port = c % 2;
    real             doppler = TRIAL_DOPPLER * (2.0 * rng.uniform() - 1.0);
    int              prn = c / 2 % prns + 1;
    pa_trk_tb_signal signal;
    if (firsts.exists(prn)) begin
      signal = trial_twin(firsts[prn], port, doppler);
    end else begin
      signal = new(kind, prn, port, doppler, TRIAL_CN0, rng);
      load_signal(signal);
      firsts[prn] = signal;
    end
    signals.push_back(signal);
  end

  // Starts apart, so that satellites of one code on one port lie at least
  // four chips apart in code phase
  start = block_ahead(4 + channel_count);
  foreach (signals[c]) begin
    int shift = kind == SIGNAL_E1 ? 4 : 3;
    int spacing = kind == SIGNAL_E1 ? 'h1000 : 'h4000;
    pa_trk_tb_config cfg = signals[c].channel_config(
        start + TRIAL_STAGGER * c, c, spacing, 1, shift, 1
    );
    track_config(trial_channel(c), signals[c], cfg, c);
    configs.push_back(cfg);
    channels.push_back(trial_channel(c));
  end
  last = start + TRIAL_STAGGER * (channel_count - 1);
  last += longint'(intervals) * (interval_length + 100);
  wait_samples(last + 1);
  finish_records();
  trial_capture = 0;

  // Folder
  handle = trial_open(folder, "trial.txt", "w");
  if (handle == 0) return;
  $fwrite(handle, "seed %0d\nsignal %s\ncn0 %.3f\nintervals %0d\n", seed, signal_name, TRIAL_CN0,
          intervals);
  $fwrite(handle, "samples.first %0d\nsamples.count %0d\n", start, last - start + 1);
  foreach (signals[c])
    $fwrite(
        handle,
        "truth %0d %.17g %.17g %.17g\n",
        channels[c],
        signals[c].doppler,
        signals[c].chip_rate,
        signals[c].carrier_phase
    );
  trial_write_setup(handle, configs, channels);
  $fclose(handle);
  trial_write_records(folder);
  for (int port = 0; port < NUM_PORTS; port++) trial_write_samples(folder, port, start, last);
  pa_tb_log::info($sformatf(
                  "trial_snr %s: %0d channels of %0d intervals, %0d records read",
                  signal_name,
                  channel_count,
                  intervals,
                  trial_read.size()
                  ));
endtask

// ----------------------------------------------------------------------------
// closed_loop: host tracking loops on a mixed set of channels through a
// Doppler ramp
// ----------------------------------------------------------------------------
// verilog_format: off
localparam int  LOOP_CHANNELS    = 12;
localparam int  LOOP_STAGGER     = 97;
localparam real LOOP_CN0         = 40.0;
localparam real LOOP_DOPPLER     = 4000.0;
localparam real LOOP_SECONDS     = 0.050;
localparam real LOOP_RAMP_ON     = 0.010;
localparam real LOOP_RAMP_OFF    = 0.040;
localparam real LOOP_RAMP_L1     = 100.0;
localparam real LOOP_PHASE_START = 10.0 / 360.0;
localparam real LOOP_FREQ_START  = 2.0;
localparam real LOOP_PLL_HZ      = 40.0;
localparam real LOOP_DLL_GAIN    = 40.0;
localparam real LOOP_PHASE_LIMIT = 0.125;
localparam real L1_HZ            = 1575.42e6;
localparam real L5_HZ            = 1176.45e6;
localparam real TWO_32           = 4294967296.0;
localparam real TWO_PI           = 6.283185307179586;
// verilog_format: on

// One channel's loops. The carrier loop estimates phase, frequency and
// frequency rate from the prompt (third order). Each commit sets the words
// of the interval after next, since the next one has already begun when a
// record is read, and its carrier word steers the NCO onto the predicted
// phase at that interval's end. The code loop is carrier aided, with a
// first-order correction from the early-late discriminator.
class pa_trk_tb_loop;
  pa_trk_tb_host          host;
  pa_trk_tb_signal        signal;
  pa_trk_tb_config        cfg;
  int                     channel;
  real                    carrier_hz;
  real                    chip_hz;
  real                    spacing;
  real                    ramp;
  longint                 start;
  longint                 cycles_at_start;
  real                    alpha;
  real                    beta;
  real                    gamma;

  // ---- NCO bookkeeping ----
  bit              [31:0] plan_carr       [$];
  bit              [31:0] plan_rate       [$];
  longint                 theta_start;
  longint                 sample_start;
  int                     seq;

  // ---- Carrier estimate ----
  real                    phase;
  real                    frequency;
  real                    rate;
  real                    reference;

  // ---- Figures ----
  longint                 last_sample;
  real                    phase_errors    [$];
  real                    code_errors     [$];
  real                    plis            [$];
  longint                 ends            [$];

  function new(pa_trk_tb_host host, int channel, pa_trk_tb_signal signal, pa_trk_tb_config cfg);
    real omega;
    real period;
    this.host    = host;
    this.channel = channel;
    this.signal  = signal;
    this.cfg     = cfg;
    carrier_hz   = signal.kind == SIGNAL_L5 || signal.kind == SIGNAL_E5A ? L5_HZ : L1_HZ;
    chip_hz      = signal.code_len == 10230 ? 10.23e6 : 1.023e6;
    spacing      = real'(cfg.comp[COMP_DATA].spacing) / 65536.0;
    start        = longint'(cfg.start_sample);
    seq          = 0;
    last_sample  = start;
    theta_start  = longint'(cfg.carr_frac);
    sample_start = start;
    plan_carr    = '{cfg.carr_word, cfg.carr_word};
    plan_rate    = '{cfg.code_rate, cfg.code_rate};
    phase        = real'(cfg.carr_frac) / TWO_32;
    frequency    = real'($signed(cfg.carr_word)) * ADC_RATE / TWO_32;
    rate         = 0.0;
    reference    = real'(start);

    // Gains of a third-order loop of the given noise bandwidth
    period       = real'(cfg.n * cfg.code_len) / chip_hz;
    omega        = LOOP_PLL_HZ / 0.7845 * period;
    alpha        = 2.4 * omega;
    beta         = 1.1 * omega * omega;
    gamma        = omega * omega * omega / 2.0;
  endfunction

  // Whole carrier cycles between the plant's phase and the NCO at the start
  function void note_start();
    real difference = signal.satellite.angle_at(
        real'(start)
    ) / TWO_PI - real'(cfg.carr_frac) / TWO_32;
    cycles_at_start = longint'($floor(difference + 0.5));
  endfunction

  // Prompt turned back by the data-to-pilot rotation, so that the data
  // component lies on the real axis when the NCO follows the carrier
  function void aligned(bit [31:0] word, output real value_i, output real value_q);
    real i = real'($signed(word[15:0]));
    real q = real'($signed(word[31:16]));
    case (cfg.rotation)
      0: begin
        value_i = i;
        value_q = q;
      end
      1: begin
        value_i = q;
        value_q = -i;
      end
      2: begin
        value_i = -i;
        value_q = -q;
      end
      default: begin
        value_i = -q;
        value_q = i;
      end
    endcase
  endfunction

  static function real magnitude(bit [31:0] word);
    real i = real'($signed(word[15:0]));
    real q = real'($signed(word[31:16]));
    return $sqrt(i * i + q * q);
  endfunction

  // Samples from an interval start with code fraction `fraction` to the
  // end of an interval of N epochs at code rate `code_rate`
  function longint interval_samples(bit [31:0] fraction, bit [31:0] code_rate);
    longint span = (longint'(cfg.n) * cfg.code_len) << 32;
    return (span - longint'(fraction) + longint'(code_rate) - 1) / longint'(code_rate);
  endfunction

  task process(pa_trk_tb_record record);
    int tag = record.words[REC_HEAD][11:8];
    longint sample_end = longint'(record.words[REC_SAMPLE]);
    longint theta_end = longint'({record.words[REC_CARR_CYCLES], record.words[REC_CARR_FRAC]});
    bit [31:0] fraction = record.words[REC_CODE_FRAC];
    int prompt = cfg.combine ? REC_COMBINED : REC_DATA;
    real value_i;
    real value_q;
    real discriminator;
    real early;
    real late;
    real code_offset;
    real power;
    real middle;
    real step;
    real residual;
    real truth;
    longint next_length;
    longint theta_next;
    bit [31:0] fraction_next;
    longint length;
    real aiding;
    real chips;
    real target;
    longint carrier_word;
    longint code_rate;
    pa_trk_tb_words words = new();
    int expected_tag = seq < 2 ? cfg.tag : seq % 16;

    if (record.seq != seq)
      pa_tb_log::error($sformatf("loop %0d: record seq %0d, expected %0d", channel, record.seq, seq
                       ));
    if (tag != expected_tag)
      pa_tb_log::error($sformatf(
                       "loop %0d seq %0d: TAG %0d, expected %0d", channel, seq, tag, expected_tag));

    // Discriminators
    aligned(record.words[prompt+SUM_PROMPT], value_i, value_q);
    if (cfg.combine) discriminator = $atan2(value_q, value_i) / TWO_PI;
    else if (value_i != 0.0) discriminator = $atan(value_q / value_i) / TWO_PI;
    else discriminator = 0.0;
    early = magnitude(record.words[prompt+SUM_EARLY]);
    late = magnitude(record.words[prompt+SUM_LATE]);
    code_offset = early + late > 0.0 ? (early - late) / (early + late) : 0.0;
    if (cfg.boc) code_offset = code_offset * (1.0 - 3.0 * spacing) / 3.0;
    else code_offset = code_offset * (1.0 - spacing);

    // Figures against the plant
    truth = signal.satellite.angle_at(real'(sample_end)) / TWO_PI - real'(cycles_at_start);
    phase_errors.push_back(truth - real'(theta_end) / TWO_32);
    truth = signal.satellite.phase_at(real'(sample_end)) -
        real'(record.words[REC_FLAGS][31:16]) * cfg.code_len - real'(fraction) / TWO_32;
    code_errors.push_back(truth);
    power = value_i * value_i + value_q * value_q;
    plis.push_back(power > 0.0 ? (value_i * value_i - value_q * value_q) / power : 0.0);
    ends.push_back(sample_end);
    last_sample = sample_end;

    // Carrier estimate at the interval's middle
    middle = 0.5 * real'(sample_start + sample_end);
    step = (middle - reference) / ADC_RATE;
    phase += frequency * step + 0.5 * rate * step * step;
    frequency += rate * step;
    residual = 0.5 * real'(theta_start + theta_end) / TWO_32 + discriminator - phase;
    phase += alpha * residual;
    frequency += beta * residual / step;
    rate += 2.0 * gamma * residual / (step * step);
    reference = middle;

    // Words of the interval after next
    next_length = interval_samples(fraction, plan_rate[1]);
    theta_next = theta_end + longint'($signed(plan_carr[1])) * next_length;
    fraction_next = 32'(longint'(fraction) + next_length * longint'(plan_rate[1]) -
                        ((longint'(cfg.n) * cfg.code_len) << 32));
    step = (real'(sample_end + next_length) + 0.5 * real'(next_length) - reference) / ADC_RATE;
    aiding = frequency + rate * step;
    chips = chip_hz * (1.0 + aiding / carrier_hz) + LOOP_DLL_GAIN * code_offset;
    code_rate = longint'(chips / ADC_RATE * TWO_32);
    length = interval_samples(fraction_next, 32'(code_rate));
    step = (real'(sample_end + next_length + length) - reference) / ADC_RATE;
    target = phase + frequency * step + 0.5 * rate * step * step;
    carrier_word = longint'((target * TWO_32 - real'(theta_next)) / real'(length));

    words.carr_word = 32'(carrier_word);
    words.code_rate = 32'(code_rate);
    words.n = cfg.n;
    words.shift = cfg.shift;
    words.tag = (seq + 2) % 16;
    host.commit_ok(channel, words);

    void'(plan_carr.pop_front());
    void'(plan_rate.pop_front());
    plan_carr.push_back(words.carr_word);
    plan_rate.push_back(words.code_rate);
    theta_start  = theta_end;
    sample_start = sample_end;
    seq++;
  endtask
endclass

// Starts a frequency ramp at the next sample with the phase and its slope
// kept continuous, or ends it when `hz_per_second` is zero
function automatic void loop_ramp(pa_tb_satellite satellite, real hz_per_second, real chip_ratio);
  real k = real'(samples.size());
  real t = k / ADC_RATE;
  real angle = satellite.angle_at(k);
  real code_phase = satellite.phase_at(k);
  real doppler = satellite.doppler + satellite.doppler_ramp * t;
  real chip_rate = satellite.chip_rate + satellite.chip_rate_ramp * t;
  satellite.doppler_ramp   = hz_per_second;
  satellite.chip_rate_ramp = hz_per_second * chip_ratio;
  satellite.doppler        = doppler - hz_per_second * t;
  satellite.chip_rate      = chip_rate - satellite.chip_rate_ramp * t;
  satellite.carrier_phase  = 0.0;
  satellite.chip_phase     = 0.0;
  satellite.carrier_phase  = angle - satellite.angle_at(k);
  satellite.chip_phase     = code_phase - satellite.phase_at(k);
endfunction

task automatic test_closed_loop();
  string folder;
  pa_trk_tb_loop loops[$];
  pa_trk_tb_loop by_channel[NUM_CHANNELS];
  pa_trk_tb_kind_e kinds[4] = '{SIGNAL_CA, SIGNAL_E1, SIGNAL_L5, SIGNAL_E5A};
  longint start;
  longint ramp_on;
  longint ramp_off;
  int ramp_stage = 0;
  int next = 0;
  bit done = 0;
  int handle;
  void'($value$plusargs("TRIAL_DIR=%s", folder));
  setup(longint'((LOOP_SECONDS + 0.004) * ADC_RATE) * STROBE_CYCLES + 2_000_000);
  trial_capture = 1;

  // Three channels of each signal, L1 and E1 on port 0, L5 and E5a on port 1
  start = block_ahead(4 + LOOP_CHANNELS);
  for (int index = 0; index < LOOP_CHANNELS; index++) begin
    pa_trk_tb_kind_e kind = kinds[index%4];
    int              port = kind == SIGNAL_L5 || kind == SIGNAL_E5A;
    int              prn = kind == SIGNAL_E5A ? index / 4 + 1 : index + 1;
    real             doppler = LOOP_DOPPLER * (2.0 * rng.uniform() - 1.0);
    real             sign = (index + index / 4) % 2 == 0 ? 1.0 : -1.0;
    int              spacing = kind == SIGNAL_CA ? 'h8000 : kind == SIGNAL_E1 ? 'h2000 : 'h4000;
    int              channel = trial_channel(index);
    pa_trk_tb_signal signal = new(kind, prn, port, doppler, LOOP_CN0, rng);
    pa_trk_tb_config cfg;
    pa_tb_satellite  satellite;
    pa_trk_tb_loop   loop;
    int              symbol_epochs;
    load_signal(signal);
    cfg = signal.channel_config(start + LOOP_STAGGER * index, index, spacing, 1,
                                kind == SIGNAL_E1 ? 4 : 3, 0);

    // Start errors of the NCOs: phase, frequency and a quarter of the spacing
    cfg.carr_word = cfg.carr_word - 32'(longint'(sign * LOOP_FREQ_START / ADC_RATE * TWO_32));
    satellite = signal.make_satellite(cfg.start_sample, index, cfg.code_frac);
    satellite.carrier_phase += sign * LOOP_PHASE_START * TWO_PI;
    satellite.chip_phase += sign * 0.25 * real'(spacing) / 65536.0;
    case (kind)
      SIGNAL_CA:  symbol_epochs = 20;
      SIGNAL_L5:  symbol_epochs = 10;
      SIGNAL_E5A: symbol_epochs = 20;
      default:    symbol_epochs = 1;
    endcase
    add_symbols(satellite, 64, symbol_epochs);
    plant.add_satellite(satellite);

    loop = new(host, channel, signal, cfg);
    loop.ramp = sign * LOOP_RAMP_L1 * loop.carrier_hz / L1_HZ;
    loop.note_start();
    loops.push_back(loop);
    by_channel[channel] = loop;
    host.configure(channel, cfg);
    host.start_ok(channel);
  end
  ramp_on  = start + longint'(LOOP_RAMP_ON * ADC_RATE);
  ramp_off = start + longint'(LOOP_RAMP_OFF * ADC_RATE);

  // Loops
  while (!done) begin
    while (next < trial_read.size()) begin
      pa_trk_tb_record record = trial_read[next++];
      if (by_channel[record.channel] == null)
        pa_tb_log::error($sformatf("record of channel %0d, which no loop runs", record.channel));
      else by_channel[record.channel].process(record);
    end
    if (ramp_stage == 0 && samples.size() >= ramp_on) begin
      foreach (loops[l])
      loop_ramp(loops[l].signal.satellite, loops[l].ramp, loops[l].chip_hz / loops[l].carrier_hz);
      ramp_stage = 1;
    end
    if (ramp_stage == 1 && samples.size() >= ramp_off) begin
      foreach (loops[l]) loop_ramp(loops[l].signal.satellite, 0.0, 0.0);
      ramp_stage = 2;
    end
    done = 1;
    foreach (loops[l])
    if (loops[l].last_sample - loops[l].start < longint'(LOOP_SECONDS * ADC_RATE)) done = 0;
    repeat (16) @(posedge clk);
  end
  finish_records();
  trial_capture = 0;

  // Lock and figures
  if (folder != "") handle = trial_open(folder, "loop.txt", "w");
  else handle = 0;
  foreach (loops[l]) begin
    pa_trk_tb_loop loop = loops[l];
    real           phase_max = 0.0;
    real           code_max = 0.0;
    real           pli = 0.0;
    foreach (loop.phase_errors[r]) begin
      phase_max = loop.phase_errors[r] > phase_max ? loop.phase_errors[r] : phase_max;
      phase_max = -loop.phase_errors[r] > phase_max ? -loop.phase_errors[r] : phase_max;
      code_max  = loop.code_errors[r] > code_max ? loop.code_errors[r] : code_max;
      code_max  = -loop.code_errors[r] > code_max ? -loop.code_errors[r] : code_max;
      pli += loop.plis[r] / loop.plis.size();
    end
    pa_tb_log::info($sformatf(
                    {
                      "loop %0d %s port %0d ramp %.1f Hz/s, %0d records over %.1f ms, ",
                      "phase error up to %.1f deg, code error up to %.4f chip, ",
                      "spacing %.4f chip, PLI %.2f"
                    },
                    loop.channel,
                    loop.signal.kind.name(),
                    loop.signal.port,
                    loop.ramp,
                    loop.phase_errors.size(),
                    real'(loop.last_sample - loop.start) / ADC_RATE * 1e3,
                    phase_max * 360.0,
                    code_max,
                    loop.spacing,
                    pli
                    ));
    if (phase_max >= LOOP_PHASE_LIMIT || code_max >= loop.spacing)
      pa_tb_log::error($sformatf("loop %0d lost lock", loop.channel));
    if (handle != 0) begin
      $fwrite(handle, "channel %0d %s %0d %0d %.6f %.3f %.3f\n", loop.channel,
              loop.signal.kind.name(), loop.signal.port, loop.start, loop.spacing, loop.ramp,
              loop.signal.doppler);
      foreach (loop.phase_errors[r])
      $fwrite(
          handle,
          "record %0d %0d %0d %.6f %.6f %.4f\n",
          loop.channel,
          r,
          loop.ends[r],
          loop.phase_errors[r],
          loop.code_errors[r],
          loop.plis[r]
      );
    end
  end
  if (handle != 0) $fclose(handle);
endtask
