// ============================================================================
// pa_trk_record_sva.sv : record FIFO order, count and lost mask checks
// ============================================================================

module pa_trk_record_sva
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Records in
    input logic                           record_valid,
    input pa_trk_record_t                 record_data,
    input logic           [CHANNEL_W-1:0] record_channel,

    // Host side
    input logic                              head_valid,
    input pa_trk_record_t                    head_data,
    input logic           [ REC_COUNT_W-1:0] count,
    input logic                              pop,
    input logic           [NUM_CHANNELS-1:0] lost,
    input logic           [NUM_CHANNELS-1:0] lost_clear,
    input logic                              overflow,

    // FIFO internals
    input logic accept,
    input logic write_first,
    input logic second_pending
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int ENTRY_W = $clog2(RECORD_DEPTH);
  localparam int RECORD_SPACING = 4;
  localparam int REFILL_BOUND = 3;
  localparam int WAIT_W = 4;

  // Cycles since reset, so that no check looks back into reset
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Reference FIFO
  // --------------------------------------------------------------------------
  pa_trk_record_t                   queue_q       [RECORD_DEPTH];
  logic           [    ENTRY_W-1:0] head_q;
  logic           [    ENTRY_W-1:0] tail_q;
  logic           [REC_COUNT_W-1:0] count_q;
  logic                             room;
  logic                             expect_accept;

  assign room          = (count_q < REC_COUNT_W'(RECORD_DEPTH)) || pop;
  assign expect_accept = record_valid && room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (expect_accept) begin
        queue_q[tail_q] <= record_data;
        tail_q          <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + REC_COUNT_W'(expect_accept) - REC_COUNT_W'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Input contract
  // --------------------------------------------------------------------------
  a_record_spacing :
  assert property (record_valid |=> !record_valid [* RECORD_SPACING - 1])
  else $error("records less than %0d cycles apart", RECORD_SPACING);

  a_pop_with_head :
  assert property (pop |-> head_valid && count_q != '0)
  else $error("pop with no head record");

  // --------------------------------------------------------------------------
  // Writes and count
  // --------------------------------------------------------------------------
  a_accept :
  assert property (accept == expect_accept)
  else $error("record accepted or dropped against the count");

  a_no_write_full :
  assert property (write_first |-> room)
  else $error("record written into a full FIFO");

  a_count :
  assert property (count == count_q)
  else $error("count %0d differs from writes minus pops %0d", count, count_q);

  a_count_range :
  assert property (count <= REC_COUNT_W'(RECORD_DEPTH))
  else $error("count above the FIFO depth");

  a_second_half_written :
  assert property (accept |-> !second_pending)
  else $error("record arrived before the last second half was written");

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------
  a_head_oldest :
  assert property (head_valid |-> count_q != '0 && head_data == queue_q[head_q])
  else $error("head window differs from the oldest record");

  logic [WAIT_W-1:0] refill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_q <= '0;
    end else if (count_q != '0 && !head_valid) begin
      refill_q <= refill_q + 1'b1;
    end else begin
      refill_q <= '0;
    end
  end

  a_refill_bound :
  assert property (count_q != '0 && !head_valid |-> refill_q < WAIT_W'(REFILL_BOUND))
  else $error("head window not loaded within %0d cycles", REFILL_BOUND + 1);

  // --------------------------------------------------------------------------
  // Lost mask
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] dropped;

  assign dropped = (record_valid && !room) ? NUM_CHANNELS'(1) << record_channel : '0;

  a_lost :
  assert property (since_reset_q != '0 |-> lost == (($past(
      lost
  ) & ~$past(
      lost_clear
  )) | $past(
      dropped
  )))
  else $error("lost mask differs from the drops and clears");

  a_overflow :
  assert property (since_reset_q != '0 |-> overflow == $past(record_valid && !room))
  else $error("overflow does not follow a drop");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_pop_when_full :
  cover property (count == REC_COUNT_W'(RECORD_DEPTH) && pop);

  c_record_dropped :
  cover property (record_valid && !room);

endmodule

bind pa_trk_record pa_trk_record_sva u_record_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .record_valid  (records.valid),
    .record_data   (records.data),
    .record_channel(records.channel),
    .head_valid    (head.head_valid),
    .head_data     (head.head),
    .count         (head.count),
    .pop           (head.pop),
    .lost          (head.lost),
    .lost_clear    (head.lost_clear),
    .overflow      (head.overflow),
    .accept        (accept),
    .write_first   (write_first),
    .second_pending(second_pending_q)
);
