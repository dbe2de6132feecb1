// ============================================================================
// pa_mit_check.sv : stream order, windows, settings and rate checks
// ============================================================================

module pa_mit_check
  import pa_mit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pins
    input logic                            adc_valid,
    input logic                            out_valid,
    input logic [NUM_PORTS-1:0][OUT_W-1:0] out_i,
    input logic [NUM_PORTS-1:0][OUT_W-1:0] out_q,
    input logic [NUM_PORTS-1:0]            out_blank,

    // Control
    input logic                                        accept,
    input logic             [             COUNT_W-1:0] sample_count,
    input logic                                        rate_status,
    input logic             [               SEQ_W-1:0] sequence_number,
    input logic             [           NUM_PORTS-1:0] busy,
    input logic             [           NUM_PORTS-1:0] load,
    input logic             [NUM_PORTS*NUM_STAGES-1:0] locked,
    input logic             [NUM_PORTS*NUM_STAGES-1:0] lock_changed,
    input pa_mit_port_cfg_t [           NUM_PORTS-1:0] pending,

    // Marks where the chains begin and end
    input logic [NUM_PORTS-1:0] in_valid,
    input logic [NUM_PORTS-1:0] in_apply,
    input logic [NUM_PORTS-1:0] in_window,
    input logic [NUM_PORTS-1:0] end_valid,
    input logic [NUM_PORTS-1:0] end_apply,
    input logic [NUM_PORTS-1:0] end_window,

    // Snapshots of every unit
    input pa_mit_blank_fig_t   [           NUM_PORTS-1:0] blank_snapshot,
    input pa_mit_notch_fig_t   [NUM_PORTS*NUM_STAGES-1:0] notch_snapshot,
    input pa_mit_requant_fig_t [           NUM_PORTS-1:0] requant_snapshot
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Cycles from the requantizer's output to the pins, and from an accepted
  // strobe to its sample at the requantizer's output
  localparam int END_DELAY = OUTPUT_DELAY - OUTPUT_LATENCY;
  localparam int STROBES_W = $clog2(DELAY_SAMPLES + 1);
  localparam logic [STROBES_W-1:0] LAST_STROBE = STROBES_W'(DELAY_SAMPLES - 1);
  localparam logic signed [OUT_W-1:0] OUT_LOW = OUT_W'(-OUT_MAX);

  // --------------------------------------------------------------------------
  // Rate check
  // --------------------------------------------------------------------------
  // The accept rule is computed here from adc_valid alone
  logic [STROBE_SPACING-2:0] recent_q;
  logic                      expected_accept;

  assign expected_accept = rst_n && adc_valid && recent_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[STROBE_SPACING-3:0], expected_accept};
    end
  end

  a_accept_rule :
  assert property (accept == expected_accept);
  a_rate_raised :
  assert property (adc_valid && !expected_accept |=> rate_status);
  a_rate_cause :
  assert property ($rose(rate_status) |-> $past(adc_valid && !accept));
  a_count_steps :
  assert property ($past(rst_n) |-> sample_count == $past(sample_count) + COUNT_W'($past(accept)));

  // --------------------------------------------------------------------------
  // One output per accepted strobe, D cycles later
  // --------------------------------------------------------------------------
  // A reset inside the D cycles drops the strobe's output, and its cycles
  // count as cycles without a strobe. The strobes are therefore kept in
  // flops cleared by reset rather than looked up with $past.
  logic [OUTPUT_DELAY-1:0] strobes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobes_q <= '0;
    end else begin
      strobes_q <= {strobes_q[OUTPUT_DELAY-2:0], expected_accept};
    end
  end

  a_output_of_strobe :
  assert property (out_valid |-> strobes_q[OUTPUT_DELAY-1]);
  a_strobe_gives_output :
  assert property (expected_accept |-> ##OUTPUT_DELAY out_valid);
  a_chains_together :
  assert property (end_valid == {NUM_PORTS{end_valid[0]}});

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pins
    a_quiet_without_strobe :
    assert property (!out_valid |-> out_i[p] == '0 && out_q[p] == '0 && !out_blank[p]);
    a_output_range :
    assert property (out_valid |-> $signed(out_i[p]) >= OUT_LOW && $signed(out_q[p]) >= OUT_LOW);
    a_blank_is_zero :
    assert property (out_valid && out_blank[p] |-> out_i[p] == '0 && out_q[p] == '0);
  end

  // --------------------------------------------------------------------------
  // Marks leave 127 strobes later, in order
  // --------------------------------------------------------------------------
  // A window mark entering with strobe c must reach the requantizer's output
  // END_DELAY cycles after strobe c + 127 is accepted, and no other
  // sample may carry one there. An apply mark does the same unless an
  // immediate apply drops it. One mark of each kind is in flight at a time.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_marks
    logic                 window_armed_q;
    logic [STROBES_W-1:0] window_strobes_q;
    logic [END_DELAY-1:0] window_due_q;
    logic                 apply_armed_q;
    logic [STROBES_W-1:0] apply_strobes_q;
    logic [END_DELAY-1:0] apply_due_q;
    logic                 window_last;
    logic                 apply_last;

    assign window_last = window_armed_q && accept && window_strobes_q == LAST_STROBE;
    assign apply_last  = apply_armed_q && accept && apply_strobes_q == LAST_STROBE && !load[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        window_armed_q   <= 1'b0;
        window_strobes_q <= '0;
        window_due_q     <= '0;
        apply_armed_q    <= 1'b0;
        apply_strobes_q  <= '0;
        apply_due_q      <= '0;
      end else begin
        window_due_q <= {window_due_q[END_DELAY-2:0], window_last};
        if (in_valid[p] && in_window[p]) begin
          window_armed_q   <= 1'b1;
          window_strobes_q <= '0;
        end else if (window_last) begin
          window_armed_q <= 1'b0;
        end else if (window_armed_q && accept) begin
          window_strobes_q <= window_strobes_q + 1'b1;
        end

        apply_due_q <= {apply_due_q[END_DELAY-2:0], apply_last} & ~{END_DELAY{load[p]}};
        if (load[p]) begin
          apply_armed_q <= 1'b0;
        end else if (in_valid[p] && in_apply[p]) begin
          apply_armed_q   <= 1'b1;
          apply_strobes_q <= '0;
        end else if (apply_last) begin
          apply_armed_q <= 1'b0;
        end else if (apply_armed_q && accept) begin
          apply_strobes_q <= apply_strobes_q + 1'b1;
        end
      end
    end

    a_window_single :
    assert property (in_valid[p] && in_window[p] |-> !window_armed_q);
    a_window_leaves :
    assert property (end_valid[p] && end_window[p] |-> window_due_q[END_DELAY-1]);
    a_window_arrives :
    assert property (window_due_q[END_DELAY-1] |-> end_valid[p] && end_window[p]);
    a_apply_leaves :
    assert property (end_valid[p] && end_apply[p] |-> apply_due_q[END_DELAY-1]);
    a_apply_arrives :
    assert property (apply_due_q[END_DELAY-1] |-> end_valid[p] && end_apply[p]);

    // Busy ends the cycle after the marked sample's output leaves the pins.
    // An immediate apply may clear it earlier, from its load cycle, which
    // a_load_after_change checks.
    a_busy_to_exit :
    assert property (end_valid[p] && end_apply[p] && !load[p] |->
        busy[p] ##1 (busy[p] || load[p]) ##1 !busy[p]);

    // Busy and the exits are kept in flops cleared by reset, so that a reset
    // of one cycle, which clears busy in the cycle after it, is no fall.
    logic       busy_q;
    logic [1:0] exit_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q <= 1'b0;
        exit_q <= '0;
      end else begin
        busy_q <= busy[p];
        exit_q <= {exit_q[0], end_valid[p] && end_apply[p]};
      end
    end

    a_busy_ends_at_exit :
    assert property (busy_q && !busy[p] && !load[p] |-> exit_q[1]);
  end

  // --------------------------------------------------------------------------
  // Immediate apply
  // --------------------------------------------------------------------------
  // From the load cycle on, D cycles of the port's outputs are zero with blank set
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_immediate
    logic cleared;

    assign cleared = !out_valid || (out_i[p] == '0 && out_q[p] == '0 && out_blank[p]);

    a_cleared_after_load :
    assert property (load[p] |-> cleared [* OUTPUT_DELAY]);
  end

  // --------------------------------------------------------------------------
  // Settings change only between marks
  // --------------------------------------------------------------------------
  // The units load the pending settings at the marked sample, so they must
  // hold while the mark is in flight, unless an immediate apply loads them.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_settings
    a_pending_held :
    assert property ($past(busy[p]) && busy[p] && !load[p] |-> $stable(pending[p]));
    a_pending_from_apply :
    assert property ($past(rst_n) && $changed(pending[p]) |-> !$past(busy[p]) || load[p]);
    a_load_after_change :
    assert property (load[p] |-> !busy[p]);
  end

  // --------------------------------------------------------------------------
  // Lock events
  // --------------------------------------------------------------------------
  // LOCK is raised from the strobe, which must come in the first cycle that
  // shows the new lock state.
  a_lock_strobe :
  assert property ($past(rst_n) |-> lock_changed == (locked ^ $past(locked)));

  // --------------------------------------------------------------------------
  // Windows and snapshots
  // --------------------------------------------------------------------------
  a_snapshots_while_odd :
  assert property ($past(
      rst_n
  ) && ($changed(
      blank_snapshot
  ) || $changed(
      notch_snapshot
  ) || $changed(
      requant_snapshot
  )) |-> sequence_number[0]);
  a_odd_at_entry :
  assert property ($past(
      rst_n
  ) && $changed(
      sequence_number
  ) && sequence_number[0] |-> in_valid[0] && in_window[0]);
  a_even_at_exit :
  assert property ($past(
      rst_n
  ) && $changed(
      sequence_number
  ) && !sequence_number[0] |-> $past(
      end_valid[0] && end_window[0]
  ));
  a_sequence_steps :
  assert property ($past(
      rst_n
  ) && $changed(
      sequence_number
  ) |-> sequence_number == $past(
      sequence_number
  ) + 1'b1);

endmodule
