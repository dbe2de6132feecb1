// ============================================================================
// pa_trk_input_formal.sv : sample positions and bank hazard proof
// ============================================================================

module pa_trk_input_formal
  import pa_trk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       adc_valid,
    input logic signed [SAMPLE_W-1:0] adc0_i,
    input logic signed [SAMPLE_W-1:0] adc0_q,
    input logic signed [SAMPLE_W-1:0] adc1_i,
    input logic signed [SAMPLE_W-1:0] adc1_q,

    // Tracked strobe
    input logic pick
);

  localparam int ROW_PAIRS = 8;
  localparam int COLUMN_W = $clog2(ROW_PAIRS);
  localparam int NUM_BANKS = 2;
  localparam int HISTORY = STROBE_CYCLES - 1;
  localparam int BLOCK_READS = NUM_SLOTS * PROC_CYCLES;
  localparam int READS_W = $clog2(BLOCK_READS + 1);
  localparam int POS_W = $clog2(NUM_SLOTS * SLOT_CYCLES);
  localparam int ELAPSED_W = 11;

  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = '1;
  localparam logic [ELAPSED_W-1:0] LEAD_FIRST = ELAPSED_W'(2);
  localparam logic [ELAPSED_W-1:0] LEAD_LAST = ELAPSED_W'(NUM_SLOTS * SLOT_CYCLES + 1);
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(NUM_SLOTS * SLOT_CYCLES - 1);

  // A schedule stage as the input packs it: proc, gap, write_back, slot,
  // index and gap cycle
  localparam int STAGE_W = 3 + SLOT_W + PAIR_W + GAP_W;

  function automatic logic [STAGE_W-1:0] first_gap(input logic [GAP_W-1:0] cycle);
    return {1'b0, 1'b1, 1'b0, SLOT_W'(0), PAIR_W'(0), cycle};
  endfunction

  pa_trk_sched_if sched ();

  pa_trk_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc_valid),
      .adc0_i   (adc0_i),
      .adc0_q   (adc0_q),
      .adc1_i   (adc1_i),
      .adc1_q   (adc1_q),
      .sched    (sched)
  );

  // --------------------------------------------------------------------------
  // Free start of the sample counter
  // --------------------------------------------------------------------------
  // The first cycle holds the reset state with the counter at any value, so
  // that the wrap of the 32-bit counter lies a few strobes from the start.
  // A reset at any later time is also allowed.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Strobe model
  // --------------------------------------------------------------------------
  logic         [HISTORY-1:0] recent;
  logic         [COUNT_W-1:0] model_count;
  logic                       accepted;
  logic                       row_done;
  logic                       block_done;
  pa_trk_pair_t               in_pair;

  assign accepted = adc_valid && recent == '0;
  assign row_done = accepted && model_count[COLUMN_W-1:0] == '1;
  assign block_done = accepted && model_count[PAIR_W-1:0] == '1;

  assign in_pair[0].i = adc0_i;
  assign in_pair[0].q = adc0_q;
  assign in_pair[1].i = adc1_i;
  assign in_pair[1].q = adc1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent      <= '0;
      model_count <= '0;
    end else begin
      recent      <= {recent[HISTORY-2:0], accepted};
      model_count <= model_count + COUNT_W'(accepted);
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (recent == '0);
      assume (model_count == u_input.count_q);
      assume (u_input.count_plus_q == u_input.count_q + 1'b1);
      assume (u_input.recent_q == '0);
      assume (u_input.rate_error_q == 1'b0);
      assume (u_input.row_write_q == 1'b0);
      assume (u_input.row_bank_q == 1'b0);
      assume (u_input.row_addr_q == '0);
      assume (u_input.full_q == 1'b0);
      assume (u_input.full_block_q == '0);
      assume (u_input.lead_q == first_gap(GAP_W'(2)));
      assume (u_input.ahead_q == first_gap(GAP_W'(1)));
      assume (u_input.out_q == first_gap('0));
      assume (u_input.block_q == '0);
      assume (u_input.load_block_q == '0);
      assume (u_input.load_slot_q == '0);
      assume (u_input.done_q == 1'b0);
    end
  end

  // --------------------------------------------------------------------------
  // Row writes
  // --------------------------------------------------------------------------
  // A row is written in the cycle after its eighth strobe, at the bank and
  // row that the strobe's number gives.
  logic               row_expected;
  logic [COUNT_W-1:0] row_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_expected <= 1'b0;
      row_count    <= '0;
    end else begin
      row_expected <= row_done;
      if (accepted) begin
        row_count <= model_count;
      end
    end
  end

  logic         [      NUM_BANKS-1:0] bank_write;
  logic                               write_bank;
  logic         [PAIR_W-COLUMN_W-1:0] write_row;
  pa_trk_pair_t [      ROW_PAIRS-1:0] write_pairs;

  assign bank_write  = u_input.bank_write;
  assign write_bank  = u_input.row_bank_q;
  assign write_row   = u_input.row_addr_q;
  assign write_pairs = u_input.gather_q;

  // ---- Tracked strobe ----
  logic                       tracked;
  logic         [COUNT_W-1:0] tracked_count;
  pa_trk_pair_t               tracked_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
    end else if (tracked) begin
      if (row_expected) begin
        tracked <= 1'b0;
      end
    end else if (accepted && pick) begin
      tracked       <= 1'b1;
      tracked_count <= model_count;
      tracked_pair  <= in_pair;
    end
  end

  // --------------------------------------------------------------------------
  // Bank reads
  // --------------------------------------------------------------------------
  // Each full block is owed NUM_SLOTS x PROC_CYCLES row reads from its bank.
  // A bank holding a block with reads still owed must not take rows of
  // another block.
  logic [NUM_BANKS-1:0][READS_W-1:0] reads_left;
  logic [NUM_BANKS-1:0][BLOCK_W-1:0] bank_block;
  logic [NUM_BANKS-1:0]              bank_read;
  logic                              full_bank;

  assign bank_read = u_input.bank_read;
  assign full_bank = model_count[PAIR_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_left <= '0;
      bank_block <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (block_done && full_bank == bank[0]) begin
          reads_left[bank] <= READS_W'(BLOCK_READS);
          bank_block[bank] <= model_count[COUNT_W-1:PAIR_W];
        end else if (bank_read[bank]) begin
          reads_left[bank] <= reads_left[bank] - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (!first_cycle && rst_n) begin
      // Counter
      assert (sched.count == model_count);

      // Positions
      assert (|bank_write == row_expected);
      if (row_expected) begin
        assert (bank_write[row_count[PAIR_W]]);
        assert (write_bank == row_count[PAIR_W]);
        assert (write_row == row_count[PAIR_W-1:COLUMN_W]);
      end
      if (tracked && row_expected) begin
        assert (row_count[PAIR_W:COLUMN_W] == tracked_count[PAIR_W:COLUMN_W]);
        assert (write_pairs[tracked_count[COLUMN_W-1:0]] == tracked_pair);
      end

      // Bank hazard
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_read[bank]) assert (reads_left[bank] != '0);
        if (bank_write[bank] && row_count[COUNT_W-1:PAIR_W] != bank_block[bank]) begin
          assert (reads_left[bank] == '0);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  // The schedule position of the lead stage runs in step with the cycles
  // since the last full block, and strobes come at most one in five cycles.
  logic [ELAPSED_W-1:0] elapsed;
  logic [  BLOCK_W-1:0] last_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elapsed <= ELAPSED_MAX;
    end else if (block_done) begin
      elapsed    <= ELAPSED_W'(1);
      last_block <= model_count[COUNT_W-1:PAIR_W];
    end else if (elapsed != ELAPSED_MAX) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  // Wrapper state of the first cycle
  always_comb begin
    if (first_cycle) begin
      assume (elapsed == ELAPSED_MAX);
      assume (tracked == 1'b0);
      assume (row_expected == 1'b0);
      assume (reads_left == '0);
    end
  end

  logic [ELAPSED_W-1:0] since_strobe;
  logic [ELAPSED_W-1:0] strobe_time;
  logic [    POS_W-1:0] lead_pos;
  logic [  READS_W-1:0] lead_reads;
  logic                 lead_active;

  always_comb begin
    since_strobe = ELAPSED_W'(STROBE_CYCLES);
    for (int age = HISTORY - 1; age >= 0; age--) begin
      if (recent[age]) since_strobe = ELAPSED_W'(age + 1);
    end
  end

  assign strobe_time = ELAPSED_W'(model_count[PAIR_W-1:0]) * ELAPSED_W'(STROBE_CYCLES);
  assign lead_active = u_input.lead_q.proc || (u_input.lead_q.gap && u_input.lead_q.write_back);
  assign lead_pos = POS_W'(u_input.lead_q.slot) * POS_W'(SLOT_CYCLES) +
      (u_input.lead_q.proc ? POS_W'(u_input.lead_q.index) :
                             POS_W'(PROC_CYCLES) + POS_W'(u_input.lead_q.gap_cycle));
  assign lead_reads = READS_W'(u_input.lead_q.slot) * READS_W'(PROC_CYCLES) +
      (u_input.lead_q.proc ? READS_W'(u_input.lead_q.index) : READS_W'(PROC_CYCLES));

  always_comb begin
    if (!first_cycle && rst_n) begin
      assert (u_input.count_q == model_count);
      assert (u_input.recent_q == recent);
      assert (u_input.count_plus_q == model_count + COUNT_W'(!recent[0]));
      assert (u_input.row_write_q == row_expected);
      if (recent[0]) assert (row_count + 1'b1 == model_count);
      if (row_expected) assert (recent[0]);
      assert (!(u_input.lead_q.proc && u_input.lead_q.gap));
      if (u_input.lead_q.proc) assert (u_input.lead_q.write_back);
      if (tracked) begin
        assert (write_pairs[tracked_count[COLUMN_W-1:0]] == tracked_pair);
        if (row_expected) begin
          assert (row_count == {tracked_count[COUNT_W-1:COLUMN_W], COLUMN_W'('1)});
        end else begin
          assert (model_count[COUNT_W-1:COLUMN_W] == tracked_count[COUNT_W-1:COLUMN_W]);
          assert (model_count[COLUMN_W-1:0] > tracked_count[COLUMN_W-1:0]);
        end
      end
      if (model_count[PAIR_W-1:0] != '0 && elapsed != ELAPSED_MAX) begin
        assert (strobe_time + since_strobe <= elapsed);
      end
      assert (u_input.full_q == (elapsed == ELAPSED_W'(1)));
      if (elapsed != ELAPSED_MAX) begin
        assert (u_input.full_block_q == last_block);
        assert (model_count[COUNT_W-1:PAIR_W] == last_block + 1'b1);
        assert (bank_block[last_block[0]] == last_block);
        assert (reads_left[!last_block[0]] == '0);
      end else begin
        assert (reads_left == '0);
      end
      if (elapsed >= LEAD_FIRST && elapsed <= LEAD_LAST) begin
        assert (lead_active);
        assert (lead_pos == POS_W'(elapsed - LEAD_FIRST));
        assert (reads_left[last_block[0]] == READS_W'(BLOCK_READS) - lead_reads);
      end else if (elapsed == ELAPSED_W'(1)) begin
        assert (!lead_active || lead_pos == POS_LAST);
        assert (reads_left[last_block[0]] == READS_W'(BLOCK_READS));
      end else begin
        assert (!lead_active);
        if (elapsed != ELAPSED_MAX) assert (reads_left[last_block[0]] == '0);
        assert (!u_input.lead_q.proc);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wrap of the counter
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!first_cycle && rst_n) begin
      cover (accepted && model_count == '1);
      cover (tracked && row_expected && tracked_count[COUNT_W-1:PAIR_W] == '1 &&
             tracked_count[PAIR_W-1:0] == '1);
      cover (bank_write[0] && row_count[COUNT_W-1:PAIR_W] == '0 && bank_block[1] == '1 &&
             reads_left[1] != '0);
    end
  end

endmodule
