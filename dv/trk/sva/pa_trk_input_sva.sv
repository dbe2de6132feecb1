// ============================================================================
// pa_trk_input_sva.sv : checker of the sample counter, buffer and schedule
// ============================================================================

module pa_trk_input_sva
  import pa_trk_pkg::*;
#(
    localparam int NUM_BANKS  = 2,
    localparam int ROW_PAIRS  = 8,
    localparam int BANK_ROWS  = BLOCK_PAIRS / ROW_PAIRS,
    localparam int ROW_ADDR_W = $clog2(BANK_ROWS)
) (
    input logic clk,
    input logic rst_n,

    // ADC ports
    input logic                       adc_valid,
    input logic signed [SAMPLE_W-1:0] adc0_i,
    input logic signed [SAMPLE_W-1:0] adc0_q,
    input logic signed [SAMPLE_W-1:0] adc1_i,
    input logic signed [SAMPLE_W-1:0] adc1_q,

    // Schedule
    input logic         [COUNT_W-1:0] count,
    input logic                       rate_error,
    input logic                       proc,
    input logic         [ SLOT_W-1:0] slot,
    input logic         [ PAIR_W-1:0] index,
    input logic         [BLOCK_W-1:0] block,
    input pa_trk_pair_t               pair,
    input logic                       gap,
    input logic         [  GAP_W-1:0] gap_cycle,
    input logic                       write_back,
    input logic         [ SLOT_W-1:0] wb_slot,
    input logic         [ SLOT_W-1:0] load_slot,
    input logic         [BLOCK_W-1:0] load_block,
    input logic                       done,
    input logic         [BLOCK_W-1:0] done_block,

    // Block buffer
    input logic         [ NUM_BANKS-1:0] bank_read,
    input logic         [ROW_ADDR_W-1:0] read_addr,
    input logic         [ NUM_BANKS-1:0] bank_write,
    input logic         [ROW_ADDR_W-1:0] write_addr,
    input pa_trk_pair_t [ ROW_PAIRS-1:0] write_pairs
);

  localparam int HISTORY = STROBE_CYCLES - 1;
  localparam int COLUMN_W = $clog2(ROW_PAIRS);
  localparam int BLOCK_READS = NUM_SLOTS * PROC_CYCLES;
  localparam int READS_W = $clog2(BLOCK_READS + 1);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_SLOTS - 1);
  localparam logic [PAIR_W-1:0] LAST_INDEX = PAIR_W'(PROC_CYCLES - 1);
  localparam logic [GAP_W-1:0] LAST_GAP_CYCLE = GAP_W'(GAP_CYCLES - 1);

  default clocking cb @(posedge clk);
  endclocking

  // Checks start two cycles after reset, so that no property sees the design
  // in reset through $past, whether the disable condition is taken at the
  // clock edge or after it. The flops may start at any value, so reset is
  // also in the condition.
  logic was_out_of_reset;
  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    was_out_of_reset <= rst_n;
    settled          <= was_out_of_reset;
  end

  assign checking = rst_n && was_out_of_reset && settled;

  default disable iff (!checking);

  // --------------------------------------------------------------------------
  // Strobe model
  // --------------------------------------------------------------------------
  logic [HISTORY-1:0] recent;
  logic [COUNT_W-1:0] expected_count;
  logic               expected_rate_error;
  logic               accepted;
  logic               full_event;

  assign accepted   = adc_valid && recent == '0;
  assign full_event = accepted && expected_count[PAIR_W-1:0] == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent              <= '0;
      expected_count      <= '0;
      expected_rate_error <= 1'b0;
    end else begin
      recent              <= {recent[HISTORY-2:0], accepted};
      expected_count      <= expected_count + COUNT_W'(accepted);
      expected_rate_error <= adc_valid && !accepted;
    end
  end

  a_count :
  assert property (count == expected_count)
  else $error("sample counter %0d, expected %0d", count, expected_count);

  a_rate_error :
  assert property (rate_error == expected_rate_error)
  else $error("rate error does not match the ignored strobes");

  // --------------------------------------------------------------------------
  // Slot sequence
  // --------------------------------------------------------------------------
  a_proc_or_gap :
  assert property (!(proc && gap))
  else $error("processing cycle inside a gap");

  a_first_gap :
  assert property (disable iff (!rst_n) !was_out_of_reset |-> gap && gap_cycle == '0 && !write_back)
  else $error("reset does not start the first gap");

  a_first_gap_fields :
  assert property (gap && !write_back |-> load_slot == '0 && load_block == '0)
  else $error("first gap does not load slot 0 of block 0");

  // Full blocks are kept in flops cleared by reset, because a reset drops a
  // block whose processing has not begun and a $past would still see it.
  logic [PROC_OFFSET-1:0]              full_q;
  logic [PROC_OFFSET-1:0][BLOCK_W-1:0] full_block_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q       <= '0;
      full_block_q <= '0;
    end else begin
      full_q       <= {full_q[PROC_OFFSET-2:0], full_event};
      full_block_q <= {full_block_q[PROC_OFFSET-2:0], expected_count[COUNT_W-1:PAIR_W]};
    end
  end

  a_start_after_full :
  assert property (full_q[PROC_OFFSET-1] |->
      proc && slot == '0 && index == '0 && block == full_block_q[PROC_OFFSET-1])
  else $error("block not processed PROC_OFFSET cycles after its last strobe");

  a_start_only_after_full :
  assert property (proc && slot == '0 && index == '0 |-> full_q[PROC_OFFSET-1])
  else $error("processing started without a full block");

  a_index_step :
  assert property ($past(
      proc && index != LAST_INDEX
  ) |-> proc && index == $past(
      index
  ) + 1'b1 && slot == $past(
      slot
  ) && block == $past(
      block
  ))
  else $error("processing cycle index skipped or repeated");

  a_index_origin :
  assert property (proc && index != '0 |-> $past(proc))
  else $error("slot entered in the middle");

  a_gap_after_slot :
  assert property ($past(
      proc && index == LAST_INDEX
  ) |-> gap && gap_cycle == '0 && write_back && slot == $past(
      slot
  ) && block == $past(
      block
  ))
  else $error("slot not followed by its gap");

  a_gap_origin :
  assert property (gap && write_back && gap_cycle == '0 |-> $past(proc && index == LAST_INDEX))
  else $error("gap without a slot before it");

  a_gap_step :
  assert property ($past(
      gap && gap_cycle != LAST_GAP_CYCLE
  ) |-> gap && gap_cycle == $past(
      gap_cycle
  ) + 1'b1 && write_back == $past(
      write_back
  ) && slot == $past(
      slot
  ) && block == $past(
      block
  ) && load_slot == $past(
      load_slot
  ) && load_block == $past(
      load_block
  ))
  else $error("gap cycles not consecutive or gap fields not stable");

  a_next_slot :
  assert property ($past(
      gap && gap_cycle == LAST_GAP_CYCLE && write_back && slot != LAST_SLOT
  ) |-> proc && index == '0 && slot == $past(
      slot
  ) + 1'b1 && block == $past(
      block
  ))
  else $error("slot not followed by the next slot of its block");

  a_block_end :
  assert property ($past(
      gap && gap_cycle == LAST_GAP_CYCLE && !(write_back && slot != LAST_SLOT)
  ) |-> !gap && !(proc && slot != '0))
  else $error("block continues after slot 3");

  a_gap_fields :
  assert property (gap && write_back |-> wb_slot == slot && load_slot == slot + 1'b1 &&
      load_block == ((slot == LAST_SLOT) ? block + 1'b1 : block))
  else $error("write-back or load fields wrong in a gap");

  a_done :
  assert property (done == (gap && write_back && slot == LAST_SLOT && gap_cycle == LAST_GAP_CYCLE))
  else $error("done not in the last gap cycle of slot 3");

  a_done_block :
  assert property (done |-> done_block == block)
  else $error("done names the wrong block");

  // ---- Blocks in order ----
  logic [BLOCK_W-1:0] next_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_block <= '0;
    end else if (proc && slot == '0 && index == '0) begin
      next_block <= block + 1'b1;
    end
  end

  a_block_order :
  assert property (proc && slot == '0 && index == '0 |-> block == next_block)
  else $error("block %0d processed, expected %0d", block, next_block);

  // --------------------------------------------------------------------------
  // Pairs
  // --------------------------------------------------------------------------
  // The pairs of the last two blocks are kept by sample index.
  pa_trk_pair_t accepted_pair;
  pa_trk_pair_t history       [2*BLOCK_PAIRS];

  assign accepted_pair[0].i = adc0_i;
  assign accepted_pair[0].q = adc0_q;
  assign accepted_pair[1].i = adc1_i;
  assign accepted_pair[1].q = adc1_q;

  always_ff @(posedge clk) begin
    if (rst_n && accepted) begin
      history[expected_count[PAIR_W:0]] <= accepted_pair;
    end
  end

  a_pair :
  assert property (proc |-> pair == history[{block[0], index}])
  else $error("pair %0d of block %0d is not the accepted sample", index, block);

  // --------------------------------------------------------------------------
  // Row positions
  // --------------------------------------------------------------------------
  // A row is written in the cycle after its eighth strobe, at the bank and
  // row of that strobe's number, and holds the row's eight accepted pairs.
  logic                         row_due;
  logic         [  COUNT_W-1:0] row_count;
  pa_trk_pair_t [ROW_PAIRS-1:0] expected_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_due   <= 1'b0;
      row_count <= '0;
    end else begin
      row_due <= accepted && expected_count[COLUMN_W-1:0] == '1;
      if (accepted) begin
        row_count <= expected_count;
      end
    end
  end

  always_comb begin
    for (int column = 0; column < ROW_PAIRS; column++) begin
      expected_row[column] = history[{row_count[PAIR_W:COLUMN_W], COLUMN_W'(column)}];
    end
  end

  a_row_write :
  assert property (|bank_write == row_due)
  else $error("row written other than in the cycle after its eighth strobe");

  a_row_position :
  assert property (row_due |-> bank_write[row_count[PAIR_W]] &&
      write_addr == row_count[PAIR_W-1:COLUMN_W])
  else $error("row of sample %0d written at bank or row other than its own", row_count);

  a_row_pairs :
  assert property (row_due |-> write_pairs == expected_row)
  else $error("row of sample %0d does not hold its accepted pairs", row_count);

  // --------------------------------------------------------------------------
  // Bank hazard
  // --------------------------------------------------------------------------
  // A row holds pairs that the lanes still need from its write until slot 3
  // has taken its last pair. It must not be written again in that time, and
  // it is read only then.
  logic [NUM_BANKS-1:0][BANK_ROWS-1:0] needed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      needed <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_write[bank]) begin
          needed[bank][write_addr] <= 1'b1;
        end
      end
      if (proc && slot == LAST_SLOT && index[COLUMN_W-1:0] == '1) begin
        needed[block[0]][index[PAIR_W-1:COLUMN_W]] <= 1'b0;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_write_free :
    assert property (bank_write[bank] |-> !needed[bank][write_addr])
    else $error("bank %0d row %0d written while the lanes still read it", bank, write_addr);

    a_read_needed :
    assert property (bank_read[bank] |-> needed[bank][read_addr])
    else $error("bank %0d row %0d read before it was written", bank, read_addr);
  end

  a_one_bank_write :
  assert property (!(&bank_write))
  else $error("both banks written at once");

  // Every full block is owed NUM_SLOTS x PROC_CYCLES reads of its bank. A
  // bank takes no row of another block while any of them is owed.
  logic [NUM_BANKS-1:0][READS_W-1:0] reads_owed;
  logic [NUM_BANKS-1:0][BLOCK_W-1:0] bank_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_owed <= '0;
      bank_block <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (full_event && expected_count[PAIR_W] == bank[0]) begin
          reads_owed[bank] <= READS_W'(BLOCK_READS);
          bank_block[bank] <= expected_count[COUNT_W-1:PAIR_W];
        end else if (bank_read[bank]) begin
          reads_owed[bank] <= reads_owed[bank] - 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_owed
    a_read_owed :
    assert property (bank_read[bank] |-> reads_owed[bank] != '0)
    else $error("bank %0d read more often than its block needs", bank);

    a_write_after_reads :
    assert property (bank_write[bank] && row_count[COUNT_W-1:PAIR_W] != bank_block[bank] |->
        reads_owed[bank] == '0)
    else $error("bank %0d written while %0d reads of its block are owed", bank, reads_owed[bank]);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  cover_back_to_back :
  cover property (done ##1 (proc && slot == '0 && index == '0));

  cover_idle_between_blocks :
  cover property (done ##1 (!proc && !gap));

  cover_rate_error :
  cover property (rate_error);

  cover_write_in_slot_3 :
  cover property (proc && slot == LAST_SLOT && |bank_write);

endmodule

bind pa_trk_input pa_trk_input_sva u_input_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_valid  (adc_valid),
    .adc0_i     (adc0_i),
    .adc0_q     (adc0_q),
    .adc1_i     (adc1_i),
    .adc1_q     (adc1_q),
    .count      (sched.count),
    .rate_error (sched.rate_error),
    .proc       (sched.proc),
    .slot       (sched.slot),
    .index      (sched.index),
    .block      (sched.block),
    .pair       (sched.pair),
    .gap        (sched.gap),
    .gap_cycle  (sched.gap_cycle),
    .write_back (sched.write_back),
    .wb_slot    (sched.wb_slot),
    .load_slot  (sched.load_slot),
    .load_block (sched.load_block),
    .done       (sched.done),
    .done_block (sched.done_block),
    .bank_read  (bank_read),
    .read_addr  (lead_q.index[PAIR_W-1:COLUMN_W]),
    .bank_write (bank_write),
    .write_addr (row_addr_q),
    .write_pairs(gather_q)
);
