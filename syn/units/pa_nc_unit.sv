// ============================================================================
// pa_nc_unit.sv : flat-port wrapper of pa_nc for layout
// ============================================================================
module pa_nc_unit
  import pa_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Spectrum
    input  logic                                   spectrum_desc_valid,
    input  pa_desc_t                               spectrum_desc,
    input  logic                                   spectrum_point_valid,
    input  logic        [   HYP_W-1:0]             spectrum_point_hyp,
    input  logic        [   BIN_W-1:0]             spectrum_point_bin,
    input  logic signed [   FFT_W-1:0]             spectrum_point_re,
    input  logic signed [   FFT_W-1:0]             spectrum_point_im,
    // Cells
    output logic                                   cells_desc_valid,
    output pa_desc_t                               cells_desc,
    output logic                                   cells_row_valid,
    output logic        [   HYP_W-1:0]             cells_row_hyp,
    output logic        [NUM_BINS-1:0][CELL_W-1:0] cells_row_cells,
    output logic                                   cells_row_nc_sat
);
  pa_bin_if spectrum ();
  pa_cell_if cells ();

  assign spectrum.desc_valid  = spectrum_desc_valid;
  assign spectrum.desc        = spectrum_desc;
  assign spectrum.point_valid = spectrum_point_valid;
  assign spectrum.point_hyp   = spectrum_point_hyp;
  assign spectrum.point_bin   = spectrum_point_bin;
  assign spectrum.point_re    = spectrum_point_re;
  assign spectrum.point_im    = spectrum_point_im;

  assign cells_desc_valid     = cells.desc_valid;
  assign cells_desc           = cells.desc;
  assign cells_row_valid      = cells.row_valid;
  assign cells_row_hyp        = cells.row_hyp;
  assign cells_row_cells      = cells.row_cells;
  assign cells_row_nc_sat     = cells.row_nc_sat;

  pa_nc u_nc (
      .clk     (clk),
      .rst_n   (rst_n),
      .spectrum(spectrum.nc),
      .cells   (cells.nc)
  );
endmodule
