// ============================================================================
// pa_tb_bus_if.sv : testbench pins of the APB host and reset
// ============================================================================

interface pa_tb_bus_if (
    input logic clk
);
  import pa_pkg::*;

  logic                rst_n;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic   [ADDR_W-1:0] paddr;
  logic   [      31:0] pwdata;
  logic   [       3:0] pstrb;
  logic   [       2:0] pprot;
  logic                pready;
  logic   [      31:0] prdata;
  logic                pslverr;
  logic                irq;
  longint              cycle;
  longint              cycle_limit;
  bit                  adc_restart;
  bit                  adc_enable;
endinterface
