// ============================================================================
// pa_sample_if.sv : tagged resampled samples to the matched filter
// ============================================================================

// No ready: the schedule bounds the rate, and the filter FIFO asserts that
// it never overflows.
interface pa_sample_if;
  import pa_pkg::*;

  logic       valid;
  pa_sample_t sample;

  modport source(output valid, output sample);
  modport sink(input valid, input sample);
  modport monitor(input valid, input sample);
endinterface
