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
  // its 1,024 rows come in hypothesis order. An aborted or overrun
  // descriptor has no rows and no scan.
  logic           scanning_q;
  logic [HYP_W:0] next_hyp_q;
  logic           unread;

  assign unread = desc.rec.aborted || desc.flags.overrun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning_q <= 1'b0;
      next_hyp_q <= '0;
    end else begin
      if (desc_valid && !unread) begin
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
  assert property (desc_valid && !unread |-> !scanning_q)
  else $error("pass descriptor while a scan is still running");

  a_rows_in_scan :
  assert property (row_valid |-> scanning_q && (next_hyp_q < (HYP_W + 1)'(NUM_HYP)))
  else $error("row outside a scan or beyond the last hypothesis");

  a_row_order :
  assert property (row_valid |-> row_hyp == next_hyp_q[HYP_W-1:0])
  else $error("row out of hypothesis order");

  a_no_row_with_desc :
  assert property (row_valid |-> !(desc_valid && !unread))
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
  // Result FIFO contents
  // --------------------------------------------------------------------------
  // A shadow of the entries in descriptor order. An unread entry is complete
  // at its descriptor, a scanned one when its scan is done. An entry is
  // written exactly when it and all before it are complete, and leaves with
  // its own record and flags. An unread report has no peaks and no noise.
  localparam int SHADOW_DEPTH = 16;

  pa_passrec_t       shadow_rec     [SHADOW_DEPTH];
  pa_flags_t         shadow_flags   [SHADOW_DEPTH];
  logic              shadow_unread  [SHADOW_DEPTH];
  logic              shadow_complete[SHADOW_DEPTH];
  logic        [3:0] shadow_alloc;
  logic        [3:0] shadow_commit;
  logic        [3:0] shadow_read;
  logic        [3:0] shadow_scan;
  logic              shadow_ready;

  assign shadow_ready = (shadow_commit != shadow_alloc) && shadow_complete[shadow_commit];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_alloc  <= '0;
      shadow_commit <= '0;
      shadow_read   <= '0;
      shadow_scan   <= '0;
    end else begin
      if (desc_valid) begin
        shadow_rec[shadow_alloc]      <= desc.rec;
        shadow_flags[shadow_alloc]    <= desc.flags;
        shadow_unread[shadow_alloc]   <= unread;
        shadow_complete[shadow_alloc] <= unread;
        shadow_alloc                  <= shadow_alloc + 1'b1;
        if (!unread) shadow_scan <= shadow_alloc;
      end
      if (scan_done) begin
        shadow_complete[shadow_scan] <= 1'b1;
      end
      if (commit) begin
        shadow_commit <= shadow_commit + 1'b1;
      end
      if (pop) begin
        shadow_read <= shadow_read + 1'b1;
      end
    end
  end

  a_commit_when_complete :
  assert property (commit == shadow_ready)
  else
    $error(
        "report written %0s its entry and those before it are complete", commit ? "before" : "after"
    );

  a_commit_record :
  assert property (commit |-> commit_rec == shadow_rec[shadow_commit])
  else $error("written report carries the wrong record");

  a_visible_written :
  assert property (count == 4'(shadow_commit - shadow_read))
  else $error("report visible before it is written");

  a_head_record :
  assert property (head_valid |-> head.rec == shadow_rec[shadow_read]
                                  && (head.flags & shadow_flags[shadow_read]) == shadow_flags[shadow_read]
                                  && head.flags.overrun == shadow_flags[shadow_read].overrun)
  else $error("head report does not match its descriptor");

  a_unread_report :
  assert property (head_valid && shadow_unread[shadow_read] |->
      head.flags == shadow_flags[shadow_read] && head.npeaks == '0 && head.peaks == '0
      && head.noise == '0)
  else $error("aborted or overrun report with peaks, noise or extra flags");

  a_scan_after_alloc :
  assert property (scan_done |-> !shadow_complete[shadow_scan] && shadow_scan != shadow_alloc)
  else $error("scan filled no waiting entry");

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
