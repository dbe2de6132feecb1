// ============================================================================
// pa_seq_sva.sv : schedule, record and reservation checks of pa_seq
// ============================================================================

module pa_seq_sva
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic        [NUM_PORTS-1:0] sel,
    input logic        [NUM_PORTS-1:0] tag_valid_r,
    input pa_tag_t                     tag_r          [NUM_PORTS],
    input logic                        start_go,
    input logic                        preload_request,
    input logic                        preload_done,
    input logic                        preload_swapped,
    input logic                        window_match,
    input logic                        record_valid,
    input pa_passrec_t                 record_out,
    input logic                        job_end,
    input logic                        abort,
    input logic                        abort_allowed,
    input logic                        result_pop,

    // Sequencer state
    input pa_job_t           job_r,
    input logic              busy_r,
    input logic        [3:0] reserved_r,
    input logic              running,
    input logic              swap_pending,
    input logic              job_sel,
    input pa_tag_t           job_tag,
    input logic              record_push,
    input pa_passrec_t       record,
    input logic              port_copy,
    input logic              data_port_copy
);

  // --------------------------------------------------------------------------
  // Reference lengths of the running job
  // --------------------------------------------------------------------------
  int spc;
  int interval_length;

  assign spc             = (job_r.mode == MODE_BOC_DIR) ? 6 : 2;
  assign interval_length = (int'(job_r.periods_m1) + 1) * int'(job_r.code_len) * spc;

  // --------------------------------------------------------------------------
  // Counters of the job's selections
  // --------------------------------------------------------------------------
  int          position;
  int          used_count;
  int          part_count;
  logic        pass_open;
  logic        seen_record;
  pa_passrec_t last_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position    <= 0;
      used_count  <= 0;
      part_count  <= 0;
      pass_open   <= 1'b0;
      seen_record <= 1'b0;
      last_record <= '0;
    end else begin
      if (start_go) begin
        position   <= 0;
        used_count <= 0;
        part_count <= 0;
      end else if (job_sel) begin
        position <= (position + 1 == interval_length) ? 0 : position + 1;
        if (job_tag.use_sample) begin
          used_count <= job_tag.last_int ? 0 : used_count + 1;
          part_count <= job_tag.last_int ? 0 : part_count + int'(job_tag.last_part);
        end
      end

      if (job_sel && job_tag.use_sample && job_tag.first_pass) begin
        pass_open <= 1'b1;
      end else if (record_push) begin
        pass_open <= 1'b0;
      end

      if (record_valid) begin
        seen_record <= 1'b1;
        last_record <= record_out;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Answers
  // --------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_port
    a_answer_after_two :
    assert property (@(posedge clk) disable iff (!rst_n) sel[q] |-> ##2 tag_valid_r[q]);

    a_answer_only_for_sel :
    assert property (@(posedge clk) disable iff (!rst_n) tag_valid_r[q] |-> $past(sel[q], 2));

    a_use_on_job_port :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tag_valid_r[q] && (tag_r[q].use_sample || tag_r[q].end_token) |->
                     (job_r.port == 1'(q)));
  end

  a_use_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && (job_tag.use_sample || job_tag.end_token) |-> running);

  a_token_not_used :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.end_token |-> !job_tag.use_sample);

  // --------------------------------------------------------------------------
  // Result entries
  // --------------------------------------------------------------------------
  a_reserved_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_r <= 4'(RESULT_DEPTH));

  a_pop_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) result_pop |-> reserved_r != '0);

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  a_record_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_push |-> job_sel && (job_tag.last_pass || job_tag.end_token));

  a_record_at_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && (job_tag.last_pass || job_tag.end_token) |-> record_push);

  a_record_once_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_push && !record.aborted |-> pass_open);

  a_pass_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.first_pass |-> !pass_open);

  a_token_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_push && record.aborted |-> record.last_job && job_tag.end_token);

  a_pass_number_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_valid && seen_record && !last_record.last_job |->
                   (record_out.seq == last_record.seq) && (record_out.pass == last_record.pass + 1'b1));

  a_sequence_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_valid && seen_record && last_record.last_job |->
                   (record_out.seq == last_record.seq + 1'b1) && (record_out.pass == '0));

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  a_pass_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.first_pass |-> position == 0);

  a_interval_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.use_sample |->
                   (job_tag.last_int == (used_count + 1 == interval_length)));

  a_partials_per_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.use_sample && job_tag.last_int |->
                   job_tag.last_part && (part_count + 1 == int'(job_r.npart)));

  a_interval_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.use_sample |-> used_count == position);

  a_pass_end_is_interval_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.last_pass |-> job_tag.last_int);

  a_job_end_is_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.last_job |-> job_tag.last_pass);

  // --------------------------------------------------------------------------
  // Job start, windows and abort
  // --------------------------------------------------------------------------
  a_start_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_go |-> !busy_r && !running && preload_done &&
                   (reserved_r < 4'(RESULT_DEPTH)));

  // The start takes the window compare from a register, a cycle late.
  a_start_window :
  assert property (@(posedge clk) disable iff (!rst_n) start_go |-> window_match);

  a_no_request_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n) preload_request |-> !swap_pending);

  a_swap_expected :
  assert property (@(posedge clk) disable iff (!rst_n) preload_swapped |-> swap_pending);

  a_first_pass_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel && job_tag.first_pass |-> preload_done && !swap_pending);

  a_abort_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> abort_allowed && running);

  a_job_end_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> busy_r);

  // The copies of the job's port must hold the port at every selection.
  a_port_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_sel |-> (port_copy == job_r.port) && (data_port_copy == job_r.port));

  a_no_selection_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_go |-> ##1 !job_sel [* 4]);

endmodule

bind pa_seq pa_seq_sva u_pa_seq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .sel            (sel),
    .tag_valid_r    (tag_valid_r),
    .tag_r          (tag_r),
    .start_go       (start_go),
    .preload_request(preload.request),
    .preload_done   (preload.done),
    .preload_swapped(preload.swapped),
    .window_match   (u_preload.head_match),
    .record_valid   (pass.record_valid),
    .record_out     (pass.record),
    .job_end        (pass.job_end),
    .abort          (jobs.abort),
    .abort_allowed  (jobs.abort_allowed),
    .result_pop     (jobs.result_pop),
    .job_r          (job_r),
    .busy_r         (busy_r),
    .reserved_r     (reserved_r),
    .running        (running),
    .swap_pending   (swap_pending),
    .job_sel        (job_sel),
    .job_tag        (job_tag),
    .record_push    (record_push),
    .record         (record),
    .port_copy      (port_r),
    .data_port_copy (data_port_r)
);
