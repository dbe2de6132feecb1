// ============================================================================
// pa_tb_model.svh : bit-exact reference model of a pass
// ============================================================================

// ---- Cells, flags and report of one pass ----
class pa_tb_pass_result;
  int     pass;
  int     cells        [NUM_HYP*NUM_BINS];
  bit     acc_sat;
  bit     dump_clip;
  bit     nc_sat;
  int     npeaks;
  int     value        [       NUM_PEAKS];
  int     hyp          [       NUM_PEAKS];
  int     bin          [       NUM_PEAKS];
  longint noise;
  longint blanked;
  longint start_index;
  longint last_index;
  longint first_sample;
endclass

// ---- Arithmetic of the specification ----
class pa_tb_math;
  static bit ready = 0;
  static int carrier_cos[64];
  static int carrier_sin[64];
  static int twiddle_cos[16];
  static int twiddle_sin[16];

  static function void init();
    real two_pi = 2.0 * 3.14159265358979323846;
    if (ready) return;
    for (int a = 0; a < 64; a++) begin
      carrier_cos[a] = int'($floor(127.0 * $cos(two_pi * (a + 0.5) / 64.0) + 0.5));
      carrier_sin[a] = int'($floor(127.0 * $sin(two_pi * (a + 0.5) / 64.0) + 0.5));
    end
    foreach (twiddle_cos[t]) begin
      twiddle_cos[t] = 0;
      twiddle_sin[t] = 0;
    end
    twiddle_cos[0] = 4096;
    twiddle_sin[0] = 0;
    twiddle_cos[1] = 3784;
    twiddle_sin[1] = 1567;
    twiddle_cos[2] = 2896;
    twiddle_sin[2] = 2896;
    twiddle_cos[3] = 1567;
    twiddle_sin[3] = 3784;
    twiddle_cos[4] = 0;
    twiddle_sin[4] = 4096;
    twiddle_cos[6] = -2896;
    twiddle_sin[6] = 2896;
    twiddle_cos[9] = -3784;
    twiddle_sin[9] = -1567;
    ready = 1;
  endfunction

  static function longint round_shift(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  static function longint saturate(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Radix-2^2 16-point FFT with its one rounding at the twiddle multiply
  static function void fft16(input int in_re[16], input int in_im[16], output int out_re[16],
                             output int out_im[16]);
    int u_re[2][4];
    int u_im[2][4];
    int v_re[2][4];
    int v_im[2][4];
    int y_re[2][2] [4];
    int y_im[2][2] [4];
    int z_re[2][2] [4];
    int z_im[2][2] [4];
    init();

    // Stage 1
    for (int n2 = 0; n2 < 2; n2++) begin
      for (int n3 = 0; n3 < 4; n3++) begin
        u_re[n2][n3] = in_re[4*n2+n3] + in_re[4*n2+n3+8];
        u_im[n2][n3] = in_im[4*n2+n3] + in_im[4*n2+n3+8];
        v_re[n2][n3] = in_re[4*n2+n3] - in_re[4*n2+n3+8];
        v_im[n2][n3] = in_im[4*n2+n3] - in_im[4*n2+n3+8];
      end
    end

    // Stage 2
    for (int n3 = 0; n3 < 4; n3++) begin
      y_re[0][0][n3] = u_re[0][n3] + u_re[1][n3];
      y_im[0][0][n3] = u_im[0][n3] + u_im[1][n3];
      y_re[0][1][n3] = u_re[0][n3] - u_re[1][n3];
      y_im[0][1][n3] = u_im[0][n3] - u_im[1][n3];
      y_re[1][0][n3] = v_re[0][n3] + v_im[1][n3];
      y_im[1][0][n3] = v_im[0][n3] - v_re[1][n3];
      y_re[1][1][n3] = v_re[0][n3] - v_im[1][n3];
      y_im[1][1][n3] = v_im[0][n3] + v_re[1][n3];
    end

    // Twiddles
    for (int k1 = 0; k1 < 2; k1++) begin
      for (int k2 = 0; k2 < 2; k2++) begin
        for (int n3 = 0; n3 < 4; n3++) begin
          int t = n3 * (k1 + 2 * k2);
          int a = y_re[k1][k2][n3];
          int b = y_im[k1][k2][n3];
          z_re[k1][k2][n3] = (a * twiddle_cos[t] + b * twiddle_sin[t] + 2048) >>> 12;
          z_im[k1][k2][n3] = (b * twiddle_cos[t] - a * twiddle_sin[t] + 2048) >>> 12;
        end
      end
    end

    // Exact 4-point DFTs
    for (int k1 = 0; k1 < 2; k1++) begin
      for (int k2 = 0; k2 < 2; k2++) begin
        for (int k3 = 0; k3 < 4; k3++) begin
          int sum_re = 0;
          int sum_im = 0;
          for (int n3 = 0; n3 < 4; n3++) begin
            int a = z_re[k1][k2][n3];
            int b = z_im[k1][k2][n3];
            case ((n3 * k3) % 4)
              0: begin
                sum_re += a;
                sum_im += b;
              end
              1: begin
                sum_re += b;
                sum_im -= a;
              end
              2: begin
                sum_re -= a;
                sum_im -= b;
              end
              default: begin
                sum_re -= b;
                sum_im += a;
              end
            endcase
          end
          out_re[k1+2*k2+4*k3] = sum_re;
          out_im[k1+2*k2+4*k3] = sum_im;
        end
      end
    end
  endfunction

  // Peaks and noise of section 3.13
  static function void find_peaks(pa_tb_pass_result result, int excl);
    int value[NUM_HYP];
    int bin[NUM_HYP];
    longint noise = 0;
    result.npeaks = 0;
    for (int p = 0; p < NUM_PEAKS; p++) begin
      result.value[p] = 0;
      result.hyp[p]   = 0;
      result.bin[p]   = 0;
    end
    for (int h = 0; h < NUM_HYP; h++) begin
      value[h] = -1;
      bin[h]   = 0;
      for (int b = 0; b < NUM_BINS; b++) begin
        int cell_value = result.cells[h*NUM_BINS+b];
        noise += cell_value;
        if (cell_value > value[h]) begin
          value[h] = cell_value;
          bin[h]   = b;
        end
      end
    end
    result.noise = noise;
    for (int h = 0; h < NUM_HYP; h++) begin
      bit peak = 1;
      for (int other = h - excl; other < h; other++)
      if (other >= 0 && value[other] >= value[h]) peak = 0;
      for (int other = h + 1; other <= h + excl; other++)
      if (other < NUM_HYP && value[other] > value[h]) peak = 0;
      if (peak) begin
        int slot = result.npeaks;
        while (slot > 0 && result.value[slot-1] < value[h]) slot--;
        if (slot < NUM_PEAKS) begin
          for (int move = NUM_PEAKS - 1; move > slot; move--) begin
            result.value[move] = result.value[move-1];
            result.hyp[move]   = result.hyp[move-1];
            result.bin[move]   = result.bin[move-1];
          end
          result.value[slot] = value[h];
          result.hyp[slot]   = h;
          result.bin[slot]   = bin[h];
          if (result.npeaks < NUM_PEAKS) result.npeaks++;
        end
      end
    end
  endfunction

  // Input samples from a job's first one to its first selection, less one.
  // The resampler phase starts at 0x8000_0000 and the first carry comes at
  // pre-summed sample ceil(2^31 / W_0) - 1.
  static function longint first_selection_offset(pa_tb_job job);
    longint word = job.code_word(0);
    longint first = ((longint'(1) << 31) + word - 1) / word - 1;
    return (first + 1) * (longint'(1) << job.presum) - 1;
  endfunction

  // Index of the first input sample of a job whose pass 0 starts at start
  static function longint job_first_index(pa_tb_job job, longint start);
    return start - first_selection_offset(job);
  endfunction
endclass

// ---- Front end of one job ----
class pa_tb_frontend;
  pa_tb_job            job;
  pa_tb_stream         stream;
  pa_tb_blanker        blanker;
  longint              first_index;
  longint              input_count;
  bit           [31:0] theta;
  bit           [31:0] psi;
  bit           [31:0] carrier;
  bit           [31:0] code_word;
  int                  group_i;
  int                  group_q;
  int                  group_fill;
  int                  group_size;
  int                  history_i    [MAX_TAPS];
  int                  history_q    [MAX_TAPS];
  int                  history_head;
  longint              selections;

  function new(pa_tb_job job, pa_tb_stream stream, pa_tb_blanker blanker, longint first_index);
    pa_tb_math::init();
    this.job         = job;
    this.stream      = stream;
    this.blanker     = blanker;
    this.first_index = first_index;
    input_count      = 0;
    theta            = 0;
    psi              = RESAMPLER_START;
    carrier          = job.carrier_word(0, 0);
    code_word        = job.code_word(0);
    group_i          = 0;
    group_q          = 0;
    group_fill       = 0;
    group_size       = 1 << job.presum;
    history_head     = 0;
    selections       = 0;
    foreach (history_i[t]) begin
      history_i[t] = 0;
      history_q[t] = 0;
    end
  endfunction

  function void retune(bit [31:0] carrier, bit [31:0] code_word);
    this.carrier   = carrier;
    this.code_word = code_word;
  endfunction

  // Runs input samples up to the next selection. Returns 0 when the
  // recorded stream ends first.
  function bit next(output longint index, output int sample_i, output int sample_q);
    forever begin
      longint        k = first_index + input_count;
      int            in_i;
      int            in_q;
      int            phase;
      bit     [32:0] sum;
      if (k < 0 || k >= stream.size()) begin
        index    = k;
        sample_i = 0;
        sample_q = 0;
        return 0;
      end
      in_i = stream.sample_i[k];
      in_q = stream.sample_q[k];
      if (blanker.is_blanked(k)) begin
        in_i = 0;
        in_q = 0;
      end

      // Wipe-off
      phase = theta[31:26];
      group_i += int'(pa_tb_math::round_shift(
          in_i * pa_tb_math::carrier_cos[phase] + in_q * pa_tb_math::carrier_sin[phase], 4
      ));
      group_q += int'(pa_tb_math::round_shift(
          in_q * pa_tb_math::carrier_cos[phase] - in_i * pa_tb_math::carrier_sin[phase], 4
      ));
      theta += carrier;
      input_count++;
      group_fill++;
      if (group_fill < group_size) continue;

      // Pre-summed sample into the delay line
      history_head            = (history_head + 1) % MAX_TAPS;
      history_i[history_head] = group_i;
      history_q[history_head] = group_q;
      group_i                 = 0;
      group_q                 = 0;
      group_fill              = 0;

      // Resampler
      sum                     = {1'b0, psi} + {1'b0, code_word};
      psi                     = sum[31:0];
      if (!sum[32]) continue;

      // Filter at the selection
      begin
        longint y_i = 0;
        longint y_q = 0;
        for (int t = 0; t <= job.ntaps_m1; t++) begin
          int slot = (history_head - t + MAX_TAPS) % MAX_TAPS;
          y_i += longint'(job.taps[t]) * history_i[slot];
          y_q += longint'(job.taps[t]) * history_q[slot];
        end
        sample_i = int'(pa_tb_math::saturate(pa_tb_math::round_shift(y_i, job.out_shift), -8, 7));
        sample_q = int'(pa_tb_math::saturate(pa_tb_math::round_shift(y_q, job.out_shift), -8, 7));
      end
      index = k;
      selections++;
      return 1;
    end
  endfunction
endclass

// ---- Replay of the passes of one job ----
class pa_tb_job_model;
  pa_tb_job      job;
  pa_tb_frontend frontend;
  pa_tb_blanker  blanker;
  int            replayed;
  longint        pass_end;
  longint        pass_start_index;
  longint        pass_end_index;
  // Input indices of the first selection of every interval from the end of
  // the pass before to the start of this one, and of the selection before it
  longint        boundary_first   [$];
  longint        boundary_last    [$];

  function new(pa_tb_job job, pa_tb_stream stream, pa_tb_blanker blanker, longint pass0_start);
    this.job     = job;
    this.blanker = blanker;
    frontend     = new(job, stream, blanker, pa_tb_math::job_first_index(job, pass0_start));
    replayed         = 0;
    pass_end         = -1;
    pass_start_index = -1;
    pass_end_index   = -1;
  endfunction

  // Replica bit of sample r as +1 or -1
  function int replica(longint r);
    int     spc = job.spc();
    longint period = longint'(job.code_len) * spc;
    longint chip = (r / spc) % job.code_len;
    longint q = r / period;
    int     s = int'((job.sec_start + q) % (job.sec_len_m1 + 1));
    bit     value = job.code[chip] ^ job.sec_code[s];
    if (job.mode == MODE_BOC_DIR && (r % 6) >= 3) value = !value;
    return value ? -1 : 1;
  endfunction

  // Last sample of each partial, counted in the interval
  function void partial_ends(output int ends[MAX_PARTIALS]);
    int length = job.interval_length();
    int total = 0;
    int count = 0;
    foreach (ends[p]) ends[p] = -1;
    for (int t = 0; t < length; t++) begin
      total += job.npart;
      if (total >= length) begin
        ends[count] = t;
        count++;
        total -= length;
      end
    end
  endfunction

  // Filter sums and dumps of one interval, dumps[h][p]
  function void filter_interval(pa_tb_pass_result result, int pass, longint first_n,
                                ref int sample_i[], ref int sample_q[], ref int dump_re[],
                                ref int dump_im[]);
    int     length = job.interval_length();
    int     ends                           [MAX_PARTIALS];
    int     longest = 0;
    int     rep                            [          ];
    longint packed_sample                  [          ];
    longint offset = job.code_offset(pass);
    partial_ends(ends);
    for (int p = 0; p < job.npart; p++) begin
      int begin_t = (p == 0) ? 0 : ends[p-1] + 1;
      if (ends[p] - begin_t + 1 > longest) longest = ends[p] - begin_t + 1;
    end
    rep = new[length + NUM_HYP];
    foreach (rep[u]) rep[u] = replica(first_n + offset + u);

    if (longest * 8 <= ACC_MAX) begin
      // No sum can reach the limits, so I and Q share one wide adder
      packed_sample = new[length];
      for (int t = 0; t < length; t++)
      packed_sample[t] = (longint'(sample_i[t]) <<< 20) + sample_q[t];
      for (int h = 0; h < NUM_HYP; h++) begin
        int begin_t = 0;
        for (int p = 0; p < job.npart; p++) begin
          longint sum = 0;
          longint sum_q;
          longint sum_i;
          for (int t = begin_t; t <= ends[p]; t++) sum += rep[t+h] * packed_sample[t];
          sum_q = sum & 64'hF_FFFF;
          if (sum_q >= 64'h8_0000) sum_q -= 64'h10_0000;
          sum_i = (sum - sum_q) >>> 20;
          store_dump(result, h, p, sum_i, sum_q, dump_re, dump_im);
          begin_t = ends[p] + 1;
        end
      end
    end else begin
      for (int h = 0; h < NUM_HYP; h++) begin
        int begin_t = 0;
        for (int p = 0; p < job.npart; p++) begin
          int sum_i = 0;
          int sum_q = 0;
          for (int t = begin_t; t <= ends[p]; t++) begin
            sum_i += rep[t+h] * sample_i[t];
            sum_q += rep[t+h] * sample_q[t];
            if (sum_i > ACC_MAX || sum_i < -ACC_MAX) begin
              result.acc_sat = 1;
              sum_i = (sum_i > 0) ? ACC_MAX : -ACC_MAX;
            end
            if (sum_q > ACC_MAX || sum_q < -ACC_MAX) begin
              result.acc_sat = 1;
              sum_q = (sum_q > 0) ? ACC_MAX : -ACC_MAX;
            end
          end
          store_dump(result, h, p, sum_i, sum_q, dump_re, dump_im);
          begin_t = ends[p] + 1;
        end
      end
    end
  endfunction

  function void store_dump(pa_tb_pass_result result, int h, int p, longint sum_i, longint sum_q,
                           ref int dump_re[], ref int dump_im[]);
    longint value_i = pa_tb_math::round_shift(sum_i, job.dump_shift);
    longint value_q = pa_tb_math::round_shift(sum_q, job.dump_shift);
    if (value_i > DUMP_MAX || value_i < -DUMP_MAX || value_q > DUMP_MAX || value_q < -DUMP_MAX)
      result.dump_clip = 1;
    dump_re[h*MAX_PARTIALS+p] = int'(pa_tb_math::saturate(value_i, -DUMP_MAX, DUMP_MAX));
    dump_im[h*MAX_PARTIALS+p] = int'(pa_tb_math::saturate(value_q, -DUMP_MAX, DUMP_MAX));
  endfunction

  // FFT, magnitude and accumulation of one interval
  function void accumulate_interval(pa_tb_pass_result result, bit first, ref int dump_re[],
                                    ref int dump_im[]);
    for (int h = 0; h < NUM_HYP; h++) begin
      int in_re [16];
      int in_im [16];
      int out_re[16];
      int out_im[16];
      for (int p = 0; p < 16; p++) begin
        in_re[p] = (p < job.npart) ? dump_re[h*MAX_PARTIALS+p] : 0;
        in_im[p] = (p < job.npart) ? dump_im[h*MAX_PARTIALS+p] : 0;
      end
      pa_tb_math::fft16(in_re, in_im, out_re, out_im);
      for (int b = 0; b < NUM_BINS; b++) begin
        longint power = longint'(out_re[b]) * out_re[b] + longint'(out_im[b]) * out_im[b];
        longint value = pa_tb_math::round_shift(power, job.mag_shift);
        longint cell_value;
        if (value > CELL_MAX) begin
          value         = CELL_MAX;
          result.nc_sat = 1;
        end
        cell_value = first ? value : result.cells[h*NUM_BINS+b] + value;
        if (cell_value > CELL_MAX) begin
          cell_value    = CELL_MAX;
          result.nc_sat = 1;
        end
        result.cells[h*NUM_BINS+b] = int'(cell_value);
      end
    end
  endfunction

  // Replays pass `pass` from its first selection `start`
  function pa_tb_pass_result run_pass(int pass, longint start, output string problem);
    pa_tb_pass_result result = new();
    int               length = job.interval_length();
    int               sample_i                       [];
    int               sample_q                       [];
    int               dump_re                        [];
    int               dump_im                        [];
    longint           index;
    int               value_i;
    int               value_q;
    longint           first_n;
    problem          = "";
    result.pass      = pass;
    result.acc_sat   = 0;
    result.dump_clip = 0;
    result.nc_sat    = 0;

    // Selections of a waiting pass
    boundary_first.delete();
    boundary_last.delete();
    if (pass_end >= 0) boundary_last.push_back(pass_end_index);
    forever begin
      longint n;
      if (!frontend.next(index, value_i, value_q)) begin
        problem = $sformatf("stream ends at %0d before the start %0d", index, start);
        return null;
      end
      n = frontend.selections - 1;
      if (n % length == 0) boundary_first.push_back(index);
      if ((n + 1) % length == 0) boundary_last.push_back(index);
      if (index == start) break;
      if (index > start) begin
        problem =
            $sformatf("start %0d is not a selection of the job (next one is %0d)", start, index);
        return null;
      end
    end
    first_n = frontend.selections - 1;
    if (pass == 0 && first_n != 0) problem = $sformatf("pass 0 starts at n = %0d", first_n);
    if (first_n % length != 0)
      problem = $sformatf(
          "pass %0d starts at n = %0d, not an interval boundary (N_I = %0d)", pass, first_n, length
      );
    if (first_n <= pass_end)
      problem = $sformatf("pass %0d starts at n = %0d, inside the pass before", pass, first_n);
    result.start_index = start;
    result.first_sample = first_n;

    sample_i = new[length];
    sample_q = new[length];
    dump_re = new[NUM_HYP * MAX_PARTIALS];
    dump_im = new[NUM_HYP * MAX_PARTIALS];
    for (int interval = 0; interval < job.intervals(); interval++) begin
      for (int t = 0; t < length; t++) begin
        if (interval != 0 || t != 0) begin
          if (!frontend.next(index, value_i, value_q)) begin
            problem = $sformatf("stream ends at %0d inside pass %0d", index, pass);
            return null;
          end
        end
        sample_i[t] = value_i;
        sample_q[t] = value_q;
      end
      result.last_index = index;

      // Words of the next interval
      if (interval + 1 < job.intervals())
        frontend.retune(job.carrier_word(pass, interval + 1), job.code_word(pass));
      else if (pass + 1 < job.passes())
        frontend.retune(job.carrier_word(pass + 1, 0), job.code_word(pass + 1));

      filter_interval(result, pass, first_n + longint'(interval) * length, sample_i, sample_q,
                      dump_re, dump_im);
      accumulate_interval(result, interval == 0, dump_re, dump_im);
    end
    pass_end         = frontend.selections - 1;
    pass_start_index = start;
    pass_end_index   = result.last_index;
    replayed++;

    pa_tb_math::find_peaks(result, job.excl);
    result.blanked = blanker.count_between(start, result.last_index) & 64'hFFFF_FFFF;
    return result;
  endfunction
endclass

// ---- Expected position of a satellite ----
// Hypothesis and bin (fractional) at which a satellite should appear in a
// pass that starts at input index start and resampled sample first_n. The
// filter delay assumes symmetric taps.
function automatic void pa_tb_truth(pa_tb_job job, int pass, longint start, longint first_n,
                                    pa_tb_satellite satellite, output real hyp, output real bin);
  real group = real'(1 << job.presum);
  real delay = (group - 1.0) / 2.0 + real'(job.ntaps_m1) / 2.0 * group;
  real phase = satellite.phase_at(real'(start) - delay);
  real period = real'(job.code_len) * job.spc();
  real rate = job.sample_rate(pass);
  real partial = real'(job.interval_length()) / (job.npart * rate);
  real residual = satellite.doppler - job.center_frequency(pass);
  hyp = job.spc() * phase - real'(first_n) - real'(job.code_offset(pass));
  hyp = hyp - period * $floor(hyp / period);
  bin = residual * 16.0 * partial;
  bin = bin - 16.0 * $floor(bin / 16.0);
endfunction
