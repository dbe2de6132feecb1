// ============================================================================
// pa_peak_unit.sv : flat-port wrapper of pa_peak for layout
// ============================================================================
module pa_peak_unit
  import pa_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Cells
    input  logic                                  cells_desc_valid,
    input  pa_desc_t                              cells_desc,
    input  logic                                  cells_row_valid,
    input  logic       [   HYP_W-1:0]             cells_row_hyp,
    input  logic       [NUM_BINS-1:0][CELL_W-1:0] cells_row_cells,
    input  logic                                  cells_row_nc_sat,
    // Results
    output logic                                  results_head_valid,
    output pa_report_t                            results_head,
    output logic       [         3:0]             results_count,
    input  logic                                  results_pop,
    output logic                                  results_written,
    output logic                                  results_written_last
);
  pa_cell_if cells ();
  pa_result_if results ();

  assign cells.desc_valid     = cells_desc_valid;
  assign cells.desc           = cells_desc;
  assign cells.row_valid      = cells_row_valid;
  assign cells.row_hyp        = cells_row_hyp;
  assign cells.row_cells      = cells_row_cells;
  assign cells.row_nc_sat     = cells_row_nc_sat;

  assign results_head_valid   = results.head_valid;
  assign results_head         = results.head;
  assign results_count        = results.count;
  assign results.pop          = results_pop;
  assign results_written      = results.written;
  assign results_written_last = results.written_last;

  pa_peak u_peak (
      .clk    (clk),
      .rst_n  (rst_n),
      .cells  (cells.peak),
      .results(results.peak)
  );
endmodule
