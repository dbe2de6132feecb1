// ============================================================================
// pa_trk_tb_selfcheck.svh : checks of the codes, plant and model
// ============================================================================

// ----------------------------------------------------------------------------
// Codes
// ----------------------------------------------------------------------------
// The family table with INIT_B from the host's rules must give the same
// chips as the plant's generators
function automatic void check_code(string name, int family, int init_b, pa_tb_code code);
  pa_trk_tb_family setting = pa_trk_tb_host::family_setting(family);
  bit              chips                                            [];
  int              differ = 0;
  setting.generate_code(pa_trk_tb_host::init_a(family), init_b, code.length(), chips);
  foreach (chips[i]) if (chips[i] != code.primary[i]) differ++;
  if (differ > 0)
    pa_tb_log::error($sformatf("%s: the family generator differs in %0d chips", name, differ));
endfunction

function automatic void check_codes();
  int ca_octal[5] = '{'o1440, 'o1620, 'o1710, 'o1744, 'o1133};
  for (int prn = 1; prn <= 32; prn++)
  check_code($sformatf("C/A PRN %0d", prn), FAMILY_CA, pa_trk_tb_host::ca_init_b(prn),
             pa_tb_code::gps_ca(prn));
  for (int prn = 1; prn <= 5; prn++) begin
    int octal = pa_trk_tb_codes::first_ten_octal(pa_tb_code::gps_ca(prn));
    if (octal != ca_octal[prn-1])
      pa_tb_log::error($sformatf(
                       "C/A PRN %0d starts with %o, expected %o", prn, octal, ca_octal[prn-1]));
  end
  for (int prn = 1; prn <= 12; prn++) begin
    for (int pilot = 0; pilot < 2; pilot++)
    check_code($sformatf("L5 PRN %0d component %0d", prn, pilot), FAMILY_L5,
               pa_trk_tb_host::l5_init_b(prn, pilot), pa_trk_tb_codes::gps_l5(prn, pilot));
  end
  for (int prn = 1; prn <= 4; prn++) begin
    for (int pilot = 0; pilot < 2; pilot++)
    check_code($sformatf("E5a PRN %0d component %0d", prn, pilot), FAMILY_E5A,
               pa_trk_tb_host::e5a_init_b(prn, pilot), pa_trk_tb_codes::galileo_e5a(prn, pilot));
  end
endfunction

// ----------------------------------------------------------------------------
// Model against a direct correlation
// ----------------------------------------------------------------------------
// Runs a model channel over plant samples drawn here and compares the raw
// sums of its first interval with a floating-point correlation of the same
// samples, whose replica comes from the plant's codes and whose carrier is
// an exact phasor of amplitude 15. The phasor table's rounding leaves a few
// per mille.
function automatic void check_correlation(pa_trk_tb_kind_e kind, real doppler, int spacing);
  pa_tb_rng local_rng = new(seed + 101 * kind);
  pa_tb_plant local_plant = new(seed + 7 * kind);
  pa_trk_tb_samples local_samples = new();
  pa_trk_tb_signal signal = new(kind, 2, kind % 2, doppler, 55.0, local_rng);
  pa_trk_tb_family settings[NUM_FAMILIES];
  bit code_ram[] = new[CODE_WORDS * 32];
  pa_trk_tb_config cfg;
  pa_trk_tb_life life;
  pa_trk_tb_record record;
  longint start = 3 * BLOCK_PAIRS + 5;
  int epoch = 1;
  longint last;
  real direct[NUM_SUMS][2];
  real scale;
  string name = kind.name();

  foreach (settings[f]) settings[f] = pa_trk_tb_host::family_setting(f);
  void'(signal.place(0));
  for (int c = 0; c < NUM_COMPS; c++) begin
    pa_tb_code code = signal.component_code(c);
    if (code == null) continue;
    if (signal.memory())
      for (int i = 0; i < code.length(); i++) code_ram[32*signal.base[c]+i] = code.primary[i];
    for (int j = 0; j < code.secondary_length() && code.secondary_length() > 1; j++)
    code_ram[32*signal.sec_base[c]+j] = code.secondary[j];
  end
  cfg = signal.channel_config(start, epoch, spacing, 1, 0, 5);
  local_plant.add_satellite(signal.make_satellite(start, epoch, cfg.code_frac));
  life = new(9, cfg, 0, 0, settings, code_ram);

  // Samples up to the end of the first interval
  last = start + longint'(real'(signal.code_len) * ADC_RATE / signal.chip_rate) + 10;
  for (longint n = 0; n < last; n++) begin
    byte sample_i[NUM_PORTS];
    byte sample_q[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) local_plant.sample(p, n, sample_i[p], sample_q[p]);
    local_samples.push(sample_i[0], sample_q[0], sample_i[1], sample_q[1], 5 * n);
  end
  life.advance(local_samples);
  if (life.records.size() == 0) begin
    pa_tb_log::error($sformatf("%s: the model ends no interval", name));
    return;
  end
  record = life.records[0];

  // Direct correlation over the same samples
  foreach (direct[s, p]) direct[s][p] = 0.0;
  for (longint n = start; n <= record.last_sample; n++) begin
    longint m = n - start;
    longint code_phase = longint'(cfg.code_frac) + m * longint'(cfg.code_rate);
    real turns = real'(64'(longint'(cfg.carr_frac) + m * longint'($signed(
        cfg.carr_word
    ))) & 64'hFFFF_FFFF) / 4294967296.0;
    real angle = 2.0 * 3.14159265358979323846 * turns;
    real value_i = real'(local_samples.sample_i[cfg.port][n]);
    real value_q = real'(local_samples.sample_q[cfg.port][n]);
    real wiped_i = 15.0 * (value_i * $cos(angle) + value_q * $sin(angle));
    real wiped_q = 15.0 * (value_q * $cos(angle) - value_i * $sin(angle));
    for (int c = 0; c < NUM_COMPS; c++) begin
      pa_tb_code code = signal.component_code(c);
      if (code == null) continue;
      for (int t = 0; t < NUM_TAPS; t++) begin
        longint offset = longint'(spacing) << 16;
        longint position = code_phase + (t == SUM_EARLY ? offset : t == SUM_LATE ? -offset : 0);
        longint chip = (position >>> 32) + longint'(epoch) * signal.code_len;
        bit     value = code.chip(chip) ^ (cfg.boc & position[31]);
        direct[NUM_TAPS*c+t][0] += value ? -wiped_i : wiped_i;
        direct[NUM_TAPS*c+t][1] += value ? -wiped_q : wiped_q;
      end
    end
  end

  // Every sum within 1.5 % of the prompt magnitude of its component
  for (int c = 0; c < NUM_COMPS; c++) begin
    real prompt = $sqrt(direct[NUM_TAPS*c+1][0] ** 2 + direct[NUM_TAPS*c+1][1] ** 2);
    if (signal.component_code(c) == null) continue;
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int p = 0; p < 2; p++) begin
        real difference = real'(record.raw[NUM_TAPS*c+t][p]) - direct[NUM_TAPS*c+t][p];
        if (difference < 0.0) difference = -difference;
        if (difference > 0.015 * prompt)
          pa_tb_log::error($sformatf(
                           "%s: sum %0d part %0d is %0d, the direct correlation gives %.0f",
                           name,
                           NUM_TAPS * c + t,
                           p,
                           record.raw[NUM_TAPS*c+t][p],
                           direct[NUM_TAPS*c+t][p]
                           ));
      end
    end
    pa_tb_log::info($sformatf(
                    "%s component %0d: prompt %.0f, early %.0f, late %.0f",
                    name,
                    c,
                    prompt,
                    $sqrt(
                        direct[NUM_TAPS*c][0] ** 2 + direct[NUM_TAPS*c][1] ** 2
                    ),
                    $sqrt(
                        direct[NUM_TAPS*c+2][0] ** 2 + direct[NUM_TAPS*c+2][1] ** 2
                    )
                    ));
  end

  // The prompt must hold the signal, and combining must add the components
  scale = $sqrt(direct[1][0] ** 2 + direct[1][1] ** 2);
  if (scale < 1.0e5)
    pa_tb_log::error($sformatf("%s: the prompt sum %.0f holds no signal", name, scale));
  if (cfg.combine) begin
    real pilot = $sqrt(direct[NUM_TAPS+1][0] ** 2 + direct[NUM_TAPS+1][1] ** 2);
    int scaled_pilot;
    int scaled_combined;
    pa_trk_tb_record shifted;
    life = new(9, cfg, 0, 0, settings, code_ram);
    life.cfg.shift = 6;
    life.words.shift = 6;
    life.advance(local_samples);
    shifted         = life.records[0];
    scaled_pilot    = magnitude(shifted.words[REC_PILOT+1]);
    scaled_combined = magnitude(shifted.words[REC_COMBINED+1]);
    if (shifted.words[REC_FLAGS][FLAG_SIGN])
      pa_tb_log::error($sformatf("%s: the data symbol is +1, SIGN is set", name));
    if (real'(scaled_combined) < 1.9 * real'(scaled_pilot))
      pa_tb_log::error(
          $sformatf(
          "%s: combined prompt %0d against pilot prompt %0d", name, scaled_combined, scaled_pilot));
  end
endfunction

task automatic test_selfcheck();
  cycle_limit = 1000;
  check_codes();
  check_correlation(SIGNAL_CA, 2100.0, 'h8000);
  check_correlation(SIGNAL_L5, -3300.0, 'h4000);
  check_correlation(SIGNAL_E5A, 900.0, 'h2000);
  check_correlation(SIGNAL_E1, -1700.0, 'h1000);
endtask
