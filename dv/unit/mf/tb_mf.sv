// ============================================================================
// tb_mf.sv : unit testbench of the folded matched filter
// ============================================================================

module tb_mf;
  import pa_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int SWEEP_CYCLES = NUM_FOLDS;
  localparam int MIN_GAP = 15;
  localparam int BACKLOG_MAX = MF_FIFO_DEPTH * SWEEP_CYCLES;
  localparam longint CYCLE_LIMIT = 4_000_000;
  localparam longint STALL_LIMIT = 4_000;
  localparam int ERROR_LIMIT = 10;
  localparam int STRONG_LENGTH = 4_700;
  localparam int EXACT_LENGTH = ACC_MAX / 7;
  localparam int LATE_LENGTH = (ACC_MAX + 1) / 8;
  localparam int SAMPLE_BITS = $bits(pa_sample_t);
  localparam int RECORD_BITS = $bits(pa_passrec_t);
  localparam int CFG_BITS = $bits(pa_mfcfg_t);
  localparam int TAG_BITS = $bits(pa_tag_t);
  localparam int STROBE_CYCLES = 5;
  // Code-rate word, code Doppler and 255 Doppler steps, each at its limit
  localparam logic [31:0] FASTEST_RATE =
      RATE_MAX + 32'(CDOPP_START_MAX) + 32'(255 * CDOPP_STEP_MAX);
  localparam int SUSTAINED_INTERVALS = 16;
  localparam int SUSTAINED_PASSES = 4;
  localparam int SHORT_LENGTHS[3] = '{1, 2, 4};
  localparam int ROUND_EDGE_LENGTHS[3] = '{2 * DUMP_MAX, 2 * DUMP_MAX + 1, 2 * DUMP_MAX + 2};

  typedef enum int {
    KIND_RANDOM,
    KIND_SIGNAL,
    KIND_STRONG,
    KIND_EXACT,
    KIND_EDGE,
    KIND_SHORT,
    KIND_SUSTAINED,
    KIND_LATE,
    KIND_ROUND_EDGE
  } job_kind_e;

  typedef enum int {
    PACE_NORMAL,
    PACE_BURST,
    PACE_RESAMPLED
  } pace_e;

  // --------------------------------------------------------------------------
  // Classes
  // --------------------------------------------------------------------------
  // Replica stream of one pass: bit j + h is the window bit of hypothesis h
  // for the pass's used sample j.
  class mf_stream;
    bit bits[];
  endclass

  class mf_item;
    bit          end_token;
    pa_sample_t  sample;
    bit          port;
    int          gap;
    bit          push_record;
    pa_passrec_t record;
    bit          set_ctx;
    bit          ctx;
    pa_mfcfg_t   cfg;
    bit          scribble_ctx;
    mf_stream    preload;
    bit          ends_job;
  endclass

  class mf_row;
    logic [    PART_W-1:0] part;
    logic [    FOLD_W-1:0] fold;
    logic [DUMP_ROW_W-1:0] data;
  endclass

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  pa_sample_if samples0 ();
  pa_sample_if samples1 ();
  pa_pass_if pass ();
  pa_window_if window ();
  pa_dump_if dump ();

  pa_mf dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .samples0(samples0.sink),
      .samples1(samples1.sink),
      .pass    (pass.filter),
      .window  (window.filter),
      .dump    (dump.filter)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string                test_name;
  int                   errors;
  longint               cycle;
  longint               last_progress;
  mf_row                expected_rows     [$];
  pa_desc_t             expected_descs    [$];
  int                   job_ends_expected;
  int                   job_ends_seen;
  int                   rows_checked;
  int                   descs_checked;
  int                   saturated_descs;
  int                   clipped_descs;
  int                   aborted_descs;
  int                   backlog;
  int                   job_count;
  int                   short_samples;
  int                   forced_shift;
  logic     [SEQ_W-1:0] job_seq;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "error limit reached");
    end
  endtask

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic logic [127:0] noise();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic pa_mfcfg_t random_cfg_bits();
    return pa_mfcfg_t'(CFG_BITS'($urandom()));
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] random_sample();
    return SAMPLE_W'(pick(-8, 7));
  endfunction

  // --------------------------------------------------------------------------
  // Reference arithmetic
  // --------------------------------------------------------------------------
  function automatic int round_shift(input int value, input int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int clamp(input int value, input int limit, inout bit clamped);
    if (value > limit) begin
      clamped = 1'b1;
      return limit;
    end
    if (value < -limit) begin
      clamped = 1'b1;
      return -limit;
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Replica window, acting as the code unit
  // --------------------------------------------------------------------------
  logic     [  NUM_HYP-1:0] window_active;
  logic     [  NUM_HYP-1:0] window_standby;
  logic     [NUM_LANES-1:0] slice_q;
  mf_stream                 active_stream;
  mf_stream                 standby_stream;
  mf_stream                 preload_request;
  int                       active_position;
  bit                       standby_loaded;
  bit                       standby_committed;

  assign window.slice = slice_q;

  // Fold of a lane, from the one-hot select copy that serves it, or -1 when
  // that copy is not one-hot
  function automatic int selected_fold(input int lane);
    logic [NUM_FOLDS-1:0] select;
    select = window.fold_select[lane/(NUM_LANES/FOLD_COPIES)];
    if (!$onehot(select)) begin
      return -1;
    end
    for (int f = 0; f < NUM_FOLDS; f++) begin
      if (select[f]) begin
        return f;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      standby_loaded    = 1'b0;
      standby_committed = 1'b0;
      active_stream     = null;
      window_active     = {NUM_HYP / 32{$urandom()}};
    end else begin
      if (window.read) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (selected_fold(lane) < 0) begin
            fail($sformatf("fold select of lane %0d is not one-hot", lane));
          end else begin
            slice_q[lane] <= window_active[selected_fold(lane)*NUM_LANES+lane];
          end
        end
      end else begin
        slice_q <= {NUM_LANES / 32{$urandom()}};
      end

      if (window.swap && window.advance) begin
        fail("window swap and advance in one cycle");
      end

      if (window.swap) begin
        if (!standby_loaded || !standby_committed) begin
          fail("window swap without a preloaded window for a started pass");
        end
        window_active     = window_standby;
        active_stream     = standby_stream;
        active_position   = NUM_HYP;
        standby_loaded    = 1'b0;
        standby_committed = 1'b0;
      end else if (window.advance) begin
        if (active_stream == null || active_position >= active_stream.bits.size()) begin
          fail("window advanced past the end of its pass");
          window_active = {1'b0, window_active[NUM_HYP-1:1]};
        end else begin
          window_active = {active_stream.bits[active_position], window_active[NUM_HYP-1:1]};
          active_position++;
        end
      end

      if (preload_request != null) begin
        for (int h = 0; h < NUM_HYP; h++) begin
          window_standby[h] = preload_request.bits[h];
        end
        standby_stream    = preload_request;
        standby_loaded    = 1'b1;
        standby_committed = 1'b1;
        preload_request   = null;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job generation and reference model
  // --------------------------------------------------------------------------
  mf_item drive_queue[$];

  function automatic pa_mfcfg_t random_cfg(input job_kind_e kind);
    pa_mfcfg_t cfg;
    cfg.npart      = NPART_W'(pick(MIN_PARTIALS, MAX_PARTIALS));
    cfg.dump_shift = 4'(($urandom_range(1, 0) != 0) ? pick(0, 3) : pick(0, 15));
    if (kind == KIND_SIGNAL) begin
      cfg.dump_shift = 4'(pick(0, 2));
    end
    if (kind == KIND_EDGE) begin
      cfg.dump_shift = '0;
    end
    if (kind == KIND_ROUND_EDGE) begin
      cfg.npart      = NPART_W'(MIN_PARTIALS);
      cfg.dump_shift = 4'd1;
    end
    if (kind == KIND_STRONG || kind == KIND_EXACT || kind == KIND_LATE) begin
      cfg.npart      = NPART_W'(MIN_PARTIALS);
      cfg.dump_shift = 4'(pick(0, 7));
    end
    if (forced_shift >= 0) begin
      cfg.dump_shift = 4'(forced_shift);
    end
    cfg.mag_shift = 4'($urandom());
    cfg.excl      = 4'($urandom());
    return cfg;
  endfunction

  function automatic pa_passrec_t make_record(input logic [TAG_W-1:0] tag, input bit port,
                                              input int pass_number, input bit last_job,
                                              input bit aborted);
    pa_passrec_t record;
    record.tag      = tag;
    record.seq      = job_seq;
    record.port     = port;
    record.pass     = PASS_W'(pass_number);
    record.last_job = last_job;
    record.aborted  = aborted;
    record.start    = INDEX_W'({$urandom(), $urandom()});
    record.blanked  = $urandom();
    return record;
  endfunction

  function automatic mf_item unused_item(input bit port);
    mf_item item = new();
    item.port                  = port;
    item.sample.i              = random_sample();
    item.sample.q              = random_sample();
    item.sample.tag            = pa_tag_t'(TAG_BITS'($urandom()));
    item.sample.tag.use_sample = 1'b0;
    item.sample.tag.end_token  = 1'b0;
    return item;
  endfunction

  // Rows of one finished partial, rounded as a dump rounds them.
  function automatic void expect_dump(input int part, input int shift, ref int acc_i[NUM_HYP],
                                      ref int acc_q[NUM_HYP], inout bit dump_clip);
    for (int fold = 0; fold < NUM_FOLDS; fold++) begin
      mf_row row = new();
      row.part = PART_W'(part);
      row.fold = FOLD_W'(fold);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int h = fold * NUM_LANES + lane;
        int value_i = clamp(round_shift(acc_i[h], shift), DUMP_MAX, dump_clip);
        int value_q = clamp(round_shift(acc_q[h], shift), DUMP_MAX, dump_clip);
        row.data[lane*16+:8]   = 8'(value_i);
        row.data[lane*16+8+:8] = 8'(value_q);
      end
      expected_rows.push_back(row);
    end
    for (int h = 0; h < NUM_HYP; h++) begin
      acc_i[h] = 0;
      acc_q[h] = 0;
    end
  endfunction

  // Builds the drive items of one job and appends its expected rows,
  // descriptors and job end.
  task automatic generate_job(input job_kind_e kind, input bit ctx, output int used_total);
    int                    acc_i           [NUM_HYP];
    int                    acc_q           [NUM_HYP];
    pa_mfcfg_t             cfg;
    bit                    port;
    int                    interval_length;
    int                    intervals;
    int                    passes;
    int                    abort_at;
    int                    signal_hyp;
    int                    used;
    bit                    first_item;
    bit                    aborted;
    logic      [TAG_W-1:0] tag;

    cfg    = random_cfg(kind);
    port   = 1'($urandom());
    tag    = TAG_W'($urandom());
    passes = pick(1, 3);
    intervals = pick(1, 3);
    case (pick(
        0, 3
    ))
      0:       interval_length = int'(cfg.npart);
      1:       interval_length = pick(int'(cfg.npart), 40);
      default: interval_length = pick(32, 160);
    endcase
    if (kind == KIND_SIGNAL) begin
      interval_length = pick(160, 400);
    end
    if (kind == KIND_STRONG) begin
      passes          = 1;
      intervals       = 1;
      interval_length = int'(cfg.npart) * STRONG_LENGTH;
    end
    if (kind == KIND_EXACT) begin
      passes          = 1;
      intervals       = 1;
      interval_length = int'(cfg.npart) * EXACT_LENGTH;
    end
    if (kind == KIND_EDGE) begin
      passes          = 1;
      intervals       = 1;
      interval_length = int'(cfg.npart) * DUMP_MAX;
    end
    if (kind == KIND_SHORT) begin
      interval_length = int'(cfg.npart) * short_samples;
    end
    if (kind == KIND_ROUND_EDGE) begin
      passes          = 1;
      intervals       = 1;
      interval_length = int'(cfg.npart) * short_samples;
    end
    if (kind == KIND_LATE) begin
      passes          = 1;
      intervals       = 1;
      interval_length = int'(cfg.npart) * LATE_LENGTH;
    end
    if (kind == KIND_SUSTAINED) begin
      passes          = SUSTAINED_PASSES;
      intervals       = SUSTAINED_INTERVALS;
      interval_length = int'(cfg.npart) * short_samples;
    end
    used_total = passes * intervals * interval_length;
    abort_at   = -1;
    if (kind == KIND_STRONG) begin
      abort_at = STRONG_LENGTH + pick(1, 200);
    end else if (kind == KIND_EXACT) begin
      abort_at = EXACT_LENGTH + pick(1, 200);
    end else if (kind inside {KIND_RANDOM, KIND_SIGNAL, KIND_SHORT} && pick(0, 3) == 0) begin
      abort_at = pick(1, used_total - 1);
    end
    signal_hyp = pick(0, NUM_HYP - 1);

    for (int h = 0; h < NUM_HYP; h++) begin
      acc_i[h] = 0;
      acc_q[h] = 0;
    end

    used       = 0;
    first_item = 1'b1;
    aborted    = 1'b0;

    for (int pass_number = 0; pass_number < passes && !aborted; pass_number++) begin
      mf_stream stream = new();
      int       pass_length = intervals * interval_length;
      bit       acc_sat = 1'b0;
      bit       dump_clip = 1'b0;
      int       intervals_done = 0;
      bit       zero_replica;

      zero_replica = kind inside {KIND_STRONG, KIND_EXACT, KIND_EDGE, KIND_LATE, KIND_ROUND_EDGE};
      stream.bits  = new[pass_length + NUM_HYP];
      foreach (stream.bits[r]) begin
        stream.bits[r] = zero_replica ? 1'b0 : 1'($urandom());
      end

      // One replica bit keeps the first 15 folds off saturation in the last
      // partial, so that only the last fold saturates, with the interval's
      // last sample.
      if (kind == KIND_LATE) begin
        int late_bit;
        late_bit = (int'(cfg.npart) - 1) * LATE_LENGTH + NUM_HYP - NUM_LANES - 1;
        stream.bits[late_bit] = 1'b1;
      end

      // Selections of a held pass, which the filter must ignore
      for (int n = pick(0, 2); n > 0; n--) begin
        mf_item item = unused_item(port);
        if (first_item) begin
          item.set_ctx = 1'b1;
          item.ctx     = ctx;
          item.cfg     = cfg;
          first_item   = 1'b0;
        end
        drive_queue.push_back(item);
      end

      for (int interval = 0; interval < intervals && !aborted; interval++) begin
        int accumulator = 0;
        int part = 0;

        for (int n = 0; n < interval_length; n++) begin
          mf_item                     item = new();
          int                         j = interval * interval_length + n;
          logic signed [SAMPLE_W-1:0] x_i;
          logic signed [SAMPLE_W-1:0] x_q;

          item.port = port;
          if (first_item) begin
            item.set_ctx = 1'b1;
            item.ctx     = ctx;
            item.cfg     = cfg;
            first_item   = 1'b0;
          end

          // Abort before this sample
          if (used == abort_at) begin
            pa_desc_t desc;
            item.end_token            = 1'b1;
            item.sample.i             = random_sample();
            item.sample.q             = random_sample();
            item.sample.tag           = '0;
            item.sample.tag.end_token = 1'b1;
            item.push_record          = 1'b1;
            item.record               = make_record(tag, port, pass_number, 1'b1, 1'b1);
            item.ends_job             = 1'b1;
            drive_queue.push_back(item);
            desc.rec       = item.record;
            desc.cfg       = cfg;
            desc.first_int = (intervals_done == 0);
            desc.last_int  = 1'b1;
            desc.flags     = '{acc_sat: acc_sat, dump_clip: dump_clip, overrun: 1'b0, nc_sat: 1'b0};
            expected_descs.push_back(desc);
            aborted = 1'b1;
            break;
          end

          // Sample values
          case (kind)
            KIND_STRONG: begin
              x_i = 4'sd7;
              x_q = -4'sd8;
            end
            // Reaches plus and minus 32,767 exactly, which is no saturation
            KIND_EXACT: begin
              x_i = 4'sd7;
              x_q = -4'sd7;
            end
            KIND_LATE: begin
              x_i = 4'sd7;
              x_q = (part == int'(cfg.npart) - 1) ? -4'sd8 : -4'sd7;
            end
            // Dumps plus and minus 127 exactly, which is no clipping
            KIND_EDGE, KIND_ROUND_EDGE: begin
              x_i = 4'sd1;
              x_q = -4'sd1;
            end
            KIND_SIGNAL: begin
              int sign = stream.bits[j+signal_hyp] ? -1 : 1;
              x_i = SAMPLE_W'(sign * 5 + pick(-2, 2));
              x_q = SAMPLE_W'(-sign * 4 + pick(-3, 3));
            end
            default: begin
              x_i = random_sample();
              x_q = random_sample();
            end
          endcase

          item.sample.i = x_i;
          item.sample.q = x_q;
          item.sample.tag = '0;
          item.sample.tag.use_sample = 1'b1;
          item.sample.tag.ctx = ctx;
          item.sample.tag.lobe = 1'($urandom());
          item.sample.tag.first_job = (used == 0);
          item.sample.tag.first_pass = (j == 0);
          if (j == 0) begin
            item.preload = stream;
          end
          if (used == 6) begin
            item.scribble_ctx = 1'b1;
            item.ctx          = ctx;
          end

          // Accumulate
          for (int h = 0; h < NUM_HYP; h++) begin
            bit negate = stream.bits[j+h];
            acc_i[h] = clamp(acc_i[h] + (negate ? -int'(x_i) : int'(x_i)), ACC_MAX, acc_sat);
            acc_q[h] = clamp(acc_q[h] + (negate ? -int'(x_q) : int'(x_q)), ACC_MAX, acc_sat);
          end
          used++;

          // Partial, interval, pass and job ends
          accumulator += int'(cfg.npart);
          if (accumulator >= interval_length) begin
            accumulator -= interval_length;
            item.sample.tag.last_part = 1'b1;
            expect_dump(part, int'(cfg.dump_shift), acc_i, acc_q, dump_clip);
            part++;
          end
          if (n == interval_length - 1) begin
            pa_desc_t desc;
            bit last_pass = (interval == intervals - 1);
            bit last_job = last_pass && (pass_number == passes - 1);
            if (part != int'(cfg.npart)) begin
              fail($sformatf("model: %0d partials in an interval of P = %0d", part, cfg.npart));
            end
            item.sample.tag.last_int  = 1'b1;
            item.sample.tag.last_pass = last_pass;
            item.sample.tag.last_job  = last_job;
            item.ends_job             = last_job;
            desc.rec                  = '0;
            if (last_pass) begin
              item.push_record = 1'b1;
              item.record      = make_record(tag, port, pass_number, last_job, 1'b0);
              desc.rec         = item.record;
            end
            desc.cfg       = cfg;
            desc.first_int = (interval == 0);
            desc.last_int  = last_pass;
            desc.flags     = '{acc_sat: acc_sat, dump_clip: dump_clip, overrun: 1'b0, nc_sat: 1'b0};
            expected_descs.push_back(desc);
            intervals_done++;
          end
          drive_queue.push_back(item);
        end
      end
    end

    if (aborted) begin
      used_total = used;
    end
    job_seq++;
  endtask

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  pace_e        pace;
  logic  [31:0] resampler_phase;

  // Strobes every fifth cycle and a selection at each carry of the resampler
  // phase, as the front end makes them at the fastest rate
  function automatic int resampled_gap();
    logic carry;
    int   strobes = 0;
    do begin
      {carry, resampler_phase} = {1'b0, resampler_phase} + {1'b0, FASTEST_RATE};
      strobes++;
    end while (!carry);
    return strobes * STROBE_CYCLES;
  endfunction

  // Gap to the next sample, kept within the filter's budget of 16 cycles a
  // sample and one more after each descriptor. Any slower filter overflows
  // its FIFO. The burst pace runs at that budget exactly, so that a push
  // meets a full FIFO in the cycle that the filter pops it. A sample that
  // finds the filter idle costs one more cycle, the write into its FIFO. The
  // resampled pace takes the gaps of the fastest resampled rate and never
  // waits for the filter.
  function automatic int choose_gap(input mf_item item);
    int service = SWEEP_CYCLES;
    int limit = (pace == PACE_BURST) ? BACKLOG_MAX : BACKLOG_MAX - SWEEP_CYCLES;
    int gap;
    if (item.sample.tag.last_int || item.end_token) begin
      service += 1;
    end
    if (!item.sample.tag.use_sample && !item.end_token) begin
      service = 0;
    end else if (backlog == 0) begin
      service += 1;
    end
    case (pace)
      PACE_BURST: gap = MIN_GAP;
      PACE_RESAMPLED: gap = resampled_gap();
      default: gap = (pick(0, 40) == 0) ? pick(40, 300) : pick(MIN_GAP, MIN_GAP + service / 2 + 12);
    endcase
    if (pace != PACE_RESAMPLED && backlog + service - gap > limit) begin
      gap = backlog + service - limit;
    end
    if (gap < MIN_GAP) begin
      gap = MIN_GAP;
    end
    backlog = (backlog + service - gap > 0) ? backlog + service - gap : 0;
    return gap;
  endfunction

  // Each cycle's port values are set by exactly one call, so that no two
  // nonblocking writes meet on a signal in one time step.
  task automatic present(input mf_item item);
    logic [127:0] bits = noise();
    bit           active0 = (item != null) && !item.port;
    bit           active1 = (item != null) && item.port;
    bit           record = (item != null) && item.push_record;
    samples0.valid    <= active0;
    samples1.valid    <= active1;
    samples0.sample   <= active0 ? item.sample : pa_sample_t'(bits[SAMPLE_BITS-1:0]);
    samples1.sample   <= active1 ? item.sample : pa_sample_t'(bits[2*SAMPLE_BITS-1:SAMPLE_BITS]);
    pass.record_valid <= record;
    pass.record       <= record ? item.record : pa_passrec_t'(bits[RECORD_BITS-1:0]);
  endtask

  task automatic idle_cycles(input int count);
    for (int c = 0; c < count; c++) begin
      present(null);
      @(posedge clk);
    end
  endtask

  // The code unit takes the preload at the next edge, well before the
  // filter can swap it in behind its FIFO.
  task automatic drive_item(input mf_item item);
    int gap;
    if (item.set_ctx) begin
      pass.context_cfg[item.ctx] <= item.cfg;
    end
    if (item.preload != null) begin
      while (standby_loaded && standby_committed) begin
        idle_cycles(1);
      end
      preload_request = item.preload;
    end
    last_progress = cycle;
    if (item.ends_job) begin
      job_ends_expected++;
    end
    gap = choose_gap(item);
    present(item);
    @(posedge clk);
    if (item.scribble_ctx) begin
      pass.context_cfg[item.ctx] <= random_cfg_bits();
    end
    idle_cycles(gap - 1);
  endtask

  task automatic run_job(input job_kind_e kind, input int reset_at);
    int used_total;
    int driven = 0;
    generate_job(kind, 1'(job_count), used_total);
    job_count++;
    if (reset_at >= drive_queue.size()) begin
      reset_at = drive_queue.size() / 2;
    end
    while (drive_queue.size() > 0) begin
      mf_item item = drive_queue.pop_front();
      if (reset_at >= 0 && driven == reset_at) begin
        drive_queue.delete();
        apply_reset();
        break;
      end
      drive_item(item);
      driven++;
    end
  endtask

  // Reset in mid-traffic. Transfers offered during reset must be ignored,
  // and the next job's first sample arrives in the first cycle after it.
  task automatic apply_reset();
    int length = pick(1, 6);
    preload_request = null;
    rst_n <= 1'b0;
    for (int c = 0; c < length; c++) begin
      mf_item offered = unused_item(1'($urandom()));
      offered.sample.tag.use_sample = 1'($urandom());
      offered.push_record           = 1'($urandom());
      offered.record                = make_record(8'd0, 1'b0, 0, 1'b0, 1'b0);
      pass.context_cfg <= {random_cfg_bits(), random_cfg_bits()};
      present((pick(0, 1) == 1) ? offered : null);
      @(posedge clk);
    end
    expected_rows.delete();
    expected_descs.delete();
    job_ends_expected = 0;
    job_ends_seen     = 0;
    backlog           = 0;
    present(null);
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  int       reset_cycles;
  mf_row    seen_row;
  pa_desc_t seen_desc;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (dump.row_valid || dump.desc_valid || pass.job_end)) begin
        fail("output active during reset");
      end
    end else begin
      reset_cycles = 0;

      if (dump.row_valid) begin
        last_progress = cycle;
        if (expected_rows.size() == 0) begin
          fail($sformatf("unexpected row part %0d fold %0d", dump.row_part, dump.row_fold));
        end else begin
          seen_row = expected_rows.pop_front();
          rows_checked++;
          if (dump.row_part !== seen_row.part || dump.row_fold !== seen_row.fold) begin
            fail($sformatf(
                 "row part %0d fold %0d, expected part %0d fold %0d",
                 dump.row_part,
                 dump.row_fold,
                 seen_row.part,
                 seen_row.fold
                 ));
          end else if (dump.row_data !== seen_row.data) begin
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              if (dump.row_data[lane*16+:16] !== seen_row.data[lane*16+:16]) begin
                fail($sformatf(
                     "row part %0d fold %0d lane %0d: I %0d Q %0d, expected I %0d Q %0d",
                     seen_row.part,
                     seen_row.fold,
                     lane,
                     $signed(
                         dump.row_data[lane*16+:8]
                     ),
                     $signed(
                         dump.row_data[lane*16+8+:8]
                     ),
                     $signed(
                         seen_row.data[lane*16+:8]
                     ),
                     $signed(
                         seen_row.data[lane*16+8+:8]
                     )
                     ));
                break;
              end
            end
          end
        end
      end

      if (dump.desc_valid) begin
        last_progress = cycle;
        if (expected_descs.size() == 0) begin
          fail("unexpected descriptor");
        end else begin
          seen_desc = expected_descs.pop_front();
          descs_checked++;
          if (dump.desc !== seen_desc) begin
            fail($sformatf("descriptor %p\n  expected %p", dump.desc, seen_desc));
          end
          if (seen_desc.flags.acc_sat) saturated_descs++;
          if (seen_desc.flags.dump_clip) clipped_descs++;
          if (seen_desc.rec.aborted) aborted_descs++;
        end
      end

      if (pass.job_end) begin
        job_ends_seen++;
        if (job_ends_seen > job_ends_expected) begin
          fail("job end before the job's last sample was sent");
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: cycle limit");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if ((expected_rows.size() > 0 || expected_descs.size() > 0) &&
        cycle - last_progress > STALL_LIMIT) begin
      $display("TEST FAILED: no output for %0d cycles", STALL_LIMIT);
      $fatal(1, "watchdog: %0d rows and %0d descriptors outstanding", expected_rows.size(),
             expected_descs.size());
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  task automatic drain();
    longint waited = 0;
    while ((expected_rows.size() > 0 || expected_descs.size() > 0) && waited < 2 * STALL_LIMIT) begin
      idle_cycles(1);
      waited++;
    end
    idle_cycles(200);
  endtask

  initial begin
    int jobs;
    int resets;

    errors            = 0;
    cycle             = 0;
    last_progress     = 0;
    job_ends_expected = 0;
    job_ends_seen     = 0;
    rows_checked      = 0;
    descs_checked     = 0;
    saturated_descs   = 0;
    clipped_descs     = 0;
    aborted_descs     = 0;
    backlog           = 0;
    job_count         = 0;
    job_seq           = '0;
    reset_cycles      = 0;
    preload_request   = null;
    pace              = PACE_NORMAL;
    resampler_phase   = 32'h8000_0000;
    short_samples     = 1;
    forced_shift      = -1;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    $display("tb_mf: test %s", test_name);

    rst_n = 1'b0;
    pass.context_cfg <= {random_cfg_bits(), random_cfg_bits()};
    idle_cycles(4);
    rst_n <= 1'b1;

    case (test_name)
      "random": begin
        jobs = pick(10, 14);
        for (int n = 0; n < jobs; n++) begin
          run_job((pick(0, 3) == 0) ? KIND_SIGNAL : KIND_RANDOM, -1);
        end
      end
      "burst": begin
        pace = PACE_BURST;
        jobs = pick(10, 14);
        for (int n = 0; n < jobs; n++) begin
          run_job((pick(0, 3) == 0) ? KIND_SIGNAL : KIND_RANDOM, -1);
        end
      end
      "strong": begin
        run_job(KIND_SIGNAL, -1);
        run_job(KIND_STRONG, -1);
        run_job(KIND_EXACT, -1);
        run_job(KIND_EDGE, -1);
        pace = PACE_BURST;
        run_job(KIND_SIGNAL, -1);
        run_job(KIND_RANDOM, -1);
      end
      // One, two and four samples a partial at the fastest resampled rate,
      // then a job long enough to show a filter that falls behind
      "fast": begin
        pace = PACE_RESAMPLED;
        foreach (SHORT_LENGTHS[k]) begin
          short_samples = SHORT_LENGTHS[k];
          for (int n = 0; n < 3; n++) begin
            run_job(KIND_SHORT, -1);
          end
        end
        short_samples = 4;
        run_job(KIND_SUSTAINED, -1);
      end
      // Sums of 254, 255 and 256 at a dump shift of one, on both sides of
      // the rounded clipping threshold, and sums of plus and minus 32,767
      // at dump shifts of zero and one
      "round_edge": begin
        foreach (ROUND_EDGE_LENGTHS[k]) begin
          short_samples = ROUND_EDGE_LENGTHS[k];
          run_job(KIND_ROUND_EDGE, -1);
        end
        for (int shift = 0; shift < 2; shift++) begin
          forced_shift = shift;
          run_job(KIND_EXACT, -1);
        end
        forced_shift = -1;
        run_job(KIND_RANDOM, -1);
      end
      // Saturation in the last fold of an interval's last sample only
      "late_saturation": begin
        run_job(KIND_LATE, -1);
        run_job(KIND_RANDOM, -1);
      end
      "reset": begin
        resets = pick(2, 4);
        for (int r = 0; r < resets; r++) begin
          run_job(KIND_RANDOM, -1);
          run_job((pick(0, 1) == 0) ? KIND_SIGNAL : KIND_RANDOM, pick(1, 60));
        end
        run_job(KIND_SIGNAL, -1);
        run_job(KIND_RANDOM, -1);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    drain();

    if (expected_rows.size() != 0 || expected_descs.size() != 0) begin
      fail($sformatf(
           "%0d rows and %0d descriptors never arrived", expected_rows.size(), expected_descs.size()
           ));
    end
    if (job_ends_seen != job_ends_expected) begin
      fail($sformatf("%0d job ends, expected %0d", job_ends_seen, job_ends_expected));
    end
    if (test_name == "strong" && (saturated_descs == 0 || clipped_descs == 0)) begin
      fail("the strong job neither saturated nor clipped");
    end
    if (test_name == "round_edge" && clipped_descs < 4) begin
      fail($sformatf("%0d clipped descriptors, expected at least 4", clipped_descs));
    end
    if (test_name == "late_saturation" && saturated_descs != 1) begin
      fail($sformatf("%0d saturated descriptors, expected 1", saturated_descs));
    end

    $display(
        "tb_mf: %0d jobs, %0d rows, %0d descriptors (%0d aborted, %0d saturated, %0d clipped), %0d cycles",
        job_count, rows_checked, descs_checked, aborted_descs, saturated_descs, clipped_descs,
        cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
