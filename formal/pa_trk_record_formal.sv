// ============================================================================
// pa_trk_record_formal.sv : order, loss and head proof of the record FIFO
// ============================================================================

module pa_trk_record_formal
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Records in
    input logic                           record_valid,
    input pa_trk_record_t                 record_data,
    input logic           [CHANNEL_W-1:0] record_channel,

    // Host side
    input logic                    pop,
    input logic [NUM_CHANNELS-1:0] lost_clear,
    input logic                    pick
);

  localparam int ENTRY_W = $clog2(RECORD_DEPTH);
  localparam int PTR_W = ENTRY_W + 1;
  localparam int ROW_W = RECORD_WORDS * 16;
  localparam int RECORD_SPACING = 4;
  localparam int SPACING_W = 2;
  localparam int REFILL_BOUND = 3;
  localparam int REFILL_W = 3;

  typedef logic [ROW_W-1:0] row_t;
  typedef row_t [1:0] rows_t;

  pa_trk_rec_if records ();
  pa_trk_head_if head ();

  assign records.valid   = record_valid;
  assign records.data    = record_data;
  assign records.channel = record_channel;
  assign head.pop        = pop;
  assign head.lost_clear = lost_clear;

  pa_trk_record u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .records(records),
      .head   (head)
  );

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Combiner and host obligations
  // --------------------------------------------------------------------------
  // Records come at most once in four cycles, and the host pops only a head
  // that is shown.
  logic [SPACING_W-1:0] since_record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_record_q <= '1;
    end else if (record_valid) begin
      since_record_q <= '0;
    end else if (since_record_q != '1) begin
      since_record_q <= since_record_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (record_valid) assume (since_record_q == SPACING_W'(RECORD_SPACING - 1));
      if (pop) assume (head.head_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Reference count and lost mask
  // --------------------------------------------------------------------------
  logic [ REC_COUNT_W-1:0] level_q;
  logic                    room;
  logic                    expect_accept;
  logic [NUM_CHANNELS-1:0] dropped;
  logic [NUM_CHANNELS-1:0] lost_q;
  logic                    overflow_q;

  assign room          = level_q < REC_COUNT_W'(RECORD_DEPTH) || pop;
  assign expect_accept = record_valid && room;
  assign dropped       = (record_valid && !room) ? NUM_CHANNELS'(1) << record_channel : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q    <= '0;
      lost_q     <= '0;
      overflow_q <= 1'b0;
    end else begin
      level_q    <= level_q + REC_COUNT_W'(expect_accept) - REC_COUNT_W'(pop);
      lost_q     <= (lost_q & ~lost_clear) | dropped;
      overflow_q <= record_valid && !room;
    end
  end

  // --------------------------------------------------------------------------
  // Tracked record
  // --------------------------------------------------------------------------
  // One accepted record, chosen freely among those that land in the entry
  // that the macro model keeps, is followed until it is popped.
  logic  [    ENTRY_W-1:0] watch;
  logic                    tracked_q;
  logic  [REC_COUNT_W-1:0] ahead_q;
  rows_t                   tracked_data_q;

  assign watch = u_fifo.u_ram.g_macros.g_row[0].g_slice[0].g_wide.u_macro.watch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (tracked_q) begin
      if (pop && ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (expect_accept && pick && u_fifo.write_ptr_q[ENTRY_W-1:0] == watch) begin
      tracked_q      <= 1'b1;
      ahead_q        <= level_q - REC_COUNT_W'(pop);
      tracked_data_q <= rows_t'(record_data);
    end
  end

  // --------------------------------------------------------------------------
  // Head refill
  // --------------------------------------------------------------------------
  logic [REFILL_W-1:0] refill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_q <= '0;
    end else if (level_q != '0 && !head.head_valid) begin
      refill_q <= refill_q + 1'b1;
    end else begin
      refill_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------
  // A record is dropped only when it finds the FIFO full without a pop, and
  // then only into LOST and the overflow flag. The tracked record is shown
  // in the head window once every record accepted before it has been popped,
  // and the window is loaded within REFILL_BOUND cycles of a pop.
  always_comb begin
    if (rst_n) begin
      assert (u_fifo.accept == expect_accept);
      assert (head.count == level_q);
      assert (level_q <= REC_COUNT_W'(RECORD_DEPTH));
      assert (head.lost == lost_q);
      assert (head.overflow == overflow_q);
      if (head.head_valid) assert (level_q != '0);
      if (tracked_q && ahead_q == '0 && head.head_valid) assert (head.head == tracked_data_q);
      if (level_q != '0 && !head.head_valid) assert (refill_q < REFILL_W'(REFILL_BOUND));
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] tracked_ptr;
  logic [PTR_W-1:0] second_ptr;
  logic             second_held;
  logic             second_pending;
  logic [      1:0] half_valid;
  logic             reading;
  logic             read_half;
  logic             macro_read;
  logic             macro_read_half;
  row_t             macro_row       [2];

  assign write_ptr       = u_fifo.write_ptr_q;
  assign read_ptr        = u_fifo.read_ptr_q;
  assign tracked_ptr     = read_ptr + PTR_W'(ahead_q);
  assign second_ptr      = u_fifo.second_ptr_q;
  assign second_held     = u_fifo.second_held_q;
  assign second_pending  = u_fifo.second_pending_q;
  assign half_valid      = u_fifo.half_valid_q;
  assign reading         = u_fifo.reading_q;
  assign read_half       = u_fifo.read_half_q;
  assign macro_read      = u_fifo.u_ram.g_macros.g_row[0].g_slice[0].g_wide.u_macro.read_q;
  assign macro_read_half = u_fifo.u_ram.g_macros.g_row[0].g_slice[0].g_wide.u_macro.read_half_q;
  assign macro_row       = u_fifo.u_ram.g_macros.g_row[0].g_slice[0].g_wide.u_macro.row_q;

  always_comb begin
    if (rst_n) begin
      // Pointers and the second-half buffer
      assert (u_fifo.count_q == level_q);
      assert (write_ptr - read_ptr == PTR_W'(level_q));
      if (second_held) assert (second_ptr == write_ptr - 1'b1);
      if (second_pending) begin
        assert (second_held);
        assert (u_fifo.second_age_q <= 2'd2);
        assert (since_record_q == u_fifo.second_age_q);
        if (u_fifo.second_age_q != '0) assert (reading);
      end

      // Tracked record in the RAM and the buffer
      if (tracked_q) begin
        assert (ahead_q < level_q);
        assert (tracked_ptr[ENTRY_W-1:0] == watch);
        assert (macro_row[0] == tracked_data_q[0]);
        if (!(second_pending && second_ptr == tracked_ptr))
          assert (macro_row[1] == tracked_data_q[1]);
        if (second_held && second_ptr == tracked_ptr) assert (u_fifo.second_q == tracked_data_q[1]);
      end

      // Head window and reads in flight
      if (half_valid != '0) assert (level_q != '0);
      if (tracked_q && ahead_q == '0) begin
        if (half_valid[0]) assert (u_fifo.window_q[0] == tracked_data_q[0]);
        if (half_valid[1]) assert (u_fifo.window_q[1] == tracked_data_q[1]);
      end
      if (reading) begin
        assert (level_q != '0);
        assert (!half_valid[read_half]);
        assert (macro_read == (read_ptr[ENTRY_W-1:0] == watch));
        assert (macro_read_half == read_half);
        if (read_half) assert (!(second_held && second_ptr == read_ptr));
      end
    end
  end

endmodule
