// ============================================================================
// pa_trk_record.sv : record FIFO with head window and lost mask
// ============================================================================

module pa_trk_record
  import pa_trk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          pa_trk_rec_if.record  records,
          pa_trk_head_if.record head
);

  localparam int ENTRY_W = $clog2(RECORD_DEPTH);
  localparam int PTR_W = ENTRY_W + 1;
  localparam int HALVES = 2;
  localparam int HALF_WORDS = RECORD_WORDS / HALVES;
  localparam int ROW_W = HALF_WORDS * 32;
  localparam int ROWS = RECORD_DEPTH * HALVES;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int DUE_W = 2;
  localparam logic [DUE_W-1:0] SECOND_DUE = 2'd2;

  typedef logic [ROW_W-1:0] row_t;
  typedef row_t [HALVES-1:0] rows_t;

  rows_t incoming;

  assign incoming = rows_t'(records.data);

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // The RAM holds every record in the FIFO, the head included, and the head
  // window is a copy of the oldest. A pop in the cycle of an arrival makes
  // room for it.
  logic [      PTR_W-1:0] write_ptr_q;
  logic [      PTR_W-1:0] read_ptr_q;
  logic [REC_COUNT_W-1:0] count_q;
  logic                   full;
  logic                   accept;
  logic                   drop;

  assign full   = count_q[ENTRY_W];
  assign accept = records.valid && (!full || head.pop);
  assign drop   = records.valid && !accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (head.pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (accept && !head.pop) begin
        count_q <= count_q + 1'b1;
      end else if (head.pop && !accept) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Second half
  // --------------------------------------------------------------------------
  // The first half of a record is written in its arrival cycle. The second
  // half waits in a buffer for a cycle without a head read, and is forced on
  // the third cycle after arrival, before the next record can come.
  row_t             second_q;
  logic [PTR_W-1:0] second_ptr_q;
  logic             second_held_q;
  logic             second_pending_q;
  logic [DUE_W-1:0] second_age_q;
  logic             second_due;

  assign second_due = second_pending_q && (second_age_q == SECOND_DUE);

  // --------------------------------------------------------------------------
  // Head target
  // --------------------------------------------------------------------------
  // The head record after this cycle's pop, and the halves already loaded
  // for it.
  logic [ PTR_W-1:0] target;
  logic [HALVES-1:0] half_valid_q;
  logic [HALVES-1:0] have;
  logic              target_stored;
  logic              target_arriving;
  logic              second_hit;

  assign target          = head.pop ? read_ptr_q + 1'b1 : read_ptr_q;
  assign have            = head.pop ? '0 : half_valid_q;
  assign target_stored   = write_ptr_q != target;
  assign target_arriving = accept && (write_ptr_q == target);
  assign second_hit      = second_held_q && (second_ptr_q == target);

  // --------------------------------------------------------------------------
  // Head reads
  // --------------------------------------------------------------------------
  logic              reading_q;
  logic              read_half_q;
  logic [HALVES-1:0] in_flight;
  logic              need_first;
  logic              need_second;
  logic              read_request;
  logic              read_half;

  assign in_flight    = reading_q ? (HALVES'(1) << read_half_q) : '0;
  assign need_first   = target_stored && !have[0] && !in_flight[0];
  assign need_second  = target_stored && !have[1] && !in_flight[1] && !second_hit;
  assign read_request = need_first || need_second;
  assign read_half    = !need_first;

  // --------------------------------------------------------------------------
  // RAM port
  // --------------------------------------------------------------------------
  logic                  write_first;
  logic                  write_second;
  logic                  read;
  logic                  ram_enable;
  logic [ROW_ADDR_W-1:0] ram_addr;
  row_t                  ram_wdata;
  row_t                  ram_rdata;

  assign write_first  = accept;
  assign write_second = !write_first && second_pending_q && (second_due || !read_request);
  assign read         = !write_first && !second_due && read_request;
  assign ram_enable   = write_first || write_second || read;

  always_comb begin
    if (write_first) begin
      ram_addr  = {write_ptr_q[ENTRY_W-1:0], 1'b0};
      ram_wdata = incoming[0];
    end else if (write_second) begin
      ram_addr  = {second_ptr_q[ENTRY_W-1:0], 1'b1};
      ram_wdata = second_q;
    end else begin
      ram_addr  = {target[ENTRY_W-1:0], read_half};
      ram_wdata = second_q;
    end
  end

  pa_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (write_first || write_second),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_held_q    <= 1'b0;
      second_pending_q <= 1'b0;
      second_age_q     <= '0;
      second_ptr_q     <= '0;
      reading_q        <= 1'b0;
      read_half_q      <= 1'b0;
    end else begin
      if (accept) begin
        second_held_q    <= 1'b1;
        second_pending_q <= 1'b1;
        second_age_q     <= '0;
        second_ptr_q     <= write_ptr_q;
      end else if (write_second) begin
        second_pending_q <= 1'b0;
      end else if (second_pending_q) begin
        second_age_q <= second_age_q + 1'b1;
      end
      reading_q   <= read;
      read_half_q <= read_half;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      second_q <= incoming[1];
    end
  end

  // --------------------------------------------------------------------------
  // Head window
  // --------------------------------------------------------------------------
  // A half comes from the arriving record, from the second-half buffer or
  // from the read issued in the cycle before.
  rows_t              window_q;
  logic  [HALVES-1:0] load;

  assign load[0] = target_arriving || (reading_q && !read_half_q);
  assign load[1] = (second_hit && !have[1]) || (reading_q && read_half_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid_q <= '0;
    end else begin
      half_valid_q <= have | load;
    end
  end

  always_ff @(posedge clk) begin
    if (load[0]) begin
      window_q[0] <= target_arriving ? incoming[0] : ram_rdata;
    end
    if (load[1]) begin
      window_q[1] <= reading_q && read_half_q ? ram_rdata : second_q;
    end
  end

  // --------------------------------------------------------------------------
  // Lost mask
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] lost_q;
  logic                    overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q     <= '0;
      overflow_q <= 1'b0;
    end else begin
      lost_q     <= (lost_q & ~head.lost_clear) | (drop ? NUM_CHANNELS'(1) << records.channel : '0);
      overflow_q <= drop;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign head.head_valid = &half_valid_q;
  assign head.head       = pa_trk_record_t'(window_q);
  assign head.count      = count_q;
  assign head.lost       = lost_q;
  assign head.overflow   = overflow_q;

endmodule
