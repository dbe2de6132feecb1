// ============================================================================
// pa_mf_sva.sv : checker of the folded matched filter
// ============================================================================

module pa_mf_sva
  import pa_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    // Sample ports and FIFO
    input logic                                      sample0_valid,
    input logic                                      sample1_valid,
    input logic                                      fifo_push,
    input logic                                      fifo_push_used,
    input logic                                      fifo_pop,
    input logic     [           31:0]                fifo_push_data,
    input logic     [           31:0]                fifo_head_data,
    input logic                                      head_first_pass,
    input logic                                      head_last_part,
    // Pass records
    input logic                                      record_push,
    input logic                                      record_pop,
    // Sweeps
    input logic                                      sweep_busy,
    input logic     [     FOLD_W-1:0]                sweep_fold,
    input logic                                      sweep_sample,
    input logic                                      sweep_token,
    input logic                                      sweep_first,
    input logic                                      sweep_last_part,
    input logic                                      sweep_last_int,
    input logic                                      start_sample,
    input logic                                      start_abort,
    // Replica window
    input logic                                      window_read,
    input logic     [FOLD_COPIES-1:0][NUM_FOLDS-1:0] window_fold_select,
    input logic                                      window_advance,
    input logic                                      window_swap,
    // Accumulator RAM
    input logic                                      ram_read,
    input logic     [       FOLD_W:0]                ram_read_addr,
    input logic                                      ram_write,
    input logic     [       FOLD_W:0]                ram_write_addr,
    // Dump interface and job end
    input logic                                      row_valid,
    input logic     [     PART_W-1:0]                row_part,
    input logic     [     FOLD_W-1:0]                row_fold,
    input logic                                      desc_valid,
    input pa_desc_t                                  desc,
    input logic                                      job_end
);

  localparam int ROWS = 2 * NUM_FOLDS;
  localparam logic [FOLD_W-1:0] LAST_FOLD = FOLD_W'(NUM_FOLDS - 1);
  // Cycles from a fold's issue to its row, and from its issue to its write
  localparam int ROW_DELAY = 4;
  localparam int WRITE_DELAY = 3;

  logic       checking;
  logic       was_out_of_reset;
  logic [2:0] cycles_out;
  logic       settled;
  logic       sweep_start;
  logic       sweep_end;
  logic       sweep_dumps;
  logic       sweep_describes;

  // Checks start one cycle after reset, so that a property that samples the
  // edge on which reset ends does not see the design still in reset. The
  // flop itself may start at any value, so reset is also in the condition.
  always_ff @(posedge clk) begin
    was_out_of_reset <= rst_n;
  end

  assign checking = rst_n && was_out_of_reset;

  // Properties that look back along the fold pipeline wait until it holds
  // only sweeps started after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_out <= '0;
    end else if (cycles_out != '1) begin
      cycles_out <= cycles_out + 1'b1;
    end
  end

  assign settled         = checking && (cycles_out >= 3'(ROW_DELAY));

  assign sweep_start     = start_sample || start_abort;
  assign sweep_end       = sweep_busy && (sweep_fold == LAST_FOLD);
  assign sweep_dumps     = sweep_busy && sweep_sample && sweep_last_part;
  assign sweep_describes = (sweep_dumps && sweep_last_int) || sweep_token;

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  int unsigned                fifo_count;
  int unsigned                record_count;
  longint unsigned            used_in;
  longint unsigned            used_swept;
  int unsigned                rows_in_dump;
  int unsigned                dumps_in_interval;
  logic            [ROWS-1:0] row_fresh;
  logic                       partial_open;
  logic                       expect_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count        <= 0;
      record_count      <= 0;
      used_in           <= 0;
      used_swept        <= 0;
      rows_in_dump      <= 0;
      dumps_in_interval <= 0;
      row_fresh         <= '0;
      partial_open      <= 1'b0;
      expect_first      <= 1'b0;
    end else begin
      fifo_count   <= fifo_count + 32'(fifo_push) - 32'(fifo_pop);
      record_count <= record_count + 32'(record_push) - 32'(record_pop);
      used_in      <= used_in + 64'(fifo_push_used);
      used_swept   <= used_swept + 64'(window_advance);

      if (row_valid) begin
        rows_in_dump <= (rows_in_dump == NUM_FOLDS - 1) ? 0 : rows_in_dump + 1;
        if (row_fold == LAST_FOLD) begin
          dumps_in_interval <= dumps_in_interval + 1;
        end
      end
      if (desc_valid) begin
        dumps_in_interval <= 0;
      end

      // A read takes the word from before a write in the same cycle.
      if (ram_read) begin
        row_fresh[ram_read_addr] <= 1'b0;
      end
      if (ram_write) begin
        row_fresh[ram_write_addr] <= 1'b1;
      end

      // A partial is open from its first sample to its last. Reset and an
      // end token close it, so that the next sample starts from zero.
      if (start_sample) begin
        partial_open <= !head_last_part;
        expect_first <= !partial_open;
      end else if (start_abort) begin
        partial_open <= 1'b0;
        expect_first <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sample ports and FIFOs
  // --------------------------------------------------------------------------
  ports_exclusive :
  assert property (@(posedge clk) disable iff (!checking) !(sample0_valid && sample1_valid));

  sample_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      fifo_push && !fifo_pop |-> fifo_count < MF_FIFO_DEPTH);

  sample_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) fifo_pop |-> fifo_count > 0);

  // Entries leave in the order they entered, each exactly once
  localparam int SHADOW_DEPTH = 8;

  logic [31:0] fifo_shadow  [SHADOW_DEPTH];
  logic [ 2:0] shadow_write;
  logic [ 2:0] shadow_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_write <= '0;
      shadow_read  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_shadow[shadow_write] <= fifo_push_data;
        shadow_write              <= shadow_write + 1'b1;
      end
      if (fifo_pop) begin
        shadow_read <= shadow_read + 1'b1;
      end
    end
  end

  sample_fifo_order :
  assert property (@(posedge clk) disable iff (!checking)
      fifo_pop |-> shadow_read != shadow_write && fifo_head_data == fifo_shadow[shadow_read])
  else $error("sample FIFO head %h, expected %h", fifo_head_data, fifo_shadow[shadow_read]);

  sample_fifo_level :
  assert property (@(posedge clk) disable iff (!checking)
      32'(3'(shadow_write - shadow_read)) == fifo_count);

  record_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      record_push && !record_pop |-> record_count < 2);

  record_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) record_pop |-> record_count > 0);

  // --------------------------------------------------------------------------
  // Sweeps
  // --------------------------------------------------------------------------
  // Work is never left waiting while the sequencer is free. The only gap is
  // the cycle after a sweep that ends with a descriptor.
  sweep_back_to_back :
  assert property (@(posedge clk) disable iff (!checking)
      (!sweep_busy || (sweep_end && !sweep_describes)) && fifo_count > 0 |-> sweep_start);

  sweep_gap_after_descriptor :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_end && sweep_describes |-> !sweep_start);

  sweep_starts_only_when_free :
  assert property (@(posedge clk) disable iff (!checking) sweep_start |-> !sweep_busy || sweep_end);

  sweep_one_kind :
  assert property (@(posedge clk) disable iff (!checking) !(start_sample && start_abort));

  sweep_first_fold :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_start |=> sweep_busy && sweep_fold == '0);

  sweep_fold_steps :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_busy && !sweep_end |=> sweep_busy && sweep_fold == $past(
      sweep_fold
  ) + 1'b1);

  sweep_kind_known :
  assert property (@(posedge clk) disable iff (!checking) sweep_busy |-> $onehot(
      {sweep_sample, sweep_token}
  ));

  // A sample sweep starts a partial exactly when no partial is open.
  sweep_first_when_closed :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_busy && sweep_sample |-> sweep_first == expect_first);

  // The sweep of a partial's last sample dumps it, one row a fold, and no
  // other sweep gives a row.
  rows_from_last_sample :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_dumps |-> ##ROW_DELAY row_valid && row_fold == $past(
      sweep_fold, ROW_DELAY
  ));

  rows_only_from_last_sample :
  assert property (@(posedge clk) disable iff (!settled) row_valid |-> $past(
      sweep_dumps, ROW_DELAY
  ));

  // Every used sample that enters is swept once, and each sweep advances
  // the window once.
  samples_swept_once :
  assert property (@(posedge clk) disable iff (!checking) used_swept <= used_in);

  samples_all_swept :
  assert property (@(posedge clk) disable iff (!checking)
      !sweep_busy && fifo_count == 0 |-> used_swept == used_in);

  // --------------------------------------------------------------------------
  // Replica window
  // --------------------------------------------------------------------------
  window_swap_expected :
  assert property (@(posedge clk) disable iff (!checking)
      window_swap |-> start_sample && head_first_pass);

  window_swap_taken :
  assert property (@(posedge clk) disable iff (!checking)
      start_sample && head_first_pass |-> window_swap);

  window_swap_alone :
  assert property (@(posedge clk) disable iff (!checking) !(window_swap && window_advance));

  window_advance_last_fold :
  assert property (@(posedge clk) disable iff (!checking)
      window_advance |-> sweep_end && sweep_sample);

  window_read_in_sample :
  assert property (@(posedge clk) disable iff (!checking)
      window_read |-> sweep_busy && sweep_sample);

  // The window outputs are flops set a cycle ahead, so each must match the
  // sweep state of its own cycle.
  window_read_each_fold :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_busy && sweep_sample |-> window_read);

  window_advance_taken :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_end && sweep_sample |-> window_advance);

  window_fold_selected :
  assert property (@(posedge clk) disable iff (!checking)
      window_fold_select == {FOLD_COPIES{NUM_FOLDS'(1'b1) << sweep_fold}});

  // --------------------------------------------------------------------------
  // Accumulator RAM
  // --------------------------------------------------------------------------
  ram_read_written :
  assert property (@(posedge clk) disable iff (!checking) ram_read |-> row_fresh[ram_read_addr]);

  // Each sample that continues a partial reads every fold. A partial's first
  // sample and an end token read nothing.
  ram_read_continues_partial :
  assert property (@(posedge clk) disable iff (!checking)
      ram_read == (sweep_busy && sweep_sample && !sweep_first));

  ram_write_from_sample :
  assert property (@(posedge clk) disable iff (!settled) ram_write == $past(
      sweep_busy && sweep_sample, WRITE_DELAY
  ));

  ram_no_same_row :
  assert property (@(posedge clk) disable iff (!checking)
      ram_read && ram_write |-> ram_read_addr != ram_write_addr);

  ram_halves_apart :
  assert property (@(posedge clk) disable iff (!checking)
      ram_read && ram_write |-> ram_read_addr[FOLD_W] != ram_write_addr[FOLD_W] ||
                                ram_read_addr[FOLD_W-1:0] < ram_write_addr[FOLD_W-1:0]);

  // --------------------------------------------------------------------------
  // Dump rows and descriptors
  // --------------------------------------------------------------------------
  rows_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      row_valid && row_fold != LAST_FOLD |=>
      row_valid && row_fold == $past(
      row_fold
  ) + 1'b1 && row_part == $past(
      row_part
  ));

  rows_start_at_fold_zero :
  assert property (@(posedge clk) disable iff (!checking)
      row_valid && rows_in_dump == 0 |-> row_fold == '0);

  rows_part_index :
  assert property (@(posedge clk) disable iff (!checking)
      row_valid |-> row_part == PART_W'(dumps_in_interval));

  rows_within_partials :
  assert property (@(posedge clk) disable iff (!checking)
      row_valid |-> dumps_in_interval < MAX_PARTIALS);

  desc_alone :
  assert property (@(posedge clk) disable iff (!checking) !(desc_valid && row_valid));

  desc_after_last_row :
  assert property (@(posedge clk) disable iff (!checking) desc_valid && !desc.rec.aborted |-> $past(
      row_valid
  ) && $past(
      row_fold
  ) == LAST_FOLD);

  desc_counts_partials :
  assert property (@(posedge clk) disable iff (!checking)
      desc_valid && !desc.rec.aborted |-> dumps_in_interval == int'(desc.cfg.npart));

  desc_aborted_is_last :
  assert property (@(posedge clk) disable iff (!checking)
      desc_valid && desc.rec.aborted |-> desc.last_int);

  desc_known :
  assert property (@(posedge clk) disable iff (!checking) desc_valid |-> !$isunknown(desc));

  rows_known :
  assert property (@(posedge clk) disable iff (!checking) row_valid |-> !$isunknown(
      {row_part, row_fold}
  ));

  job_end_pulse :
  assert property (@(posedge clk) disable iff (!checking) job_end |=> !job_end);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // The pass record FIFO holds two records only when the filter lags a whole
  // pass behind the schedule, which a filter that keeps up within one sample
  // never does, so its full state has no cover point.
  cover_fifo_full :
  cover property (@(posedge clk) disable iff (!checking) fifo_count == MF_FIFO_DEPTH);

  cover_sample_after_dump :
  cover property (@(posedge clk) disable iff (!checking)
      sweep_end && sweep_dumps && !sweep_describes && start_sample);

  cover_abort_after_dump :
  cover property (@(posedge clk) disable iff (!checking)
      sweep_end && sweep_dumps && !sweep_describes && start_abort);

  cover_dumps_back_to_back :
  cover property (@(posedge clk) disable iff (!checking)
      row_valid && row_fold == LAST_FOLD ##1 row_valid);

  cover_sample_after_gap :
  cover property (@(posedge clk) disable iff (!checking)
      sweep_end && sweep_describes ##1 start_sample);

  cover_saturation :
  cover property (@(posedge clk) disable iff (!checking) desc_valid && desc.flags.acc_sat);

  cover_clipping :
  cover property (@(posedge clk) disable iff (!checking) desc_valid && desc.flags.dump_clip);

endmodule

bind pa_mf pa_mf_sva u_pa_mf_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .sample0_valid     (samples0.valid),
    .sample1_valid     (samples1.valid),
    .fifo_push         (fifo_push),
    .fifo_push_used    (fifo_push && !in_sample.tag.end_token),
    .fifo_pop          (fifo_pop),
    .fifo_push_data    (32'(in_entry)),
    .fifo_head_data    (32'(fifo_head_bits)),
    .head_first_pass   (fifo_head.first_pass),
    .head_last_part    (fifo_head.last_part),
    .record_push       (pass.record_valid),
    .record_pop        (record_pop),
    .sweep_busy        (sweep_busy),
    .sweep_fold        (sweep_fold),
    .sweep_sample      (sweep_kind == SWEEP_SAMPLE),
    .sweep_token       (sweep_kind == SWEEP_TOKEN),
    .sweep_first       (sweep_first),
    .sweep_last_part   (sweep_entry.last_part),
    .sweep_last_int    (sweep_entry.last_int),
    .start_sample      (start_sample),
    .start_abort       (start_abort),
    .window_read       (window.read),
    .window_fold_select(window.fold_select),
    .window_advance    (window.advance),
    .window_swap       (window.swap),
    .ram_read          (u_datapath.read),
    .ram_read_addr     (u_datapath.read_addr),
    .ram_write         (u_datapath.write),
    .ram_write_addr    (u_datapath.write_addr),
    .row_valid         (dump.row_valid),
    .row_part          (dump.row_part),
    .row_fold          (dump.row_fold),
    .desc_valid        (dump.desc_valid),
    .desc              (dump.desc),
    .job_end           (pass.job_end)
);
