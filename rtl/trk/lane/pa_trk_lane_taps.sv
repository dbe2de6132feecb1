// ============================================================================
// pa_trk_lane_taps.sv : tap replicas and carrier wipe-off
// ============================================================================

module pa_trk_lane_taps
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample and phases at the step
    input logic                                          valid,
    input logic                                          last,
    input pa_trk_sample_t                                sample,
    input logic           [  NCO_W/2-1:0]                code_phase,
    input logic           [  PHASE_W-1:0]                carr_phase,
    input logic           [NUM_COMPS-1:0]                chip_prev,
    input logic           [NUM_COMPS-1:0]                chip_cur,
    input logic           [NUM_COMPS-1:0]                chip_next,
    input logic           [NUM_COMPS-1:0][SPACING_W-1:0] spacing,
    input logic                                          boc,

    // Wiped sample and tap replicas
    output logic                       out_valid,
    output logic                       out_last,
    output logic signed [  WIPE_W-1:0] wipe_i,
    output logic signed [  WIPE_W-1:0] wipe_q,
    output logic        [NUM_SUMS-1:0] replica
);

  localparam int HALF_W = NCO_W / 2;

  // --------------------------------------------------------------------------
  // Tap replicas
  // --------------------------------------------------------------------------
  // Spacings are whole multiples of 2^-16 chip, so only the upper half of
  // the code fraction takes part in the tap phases.
  logic [NUM_SUMS-1:0] replica_next;

  always_comb begin
    logic [HALF_W:0] early;
    logic [HALF_W:0] late;
    logic            early_chip;
    logic            late_chip;
    for (int c = 0; c < NUM_COMPS; c++) begin
      early                               = {1'b0, code_phase} + {1'b0, spacing[c]};
      late                                = {1'b0, code_phase} - {1'b0, spacing[c]};
      early_chip                          = early[HALF_W] ? chip_next[c] : chip_cur[c];
      late_chip                           = late[HALF_W] ? chip_prev[c] : chip_cur[c];
      replica_next[NUM_TAPS*c+SUM_EARLY]  = early_chip ^ (boc && early[HALF_W-1]);
      replica_next[NUM_TAPS*c+SUM_PROMPT] = chip_cur[c] ^ (boc && code_phase[HALF_W-1]);
      replica_next[NUM_TAPS*c+SUM_LATE]   = late_chip ^ (boc && late[HALF_W-1]);
    end
  end

  // --------------------------------------------------------------------------
  // Tap stage
  // --------------------------------------------------------------------------
  logic                          tap_valid_q;
  logic                          tap_last_q;
  pa_trk_sample_t                tap_sample_q;
  logic           [ PHASE_W-1:0] tap_phase_q;
  logic           [NUM_SUMS-1:0] tap_replica_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
      tap_last_q  <= 1'b0;
    end else begin
      tap_valid_q <= valid;
      tap_last_q  <= valid && last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      tap_sample_q  <= sample;
      tap_phase_q   <= carr_phase;
      tap_replica_q <= replica_next;
    end
  end

  // --------------------------------------------------------------------------
  // Phasor table
  // --------------------------------------------------------------------------
  // Entry a is round(15 cos(2 pi (a + 0.5) / 32)) for the first eighth of
  // the circle. The sine of entry a is the cosine of entry 7 - a, and the
  // other quadrants follow by sign changes and swaps.
  localparam int OCTANT = 8;
  localparam int OCTANT_W = 3;
  localparam logic [TABLE_W-2:0] TABLE_COS[OCTANT] = '{
      4'd15,
      4'd14,
      4'd13,
      4'd12,
      4'd10,
      4'd7,
      4'd4,
      4'd1
  };

  logic        [         1:0] quadrant;
  logic        [OCTANT_W-1:0] offset;
  logic signed [ TABLE_W-1:0] near;
  logic signed [ TABLE_W-1:0] far;
  logic signed [ TABLE_W-1:0] cosine;
  logic signed [ TABLE_W-1:0] sine;

  assign quadrant = tap_phase_q[PHASE_W-1-:2];
  assign offset   = tap_phase_q[OCTANT_W-1:0];
  assign near     = signed'({1'b0, TABLE_COS[offset]});
  assign far      = signed'({1'b0, TABLE_COS[~offset]});

  always_comb begin
    case (quadrant)
      2'd0: begin
        cosine = near;
        sine   = far;
      end
      2'd1: begin
        cosine = -far;
        sine   = near;
      end
      2'd2: begin
        cosine = -near;
        sine   = -far;
      end
      default: begin
        cosine = far;
        sine   = -near;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Wipe-off
  // --------------------------------------------------------------------------
  localparam int PRODUCT_W = WIPE_W + 1;

  logic signed [PRODUCT_W-1:0] sample_i;
  logic signed [PRODUCT_W-1:0] sample_q;
  logic signed [PRODUCT_W-1:0] wide_cos;
  logic signed [PRODUCT_W-1:0] wide_sin;
  logic signed [   WIPE_W-1:0] wiped_i;
  logic signed [   WIPE_W-1:0] wiped_q;

  assign sample_i = PRODUCT_W'(tap_sample_q.i);
  assign sample_q = PRODUCT_W'(tap_sample_q.q);
  assign wide_cos = PRODUCT_W'(cosine);
  assign wide_sin = PRODUCT_W'(sine);
  assign wiped_i  = WIPE_W'(sample_i * wide_cos + sample_q * wide_sin);
  assign wiped_q  = WIPE_W'(sample_q * wide_cos - sample_i * wide_sin);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= tap_valid_q;
      out_last  <= tap_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid_q) begin
      wipe_i  <= wiped_i;
      wipe_q  <= wiped_q;
      replica <= tap_replica_q;
    end
  end

endmodule
