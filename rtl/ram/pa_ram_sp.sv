// ============================================================================
// pa_ram_sp.sv : one-port RAM wrapper, flops or ASAP7 macros
// ============================================================================

// Read data follows one cycle after an enabled read. Each of the SLICES
// column slices has its own enable, and a slice that is not enabled keeps
// its last read data in the flop build and is undefined in the macro build.
// Arrays above FLOP_BITS map onto fakeram7_256x256 or fakeram7_256x32, so
// the slice width must be 256 or 32 and the depth a multiple of 256.
module pa_ram_sp #(
    parameter int DEPTH     = 256,
    parameter int WIDTH     = 32,
    parameter int SLICES    = 1,
    parameter int FLOP_BITS = 4096,
    localparam int ADDR_W   = $clog2(DEPTH),
    localparam int SLICE_W  = WIDTH / SLICES
) (
    input  logic              clk,
    input  logic [SLICES-1:0] enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WIDTH-1:0]  wdata,
    output logic [WIDTH-1:0]  rdata
);

  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_ROWS  = DEPTH / MACRO_DEPTH;
  localparam int ROW_W       = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      for (int s = 0; s < SLICES; s++) begin
        if (enable[s]) begin
          if (write) begin
            mem[addr][s*SLICE_W+:SLICE_W] <= wdata[s*SLICE_W+:SLICE_W];
          end else begin
            rdata[s*SLICE_W+:SLICE_W] <= mem[addr][s*SLICE_W+:SLICE_W];
          end
        end
      end
    end

  end else begin : g_macros

    logic [MACRO_ROWS-1:0][WIDTH-1:0] row_rdata;
    logic [ROW_W-1:0]                 row_select;

    if (MACRO_ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] row_select_q;

      assign row_select = addr[ADDR_W-1-:ROW_W];

      // Row select of the last read
      always_ff @(posedge clk) begin
        if (|enable && !write) begin
          row_select_q <= row_select;
        end
      end

      assign rdata = row_rdata[row_select_q];
    end else begin : g_single_row
      assign row_select = '0;
      assign rdata      = row_rdata[0];
    end

    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic slice_enable;

        assign slice_enable = enable[s] && (row_select == ROW_W'(r));

        if (SLICE_W == 256) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (slice_enable),
              .we_in  (write),
              .addr_in(addr[7:0]),
              .wd_in  (wdata[s*SLICE_W+:SLICE_W]),
              .rd_out (row_rdata[r][s*SLICE_W+:SLICE_W])
          );
        end else if (SLICE_W == 32) begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (slice_enable),
              .we_in  (write),
              .addr_in(addr[7:0]),
              .wd_in  (wdata[s*SLICE_W+:SLICE_W]),
              .rd_out (row_rdata[r][s*SLICE_W+:SLICE_W])
          );
        end else begin : g_unsupported
          $error("pa_ram_sp: no macro of width %0d", SLICE_W);
        end
      end
    end

  end

endmodule
