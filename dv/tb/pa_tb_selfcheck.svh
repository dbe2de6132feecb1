// ============================================================================
// pa_tb_selfcheck.svh : checks of the reference model without the design
// ============================================================================

class pa_tb_selfcheck;

  // ---- Codes ----
  static function void check_codes();
    int octal[10] = '{
        'o1440,
        'o1620,
        'o1710,
        'o1744,
        'o1133,
        'o1455,
        'o1131,
        'o1454,
        'o1626,
        'o1504
    };
    for (int prn = 1; prn <= 10; prn++) begin
      pa_tb_code code = pa_tb_code::gps_ca(prn);
      pa_tb_log::check(
          code.first_ten_octal() == octal[prn-1], $sformatf(
          "C/A PRN %0d starts %o, expected %o", prn, code.first_ten_octal(), octal[prn-1]));
    end
  endfunction

  // ---- FFT against a direct DFT ----
  static function void check_fft(pa_tb_rng rng);
    real two_pi = 2.0 * 3.14159265358979323846;
    real worst = 0.0;
    for (int trial = 0; trial < 2000; trial++) begin
      int in_re[16];
      int in_im[16];
      int out_re[16];
      int out_im[16];
      int used = 8 + trial % 9;
      for (int p = 0; p < 16; p++) begin
        in_re[p] = (p < used) ? rng.range(-127, 127) : 0;
        in_im[p] = (p < used) ? rng.range(-127, 127) : 0;
        if (trial < 16) begin
          in_re[p] = (p == trial) ? 127 : 0;
          in_im[p] = (p == trial) ? -127 : 0;
        end
      end
      pa_tb_math::fft16(in_re, in_im, out_re, out_im);
      for (int k = 0; k < 16; k++) begin
        real sum_re = 0.0;
        real sum_im = 0.0;
        real error;
        for (int n = 0; n < 16; n++) begin
          real angle = -two_pi * n * k / 16.0;
          sum_re += in_re[n] * $cos(angle) - in_im[n] * $sin(angle);
          sum_im += in_re[n] * $sin(angle) + in_im[n] * $cos(angle);
        end
        error = (sum_re - out_re[k]) ** 2 + (sum_im - out_im[k]) ** 2;
        error = $sqrt(error);
        if (error > worst) worst = error;
        if (out_re[k] > 4095 || out_re[k] < -4096 || out_im[k] > 4095 || out_im[k] < -4096)
          pa_tb_log::error($sformatf("FFT output %0d,%0d does not fit 13 bits", out_re[k], out_im[k]
                           ));
      end
    end
    pa_tb_log::info($sformatf("model FFT: worst distance from the DFT %.3f", worst));
    pa_tb_log::check(worst <= 3.0, $sformatf("FFT differs from the DFT by %.3f", worst));
  endfunction

  // ---- Partial lengths ----
  static function void check_partials();
    int lengths[5] = '{8184, 20460, 24552, 2046 * 3, 16 * 2};
    foreach (lengths[l]) begin
      for (int npart = MIN_PARTIALS; npart <= MAX_PARTIALS; npart++) begin
        pa_tb_job       job = new();
        pa_tb_job_model model;
        pa_tb_stream    stream = new();
        pa_tb_blanker   blanker = new(stream, 0);
        int             ends                     [MAX_PARTIALS];
        int             shortest = 1 << 30;
        int             longest = 0;
        int             previous = -1;
        job.code_len = lengths[l] / 2;
        job.npart    = npart;
        job.code     = new[job.code_len];
        stream.push(0, 0, 0);
        model = new(job, stream, blanker, 1);
        model.partial_ends(ends);
        for (int p = 0; p < npart; p++) begin
          int size = ends[p] - previous;
          if (size < shortest) shortest = size;
          if (size > longest) longest = size;
          previous = ends[p];
        end
        pa_tb_log::check(
            previous == lengths[l] - 1 && longest - shortest <= 1 &&
                         (npart == MAX_PARTIALS || ends[npart] == -1),
            $sformatf(
            "N_I %0d P %0d: partials %0d to %0d, last ends at %0d",
            lengths[l],
            npart,
            shortest,
            longest,
            previous
            ));
      end
    end
  endfunction

  // ---- Rounding ----
  static function void check_rounding();
    pa_tb_math::init();
    pa_tb_log::check(pa_tb_math::round_shift(-3, 1) == -1 && pa_tb_math::round_shift(-1, 1
                     ) == 0 && pa_tb_math::round_shift(3, 1) == 2 && pa_tb_math::round_shift(5, 0
                     ) == 5 && pa_tb_math::round_shift(-24, 4) == -1,
                     "round_shift gives wrong values");
    pa_tb_log::check(
        pa_tb_math::carrier_cos[0] == 127 && pa_tb_math::carrier_sin[0] == 6 &&
                     pa_tb_math::carrier_cos[16] == -6 && pa_tb_math::carrier_sin[48] == -127,
        $sformatf(
        "carrier table %0d %0d %0d %0d",
        pa_tb_math::carrier_cos[0],
        pa_tb_math::carrier_sin[0],
        pa_tb_math::carrier_cos[16],
        pa_tb_math::carrier_sin[48]
        ));
  endfunction

  // ---- Peak rules ----
  static function void check_peaks();
    pa_tb_pass_result result = new();
    foreach (result.cells[c]) result.cells[c] = 1;
    result.cells[100*NUM_BINS+3] = 500;
    result.cells[103*NUM_BINS+5] = 500;
    result.cells[97*NUM_BINS+2] = 250;
    result.cells[600*NUM_BINS+9] = 400;
    result.cells[600*NUM_BINS+4] = 400;
    result.cells[1023*NUM_BINS+15] = 300;
    pa_tb_math::find_peaks(result, 3);
    pa_tb_log::check(
        result.npeaks == 4 && result.hyp[0] == 100 && result.bin[0] == 3 &&
                     result.hyp[1] == 600 && result.bin[1] == 4 && result.hyp[2] == 1023 &&
                     result.value[3] == 1,
        $sformatf(
        "peaks %0d: %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
        result.npeaks,
        result.hyp[0],
        result.bin[0],
        result.hyp[1],
        result.bin[1],
        result.hyp[2],
        result.bin[2],
        result.hyp[3],
        result.bin[3]
        ));
    pa_tb_math::find_peaks(result, 2);
    pa_tb_log::check(result.hyp[0] == 100 && result.hyp[1] == 103,
                     "with X = 2 the equal peak three away must be reported after the first");
  endfunction

  // ---- A strong satellite through plant and model ----
  static function void check_detection(pa_tb_rng rng, int mode, real doppler, real cn0, int npart,
                                       int start_chip);
    pa_tb_plant       plant = new(rng.next64());
    pa_tb_stream      stream = new();
    pa_tb_blanker     blanker = new(stream, 1);
    pa_tb_job         job = new("selfcheck");
    pa_tb_code        code;
    pa_tb_satellite   satellite;
    pa_tb_job_model   model;
    pa_tb_pass_result result;
    string            problem;
    longint           first = 100;
    longint           start;
    real              chip_rate;
    real              hyp;
    real              bin;
    int               taps                      [8] = '{3, 9, 18, 26, 26, 18, 9, 3};

    job.mode       = mode;
    job.code_len   = (mode == MODE_BOC_DIR) ? 1364 : 4092;
    job.npart      = npart;
    job.k_m1       = 1;
    job.rate       = 32'h4000_0000;
    job.start_chip = start_chip;
    job.ntaps_m1   = 7;
    job.out_shift  = 8;
    job.dump_shift = 3;
    job.mag_shift  = 7;
    job.excl       = 3;
    job.carr_start = 32'h0010_0000;
    foreach (taps[t]) job.taps[t] = taps[t];
    if (mode == MODE_BOC_DIR) begin
      job.ntaps_m1  = 0;
      job.taps[0]   = 16;
      job.out_shift = 5;
    end
    code = pa_tb_code::random(job.code_len, rng);
    job.code = code.primary;

    // Satellite on the replica phase of hypothesis 300 at the pass start
    chip_rate = job.sample_rate(0) / job.spc();
    start = first - pa_tb_math::job_first_index(job, 0);
    satellite = new(0, code, chip_rate, 0.0, doppler + job.carrier_frequency(0, 0), cn0,
                    mode == MODE_BOC_DIR);
    satellite.chip_phase = (300.0 + job.code_offset(0)) / job.spc() -
        chip_rate * (real'(start) - real'(job.ntaps_m1) / 2.0) / ADC_RATE;
    plant.add_satellite(satellite);
    for (longint k = 0; k < first + 4 * job.interval_length() * 2 + 200; k++) begin
      byte value_i;
      byte value_q;
      plant.sample(0, k, value_i, value_q);
      stream.push(value_i, value_q, 5 * k);
    end

    model  = new(job, stream, blanker, start);
    result = model.run_pass(0, start, problem);
    if (problem != "") pa_tb_log::error($sformatf("selfcheck pass: %s", problem));
    if (result == null) return;
    pa_tb_truth(job, 0, start, 0, satellite, hyp, bin);
    pa_tb_log::info($sformatf(
                    "model detection mode %0d: %0d at h %0d bin %0d, then %0d at h %0d bin %0d, mean cell %0d, truth h %.1f bin %.2f",
                    mode,
                    result.value[0],
                    result.hyp[0],
                    result.bin[0],
                    result.value[1],
                    result.hyp[1],
                    result.bin[1],
                    result.noise / (NUM_HYP * NUM_BINS),
                    hyp,
                    bin
                    ));
    pa_tb_log::check(pa_tb_near(result.hyp[0], hyp, 1.0, 1024.0) && pa_tb_near(
                     result.bin[0], bin, 1.0, 16.0), $sformatf(
                     "selfcheck peak at h %0d bin %0d, truth h %.1f bin %.2f",
                     result.hyp[0],
                     result.bin[0],
                     hyp,
                     bin
                     ));
  endfunction

  static function void run(longint unsigned seed);
    pa_tb_rng rng = new(seed);
    check_codes();
    check_rounding();
    check_fft(rng);
    check_partials();
    check_peaks();
    check_detection(rng, MODE_BPSK10, 0.0, 50.0, 8, 0);
    check_detection(rng, MODE_BPSK10, 3.0e3, 50.0, 13, 4092 - 200);
    check_detection(rng, MODE_BOC_DIR, -2.0e3, 52.0, 8, 0);
  endfunction
endclass
