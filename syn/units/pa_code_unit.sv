// ============================================================================
// pa_code_unit.sv : flat-port wrapper of pa_code for layout
// ============================================================================
module pa_code_unit
  import pa_pkg::*;
#(
    parameter bit BOC_DIRECT_EN = 1'b1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Code writes
    input  logic                                        writes_write,
    input  logic                                        writes_buffer,
    input  logic       [CODE_ADDR_W-1:0]                writes_addr,
    input  logic       [           31:0]                writes_data,
    input  logic       [            3:0]                writes_strb,
    // Preload
    input  logic                                        preload_request,
    input  pa_precfg_t                                  preload_cfg,
    output logic                                        preload_done,
    output logic                                        preload_swapped,
    // Window
    input  logic                                        window_read,
    input  logic       [FOLD_COPIES-1:0][NUM_FOLDS-1:0] window_fold_select,
    output logic       [  NUM_LANES-1:0]                window_slice,
    input  logic                                        window_advance,
    input  logic                                        window_swap
);
  pa_codewr_if writes ();
  pa_preload_if preload ();
  pa_window_if window ();

  assign writes.write       = writes_write;
  assign writes.buffer      = writes_buffer;
  assign writes.addr        = writes_addr;
  assign writes.data        = writes_data;
  assign writes.strb        = writes_strb;

  assign preload.request    = preload_request;
  assign preload.cfg        = preload_cfg;
  assign preload_done       = preload.done;
  assign preload_swapped    = preload.swapped;

  assign window.read        = window_read;
  assign window.fold_select = window_fold_select;
  assign window_slice       = window.slice;
  assign window.advance     = window_advance;
  assign window.swap        = window_swap;

  pa_code #(
      .BOC_DIRECT_EN(BOC_DIRECT_EN)
  ) u_code (
      .clk    (clk),
      .rst_n  (rst_n),
      .writes (writes.code),
      .preload(preload.code),
      .window (window.code)
  );
endmodule
