// ============================================================================
// pa_blanker.sv : pulse blanking with hold-off and blanked count
// ============================================================================

module pa_blanker
  import pa_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  pa_blank_cfg_t                blank_cfg,
    input  logic                         sample_valid,
    input  logic signed   [SAMPLE_W-1:0] sample_i,
    input  logic signed   [SAMPLE_W-1:0] sample_q,
    output logic                         blank,
    output logic          [ COUNT_W-1:0] count,
    output logic          [ COUNT_W-1:0] count_next
);

  // --------------------------------------------------------------------------
  // Settings register
  // --------------------------------------------------------------------------
  pa_blank_cfg_t settings;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings <= '0;
    end else begin
      settings <= blank_cfg;
    end
  end

  // --------------------------------------------------------------------------
  // Trigger on |I| + |Q|
  // --------------------------------------------------------------------------
  logic [SAMPLE_W-1:0] magnitude_i;
  logic [SAMPLE_W-1:0] magnitude_q;
  logic [  SAMPLE_W:0] magnitude;
  logic                trigger;

  assign magnitude_i = unsigned'(sample_i[SAMPLE_W-1] ? -sample_i : sample_i);
  assign magnitude_q = unsigned'(sample_q[SAMPLE_W-1] ? -sample_q : sample_q);
  assign magnitude   = {1'b0, magnitude_i} + {1'b0, magnitude_q};
  assign trigger     = settings.enable && magnitude >= settings.threshold;

  // --------------------------------------------------------------------------
  // Hold-off
  // --------------------------------------------------------------------------
  // Clearing blanking also drops a hold in progress, so that a later enable
  // starts clean.
  logic [7:0] hold;

  assign blank = settings.enable && (trigger || hold != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (!settings.enable) begin
      hold <= '0;
    end else if (sample_valid) begin
      if (trigger) begin
        hold <= settings.hold;
      end else if (hold != '0) begin
        hold <= hold - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Blanked count
  // --------------------------------------------------------------------------
  assign count_next = count + COUNT_W'(sample_valid && blank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

endmodule
