// ============================================================================
// pa_trk_ctrl_check.sv : legality of a channel configuration
// ============================================================================

module pa_trk_ctrl_check
  import pa_trk_pkg::*;
(
    input  logic                                   data_en,
    input  logic                                   pilot_en,
    input  logic                                   combine,
    input  logic [      CHIP_W-1:0]                code_len,
    input  logic [         N_W-1:0]                n,
    input  logic [       NCO_W-1:0]                code_rate,
    input  logic [   NUM_COMPS-1:0]                memory,
    input  logic [   NUM_COMPS-1:0][ FAMILY_W-1:0] family,
    input  logic [   NUM_COMPS-1:0][SEC_LEN_W-1:0] sec_len,
    input  logic [   NUM_COMPS-1:0][SEC_IDX_W-1:0] sec_start,
    input  logic [   NUM_COMPS-1:0][SPACING_W-1:0] spacing,
    input  logic [NUM_FAMILIES-1:0][ STAGES_W-1:0] stages,
    output logic                                   illegal
);

  // --------------------------------------------------------------------------
  // Channel fields
  // --------------------------------------------------------------------------
  logic no_component;
  logic half_combine;
  logic length_range;
  logic interval_range;
  logic rate_range;

  assign no_component   = !data_en && !pilot_en;
  assign half_combine   = combine && !(data_en && pilot_en);
  assign length_range   = code_len < CHIP_W'(MIN_CODE_LEN) || code_len > CHIP_W'(MAX_CODE_LEN);
  assign interval_range = n == '0 || n > N_W'(MAX_N);
  assign rate_range     = code_rate >= RATE_LIMIT;

  // --------------------------------------------------------------------------
  // Component fields
  // --------------------------------------------------------------------------
  logic [NUM_COMPS-1:0] enabled;
  logic [NUM_COMPS-1:0] component_range;

  assign enabled[COMP_DATA]  = data_en;
  assign enabled[COMP_PILOT] = pilot_en;

  always_comb begin
    for (int c = 0; c < NUM_COMPS; c++) begin
      logic [STAGES_W-1:0] length;
      logic                spacing_range;
      logic                sec_range;
      logic                generator_range;

      length = stages[family[c]];
      spacing_range = {1'b0, spacing[c]} > MAX_SPACING;
      sec_range       = sec_len[c] > SEC_LEN_W'(MAX_SEC_LEN) ||
                        (sec_len[c] != '0 && SEC_LEN_W'(sec_start[c]) >= sec_len[c]);
      generator_range = !memory[c] && (length == '0 || length > STAGES_W'(MAX_STAGES));

      component_range[c] = enabled[c] && (spacing_range || sec_range || generator_range);
    end
  end

  assign illegal = no_component || half_combine || length_range || interval_range || rate_range ||
                   |component_range;

endmodule
