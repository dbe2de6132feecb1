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

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [PASS_W-1:0]  pass;
    logic [TAG_W-1:0]   tag;
    logic               aborted;
    logic               overrun;
    logic [NPART_W-1:0] npart;
  } entry_t;

  // ---- Order of descriptors ----
  entry_t                    order_queue   [QUEUE_DEPTH];
  logic   [ QUEUE_PTR_W-1:0] order_head;
  logic   [ QUEUE_PTR_W-1:0] order_tail;
  logic   [   QUEUE_PTR_W:0] held;

  // ---- Intervals that still owe reads ----
  logic   [     NPART_W-1:0] read_queue    [QUEUE_DEPTH];
  logic   [ QUEUE_PTR_W-1:0] read_head;
  logic   [ QUEUE_PTR_W-1:0] read_tail;
  logic   [   QUEUE_PTR_W:0] owing;
  logic   [READ_COUNT_W-1:0] reads_done;
  logic   [READ_COUNT_W-1:0] reads_needed;
  logic                      read_finished;
  logic                      discarded;
  entry_t                    push_entry;

  assign reads_needed  = READ_COUNT_W'(read_queue[read_head]) << HYP_W;
  assign read_finished = read_request && (owing != '0) && (reads_done + 1'b1 == reads_needed);

  always_comb begin
    push_entry.seq     = desc.rec.seq;
    push_entry.pass    = desc.rec.pass;
    push_entry.tag     = desc.rec.tag;
    push_entry.aborted = desc.rec.aborted;
    push_entry.overrun = desc.flags.overrun || discarded || (row_valid && owing != '0);
    push_entry.npart   = desc.cfg.npart;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
      held       <= '0;
      read_head  <= '0;
      read_tail  <= '0;
      owing      <= '0;
      reads_done <= '0;
      discarded  <= 1'b0;
    end else begin
      if (desc_valid) begin
        order_queue[order_tail] <= push_entry;
        order_tail              <= order_tail + 1'b1;
        discarded               <= 1'b0;
      end else if (row_valid && owing != '0) begin
        discarded <= 1'b1;
      end
      if (out_desc_valid) begin
        order_head <= order_head + 1'b1;
      end
      held <= held + (QUEUE_PTR_W + 1)'(desc_valid) - (QUEUE_PTR_W + 1)'(out_desc_valid);

      if (desc_valid && !desc.rec.aborted) begin
        read_queue[read_tail] <= desc.cfg.npart;
        read_tail             <= read_tail + 1'b1;
      end
      if (read_finished) begin
        read_head  <= read_head + 1'b1;
        reads_done <= '0;
      end else if (read_request) begin
        reads_done <= reads_done + 1'b1;
      end
      owing <= owing + (QUEUE_PTR_W + 1)'(desc_valid && !desc.rec.aborted)
               - (QUEUE_PTR_W + 1)'(read_finished);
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
      interval_open <= !out_desc.rec.aborted;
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
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> held < DESC_FIFO_DEPTH)
  else $error("descriptor FIFO overflow");

  a_out_desc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> held != '0
                         && out_desc.rec.seq == order_queue[order_head].seq
                         && out_desc.rec.pass == order_queue[order_head].pass
                         && out_desc.rec.tag == order_queue[order_head].tag
                         && out_desc.rec.aborted == order_queue[order_head].aborted
                         && out_desc.cfg.npart == order_queue[order_head].npart)
  else $error("interval descriptor out of order");

  a_overrun_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid && order_queue[order_head].overrun |-> out_desc.flags.overrun)
  else $error("discarded row not flagged as overrun");

  // ---- Coherent RAM guard ----
  a_row_not_written_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && owing != '0 |=> !write_request)
  else $error("row written while an interval still owes reads");

  a_write_from_row :
  assert property (@(posedge clk) disable iff (!rst_n) write_request |-> $past(row_valid))
  else $error("RAM write without a row");

  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_request |-> owing != '0
                       && NPART_W'(read_addr[PART_W+FOLD_W-1:FOLD_W]) < read_queue[read_head])
  else $error("RAM read outside an owed interval");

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
    .out_desc_valid(spectrum.desc_valid),
    .out_desc      (spectrum.desc),
    .point_valid   (spectrum.point_valid),
    .point_hyp     (spectrum.point_hyp),
    .point_bin     (spectrum.point_bin)
);
