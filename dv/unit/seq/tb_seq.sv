// ============================================================================
// tb_seq.sv : unit testbench of the sweep sequencer
// ============================================================================

module tb_seq;
  import pa_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam longint CYCLE_LIMIT = 64'd6_000_000;
  localparam longint STALL_LIMIT = 64'd400_000;
  localparam int ERROR_LIMIT = 20;
  localparam int RECORD_DELAY_MAX = 2000;

  typedef enum int {
    JOB_ACTIVE,
    JOB_BETWEEN,
    JOB_ENDED
  } job_state_e;

  typedef struct {
    longint      cycle;
    logic [47:0] index;
    logic [31:0] blanked;
    int          job_id;
  } selection_t;

  typedef struct {
    longint     cycle;
    bit         first_pass;
    bit         finishes_job;
    pa_precfg_t window;
    int         pass;
  } filter_event_t;

  // --------------------------------------------------------------------------
  // Clock, reset and interfaces
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  pa_sched_if sched0 ();
  pa_sched_if sched1 ();
  pa_preload_if preload ();
  pa_pass_if pass ();
  pa_job_if jobs ();

  logic             abort_write;
  logic [SEQ_W-1:0] abort_seq;

  assign jobs.abort = abort_write && jobs.abort_allowed && (abort_seq == jobs.running_seq);

  pa_seq u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched0 (sched0.sequencer),
      .sched1 (sched1.sequencer),
      .preload(preload.control),
      .pass   (pass.control),
      .jobs   (jobs.sequencer)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string                test_name;
  bit                   test_basic;
  bit                   test_stress;
  bit                   test_abort_build;
  int                   errors;
  longint               cycle;
  longint               last_progress;

  // Front end model
  int                   strobe_phase       [2];
  int                   sel_latency        [2];
  longint               strobe_count       [2];
  logic          [31:0] blank_count        [2];
  int                   since_sel          [2];
  int                   sel_gap            [2];
  bit                   start_pending      [2];
  bit                   force_select       [2];
  int                   start_job_id       [2];
  int                   time_base_job      [2];
  selection_t           pending_sel        [2] [$];
  selection_t           answer_queue       [2] [$];

  // Job queue and host
  pa_job_t              todo_jobs          [$];
  pa_job_t              queue_jobs         [$];
  int                   jobs_done;
  int                   jobs_flushed;
  int                   jobs_started;
  int                   aborts_accepted;
  int                   waits_seen;
  int                   waits_full;
  int                   aborts_waiting;
  int                   aborts_building;
  longint               last_swap_cycle;
  int                   tokens_first;
  int                   target_requests;
  int                   abort_odds;
  longint               abort_at;
  longint               last_sel_cycle;
  int                   flush_odds;
  bit                   host_stalled;
  longint               host_toggle;
  int                   result_count;
  longint               record_write       [$];
  longint               last_record_write;

  // Replica window model
  pa_precfg_t           load_cfg;
  bit                   load_valid;
  int                   load_timer;
  bit                   load_done;
  bit                   swap_waiting;
  int                   load_min;
  int                   load_max;
  int                   requests_seen;
  bit                   head_before_valid;
  pa_job_t              head_before;

  // Filter model
  filter_event_t        filter_events      [$];
  longint               last_filter_cycle;
  longint               job_end_cycle;

  // Reference schedule of the running job
  int                   model_id;
  pa_job_t              model_job;
  job_state_e           model_state;
  int                   model_seq;
  int                   next_seq;
  bit                   model_ctx;
  int                   model_spc;
  longint               model_interval;
  int                   model_partials;
  int                   model_k;
  int                   model_np;
  int                   model_pass;
  longint               model_n;
  longint               pass_start_n;
  logic          [47:0] pass_start_index;
  logic          [31:0] pass_start_blanked;
  bit                   model_aborted;
  longint               model_abort_cycle;
  bit                   model_running;
  bit                   model_busy;
  bit                   start_expected;
  bit                   record_taken;

  // Driven values for the next cycle
  logic                 drive_sel          [2];
  logic          [47:0] drive_index        [2];
  logic          [31:0] drive_blanked      [2];

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int rand_range(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic int job_spc(pa_job_t job);
    return (job.mode == MODE_BOC_DIR) ? 6 : 2;
  endfunction

  function automatic longint job_interval(pa_job_t job);
    return longint'(job.periods_m1 + 1) * longint'(job.code_len) * longint'(job_spc(job));
  endfunction

  function automatic int job_passes(pa_job_t job);
    return (int'(job.code_steps_m1) + 1) * (int'(job.dopp_steps_m1) + 1);
  endfunction

  // Window of pass p starting at sample n_s, from the replica definition
  function automatic pa_precfg_t expected_window(pa_job_t job, int p, longint n_s);
    pa_precfg_t cfg;
    longint     spc;
    longint     span;
    longint     code_step;
    longint     offset;
    longint     r0;
    spc = job_spc(job);
    span = longint'(job.code_len) * spc;
    code_step = p % (int'(job.code_steps_m1) + 1);
    offset         = (longint'(job.start_chip) * spc + longint'(job.start_sample) + 1024 * code_step) % span;
    r0 = n_s + offset;
    cfg = '0;
    cfg.code_buf = job.code_buf;
    cfg.code_len = job.code_len;
    cfg.six_spc = (job.mode == MODE_BOC_DIR);
    cfg.boc = (job.mode == MODE_BOC_DIR);
    cfg.sec_code = job.sec_code;
    cfg.sec_len_m1 = job.sec_len_m1;
    cfg.chip = CHIP_W'((r0 % span) / spc);
    cfg.sample = SUBCHIP_W'(r0 % spc);
    cfg.sec_index  = SEC_IDX_W'((longint'(job.sec_start) + r0 / span) % (longint'(job.sec_len_m1) + 1));
    return cfg;
  endfunction

  // Words of interval i of pass p
  function automatic pa_retune_t expected_words(pa_job_t job, int p, int i);
    pa_retune_t words;
    logic [31:0] doppler;
    logic [31:0] carrier;
    doppler    = 32'(p / (int'(job.code_steps_m1) + 1));
    carrier    = job.carr_start + doppler * job.carr_step;
    words.rate = job.rate + job.cdopp_start + doppler * job.cdopp_step;
    if (job.mode == MODE_BOC_SIDE) begin
      words.carr = (i % 2 == 0) ? carrier + job.lobe : carrier - job.lobe;
    end else begin
      words.carr = carrier;
    end
    return words;
  endfunction

  function automatic pa_job_t make_job(bit basic);
    pa_job_t job;
    longint  samples;
    job = '0;
    job.tag = 8'($urandom);
    job.port = basic ? 1'($urandom_range(1, 0)) : 1'($urandom);
    job.mode = pa_mode_e'($urandom_range(3, 0));
    job.code_buf = 1'($urandom);
    job.periods_m1 = (job.mode == MODE_BPSK10) ? 2'd0 : 2'($urandom_range(3, 0));
    job.npart = NPART_W'($urandom_range(16, 8));
    job.k_m1 = 6'($urandom_range(basic ? 1 : 2, 0));
    job.tap_bank = 1'($urandom);
    job.presum_log2 = 2'($urandom);
    job.out_shift = 5'($urandom_range(23, 0));
    job.dump_shift = 4'($urandom);
    job.mag_shift = 4'($urandom);
    job.excl = 4'($urandom);
    job.code_len = CHIP_W'(basic ? $urandom_range(64, 48) :
                           test_stress ? $urandom_range(32, 16) : $urandom_range(64, 16));
    job.start_chip = CHIP_W'($urandom_range(job.code_len - 1, 0));
    job.start_sample = SUBCHIP_W'($urandom_range(job_spc(job) - 1, 0));
    job.code_steps_m1 = STEP_W'($urandom_range(3, 0));
    job.dopp_steps_m1 = STEP_W'($urandom_range(2, 0));
    job.sec_code = $urandom;
    job.sec_len_m1 = ($urandom_range(3, 0) == 0) ? 5'd0 : 5'($urandom);
    job.sec_start = SEC_IDX_W'($urandom_range(job.sec_len_m1, 0));
    job.carr_start = $urandom;
    job.carr_step = $urandom;
    job.rate = 32'($urandom_range(32'h4100_0000, 1));
    job.cdopp_start = $urandom;
    job.cdopp_step = $urandom;
    job.lobe = $urandom;
    if (basic && job.periods_m1 == 2'd0 && job.mode != MODE_BOC_DIR) begin
      job.periods_m1 = (job.mode == MODE_BPSK10) ? 2'd0 : 2'd1;
      job.code_len   = CHIP_W'(128);
      job.start_chip = CHIP_W'($urandom_range(127, 0));
    end

    // Keep each job short
    samples = job_interval(job) * (job.k_m1 + 1) * job_passes(job);
    while (samples > 64'd4000 && (job.k_m1 != 0 || job.periods_m1 != 0 || job.dopp_steps_m1 != 0)) begin
      if (job.k_m1 != 0) job.k_m1--;
      else if (job.dopp_steps_m1 != 0) job.dopp_steps_m1--;
      else job.periods_m1--;
      samples = job_interval(job) * (job.k_m1 + 1) * job_passes(job);
    end
    return job;
  endfunction

  function automatic string window_text(pa_precfg_t cfg);
    return $sformatf(
        "{buffer %0d length %0d six %0b chip %0d sample %0d secondary %0d of %0d}",
        cfg.code_buf,
        cfg.code_len,
        cfg.six_spc,
        cfg.chip,
        cfg.sample,
        cfg.sec_index,
        cfg.sec_len_m1 + 1
    );
  endfunction

  function automatic pa_tag_t zero_tag();
    return '0;
  endfunction

  // --------------------------------------------------------------------------
  // Reference schedule, one job selection
  // --------------------------------------------------------------------------
  function automatic void check_selection(int port, selection_t selection, pa_tag_t tag,
                                          logic retune, pa_retune_t words);
    longint        n;
    longint        position;
    longint        interval;
    bit            abort_now;
    pa_tag_t       want;
    bit            want_retune;
    pa_retune_t    want_words;
    filter_event_t event_entry;

    n = model_n;
    model_n++;
    position  = n % model_interval;
    abort_now = model_aborted && (model_abort_cycle <= selection.cycle);

    // ---- Between passes ----
    if (model_state == JOB_BETWEEN && !tag.end_token) begin
      if (!tag.use_sample) begin
        waits_seen++;
        waits_full += (jobs.reserved == 4'(RESULT_DEPTH)) ? 1 : 0;
        if (tag != zero_tag() || retune) begin
          fail($sformatf("unused selection n=%0d carries tag %p or retune", n, tag));
        end
        if (!jobs.held) begin
          fail("a waiting pass is not reported as held");
        end
        return;
      end
      if (abort_now) begin
        fail("a pass started after an accepted abort");
      end
      if (position != 0) begin
        fail($sformatf("pass %0d starts at n=%0d, not at an interval boundary", model_pass, n));
      end
      model_state  = JOB_ACTIVE;
      pass_start_n = n;
    end

    // ---- End token ----
    if (tag.end_token || (abort_now && model_state == JOB_ACTIVE)) begin
      last_progress = cycle;
      tokens_first += (n == 0) ? 1 : 0;
      want           = '0;
      want.end_token = 1'b1;
      want.first_job = (n == 0);
      want.ctx       = model_ctx;
      if (!abort_now) begin
        fail("end token without an accepted abort");
      end
      if (tag != want || retune) begin
        fail($sformatf("end token n=%0d: tag %p, expected %p", n, tag, want));
      end
      if (!pass.record_valid) begin
        fail("end token without a record");
      end else begin
        record_taken = 1'b1;
        if (pass.record.aborted !== 1'b1 || pass.record.last_job !== 1'b1 ||
            pass.record.pass != PASS_W'(model_pass) || pass.record.start != selection.index ||
            pass.record.blanked != '0 || pass.record.tag != model_job.tag ||
            pass.record.seq != SEQ_W'(model_seq) || pass.record.port != model_job.port) begin
          fail($sformatf(
               "aborted record %p, expected pass %0d start %0d",
               pass.record,
               model_pass,
               selection.index
               ));
        end
      end
      if (jobs.running) begin
        fail("still running after the end token");
      end
      event_entry.cycle        = 0;
      event_entry.first_pass   = 1'b0;
      event_entry.finishes_job = 1'b1;
      event_entry.window       = '0;
      event_entry.pass         = model_pass;
      queue_filter_event(event_entry);
      model_state   = JOB_ENDED;
      model_running = 1'b0;
      return;
    end

    // ---- Used sample ----
    last_progress = cycle;
    interval = (n - pass_start_n) / model_interval;
    want = '0;
    want.use_sample = 1'b1;
    want.first_job = (n == 0);
    want.first_pass = (n == pass_start_n);
    want.last_part      = (((position + 1) * model_partials) / model_interval) !=
                          ((position * model_partials) / model_interval);
    want.last_int = (position == model_interval - 1);
    want.last_pass = want.last_int && (interval == model_k - 1);
    want.last_job = want.last_pass && (model_pass == model_np - 1);
    want.ctx = model_ctx;
    want.lobe = (model_job.mode == MODE_BOC_SIDE) && (interval % 2 == 1);
    if (tag != want) begin
      fail($sformatf(
           "job %0d pass %0d n=%0d: tag %p, expected %p", model_id, model_pass, n, tag, want));
    end
    if (jobs.held && !want.last_pass) begin
      fail("held while a pass runs");
    end

    want_retune = want.last_int && !want.last_job;
    if (want.last_pass) begin
      want_words = expected_words(model_job, model_pass + 1, 0);
    end else begin
      want_words = expected_words(model_job, model_pass, int'(interval) + 1);
    end
    if (retune !== want_retune) begin
      fail($sformatf("n=%0d: retune %0b, expected %0b", n, retune, want_retune));
    end else if (want_retune && words != want_words) begin
      fail($sformatf("n=%0d: retune words %p, expected %p", n, words, want_words));
    end

    if (want.first_pass) begin
      pass_start_index   = selection.index;
      pass_start_blanked = selection.blanked;
    end

    if (want.last_pass) begin
      if (!pass.record_valid) begin
        fail("pass end without a record");
      end else begin
        record_taken = 1'b1;
        if (pass.record.aborted !== 1'b0 || pass.record.last_job !== want.last_job ||
            pass.record.pass != PASS_W'(model_pass) || pass.record.start != pass_start_index ||
            pass.record.blanked != selection.blanked - pass_start_blanked ||
            pass.record.tag != model_job.tag || pass.record.seq != SEQ_W'(model_seq) ||
            pass.record.port != model_job.port) begin
          fail($sformatf(
               "record %p, expected pass %0d start %0d", pass.record, model_pass, pass_start_index
               ));
        end
      end
    end

    event_entry.cycle        = 0;
    event_entry.first_pass   = want.first_pass;
    event_entry.finishes_job = want.last_job;
    event_entry.window       = expected_window(model_job, model_pass, pass_start_n);
    event_entry.pass         = model_pass;
    queue_filter_event(event_entry);

    if (want.first_pass) begin
      swap_waiting = 1'b1;
    end

    if (want.last_job) begin
      if (model_aborted) begin
        fail("an accepted abort did not end the job with an end token");
      end
      model_state   = JOB_ENDED;
      model_running = 1'b0;
      if (jobs.running) begin
        fail("still running after the last selection");
      end
    end else if (want.last_pass) begin
      model_state = JOB_BETWEEN;
      model_pass++;
      if (test_stress && $urandom_range(3, 0) == 0) begin
        abort_at = cycle + rand_range(1, 3000);
      end
    end
  endfunction

  function automatic void queue_filter_event(filter_event_t event_entry);
    longint consume;
    consume = cycle + rand_range(8, 120);
    if (consume <= last_filter_cycle) begin
      consume = last_filter_cycle + 1;
    end
    last_filter_cycle = consume;
    event_entry.cycle = consume;
    filter_events.push_back(event_entry);
  endfunction

  // --------------------------------------------------------------------------
  // Job start
  // --------------------------------------------------------------------------
  function automatic void observe_start();
    pa_precfg_t want_window;
    if (!jobs.head_valid || queue_jobs.size() == 0) begin
      fail("start with an empty queue");
      return;
    end
    if (model_busy) begin
      fail("start while the previous job is busy");
    end
    if (jobs.reserved >= 4'(RESULT_DEPTH)) begin
      fail("start without a free result entry");
    end
    want_window = expected_window(queue_jobs[0], 0, 0);
    if (!load_valid || !preload.done || load_cfg != want_window) begin
      fail($sformatf(
           "start without the first window: loaded %s done %0b, expected %s",
           window_text(
               load_cfg
           ),
           preload.done,
           window_text(
               want_window
           )
           ));
    end
    model_id++;
    model_job      = queue_jobs.pop_front();
    model_state    = JOB_ACTIVE;
    model_seq      = next_seq;
    next_seq       = (next_seq + 1) % 8;
    model_ctx      = !model_ctx;
    model_spc      = job_spc(model_job);
    model_interval = job_interval(model_job);
    model_partials = int'(model_job.npart);
    model_k        = int'(model_job.k_m1) + 1;
    model_np       = job_passes(model_job);
    model_pass     = 0;
    model_n        = 0;
    pass_start_n   = 0;
    model_aborted  = 1'b0;
    model_running  = 1'b1;
    start_expected = 1'b1;
    jobs_started++;
    last_progress = cycle;
    if (test_stress && $urandom_range(3, 0) == 0) begin
      abort_at = cycle + rand_range(1, 12);
    end
    // Select the port's strobe in the cycle of the front end start, so that
    // its answer lands in the start guard
    force_select[model_job.port] = test_stress;
  endfunction

  function automatic void check_front_end_start();
    pa_festart_t want;
    logic [1:0] starts;
    starts = {sched1.start, sched0.start};
    if (start_expected) begin
      start_expected = 1'b0;
      if (starts != (2'b01 << model_job.port)) begin
        fail($sformatf("front end start %b for port %0d", starts, model_job.port));
      end
      want.words.carr  = (model_job.mode == MODE_BOC_SIDE) ? model_job.carr_start + model_job.lobe :
                                                             model_job.carr_start;
      want.words.rate = model_job.rate + model_job.cdopp_start;
      want.presum_log2 = model_job.presum_log2;
      want.tap_bank = model_job.tap_bank;
      want.out_shift = model_job.out_shift;
      if ((model_job.port ? sched1.start_cfg : sched0.start_cfg) != want) begin
        fail("front end start settings differ");
      end
      if (pass.context_cfg[model_ctx] != {model_job.dump_shift, model_job.npart, model_job.mag_shift,
                                          model_job.excl}) begin
        fail("filter context settings differ");
      end
      start_pending[model_job.port] = 1'b1;
      start_job_id[model_job.port]  = model_id;
    end else if (starts != 2'b00) begin
      fail("front end start without a job start");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle++;
    end else begin
      step();
    end
  end

  task automatic step();
    pa_tag_t    tag         [2];
    logic       retune      [2];
    logic       tag_valid   [2];
    pa_retune_t words       [2];
    selection_t selection;
    longint     next_cycle;
    bit         pop_now;
    bit         head_window;
    bit         aim_abort;

    cycle++;
    next_cycle   = cycle + 1;
    record_taken = 1'b0;

    tag_valid[0] = sched0.tag_valid;
    tag_valid[1] = sched1.tag_valid;
    tag[0]       = sched0.tag;
    tag[1]       = sched1.tag;
    retune[0]    = sched0.retune;
    retune[1]    = sched1.retune;
    words[0]     = sched0.retune_words;
    words[1]     = sched1.retune_words;

    // ---- Answers ----
    for (int q = 0; q < 2; q++) begin
      if (answer_queue[q].size() != 0 && answer_queue[q][0].cycle + 2 == cycle) begin
        selection = answer_queue[q].pop_front();
        if (tag_valid[q] !== 1'b1) begin
          fail($sformatf("port %0d: no answer two cycles after the selection", q));
        end else if (selection.job_id == model_id && model_state != JOB_ENDED) begin
          check_selection(q, selection, tag[q], retune[q], words[q]);
        end else if (tag[q] != zero_tag() || retune[q]) begin
          fail($sformatf("port %0d: selection outside the job answered %p", q, tag[q]));
        end
      end else if (tag_valid[q] !== 1'b0) begin
        fail($sformatf("port %0d: answer without a selection", q));
      end
    end
    if (pass.record_valid && !record_taken) begin
      fail($sformatf("unexpected record %p", pass.record));
    end

    // ---- Status ----
    if (jobs.running !== model_running) begin
      fail($sformatf("running %0b, expected %0b", jobs.running, model_running));
    end
    if (jobs.busy !== model_busy) begin
      fail($sformatf("busy %0b, expected %0b", jobs.busy, model_busy));
    end
    if (model_busy && (jobs.busy_port != model_job.port || jobs.busy_code_buf != model_job.code_buf ||
                       jobs.busy_tap_bank != model_job.tap_bank)) begin
      fail("busy resources differ from the running job");
    end
    if (model_running && (jobs.running_seq != SEQ_W'(model_seq) ||
                          jobs.running_port != model_job.port)) begin
      fail("running job status differs");
    end
    if (jobs.reserved > 4'(RESULT_DEPTH) ||
        int'(jobs.reserved) < result_count + record_write.size()) begin
      fail($sformatf(
           "reserved %0d with %0d reports held", jobs.reserved, result_count + record_write.size()
           ));
    end
    if (pass.job_end) begin
      model_busy = 1'b0;
    end

    // ---- Abort and start in this cycle ----
    if (abort_write && model_running && !model_aborted && !jobs.abort &&
        cycle != last_sel_cycle && cycle != last_sel_cycle + 1) begin
      fail("abort refused while the job runs");
    end
    if (jobs.abort) begin
      if (!model_running || model_aborted) begin
        fail("abort accepted while no job runs");
      end
      if (cycle == last_sel_cycle || cycle == last_sel_cycle + 1) begin
        fail("abort accepted with the job's last selection");
      end
      model_aborted     = 1'b1;
      model_abort_cycle = cycle;
      aborts_waiting += (model_state == JOB_BETWEEN) ? 1 : 0;
      aborts_building += (cycle - last_swap_cycle >= 3 && cycle - last_swap_cycle <= 11) ? 1 : 0;
      aborts_accepted++;
    end
    if (jobs.start) begin
      observe_start();
    end else begin
      check_front_end_start();
    end

    if (jobs.start) begin
      model_busy = 1'b1;
    end

    // ---- Replica window model ----
    if (preload.request) begin
      requests_seen++;
      target_requests += (model_running && model_state == JOB_BETWEEN) ? 1 : 0;
      if (swap_waiting) begin
        fail("window request before the filter swapped in the previous one");
      end
      // After an accepted abort only the queue head may be loaded. The
      // request was made a cycle ago, from the head driven then.
      head_window = head_before_valid && (preload.cfg == expected_window(head_before, 0, 0));
      if (model_running && model_aborted && cycle > model_abort_cycle && !head_window) begin
        fail($sformatf("window request %s after the abort", window_text(preload.cfg)));
      end
      load_cfg   = preload.cfg;
      load_valid = 1'b1;
      load_done  = 1'b0;
      load_timer = rand_range(load_min, load_max);
    end else if (load_timer > 0) begin
      load_timer--;
      if (load_timer == 0) begin
        load_done = 1'b1;
      end
    end
    head_before_valid = jobs.head_valid;
    head_before       = jobs.head;
    preload.swapped <= 1'b0;
    pass.job_end    <= 1'b0;

    // ---- Filter model ----
    if (filter_events.size() != 0 && filter_events[0].cycle <= cycle) begin
      filter_event_t event_entry;
      event_entry = filter_events.pop_front();
      if (event_entry.first_pass) begin
        if (!load_done) begin
          fail($sformatf("pass %0d: window not loaded at the swap", event_entry.pass));
        end else if (load_cfg != event_entry.window) begin
          fail($sformatf(
               "pass %0d: window %s, expected %s",
               event_entry.pass,
               window_text(
                   load_cfg
               ),
               window_text(
                   event_entry.window
               )
               ));
        end
        load_done    = 1'b0;
        load_valid   = 1'b0;
        swap_waiting = 1'b0;
        preload.swapped <= 1'b1;
        last_swap_cycle = cycle;

        // The swap of a pass that is not the last lets the sequencer build
        // the next pass's secondary index over the following ten cycles. An
        // abort aimed there meets the build.
        aim_abort = 1'b0;
        if (test_abort_build) begin
          aim_abort = ($urandom_range(1, 0) == 0);
        end
        if (test_abort_build && model_running && !model_aborted &&
            event_entry.pass == model_pass && model_pass < model_np - 1 && aim_abort) begin
          abort_at = cycle + rand_range(3, 10);
        end
      end
      if (event_entry.finishes_job) begin
        job_end_cycle = cycle + 16;
      end
    end
    if (job_end_cycle == cycle) begin
      pass.job_end <= 1'b1;
      jobs_done++;
    end
    preload.done <= load_done;

    // ---- Results and host ----
    if (pass.record_valid) begin
      longint write_cycle;
      write_cycle = cycle + rand_range(100, RECORD_DELAY_MAX);
      if (write_cycle <= last_record_write) begin
        write_cycle = last_record_write + 1;
      end
      last_record_write = write_cycle;
      record_write.push_back(write_cycle);
    end
    if (jobs.result_pop) begin
      result_count--;
    end
    if (record_write.size() != 0 && record_write[0] <= cycle) begin
      void'(record_write.pop_front());
      result_count++;
      if (result_count > RESULT_DEPTH) begin
        fail("result FIFO overflow");
      end
    end
    if (!test_basic && cycle >= host_toggle) begin
      host_stalled = !host_stalled;
      host_toggle  = cycle + (host_stalled ? rand_range(0, 60000) : rand_range(0, 8000));
    end
    pop_now = (result_count > 0) && !jobs.result_pop && !host_stalled &&
        ($urandom_range(3, 0) == 0);
    jobs.result_pop <= pop_now;

    // ---- Queue, submissions, flush and abort ----
    if (todo_jobs.size() != 0 && queue_jobs.size() < JOB_QUEUE_DEPTH && $urandom_range(
            299, 0
        ) == 0) begin
      queue_jobs.push_back(todo_jobs.pop_front());
    end
    if (flush_odds != 0 && queue_jobs.size() != 0 && $urandom_range(flush_odds - 1, 0) == 0) begin
      jobs_flushed += queue_jobs.size();
      queue_jobs.delete();
    end
    jobs.head_valid <= (queue_jobs.size() != 0);
    jobs.head       <= (queue_jobs.size() != 0) ? queue_jobs[0] : '0;

    // ---- Front ends ----
    for (int q = 0; q < 2; q++) begin
      if (next_cycle % 5 == strobe_phase[q]) begin
        blank_count[q] += ($urandom_range(15, 0) == 0) ? 32'd1 : 32'd0;
        if (start_pending[q]) begin
          start_pending[q] = 1'b0;
          time_base_job[q] = start_job_id[q];
          since_sel[q]     = 0;
          sel_gap[q]       = rand_range(1, 4);
        end else begin
          since_sel[q]++;
          if (since_sel[q] >= sel_gap[q] || (force_select[q] && since_sel[q] >= 3)) begin
            selection.cycle   = next_cycle + sel_latency[q];
            selection.index   = 48'(strobe_count[q]);
            selection.blanked = blank_count[q];
            selection.job_id  = time_base_job[q];
            pending_sel[q].push_back(selection);
            since_sel[q] = 0;
            sel_gap[q]   = test_basic ? 4 : rand_range(3, 8);
          end
        end
        strobe_count[q]++;
        force_select[q] = 1'b0;
      end
      drive_sel[q] = 1'b0;
      if (pending_sel[q].size() != 0 && pending_sel[q][0].cycle == next_cycle) begin
        selection        = pending_sel[q].pop_front();
        drive_sel[q]     = 1'b1;
        drive_index[q]   = selection.index;
        drive_blanked[q] = selection.blanked;
        if (selection.job_id == model_id && model_state == JOB_ACTIVE && model_pass == model_np - 1 &&
            model_n + answer_queue[q].size() - pass_start_n == model_k * model_interval - 1) begin
          last_sel_cycle = next_cycle;
          if (test_stress) begin
            abort_at = next_cycle + (jobs_started % 3);
          end
        end
        answer_queue[q].push_back(selection);
      end
    end
    sched0.sel <= drive_sel[0];
    sched0.sel_index <= drive_index[0];
    sched0.sel_blanked <= drive_blanked[0];
    sched1.sel <= drive_sel[1];
    sched1.sel_index <= drive_index[1];
    sched1.sel_blanked <= drive_blanked[1];
    abort_write        <= model_running && ((abort_at == next_cycle) ||
                                        ((abort_odds != 0) && ($urandom_range(
        abort_odds - 1, 0
    ) == 0)));
    abort_seq <= SEQ_W'(model_seq);

    // ---- Watchdog ----
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "cycle limit reached with %0d of %0d jobs done", jobs_done, jobs_started);
    end
    if (model_running && cycle - last_progress > STALL_LIMIT) begin
      $fatal(1, "job %0d made no progress for %0d cycles", model_id, STALL_LIMIT);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int job_count;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    test_basic = (test_name == "basic");
    test_stress = (test_name == "stress");
    test_abort_build = (test_name == "abort_build");
    if (!test_basic && !test_stress && !test_abort_build && test_name != "random") begin
      $fatal(1, "unknown test %s", test_name);
    end

    errors            = 0;
    cycle             = 0;
    last_progress     = 0;
    jobs_done         = 0;
    jobs_flushed      = 0;
    jobs_started      = 0;
    aborts_accepted   = 0;
    waits_seen        = 0;
    abort_at          = -1;
    last_sel_cycle    = -1;
    waits_full        = 0;
    aborts_waiting    = 0;
    aborts_building   = 0;
    last_swap_cycle   = -100;
    head_before_valid = 1'b0;
    head_before       = '0;
    tokens_first      = 0;
    target_requests   = 0;
    host_stalled      = 1'b0;
    host_toggle       = 0;
    result_count      = 0;
    last_record_write = 0;
    load_valid        = 1'b0;
    load_timer        = 0;
    load_done         = 1'b0;
    swap_waiting      = 1'b0;
    requests_seen     = 0;
    last_filter_cycle = 0;
    job_end_cycle     = -1;
    model_id          = 0;
    model_state       = JOB_ENDED;
    next_seq          = 0;
    model_ctx         = 1'b1;
    model_running     = 1'b0;
    model_busy        = 1'b0;
    model_aborted     = 1'b0;
    start_expected    = 1'b0;
    for (int q = 0; q < 2; q++) begin
      strobe_phase[q]  = (q == 0) ? 0 : 2;
      sel_latency[q]   = test_basic ? 1 : test_stress ? 2 : rand_range(0, 2);
      force_select[q]  = 1'b0;
      strobe_count[q]  = 0;
      blank_count[q]   = 32'($urandom);
      since_sel[q]     = 0;
      sel_gap[q]       = 4;
      start_pending[q] = 1'b0;
      start_job_id[q]  = -1;
      time_base_job[q] = -1;
      drive_sel[q]     = 1'b0;
      drive_index[q]   = '0;
      drive_blanked[q] = '0;
    end
    if (test_basic) begin
      load_min   = 1000;
      load_max   = 1150;
      abort_odds = 0;
      flush_odds = 0;
      job_count  = 6;
    end else if (test_stress) begin
      load_min   = rand_range(1500, 3000);
      load_max   = load_min;
      abort_odds = 0;
      flush_odds = 0;
      job_count  = 24;
    end else if (test_abort_build) begin
      load_min   = 20;
      load_max   = 2500;
      abort_odds = 0;
      flush_odds = 0;
      job_count  = 16;
    end else begin
      load_min   = 20;
      load_max   = 2500;
      abort_odds = 150000;
      flush_odds = 1500000;
      job_count  = 14;
    end
    for (int j = 0; j < job_count; j++) begin
      todo_jobs.push_back(make_job(test_basic));
    end
    if (test_basic) begin
      // Longest pass: the secondary index runs 256 periods ahead of a boundary
      todo_jobs[0].mode          = MODE_BPSK1;
      todo_jobs[0].periods_m1    = 2'd3;
      todo_jobs[0].k_m1          = 6'd63;
      todo_jobs[0].code_len      = CHIP_W'(16);
      todo_jobs[0].start_chip    = CHIP_W'(5);
      todo_jobs[0].start_sample  = SUBCHIP_W'(1);
      todo_jobs[0].sec_len_m1    = 5'd0;
      todo_jobs[0].sec_start     = '0;
      todo_jobs[0].code_steps_m1 = STEP_W'(1);
      todo_jobs[0].dopp_steps_m1 = STEP_W'(0);
      todo_jobs[1]               = todo_jobs[0];
      todo_jobs[1].sec_len_m1    = 5'd2;
      todo_jobs[1].sec_start     = 5'd1;
      todo_jobs[1].k_m1          = 6'd60;
    end

    rst_n              = 1'b0;
    abort_write        = 1'b0;
    abort_seq          = '0;
    sched0.sel         = 1'b0;
    sched0.sel_index   = '0;
    sched0.sel_blanked = '0;
    sched1.sel         = 1'b0;
    sched1.sel_index   = '0;
    sched1.sel_blanked = '0;
    preload.done       = 1'b0;
    preload.swapped    = 1'b0;
    pass.job_end       = 1'b0;
    jobs.head_valid    = 1'b0;
    jobs.head          = '0;
    jobs.result_pop    = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    wait (todo_jobs.size() == 0 && queue_jobs.size() == 0 && !model_busy && !model_running &&
          jobs_started > 0 && record_write.size() == 0 && result_count == 0);
    repeat (2000) @(posedge clk);

    if (test_basic && waits_seen != 0) begin
      fail($sformatf("%0d selections waited with a free entry and time to load", waits_seen));
    end
    if (jobs_done != jobs_started) begin
      fail($sformatf("%0d jobs started, %0d ended", jobs_started, jobs_done));
    end
    $display("tb_seq %s: %0d jobs started, %0d flushed, %0d cycles", test_name, jobs_started,
             jobs_flushed, cycle);
    $display("tb_seq %s: %0d aborts, %0d of them waiting, %0d end tokens first", test_name,
             aborts_accepted, aborts_waiting, tokens_first);
    $display("tb_seq %s: %0d aborts 3 to 11 cycles after a window swap", test_name,
             aborts_building);
    if (test_abort_build && aborts_building == 0) begin
      fail("no abort reached the cycles after a window swap");
    end
    $display("tb_seq %s: %0d waiting selections, %0d of them with no free entry", test_name,
             waits_seen, waits_full);
    $display("tb_seq %s: %0d window requests, %0d of them for waiting passes", test_name,
             requests_seen, target_requests);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
