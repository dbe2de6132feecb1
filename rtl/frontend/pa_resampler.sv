// ============================================================================
// pa_resampler.sv : sample-rate NCO choosing the nearest pre-summed sample
// ============================================================================

module pa_resampler
  import pa_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             step,
    input  logic             start,
    input  logic [NCO_W-1:0] start_word,
    input  logic             retune,
    input  logic [NCO_W-1:0] retune_word,
    output logic             select
);

  logic [NCO_W-1:0] phase;
  logic [NCO_W-1:0] word;
  logic [  NCO_W:0] phase_sum;

  // --------------------------------------------------------------------------
  // Phase step and carry
  // --------------------------------------------------------------------------
  // The phase starts half a step ahead, so the carry marks the pre-summed
  // sample nearest each output instant.
  assign phase_sum = {1'b0, phase} + {1'b0, word};
  assign select    = step && phase_sum[NCO_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= RESAMPLER_START;
    end else if (start) begin
      phase <= RESAMPLER_START;
    end else if (step) begin
      phase <= phase_sum[NCO_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Code-rate word
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word <= '0;
    end else if (start) begin
      word <= start_word;
    end else if (retune) begin
      word <= retune_word;
    end
  end

endmodule
