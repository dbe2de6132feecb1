// ============================================================================
// pa_trk_comb_scale.sv : rounded output shift with symmetric saturation
// ============================================================================

// The sum is doubled and shifted arithmetically, which gives
// floor(value / 2^(shift - 1)) for a shift above 0, and rounding halves that
// and adds back the bit shifted out. Complementing the shifted value first
// returns the exact negation of the rounded result, which the data rotation
// uses.
module pa_trk_comb_scale
  import pa_trk_pkg::*;
(
    input  logic signed [  ACC_W-1:0] value,
    input  logic        [SHIFT_W-1:0] shift,
    input  logic                      negate,
    output logic signed [  OUT_W-1:0] result,
    output logic                      clamped
);

  localparam int HALF_W = ACC_W + 1;
  localparam int ROUND_W = OUT_W + 1;

  logic signed [HALF_W-1:0] doubled;
  logic        [HALF_W-1:0] shifted;
  logic        [HALF_W-1:0] halves;
  logic        [ OUT_W-1:0] rounded;
  logic                     above;
  logic                     below;

  assign doubled = $signed({value, 1'b0});
  assign shifted = $unsigned(doubled >>> shift);
  assign halves  = negate ? ~shifted : shifted;
  assign rounded = halves[ROUND_W-1:1] + OUT_W'(halves[0]);

  // Halves of 65,535 and up round above OUT_MAX, and -65,536 and below
  // round under -OUT_MAX.
  assign above   = !halves[HALF_W-1] && (|halves[HALF_W-2:ROUND_W-1] || &halves[OUT_W-1:0]);
  assign below   = halves[HALF_W-1] && (!(&halves[HALF_W-2:ROUND_W-1]) || ~|halves[OUT_W-1:0]);

  always_comb begin
    if (above) begin
      result = OUT_W'(OUT_MAX);
    end else if (below) begin
      result = -OUT_W'(OUT_MAX);
    end else begin
      result = $signed(rounded);
    end
  end

  assign clamped = above || below;

endmodule
