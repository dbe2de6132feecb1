// ============================================================================
// pa_trk_ctrl_family.sv : code family table
// ============================================================================

module pa_trk_ctrl_family
  import pa_trk_pkg::*;
#(
    localparam int WORD_W = $clog2(2 * NUM_FAMILIES)
) (
    input logic clk,
    input logic rst_n,

    // Register access, two words a family
    input  logic              write,
    input  logic [WORD_W-1:0] word,
    input  logic [      31:0] wdata,
    output logic [      31:0] rdata,

    // Table
    output pa_trk_family_t [NUM_FAMILIES-1:0] families
);

  // --------------------------------------------------------------------------
  // Word fields
  // --------------------------------------------------------------------------
  localparam int TAPS_A_LSB = 0;
  localparam int TAPS_B_LSB = 16;
  localparam int STAGES_LSB = 0;
  localparam int SHORT_A_LSB = 16;

  logic [FAMILY_W-1:0] selected;

  assign selected = word[WORD_W-1:1];

  // --------------------------------------------------------------------------
  // Table registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      families <= '0;
    end else if (write) begin
      if (!word[0]) begin
        families[selected].taps_a <= wdata[TAPS_A_LSB+:LFSR_W];
        families[selected].taps_b <= wdata[TAPS_B_LSB+:LFSR_W];
      end else begin
        families[selected].stages  <= wdata[STAGES_LSB+:STAGES_W];
        families[selected].short_a <= wdata[SHORT_A_LSB+:LFSR_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read word
  // --------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (!word[0]) begin
      rdata[TAPS_A_LSB+:LFSR_W] = families[selected].taps_a;
      rdata[TAPS_B_LSB+:LFSR_W] = families[selected].taps_b;
    end else begin
      rdata[STAGES_LSB+:STAGES_W] = families[selected].stages;
      rdata[SHORT_A_LSB+:LFSR_W]  = families[selected].short_a;
    end
  end

endmodule
