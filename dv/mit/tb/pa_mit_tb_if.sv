// ============================================================================
// pa_mit_tb_if.sv : testbench pins of the sample ports
// ============================================================================

interface pa_mit_tb_if (
    input logic clk
);
  import pa_mit_tb_spec_pkg::*;

  logic                    rst_n;
  longint                  cycle;

  // ---- ADC ports ----
  logic                    adc_valid;
  logic signed [ADC_W-1:0] adc_i     [NUM_PORTS];
  logic signed [ADC_W-1:0] adc_q     [NUM_PORTS];

  // ---- Output ports ----
  logic                    out_valid;
  logic signed [OUT_W-1:0] out_i     [NUM_PORTS];
  logic signed [OUT_W-1:0] out_q     [NUM_PORTS];
  logic                    out_blank [NUM_PORTS];
endinterface
