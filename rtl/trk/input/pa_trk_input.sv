// ============================================================================
// pa_trk_input.sv : rate check, sample counter, block buffer and schedule
// ============================================================================

module pa_trk_input
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic signed [SAMPLE_W-1:0] adc0_i,
    input logic signed [SAMPLE_W-1:0] adc0_q,
    input logic signed [SAMPLE_W-1:0] adc1_i,
    input logic signed [SAMPLE_W-1:0] adc1_q,
    pa_trk_sched_if.source sched
);

  localparam int ROW_PAIRS = 8;
  localparam int COLUMN_W = $clog2(ROW_PAIRS);
  localparam int BANK_ROWS = BLOCK_PAIRS / ROW_PAIRS;
  localparam int ROW_ADDR_W = $clog2(BANK_ROWS);
  localparam int NUM_BANKS = 2;
  localparam int PAIR_BITS = $bits(pa_trk_pair_t);
  localparam int ROW_W = ROW_PAIRS * PAIR_BITS;
  localparam int HISTORY = STROBE_CYCLES - 1;

  typedef pa_trk_pair_t [ROW_PAIRS-1:0] row_t;

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_SLOTS - 1);
  localparam logic [PAIR_W-1:0] LAST_INDEX = PAIR_W'(PROC_CYCLES - 1);
  localparam logic [GAP_W-1:0] LAST_GAP_CYCLE = GAP_W'(GAP_CYCLES - 1);

  // Rows are read two cycles ahead of their pairs: one cycle of RAM latency
  // and one for the pair register.
  localparam int READ_LEAD = 2;

  if (PROC_OFFSET != READ_LEAD + 2) begin : g_offset_check
    $error("pa_trk_input: the start of processing assumes PROC_OFFSET = %0d", READ_LEAD + 2);
  end

  // --------------------------------------------------------------------------
  // Rate check and sample counter
  // --------------------------------------------------------------------------
  logic [HISTORY-1:0] recent_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_plus_q;
  logic               rate_error_q;
  logic               accept;
  logic               block_full;

  assign accept     = adc_valid && !(|recent_q);
  assign block_full = accept && (&count_q[PAIR_W-1:0]);

  // The incremented count is registered apart, so that the strobe only
  // chooses between two flops and never enters the carry chain. It lags a
  // step by one cycle, and accepted strobes are at least five cycles apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_q     <= '0;
      count_q      <= '0;
      count_plus_q <= COUNT_W'(1'b1);
      rate_error_q <= 1'b0;
    end else begin
      recent_q     <= {recent_q[HISTORY-2:0], accept};
      count_plus_q <= count_q + 1'b1;
      rate_error_q <= adc_valid && !accept;
      if (accept) begin
        count_q <= count_plus_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row assembly
  // --------------------------------------------------------------------------
  pa_trk_pair_t                  in_pair;
  row_t                          gather_q;
  logic                          row_write_q;
  logic                          row_bank_q;
  logic         [ROW_ADDR_W-1:0] row_addr_q;

  assign in_pair[0].i = adc0_i;
  assign in_pair[0].q = adc0_q;
  assign in_pair[1].i = adc1_i;
  assign in_pair[1].q = adc1_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      gather_q[count_q[COLUMN_W-1:0]] <= in_pair;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_write_q <= 1'b0;
      row_bank_q  <= 1'b0;
      row_addr_q  <= '0;
    end else begin
      row_write_q <= accept && (&count_q[COLUMN_W-1:0]);
      if (accept) begin
        row_bank_q <= count_q[PAIR_W];
        row_addr_q <= count_q[PAIR_W-1:COLUMN_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Full blocks
  // --------------------------------------------------------------------------
  // Strobes are at least five cycles apart, so a block fills at least 1,280
  // cycles after the previous one, when the previous block's processing is
  // in its last four cycles or over. full_block_q holds the block whose rows
  // are being read.
  logic               full_q;
  logic [BLOCK_W-1:0] full_block_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q       <= 1'b0;
      full_block_q <= '0;
    end else begin
      full_q <= block_full;
      if (block_full) begin
        full_block_q <= count_q[COUNT_W-1:PAIR_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot schedule
  // --------------------------------------------------------------------------
  // lead_q describes the cycle READ_LEAD ahead and ahead_q the next cycle.
  // After reset all three stages sit in the first gap, each at its own
  // distance from gap cycle 0.
  typedef struct packed {
    logic              proc;
    logic              gap;
    logic              write_back;
    logic [SLOT_W-1:0] slot;
    logic [PAIR_W-1:0] index;
    logic [GAP_W-1:0]  gap_cycle;
  } position_t;

  function automatic position_t first_gap(input logic [GAP_W-1:0] cycle);
    position_t position;
    position           = '0;
    position.gap       = 1'b1;
    position.gap_cycle = cycle;
    return position;
  endfunction

  position_t lead_q;
  position_t lead_next;
  position_t ahead_q;
  position_t out_q;

  always_comb begin
    lead_next = lead_q;
    if (full_q) begin
      lead_next            = '0;
      lead_next.proc       = 1'b1;
      lead_next.write_back = 1'b1;
    end else if (lead_q.proc) begin
      if (lead_q.index == LAST_INDEX) begin
        lead_next.proc      = 1'b0;
        lead_next.gap       = 1'b1;
        lead_next.gap_cycle = '0;
      end else begin
        lead_next.index = lead_q.index + 1'b1;
      end
    end else if (lead_q.gap) begin
      if (lead_q.gap_cycle == LAST_GAP_CYCLE) begin
        lead_next.gap = 1'b0;
        if (lead_q.write_back && lead_q.slot != LAST_SLOT) begin
          lead_next.proc  = 1'b1;
          lead_next.slot  = lead_q.slot + 1'b1;
          lead_next.index = '0;
        end
      end else begin
        lead_next.gap_cycle = lead_q.gap_cycle + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_q  <= first_gap(GAP_W'(READ_LEAD));
      ahead_q <= first_gap(GAP_W'(1));
      out_q   <= first_gap('0);
    end else begin
      lead_q  <= lead_next;
      ahead_q <= lead_q;
      out_q   <= ahead_q;
    end
  end

  // ---- Block numbers and gap fields ----
  // The filling block is the processed block plus one from the block's fill
  // to the end of slot 3, so it is the next block's number at the start of
  // the slot 3 gap, and 0 in the gap after reset.
  logic [BLOCK_W-1:0] block_q;
  logic [BLOCK_W-1:0] load_block_q;
  logic [ SLOT_W-1:0] load_slot_q;
  logic               done_q;
  logic               slot_start;
  logic               gap_start;

  assign slot_start = ahead_q.proc && ahead_q.index == '0;
  assign gap_start  = ahead_q.gap && ahead_q.gap_cycle == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_q      <= '0;
      load_block_q <= '0;
      load_slot_q  <= '0;
      done_q       <= 1'b0;
    end else begin
      if (slot_start && ahead_q.slot == '0) begin
        block_q <= full_block_q;
      end
      if (gap_start) begin
        load_block_q <= (ahead_q.slot == LAST_SLOT) ? count_q[COUNT_W-1:PAIR_W] : block_q;
      end
      load_slot_q <= ahead_q.write_back ? ahead_q.slot + 1'b1 : '0;
      done_q <= ahead_q.gap && ahead_q.write_back && ahead_q.slot == LAST_SLOT &&
          ahead_q.gap_cycle == LAST_GAP_CYCLE;
    end
  end

  // --------------------------------------------------------------------------
  // Block buffer
  // --------------------------------------------------------------------------
  logic         [NUM_BANKS-1:0]            bank_read;
  logic         [NUM_BANKS-1:0]            bank_write;
  logic         [NUM_BANKS-1:0][ROW_W-1:0] bank_rdata;
  logic         [    ROW_W-1:0]            row_rdata;
  row_t                                    row_pairs;
  pa_trk_pair_t                            pair_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = lead_q.proc && full_block_q[0] == bank[0];
    assign bank_write[bank] = row_write_q && row_bank_q == bank[0];

    pa_ram_1r1w #(
        .DEPTH    (BANK_ROWS),
        .WIDTH    (ROW_W),
        .FLOP_BITS(0)
    ) u_bank (
        .clk       (clk),
        .read      (bank_read[bank]),
        .read_addr (lead_q.index[PAIR_W-1:COLUMN_W]),
        .rdata     (bank_rdata[bank]),
        .write     (bank_write[bank]),
        .write_addr(row_addr_q),
        .wdata     (ROW_W'(gather_q))
    );
  end

  assign row_rdata = bank_rdata[full_block_q[0]];
  assign row_pairs = row_t'(row_rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_q <= '0;
    end else if (ahead_q.proc) begin
      pair_q <= row_pairs[ahead_q.index[COLUMN_W-1:0]];
    end
  end

  // --------------------------------------------------------------------------
  // Schedule outputs
  // --------------------------------------------------------------------------
  assign sched.count      = count_q;
  assign sched.rate_error = rate_error_q;
  assign sched.proc       = out_q.proc;
  assign sched.slot       = out_q.slot;
  assign sched.index      = out_q.index;
  assign sched.block      = block_q;
  assign sched.pair       = pair_q;
  assign sched.gap        = out_q.gap;
  assign sched.gap_cycle  = out_q.gap_cycle;
  assign sched.write_back = out_q.write_back;
  assign sched.wb_slot    = out_q.slot;
  assign sched.load_slot  = load_slot_q;
  assign sched.load_block = load_block_q;
  assign sched.done       = done_q;
  assign sched.done_block = block_q;

endmodule
