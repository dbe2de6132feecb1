// ============================================================================
// pa_job_queue.sv : four-entry job queue in flops
// ============================================================================

// The head always sits in entry 0, so the sequencer reads it straight from
// flops. Within one cycle the queue pops first, then flushes, then pushes.
module pa_job_queue
  import pa_pkg::*;
#(
    localparam int DEPTH   = JOB_QUEUE_DEPTH,
    localparam int QUEUE_W = $clog2(DEPTH + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       push,
    input  pa_job_t                                    push_job,
    input  logic                                       pop,
    input  logic                                       flush,
    output logic    [      QUEUE_W-1:0]                count,
    output logic    [      QUEUE_W-1:0]                count_kept,
    output pa_job_t                                    head,
    output logic    [NUM_CODE_BUFS-1:0]                buffer_named,
    output logic    [    NUM_PORTS-1:0][NUM_BANKS-1:0] bank_named
);

  pa_job_t               entries_q   [DEPTH];
  logic    [QUEUE_W-1:0] count_q;
  logic    [QUEUE_W-1:0] kept_popped;
  logic    [QUEUE_W-1:0] kept_held;
  logic    [  DEPTH-1:0] valid;

  // ---- Occupancy ----
  // Every choice is made for both values of pop, which comes late from the
  // start decision and only picks between them at the last mux.
  assign kept_popped = flush ? '0 : count_q - 1'b1;
  assign kept_held   = flush ? '0 : count_q;
  assign count_kept  = pop ? kept_popped : kept_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_kept + QUEUE_W'(push);
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i] = count_q > QUEUE_W'(i);
    end
  end

  // ---- Entries ----
  // Job payload is not reset: an entry is read only while it is valid.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic load_popped;
    logic load_held;

    assign load_popped = push && (kept_popped == QUEUE_W'(i));
    assign load_held   = push && (kept_held == QUEUE_W'(i));

    always_ff @(posedge clk) begin
      if (pop) begin
        if (load_popped) begin
          entries_q[i] <= push_job;
        end else if (i < DEPTH - 1) begin
          entries_q[i] <= entries_q[(i+1)%DEPTH];
        end
      end else if (load_held) begin
        entries_q[i] <= push_job;
      end
    end
  end

  assign count = count_q;
  assign head  = entries_q[0];

  // ---- Resources named by queued jobs ----
  always_comb begin
    buffer_named = '0;
    bank_named   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i]) begin
        buffer_named[entries_q[i].code_buf] = 1'b1;
        bank_named[entries_q[i].port][entries_q[i].tap_bank] = 1'b1;
      end
    end
  end

endmodule
