// ============================================================================
// pa_ram_1r1w.sv : one-read one-write RAM wrapper, flops or macros
// ============================================================================

// Read data follows one cycle after an enabled read. A read and a write of
// the same word in one cycle return the old word. Arrays above FLOP_BITS
// tile fakeregfile_32x46 macros, so the depth must be 32.
module pa_ram_1r1w #(
    parameter int DEPTH     = 32,
    parameter int WIDTH     = 46,
    parameter int FLOP_BITS = 4096,
    localparam int ADDR_W   = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0]  rdata,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [WIDTH-1:0]  wdata
);

  localparam int MACRO_W     = 46;
  localparam int MACRO_DEPTH = 32;
  localparam int COLUMNS     = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W    = COLUMNS * MACRO_W;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        mem[write_addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rdata <= mem[read_addr];
      end
    end

  end else begin : g_macros

    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] padded_rdata;

    if (PADDED_W == WIDTH) begin : g_exact
      assign padded_wdata = wdata;
    end else begin : g_padded
      assign padded_wdata = PADDED_W'(wdata);
    end
    assign rdata = padded_rdata[WIDTH-1:0];

    if (DEPTH != MACRO_DEPTH) begin : g_unsupported
      $error("pa_ram_1r1w: no macro of depth %0d", DEPTH);
    end

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read),
          .raddr_in (read_addr[4:0]),
          .rdata_out(padded_rdata[c*MACRO_W+:MACRO_W]),
          .wen_in   (write),
          .waddr_in (write_addr[4:0]),
          .wdata_in (padded_wdata[c*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
      );
    end

  end

endmodule
