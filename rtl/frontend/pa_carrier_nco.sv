// ============================================================================
// pa_carrier_nco.sv : carrier phase NCO with cosine and sine table
// ============================================================================

module pa_carrier_nco
  import pa_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     step,
    input  logic                     start,
    input  logic        [ NCO_W-1:0] start_word,
    input  logic                     retune,
    input  logic        [ NCO_W-1:0] retune_word,
    output logic signed [WIPE_W-1:0] cosine,
    output logic signed [WIPE_W-1:0] sine
);

  localparam int PHASE_W = 6;
  localparam int QUARTER_W = PHASE_W - 2;

  // --------------------------------------------------------------------------
  // Quarter-wave table
  // --------------------------------------------------------------------------
  // Entry r is round(127 cos(2 pi (r + 0.5) / 64)). The half-step offset
  // makes the sine of entry r equal to the cosine of entry 15 - r.
  localparam logic [WIPE_W-2:0] QUARTER_COS[16] = '{
      7'd127,
      7'd126,
      7'd123,
      7'd120,
      7'd115,
      7'd109,
      7'd102,
      7'd94,
      7'd85,
      7'd76,
      7'd65,
      7'd54,
      7'd43,
      7'd31,
      7'd19,
      7'd6
  };

  // --------------------------------------------------------------------------
  // Phase and word
  // --------------------------------------------------------------------------
  logic [NCO_W-1:0] phase;
  logic [NCO_W-1:0] word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (start) begin
      phase <= '0;
    end else if (step) begin
      phase <= phase + word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word <= '0;
    end else if (start) begin
      word <= start_word;
    end else if (retune) begin
      word <= retune_word;
    end
  end

  // --------------------------------------------------------------------------
  // Table lookup
  // --------------------------------------------------------------------------
  logic        [  PHASE_W-1:0] address;
  logic        [          1:0] quadrant;
  logic        [QUARTER_W-1:0] offset;
  logic        [   WIPE_W-2:0] near;
  logic        [   WIPE_W-2:0] far;
  logic signed [   WIPE_W-1:0] near_value;
  logic signed [   WIPE_W-1:0] far_value;
  logic signed [   WIPE_W-1:0] cosine_next;
  logic signed [   WIPE_W-1:0] sine_next;

  assign address    = phase[NCO_W-1-:PHASE_W];
  assign quadrant   = address[PHASE_W-1-:2];
  assign offset     = address[QUARTER_W-1:0];
  assign near       = QUARTER_COS[offset];
  assign far        = QUARTER_COS[~offset];
  assign near_value = signed'({1'b0, near});
  assign far_value  = signed'({1'b0, far});

  always_comb begin
    case (quadrant)
      2'd0: begin
        cosine_next = near_value;
        sine_next   = far_value;
      end
      2'd1: begin
        cosine_next = -far_value;
        sine_next   = near_value;
      end
      2'd2: begin
        cosine_next = -near_value;
        sine_next   = -far_value;
      end
      2'd3: begin
        cosine_next = far_value;
        sine_next   = -near_value;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (step) begin
      cosine <= cosine_next;
      sine   <= sine_next;
    end
  end

endmodule
