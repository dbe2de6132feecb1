// ============================================================================
// pa_bin_if.sv : FFT outputs to non-coherent accumulation
// ============================================================================

// The descriptor of an interval comes before its first point. Points of one
// hypothesis are contiguous, 16 in all, in any bin order.
interface pa_bin_if;
  import pa_pkg::*;

  logic                     desc_valid;
  pa_desc_t                 desc;
  logic                     point_valid;
  logic [HYP_W-1:0]         point_hyp;
  logic [BIN_W-1:0]         point_bin;
  logic signed [FFT_W-1:0]  point_re;
  logic signed [FFT_W-1:0]  point_im;

  modport fft(
      output desc_valid,
      output desc,
      output point_valid,
      output point_hyp,
      output point_bin,
      output point_re,
      output point_im
  );

  modport nc(
      input desc_valid,
      input desc,
      input point_valid,
      input point_hyp,
      input point_bin,
      input point_re,
      input point_im
  );

  modport monitor(
      input desc_valid,
      input desc,
      input point_valid,
      input point_hyp,
      input point_bin,
      input point_re,
      input point_im
  );
endinterface
