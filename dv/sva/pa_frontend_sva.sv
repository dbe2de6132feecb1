// ============================================================================
// pa_frontend_sva.sv : schedule handshake and FIR checks of the front end
// ============================================================================

module pa_frontend_sva
  import pa_pkg::*;
#(
    parameter int LINE_DEPTH  = 40,
    parameter int QUEUE_DEPTH = 2,
    parameter int SLOT_W      = $clog2(LINE_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,

    // Schedule
    input logic    sel,
    input logic    tag_valid,
    input pa_tag_t tag,
    input logic    retune,
    input logic    start,

    // Resampled samples
    input logic       out_valid,
    input pa_sample_t out_sample,

    // FIR internals
    input logic                         request_valid,
    input logic                         queue_pop,
    input logic [$clog2(QUEUE_DEPTH):0] queue_count,
    input logic                         line_write,
    input logic [           SLOT_W-1:0] line_slot,
    input logic                         busy,
    input logic [           SLOT_W-1:0] request_slot,
    input logic                         request_token,
    input logic                         read_valid,

    // Taps
    input logic [NUM_BANKS-1:0][MAX_TAPS-1:0][TAP_W-1:0] taps,
    input logic                                          bank
);

  localparam int SPACING = 15;
  localparam int TRACK_DEPTH = 8;
  localparam int HISTORY = MAX_TAPS;

  // --------------------------------------------------------------------------
  // Selection handshake
  // --------------------------------------------------------------------------
  a_sel_answered :
  assert property (@(posedge clk) disable iff (!rst_n) sel |-> ##2 tag_valid)
  else $error("selection not answered two cycles later");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid |-> $past(sel, 2))
  else $error("answer without a selection two cycles before");

  a_sel_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) sel |-> $past(
      adc_valid, 1
  ) || $past(
      adc_valid, 2
  ))
  else $error("selection more than two cycles after its strobe");

  a_retune_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n) retune |-> tag_valid)
  else $error("retune without an answer");

  a_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sel, out_valid}))
  else $error("selection or output strobe unknown");

  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_sample))
  else $error("output sample unknown");

  // --------------------------------------------------------------------------
  // Request queue
  // --------------------------------------------------------------------------
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> queue_count < ($clog2(
      QUEUE_DEPTH
  ) + 1)'(QUEUE_DEPTH) || queue_pop)
  else $error("request queue overflow");

  // At the specification's rates the pair sequencer takes a waiting request
  // in the next cycle.
  a_queue_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count != '0 && !queue_pop |=> queue_pop)
  else $error("request waited more than one cycle");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0)
  else $error("request queue pop when empty");

  // --------------------------------------------------------------------------
  // Output spacing
  // --------------------------------------------------------------------------
  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid [* (SPACING - 1)])
  else $error("outputs closer than %0d cycles", SPACING);

  // --------------------------------------------------------------------------
  // One output per used selection or end token, in order
  // --------------------------------------------------------------------------
  // An answer counts unless a start came in the two cycles before it, because
  // a start drops the answers of selections made before the job.
  logic    accepted;
  logic    start_1;
  logic    start_2;
  pa_tag_t expected       [TRACK_DEPTH];
  int      expected_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_1 <= 1'b0;
      start_2 <= 1'b0;
    end else begin
      start_1 <= start;
      start_2 <= start_1;
    end
  end

  assign accepted = tag_valid && (tag.use_sample || tag.end_token) && !start && !start_1
                    && !start_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= 0;
    end else begin
      automatic int count = expected_count;
      if (out_valid) begin
        if (count == 0) begin
          $error("output sample without a used selection or end token");
        end else begin
          if (out_sample.tag != expected[0]) begin
            $error("output tag %h, expected %h", out_sample.tag, expected[0]);
          end
          for (int e = 0; e < TRACK_DEPTH - 1; e++) begin
            expected[e] <= expected[e+1];
          end
          count--;
        end
      end
      if (accepted) begin
        if (count >= TRACK_DEPTH) begin
          $error("more than %0d outputs outstanding", TRACK_DEPTH);
        end else begin
          expected[count] <= tag;
          count++;
        end
      end
      expected_count <= count;
    end
  end

  a_accepted_is_request :
  assert property (@(posedge clk) disable iff (!rst_n) accepted == request_valid)
  else $error("accepted answer and FIR request disagree");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> expected_count == 0)
  else $error("job start while the FIR still has work");

  // --------------------------------------------------------------------------
  // Delay-line history
  // --------------------------------------------------------------------------
  // When a request reads the line, its own group must be written and none of
  // the 31 groups before it overwritten.
  logic              written;
  logic [SLOT_W-1:0] last_slot;
  logic [SLOT_W-1:0] read_slot;
  logic              read_token;
  int                distance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else if (line_write) begin
      written <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_write) begin
      last_slot <= line_slot;
    end
    if (busy) begin
      read_slot  <= request_slot;
      read_token <= request_token;
    end
  end

  assign distance = (int'(last_slot) - int'(read_slot) + LINE_DEPTH) % LINE_DEPTH;

  a_history_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_token |-> written && distance <= LINE_DEPTH - HISTORY)
  else $error("delay line lost the history of a request (distance %0d)", distance);

  // --------------------------------------------------------------------------
  // Taps held while requests are in the filter
  // --------------------------------------------------------------------------
  // A request is in the filter from its entry into the queue to its last tap
  // read. The register file must hold the latched bank for all that time.
  logic                           in_filter;
  logic                           in_filter_q;
  logic                           still_in_filter;
  logic [MAX_TAPS-1:0][TAP_W-1:0] bank_taps;
  logic [MAX_TAPS-1:0][TAP_W-1:0] other_taps;

  assign in_filter  = request_valid || queue_count != '0 || busy || read_valid;
  assign bank_taps  = taps[bank];
  assign other_taps = taps[!bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_filter_q <= 1'b0;
    end else begin
      in_filter_q <= in_filter;
    end
  end

  assign still_in_filter = in_filter && in_filter_q;

  a_taps_held :
  assert property (@(posedge clk) disable iff (!rst_n) still_in_filter |-> $stable(bank_taps))
  else $error("taps of bank %0d changed while a request was in the filter", bank);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) request_valid && busy);

  c_queue_wait :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count != '0 && !queue_pop);

  c_other_bank_written :
  cover property (@(posedge clk) disable iff (!rst_n) still_in_filter && !$stable(other_taps));

  c_end_token :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_sample.tag.end_token);

  c_retune :
  cover property (@(posedge clk) disable iff (!rst_n) retune && $past(sel, 2));

  c_start_after_sel :
  cover property (@(posedge clk) disable iff (!rst_n) start && ($past(sel, 1) || $past(sel, 2)));

endmodule

bind pa_frontend pa_frontend_sva #(
    .LINE_DEPTH (LINE_DEPTH),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_frontend_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_valid    (adc_valid),
    .sel          (sched.sel),
    .tag_valid    (sched.tag_valid),
    .tag          (sched.tag),
    .retune       (sched.retune),
    .start        (sched.start),
    .out_valid    (samples.valid),
    .out_sample   (samples.sample),
    .request_valid(request_valid),
    .queue_pop    (u_fir.queue_pop),
    .queue_count  (u_fir.queue_count),
    .line_write   (sum_valid),
    .line_slot    (sum_slot),
    .busy         (u_fir.busy),
    .request_slot (u_fir.current.slot),
    .request_token(u_fir.current.tag.end_token),
    .read_valid   (u_fir.read_valid),
    .taps         (cfg.taps),
    .bank         (u_fir.bank)
);
