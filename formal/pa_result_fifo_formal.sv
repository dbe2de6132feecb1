// ============================================================================
// pa_result_fifo_formal.sv : job order and no-loss proof of the result FIFO
// ============================================================================

module pa_result_fifo_formal
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic        alloc,
    input pa_passrec_t alloc_rec,
    input pa_flags_t   alloc_flags,
    input logic        alloc_complete,

    // Scan results
    input logic                     fill,
    input logic     [          2:0] fill_slot,
    input logic     [          2:0] fill_npeaks,
    input pa_peak_t [NUM_PEAKS-1:0] fill_peaks,
    input logic     [  NOISE_W-1:0] fill_noise,
    input logic                     fill_nc_sat,

    // Host
    input logic pop,
    input logic pick
);

  localparam int PTR_W = $clog2(RESULT_DEPTH);
  localparam int LEVEL_W = PTR_W + 1;

  logic       [PTR_W-1:0] alloc_slot;
  logic                   head_valid;
  pa_report_t             head;
  logic       [      3:0] count;
  logic                   written;
  logic                   written_last;

  pa_result_fifo u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (alloc),
      .alloc_rec     (alloc_rec),
      .alloc_flags   (alloc_flags),
      .alloc_complete(alloc_complete),
      .alloc_slot    (alloc_slot),
      .fill          (fill),
      .fill_slot     (fill_slot),
      .fill_npeaks   (fill_npeaks),
      .fill_peaks    (fill_peaks),
      .fill_noise    (fill_noise),
      .fill_nc_sat   (fill_nc_sat),
      .pop           (pop),
      .head_valid    (head_valid),
      .head          (head),
      .count         (count),
      .written       (written),
      .written_last  (written_last)
  );

  // ---- Reset in the first cycle ----
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // ---- Reference allocation ----
  // Slots are handed out in order. A slot waits for its fill unless it was
  // complete at allocation.
  logic [     LEVEL_W-1:0] allocated;
  logic [       PTR_W-1:0] next_slot;
  logic [RESULT_DEPTH-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      next_slot <= '0;
      waiting   <= '0;
    end else begin
      allocated <= allocated + LEVEL_W'(alloc) - LEVEL_W'(pop);
      if (alloc) begin
        next_slot <= next_slot + 1'b1;
      end
      for (int i = 0; i < RESULT_DEPTH; i++) begin
        if (alloc && next_slot == PTR_W'(i)) begin
          waiting[i] <= !alloc_complete;
        end else if (fill && fill_slot == PTR_W'(i)) begin
          waiting[i] <= 1'b0;
        end
      end
    end
  end

  // ---- Obligations of the scan and the host ----
  // Reservation keeps allocations within the depth, the host pops only a
  // valid head, and a scan fills only the slot that it was given.
  always_comb begin
    if (rst_n) begin
      if (alloc) assume (allocated < LEVEL_W'(RESULT_DEPTH) || pop);
      if (pop) assume (head_valid);
      if (fill) assume (waiting[fill_slot]);
    end
  end

  // ---- Tracked report ----
  // One allocation, chosen freely, is followed until it is popped.
  logic                     tracked;
  logic       [LEVEL_W-1:0] ahead;
  logic       [  PTR_W-1:0] tracked_slot;
  logic                     tracked_complete;
  logic                     tracked_settled;
  pa_report_t               tracked_report;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked          <= 1'b0;
      ahead            <= '0;
      tracked_complete <= 1'b0;
      tracked_settled  <= 1'b0;
    end else if (tracked) begin
      if (pop && ahead == '0) begin
        tracked <= 1'b0;
      end else if (pop) begin
        ahead <= ahead - 1'b1;
      end
      if (fill && fill_slot == tracked_slot) begin
        tracked_complete            <= 1'b1;
        tracked_report.npeaks       <= fill_npeaks;
        tracked_report.peaks        <= fill_peaks;
        tracked_report.noise        <= fill_noise;
        tracked_report.flags.nc_sat <= tracked_report.flags.nc_sat | fill_nc_sat;
      end
      tracked_settled <= tracked_complete;
    end else if (alloc && pick) begin
      tracked               <= 1'b1;
      ahead                 <= allocated - LEVEL_W'(pop);
      tracked_slot          <= next_slot;
      tracked_complete      <= alloc_complete;
      tracked_settled       <= 1'b0;
      tracked_report.rec    <= alloc_rec;
      tracked_report.flags  <= alloc_flags;
      tracked_report.npeaks <= '0;
      tracked_report.peaks  <= '0;
      tracked_report.noise  <= '0;
    end
  end

  // ---- Proved properties ----
  // The report leaves after exactly the reports allocated before it, with
  // its own contents and NC_SAT also set by its scan. It is never visible before it is complete, and it
  // becomes visible in the cycle after it settles at the head.
  always_comb begin
    if (rst_n) begin
      assert (alloc_slot == next_slot);
      assert (count <= 4'(allocated));
      assert (head_valid == (count != '0));
      if (tracked) assert (ahead < allocated);
      if (tracked && ahead == '0 && !tracked_complete) assert (!head_valid);
      if (tracked && ahead == '0 && tracked_settled) assert (head_valid);
      if (tracked && ahead == '0 && head_valid) assert (head == tracked_report);
    end
  end

  // ---- Induction helpers ----
  logic [LEVEL_W-1:0] committed;

  assign committed = u_fifo.commit_ptr_q - u_fifo.read_ptr_q;

  always_comb begin
    if (rst_n) begin
      assert (u_fifo.alloc_ptr_q - u_fifo.read_ptr_q == allocated);
      assert (allocated <= LEVEL_W'(RESULT_DEPTH));
      assert (committed <= allocated);
      assert (u_fifo.alloc_ptr_q[PTR_W-1:0] == next_slot);
      if (tracked) begin
        assert (tracked_slot == u_fifo.read_ptr_q[PTR_W-1:0] + PTR_W'(ahead));
        assert (waiting[tracked_slot] == !tracked_complete);
        assert (u_fifo.entry_q[tracked_slot] == tracked_report);
        if (tracked_settled) assert (tracked_complete);
      end
    end
  end

  for (genvar i = 0; i < RESULT_DEPTH; i++) begin : g_slot
    logic [PTR_W-1:0] offset;
    logic             in_window;
    logic             in_commit;

    assign offset    = PTR_W'(i) - u_fifo.read_ptr_q[PTR_W-1:0];
    assign in_window = {1'b0, offset} < allocated;
    assign in_commit = {1'b0, offset} < committed;

    always_comb begin
      if (rst_n) begin
        if (waiting[i]) assert (in_window && !in_commit && !u_fifo.complete_q[i]);
        if (in_window && !waiting[i]) assert (u_fifo.complete_q[i]);
      end
    end
  end

endmodule
