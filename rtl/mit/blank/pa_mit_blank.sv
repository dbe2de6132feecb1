// ============================================================================
// pa_mit_blank.sv : pulse blanker with its 127-sample delay line
// ============================================================================

module pa_mit_blank
  import pa_mit_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pa_mit_stream_if.sink   in_stream,
          pa_mit_stream_if.source out_stream,
          pa_mit_blank_if.unit    unit
);

  localparam int POINTER_W = $clog2(DELAY_DEPTH);
  localparam int FILL_W = $clog2(DELAY_SAMPLES + 1);
  localparam int ENTRY_W = 2 * ADC_W + 2;
  localparam int WORD_W = 2 * ENTRY_W;
  localparam int BANK_DEPTH = DELAY_DEPTH / 4;
  localparam int POWER_IN_W = 2 * ADC_W;
  localparam int GAP_W = HOLD_W + 1;
  localparam int GAP_NONE = 1 << HOLD_W;
  localparam int GROUPS = DELAY_DEPTH / 8;
  localparam int LAST = 7;

  localparam logic signed [STREAM_W-1:0] STREAM_ZERO = '0;

  typedef struct packed {
    logic                    window;
    logic signed [ADC_W-1:0] i;
    logic signed [ADC_W-1:0] q;
  } sample_t;

  typedef struct packed {
    logic    apply;
    sample_t sample;
  } entry_t;

  typedef struct packed {
    logic                    enable;
    logic                    blank_on;
    logic                    adaptive;
    logic [ENV_W-1:0]        threshold;
    logic [FACTOR_W-1:0]     factor;
    logic [ENV_W-1:0]        mean_start;
    logic [MEAN_SHIFT_W-1:0] mean_shift;
    logic [HOLD_W-1:0]       hold;
    logic [RUN_W-1:0]        run_limit;
  } input_cfg_t;

  // --------------------------------------------------------------------------
  // Input side settings
  // --------------------------------------------------------------------------
  // An immediate load waits for the next sample to reach the input, since the
  // samples already taken finish their decisions with the old settings. The
  // load keeps its own copy of the settings, because a later APPLY can change
  // the pending settings by the cycle in which that sample arrives.
  logic                          in_blank_on;
  logic                          in_adaptive;
  logic       [       ENV_W-1:0] in_threshold;
  logic       [    FACTOR_W-1:0] in_factor;
  logic       [MEAN_SHIFT_W-1:0] in_mean_shift;
  logic       [      HOLD_W-1:0] in_hold;
  logic       [       RUN_W-1:0] in_run_limit;
  logic                          in_enable;
  logic                          load_waiting;
  logic                          take_mark;
  logic                          take_in;
  logic                          restart_in;
  input_cfg_t                    pending_in;
  input_cfg_t                    waiting_in;
  input_cfg_t                    take_cfg;

  assign pending_in = '{
          enable: unit.port_enable,
          blank_on: unit.cfg.enable,
          adaptive: unit.cfg.adaptive,
          threshold: unit.cfg.threshold,
          factor: unit.cfg.factor,
          mean_start: unit.cfg.mean_start,
          mean_shift: unit.cfg.mean_shift,
          hold: unit.cfg.hold,
          run_limit: unit.cfg.run_limit
      };

  assign take_mark = in_stream.valid && in_stream.apply && !unit.load;
  assign take_in = take_mark || (in_stream.valid && load_waiting);
  assign take_cfg = take_mark ? pending_in : waiting_in;
  assign restart_in = take_in && (load_waiting || !in_enable || !take_cfg.enable);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_blank_on   <= 1'b0;
      in_adaptive   <= 1'b0;
      in_threshold  <= '0;
      in_factor     <= '0;
      in_mean_shift <= '0;
      in_hold       <= '0;
      in_run_limit  <= '0;
      in_enable     <= 1'b0;
      load_waiting  <= 1'b0;
      waiting_in    <= '0;
    end else begin
      if (take_in) begin
        in_blank_on   <= take_cfg.blank_on;
        in_adaptive   <= take_cfg.adaptive;
        in_threshold  <= take_cfg.threshold;
        in_factor     <= take_cfg.factor;
        in_mean_shift <= take_cfg.mean_shift;
        in_hold       <= take_cfg.hold;
        in_run_limit  <= take_cfg.run_limit;
        in_enable     <= take_cfg.enable;
      end
      if (unit.load) begin
        load_waiting <= 1'b1;
        waiting_in   <= pending_in;
      end else if (take_in) begin
        load_waiting <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Detection
  // --------------------------------------------------------------------------
  logic                  flag_valid;
  logic                  over;
  logic                  full_scale;
  logic [POWER_IN_W-1:0] power;

  pa_mit_blank_detect u_detect (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(in_stream.valid),
      .sample_i    (in_stream.i),
      .sample_q    (in_stream.q),
      .restart     (restart_in),
      .mean_start  (take_cfg.mean_start),
      .blank_on    (in_blank_on),
      .adaptive    (in_adaptive),
      .threshold   (in_threshold),
      .factor      (in_factor),
      .mean_shift  (in_mean_shift),
      .hold        (in_hold),
      .run_limit   (in_run_limit),
      .enable      (in_enable),
      .flag_valid  (flag_valid),
      .over        (over),
      .full_scale  (full_scale),
      .power       (power),
      .run_ended   (unit.run_ended)
  );

  // --------------------------------------------------------------------------
  // Fill counters
  // --------------------------------------------------------------------------
  // written counts samples since reset and qualifies the window marks read
  // back, and filled counts them since the last load and marks the empty
  // outputs. A sample that arrives in the cycle of a load is empty.
  logic [FILL_W-1:0] written;
  logic [FILL_W-1:0] filled;
  logic              empty_in;
  logic              real_in;

  assign empty_in = unit.load || filled != FILL_W'(DELAY_SAMPLES);
  assign real_in  = written == FILL_W'(DELAY_SAMPLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      filled  <= '0;
    end else begin
      if (in_stream.valid && !real_in) begin
        written <= written + 1'b1;
      end
      if (unit.load) begin
        filled <= '0;
      end else if (in_stream.valid && filled != FILL_W'(DELAY_SAMPLES)) begin
        filled <= filled + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------
  // Stage s holds the sample that reached the input s cycles ago. A load
  // empties every stage, and the input window mark stays in place.
  logic [LAST:1] valid_pipe;
  logic [LAST:1] empty_pipe;
  logic [LAST:1] real_pipe;
  logic [LAST:1] window_in_pipe;
  logic [   3:1] enable_in_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe     <= '0;
      empty_pipe     <= '0;
      real_pipe      <= '0;
      window_in_pipe <= '0;
      enable_in_pipe <= '0;
    end else begin
      valid_pipe     <= {valid_pipe[LAST-1:1], in_stream.valid};
      empty_pipe     <= {empty_pipe[LAST-1:1], empty_in} | {LAST{unit.load}};
      real_pipe      <= {real_pipe[LAST-1:1], real_in};
      window_in_pipe <= {window_in_pipe[LAST-1:1], in_stream.valid && in_stream.window};
      enable_in_pipe <= {enable_in_pipe[2:1], take_in ? take_cfg.enable : in_enable};
    end
  end

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------
  // Samples are written in pairs, two to a word, in two banks of 32 words so
  // that the line fits the register-file macros. The word of the sample
  // leaving is read three cycles after the write, and it is rewritten at the
  // earliest by the next sample's write, two cycles later.
  entry_t                 entry_1;
  entry_t                 pair_low;
  logic   [POINTER_W-1:0] pointer;
  logic   [   WORD_W-1:0] read_word[2];
  logic                   lane_5;
  logic                   bank_5;

  always_ff @(posedge clk) begin
    if (in_stream.valid) begin
      entry_1 <= '{
          apply: in_stream.apply,
          sample : '{window: in_stream.window, i: in_stream.i, q: in_stream.q}
      };
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1] && !pointer[0]) begin
      pair_low <= entry_1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (valid_pipe[1]) begin
      pointer <= pointer + 1'b1;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    pa_ram_1r1w #(
        .DEPTH    (BANK_DEPTH),
        .WIDTH    (WORD_W),
        .FLOP_BITS(0)
    ) u_line (
        .clk       (clk),
        .read      (valid_pipe[4] && pointer[POINTER_W-1] == 1'(bank)),
        .read_addr (pointer[POINTER_W-2:1]),
        .rdata     (read_word[bank]),
        .write     (valid_pipe[1] && pointer[0] && pointer[POINTER_W-1] == 1'(bank)),
        .write_addr(pointer[POINTER_W-2:1]),
        .wdata     ({entry_1, pair_low})
    );
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      lane_5 <= pointer[0];
      bank_5 <= pointer[POINTER_W-1];
    end
  end

  // --------------------------------------------------------------------------
  // Output side settings
  // --------------------------------------------------------------------------
  entry_t              leaving;
  logic                take_out;
  logic                restart_out;
  logic                out_enable;
  logic   [ PRE_W-1:0] out_pre;
  logic   [HOLD_W-1:0] out_hold;

  assign leaving = lane_5 ? read_word[bank_5][WORD_W-1:ENTRY_W] : read_word[bank_5][ENTRY_W-1:0];
  assign take_out = valid_pipe[5] && !empty_pipe[5] && leaving.apply && !unit.load;
  assign restart_out = unit.load || (take_out && (!out_enable || !unit.port_enable));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_enable <= 1'b0;
      out_pre    <= '0;
      out_hold   <= '0;
    end else if (unit.load || take_out) begin
      out_enable <= unit.port_enable;
      out_pre    <= unit.cfg.pre;
      out_hold   <= unit.cfg.hold;
    end
  end

  // --------------------------------------------------------------------------
  // Over flags
  // --------------------------------------------------------------------------
  // Bit 0 holds the newest flag and bit 127 the flag of the sample leaving.
  logic [DELAY_DEPTH-1:0] flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags <= '0;
    end else if (flag_valid) begin
      flags <= {flags[DELAY_DEPTH-2:0], over};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: window ahead of the sample
  // --------------------------------------------------------------------------
  logic    [DELAY_DEPTH-1:0] pre_mask;
  logic    [     GROUPS-1:0] pre_groups_7;
  sample_t                   entry_7;
  logic                      apply_6;
  logic                      apply_7;

  always_comb begin
    for (int bit_index = 0; bit_index < DELAY_DEPTH; bit_index++) begin
      pre_mask[bit_index] = bit_index >= DELAY_SAMPLES - int'(out_pre);
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      pre_groups_7[group] <= |(flags[group*8+:8] & pre_mask[group*8+:8]);
    end
  end

  // The leaving sample is taken in stage 5 and held to stage 7. The next
  // sample reaches stage 5 at least three cycles after that.
  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      entry_7 <= leaving.sample;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_6 <= 1'b0;
      apply_7 <= 1'b0;
    end else begin
      apply_6 <= take_out;
      apply_7 <= apply_6 && !unit.load;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: blank decision
  // --------------------------------------------------------------------------
  // The flag of the leaving sample sits in bit 127 until the next sample's
  // flag shifts in, at the earliest in stage 3 of that sample.
  logic [GAP_W-1:0] gap;
  logic             previous_blank;
  logic             blank_7;
  logic             pulse_7;
  logic             live_7;
  logic             window_out_7;

  assign live_7       = valid_pipe[7] && !empty_pipe[7];
  assign blank_7      = live_7 && out_enable && (|pre_groups_7 || gap <= GAP_W'(out_hold));
  assign pulse_7      = blank_7 && !previous_blank;
  assign window_out_7 = valid_pipe[7] && real_pipe[7] && entry_7.window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap            <= GAP_W'(GAP_NONE);
      previous_blank <= 1'b0;
    end else if (restart_out) begin
      gap            <= GAP_W'(GAP_NONE);
      previous_blank <= 1'b0;
    end else if (valid_pipe[7]) begin
      if (live_7 && flags[DELAY_DEPTH-1]) begin
        gap <= GAP_W'(1);
      end else if (gap != GAP_W'(GAP_NONE)) begin
        gap <= gap + 1'b1;
      end
      previous_blank <= blank_7;
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  logic pass_7;

  function automatic logic signed [STREAM_W-1:0] scale(input logic signed [ADC_W-1:0] value);
    return signed'({{(STREAM_W - ADC_W - STREAM_FRAC) {value[ADC_W-1]}}, value, STREAM_FRAC'(0)});
  endfunction

  assign pass_7 = live_7 && out_enable && !blank_7 && !unit.load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_stream.valid  <= 1'b0;
      out_stream.i      <= '0;
      out_stream.q      <= '0;
      out_stream.blank  <= 1'b0;
      out_stream.empty  <= 1'b0;
      out_stream.apply  <= 1'b0;
      out_stream.window <= 1'b0;
    end else begin
      out_stream.valid  <= valid_pipe[7];
      out_stream.i      <= pass_7 ? scale(entry_7.i) : STREAM_ZERO;
      out_stream.q      <= pass_7 ? scale(entry_7.q) : STREAM_ZERO;
      out_stream.blank  <= valid_pipe[7] && (empty_pipe[7] || unit.load || blank_7);
      out_stream.empty  <= valid_pipe[7] && (empty_pipe[7] || unit.load);
      out_stream.apply  <= apply_7 && !unit.load;
      out_stream.window <= window_out_7;
    end
  end

  // --------------------------------------------------------------------------
  // Input figures
  // --------------------------------------------------------------------------
  // A sample adds to the figures in stage 3 and the copy is made in stage 7,
  // so that the snapshot changes with the output side's timing. The next
  // sample adds in its stage 3, after the copy.
  localparam int POWER_LOW_W = FIG_POWER_W / 2;
  localparam int POWER_HIGH_W = FIG_POWER_W - POWER_LOW_W;

  logic [ FIG_COUNT_W-1:0] over_count;
  logic [ FIG_COUNT_W-1:0] full_scale_count;
  logic [ POWER_LOW_W-1:0] power_low;
  logic [POWER_HIGH_W-1:0] power_high;
  logic                    power_carry;
  logic [   POWER_LOW_W:0] power_low_next;
  logic [ FIG_COUNT_W-1:0] over_snapshot;
  logic [ FIG_COUNT_W-1:0] full_scale_snapshot;
  logic [ FIG_POWER_W-1:0] power_snapshot;
  logic                    count_in;

  assign count_in       = flag_valid && enable_in_pipe[3];
  assign power_low_next = (POWER_LOW_W + 1)'(power_low) + (POWER_LOW_W + 1)'(power);

  // The carry of the low half reaches the high half in stage 4, long before
  // the copy, so that neither half needs a carry chain of the full width.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_count          <= '0;
      full_scale_count    <= '0;
      power_low           <= '0;
      power_high          <= '0;
      power_carry         <= 1'b0;
      over_snapshot       <= '0;
      full_scale_snapshot <= '0;
      power_snapshot      <= '0;
    end else if (window_in_pipe[7]) begin
      over_snapshot       <= over_count;
      full_scale_snapshot <= full_scale_count;
      power_snapshot      <= {power_high, power_low};
      over_count          <= '0;
      full_scale_count    <= '0;
      power_low           <= '0;
      power_high          <= '0;
      power_carry         <= 1'b0;
    end else begin
      if (count_in) begin
        over_count       <= over_count + FIG_COUNT_W'(over);
        full_scale_count <= full_scale_count + FIG_COUNT_W'(full_scale);
        power_low        <= power_low_next[POWER_LOW_W-1:0];
      end
      power_carry <= count_in && power_low_next[POWER_LOW_W];
      power_high  <= power_high + POWER_HIGH_W'(power_carry);
    end
  end

  // --------------------------------------------------------------------------
  // Output figures
  // --------------------------------------------------------------------------
  logic [FIG_COUNT_W-1:0] blanked_count;
  logic [FIG_COUNT_W-1:0] pulse_count;
  logic [FIG_COUNT_W-1:0] blanked_next;
  logic [FIG_COUNT_W-1:0] pulse_next;
  logic [FIG_COUNT_W-1:0] blanked_snapshot;
  logic [FIG_COUNT_W-1:0] pulse_snapshot;

  assign blanked_next = blanked_count + FIG_COUNT_W'(blank_7 && !unit.load);
  assign pulse_next   = pulse_count + FIG_COUNT_W'(pulse_7 && !unit.load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blanked_count    <= '0;
      pulse_count      <= '0;
      blanked_snapshot <= '0;
      pulse_snapshot   <= '0;
    end else if (window_out_7) begin
      blanked_snapshot <= blanked_next;
      pulse_snapshot   <= pulse_next;
      blanked_count    <= '0;
      pulse_count      <= '0;
    end else begin
      blanked_count <= blanked_next;
      pulse_count   <= pulse_next;
    end
  end

  assign unit.snapshot = '{
          over: over_snapshot,
          blanked: blanked_snapshot,
          pulses: pulse_snapshot,
          full_scale: full_scale_snapshot,
          power: power_snapshot
      };

endmodule
