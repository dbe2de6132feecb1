// ============================================================================
// pa_fft_reader_formal.sv : coherent RAM guard and descriptor FIFO proofs
// ============================================================================

module pa_fft_reader_formal
  import pa_pkg::*;
#(
    parameter bit CHECK_ORDER = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Dumps
    input logic                      row_valid,
    input logic     [    PART_W-1:0] row_part,
    input logic     [    FOLD_W-1:0] row_fold,
    input logic     [DUMP_ROW_W-1:0] row_data,
    input logic                      desc_valid,
    input pa_desc_t                  desc,

    // Coherent RAM read data
    input logic [DUMP_ROW_W-1:0] read_data,

    // A report that ends a pass leaves the result FIFO
    input logic report_leave,

    // Tracked descriptor
    input logic pick
);

  localparam int ROW_ADDR_W = PART_W + FOLD_W;
  localparam int RAM_SLICES = 4;
  localparam int DESC_DEPTH = DESC_FIFO_DEPTH;
  localparam int FIFO_PTR_W = $clog2(DESC_DEPTH);
  localparam int COUNT_W = FIFO_PTR_W + 1;
  localparam int RELEASE_DELAY = 20;
  localparam int HELD_LIMIT = RESULT_DEPTH + 1;
  localparam int HYP_SLOT_START = NUM_BINS - 4;

  // Slot kinds of the reader
  localparam logic [1:0] SLOT_IDLE = 2'd0;
  localparam logic [1:0] SLOT_DESC = 2'd1;
  localparam logic [1:0] SLOT_HYP = 2'd2;
  localparam logic [1:0] SLOT_UNUSED = 2'd3;

  // Distance from b to a around the FIFO
  function automatic logic [COUNT_W-1:0] distance(input logic [FIFO_PTR_W-1:0] a,
                                                  input logic [FIFO_PTR_W-1:0] b);
    return (a >= b) ? COUNT_W'(a - b) : COUNT_W'(a) + COUNT_W'(DESC_DEPTH) - COUNT_W'(b);
  endfunction

  // Entry n places after a pointer, for n below the depth
  function automatic logic [FIFO_PTR_W-1:0] advance(input logic [FIFO_PTR_W-1:0] pointer,
                                                    input logic [COUNT_W-1:0] places);
    logic [COUNT_W-1:0] sum;
    sum = COUNT_W'(pointer) + places;
    return FIFO_PTR_W'((sum >= COUNT_W'(DESC_DEPTH)) ? sum - COUNT_W'(DESC_DEPTH) : sum);
  endfunction

  // ---- Reader ----
  pa_dump_if dump ();

  assign dump.row_valid  = row_valid;
  assign dump.row_part   = row_part;
  assign dump.row_fold   = row_fold;
  assign dump.row_data   = row_data;
  assign dump.desc_valid = desc_valid;
  assign dump.desc       = desc;

  logic                         write_request;
  logic        [ROW_ADDR_W-1:0] write_addr;
  logic        [DUMP_ROW_W-1:0] write_data;
  logic                         read_request;
  logic        [ROW_ADDR_W-1:0] read_addr;
  logic        [RAM_SLICES-1:0] read_slice;
  logic                         point_valid;
  logic                         point_marker;
  logic        [     BIN_W-1:0] point_position;
  logic signed [    DUMP_W-1:0] point_re;
  logic signed [    DUMP_W-1:0] point_im;
  logic                         release_desc;
  pa_desc_t                     released_desc;

  pa_fft_reader u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .dump          (dump),
      .write_request (write_request),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .read_request  (read_request),
      .read_addr     (read_addr),
      .read_slice    (read_slice),
      .read_data     (read_data),
      .point_valid   (point_valid),
      .point_marker  (point_marker),
      .point_position(point_position),
      .point_re      (point_re),
      .point_im      (point_im),
      .release_desc  (release_desc),
      .released_desc (released_desc)
  );

  // ---- Release after the core ----
  // The descriptor leaves when its marker comes out of the FFT core, 20
  // cycles after the reader sends it, as in pa_fft.
  logic [RELEASE_DELAY-1:0] marker_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_line <= '0;
    end else begin
      marker_line <= {marker_line[RELEASE_DELAY-2:0], point_marker};
    end
  end

  assign release_desc = marker_line[RELEASE_DELAY-1];

  // ---- Reset in the first cycle ----
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // ---- Rows dropped and overrun of the pass ----
  // A row is seen as dropped when no write follows it. A descriptor is
  // overrun when a row was dropped since the previous one or, past the first
  // interval of its pass, when the pass was overrun. An overrun middle
  // interval is absorbed, and every other descriptor is accepted. Aborted
  // and overrun descriptors are skipped, with no reads.
  logic row_valid_q;
  logic drop_seen;
  logic drop_sticky;
  logic pass_overrun;
  logic row_since_desc;
  logic expected_overrun;
  logic desc_final;
  logic accepted;
  logic skipped;

  assign drop_seen = row_valid_q && !write_request;
  assign expected_overrun = desc.flags.overrun || drop_sticky || drop_seen
                            || (!desc.first_int && pass_overrun);
  assign desc_final = desc.last_int || desc.rec.aborted;
  assign accepted = desc_valid && (desc_final || !expected_overrun);
  assign skipped = desc.rec.aborted || expected_overrun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_sticky    <= 1'b0;
      pass_overrun   <= 1'b0;
      row_since_desc <= 1'b0;
    end else if (desc_valid) begin
      drop_sticky    <= 1'b0;
      pass_overrun   <= expected_overrun;
      row_since_desc <= 1'b0;
    end else begin
      if (drop_seen) drop_sticky <= 1'b1;
      if (row_valid) row_since_desc <= 1'b1;
    end
  end

  // ---- Filter obligations ----
  // A descriptor never shares a cycle with a row, P lies within the
  // specification's range, and an interval that is not aborted follows at
  // least one of its rows. Every descriptor that ends a pass, the last
  // interval or an abort, owns a result entry from its arrival until its
  // report leaves the result FIFO, and there are eight entries. A report
  // leaves only after its descriptor has left the reader.
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] outstanding;
  logic [COUNT_W-1:0] final_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      outstanding <= '0;
    end else begin
      held        <= held + COUNT_W'(accepted) - COUNT_W'(release_desc);
      outstanding <= outstanding + COUNT_W'(desc_valid && desc_final) - COUNT_W'(report_leave);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(row_valid && desc_valid));
      if (report_leave) assume (outstanding > final_held);
      if (desc_valid) begin
        assume (desc.cfg.npart >= NPART_W'(MIN_PARTIALS));
        assume (desc.cfg.npart <= NPART_W'(MAX_PARTIALS));
        if (!desc.rec.aborted) assume (row_since_desc);
        if (desc_final) assume (outstanding < COUNT_W'(RESULT_DEPTH) || report_leave);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference of the intervals
  // --------------------------------------------------------------------------
  // Accepted descriptors queue in arrival order. Each one is taken up when
  // its marker leaves the reader. A taken interval that is not skipped owes
  // 1,024 x P reads, word (p, h) at row 16 p + h / 64 and slice h / 16 mod 4,
  // with h the outer count. An interval owes reads from the cycle after its
  // descriptor to the cycle of its last read, so a row may be written in the
  // cycle after that read.
  logic                  queue_skipped [DESC_DEPTH];
  logic                  queue_final   [DESC_DEPTH];
  logic [   NPART_W-1:0] queue_npart   [DESC_DEPTH];
  logic [FIFO_PTR_W-1:0] queue_tail;
  logic [FIFO_PTR_W-1:0] queue_head;
  logic [   COUNT_W-1:0] queued;
  logic [   COUNT_W-1:0] waiting;
  logic [   COUNT_W-1:0] final_queued;
  logic                  current_owing;
  logic [   NPART_W-1:0] current_npart;
  logic [   NPART_W-1:0] expected_part;
  logic [     HYP_W-1:0] expected_hyp;
  logic [     COUNT_W:0] owing;
  logic                  last_read;

  always_comb begin
    waiting      = '0;
    final_queued = '0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if (distance(FIFO_PTR_W'(i), queue_head) < queued && !queue_skipped[i]) begin
        waiting = waiting + 1'b1;
      end
      if (distance(FIFO_PTR_W'(i), queue_head) < queued && queue_final[i]) begin
        final_queued = final_queued + 1'b1;
      end
    end
  end

  assign owing = (COUNT_W + 1)'(waiting) + (COUNT_W + 1)'(current_owing);
  assign last_read = read_request && expected_hyp == HYP_W'(NUM_HYP - 1)
                     && expected_part == current_npart - 1'b1;

  always_ff @(posedge clk) begin
    if (accepted) begin
      queue_skipped[queue_tail] <= skipped;
      queue_final[queue_tail]   <= desc_final;
      queue_npart[queue_tail]   <= desc.cfg.npart;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_tail    <= '0;
      queue_head    <= '0;
      queued        <= '0;
      current_owing <= 1'b0;
      current_npart <= '0;
      expected_part <= '0;
      expected_hyp  <= '0;
    end else begin
      if (accepted) begin
        queue_tail <= advance(queue_tail, COUNT_W'(1));
      end
      if (point_marker) begin
        queue_head    <= advance(queue_head, COUNT_W'(1));
        current_owing <= !queue_skipped[queue_head];
        current_npart <= queue_npart[queue_head];
        expected_part <= '0;
        expected_hyp  <= '0;
      end else if (read_request) begin
        if (expected_part == current_npart - 1'b1) begin
          expected_part <= '0;
          expected_hyp  <= expected_hyp + 1'b1;
        end else begin
          expected_part <= expected_part + 1'b1;
        end
        if (last_read) begin
          current_owing <= 1'b0;
        end
      end
      queued <= queued + COUNT_W'(accepted) - COUNT_W'(point_marker);
    end
  end

  // ---- Rows ----
  logic [ROW_ADDR_W-1:0] row_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= row_valid;
    end
    row_addr_q <= {row_part, row_fold};
  end

  // --------------------------------------------------------------------------
  // Guard and read order
  // --------------------------------------------------------------------------
  // No row reaches the RAM while an interval owes reads, and the reads of an
  // owed interval follow its word order to the last word. The lane within a
  // slice is not seen at the ports, so a word is checked to its row and
  // slice.
  always_comb begin
    if (rst_n) begin
      if (write_request) begin
        assert (owing == '0);
        assert (row_valid_q);
        assert (write_addr == row_addr_q);
      end
      if (read_request) begin
        assert (current_owing && !point_marker);
        assert (read_addr == {expected_part[PART_W-1:0], expected_hyp[HYP_W-1-:FOLD_W]});
        assert (read_slice == RAM_SLICES'(1) << expected_hyp[LANE_W-1-:2]);
      end
      if (point_marker) begin
        assert (queued != '0);
        assert (!current_owing);
      end
      assert (queued <= COUNT_W'(HELD_LIMIT));
      assert (held <= COUNT_W'(HELD_LIMIT));
      if (release_desc) assert (held != '0);

      // No overflow
      assert (held <= COUNT_W'(DESC_DEPTH));
      if (accepted && !release_desc) assert (held < COUNT_W'(DESC_DEPTH));
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  // These tie the reader's slots to the reference. The marker of a
  // dispatched descriptor is in flight during the first four cycles of its
  // slot.
  logic                  slot_desc;
  logic                  slot_hyp;
  logic                  in_flight;
  logic                  tail_read;
  logic [   NPART_W-1:0] reader_npart;
  logic [     BIN_W-1:0] phase;
  logic [     HYP_W-1:0] hyp;
  logic [   COUNT_W-1:0] reader_pending;
  logic [FIFO_PTR_W-1:0] reader_dispatch;
  logic [FIFO_PTR_W-1:0] reader_push;
  logic [FIFO_PTR_W-1:0] reader_release;

  assign slot_desc       = (u_reader.slot_kind == SLOT_DESC);
  assign slot_hyp        = (u_reader.slot_kind == SLOT_HYP);
  assign phase           = u_reader.phase;
  assign hyp             = u_reader.hyp;
  assign reader_npart    = u_reader.npart;
  assign reader_pending  = u_reader.pending_count;
  assign reader_dispatch = u_reader.dispatch_ptr;
  assign reader_push     = u_reader.push_ptr;
  assign reader_release  = u_reader.release_ptr;
  assign in_flight       = slot_desc && phase <= 4'd3;
  assign tail_read       = read_request && !slot_hyp;

  logic [COUNT_W-1:0] reader_waiting;

  always_comb begin
    reader_waiting = '0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if (distance(
              FIFO_PTR_W'(i), reader_dispatch
          ) < u_reader.queued_count && !u_reader.desc_fifo[i].rec.aborted &&
              !u_reader.desc_fifo[i].flags.overrun) begin
        reader_waiting = reader_waiting + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Pointers and counts
      // A full FIFO has its pointers equal, as an empty one has.
      assert (u_reader.slot_kind != SLOT_UNUSED);
      assert (COUNT_W'(reader_push) < COUNT_W'(DESC_DEPTH));
      assert (COUNT_W'(reader_dispatch) < COUNT_W'(DESC_DEPTH));
      assert (COUNT_W'(reader_release) < COUNT_W'(DESC_DEPTH));
      assert (COUNT_W'(queue_head) < COUNT_W'(DESC_DEPTH));
      assert (reader_push == queue_tail);
      assert (distance(
          reader_push, reader_release
      ) == ((held == COUNT_W'(DESC_DEPTH)) ? '0 : held));
      assert (distance(queue_tail, queue_head) == ((queued == COUNT_W'(DESC_DEPTH)) ? '0 : queued));
      assert (8'(u_reader.queued_count) + 8'(in_flight) == 8'(queued));
      assert (reader_dispatch == advance(queue_head, COUNT_W'(in_flight)));
      assert (reader_pending == reader_waiting);
      assert (8'(held) == 8'(queued) + 8'($countones(marker_line)));
      assert (u_reader.request_marker == (slot_desc && phase == 4'd1));
      assert (u_reader.data_marker == (slot_desc && phase == 4'd2));
      assert (point_marker == (slot_desc && phase == 4'd3));
      // The descriptor being dispatched
      if (in_flight) begin
        assert (reader_npart == queue_npart[queue_head]);
        assert (u_reader.slot_skipped == queue_skipped[queue_head]);
      end

      // Reads against the reference position
      if (current_owing) begin
        assert (current_npart >= NPART_W'(MIN_PARTIALS) && current_npart <= NPART_W'(MAX_PARTIALS));
        assert (expected_part < current_npart);
      end
      if (read_request) assert (slot_hyp || phase == 4'd0);
      if (tail_read) begin
        assert (current_owing);
        assert (expected_hyp == HYP_W'(NUM_HYP - 1));
        assert (expected_part == NPART_W'(MAX_PARTIALS - 1));
        assert (current_npart == NPART_W'(MAX_PARTIALS));
      end
      if (slot_desc && !in_flight) begin
        assert (current_owing == !u_reader.slot_skipped);
        assert (current_npart == reader_npart);
        assert (expected_part == '0 && expected_hyp == '0);
      end
      if (slot_desc && in_flight && !tail_read) assert (!current_owing);
      if (u_reader.slot_kind == SLOT_IDLE && !tail_read) assert (!current_owing);
      if (slot_hyp) begin
        assert (current_npart == reader_npart);
        assert (reader_npart >= NPART_W'(MIN_PARTIALS) && reader_npart <= NPART_W'(MAX_PARTIALS));
        assert (current_owing == !(hyp == HYP_W'(NUM_HYP - 1) && NPART_W'(phase) > reader_npart));
        if (read_request && phase != '0) begin
          assert (expected_hyp == hyp && expected_part == NPART_W'(phase) - 1'b1);
        end
        if (read_request && phase == '0) begin
          assert (hyp != '0 && reader_npart == NPART_W'(MAX_PARTIALS));
          assert (expected_hyp == hyp - 1'b1 && expected_part == NPART_W'(MAX_PARTIALS - 1));
        end
        if (!read_request) begin
          assert (phase == '0 || NPART_W'(phase) > reader_npart);
          if (phase == '0) assert (expected_hyp == hyp && expected_part == '0);
          if (phase != '0 && hyp != HYP_W'(NUM_HYP - 1)) begin
            assert (expected_hyp == hyp + 1'b1 && expected_part == '0);
          end
        end
      end
      if (u_reader.guard_open) assert (owing == (COUNT_W + 1)'(tail_read));
    end
  end

  for (genvar i = 0; i < DESC_DEPTH; i++) begin : g_entry
    always_comb begin
      if (rst_n && distance(FIFO_PTR_W'(i), queue_head) < queued) begin
        assert ((u_reader.desc_fifo[i].rec.aborted || u_reader.desc_fifo[i].flags.overrun)
                == queue_skipped[i]);
        assert ((u_reader.desc_fifo[i].last_int || u_reader.desc_fifo[i].rec.aborted)
                == queue_final[i]);
        assert (queue_final[i] || !queue_skipped[i]);
        assert (u_reader.desc_fifo[i].cfg.npart == queue_npart[i]);
        assert (queue_npart[i] >= NPART_W'(MIN_PARTIALS) && queue_npart[i] <= NPART_W'(MAX_PARTIALS));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bound of the descriptor FIFO
  // --------------------------------------------------------------------------
  // An interval is kept for reading only when every row since the previous
  // descriptor met an idle reader, so at most one such middle interval is
  // held at a time. The other held descriptors end passes and own result
  // entries. Markers in flight are split by the kind of their descriptor.
  logic [RELEASE_DELAY-1:0] final_line;
  logic [RELEASE_DELAY-1:0] read_line;
  logic [      COUNT_W-1:0] middle_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_line <= '0;
      read_line  <= '0;
    end else begin
      final_line <= {final_line[RELEASE_DELAY-2:0], point_marker && queue_final[queue_head]};
      read_line  <= {read_line[RELEASE_DELAY-2:0], point_marker && !queue_skipped[queue_head]};
    end
  end

  assign final_held  = final_queued + COUNT_W'($countones(final_line));
  assign middle_held = held - final_held;

  always_comb begin
    if (rst_n) begin
      assert (outstanding <= COUNT_W'(RESULT_DEPTH));
      assert (final_held <= outstanding);
      assert (middle_held <= COUNT_W'(1));
      assert ((final_line & ~marker_line) == '0);
      assert ((read_line & ~marker_line) == '0);
      assert ((marker_line & ~final_line & ~read_line) == '0);
      assert (final_queued <= queued);

      // Overrun state against the reader
      assert (u_reader.overrun_sticky == (drop_sticky || drop_seen));
      assert (u_reader.pass_overrun == pass_overrun);

      // A row taken since the last descriptor keeps the guard open
      if (row_since_desc && !u_reader.overrun_sticky) assert (u_reader.guard_open);
      if (u_reader.guard_open) begin
        assert (read_line == '0);
        assert (middle_held == '0);
      end
    end
  end

  // A read interval's marker is in flight while the reader is in its
  // descriptor slot or the first hypothesis slot after it.
  for (genvar k = 0; k < RELEASE_DELAY; k++) begin : g_read_line
    always_comb begin
      if (rst_n && read_line[k]) begin
        if (k < HYP_SLOT_START) begin
          assert (slot_desc && !u_reader.slot_skipped && phase == BIN_W'(k + 4));
        end else begin
          assert (slot_hyp && hyp == '0 && phase == BIN_W'(k - HYP_SLOT_START));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor order
  // --------------------------------------------------------------------------
  // One descriptor, chosen freely, is followed until its release. It must
  // leave after exactly the descriptors held before it, unchanged but for
  // OVERRUN, which is set when a row was dropped since the previous
  // descriptor. A row is seen as dropped when no write follows it.
  if (CHECK_ORDER) begin : g_order
    pa_desc_t               expected_desc;
    logic                   tracked;
    logic     [COUNT_W-1:0] ahead;
    pa_desc_t               tracked_desc;

    always_comb begin
      expected_desc               = desc;
      expected_desc.flags.overrun = expected_overrun;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tracked <= 1'b0;
        ahead   <= '0;
      end else if (tracked) begin
        if (release_desc && ahead == '0) begin
          tracked <= 1'b0;
        end else if (release_desc) begin
          ahead <= ahead - 1'b1;
        end
      end else if (accepted && pick) begin
        tracked      <= 1'b1;
        ahead        <= held - COUNT_W'(release_desc);
        tracked_desc <= expected_desc;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (tracked) assert (ahead < held);
        if (tracked && ahead == '0 && release_desc) assert (released_desc == tracked_desc);
      end
    end

    // Induction helpers
    always_comb begin
      if (rst_n) begin
        if (tracked) begin
          assert (u_reader.desc_fifo[advance(reader_release, ahead)] == tracked_desc);
        end
      end
    end
  end

endmodule
