// ============================================================================
// tb_frontend.sv : random sample-path test of pa_frontend
// ============================================================================

module tb_frontend;
  import pa_pkg::*;

  parameter bit BLANKING_EN = 1'b1;
  parameter int JOBS = 36;

  localparam longint CYCLE_LIMIT = 4_000_000;
  localparam longint LATENCY_LIMIT = 64;
  localparam longint SEL_DELAY_MAX = 2;
  localparam int MIN_OUTPUTS = 2000;
  localparam real PI = 3.14159265358979323846;

  localparam logic [31:0] FAST_RATE_LOW = 32'h4000_0000;
  localparam logic [31:0] FAST_RATE_HIGH = 32'h411F_F000;
  localparam logic [31:0] SLOW_RATE_LOW = 32'h1000_0000;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  logic                       adc_valid;
  logic signed [SAMPLE_W-1:0] adc_i;
  logic signed [SAMPLE_W-1:0] adc_q;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pa_sched_if sched ();
  pa_fecfg_if cfg ();
  pa_sample_if samples ();

  pa_frontend #(
      .BLANKING_EN(BLANKING_EN)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .sched    (sched.frontend),
      .cfg      (cfg.frontend),
      .samples  (samples.source)
  );

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef struct {
    longint      index;
    int unsigned blanked;
    longint      strobe_cycle;
    pa_tag_t     tag;
    bit          retune;
    pa_retune_t  words;
    bit          has_output;
    pa_sample_t  result;
  } selection_t;

  typedef struct {
    longint     due;
    selection_t selection;
  } answer_t;

  typedef struct {
    longint             deadline;
    pa_sample_t sample;
  } expected_t;

  selection_t           selections          [        $];
  answer_t              answers             [        $];
  expected_t            expected            [        $];

  // --------------------------------------------------------------------------
  // Reference model of the port (input index to FIR output)
  // --------------------------------------------------------------------------
  longint               model_index;
  int unsigned          model_blank_count;
  int                   model_hold;
  pa_blank_cfg_t        blank_settings;
  bit                   model_start_pending;
  pa_festart_t          model_start_cfg;
  logic          [31:0] model_theta;
  logic          [31:0] model_carr;
  logic          [31:0] model_psi;
  logic          [31:0] model_rate;
  int                   model_presum;
  int                   model_group_pos;
  int                   model_sum_i;
  int                   model_sum_q;
  int                   model_bank;
  int                   model_out_shift;
  longint               model_last_select;
  int                   history_i           [        $];
  int                   history_q           [        $];
  int                   taps                [NUM_BANKS] [MAX_TAPS];
  int                   ntaps_m1            [NUM_BANKS];

  // Job plan of the sequencer
  bit                   job_running;
  int                   job_selections_left;
  bit                   job_abort;
  bit                   job_first_use;

  // Counters
  longint               cycle;
  longint               last_sel_cycle;
  int                   errors;
  int                   outputs_checked;
  int                   selections_seen;
  int                   end_tokens;
  int                   retunes;
  int                   dropped;
  int                   resets;
  int                   jobs_done;
  int                   short_gaps;
  int                   presum_seen         [        4];
  bit                   taps_seen           [ MAX_TAPS];

  function automatic int round_shift(longint value, int shift);
    if (shift == 0) begin
      return int'(value);
    end
    return int'((value + (longint'(1) <<< (shift - 1))) >>> shift);
  endfunction

  function automatic int saturate(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int table_cos(int address);
    return int'($floor(127.0 * $cos(2.0 * PI * (real'(address) + 0.5) / 64.0) + 0.5));
  endfunction

  function automatic int table_sin(int address);
    return int'($floor(127.0 * $sin(2.0 * PI * (real'(address) + 0.5) / 64.0) + 0.5));
  endfunction

  task automatic model_reset();
    model_index         = 0;
    model_blank_count   = 0;
    model_hold          = 0;
    model_start_pending = 1'b0;
    model_theta         = '0;
    model_carr          = '0;
    model_psi           = 32'h8000_0000;
    model_rate          = '0;
    model_presum        = 0;
    model_group_pos     = 0;
    model_sum_i         = 0;
    model_sum_q         = 0;
    model_bank          = 0;
    model_out_shift     = 0;
    model_last_select   = -1;
    history_i.delete();
    history_q.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      ntaps_m1[b] = 0;
      for (int t = 0; t < MAX_TAPS; t++) begin
        taps[b][t] = 0;
      end
    end
  endtask

  // FIR output for the newest pre-summed sample, section 3.6
  function automatic pa_sample_t fir_output();
    longint     sum_i = 0;
    longint     sum_q = 0;
    pa_sample_t result;
    int         count = ntaps_m1[model_bank] + 1;
    for (int t = 0; t < count && t < history_i.size(); t++) begin
      sum_i += longint'(taps[model_bank][t]) * history_i[t];
      sum_q += longint'(taps[model_bank][t]) * history_q[t];
    end
    result   = '0;
    result.i = SAMPLE_W'(saturate(round_shift(sum_i, model_out_shift), -8, 7));
    result.q = SAMPLE_W'(saturate(round_shift(sum_q, model_out_shift), -8, 7));
    return result;
  endfunction

  // Words whose phase lands exactly on the carry edge, such as 0x4000_0000
  // for BPSK(10) at two samples a chip without code Doppler
  localparam logic [31:0] EXACT_RATES[4] = '{32'h4000_0000, 32'h2000_0000, 32'h1000_0000, 32'h4100_0000};

  bit exact_rates;

  function automatic logic [31:0] random_rate();
    if (exact_rates) begin
      return EXACT_RATES[$urandom_range(0, 3)];
    end
    if ($urandom_range(0, 99) < 75) begin
      return FAST_RATE_LOW + $urandom_range(0, int'(FAST_RATE_HIGH - FAST_RATE_LOW));
    end
    return SLOW_RATE_LOW + $urandom_range(0, int'(FAST_RATE_LOW - SLOW_RATE_LOW));
  endfunction

  // The sequencer's answer is chosen when the model finds the selection.
  // A retune takes effect in the model at once, which is the next carrier
  // step and the next resampler step.
  task automatic model_select();
    selection_t                       s;
    logic       [$bits(pa_tag_t)-1:0] tag_bits = $bits(pa_tag_t)'($urandom());
    s.index          = model_index;
    s.blanked        = model_blank_count;
    s.strobe_cycle   = cycle;
    s.tag            = tag_bits;
    s.has_output     = 1'b0;
    s.result         = '0;
    s.tag.use_sample = 1'b0;
    s.tag.end_token  = 1'b0;
    if (model_last_select >= 0 && model_index - model_last_select == longint'(3 << model_presum)) begin
      short_gaps++;
    end
    model_last_select = model_index;
    if (job_running) begin
      if (job_selections_left == 1 && job_abort) begin
        s.tag.end_token = 1'b1;
        s.has_output    = 1'b1;
        s.result.tag    = s.tag;
      end else if ($urandom_range(0, 99) < 85) begin
        s.tag.use_sample = 1'b1;
        s.tag.first_job  = job_first_use;
        job_first_use    = 1'b0;
        s.has_output     = 1'b1;
        s.result         = fir_output();
        s.result.tag     = s.tag;
      end
      job_selections_left--;
      if (job_selections_left == 0) begin
        job_running = 1'b0;
      end
    end
    // Retunes are frequent between jobs, so that answers dropped by a start
    // would show.
    s.retune = $urandom_range(0, 99) < (job_running ? 12 : 40);
    s.words  = '{carr: $urandom(), rate: random_rate()};
    if (s.retune) begin
      model_carr = s.words.carr;
      model_rate = s.words.rate;
    end
    selections.push_back(s);
  endtask

  // One input sample, sections 3.1 to 3.5
  task automatic model_strobe(logic signed [SAMPLE_W-1:0] raw_i, logic signed [SAMPLE_W-1:0] raw_q);
    int     sample_i = int'(raw_i);
    int     sample_q = int'(raw_q);
    int     magnitude;
    bit     trigger;
    bit     blanked;
    int     address;
    int     wiped_i;
    int     wiped_q;
    int     cosine;
    int     sine;
    longint phase_sum;

    if (model_start_pending) begin
      model_start_pending = 1'b0;
      model_theta         = '0;
      model_psi           = 32'h8000_0000;
      model_carr          = model_start_cfg.words.carr;
      model_rate          = model_start_cfg.words.rate;
      model_presum        = int'(model_start_cfg.presum_log2);
      model_bank          = int'(model_start_cfg.tap_bank);
      model_out_shift     = int'(model_start_cfg.out_shift);
      model_group_pos     = 0;
      model_last_select   = -1;
      history_i.delete();
      history_q.delete();
    end

    // Blanking
    blanked = 1'b0;
    if (BLANKING_EN && blank_settings.enable) begin
      magnitude = (sample_i < 0 ? -sample_i : sample_i) + (sample_q < 0 ? -sample_q : sample_q);
      trigger   = magnitude >= int'(blank_settings.threshold);
      blanked   = trigger || model_hold > 0;
      if (trigger) begin
        model_hold = int'(blank_settings.hold);
      end else if (model_hold > 0) begin
        model_hold--;
      end
    end
    if (blanked) begin
      sample_i = 0;
      sample_q = 0;
      model_blank_count++;
    end

    // Carrier wipe-off
    address     = int'(model_theta[31:26]);
    cosine      = table_cos(address);
    sine        = table_sin(address);
    wiped_i     = round_shift(longint'(sample_i * cosine + sample_q * sine), 4);
    wiped_q     = round_shift(longint'(sample_q * cosine - sample_i * sine), 4);
    model_theta = model_theta + model_carr;

    // Pre-sum and resampler
    model_sum_i = (model_group_pos == 0 ? 0 : model_sum_i) + wiped_i;
    model_sum_q = (model_group_pos == 0 ? 0 : model_sum_q) + wiped_q;
    if (model_group_pos == (1 << model_presum) - 1) begin
      model_group_pos = 0;
      history_i.push_front(model_sum_i);
      history_q.push_front(model_sum_q);
      if (history_i.size() > MAX_TAPS) begin
        void'(history_i.pop_back());
        void'(history_q.pop_back());
      end
      phase_sum = longint'(model_psi) + longint'(model_rate);
      model_psi = phase_sum[31:0];
      if (phase_sum[32]) begin
        model_select();
      end
    end else begin
      model_group_pos++;
    end

    model_index++;
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  task automatic drive_idle();
    adc_valid          = 1'b0;
    sched.tag_valid    = 1'b0;
    sched.tag          = '0;
    sched.retune       = 1'b0;
    sched.retune_words = '0;
    sched.start        = 1'b0;
  endtask

  // The taps bus shows the register file's tap flops
  task automatic drive_settings();
    cfg.blank_cfg = blank_settings;
    cfg.ntaps_m1  = {TAP_IDX_W'(ntaps_m1[1]), TAP_IDX_W'(ntaps_m1[0])};
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < MAX_TAPS; t++) begin
        cfg.taps[b][t] = TAP_W'(taps[b][t]);
      end
    end
  endtask

  // A tap word write as the register file takes it, up to four taps at once
  task automatic write_tap_word(int bank, int word, logic [3:0] strobe);
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) begin
        taps[bank][4*word+b] = random_tap();
      end
    end
  endtask

  function automatic int random_tap();
    case ($urandom_range(
        0, 3
    ))
      0:       return ($urandom_range(0, 1) != 0) ? 127 : -128;
      1:       return $urandom_range(0, 15) - 8;
      default: return $urandom_range(0, 255) - 128;
    endcase
  endfunction

  function automatic int random_taps_m1();
    case ($urandom_range(
        0, 5
    ))
      0:       return MAX_TAPS - 1;
      1:       return 0;
      default: return $urandom_range(0, MAX_TAPS - 1);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Checks on the unit's outputs
  // --------------------------------------------------------------------------
  task automatic check_outputs();
    if (sched.sel) begin
      selections_seen++;
      last_sel_cycle = cycle;
      if (selections.size() == 0) begin
        errors++;
        $error("cycle %0d: selection at index %0d not in the model", cycle, sched.sel_index);
        answers.push_back('{due: cycle + 2, selection: '{default: '0}});
      end else begin
        selection_t s = selections.pop_front();
        if (sched.sel_index != INDEX_W'(s.index) || sched.sel_blanked != s.blanked) begin
          errors++;
          $error("cycle %0d: selection index %0d blanked %0d, model %0d and %0d", cycle,
                 sched.sel_index, sched.sel_blanked, s.index, s.blanked);
        end
        answers.push_back('{due: cycle + 2, selection: s});
      end
    end
    if (selections.size() != 0 && cycle > selections[0].strobe_cycle + SEL_DELAY_MAX) begin
      errors++;
      $error("cycle %0d: no selection for input index %0d", cycle, selections[0].index);
      void'(selections.pop_front());
    end

    if (samples.valid) begin
      if (expected.size() == 0) begin
        errors++;
        $error("cycle %0d: unexpected output %p", cycle, samples.sample);
      end else begin
        expected_t e = expected.pop_front();
        outputs_checked++;
        if (samples.sample !== e.sample) begin
          errors++;
          $error("cycle %0d: output i %0d q %0d tag %h, model i %0d q %0d tag %h", cycle,
                 samples.sample.i, samples.sample.q, samples.sample.tag, e.sample.i, e.sample.q,
                 e.sample.tag);
        end
      end
    end
    if (expected.size() != 0 && cycle > expected[0].deadline) begin
      errors++;
      $error("cycle %0d: output with tag %h overdue", cycle, expected[0].sample.tag);
      void'(expected.pop_front());
    end
  endtask

  task automatic drive_answer();
    if (answers.size() != 0 && answers[0].due == cycle) begin
      answer_t a = answers.pop_front();
      sched.tag_valid    = 1'b1;
      sched.tag          = a.selection.tag;
      sched.retune       = a.selection.retune;
      sched.retune_words = a.selection.words;
      if (a.selection.retune) begin
        retunes++;
      end
      if (a.selection.has_output) begin
        expected.push_back('{deadline: cycle + LATENCY_LIMIT, sample : a.selection.result});
        if (a.selection.tag.end_token) begin
          end_tokens++;
        end
      end else if (job_running) begin
        dropped++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------
  typedef enum {
    PREPARE,
    WRITE_TAPS,
    SETTLE,
    RUN,
    DRAIN
  } phase_e;

  phase_e            phase;
  longint            next_strobe;
  longint            phase_until;
  int                tap_cursor;
  int                tap_word;
  logic        [3:0] tap_strobe;
  int                job_bank;
  pa_festart_t       job_cfg;
  int                reset_job;
  int                reset_left;
  bit                pause_strobes;
  bit                align_start;
  bit                burst;
  int                burst_left;

  task automatic plan_job();
    job_bank            = $urandom_range(0, 1);
    job_cfg.words.carr  = $urandom();
    job_cfg.words.rate  = random_rate();
    job_cfg.presum_log2 = 2'(jobs_done % 4);
    job_cfg.tap_bank    = job_bank[0];
    job_cfg.out_shift   = 5'($urandom_range(0, 23));
    if ($urandom_range(0, 1) != 0) begin
      job_cfg.out_shift = 5'($urandom_range(6, 14));
    end
    // Every tap count comes once in the first 32 jobs.
    ntaps_m1[job_bank] = (jobs_done < MAX_TAPS) ? (jobs_done * 13) % MAX_TAPS : random_taps_m1();
    presum_seen[job_cfg.presum_log2]++;
    taps_seen[ntaps_m1[job_bank]] = 1'b1;
  endtask

  task automatic start_job();
    sched.start         = 1'b1;
    sched.start_cfg     = job_cfg;
    model_start_pending = 1'b1;
    model_start_cfg     = job_cfg;
    // Selections made before the start and not yet pulsed belong before the
    // job and are never pulsed.
    selections.delete();
    job_running         = 1'b1;
    job_selections_left = $urandom_range(20, 300);
    job_abort           = $urandom_range(0, 99) < 30;
    job_first_use       = 1'b1;
  endtask

  task automatic step_scenario();
    case (phase)
      PREPARE: begin
        plan_job();
        if (BLANKING_EN && $urandom_range(0, 99) < 50 && cycle != next_strobe) begin
          blank_settings.enable = $urandom_range(0, 99) < 70;
          blank_settings.threshold = 5'($urandom_range(12, 17));
          blank_settings.hold =
              8'(($urandom_range(0, 9) < 7) ? $urandom_range(0, 4) : $urandom_range(0, 40));
          if (blank_settings.enable == 1'b0) begin
            model_hold = 0;
          end
        end
        tap_cursor = 0;
        phase      = WRITE_TAPS;
      end
      WRITE_TAPS: begin
        write_tap_word(job_bank, tap_cursor / 4, 4'hF);
        tap_cursor += 4;
        if (tap_cursor == MAX_TAPS) begin
          phase       = SETTLE;
          phase_until = cycle + longint'($urandom_range(1, 40));
          align_start = $urandom_range(0, 1) != 0;
        end
      end
      SETTLE: begin
        // An aligned start comes up to two cycles after a selection, while
        // its answer is still on the way.
        if (cycle >= phase_until && (!align_start || cycle - last_sel_cycle inside {[0:2]}
                                     || cycle > phase_until + 4000)) begin
          start_job();
          phase = RUN;
        end
      end
      RUN: begin
        // The other bank may be rewritten while a job runs.
        if ($urandom_range(0, 99) < 2) begin
          tap_word   = $urandom_range(0, MAX_TAPS / 4 - 1);
          tap_strobe = 4'($urandom_range(1, 15));
          write_tap_word(1 - job_bank, tap_word, tap_strobe);
        end
        if (!job_running) begin
          phase = DRAIN;
        end
      end
      DRAIN: begin
        if (expected.size() == 0 && answers.size() == 0) begin
          jobs_done++;
          phase = PREPARE;
        end
      end
      default: phase = PREPARE;
    endcase
  endtask

  task automatic drive_strobe();
    if (cycle < next_strobe) begin
      return;
    end
    adc_valid = 1'b1;
    if (!burst && $urandom_range(0, 999) < 8) begin
      burst      = 1'b1;
      burst_left = $urandom_range(1, 24);
    end
    if (burst) begin
      adc_i = ($urandom_range(0, 1) != 0) ? 4'sd7 : -4'sd8;
      adc_q = SAMPLE_W'($urandom_range(0, 15));
      burst_left--;
      burst = burst_left > 0;
    end else begin
      adc_i = SAMPLE_W'($urandom_range(0, 15));
      adc_q = SAMPLE_W'($urandom_range(0, 15));
    end
    model_strobe(adc_i, adc_q);
    next_strobe = cycle + 5;
    if ($urandom_range(0, 99) >= 85) begin
      next_strobe = cycle + longint'($urandom_range(6, 12));
    end
  endtask

  task automatic enter_reset();
    resets++;
    rst_n      = 1'b0;
    reset_left = $urandom_range(1, 8);
    selections.delete();
    answers.delete();
    expected.delete();
    model_reset();
    blank_settings = '0;
    job_running    = 1'b0;
    phase          = PREPARE;
  endtask

  // --------------------------------------------------------------------------
  // Main loop
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    exact_rates = (test_name == "exact_rates");
    $display("tb_frontend: test %s, blanking %0d, %0d jobs", test_name, BLANKING_EN, JOBS);

    errors          = 0;
    outputs_checked = 0;
    selections_seen = 0;
    end_tokens      = 0;
    retunes         = 0;
    dropped         = 0;
    resets          = 0;
    short_gaps      = 0;
    last_sel_cycle  = -10;
    jobs_done       = 0;
    cycle           = 0;
    burst           = 1'b0;
    burst_left      = 0;
    pause_strobes   = 1'b0;
    for (int p = 0; p < 4; p++) presum_seen[p] = 0;
    for (int t = 0; t < MAX_TAPS; t++) taps_seen[t] = 1'b0;
    model_reset();
    blank_settings  = '0;
    job_running     = 1'b0;
    phase           = PREPARE;
    reset_job       = $urandom_range(JOBS / 4, (3 * JOBS) / 4);
    reset_left      = 0;
    sched.start_cfg = '0;
    adc_i           = '0;
    adc_q           = '0;
    drive_idle();
    drive_settings();

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n       = 1'b1;
    next_strobe = 0;

    while (jobs_done < JOBS) begin
      @(negedge clk);
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        $fatal(1, "watchdog: %0d cycles, %0d jobs done", cycle, jobs_done);
      end
      drive_idle();

      if (!rst_n) begin
        reset_left--;
        if (reset_left == 0) begin
          // The first cycle out of reset carries a strobe.
          rst_n       = 1'b1;
          next_strobe = cycle;
        end else begin
          adc_valid = $urandom_range(0, 1) != 0;
          drive_settings();
          continue;
        end
      end else begin
        check_outputs();
        if (phase == RUN && jobs_done == reset_job && resets == 0 && $urandom_range(
                0, 199
            ) == 0) begin
          enter_reset();
          drive_settings();
          continue;
        end
        drive_answer();
        step_scenario();
      end

      drive_settings();
      drive_strobe();
    end

    @(negedge clk);
    drive_idle();
    repeat (8) @(negedge clk);
    if (cfg.blank_count !== model_blank_count) begin
      errors++;
      $error("blank count %0d, model %0d", cfg.blank_count, model_blank_count);
    end
    if (outputs_checked < MIN_OUTPUTS) begin
      errors++;
      $error("only %0d outputs checked, at least %0d needed", outputs_checked, MIN_OUTPUTS);
    end
    for (int p = 0; p < 4; p++) begin
      if (presum_seen[p] == 0) begin
        errors++;
        $error("pre-sum %0d never ran", 1 << p);
      end
    end
    for (int t = 0; t < MAX_TAPS; t++) begin
      if (!taps_seen[t]) begin
        errors++;
        $error("%0d taps never ran", t + 1);
      end
    end
    if (short_gaps == 0) begin
      errors++;
      $error("no selection gap of three pre-summed samples");
    end

    $display("tb_frontend: %0d cycles, %0d jobs, %0d selections, %0d outputs, %0d end tokens",
             cycle, jobs_done, selections_seen, outputs_checked, end_tokens);
    $display("tb_frontend: %0d retunes, %0d dropped, %0d resets, %0d blanked, %0d short gaps",
             retunes, dropped, resets, model_blank_count, short_gaps);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
