// ============================================================================
// pa_fft_sva.sv : checker for the coherent RAM guard and FFT output
// ============================================================================

module pa_fft_sva
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dumps
    input logic     row_valid,
    input logic     desc_valid,
    input pa_desc_t desc,

    // Coherent RAM
    input logic                     write_request,
    input logic [PART_W+FOLD_W-1:0] write_addr,
    input logic                     read_request,
    input logic [PART_W+FOLD_W-1:0] read_addr,
    input logic [              3:0] read_slice,

    // FFT output
    input logic                 out_desc_valid,
    input pa_desc_t             out_desc,
    input logic                 point_valid,
    input logic     [HYP_W-1:0] point_hyp,
    input logic     [BIN_W-1:0] point_bin
);

  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int READ_COUNT_W = HYP_W + PART_W + 1;
  localparam int POINT_COUNT_W = HYP_W + BIN_W + 1;
  localparam int POINTS = NUM_HYP * NUM_BINS;
  localparam int HELD_LIMIT = RESULT_DEPTH + 1;
  localparam int SETTLE_CYCLES = NUM_BINS + 4;

  // ---- Dropped rows and overrun of the pass ----
  // A row is dropped when no write follows it. A descriptor is overrun when
  // a row was dropped since the previous one or, past the first interval,
  // when the pass was already overrun. An overrun middle interval is
  // absorbed, and an overrun last interval passes unread.
  logic     row_valid_q;
  logic     drop_seen;
  logic     drop_sticky;
  logic     pass_overrun;
  logic     desc_overrun;
  logic     desc_final;
  logic     accepted;
  logic     skipped;
  pa_desc_t push_entry;

  assign drop_seen = row_valid_q && !write_request;
  assign desc_overrun = desc.flags.overrun || drop_sticky || drop_seen || (!desc.first_int && pass_overrun);
  assign desc_final = desc.last_int || desc.rec.aborted;
  assign accepted = desc_valid && (desc_final || !desc_overrun);
  assign skipped = desc.rec.aborted || desc_overrun;

  always_comb begin
    push_entry               = desc;
    push_entry.flags.overrun = desc_overrun;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q  <= 1'b0;
      drop_sticky  <= 1'b0;
      pass_overrun <= 1'b0;
    end else begin
      row_valid_q <= row_valid;
      if (desc_valid) begin
        drop_sticky  <= 1'b0;
        pass_overrun <= desc_overrun;
      end else if (drop_seen) begin
        drop_sticky <= 1'b1;
      end
    end
  end

  // ---- Order of descriptors ----
  pa_desc_t                    order_queue   [QUEUE_DEPTH];
  logic     [ QUEUE_PTR_W-1:0] order_head;
  logic     [ QUEUE_PTR_W-1:0] order_tail;
  logic     [   QUEUE_PTR_W:0] held;
  logic     [   QUEUE_PTR_W:0] occupancy;

  // ---- Intervals that still owe reads ----
  logic     [     NPART_W-1:0] read_queue    [QUEUE_DEPTH];
  logic     [ QUEUE_PTR_W-1:0] read_head;
  logic     [ QUEUE_PTR_W-1:0] read_tail;
  logic     [   QUEUE_PTR_W:0] owing;
  logic     [READ_COUNT_W-1:0] reads_done;
  logic     [READ_COUNT_W-1:0] reads_needed;
  logic                        read_finished;
  logic     [     NPART_W-1:0] expected_part;
  logic     [       HYP_W-1:0] expected_hyp;
  logic     [             4:0] settle;

  // The reader frees an entry one cycle before its descriptor leaves
  assign occupancy     = held - (QUEUE_PTR_W + 1)'(out_desc_valid);
  assign reads_needed  = READ_COUNT_W'(read_queue[read_head]) << HYP_W;
  assign read_finished = read_request && (owing != '0) && (reads_done + 1'b1 == reads_needed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head    <= '0;
      order_tail    <= '0;
      held          <= '0;
      read_head     <= '0;
      read_tail     <= '0;
      owing         <= '0;
      reads_done    <= '0;
      expected_part <= '0;
      expected_hyp  <= '0;
      settle        <= '0;
    end else begin
      if (accepted) begin
        order_queue[order_tail] <= push_entry;
        order_tail              <= order_tail + 1'b1;
      end
      if (out_desc_valid) begin
        order_head <= order_head + 1'b1;
      end
      held <= held + (QUEUE_PTR_W + 1)'(accepted) - (QUEUE_PTR_W + 1)'(out_desc_valid);

      if (accepted && !skipped) begin
        read_queue[read_tail] <= desc.cfg.npart;
        read_tail             <= read_tail + 1'b1;
      end
      if (read_finished) begin
        read_head     <= read_head + 1'b1;
        reads_done    <= '0;
        expected_part <= '0;
        expected_hyp  <= '0;
      end else if (read_request) begin
        reads_done <= reads_done + 1'b1;
        if (expected_part == read_queue[read_head] - 1'b1) begin
          expected_part <= '0;
          expected_hyp  <= expected_hyp + 1'b1;
        end else begin
          expected_part <= expected_part + 1'b1;
        end
      end
      owing <= owing + (QUEUE_PTR_W + 1)'(accepted && !skipped) - (QUEUE_PTR_W + 1)'(read_finished);

      // Cycles since the reader last had work
      if (owing != '0 || accepted) begin
        settle <= '0;
      end else if (settle != 5'(SETTLE_CYCLES)) begin
        settle <= settle + 1'b1;
      end
    end
  end

  // ---- Points of the current interval ----
  logic                     interval_open;
  logic [POINT_COUNT_W-1:0] points;
  logic [     NUM_BINS-1:0] bins_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_open <= 1'b0;
      points        <= '0;
      bins_seen     <= '0;
    end else if (out_desc_valid) begin
      interval_open <= !(out_desc.rec.aborted || out_desc.flags.overrun);
      points        <= '0;
      bins_seen     <= '0;
    end else if (point_valid) begin
      points <= points + 1'b1;
      bins_seen <= (points[BIN_W-1:0] == BIN_W'(NUM_BINS - 1)) ? '0 : (bins_seen | (NUM_BINS'(1) << point_bin));
    end
  end

  // ---- Rows written since reset ----
  logic [NUM_FOLDS*MAX_PARTIALS-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (write_request) begin
      written[write_addr] <= 1'b1;
    end
  end

  // ---- Descriptor FIFO ----
  // At most one interval that will be read waits at a time, and every other
  // held descriptor ends a pass and owns a result entry.
  a_row_desc_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_valid && desc_valid))
  else $error("row and descriptor in one cycle");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= (QUEUE_PTR_W + 1)'(HELD_LIMIT))
  else $error("descriptor FIFO holds %0d entries", occupancy);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= (QUEUE_PTR_W + 1)'(DESC_FIFO_DEPTH))
  else $error("descriptor FIFO of %0d entries holds %0d", DESC_FIFO_DEPTH, occupancy);

  // A push into a full FIFO must meet the release of its oldest entry, which
  // leaves the core one cycle later.
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && occupancy == (QUEUE_PTR_W + 1)'(DESC_FIFO_DEPTH) |=> out_desc_valid)
  else $error("descriptor pushed into a full FIFO");

  a_one_interval_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owing <= 1)
  else $error("%0d intervals owe reads", owing);

  a_out_desc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> held != '0 && out_desc == order_queue[order_head])
  else $error("interval descriptor %p, expected %p", out_desc, order_queue[order_head]);

  // ---- Coherent RAM guard ----
  // An interval owes reads from the cycle after its descriptor to the cycle
  // of its last read, so a write in the cycle after that read is legal.
  a_row_not_written_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) write_request |-> owing == '0)
  else $error("row written while an interval still owes reads");

  a_write_from_row :
  assert property (@(posedge clk) disable iff (!rst_n) write_request |-> $past(row_valid))
  else $error("RAM write without a row");

  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_request |-> owing != '0
                       && NPART_W'(read_addr[PART_W+FOLD_W-1:FOLD_W]) < read_queue[read_head])
  else $error("RAM read outside an owed interval");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_request |-> read_addr == {expected_part[PART_W-1:0], expected_hyp[HYP_W-1-:FOLD_W]}
                       && read_slice == 4'(1) << expected_hyp[LANE_W-1-:2])
  else
    $error(
        "read of part %0d row %0d, expected part %0d of hypothesis %0d",
        read_addr[PART_W+FOLD_W-1:FOLD_W],
        read_addr,
        expected_part,
        expected_hyp
    );

  a_row_kept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !desc_valid && owing == '0 && settle == 5'(SETTLE_CYCLES) |=> write_request)
  else $error("row dropped with no interval to read");

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_request |-> written[read_addr])
  else $error("read of a row not written since reset");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_request && write_request))
  else $error("read and write of the coherent RAM in one cycle");

  // ---- FFT output ----
  a_desc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_desc_valid && point_valid))
  else $error("descriptor and point in one cycle");

  a_points_per_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid && interval_open |-> points == POINT_COUNT_W'(POINTS))
  else $error("interval ended with %0d points", points);

  a_point_in_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      point_valid |-> interval_open && points < POINT_COUNT_W'(POINTS))
  else $error("point outside an interval");

  a_hyp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      point_valid |-> point_hyp == points[BIN_W+:HYP_W])
  else $error("hypothesis out of order");

  a_bins_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) point_valid |-> !bins_seen[point_bin])
  else $error("bin repeated within a hypothesis");

  a_hyp_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      interval_open && points[BIN_W-1:0] != '0 && !out_desc_valid |-> point_valid)
  else $error("points of a hypothesis not contiguous");

endmodule

bind pa_fft pa_fft_sva u_fft_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .row_valid     (dump.row_valid),
    .desc_valid    (dump.desc_valid),
    .desc          (dump.desc),
    .write_request (write_request),
    .write_addr    (write_addr),
    .read_request  (read_request),
    .read_addr     (read_addr),
    .read_slice    (read_slice),
    .out_desc_valid(spectrum.desc_valid),
    .out_desc      (spectrum.desc),
    .point_valid   (spectrum.point_valid),
    .point_hyp     (spectrum.point_hyp),
    .point_bin     (spectrum.point_bin)
);
