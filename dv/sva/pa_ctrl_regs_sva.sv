// ============================================================================
// pa_ctrl_regs_sva.sv : bus, queue and resource checks of the register file
// ============================================================================

module pa_ctrl_regs_sva
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,

    // Queue
    input logic    [2:0] queue_count,
    input logic          queue_push,
    input logic          queue_flush,
    input pa_job_t       staged_job,
    input logic          stage_write,
    input logic          head_valid,
    input pa_job_t       head,
    input logic          start,

    // Resources
    input logic [NUM_CODE_BUFS-1:0]                           buffer_named,
    input logic [    NUM_PORTS-1:0][NUM_BANKS-1:0]            bank_named,
    input logic                                               busy,
    input logic                                               busy_code_buf,
    input logic                                               busy_port,
    input logic                                               busy_tap_bank,
    input logic                                               code_write,
    input logic                                               code_buffer,
    input logic [    NUM_BANKS-1:0][ MAX_TAPS-1:0][TAP_W-1:0] taps0,
    input logic [    NUM_BANKS-1:0][ MAX_TAPS-1:0][TAP_W-1:0] taps1,

    // Results and interrupt
    input logic       result_pop,
    input logic       result_head_valid,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,
    input logic       irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // APB4 completer
  // --------------------------------------------------------------------------
  logic setup_phase;

  assign setup_phase = psel && !penable;

  a_ready_in_access :
  assert property (pready |-> psel && penable);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready && !pslverr);
  a_write_no_wait :
  assert property (setup_phase && pwrite |=> pready);
  a_read_one_wait :
  assert property (setup_phase && !pwrite |=> !pready ##1 pready);

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------
  logic [2:0] count_kept;

  assign count_kept = queue_flush ? 3'd0 : queue_count - 3'(start);

  a_count_bound :
  assert property (queue_count <= 3'(JOB_QUEUE_DEPTH));
  a_no_overflow :
  assert property (queue_push |-> count_kept < 3'(JOB_QUEUE_DEPTH));
  a_no_underflow :
  assert property (start |-> queue_count != '0);
  a_start_offered :
  assert property (start |-> head_valid);
  a_count_step :
  assert property (1'b1 |=> queue_count == $past(count_kept) + 3'($past(queue_push)));
  a_head_empty :
  assert property (queue_count == '0 |-> !head_valid);

  // The head is offered whenever the queue holds a job, except in the cycle
  // after a flush
  a_head_offered :
  assert property (queue_count != '0 && !$past(queue_flush) |-> head_valid);

  // The validation flags are registered from the staging words
  a_submit_settled :
  assert property (queue_push |-> !$past(stage_write));

  // Jobs leave in submit order: a model queue of the pushed jobs
  pa_job_t model_q     [$];
  pa_job_t model_head;
  logic    model_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (start && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (queue_flush) begin
        model_q.delete();
      end
      if (queue_push) begin
        model_q.push_back(staged_job);
      end
    end
  end

  always_comb begin
    model_valid = model_q.size() != 0;
    model_head  = model_valid ? model_q[0] : '0;
  end

  a_model_count :
  assert property (int'(queue_count) == model_q.size());
  a_submit_order :
  assert property (start |-> model_valid && head == model_head);

  // --------------------------------------------------------------------------
  // Resources
  // --------------------------------------------------------------------------
  // A code write never meets a queued job or the busy job on its buffer
  a_code_free :
  assert property (
      code_write |-> !buffer_named[code_buffer] && !(busy && busy_code_buf == code_buffer));

  // The front end reads the taps of a bank for as long as a queued job or
  // the busy job names it. The named banks come from the model queue.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                     bank_in_use;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][MAX_TAPS*TAP_W-1:0] bank_taps;

  always_comb begin
    bank_in_use = '0;
    foreach (model_q[i]) begin
      bank_in_use[model_q[i].port][model_q[i].tap_bank] = 1'b1;
    end
    if (busy) begin
      bank_in_use[busy_port][busy_tap_bank] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_taps[0][b] = taps0[b];
      bank_taps[1][b] = taps1[b];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      a_taps_held :
      assert property (bank_in_use[p][b] |=> $stable(bank_taps[p][b]));
      a_taps_settled :
      assert property (bank_in_use[p][b] |-> $stable(bank_taps[p][b]));
    end
  end

  a_start_named :
  assert property (start |-> bank_named[head.port][head.tap_bank] && buffer_named[head.code_buf]);

  // The sequencer holds the started job's resources from the next cycle
  a_start_busy :
  assert property (start |=> busy && busy_code_buf == $past(
      head.code_buf
  ) && busy_port == $past(
      head.port
  ) && busy_tap_bank == $past(
      head.tap_bank
  ));

  // --------------------------------------------------------------------------
  // Results and interrupt
  // --------------------------------------------------------------------------
  a_pop_nonempty :
  assert property (result_pop |-> result_head_valid);
  a_irq :
  assert property (irq == |(irq_status & irq_enable));
  a_irq_result :
  assert property (irq_status[IRQ_RESULT] == result_head_valid);

endmodule

bind pa_ctrl_regs pa_ctrl_regs_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (apb.psel),
    .penable          (apb.penable),
    .pwrite           (apb.pwrite),
    .pready           (apb.pready),
    .pslverr          (apb.pslverr),
    .queue_count      (queue_count),
    .queue_push       (queue_push),
    .queue_flush      (queue_flush),
    .staged_job       (staged_job),
    .stage_write      (stage_write),
    .head_valid       (jobs.head_valid),
    .head             (jobs.head),
    .start            (jobs.start),
    .buffer_named     (buffer_named),
    .bank_named       (bank_named),
    .busy             (jobs.busy),
    .busy_code_buf    (jobs.busy_code_buf),
    .busy_port        (jobs.busy_port),
    .busy_tap_bank    (jobs.busy_tap_bank),
    .code_write       (codewr.write),
    .code_buffer      (codewr.buffer),
    .taps0            (fecfg0.taps),
    .taps1            (fecfg1.taps),
    .result_pop       (results.pop),
    .result_head_valid(results.head_valid),
    .irq_status       (irq_status),
    .irq_enable       (irq_enable_q),
    .irq              (irq)
);
