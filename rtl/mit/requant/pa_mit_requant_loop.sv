// ============================================================================
// pa_mit_requant_loop.sv : requantizer gain loop, log-domain error and step
// ============================================================================

module pa_mit_requant_loop
  import pa_mit_pkg::*;
#(
    localparam int MAGNITUDE_W = 12,
    localparam int STEP_OUT_W  = 14
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          arrive,
    input  logic                          add_valid,
    input  logic        [MAGNITUDE_W-1:0] magnitude_i,
    input  logic        [MAGNITUDE_W-1:0] magnitude_q,
    input  logic        [   PERIOD_W-1:0] period,
    input  logic        [LOOP_STEP_W-1:0] step,
    input  logic        [   TARGET_W-1:0] target,
    output logic                          update_ready,
    output logic signed [ STEP_OUT_W-1:0] update
);

  localparam int MAX_PERIOD = (1 << PERIOD_W) - 1;
  localparam int COUNT_BITS = MAX_PERIOD + 1;
  localparam int SUM_W = MAGNITUDE_W + 1 + MAX_PERIOD;
  localparam int MEAN_BITS = MAGNITUDE_W + 1;
  localparam int LEADING_W = $clog2(MEAN_BITS);
  localparam int LOG_W = STEP_OUT_W;
  localparam int LOG_FRAC = 8;
  localparam int LOG_ZERO = -(1 << LOG_FRAC);
  localparam int ROUND_W = 1 << LOOP_STEP_W;

  // --------------------------------------------------------------------------
  // Piecewise-linear logarithm, 1/256 octave
  // --------------------------------------------------------------------------
  function automatic logic signed [LOG_W-1:0] log_of(input logic [MEAN_BITS-1:0] value);
    logic [LEADING_W-1:0] leading;
    leading = '0;
    for (int bit_index = 0; bit_index < MEAN_BITS; bit_index++) begin
      if (value[bit_index]) begin
        leading = LEADING_W'(unsigned'(bit_index));
      end
    end
    if (value == '0) begin
      return LOG_W'(LOG_ZERO);
    end
    return signed'({
      (LOG_W - LOG_FRAC)'(leading),
      LOG_FRAC'((value << (MEAN_BITS - 1 - int'(leading))) >> (MEAN_BITS - 1 - LOG_FRAC))
    });
  endfunction

  // --------------------------------------------------------------------------
  // Period sum
  // --------------------------------------------------------------------------
  logic [COUNT_BITS-1:0] count;
  logic [     SUM_W-1:0] sum;
  logic [     SUM_W-1:0] sum_next;
  logic                  period_end;

  assign sum_next   = sum + SUM_W'(magnitude_i) + SUM_W'(magnitude_q);
  assign period_end = add_valid && (count + 1'b1 == COUNT_BITS'(1) << period);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      sum   <= '0;
    end else if (clear || period_end) begin
      count <= '0;
      sum   <= '0;
    end else if (add_valid) begin
      count <= count + 1'b1;
      sum   <= sum_next;
    end
  end

  // --------------------------------------------------------------------------
  // Mean, error and step
  // --------------------------------------------------------------------------
  logic                         mean_valid;
  logic        [ MEAN_BITS-1:0] mean;
  logic                         error_valid;
  logic signed [     LOG_W-1:0] error;
  logic        [     LOG_W-1:0] error_abs;
  logic        [   ROUND_W-1:0] error_magnitude;
  logic        [   ROUND_W-1:0] half;
  logic        [STEP_OUT_W-1:0] rounded;
  logic signed [STEP_OUT_W-1:0] step_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_valid  <= 1'b0;
      error_valid <= 1'b0;
    end else begin
      mean_valid  <= period_end && !clear;
      error_valid <= mean_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (period_end) begin
      mean <= MEAN_BITS'(sum_next >> period);
    end
    if (mean_valid) begin
      error <= log_of(MEAN_BITS'(target)) - log_of(mean);
    end
  end
  assign error_abs       = unsigned'(error[LOG_W-1] ? -error : error);
  assign error_magnitude = ROUND_W'(error_abs);
  assign half            = (step == '0) ? '0 : ROUND_W'(1) << (step - 1'b1);
  assign rounded         = STEP_OUT_W'((error_magnitude + half) >> step);
  assign step_value      = error[LOG_W-1] ? -signed'(rounded) : signed'(rounded);

  // --------------------------------------------------------------------------
  // Update slots
  // --------------------------------------------------------------------------
  // An update comes into force with the second sample to arrive after the
  // sample that ended its period. Slot 0 serves the next arrival and slot 1
  // the one after, and every arrival moves slot 1 into slot 0. The step is
  // ready at the latest seven cycles after the period's last sample arrived,
  // before that second arrival.
  logic        [           1:0] reserved;
  logic        [           1:0] ready;
  logic signed [STEP_OUT_W-1:0] slot_value    [2];
  logic        [           1:0] reserved_next;
  logic        [           1:0] ready_next;
  logic signed [STEP_OUT_W-1:0] value_next    [2];

  always_comb begin
    if (arrive) begin
      reserved_next = {1'b0, reserved[1]};
      ready_next    = {1'b0, ready[1]};
      value_next[0] = slot_value[1];
      value_next[1] = '0;
    end else begin
      reserved_next = reserved;
      ready_next    = ready;
      value_next    = slot_value;
    end
    if (period_end && !clear) begin
      reserved_next[1] = 1'b1;
    end
    if (error_valid) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (reserved_next[slot] && !ready_next[slot]) begin
          ready_next[slot] = 1'b1;
          value_next[slot] = step_value;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reserved <= '0;
      ready    <= '0;
      slot_value <= '{default: '0};
    end else begin
      reserved <= reserved_next;
      ready    <= ready_next;
      slot_value <= value_next;
    end
  end

  assign update_ready = ready[0];
  assign update       = slot_value[0];

endmodule
