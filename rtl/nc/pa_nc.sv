// ============================================================================
// pa_nc.sv : magnitude squared and non-coherent accumulation
// ============================================================================

module pa_nc
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    pa_bin_if.nc spectrum,
    pa_cell_if.nc cells
);

  localparam int SQUARE_W = 2 * FFT_W - 1;
  localparam int MAG_SUM_W = SQUARE_W + 1;
  localparam int SHIFT_W = 4;
  localparam int DESC_LAG = 3;

  // ---- Interval descriptor ----
  pa_desc_t             desc;
  logic     [BIN_W-1:0] point_count;
  logic                 first_point;
  logic                 last_point;

  assign first_point = (point_count == '0);
  assign last_point  = (point_count == BIN_W'(NUM_BINS - 1));

  always_ff @(posedge clk) begin
    if (spectrum.desc_valid) begin
      desc <= spectrum.desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point_count <= '0;
    end else if (spectrum.desc_valid) begin
      point_count <= '0;
    end else if (spectrum.point_valid) begin
      point_count <= point_count + 1'b1;
    end
  end

  // ---- Magnitude, stage 1 ----
  logic                       square_valid;
  logic                       square_last;
  logic                       square_first_int;
  logic                       square_last_int;
  logic        [   HYP_W-1:0] square_hyp;
  logic        [   BIN_W-1:0] square_bin;
  logic        [ SHIFT_W-1:0] square_shift;
  logic        [SQUARE_W-1:0] square_re;
  logic        [SQUARE_W-1:0] square_im;
  logic signed [SQUARE_W-1:0] product_re;
  logic signed [SQUARE_W-1:0] product_im;

  // The square of -4096 reads as negative in SQUARE_W bits, but its bits
  // are right as an unsigned value.
  assign product_re = SQUARE_W'(spectrum.point_re) * SQUARE_W'(spectrum.point_re);
  assign product_im = SQUARE_W'(spectrum.point_im) * SQUARE_W'(spectrum.point_im);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
    end else begin
      square_valid <= spectrum.point_valid;
    end
  end

  always_ff @(posedge clk) begin
    square_last      <= last_point;
    square_first_int <= desc.first_int;
    square_last_int  <= desc.last_int;
    square_hyp       <= spectrum.point_hyp;
    square_bin       <= spectrum.point_bin;
    square_shift     <= desc.cfg.mag_shift;
    square_re        <= unsigned'(product_re);
    square_im        <= unsigned'(product_im);
  end

  // ---- Magnitude, stage 2 ----
  logic                 sum_valid;
  logic                 sum_last;
  logic                 sum_first_int;
  logic                 sum_last_int;
  logic [    HYP_W-1:0] sum_hyp;
  logic [    BIN_W-1:0] sum_bin;
  logic [  SHIFT_W-1:0] sum_shift;
  logic [MAG_SUM_W-1:0] sum_mag;
  logic [MAG_SUM_W-1:0] half;

  assign half = (square_shift == '0) ? '0 : MAG_SUM_W'(1) << (square_shift - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= square_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_last      <= square_last;
    sum_first_int <= square_first_int;
    sum_last_int  <= square_last_int;
    sum_hyp       <= square_hyp;
    sum_bin       <= square_bin;
    sum_shift     <= square_shift;
    sum_mag       <= MAG_SUM_W'(square_re) + MAG_SUM_W'(square_im) + half;
  end

  // ---- Magnitude, stage 3 ----
  logic                 mag_valid;
  logic                 mag_last;
  logic                 mag_first_int;
  logic                 mag_last_int;
  logic [    HYP_W-1:0] mag_hyp;
  logic [    BIN_W-1:0] mag_bin;
  logic [   CELL_W-1:0] mag;
  logic                 mag_clamped;
  logic [MAG_SUM_W-1:0] shifted;

  assign shifted = sum_mag >> sum_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mag_valid <= 1'b0;
    end else begin
      mag_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    mag_last      <= sum_last;
    mag_first_int <= sum_first_int;
    mag_last_int  <= sum_last_int;
    mag_hyp       <= sum_hyp;
    mag_bin       <= sum_bin;
    mag_clamped   <= (shifted > MAG_SUM_W'(CELL_MAX));
    mag           <= (shifted > MAG_SUM_W'(CELL_MAX)) ? CELL_W'(CELL_MAX) : shifted[CELL_W-1:0];
  end

  // ---- Non-coherent RAM ----
  // A row is read when its hypothesis's first point arrives and written
  // four cycles after its last point. With hypotheses back to back the read
  // and the write of neighbouring rows fall two cycles apart.
  logic                              ram_read;
  logic                              ram_write;
  logic [     HYP_W-1:0]             read_addr;
  logic [     HYP_W-1:0]             write_addr;
  logic                              write_last_int;
  logic [     HYP_W-1:0]             ram_addr;
  logic [CELL_ROW_W-1:0]             ram_rdata;
  logic                              read_valid;
  logic [CELL_ROW_W-1:0]             base_row;
  logic [  NUM_BINS-1:0][CELL_W-1:0] cell_row;

  assign ram_addr = ram_write ? write_addr : read_addr;

  pa_ram_sp #(
      .DEPTH (NUM_HYP),
      .WIDTH (CELL_ROW_W),
      .SLICES(1)
  ) u_ram (
      .clk   (clk),
      .enable(ram_read || ram_write),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (CELL_ROW_W'(cell_row)),
      .rdata (ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_read   <= 1'b0;
      read_valid <= 1'b0;
      ram_write  <= 1'b0;
    end else begin
      ram_read   <= spectrum.point_valid && first_point && !desc.first_int;
      read_valid <= ram_read;
      ram_write  <= mag_valid && mag_last;
    end
  end

  always_ff @(posedge clk) begin
    read_addr      <= spectrum.point_hyp;
    write_addr     <= mag_hyp;
    write_last_int <= mag_last_int;
    if (read_valid) begin
      base_row <= ram_rdata;
    end
  end

  // ---- Accumulate ----
  // Each bin arrives once per hypothesis, so every cell adds its magnitude
  // to the row as read, and the first interval adds to zero.
  logic [CELL_W-1:0] base_cell;
  logic [  CELL_W:0] cell_sum;
  logic              cell_clamped;

  assign base_cell    = mag_first_int ? '0 : base_row[mag_bin*CELL_W+:CELL_W];
  assign cell_sum     = {1'b0, base_cell} + {1'b0, mag};
  assign cell_clamped = cell_sum[CELL_W];

  always_ff @(posedge clk) begin
    if (mag_valid) begin
      cell_row[mag_bin] <= cell_clamped ? CELL_W'(CELL_MAX) : cell_sum[CELL_W-1:0];
    end
  end

  // ---- Pass flags ----
  // The descriptor is handled in step with the points, so the flags of an
  // interval include every point before it. Flags carry only between the
  // intervals of one pass that arrive here. When the reader absorbed a pass's
  // first interval, its last one comes without a first and must not take up
  // the flags of the pass before.
  logic      [DESC_LAG-1:0] desc_line;
  logic                     desc_now;
  pa_flags_t                sticky;
  pa_flags_t                carried;
  pa_flags_t                forward_flags;
  logic                     forward_valid;
  logic                     pass_open;

  assign desc_now = desc_line[DESC_LAG-1];
  assign carried  = (desc.first_int || !pass_open) ? '0 : sticky;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_line     <= '0;
      sticky        <= '0;
      forward_valid <= 1'b0;
      forward_flags <= '0;
      pass_open     <= 1'b0;
    end else begin
      desc_line     <= {desc_line[DESC_LAG-2:0], spectrum.desc_valid};
      forward_valid <= desc_now && (desc.last_int || desc.rec.aborted);
      if (desc_now) begin
        sticky        <= desc.flags | carried;
        forward_flags <= desc.flags | carried;
        pass_open     <= !(desc.last_int || desc.rec.aborted);
      end else if (mag_valid && (mag_clamped || cell_clamped)) begin
        sticky.nc_sat <= 1'b1;
      end
    end
  end

  // ---- Cells to the peak search ----
  always_comb begin
    cells.desc       = desc;
    cells.desc.flags = forward_flags;
  end

  assign cells.desc_valid = forward_valid;
  assign cells.row_valid  = ram_write && write_last_int;
  assign cells.row_hyp    = write_addr;
  assign cells.row_cells  = cell_row;
  assign cells.row_nc_sat = sticky.nc_sat;

endmodule
