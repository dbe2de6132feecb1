// ============================================================================
// pa_fft_reader.sv : coherent RAM guard, descriptor FIFO and reads
// ============================================================================

module pa_fft_reader
  import pa_pkg::*;
#(
    localparam int ROW_ADDR_W = PART_W + FOLD_W,
    localparam int RAM_SLICES = 4,
    localparam int DESC_DEPTH = DESC_FIFO_DEPTH
) (
    input logic          clk,
    input logic          rst_n,
          pa_dump_if.fft dump,

    // Coherent RAM
    output logic                  write_request,
    output logic [ROW_ADDR_W-1:0] write_addr,
    output logic [DUMP_ROW_W-1:0] write_data,
    output logic                  read_request,
    output logic [ROW_ADDR_W-1:0] read_addr,
    output logic [RAM_SLICES-1:0] read_slice,
    input  logic [DUMP_ROW_W-1:0] read_data,

    // Points to the FFT core
    output logic                     point_valid,
    output logic                     point_marker,
    output logic        [ BIN_W-1:0] point_position,
    output logic signed [DUMP_W-1:0] point_re,
    output logic signed [DUMP_W-1:0] point_im,

    // Descriptor leaving the core
    input  logic     release_desc,
    output pa_desc_t released_desc
);

  localparam int FIFO_PTR_W = $clog2(DESC_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int LANE_BITS = 2 * DUMP_W;
  localparam int SLICE_SEL_W = $clog2(RAM_SLICES);

  typedef enum logic [1:0] {
    SLOT_IDLE = 2'd0,
    SLOT_DESC = 2'd1,
    SLOT_HYP  = 2'd2
  } slot_e;

  // ---- State ----
  pa_desc_t                    desc_fifo        [DESC_DEPTH];
  logic     [  FIFO_PTR_W-1:0] push_ptr;
  logic     [  FIFO_PTR_W-1:0] dispatch_ptr;
  logic     [  FIFO_PTR_W-1:0] release_ptr;
  logic     [FIFO_COUNT_W-1:0] queued_count;
  logic     [FIFO_COUNT_W-1:0] pending_count;
  logic                        overrun_sticky;
  logic                        pass_overrun;

  logic     [       BIN_W-1:0] phase;
  slot_e                       slot_kind;
  logic                        slot_skipped;
  logic     [       HYP_W-1:0] hyp;
  logic     [     NPART_W-1:0] npart;

  logic     [      LANE_W-1:0] request_lane;
  logic                        request_zero;
  logic                        request_valid;
  logic                        request_marker;
  logic     [       BIN_W-1:0] request_position;
  logic     [      LANE_W-1:0] data_lane;
  logic                        data_zero;
  logic                        data_valid;
  logic                        data_marker;
  logic     [       BIN_W-1:0] data_position;

  // ---- Guard ----
  // Rows are written only while no accepted interval waits for its reads,
  // so a dump can never overwrite a row that the FFT has still to read.
  logic                        reading;
  logic                        guard_open;
  logic                        discard;
  logic                        push;
  pa_desc_t                    push_desc;

  assign reading    = (slot_kind == SLOT_HYP) || (slot_kind == SLOT_DESC && !slot_skipped);
  assign guard_open = (pending_count == '0) && !reading;
  assign discard    = dump.row_valid && !guard_open;

  // ---- Overrun of the pass ----
  // Once a pass is overrun, its middle intervals are absorbed here and its
  // last one passes through unread. Only an interval whose every row met an
  // idle reader is kept for reading, so at most one such interval waits at a
  // time and the FIFO holds no more than that one and the eight descriptors
  // that own result entries. The depth is exactly these nine, so the
  // pointers wrap at DESC_DEPTH rather than at a power of two.
  logic desc_overrun;
  logic desc_final;
  logic desc_skipped;

  assign desc_overrun = dump.desc.flags.overrun || overrun_sticky || discard
                        || (!dump.desc.first_int && pass_overrun);
  assign desc_final = dump.desc.last_int || dump.desc.rec.aborted;
  assign desc_skipped = dump.desc.rec.aborted || desc_overrun;
  assign push = dump.desc_valid && (desc_final || !desc_overrun);

  always_comb begin
    push_desc               = dump.desc;
    push_desc.flags.overrun = desc_overrun;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_request  <= 1'b0;
      overrun_sticky <= 1'b0;
      pass_overrun   <= 1'b0;
    end else begin
      write_request <= dump.row_valid && guard_open;
      if (dump.desc_valid) begin
        overrun_sticky <= 1'b0;
        pass_overrun   <= desc_overrun;
      end else if (discard) begin
        overrun_sticky <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dump.row_valid) begin
      write_addr <= {dump.row_part, dump.row_fold};
      write_data <= dump.row_data;
    end
  end

  // ---- Descriptor FIFO ----
  // An entry is held until its descriptor leaves the FFT core, so that the
  // descriptor is read out in step with its first point.
  logic               slot_end;
  logic               hyp_last;
  logic               dispatch;
  logic               head_skipped;
  logic [NPART_W-1:0] head_npart;

  // Next entry of a pointer
  function automatic logic [FIFO_PTR_W-1:0] next_entry(input logic [FIFO_PTR_W-1:0] pointer);
    return (pointer == FIFO_PTR_W'(DESC_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign slot_end = (phase == BIN_W'(NUM_BINS - 1));
  assign hyp_last = (hyp == HYP_W'(NUM_HYP - 1));
  assign dispatch     = slot_end && (queued_count != '0)
                        && !(slot_kind == SLOT_HYP && !hyp_last)
                        && !(slot_kind == SLOT_DESC && !slot_skipped);

  always_ff @(posedge clk) begin
    if (push) begin
      desc_fifo[push_ptr] <= push_desc;
    end
  end

  // ---- Read ports ----
  // The muxes cover the DESC_DEPTH entries alone. Pointers never take the
  // codes above, which read zero, so that simulation and the netlist agree.
  always_comb begin
    head_skipped  = 1'b0;
    head_npart    = '0;
    released_desc = '0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if (dispatch_ptr == FIFO_PTR_W'(i)) begin
        head_skipped = desc_fifo[i].rec.aborted || desc_fifo[i].flags.overrun;
        head_npart   = desc_fifo[i].cfg.npart;
      end
      if (release_ptr == FIFO_PTR_W'(i)) begin
        released_desc = desc_fifo[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_ptr      <= '0;
      dispatch_ptr  <= '0;
      release_ptr   <= '0;
      queued_count  <= '0;
      pending_count <= '0;
    end else begin
      if (push) begin
        push_ptr <= next_entry(push_ptr);
      end
      if (dispatch) begin
        dispatch_ptr <= next_entry(dispatch_ptr);
      end
      if (release_desc) begin
        release_ptr <= next_entry(release_ptr);
      end
      queued_count <= queued_count + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(dispatch);
      pending_count <= pending_count
                       + FIFO_COUNT_W'(push && !desc_skipped)
                       - FIFO_COUNT_W'(dispatch && !head_skipped);
    end
  end

  // ---- Slots ----
  // Every slot is 16 cycles, aligned to the phase, so that each hypothesis
  // fills exactly one FFT frame. A descriptor takes a slot of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= '0;
      slot_kind    <= SLOT_IDLE;
      slot_skipped <= 1'b0;
      hyp          <= '0;
      npart        <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (slot_end) begin
        if (slot_kind == SLOT_HYP && !hyp_last) begin
          hyp <= hyp + 1'b1;
        end else if (slot_kind == SLOT_DESC && !slot_skipped) begin
          slot_kind <= SLOT_HYP;
          hyp       <= '0;
        end else if (dispatch) begin
          slot_kind    <= SLOT_DESC;
          slot_skipped <= head_skipped;
          npart        <= head_npart;
        end else begin
          slot_kind <= SLOT_IDLE;
        end
      end
    end
  end

  // ---- Read requests ----
  // Word (p, h) is lane h mod 64 of row 16 p + h / 64, and only the slice
  // that holds the lane is enabled. Points past P are zeros and need no read.
  logic read_now;

  assign read_now = (slot_kind == SLOT_HYP) && (NPART_W'(phase) < npart);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_request   <= 1'b0;
      request_valid  <= 1'b0;
      request_marker <= 1'b0;
      data_valid     <= 1'b0;
      data_marker    <= 1'b0;
      point_valid    <= 1'b0;
      point_marker   <= 1'b0;
    end else begin
      read_request   <= read_now;
      request_valid  <= (slot_kind == SLOT_HYP);
      request_marker <= (slot_kind == SLOT_DESC) && (phase == '0);
      data_valid     <= request_valid;
      data_marker    <= request_marker;
      point_valid    <= data_valid;
      point_marker   <= data_marker;
    end
  end

  always_ff @(posedge clk) begin
    read_addr        <= {phase, hyp[HYP_W-1-:FOLD_W]};
    read_slice       <= RAM_SLICES'(1'b1) << hyp[LANE_W-1-:SLICE_SEL_W];
    request_lane     <= hyp[LANE_W-1:0];
    request_zero     <= !read_now;
    request_position <= phase;
    data_lane        <= request_lane;
    data_zero        <= request_zero;
    data_position    <= request_position;
  end

  // ---- Read data ----
  logic [LANE_BITS-1:0] lane_word;

  assign lane_word = read_data[data_lane*LANE_BITS+:LANE_BITS];

  always_ff @(posedge clk) begin
    point_position <= data_position;
    if (data_zero) begin
      point_re <= '0;
      point_im <= '0;
    end else begin
      point_re <= signed'(lane_word[DUMP_W-1:0]);
      point_im <= signed'(lane_word[LANE_BITS-1:DUMP_W]);
    end
  end

endmodule
