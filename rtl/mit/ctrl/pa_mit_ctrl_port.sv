// ============================================================================
// pa_mit_ctrl_port.sv : staging, pending settings and APPLY of one port
// ============================================================================

module pa_mit_ctrl_port
  import pa_mit_pkg::*;
  import pa_mit_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes that completed without error
    input logic                staging_write,
    input logic                apply_write,
    input logic                limit_write,
    input logic [OFFSET_W-1:0] offset,
    input logic [        31:0] wdata,

    // Strobes and windows
    input logic               accept,
    input logic [COUNT_W-1:0] count,
    input logic               window_done,

    // Window figures of the limits
    input logic [FIG_COUNT_W-1:0] blanked,
    input logic [FIG_COUNT_W-1:0] full_scale,

    output pa_mit_port_cfg_t                   staging,
    output pa_mit_port_cfg_t                   pending,
    output logic                               load,
    output logic                               armed,
    output logic                               busy,
    output logic             [    COUNT_W-1:0] applied_at,
    output logic             [FIG_COUNT_W-1:0] blank_limit,
    output logic             [FIG_COUNT_W-1:0] clip_limit,
    output logic                               blank_high,
    output logic                               clip_high
);

  // --------------------------------------------------------------------------
  // Staging and pending settings
  // --------------------------------------------------------------------------
  logic immediate;
  logic apply_accepted;

  assign immediate      = apply_write && wdata[0];
  assign apply_accepted = apply_write && (wdata[0] || !busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= cfg_reset();
      pending <= cfg_reset();
    end else begin
      if (staging_write) begin
        staging <= cfg_write(staging, offset, wdata);
      end
      if (apply_accepted) begin
        pending <= staging;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Apply mark and busy
  // --------------------------------------------------------------------------
  // An accepted APPLY arms the mark for the next accepted strobe. Busy lasts
  // until the marked sample's output leaves the block, DELAY_SAMPLES strobes
  // and OUTPUT_DELAY cycles after the marked strobe.
  localparam int STROBES_W = $clog2(DELAY_SAMPLES + 1);
  localparam int TIMER_W = $clog2(OUTPUT_DELAY + 1);
  localparam logic [STROBES_W-1:0] LAST_STROBE = STROBES_W'(DELAY_SAMPLES - 1);

  logic                 armed_q;
  logic                 counting_q;
  logic [STROBES_W-1:0] strobes_q;
  logic [  TIMER_W-1:0] timer_q;
  logic                 load_q;
  logic [  COUNT_W-1:0] applied_at_q;

  assign busy = armed_q || counting_q || timer_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      counting_q   <= 1'b0;
      strobes_q    <= '0;
      timer_q      <= '0;
      load_q       <= 1'b0;
      applied_at_q <= '0;
    end else begin
      load_q <= immediate;

      if (apply_accepted) begin
        applied_at_q <= count + COUNT_W'(accept);
      end

      if (immediate) begin
        armed_q    <= 1'b0;
        counting_q <= 1'b0;
        timer_q    <= '0;
      end else if (apply_accepted) begin
        armed_q <= 1'b1;
      end else if (armed_q && accept) begin
        armed_q    <= 1'b0;
        counting_q <= 1'b1;
        strobes_q  <= '0;
      end else if (counting_q && accept) begin
        strobes_q <= strobes_q + 1'b1;
        if (strobes_q == LAST_STROBE) begin
          counting_q <= 1'b0;
          timer_q    <= TIMER_W'(OUTPUT_DELAY);
        end
      end else if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  assign armed      = armed_q;
  assign load       = load_q;
  assign applied_at = applied_at_q;

  // --------------------------------------------------------------------------
  // Window limits
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blank_limit <= '1;
      clip_limit  <= '1;
    end else if (limit_write) begin
      if (offset == WORD_BLANK_LIMIT) blank_limit <= wdata;
      if (offset == WORD_CLIP_LIMIT) clip_limit <= wdata;
    end
  end

  assign blank_high = window_done && blanked >= blank_limit;
  assign clip_high  = window_done && full_scale >= clip_limit;

endmodule
