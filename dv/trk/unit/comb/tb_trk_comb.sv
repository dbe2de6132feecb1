// ============================================================================
// tb_trk_comb.sv : unit testbench of the combiner
// ============================================================================

module tb_trk_comb;
  import pa_trk_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CLOCK_HALF = 5;
  localparam int RESET_CYCLES = 8;
  localparam int TAKE_LIMIT = NUM_LANES * 4;
  localparam int DUMP_CYCLES = 4;
  localparam int RECORD_SPACING = 4;
  localparam int ORDER_MARGIN = 4;
  localparam int DRAIN_LIMIT = 2_000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint ACC_LOW = -(longint'(1) << (ACC_W - 1));
  localparam longint ACC_HIGH = (longint'(1) << (ACC_W - 1)) - 1;

  typedef struct {
    int           at;
    pa_trk_dump_t dump;
  } offer_t;

  typedef struct {
    pa_trk_record_t record;
    int             lane;
    int             take_cycle;
  } expected_record_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #CLOCK_HALF clk = !clk;

  initial cycle = -RESET_CYCLES;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  pa_trk_dump_if dumps[NUM_LANES] ();
  pa_trk_rec_if records ();

  pa_trk_comb u_comb (
      .clk    (clk),
      .rst_n  (rst_n),
      .dumps  (dumps),
      .records(records.comb)
  );

  logic         valid_drive[NUM_LANES];
  pa_trk_dump_t dump_drive [NUM_LANES];
  logic         take_seen  [NUM_LANES];

  for (genvar g = 0; g < NUM_LANES; g++) begin : g_lane
    assign dumps[g].valid = valid_drive[g];
    assign dumps[g].dump  = dump_drive[g];
    assign take_seen[g]   = dumps[g].take;
  end

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  string            test_name;
  int               errors;
  offer_t           offers            [   NUM_LANES] [$];
  expected_record_t expected          [NUM_CHANNELS] [$];
  int               present_cycle     [   NUM_LANES];
  bit               late_reported     [   NUM_LANES];
  bit               taken             [   NUM_LANES];
  int               last_take_cycle;
  int               last_take_lane;
  bit               backlog_at_take;
  int               last_record_cycle;
  int               dumps_taken;
  int               records_checked;
  int               longest_wait;
  int               longest_latency;
  int               shortest_spacing;
  int               out_sat_seen;
  int               comb_sat_seen;
  int               negative_seen;
  int               burst_last_record;
  int               burst_start;
  int               take_limit;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturate(input longint value, inout bit clamped);
    if (value > longint'(OUT_MAX)) begin
      clamped = 1'b1;
      return longint'(OUT_MAX);
    end
    if (value < -longint'(OUT_MAX)) begin
      clamped = 1'b1;
      return -longint'(OUT_MAX);
    end
    return value;
  endfunction

  function automatic logic [31:0] sum_word(input longint i, input longint q);
    return {16'(q), 16'(i)};
  endfunction

  function automatic pa_trk_record_t model_record(input pa_trk_dump_t dump);
    pa_trk_record_t record;
    longint         scaled   [NUM_SUMS][2];
    longint         data     [NUM_TAPS][2];
    longint         pilot    [NUM_TAPS][2];
    longint         combined [NUM_TAPS][2];
    longint         x;
    longint         sign;
    bit             out_sat;
    bit             comb_sat;

    // Scale and clamp
    out_sat = 1'b0;
    for (int s = 0; s < NUM_SUMS; s++) begin
      scaled[s][0] = saturate(round_shift(longint'(dump.sums[s].i), int'(dump.shift)), out_sat);
      scaled[s][1] = saturate(round_shift(longint'(dump.sums[s].q), int'(dump.shift)), out_sat);
    end

    // Rotate the data sums onto the pilot
    for (int t = 0; t < NUM_TAPS; t++) begin
      pilot[t][0] = scaled[NUM_TAPS+t][0];
      pilot[t][1] = scaled[NUM_TAPS+t][1];
      case (dump.rotation)
        2'd0: begin
          data[t][0] = scaled[t][0];
          data[t][1] = scaled[t][1];
        end
        2'd1: begin
          data[t][0] = -scaled[t][1];
          data[t][1] = scaled[t][0];
        end
        2'd2: begin
          data[t][0] = -scaled[t][0];
          data[t][1] = -scaled[t][1];
        end
        default: begin
          data[t][0] = scaled[t][1];
          data[t][1] = -scaled[t][0];
        end
      endcase
    end

    // Combine
    comb_sat = 1'b0;
    x        = 0;
    sign     = 1;
    for (int t = 0; t < NUM_TAPS; t++) begin
      combined[t][0] = 0;
      combined[t][1] = 0;
    end
    if (dump.combine) begin
      x = data[SUM_PROMPT][0] * pilot[SUM_PROMPT][0] + data[SUM_PROMPT][1] * pilot[SUM_PROMPT][1];
      sign = (x >= 0) ? 1 : -1;
      for (int t = 0; t < NUM_TAPS; t++) begin
        combined[t][0] = saturate(pilot[t][0] + sign * data[t][0], comb_sat);
        combined[t][1] = saturate(pilot[t][1] + sign * data[t][1], comb_sat);
      end
    end

    // Record words
    record = '0;
    record[REC_HEAD] = {dump.seq, 4'd0, dump.tag, 2'd0, dump.channel};
    record[REC_FLAGS] = {
      dump.stamp.epoch,
      9'd0,
      dump.pilot_en,
      dump.data_en,
      dump.combine,
      dump.combine && sign < 0,
      comb_sat,
      out_sat,
      dump.acc_sat
    };
    record[REC_X] = 32'(x);
    record[REC_SAMPLE] = dump.stamp.sample;
    record[REC_CODE_FRAC] = dump.stamp.code_frac;
    record[REC_CARR_CYCLES] = dump.stamp.carr_cycles;
    record[REC_CARR_FRAC] = dump.stamp.carr_frac;
    for (int t = 0; t < NUM_TAPS; t++) begin
      record[REC_DATA+t]     = sum_word(data[t][0], data[t][1]);
      record[REC_PILOT+t]    = sum_word(pilot[t][0], pilot[t][1]);
      record[REC_COMBINED+t] = sum_word(combined[t][0], combined[t][1]);
    end
    return record;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic logic signed [ACC_W-1:0] random_sum(input int shift);
    longint value;
    case (random_range(
        0, 9
    ))
      0: value = longint'($signed(ACC_W'($urandom())));
      1: value = (random_range(0, 1) != 0) ? ACC_HIGH : ACC_LOW;
      2: value = longint'(random_range(-2, 2));
      3, 4: begin
        value = longint'($signed(random_range(-40000, 40000))) << shift;
        value += longint'(random_range(-1, 1)) << (shift > 0 ? shift - 1 : 0);
      end
      default:
      value = (longint'($signed(random_range(-30000, 30000))) << shift) +
          longint'(random_range(0, (1 << (shift < 20 ? shift : 20)) - 1));
    endcase
    if (value > ACC_HIGH) value = ACC_HIGH;
    if (value < ACC_LOW) value = ACC_LOW;
    return ACC_W'(value);
  endfunction

  function automatic longint clamp_sum(input longint value);
    if (value > ACC_HIGH) return ACC_HIGH;
    if (value < ACC_LOW) return ACC_LOW;
    return value;
  endfunction

  function automatic pa_trk_dump_t random_dump(input int lane);
    pa_trk_dump_t dump;
    int           shift;
    dump                   = '0;
    dump.channel           = CHANNEL_W'(lane * NUM_SLOTS + random_range(0, NUM_SLOTS - 1));
    dump.seq               = SEQ_W'($urandom());
    dump.tag               = TAG_W'($urandom());
    dump.shift             = SHIFT_W'($urandom());
    dump.rotation          = ROT_W'($urandom());
    dump.data_en           = 1'($urandom());
    dump.pilot_en          = !dump.data_en || 1'($urandom());
    dump.combine           = dump.data_en && dump.pilot_en && 1'($urandom());
    dump.acc_sat           = 1'($urandom());
    dump.stamp.sample      = $urandom();
    dump.stamp.code_frac   = $urandom();
    dump.stamp.carr_cycles = $urandom();
    dump.stamp.carr_frac   = $urandom();
    dump.stamp.epoch       = EPOCH_W'($urandom());
    shift                  = int'(dump.shift);
    fill_sums(dump, shift);
    return dump;
  endfunction

  // A disabled component's sums are zero, as a lane leaves them
  function automatic void fill_sums(inout pa_trk_dump_t dump, input int shift);
    for (int s = 0; s < NUM_SUMS; s++) begin
      if ((s < NUM_TAPS && dump.data_en) || (s >= NUM_TAPS && dump.pilot_en)) begin
        dump.sums[s].i = random_sum(shift);
        dump.sums[s].q = random_sum(shift);
      end else begin
        dump.sums[s] = '0;
      end
    end
  endfunction

  function automatic void offer(input int lane, input int at, input pa_trk_dump_t dump);
    offers[lane].push_back('{at: at, dump: dump});
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Inputs change on the falling edge. A taken dump is withdrawn for at
  // least one cycle before the lane's next one.
  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (taken[l]) begin
          valid_drive[l] = 1'b0;
          dump_drive[l]  = pa_trk_dump_t'(~dump_drive[l]);
          taken[l]       = 1'b0;
        end else if (!valid_drive[l] && offers[l].size() != 0 && offers[l][0].at <= cycle) begin
          valid_drive[l]   = 1'b1;
          dump_drive[l]    = offers[l][0].dump;
          present_cycle[l] = cycle;
          late_reported[l] = 1'b0;
          void'(offers[l].pop_front());
        end
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // Takes: one at a time, only of a valid dump, round-robin and in time
  always @(posedge clk) begin
    int takes;
    int lane;
    bit waiting;
    if (rst_n) begin
      takes = 0;
      lane  = -1;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (take_seen[l] === 1'b1) begin
          takes++;
          lane = l;
          if (valid_drive[l] !== 1'b1) begin
            $error("take of lane %0d without a valid dump", l);
            errors++;
          end
        end else if (take_seen[l] !== 1'b0) begin
          $error("take of lane %0d is unknown", l);
          errors++;
        end
      end
      if (takes > 1) begin
        $error("%0d takes in one cycle", takes);
        errors++;
      end

      // Time since the previous take while others waited
      waiting = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (valid_drive[l] === 1'b1 && take_seen[l] !== 1'b1) waiting = 1'b1;
        if (valid_drive[l] === 1'b1 && !late_reported[l] && cycle - present_cycle[l] >= take_limit - 1 &&
            take_seen[l] !== 1'b1) begin
          $error("dump of lane %0d waited %0d cycles", l, take_limit);
          errors++;
          late_reported[l] = 1'b1;
        end
      end
      if (takes == 0 && backlog_at_take && cycle - last_take_cycle > DUMP_CYCLES) begin
        $error("no take for %0d cycles after the take of lane %0d with dumps waiting",
               cycle - last_take_cycle, last_take_lane);
        errors++;
        backlog_at_take = 1'b0;
      end

      if (takes == 1 && valid_drive[lane] === 1'b1) take_dump(lane, waiting);
    end
  end

  // Round-robin: no lane between the previous and this one that waited
  // since before the previous take may be passed over.
  function automatic void take_dump(input int lane, input bit others_waiting);
    expected_record_t entry;
    pa_trk_dump_t     dump;
    int               between;
    if (last_take_lane >= 0) begin
      between = (last_take_lane + 1) % NUM_LANES;
      while (between != lane) begin
        if (valid_drive[between] === 1'b1 && present_cycle[between] <= last_take_cycle - ORDER_MARGIN) begin
          $error("lane %0d taken before lane %0d, which waited since cycle %0d", lane, between,
                 present_cycle[between]);
          errors++;
        end
        between = (between + 1) % NUM_LANES;
      end
    end
    if (cycle - present_cycle[lane] > longest_wait) longest_wait = cycle - present_cycle[lane];
    dump             = dump_drive[lane];
    entry.record     = model_record(dump);
    entry.lane       = lane;
    entry.take_cycle = cycle;
    expected[dump.channel].push_back(entry);
    taken[lane]     = 1'b1;
    last_take_cycle = cycle;
    last_take_lane  = lane;
    backlog_at_take = others_waiting;
    dumps_taken++;
  endfunction

  // Records: at most one in four cycles, each equal to the model
  always @(posedge clk) begin
    if (rst_n && records.valid === 1'b1) begin
      if (cycle - last_record_cycle < RECORD_SPACING) begin
        $error("records %0d cycles apart", cycle - last_record_cycle);
        errors++;
      end
      if (cycle - last_record_cycle < shortest_spacing)
        shortest_spacing = cycle - last_record_cycle;
      last_record_cycle = cycle;
      check_record(records.data, records.channel);
    end else if (rst_n && records.valid !== 1'b0) begin
      $error("record valid is unknown");
      errors++;
    end
  end

  function automatic void check_record(input pa_trk_record_t seen,
                                       input logic [CHANNEL_W-1:0] channel);
    expected_record_t entry;
    pa_trk_record_t want;
    string names[RECORD_WORDS] = '{
        "HEAD",
        "FLAGS",
        "X",
        "SAMPLE",
        "CODE_FRAC",
        "CARR_CYCLES",
        "CARR_FRAC",
        "DATA_E",
        "DATA_P",
        "DATA_L",
        "PILOT_E",
        "PILOT_P",
        "PILOT_L",
        "COMB_E",
        "COMB_P",
        "COMB_L"
    };
    if ($isunknown(channel) || int'(channel) >= NUM_CHANNELS || expected[channel].size() == 0) begin
      $error("unexpected record of channel %0d", channel);
      errors++;
      return;
    end
    entry = expected[channel].pop_front();
    want  = entry.record;
    records_checked++;
    if (cycle - entry.take_cycle > longest_latency) longest_latency = cycle - entry.take_cycle;
    if (cycle > burst_last_record && burst_start >= 0) burst_last_record = cycle;
    if (want[REC_FLAGS][FLAG_OUT_SAT]) out_sat_seen++;
    if (want[REC_FLAGS][FLAG_COMB_SAT]) comb_sat_seen++;
    if (want[REC_FLAGS][FLAG_SIGN]) negative_seen++;
    if (seen !== want) begin
      $error("record of channel %0d from lane %0d differs from the model", channel, entry.lane);
      errors++;
      for (int w = 0; w < RECORD_WORDS; w++) begin
        if (seen[w] !== want[w]) begin
          $display("  word %0d %s: seen %h, expected %h", w, names[w], seen[w], want[w]);
        end
      end
    end
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic wait_drained();
    int waited = 0;
    bit busy;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) if (offers[l].size() != 0 || valid_drive[l]) busy = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) if (expected[c].size() != 0) busy = 1'b1;
    end while (busy && waited < 1_000_000);
    repeat (DRAIN_LIMIT / 10) @(posedge clk);
  endtask

  // ---- Random dumps at a sustained rate ----
  // Each lane offers a dump at least TAKE_LIMIT cycles after its previous
  // one, so the offered load stays within one dump in four cycles.
  task automatic scenario_stream(input int count);
    int at;
    for (int l = 0; l < NUM_LANES; l++) begin
      at = cycle + random_range(1, 60);
      for (int k = 0; k < count; k++) begin
        offer(l, at, random_dump(l));
        at += TAKE_LIMIT + random_range(0, 40);
      end
    end
    wait_drained();
  endtask

  // ---- Sparse random dumps ----
  task automatic scenario_random(input int count);
    int at;
    for (int l = 0; l < NUM_LANES; l++) begin
      at = cycle + random_range(1, 400);
      for (int k = 0; k < count; k++) begin
        offer(l, at, random_dump(l));
        at += TAKE_LIMIT + random_range(0, 600);
      end
    end
    wait_drained();
  endtask

  // ---- Twelve dumps in one cycle ----
  task automatic scenario_burst(input int bursts);
    int at;
    at = cycle + 10;
    for (int b = 0; b < bursts; b++) begin
      for (int l = 0; l < NUM_LANES; l++) offer(l, at, random_dump(l));
      at += TAKE_LIMIT + 16 + random_range(0, 200);
    end
    wait_drained();
  endtask

  // Twelve dumps in one cycle after idle, timed from the first offer to
  // the last record
  task automatic measure_burst();
    int at;
    at                = cycle + 20;
    burst_start       = at;
    burst_last_record = at;
    for (int l = 0; l < NUM_LANES; l++) offer(l, at, random_dump(l));
    wait_drained();
    $display("twelve dumps offered in cycle %0d, last record %0d cycles later", burst_start,
             burst_last_record - burst_start);
    burst_start = -1;
  endtask

  // ---- Every rotation, combining on and off ----
  task automatic scenario_rotation();
    pa_trk_dump_t dump;
    int           at;
    at = cycle + 5;
    for (int k = 0; k < 48; k++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        dump          = random_dump(l);
        dump.rotation = ROT_W'(k % 4);
        dump.data_en  = 1'b1;
        dump.pilot_en = 1'b1;
        dump.combine  = 1'((k / 4) % 2);
        dump.shift    = SHIFT_W'(random_range(0, 12));
        fill_sums(dump, int'(dump.shift));
        offer(l, at + random_range(0, 3), dump);
      end
      at += TAKE_LIMIT + 4 + random_range(0, 30);
    end
    wait_drained();
  endtask

  // ---- Every shift, with values on the rounding edges ----
  task automatic scenario_shift();
    pa_trk_dump_t dump;
    longint       value;
    int           at;
    int           shift;
    at = cycle + 5;
    for (int k = 0; k < 32 * 4; k++) begin
      shift = k % 32;
      for (int l = 0; l < NUM_LANES; l++) begin
        dump       = random_dump(l);
        dump.shift = SHIFT_W'(shift);
        for (int s = 0; s < NUM_SUMS; s++) begin
          if ((s < NUM_TAPS && dump.data_en) || (s >= NUM_TAPS && dump.pilot_en)) begin
            for (int p = 0; p < 2; p++) begin
              value = longint'(random_range(-33000, 33000)) << shift;
              if (shift > 0) value += longint'(random_range(-1, 1)) + (longint'(1) << (shift - 1));
              if (value > ACC_HIGH) value = ACC_HIGH;
              if (value < ACC_LOW) value = ACC_LOW;
              if (p == 0) dump.sums[s].i = ACC_W'(value);
              else dump.sums[s].q = ACC_W'(value);
            end
          end
        end
        offer(l, at + random_range(0, 8), dump);
      end
      at += TAKE_LIMIT + 8 + random_range(0, 20);
    end
    wait_drained();
  endtask

  // ---- Combining ----
  // Prompt sums picked so that x is positive, zero and negative, and
  // combined sums that clamp.
  task automatic scenario_combine();
    pa_trk_dump_t dump;
    int           at;
    int           choice;
    at = cycle + 5;
    for (int k = 0; k < 200; k++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        dump          = random_dump(l);
        dump.data_en  = 1'b1;
        dump.pilot_en = 1'b1;
        dump.combine  = (k % 5 != 0);
        dump.shift    = SHIFT_W'(0);
        for (int s = 0; s < NUM_SUMS; s++) begin
          dump.sums[s].i = ACC_W'(random_range(-32767, 32767));
          dump.sums[s].q = ACC_W'(random_range(-32767, 32767));
        end
        choice = random_range(0, 3);
        if (choice == 0) begin
          dump.sums[SUM_PROMPT] = '0;
        end else if (choice == 1) begin
          dump.sums[NUM_TAPS+SUM_PROMPT] = '0;
        end else if (choice == 2) begin
          for (int s = 0; s < NUM_SUMS; s++) begin
            dump.sums[s].i = (random_range(0, 1) != 0) ? ACC_W'(32767) : ACC_W'(-32767);
            dump.sums[s].q = (random_range(0, 1) != 0) ? ACC_W'(32767) : ACC_W'(-32767);
          end
        end
        offer(l, at + random_range(0, 3), dump);
      end
      at += TAKE_LIMIT + 4 + random_range(0, 10);
    end
    wait_drained();
  endtask

  // ---- One component off ----
  task automatic scenario_components();
    pa_trk_dump_t dump;
    int           at;
    at = cycle + 5;
    for (int k = 0; k < 60; k++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        dump          = random_dump(l);
        dump.data_en  = 1'(k % 2);
        dump.pilot_en = !dump.data_en;
        dump.combine  = 1'b0;
        dump.rotation = ROT_W'(k / 2);
        fill_sums(dump, int'(dump.shift));
        offer(l, at + random_range(0, 3), dump);
      end
      at += TAKE_LIMIT + 4 + random_range(0, 10);
    end
    wait_drained();
  endtask

  // ---- Full-scale negative sums ----
  // Sums at -2^29, and values that shift to -32,768 or below, clamp to
  // -32,767 and must rotate and combine without overflow at every
  // rotation.
  task automatic scenario_negative();
    pa_trk_dump_t dump;
    int           at;
    int           shift;
    at = cycle + 5;
    for (int k = 0; k < 4 * 16 * 2; k++) begin
      shift = (k / 4) % 15;
      for (int l = 0; l < NUM_LANES; l++) begin
        dump          = random_dump(l);
        dump.rotation = ROT_W'(k % 4);
        dump.data_en  = 1'b1;
        dump.pilot_en = 1'b1;
        dump.combine  = 1'(k / 64 == 0 || l % 2 == 0);
        dump.shift    = SHIFT_W'(shift);
        for (int s = 0; s < NUM_SUMS; s++) begin
          case ((l + s) % 4)
            0: begin
              dump.sums[s].i = ACC_W'(ACC_LOW);
              dump.sums[s].q = ACC_W'(ACC_LOW);
            end
            1: begin
              dump.sums[s].i = ACC_W'(-(longint'(32768) << shift));
              dump.sums[s].q = ACC_W'(ACC_LOW);
            end
            2: begin
              dump.sums[s].i = ACC_W'(ACC_LOW);
              dump.sums[s].q = ACC_W'(clamp_sum(-(longint'(32768) << shift) -
                                                (shift > 0 ? longint'(1) << (shift - 1) : 0) + 1));
            end
            default: begin
              dump.sums[s].i = ACC_W'(-(longint'(32767) << shift));
              dump.sums[s].q = ACC_W'(ACC_LOW);
            end
          endcase
        end
        offer(l, at, dump);
      end
      at += TAKE_LIMIT + 4 + random_range(0, 10);
    end
    wait_drained();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    process this_process;
    int     seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    seed = 0;
    if ($value$plusargs("SEED=%d", seed)) begin
      this_process = process::self();
      this_process.srandom(seed);
    end
    errors            = 0;
    last_take_cycle   = -100;
    last_take_lane    = -1;
    backlog_at_take   = 1'b0;
    last_record_cycle = -100;
    dumps_taken       = 0;
    records_checked   = 0;
    longest_wait      = 0;
    longest_latency   = 0;
    shortest_spacing  = 1_000_000;
    out_sat_seen      = 0;
    comb_sat_seen     = 0;
    negative_seen     = 0;
    burst_start       = -1;
    burst_last_record = 0;
    take_limit        = TAKE_LIMIT + DUMP_CYCLES;
    for (int l = 0; l < NUM_LANES; l++) begin
      valid_drive[l]   = 1'b0;
      dump_drive[l]    = '0;
      present_cycle[l] = 0;
      late_reported[l] = 1'b0;
      taken[l]         = 1'b0;
    end
    $display("test %s, seed %0d", test_name, seed);

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": scenario_random(30);
      "rotation": scenario_rotation();
      "shift": scenario_shift();
      "combine": scenario_combine();
      "components": scenario_components();
      "negative": scenario_negative();
      "burst": begin
        take_limit = TAKE_LIMIT;
        measure_burst();
        scenario_burst(40);
        measure_burst();
      end
      "stream": scenario_stream(400);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (expected[c].size() != 0) begin
        $error("%0d dumps of channel %0d gave no record", expected[c].size(), c);
        errors++;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (valid_drive[l] || offers[l].size() != 0) begin
        $error("dumps of lane %0d were never taken", l);
        errors++;
      end
    end
    $display("%0d dumps taken, %0d records checked (%0d OUT_SAT, %0d COMB_SAT, %0d with s = -1)",
             dumps_taken, records_checked, out_sat_seen, comb_sat_seen, negative_seen);
    $display(
        "longest wait for a take %0d cycles, take to record at most %0d cycles, records at least %0d cycles apart",
        longest_wait, longest_latency, shortest_spacing);
    if (errors == 0 && records_checked > 0 && records_checked == dumps_taken) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
