// ============================================================================
// pa_fft.sv : coherent RAM and 16-point FFT across partials
// ============================================================================

module pa_fft
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    pa_dump_if.fft dump,
    pa_bin_if.fft spectrum
);

  localparam int ROW_ADDR_W = PART_W + FOLD_W;
  localparam int RAM_SLICES = 4;
  localparam int CORE_LATENCY = 21;
  localparam int POSITION_W = HYP_W + BIN_W;

  // ---- Reader ----
  logic                         write_request;
  logic        [ROW_ADDR_W-1:0] write_addr;
  logic        [DUMP_ROW_W-1:0] write_data;
  logic                         read_request;
  logic        [ROW_ADDR_W-1:0] read_addr;
  logic        [RAM_SLICES-1:0] read_slice;
  logic        [DUMP_ROW_W-1:0] read_data;
  logic                         point_valid;
  logic                         point_marker;
  logic        [     BIN_W-1:0] point_position;
  logic signed [    DUMP_W-1:0] point_re;
  logic signed [    DUMP_W-1:0] point_im;
  logic                         release_desc;
  pa_desc_t                     released_desc;

  pa_fft_reader u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .dump          (dump),
      .write_request (write_request),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .read_request  (read_request),
      .read_addr     (read_addr),
      .read_slice    (read_slice),
      .read_data     (read_data),
      .point_valid   (point_valid),
      .point_marker  (point_marker),
      .point_position(point_position),
      .point_re      (point_re),
      .point_im      (point_im),
      .release_desc  (release_desc),
      .released_desc (released_desc)
  );

  // ---- Coherent RAM ----
  // The guard keeps writes and reads apart, so the write simply wins the
  // port here.
  logic [RAM_SLICES-1:0] ram_enable;
  logic [ROW_ADDR_W-1:0] ram_addr;

  assign ram_enable = write_request ? '1 : (read_request ? read_slice : '0);
  assign ram_addr   = write_request ? write_addr : read_addr;

  pa_ram_sp #(
      .DEPTH (NUM_FOLDS * MAX_PARTIALS),
      .WIDTH (DUMP_ROW_W),
      .SLICES(RAM_SLICES)
  ) u_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (write_request),
      .addr  (ram_addr),
      .wdata (write_data),
      .rdata (read_data)
  );

  // ---- FFT core ----
  logic signed [FFT_W-1:0] core_re;
  logic signed [FFT_W-1:0] core_im;

  pa_fft_sdf u_core (
      .clk        (clk),
      .in_position(point_position),
      .in_re      (point_re),
      .in_im      (point_im),
      .out_re     (core_re),
      .out_im     (core_im)
  );

  // ---- Frame flags alongside the core ----
  logic [CORE_LATENCY-1:0] valid_line;
  logic [CORE_LATENCY-1:0] marker_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line  <= '0;
      marker_line <= '0;
    end else begin
      valid_line  <= {valid_line[CORE_LATENCY-2:0], point_valid};
      marker_line <= {marker_line[CORE_LATENCY-2:0], point_marker};
    end
  end

  // ---- Outputs ----
  logic                      desc_valid;
  pa_desc_t                  desc;
  logic     [POSITION_W-1:0] out_count;

  assign release_desc = marker_line[CORE_LATENCY-2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      out_count  <= '0;
    end else begin
      desc_valid <= release_desc;
      if (desc_valid) begin
        out_count <= '0;
      end else if (valid_line[CORE_LATENCY-1]) begin
        out_count <= out_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_desc) begin
      desc <= released_desc;
    end
  end

  assign spectrum.desc_valid  = desc_valid;
  assign spectrum.desc        = desc;
  assign spectrum.point_valid = valid_line[CORE_LATENCY-1];
  assign spectrum.point_hyp   = out_count[POSITION_W-1:BIN_W];
  assign spectrum.point_bin   = {<<{out_count[BIN_W-1:0]}};
  assign spectrum.point_re    = core_re;
  assign spectrum.point_im    = core_im;

endmodule
