// ============================================================================
// pa_fir.sv : decimating FIR on two time-shared multiplier pairs
// ============================================================================

module pa_fir
  import pa_pkg::*;
#(
    parameter int LINE_DEPTH  = 40,
    parameter int HIST_W      = 5,
    parameter int QUEUE_DEPTH = 2,
    parameter int SLOT_W      = $clog2(LINE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Pre-summed samples
    input logic                       line_write,
    input logic        [  SLOT_W-1:0] line_slot,
    input logic signed [PRESUM_W-1:0] line_i,
    input logic signed [PRESUM_W-1:0] line_q,

    // Used selections and end tokens
    input logic                 request_valid,
    input logic    [SLOT_W-1:0] request_slot,
    input logic    [HIST_W-1:0] request_history,
    input pa_tag_t              request_tag,

    // Job settings
    input logic       start,
    input logic       start_bank,
    input logic [4:0] start_shift,

    // Tap banks of the register file
    input logic [NUM_BANKS-1:0][ MAX_TAPS-1:0][TAP_W-1:0] taps,
    input logic [NUM_BANKS-1:0][TAP_IDX_W-1:0]            ntaps_m1,

    // Resampled samples
    output logic       out_valid,
    output pa_sample_t out_sample
);

  localparam int PAIRS = MAX_TAPS / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int PRODUCT_W = TAP_W + PRESUM_W;
  localparam int ROUND_W = FIR_W + 1;
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(PAIRS - 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [HIST_W-1:0] history;
    pa_tag_t           tag;
  } request_t;

  // --------------------------------------------------------------------------
  // Job settings
  // --------------------------------------------------------------------------
  // The rounding offset of the output shift is decoded here, at the start,
  // to keep the decode off the rounding adders.
  logic                      bank;
  logic        [        4:0] out_shift;
  logic signed [ROUND_W-1:0] half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank      <= 1'b0;
      out_shift <= '0;
      half      <= '0;
    end else if (start) begin
      bank      <= start_bank;
      out_shift <= start_shift;
      half      <= (start_shift == '0) ? ROUND_W'(0) : ROUND_W'(1) <<< (start_shift - 1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------
  // A circular buffer of pre-summed samples. Entries older than a request's
  // history are masked at the read, so the buffer needs no clear at a job
  // start and no reset.
  logic signed [PRESUM_W-1:0] line_data_i[LINE_DEPTH];
  logic signed [PRESUM_W-1:0] line_data_q[LINE_DEPTH];

  always_ff @(posedge clk) begin
    if (line_write) begin
      line_data_i[line_slot] <= line_i;
      line_data_q[line_slot] <= line_q;
    end
  end

  // --------------------------------------------------------------------------
  // Request queue
  // --------------------------------------------------------------------------
  // Requests come at least 15 cycles apart and never twice in a row at that
  // spacing, so a request waits one cycle at most and two entries suffice.
  request_t               queue       [QUEUE_DEPTH];
  logic     [QUEUE_W-1:0] queue_write;
  logic     [QUEUE_W-1:0] queue_read;
  logic     [  QUEUE_W:0] queue_count;
  logic                   queue_pop;
  request_t               queue_head;

  assign queue_head = queue[queue_read];

  always_ff @(posedge clk) begin
    if (request_valid) begin
      queue[queue_write] <= '{slot: request_slot, history: request_history, tag: request_tag};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (request_valid) begin
        queue_write <= queue_write + 1'b1;
      end
      if (queue_pop) begin
        queue_read <= queue_read + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(request_valid) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  // --------------------------------------------------------------------------
  // Tap-pair sequencer
  // --------------------------------------------------------------------------
  // Every request holds the multipliers for all 16 pair slots, whatever its
  // tap count, so outputs leave exactly 16 cycles apart at the most and the
  // filter sees them at least 15 cycles apart.
  logic                  busy;
  logic     [PAIR_W-1:0] pair;
  request_t              current;

  assign queue_pop = (queue_count != '0) && (!busy || pair == LAST_PAIR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      pair <= '0;
    end else if (queue_pop) begin
      busy <= 1'b1;
      pair <= '0;
    end else if (busy) begin
      busy <= pair != LAST_PAIR;
      pair <= pair + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      current <= queue_head;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 0: delay-line addresses and masks
  // --------------------------------------------------------------------------
  logic [TAP_IDX_W-1:0] even_tap;
  logic [TAP_IDX_W-1:0] odd_tap;
  logic [TAP_IDX_W-1:0] tap_last;
  logic [     SLOT_W:0] even_back;
  logic [     SLOT_W:0] odd_back;
  logic [   SLOT_W-1:0] even_slot;
  logic [   SLOT_W-1:0] odd_slot;
  logic                 even_on;
  logic                 odd_on;

  assign even_tap = {pair, 1'b0};
  assign odd_tap = {pair, 1'b1};
  assign tap_last = ntaps_m1[bank];
  assign even_back = {1'b0, current.slot} - (SLOT_W + 1)'(even_tap);
  assign odd_back = {1'b0, current.slot} - (SLOT_W + 1)'(odd_tap);
  assign even_slot = even_back[SLOT_W] ? SLOT_W'(even_back + (SLOT_W + 1)'(LINE_DEPTH))
                                       : even_back[SLOT_W-1:0];
  assign odd_slot  = odd_back[SLOT_W] ? SLOT_W'(odd_back + (SLOT_W + 1)'(LINE_DEPTH))
                                      : odd_back[SLOT_W-1:0];
  assign even_on   = busy && !current.tag.end_token && even_tap <= tap_last
                     && even_tap <= current.history;
  assign odd_on    = busy && !current.tag.end_token && odd_tap <= tap_last
                     && odd_tap <= current.history;

  logic                 read_valid;
  logic                 read_first;
  logic                 read_last;
  logic    [SLOT_W-1:0] read_even_slot;
  logic    [SLOT_W-1:0] read_odd_slot;
  logic                 read_even_on;
  logic                 read_odd_on;
  logic    [PAIR_W-1:0] read_pair;
  pa_tag_t              result_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_first <= 1'b0;
      read_last  <= 1'b0;
    end else begin
      read_valid <= busy;
      read_first <= busy && pair == '0;
      read_last  <= busy && pair == LAST_PAIR;
    end
  end

  always_ff @(posedge clk) begin
    if (busy) begin
      read_even_slot <= even_slot;
      read_odd_slot  <= odd_slot;
      read_even_on   <= even_on;
      read_odd_on    <= odd_on;
      read_pair      <= pair;
    end
  end

  // The tag waits in one register for the result, because the next request
  // reaches its last pair 16 cycles later, after this result has left.
  always_ff @(posedge clk) begin
    if (busy && pair == LAST_PAIR) begin
      result_tag <= current.tag;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: delay-line and tap reads
  // --------------------------------------------------------------------------
  // The taps come straight from the register file's flops, which hold still
  // while a job names the bank. The 32-way tap select lands in the operand
  // register, so the path from the register file is one mux deep.
  logic                       operand_valid;
  logic                       operand_first;
  logic                       operand_last;
  logic signed [PRESUM_W-1:0] operand_even_i;
  logic signed [PRESUM_W-1:0] operand_even_q;
  logic signed [PRESUM_W-1:0] operand_odd_i;
  logic signed [PRESUM_W-1:0] operand_odd_q;
  logic signed [   TAP_W-1:0] operand_even_tap;
  logic signed [   TAP_W-1:0] operand_odd_tap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      operand_first <= 1'b0;
      operand_last  <= 1'b0;
    end else begin
      operand_valid <= read_valid;
      operand_first <= read_first;
      operand_last  <= read_last;
    end
  end

  logic signed [PRESUM_W-1:0] even_i;
  logic signed [PRESUM_W-1:0] even_q;
  logic signed [PRESUM_W-1:0] odd_i;
  logic signed [PRESUM_W-1:0] odd_q;

  // The line has 40 entries, so the read is an explicit one-hot select that
  // gives zero for a masked tap and for slot codes past the end.
  always_comb begin
    even_i = '0;
    even_q = '0;
    odd_i  = '0;
    odd_q  = '0;
    for (int e = 0; e < LINE_DEPTH; e++) begin
      if (read_even_on && read_even_slot == SLOT_W'(e)) begin
        even_i = line_data_i[e];
        even_q = line_data_q[e];
      end
      if (read_odd_on && read_odd_slot == SLOT_W'(e)) begin
        odd_i = line_data_i[e];
        odd_q = line_data_q[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      operand_even_i   <= even_i;
      operand_even_q   <= even_q;
      operand_odd_i    <= odd_i;
      operand_odd_q    <= odd_q;
      operand_even_tap <= $signed(taps[bank][{read_pair, 1'b0}]);
      operand_odd_tap  <= $signed(taps[bank][{read_pair, 1'b1}]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: products
  // --------------------------------------------------------------------------
  logic                        product_valid;
  logic                        product_first;
  logic                        product_last;
  logic signed [PRODUCT_W-1:0] product_even_i;
  logic signed [PRODUCT_W-1:0] product_even_q;
  logic signed [PRODUCT_W-1:0] product_odd_i;
  logic signed [PRODUCT_W-1:0] product_odd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
      product_last  <= 1'b0;
    end else begin
      product_valid <= operand_valid;
      product_first <= operand_first;
      product_last  <= operand_last;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      product_even_i <= PRODUCT_W'(operand_even_tap) * PRODUCT_W'(operand_even_i);
      product_even_q <= PRODUCT_W'(operand_even_tap) * PRODUCT_W'(operand_even_q);
      product_odd_i  <= PRODUCT_W'(operand_odd_tap) * PRODUCT_W'(operand_odd_i);
      product_odd_q  <= PRODUCT_W'(operand_odd_tap) * PRODUCT_W'(operand_odd_q);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: accumulation
  // --------------------------------------------------------------------------
  // 32 products of at most 128 * 1016 stay below 2^22, inside the 24-bit sum.
  logic                    sum_done;
  logic signed [FIR_W-1:0] sum_i;
  logic signed [FIR_W-1:0] sum_q;
  logic signed [FIR_W-1:0] base_i;
  logic signed [FIR_W-1:0] base_q;

  assign base_i = product_first ? FIR_W'(0) : sum_i;
  assign base_q = product_first ? FIR_W'(0) : sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_done <= 1'b0;
    end else begin
      sum_done <= product_last;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      sum_i <= base_i + FIR_W'(product_even_i) + FIR_W'(product_odd_i);
      sum_q <= base_q + FIR_W'(product_even_q) + FIR_W'(product_odd_q);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: rounding offset
  // --------------------------------------------------------------------------
  logic                      rounded_done;
  logic signed [ROUND_W-1:0] rounded_i;
  logic signed [ROUND_W-1:0] rounded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounded_done <= 1'b0;
    end else begin
      rounded_done <= sum_done;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_done) begin
      rounded_i <= ROUND_W'(sum_i) + half;
      rounded_q <= ROUND_W'(sum_q) + half;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: shift, saturation and output
  // --------------------------------------------------------------------------
  logic signed [ ROUND_W-1:0] shifted_i;
  logic signed [ ROUND_W-1:0] shifted_q;
  logic signed [SAMPLE_W-1:0] clipped_i;
  logic signed [SAMPLE_W-1:0] clipped_q;

  assign shifted_i = rounded_i >>> out_shift;
  assign shifted_q = rounded_q >>> out_shift;

  always_comb begin
    if (shifted_i > ROUND_W'(SAMPLE_MAX)) begin
      clipped_i = SAMPLE_W'(SAMPLE_MAX);
    end else if (shifted_i < ROUND_W'(SAMPLE_MIN)) begin
      clipped_i = SAMPLE_W'(SAMPLE_MIN);
    end else begin
      clipped_i = SAMPLE_W'(shifted_i);
    end
    if (shifted_q > ROUND_W'(SAMPLE_MAX)) begin
      clipped_q = SAMPLE_W'(SAMPLE_MAX);
    end else if (shifted_q < ROUND_W'(SAMPLE_MIN)) begin
      clipped_q = SAMPLE_W'(SAMPLE_MIN);
    end else begin
      clipped_q = SAMPLE_W'(shifted_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_sample <= '0;
    end else begin
      out_valid <= rounded_done;
      if (rounded_done) begin
        out_sample.i   <= result_tag.end_token ? SAMPLE_W'(0) : clipped_i;
        out_sample.q   <= result_tag.end_token ? SAMPLE_W'(0) : clipped_q;
        out_sample.tag <= result_tag;
      end
    end
  end

endmodule
