// ============================================================================
// pa_fft_unit.sv : flat-port wrapper of pa_fft for layout
// ============================================================================
module pa_fft_unit
  import pa_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Dump
    input  logic                         dump_row_valid,
    input  logic        [    PART_W-1:0] dump_row_part,
    input  logic        [    FOLD_W-1:0] dump_row_fold,
    input  logic        [DUMP_ROW_W-1:0] dump_row_data,
    input  logic                         dump_desc_valid,
    input  pa_desc_t                     dump_desc,
    // Spectrum
    output logic                         spectrum_desc_valid,
    output pa_desc_t                     spectrum_desc,
    output logic                         spectrum_point_valid,
    output logic        [     HYP_W-1:0] spectrum_point_hyp,
    output logic        [     BIN_W-1:0] spectrum_point_bin,
    output logic signed [     FFT_W-1:0] spectrum_point_re,
    output logic signed [     FFT_W-1:0] spectrum_point_im
);
  pa_dump_if dump ();
  pa_bin_if spectrum ();

  assign dump.row_valid       = dump_row_valid;
  assign dump.row_part        = dump_row_part;
  assign dump.row_fold        = dump_row_fold;
  assign dump.row_data        = dump_row_data;
  assign dump.desc_valid      = dump_desc_valid;
  assign dump.desc            = dump_desc;

  assign spectrum_desc_valid  = spectrum.desc_valid;
  assign spectrum_desc        = spectrum.desc;
  assign spectrum_point_valid = spectrum.point_valid;
  assign spectrum_point_hyp   = spectrum.point_hyp;
  assign spectrum_point_bin   = spectrum.point_bin;
  assign spectrum_point_re    = spectrum.point_re;
  assign spectrum_point_im    = spectrum.point_im;

  pa_fft u_fft (
      .clk     (clk),
      .rst_n   (rst_n),
      .dump    (dump.fft),
      .spectrum(spectrum.fft)
  );
endmodule
