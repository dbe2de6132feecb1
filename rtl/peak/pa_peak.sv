// ============================================================================
// pa_peak.sv : peak search, noise sum and result FIFO
// ============================================================================

module pa_peak
  import pa_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          pa_cell_if.peak   cells,
          pa_result_if.peak results
);

  localparam int PTR_W = $clog2(RESULT_DEPTH);
  localparam int ROW_SUM_W = CELL_W + BIN_W;
  localparam int FLUSH_W = 4;
  localparam int FLUSH_LAST = 14;

  // --------------------------------------------------------------------------
  // Descriptors
  // --------------------------------------------------------------------------
  // Every descriptor takes a result entry at once. A pass's scan then fills
  // its entry. An aborted or overrun entry has no rows and is complete.
  logic             scan_start;
  logic [      3:0] excl_q;
  logic [PTR_W-1:0] slot_q;
  logic [PTR_W-1:0] alloc_slot;
  logic             scan_done;
  logic             nc_sat_q;

  logic             unused_interval;

  assign scan_start = cells.desc_valid && !(cells.desc.rec.aborted || cells.desc.flags.overrun);
  assign unused_interval = cells.desc.first_int | cells.desc.last_int;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excl_q <= '0;
      slot_q <= '0;
    end else if (scan_start) begin
      excl_q <= cells.desc.cfg.excl;
      slot_q <= alloc_slot;
    end
  end

  // Saturation in the last interval arrives with the rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nc_sat_q <= 1'b0;
    end else if (scan_start) begin
      nc_sat_q <= 1'b0;
    end else if (cells.row_valid) begin
      nc_sat_q <= nc_sat_q | cells.row_nc_sat;
    end
  end

  // --------------------------------------------------------------------------
  // Row reduction
  // --------------------------------------------------------------------------
  logic                 row_valid;
  logic [    HYP_W-1:0] row_hyp;
  logic [   CELL_W-1:0] row_value;
  logic [    BIN_W-1:0] row_bin;
  logic [ROW_SUM_W-1:0] row_sum;

  pa_peak_row u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cells.row_valid),
      .in_hyp   (cells.row_hyp),
      .in_cells (cells.row_cells),
      .out_valid(row_valid),
      .out_hyp  (row_hyp),
      .out_value(row_value),
      .out_bin  (row_bin),
      .out_sum  (row_sum)
  );

  // --------------------------------------------------------------------------
  // Noise sum
  // --------------------------------------------------------------------------
  logic [NOISE_W-1:0] noise_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise_q <= '0;
    end else if (scan_start) begin
      noise_q <= '0;
    end else if (row_valid) begin
      noise_q <= noise_q + NOISE_W'(row_sum);
    end
  end

  // --------------------------------------------------------------------------
  // Window flush
  // --------------------------------------------------------------------------
  // After the last hypothesis, 15 empty entries shift the window on so that
  // every hypothesis passes the center. The last of them carries the final
  // mark down the window and sort pipeline.
  logic               flushing_q;
  logic [FLUSH_W-1:0] flush_count_q;
  logic               flush_final;
  logic               window_shift;

  assign flush_final  = flushing_q && (flush_count_q == FLUSH_W'(FLUSH_LAST));
  assign window_shift = row_valid || flushing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing_q    <= 1'b0;
      flush_count_q <= '0;
    end else if (row_valid && (row_hyp == HYP_W'(NUM_HYP - 1))) begin
      flushing_q    <= 1'b1;
      flush_count_q <= '0;
    end else if (flush_final) begin
      flushing_q <= 1'b0;
    end else if (flushing_q) begin
      flush_count_q <= flush_count_q + FLUSH_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Local maxima and top four
  // --------------------------------------------------------------------------
  logic                     peak_valid;
  pa_peak_t                 peak;
  logic                     peak_final;
  pa_peak_t [NUM_PEAKS-1:0] top_peaks;
  logic     [          2:0] top_npeaks;
  logic                     sorted_final_q;

  pa_peak_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (scan_start),
      .excl       (excl_q),
      .shift      (window_shift),
      .entry_valid(row_valid),
      .entry_value(row_value),
      .entry_bin  (row_bin),
      .entry_hyp  (row_hyp),
      .entry_final(flush_final),
      .peak_valid (peak_valid),
      .peak       (peak),
      .peak_final (peak_final)
  );

  pa_peak_sort u_sort (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (scan_start),
      .insert   (peak_valid),
      .candidate(peak),
      .peaks    (top_peaks),
      .npeaks   (top_npeaks)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sorted_final_q <= 1'b0;
    end else begin
      sorted_final_q <= peak_final;
    end
  end

  assign scan_done = sorted_final_q;

  // --------------------------------------------------------------------------
  // Result FIFO
  // --------------------------------------------------------------------------
  pa_result_fifo u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (cells.desc_valid),
      .alloc_rec     (cells.desc.rec),
      .alloc_flags   (cells.desc.flags),
      .alloc_complete(cells.desc.rec.aborted || cells.desc.flags.overrun),
      .alloc_slot    (alloc_slot),
      .fill          (scan_done),
      .fill_slot     (slot_q),
      .fill_npeaks   (top_npeaks),
      .fill_peaks    (top_peaks),
      .fill_noise    (noise_q),
      .fill_nc_sat   (nc_sat_q),
      .pop           (results.pop),
      .head_valid    (results.head_valid),
      .head          (results.head),
      .count         (results.count),
      .written       (results.written),
      .written_last  (results.written_last)
  );

endmodule
