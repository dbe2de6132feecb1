// ============================================================================
// pa_mf_datapath.sv : accumulator RAM and 64 lanes of the filter
// ============================================================================

module pa_mf_datapath
  import pa_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Issue stage
    input  logic                         read,
    input  logic        [      FOLD_W:0] read_addr,
    // Read stage
    input  logic        [ NUM_LANES-1:0] slice,
    // Add stage
    input  logic                         accumulate,
    input  logic                         first,
    input  logic signed [    SAMPLE_W:0] plus_i,
    input  logic signed [    SAMPLE_W:0] minus_i,
    input  logic signed [    SAMPLE_W:0] plus_q,
    input  logic signed [    SAMPLE_W:0] minus_q,
    // Write stage
    input  logic                         write,
    input  logic        [      FOLD_W:0] write_addr,
    input  logic        [           3:0] prescale,
    input  logic                         round,
    input  logic                         dumping,
    // Events and rows
    output logic                         sat_event,
    output logic                         clip_event,
    output logic        [DUMP_ROW_W-1:0] row_data
);

  localparam int WORD_W = 2 * ACC_W;
  localparam int BYTE_W = 2 * DUMP_W;

  logic [ACC_ROW_W-1:0] read_row;
  logic [ACC_ROW_W-1:0] write_row;
  logic [NUM_LANES-1:0] lane_saturated;
  logic [NUM_LANES-1:0] lane_clipped;
  logic                 accumulated;
  logic                 dumped;

  // ---- Accumulator RAM ----
  // Rows 0 to 15 and 16 to 31 are the two halves. A row is written three
  // cycles after it is read, well inside the 16 cycles before the next sweep
  // reads it from the other half. The sweep of a partial's first sample
  // reads nothing, and its lanes ignore the read data.
  pa_ram_1r1w #(
      .DEPTH(2 * NUM_FOLDS),
      .WIDTH(ACC_ROW_W)
  ) u_ram (
      .clk       (clk),
      .read      (read),
      .read_addr (read_addr),
      .rdata     (read_row),
      .write     (write),
      .write_addr(write_addr),
      .wdata     (write_row)
  );

  // ---- Lanes ----
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    pa_mf_lane u_lane (
        .clk       (clk),
        .read_word (read_row[lane*WORD_W+:WORD_W]),
        .replica   (slice[lane]),
        .plus_i    (plus_i),
        .minus_i   (minus_i),
        .plus_q    (plus_q),
        .minus_q   (minus_q),
        .first     (first),
        .saturated (lane_saturated[lane]),
        .prescale  (prescale),
        .round     (round),
        .write_word(write_row[lane*WORD_W+:WORD_W]),
        .clipped   (lane_clipped[lane]),
        .dump_word (row_data[lane*BYTE_W+:BYTE_W])
    );
  end

  // ---- Saturation and clipping events ----
  // The lanes' saturation flags come a cycle after their add stage and
  // their clipping flags with the row.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulated <= 1'b0;
      sat_event   <= 1'b0;
      dumped      <= 1'b0;
    end else begin
      accumulated <= accumulate;
      sat_event   <= accumulated && (|lane_saturated);
      dumped      <= dumping;
    end
  end

  assign clip_event = dumped && (|lane_clipped);

endmodule
