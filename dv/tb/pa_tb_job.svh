// ============================================================================
// pa_tb_job.svh : job settings, register words and reports
// ============================================================================

class pa_tb_job;
  // ---- Fields of the staging registers ----
  int           tag;
  int           port;
  int           mode;
  int           code_buf;
  int           periods_m1;
  int           npart;
  int           k_m1;
  int           tap_bank;
  int           presum;
  int           out_shift;
  int           dump_shift;
  int           mag_shift;
  int           excl;
  int           code_len;
  int           start_chip;
  int           start_sample;
  int           code_steps_m1;
  int           dopp_steps_m1;
  bit    [31:0] sec_code;
  int           sec_len_m1;
  int           sec_start;
  bit    [31:0] carr_start;
  bit    [31:0] carr_step;
  bit    [31:0] rate;
  bit    [31:0] cdopp_start;
  bit    [31:0] cdopp_step;
  bit    [31:0] lobe;

  // ---- Snapshot taken at submit ----
  bit           code          [];
  int           taps          [MAX_TAPS];
  int           ntaps_m1;
  string        name;

  function new(string name = "job");
    this.name     = name;
    tag           = 0;
    port          = 0;
    mode          = MODE_BPSK10;
    code_buf      = 0;
    periods_m1    = 0;
    npart         = 8;
    k_m1          = 0;
    tap_bank      = 0;
    presum        = 0;
    out_shift     = 8;
    dump_shift    = 4;
    mag_shift     = 6;
    excl          = 2;
    code_len      = 4092;
    start_chip    = 0;
    start_sample  = 0;
    code_steps_m1 = 0;
    dopp_steps_m1 = 0;
    sec_code      = 0;
    sec_len_m1    = 0;
    sec_start     = 0;
    carr_start    = 0;
    carr_step     = 0;
    rate          = 32'h4000_0000;
    cdopp_start   = 0;
    cdopp_step    = 0;
    lobe          = 0;
    ntaps_m1      = 0;
    foreach (taps[t]) taps[t] = 0;
  endfunction

  function pa_tb_job copy();
    pa_tb_job other = new(name);
    other.tag = tag;
    other.port = port;
    other.mode = mode;
    other.code_buf = code_buf;
    other.periods_m1 = periods_m1;
    other.npart = npart;
    other.k_m1 = k_m1;
    other.tap_bank = tap_bank;
    other.presum = presum;
    other.out_shift = out_shift;
    other.dump_shift = dump_shift;
    other.mag_shift = mag_shift;
    other.excl = excl;
    other.code_len = code_len;
    other.start_chip = start_chip;
    other.start_sample = start_sample;
    other.code_steps_m1 = code_steps_m1;
    other.dopp_steps_m1 = dopp_steps_m1;
    other.sec_code = sec_code;
    other.sec_len_m1 = sec_len_m1;
    other.sec_start = sec_start;
    other.carr_start = carr_start;
    other.carr_step = carr_step;
    other.rate = rate;
    other.cdopp_start = cdopp_start;
    other.cdopp_step = cdopp_step;
    other.lobe = lobe;
    other.code = code;
    other.taps = taps;
    other.ntaps_m1 = ntaps_m1;
    return other;
  endfunction

  // ---- Derived values ----
  function int spc();
    return (mode == MODE_BOC_DIR) ? 6 : 2;
  endfunction

  function int interval_length();
    return (periods_m1 + 1) * code_len * spc();
  endfunction

  function int intervals();
    return k_m1 + 1;
  endfunction

  function int code_passes();
    return code_steps_m1 + 1;
  endfunction

  function int passes();
    return (code_steps_m1 + 1) * (dopp_steps_m1 + 1);
  endfunction

  function longint code_offset(int pass);
    longint period = longint'(code_len) * spc();
    longint first = longint'(start_chip) * spc() + start_sample;
    return (first + 1024 * longint'(pass % code_passes())) % period;
  endfunction

  function int doppler_step(int pass);
    return pass / code_passes();
  endfunction

  function bit [31:0] carrier_word(int pass, int interval);
    bit [31:0] word = carr_start + carr_step * doppler_step(pass);
    if (mode == MODE_BOC_SIDE) word = (interval % 2 == 0) ? word + lobe : word - lobe;
    return word;
  endfunction

  function bit [31:0] code_word(int pass);
    return rate + cdopp_start + cdopp_step * doppler_step(pass);
  endfunction

  // Resampled rate of a pass in samples per second
  function real sample_rate(int pass);
    return real'(code_word(pass)) / 4294967296.0 * ADC_RATE / real'(1 << presum);
  endfunction

  function real carrier_frequency(int pass, int interval);
    bit  [31:0] word = carrier_word(pass, interval);
    real        value = real'(word);
    if (word[31]) value -= 4294967296.0;
    return value / 4294967296.0 * ADC_RATE;
  endfunction

  // Carrier of a pass without the side-band lobe offset
  function real center_frequency(int pass);
    bit  [31:0] word = carr_start + carr_step * doppler_step(pass);
    real        value = real'(word);
    if (word[31]) value -= 4294967296.0;
    return value / 4294967296.0 * ADC_RATE;
  endfunction

  // ---- Staging register words ----
  function bit [31:0] mode_word();
    bit [31:0] word = '0;
    word[7:0]   = tag;
    word[8]     = port;
    word[10:9]  = mode;
    word[11]    = code_buf;
    word[13:12] = periods_m1;
    word[18:14] = npart;
    word[24:19] = k_m1;
    word[25]    = tap_bank;
    word[27:26] = presum;
    return word;
  endfunction

  function bit [31:0] shift_word();
    bit [31:0] word = '0;
    word[4:0]   = out_shift;
    word[11:8]  = dump_shift;
    word[15:12] = mag_shift;
    word[19:16] = excl;
    return word;
  endfunction

  function bit [31:0] code_len_word();
    bit [31:0] word = '0;
    word[13:0]  = code_len;
    word[29:16] = start_chip;
    return word;
  endfunction

  function bit [31:0] steps_word();
    bit [31:0] word = '0;
    word[2:0]   = start_sample;
    word[15:8]  = code_steps_m1;
    word[23:16] = dopp_steps_m1;
    return word;
  endfunction

  function bit [31:0] sec_word();
    bit [31:0] word = '0;
    word[4:0]  = sec_len_m1;
    word[12:8] = sec_start;
    return word;
  endfunction

  // Address and data of every staging register
  function void staging(output bit [15:0] address[12], output bit [31:0] data[12]);
    address = '{
        REG_JOB_MODE,
        REG_JOB_SHIFT,
        REG_JOB_CODE,
        REG_JOB_STEPS,
        REG_JOB_SEC_CODE,
        REG_JOB_SEC,
        REG_JOB_CARR_START,
        REG_JOB_CARR_STEP,
        REG_JOB_RATE,
        REG_JOB_CDOPP_START,
        REG_JOB_CDOPP_STEP,
        REG_JOB_LOBE
    };
    data = '{
        mode_word(),
        shift_word(),
        code_len_word(),
        steps_word(),
        sec_code,
        sec_word(),
        carr_start,
        carr_step,
        rate,
        cdopp_start,
        cdopp_step,
        lobe
    };
  endfunction

  // ---- Range check of section 5 ----
  function bit in_range();
    int cdopp = int'(cdopp_start);
    int cdopp_delta = int'(cdopp_step);
    if (npart < MIN_PARTIALS || npart > MAX_PARTIALS) return 0;
    if (mode == MODE_BPSK10 && periods_m1 != 0) return 0;
    if (out_shift > OUT_SHIFT_MAX) return 0;
    if (code_len < MIN_CODE_LEN || code_len > MAX_CODE_LEN) return 0;
    if (start_chip >= code_len) return 0;
    if (start_sample >= spc()) return 0;
    if (sec_start > sec_len_m1) return 0;
    if (rate == 0 || rate > RATE_MAX) return 0;
    if (cdopp > CDOPP_START_MAX || cdopp < -CDOPP_START_MAX) return 0;
    if (cdopp_delta > CDOPP_STEP_MAX || cdopp_delta < -CDOPP_STEP_MAX) return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf(
        "%s tag %0d port %0d mode %0d L %0d P %0d K %0d steps %0dx%0d rate %h carr %h",
        name,
        tag,
        port,
        mode,
        code_len,
        npart,
        k_m1 + 1,
        code_steps_m1 + 1,
        dopp_steps_m1 + 1,
        rate,
        carr_start
    );
  endfunction
endclass

// ---- Peak and report ----
class pa_tb_peak;
  int value;
  int hyp;
  int bin;
endclass

class pa_tb_report;
  int            tag;
  int            seq;
  int            port;
  bit            last;
  bit            aborted;
  bit            overrun;
  bit            acc_sat;
  bit            dump_clip;
  bit            nc_sat;
  int            npeaks;
  int            pass;
  longint        start;
  int            value     [   NUM_PEAKS];
  int            hyp       [   NUM_PEAKS];
  int            bin       [   NUM_PEAKS];
  longint        noise;
  longint        blanked;
  bit     [31:0] words     [RESULT_WORDS];

  function void decode(bit [31:0] words[RESULT_WORDS]);
    this.words = words;
    tag        = words[0][7:0];
    seq        = words[0][10:8];
    port       = words[0][11];
    last       = words[0][12];
    aborted    = words[0][13];
    overrun    = words[0][14];
    acc_sat    = words[0][15];
    dump_clip  = words[0][16];
    nc_sat     = words[0][17];
    npeaks     = words[0][20:18];
    pass       = words[1][15:0];
    start      = {words[3][15:0], words[2]};
    for (int p = 0; p < NUM_PEAKS; p++) begin
      value[p] = words[4+p][15:0];
      hyp[p]   = words[4+p][25:16];
      bin[p]   = words[4+p][29:26];
    end
    noise   = words[8];
    blanked = words[9];
  endfunction

  function string describe();
    return $sformatf(
        "tag %0d seq %0d pass %0d last %0d aborted %0d flags %b%b%b%b start %0d peaks %0d: %0d@%0d/%0d %0d@%0d/%0d noise %0d blanked %0d",
        tag,
        seq,
        pass,
        last,
        aborted,
        overrun,
        acc_sat,
        dump_clip,
        nc_sat,
        start,
        npeaks,
        value[0],
        hyp[0],
        bin[0],
        value[1],
        hyp[1],
        bin[1],
        noise,
        blanked
    );
  endfunction
endclass
