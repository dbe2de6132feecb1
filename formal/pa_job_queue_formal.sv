// ============================================================================
// pa_job_queue_formal.sv : order and occupancy proof of the job queue
// ============================================================================

module pa_job_queue_formal
  import pa_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    push,
    input pa_job_t push_job,
    input logic    pop,
    input logic    flush,
    input logic    pick
);

  localparam int DEPTH = JOB_QUEUE_DEPTH;
  localparam int QUEUE_W = $clog2(DEPTH + 1);

  logic    [      QUEUE_W-1:0]                count;
  logic    [      QUEUE_W-1:0]                count_kept;
  pa_job_t                                    head;
  logic    [NUM_CODE_BUFS-1:0]                buffer_named;
  logic    [    NUM_PORTS-1:0][NUM_BANKS-1:0] bank_named;

  pa_job_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_job    (push_job),
      .pop         (pop),
      .flush       (flush),
      .count       (count),
      .count_kept  (count_kept),
      .head        (head),
      .buffer_named(buffer_named),
      .bank_named  (bank_named)
  );

  // ---- Reset in the first cycle ----
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // ---- Reference occupancy ----
  // Within a cycle the queue pops, then flushes, then pushes.
  logic [QUEUE_W-1:0] model_count;
  logic [QUEUE_W-1:0] model_kept;

  assign model_kept = flush ? '0 : model_count - QUEUE_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_kept + QUEUE_W'(push);
    end
  end

  // ---- Register file obligations ----
  always_comb begin
    if (rst_n) begin
      if (pop) assume (model_count != '0);
      if (push) assume (model_kept < QUEUE_W'(DEPTH));
    end
  end

  // ---- Tracked job ----
  // One push, chosen freely, is followed to the head. The jobs ahead of it
  // count down with each pop, so it must leave after exactly those.
  logic                  tracked;
  logic    [QUEUE_W-1:0] ahead;
  pa_job_t               tracked_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      ahead   <= '0;
    end else if (tracked) begin
      if (pop && ahead == '0) begin
        tracked <= 1'b0;
      end else if (flush) begin
        tracked <= 1'b0;
      end else if (pop) begin
        ahead <= ahead - 1'b1;
      end
    end else if (push && pick) begin
      tracked     <= 1'b1;
      ahead       <= model_kept;
      tracked_job <= push_job;
    end
  end

  // ---- Proved properties ----
  always_comb begin
    if (rst_n) begin
      assert (count == model_count);
      assert (count_kept == model_kept);
      assert (count <= QUEUE_W'(DEPTH));
      if (tracked) begin
        assert (ahead < count);
        assert (buffer_named[tracked_job.code_buf]);
        assert (bank_named[tracked_job.port][tracked_job.tap_bank]);
      end
      if (tracked && ahead == '0) assert (head == tracked_job);
    end
  end

  // ---- Induction helper ----
  // The tracked job sits in the entry given by the jobs ahead of it.
  always_comb begin
    if (rst_n && tracked) assert (u_queue.entries_q[ahead] == tracked_job);
  end

endmodule
