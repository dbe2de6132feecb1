// ============================================================================
// pa_mf.sv : folded matched filter with ping-pong accumulators
// ============================================================================

module pa_mf
  import pa_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          pa_sample_if.sink   samples0,
          pa_sample_if.sink   samples1,
          pa_pass_if.filter   pass,
          pa_window_if.filter window,
          pa_dump_if.filter   dump
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef enum logic {
    SWEEP_SAMPLE = 1'b0,
    SWEEP_TOKEN  = 1'b1
  } sweep_e;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic                       first_job;
    logic                       first_pass;
    logic                       last_part;
    logic                       last_int;
    logic                       last_pass;
    logic                       last_job;
    logic                       end_token;
    logic                       ctx;
  } entry_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic                       last_part;
    logic                       last_int;
    logic                       last_pass;
    logic                       last_job;
  } sweep_t;

  typedef struct packed {
    logic              valid;
    sweep_e            kind;
    logic [FOLD_W-1:0] fold;
    logic              half;
    logic [PART_W-1:0] part;
    logic              first;
    logic              dump;
    logic              describe;
  } stage_t;

  typedef struct packed {
    pa_mfcfg_t cfg;
    logic      first_int;
    logic      last_int;
    logic      aborted;
  } desc_info_t;

  localparam int ENTRY_W = $bits(entry_t);
  localparam logic [FOLD_W-1:0] LAST_FOLD = FOLD_W'(NUM_FOLDS - 1);
  localparam logic [FOLD_W-1:0] NEXT_TO_LAST_FOLD = FOLD_W'(NUM_FOLDS - 2);

  // --------------------------------------------------------------------------
  // Sample FIFO
  // --------------------------------------------------------------------------
  // Selections outside a pass carry no data for the filter and are dropped
  // here, so that they take no sweep.
  logic                     in_valid;
  pa_sample_t               in_sample;
  entry_t                   in_entry;
  logic                     fifo_push;
  logic                     fifo_pop;
  logic                     fifo_empty;
  logic       [ENTRY_W-1:0] fifo_head_bits;
  logic                     fifo_next_empty;
  // The swap takes the first-pass flag from the next head, and only the
  // start flags of the next head are read.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                   fifo_head;
  logic       [ENTRY_W-1:0] fifo_next_head_bits;
  entry_t                   fifo_next_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid = samples0.valid || samples1.valid;
  assign in_sample = samples0.valid ? samples0.sample : samples1.sample;
  assign fifo_push = in_valid && (in_sample.tag.use_sample || in_sample.tag.end_token);

  assign in_entry = '{
          i: in_sample.i,
          q: in_sample.q,
          first_job: in_sample.tag.first_job,
          first_pass: in_sample.tag.first_pass,
          last_part: in_sample.tag.last_part,
          last_int: in_sample.tag.last_int,
          last_pass: in_sample.tag.last_pass,
          last_job: in_sample.tag.last_job,
          end_token: in_sample.tag.end_token,
          ctx: in_sample.tag.ctx
      };

  pa_mf_fifo #(
      .DEPTH(MF_FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_sample_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fifo_push),
      .push_data (in_entry),
      .pop       (fifo_pop),
      .head      (fifo_head_bits),
      .empty     (fifo_empty),
      .next_head (fifo_next_head_bits),
      .next_empty(fifo_next_empty)
  );

  assign fifo_head      = entry_t'(fifo_head_bits);
  assign fifo_next_head = entry_t'(fifo_next_head_bits);

  // --------------------------------------------------------------------------
  // Pass record FIFO
  // --------------------------------------------------------------------------
  // Two entries, written in order and read in order. The sequencer never
  // holds more than two records ahead of the filter, which the checker
  // asserts together with the absence of pops while empty.
  logic        record_pop;
  pa_passrec_t records      [2];
  logic        record_write;
  logic        record_read;
  pa_passrec_t record_head;

  always_ff @(posedge clk) begin
    if (pass.record_valid) begin
      records[record_write] <= pass.record;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_write <= 1'b0;
      record_read  <= 1'b0;
    end else begin
      record_write <= record_write ^ pass.record_valid;
      record_read  <= record_read ^ record_pop;
    end
  end

  assign record_head = records[record_read];

  // --------------------------------------------------------------------------
  // Sweep sequencer
  // --------------------------------------------------------------------------
  // A sweep is 16 fold cycles. The next sweep is chosen in the last fold
  // cycle of the current one, so sweeps run back to back. The sweep of a
  // sample that ends a partial also dumps it from its write-back, and the
  // next sample starts the new partial without reading the RAM.
  //
  // A sweep that ends with a descriptor leaves one idle cycle after it. The
  // descriptor then has the dump interface to itself, because the next
  // sweep's rows could otherwise start in its cycle.
  logic                    sweep_busy;
  sweep_e                  sweep_kind;
  logic       [FOLD_W-1:0] sweep_fold;
  sweep_t                  sweep_entry;
  logic                    sweep_first;
  sweep_t                  head_sweep;
  logic                    read_half;
  logic                    partial_open;
  pa_mfcfg_t               job_cfg;
  logic       [PART_W-1:0] part_index;
  logic                    first_interval;
  desc_info_t              desc_info;

  logic                    sweep_end;
  logic                    sweep_free;
  logic                    start_pop;
  logic                    start_sample;
  logic                    start_abort;
  logic                    sweep_start;
  logic                    sweep_dumps;
  logic                    sweep_describes;

  assign sweep_end = sweep_busy && (sweep_fold == LAST_FOLD);
  assign sweep_free = !sweep_busy || (sweep_end && !sweep_describes);
  assign start_pop = sweep_free && !fifo_empty;
  assign start_sample = start_pop && !fifo_head.end_token;
  assign start_abort = start_pop && fifo_head.end_token;
  assign sweep_start = start_pop;
  assign fifo_pop = start_pop;

  assign head_sweep = '{
          i: fifo_head.i,
          q: fifo_head.q,
          last_part: fifo_head.last_part,
          last_int: fifo_head.last_int,
          last_pass: fifo_head.last_pass,
          last_job: fifo_head.last_job
      };

  assign sweep_dumps = (sweep_kind == SWEEP_SAMPLE) && sweep_entry.last_part;
  assign sweep_describes = (sweep_dumps && sweep_entry.last_int) || (sweep_kind == SWEEP_TOKEN);

  // Sweep state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy   <= 1'b0;
      sweep_kind   <= SWEEP_SAMPLE;
      sweep_fold   <= '0;
      sweep_entry  <= '0;
      sweep_first  <= 1'b0;
      read_half    <= 1'b0;
      partial_open <= 1'b0;
    end else begin
      if (sweep_start) begin
        sweep_busy <= 1'b1;
        sweep_fold <= '0;
      end else if (sweep_end) begin
        sweep_busy <= 1'b0;
      end else if (sweep_busy) begin
        sweep_fold <= sweep_fold + 1'b1;
      end

      if (start_sample) begin
        sweep_kind   <= SWEEP_SAMPLE;
        sweep_entry  <= head_sweep;
        sweep_first  <= !partial_open;
        partial_open <= !fifo_head.last_part;
      end else if (start_abort) begin
        sweep_kind   <= SWEEP_TOKEN;
        sweep_entry  <= head_sweep;
        sweep_first  <= 1'b0;
        partial_open <= 1'b0;
      end

      if (sweep_end) begin
        read_half <= !read_half;
      end
    end
  end

  // Job settings, partial index and interval position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_cfg        <= '0;
      part_index     <= '0;
      first_interval <= 1'b1;
      desc_info      <= '0;
    end else begin
      if (start_pop && fifo_head.first_job) begin
        job_cfg <= pass.context_cfg[fifo_head.ctx];
      end

      if (sweep_end && sweep_dumps) begin
        part_index <= sweep_entry.last_int ? '0 : part_index + 1'b1;
        if (sweep_entry.last_int) begin
          first_interval <= sweep_entry.last_pass;
        end
      end else if (sweep_end && (sweep_kind == SWEEP_TOKEN)) begin
        part_index     <= '0;
        first_interval <= 1'b1;
      end

      if (sweep_end && sweep_describes) begin
        desc_info <= '{
            cfg: job_cfg,
            first_int: first_interval,
            last_int: (sweep_kind == SWEEP_SAMPLE) ? sweep_entry.last_pass : 1'b1,
            aborted: (sweep_kind == SWEEP_TOKEN)
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Replica window
  // --------------------------------------------------------------------------
  // The swap is pulsed while the sample is chosen, one cycle before its first
  // fold read. The advance comes with the last fold read, which still sees
  // the window before the slide.
  //
  // Every window output leaves from a flop, so that the code unit's wide fold
  // select and generator steps start at its ports. Each flop is set a cycle
  // ahead, from the sweep choice that the state above will make in the next
  // cycle and from the FIFO's next head. The read port of the accumulator RAM,
  // which fans out to 45 macros, is set the same way. Its address holds
  // between reads, so that synthesis cannot join it with the sweep state.
  logic                                  sweep_ending;
  logic                                  fold_step;
  logic [     FOLD_W-1:0]                fold_next;
  logic                                  free_next;
  logic                                  used_next;
  logic                                  sample_next;
  logic                                  sweep_reads;
  logic                                  read_next;
  logic                                  ram_read_next;
  logic                                  window_read_q;
  logic [FOLD_COPIES-1:0][NUM_FOLDS-1:0] window_select_q;
  logic                                  window_advance_q;
  logic                                  window_swap_q;
  logic                                  ram_read_q;
  logic [       FOLD_W:0]                ram_read_addr_q;

  assign sweep_ending = sweep_busy && (sweep_fold == NEXT_TO_LAST_FOLD);
  assign fold_step = sweep_busy && !sweep_end;
  assign sweep_reads = (sweep_kind == SWEEP_SAMPLE) && !sweep_first;
  assign fold_next = sweep_start ? '0 : fold_step ? sweep_fold + 1'b1 : sweep_fold;
  assign free_next = !sweep_start &&
      (!sweep_busy || sweep_end || (sweep_ending && !sweep_describes));
  assign used_next = !fifo_next_empty && !fifo_next_head.end_token;
  assign sample_next = free_next && used_next;
  assign read_next = sweep_start ? start_sample : fold_step && (sweep_kind == SWEEP_SAMPLE);
  assign ram_read_next = sweep_start ? start_sample && partial_open : fold_step && sweep_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_read_q    <= 1'b0;
      window_select_q  <= '{default: NUM_FOLDS'(1'b1)};
      window_advance_q <= 1'b0;
      window_swap_q    <= 1'b0;
      ram_read_q       <= 1'b0;
      ram_read_addr_q  <= '0;
    end else begin
      window_read_q    <= read_next;
      window_select_q  <= '{default: NUM_FOLDS'(1'b1) << fold_next};
      window_advance_q <= sweep_ending && (sweep_kind == SWEEP_SAMPLE);
      window_swap_q    <= sample_next && fifo_next_head.first_pass;
      ram_read_q       <= ram_read_next;
      if (ram_read_next) begin
        ram_read_addr_q <= {read_half ^ sweep_end, fold_next};
      end
    end
  end

  assign window.read        = window_read_q;
  assign window.fold_select = window_select_q;
  assign window.advance     = window_advance_q;
  assign window.swap        = window_swap_q;

  // --------------------------------------------------------------------------
  // Fold pipeline
  // --------------------------------------------------------------------------
  // Issue: RAM and window reads. Read stage: data arrive. Add stage: lanes
  // add. Write stage: RAM write and dump shift, rounding and clamp. Row
  // stage: rows and descriptors leave.
  stage_t                     read_stage;
  stage_t                     add_stage;
  // The first flag is used up in the add stage.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                     write_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SAMPLE_W-1:0] read_i;
  logic signed [SAMPLE_W-1:0] read_q;
  logic        [         3:0] read_shift;
  logic signed [  SAMPLE_W:0] plus_i;
  logic signed [  SAMPLE_W:0] minus_i;
  logic signed [  SAMPLE_W:0] plus_q;
  logic signed [  SAMPLE_W:0] minus_q;
  logic        [         3:0] add_prescale;
  logic                       add_round;
  logic        [         3:0] write_prescale;
  logic                       write_round;
  logic                       row_describe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage     <= '0;
      add_stage      <= '0;
      write_stage    <= '0;
      read_i         <= '0;
      read_q         <= '0;
      read_shift     <= '0;
      plus_i         <= '0;
      minus_i        <= '0;
      plus_q         <= '0;
      minus_q        <= '0;
      add_prescale   <= '0;
      add_round      <= 1'b0;
      write_prescale <= '0;
      write_round    <= 1'b0;
      row_describe   <= 1'b0;
    end else begin
      read_stage <= '{
          valid: sweep_busy,
          kind: sweep_kind,
          fold: sweep_fold,
          half: !read_half,
          part: part_index,
          first: sweep_first,
          dump: sweep_dumps,
          describe: sweep_end && sweep_describes
      };
      read_i <= sweep_entry.i;
      read_q <= sweep_entry.q;
      read_shift <= job_cfg.dump_shift;

      // A dump shifts by one less and then rounds the last bit, so that the
      // write stage needs no adder of its own for the rounding constant.
      add_stage <= read_stage;
      plus_i <= (SAMPLE_W + 1)'(read_i);
      minus_i <= -(SAMPLE_W + 1)'(read_i);
      plus_q <= (SAMPLE_W + 1)'(read_q);
      minus_q <= -(SAMPLE_W + 1)'(read_q);
      add_prescale <= (read_shift == '0) ? '0 : read_shift - 1'b1;
      add_round <= (read_shift != '0);

      write_stage <= add_stage;
      write_prescale <= add_prescale;
      write_round <= add_round;
      row_describe <= write_stage.valid && write_stage.describe;
    end
  end

  // --------------------------------------------------------------------------
  // Lanes and accumulator RAM
  // --------------------------------------------------------------------------
  logic                  sat_event;
  logic                  clip_event;
  logic [DUMP_ROW_W-1:0] row_data;

  pa_mf_datapath u_datapath (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (ram_read_q),
      .read_addr (ram_read_addr_q),
      .slice     (window.slice),
      .accumulate(add_stage.valid && (add_stage.kind == SWEEP_SAMPLE)),
      .first     (add_stage.first),
      .plus_i    (plus_i),
      .minus_i   (minus_i),
      .plus_q    (plus_q),
      .minus_q   (minus_q),
      .write     (write_stage.valid && (write_stage.kind == SWEEP_SAMPLE)),
      .write_addr({write_stage.half, write_stage.fold}),
      .prescale  (write_prescale),
      .round     (write_round),
      .dumping   (write_stage.valid && write_stage.dump),
      .sat_event (sat_event),
      .clip_event(clip_event),
      .row_data  (row_data)
  );

  // --------------------------------------------------------------------------
  // Rows, descriptors and status
  // --------------------------------------------------------------------------
  logic                     row_valid;
  logic        [PART_W-1:0] row_part;
  logic        [FOLD_W-1:0] row_fold;
  logic                     acc_sat;
  logic                     dump_clip;
  logic                     pass_done;
  pa_passrec_t              pass_record;
  pa_desc_t                 desc_next;
  logic                     desc_valid;
  pa_desc_t                 desc;
  logic                     job_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      row_part  <= '0;
      row_fold  <= '0;
    end else begin
      row_valid <= write_stage.valid && write_stage.dump;
      row_part  <= write_stage.part;
      row_fold  <= write_stage.fold;
    end
  end

  // A pass ends with the descriptor of its last interval or of an abort.
  // Its record leaves with it, and the sticky flags restart for the next
  // pass, whose first sample is written alone and cannot saturate. The last
  // fold's saturation reaches the flags in the cycle of the descriptor, so
  // the descriptor takes that cycle's events as well.
  assign pass_done  = row_describe && desc_info.last_int;
  assign record_pop = pass_done;

  always_comb begin
    pass_record = record_head;
    if (desc_info.aborted) begin
      pass_record.aborted = 1'b1;
    end
  end

  assign desc_next = '{
          rec: pass_done ? pass_record : '0,
          cfg: desc_info.cfg,
          first_int: desc_info.first_int,
          last_int: desc_info.last_int,
          flags: '{
              acc_sat: acc_sat || sat_event,
              dump_clip: dump_clip || clip_event,
              overrun: 1'b0,
              nc_sat: 1'b0
          }
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_sat    <= 1'b0;
      dump_clip  <= 1'b0;
      desc_valid <= 1'b0;
      desc       <= '0;
      job_end    <= 1'b0;
    end else begin
      if (pass_done) begin
        acc_sat   <= 1'b0;
        dump_clip <= 1'b0;
      end else begin
        acc_sat   <= acc_sat || sat_event;
        dump_clip <= dump_clip || clip_event;
      end

      desc_valid <= row_describe;
      if (row_describe) begin
        desc <= desc_next;
      end

      job_end <= sweep_end && (((sweep_kind == SWEEP_SAMPLE) && sweep_entry.last_job) ||
                               (sweep_kind == SWEEP_TOKEN));
    end
  end

  assign dump.row_valid  = row_valid;
  assign dump.row_part   = row_part;
  assign dump.row_fold   = row_fold;
  assign dump.row_data   = row_data;
  assign dump.desc_valid = desc_valid;
  assign dump.desc       = desc;
  assign pass.job_end    = job_end;

endmodule
