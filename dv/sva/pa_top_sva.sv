// ============================================================================
// pa_top_sva.sv : sample accounting between the schedule and the filter
// ============================================================================

module pa_top_sva
  import pa_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    tag_valid0,
    input pa_tag_t tag0,
    input logic    tag_valid1,
    input pa_tag_t tag1,
    input logic    sample_valid0,
    input pa_tag_t sample_tag0,
    input logic    sample_valid1,
    input pa_tag_t sample_tag1,
    input logic    job_end
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  // Every selection that the schedule marks used must reach the filter once,
  // and every end token likewise. The counts meet whenever the filter reports
  // the end of a job, because nothing of a later job is scheduled before then.
  localparam int COUNT_BITS = 40;

  logic [COUNT_BITS-1:0] scheduled_q;
  logic [COUNT_BITS-1:0] delivered_q;
  logic [COUNT_BITS-1:0] scheduled_next;
  logic [COUNT_BITS-1:0] delivered_next;
  logic [1:0]            scheduled_now;
  logic [1:0]            delivered_now;

  assign scheduled_now = 2'(tag_valid0 && (tag0.use_sample || tag0.end_token)) +
                         2'(tag_valid1 && (tag1.use_sample || tag1.end_token));
  assign delivered_now = 2'(sample_valid0 && (sample_tag0.use_sample || sample_tag0.end_token)) +
                         2'(sample_valid1 && (sample_tag1.use_sample || sample_tag1.end_token));
  assign scheduled_next = scheduled_q + COUNT_BITS'(scheduled_now);
  assign delivered_next = delivered_q + COUNT_BITS'(delivered_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scheduled_q <= '0;
      delivered_q <= '0;
    end else begin
      scheduled_q <= scheduled_next;
      delivered_q <= delivered_next;
    end
  end

  // --------------------------------------------------------------------------
  // Nothing lost or used twice
  // --------------------------------------------------------------------------
  a_never_ahead :
  assert property (delivered_q <= scheduled_q)
  else $error("the filter received a sample that was never scheduled");

  a_all_delivered_at_job_end :
  assert property (job_end |-> delivered_q == scheduled_q)
  else $error("a scheduled sample of the job did not reach the filter once");

  c_job_end :
  cover property (job_end);

endmodule

bind pa_top pa_top_sva u_top_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .tag_valid0   (sched0.tag_valid),
    .tag0         (sched0.tag),
    .tag_valid1   (sched1.tag_valid),
    .tag1         (sched1.tag),
    .sample_valid0(samples0.valid),
    .sample_tag0  (samples0.sample.tag),
    .sample_valid1(samples1.valid),
    .sample_tag1  (samples1.sample.tag),
    .job_end      (pass.job_end)
);
