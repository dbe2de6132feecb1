// ============================================================================
// pa_peak_sva.sv : peak scan stream and result FIFO checks
// ============================================================================

module pa_peak_sva
  import pa_pkg::*;
#(
    parameter int SCAN_LATENCY = 100
) (
    input logic clk,
    input logic rst_n,

    // Cells from the accumulator
    input logic                 desc_valid,
    input pa_desc_t             desc,
    input logic                 row_valid,
    input logic     [HYP_W-1:0] row_hyp,

    // Result FIFO
    input logic              head_valid,
    input pa_report_t        head,
    input logic        [3:0] count,
    input logic              pop,
    input logic              written,
    input logic              written_last,
    input logic        [3:0] allocated,
    input logic              commit,
    input pa_passrec_t       commit_rec,
    input logic              scan_done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Row stream
  // --------------------------------------------------------------------------
  // A pass's scan runs from its descriptor to the filling of its entry, and
  // its 1,024 rows come in hypothesis order.
  logic           scanning_q;
  logic [HYP_W:0] next_hyp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning_q <= 1'b0;
      next_hyp_q <= '0;
    end else begin
      if (desc_valid && !desc.rec.aborted) begin
        scanning_q <= 1'b1;
        next_hyp_q <= '0;
      end else if (scan_done) begin
        scanning_q <= 1'b0;
      end
      if (row_valid) begin
        next_hyp_q <= next_hyp_q + 1'b1;
      end
    end
  end

  a_scan_alone :
  assert property (desc_valid && !desc.rec.aborted |-> !scanning_q)
  else $error("pass descriptor while a scan is still running");

  a_rows_in_scan :
  assert property (row_valid |-> scanning_q && (next_hyp_q < (HYP_W + 1)'(NUM_HYP)))
  else $error("row outside a scan or beyond the last hypothesis");

  a_row_order :
  assert property (row_valid |-> row_hyp == next_hyp_q[HYP_W-1:0])
  else $error("row out of hypothesis order");

  a_no_row_with_desc :
  assert property (row_valid |-> !(desc_valid && !desc.rec.aborted))
  else $error("row in the cycle of a pass descriptor");

  a_scan_latency :
  assert property (row_valid && (row_hyp == HYP_W'(NUM_HYP - 1)) |-> ##[1:SCAN_LATENCY] scan_done)
  else $error("report not filled within %0d cycles of the last row", SCAN_LATENCY);

  // --------------------------------------------------------------------------
  // Result FIFO
  // --------------------------------------------------------------------------
  // An entry popped in the cycle of an allocation is already free.
  a_no_overflow :
  assert property (desc_valid |-> (allocated < 4'(RESULT_DEPTH)) || pop)
  else $error("result FIFO overflow");

  a_no_pop_empty :
  assert property (pop |-> head_valid)
  else $error("result FIFO popped while empty");

  a_count_range :
  assert property (count <= 4'(RESULT_DEPTH) && count <= allocated)
  else $error("result count out of range");

  a_head_valid :
  assert property (head_valid == (count != '0))
  else $error("head valid disagrees with the count");

  a_written_last :
  assert property (written_last |-> written)
  else $error("written_last without written");

  // --------------------------------------------------------------------------
  // Job order
  // --------------------------------------------------------------------------
  // The sequence number steps by one from job to job and the pass number by
  // one within a job, both where reports are written and where they leave.
  // The first report after reset may carry any value.
  logic        have_popped_q;
  pa_passrec_t popped_q;
  logic        have_written_q;
  pa_passrec_t written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_popped_q  <= 1'b0;
      have_written_q <= 1'b0;
    end else begin
      if (pop) begin
        have_popped_q <= 1'b1;
        popped_q      <= head.rec;
      end
      if (commit) begin
        have_written_q <= 1'b1;
        written_q      <= commit_rec;
      end
    end
  end

  a_pop_next_job :
  assert property (pop && have_popped_q && popped_q.last_job |->
      head.rec.seq == popped_q.seq + 1'b1)
  else $error("popped report skips a job");

  a_pop_next_pass :
  assert property (pop && have_popped_q && !popped_q.last_job |->
      (head.rec.seq == popped_q.seq) && (head.rec.pass == popped_q.pass + 1'b1))
  else $error("popped report out of pass order");

  a_write_next_job :
  assert property (commit && have_written_q && written_q.last_job |->
      commit_rec.seq == written_q.seq + 1'b1)
  else $error("written report skips a job");

  a_write_next_pass :
  assert property (commit && have_written_q && !written_q.last_job |->
      (commit_rec.seq == written_q.seq) && (commit_rec.pass == written_q.pass + 1'b1))
  else $error("written report out of pass order");

endmodule

bind pa_peak pa_peak_sva u_peak_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .desc_valid  (cells.desc_valid),
    .desc        (cells.desc),
    .row_valid   (cells.row_valid),
    .row_hyp     (cells.row_hyp),
    .head_valid  (results.head_valid),
    .head        (results.head),
    .count       (results.count),
    .pop         (results.pop),
    .written     (results.written),
    .written_last(results.written_last),
    .allocated   (4'(u_fifo.alloc_ptr_q - u_fifo.read_ptr_q)),
    .commit      (u_fifo.commit),
    .commit_rec  (u_fifo.entry_q[u_fifo.commit_slot].rec),
    .scan_done   (scan_done)
);
