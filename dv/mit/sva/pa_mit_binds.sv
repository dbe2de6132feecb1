// ============================================================================
// pa_mit_binds.sv : checker binds of the mitigation front end
// ============================================================================

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
bind pa_mit pa_mit_check u_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_valid       (adc_valid),
    .out_valid       (out_valid),
    .out_i           ({out1_i, out0_i}),
    .out_q           ({out1_q, out0_q}),
    .out_blank       ({out1_blank, out0_blank}),
    .accept          (u_ctrl.accept),
    .sample_count    (u_ctrl.count),
    .rate_status     (u_ctrl.irq_status[pa_mit_ctrl_pkg::IRQ_RATE]),
    .sequence_number (u_ctrl.sequence_number),
    .busy            (u_ctrl.busy),
    .load            (u_ctrl.load),
    .locked          (u_ctrl.live_locked),
    .lock_changed    (u_ctrl.stage_lock_changed),
    .pending         ({u_ctrl.pending[1], u_ctrl.pending[0]}),
    .in_valid        ({adc_stream[1].valid, adc_stream[0].valid}),
    .in_apply        ({adc_stream[1].apply, adc_stream[0].apply}),
    .in_window       ({adc_stream[1].window, adc_stream[0].window}),
    .end_valid       ({out_stream[1].valid, out_stream[0].valid}),
    .end_apply       ({out_stream[1].apply, out_stream[0].apply}),
    .end_window      ({out_stream[1].window, out_stream[0].window}),
    .blank_snapshot  (u_ctrl.blank_snapshot),
    .notch_snapshot  (u_ctrl.notch_snapshot),
    .requant_snapshot(u_ctrl.requant_snapshot)
);

bind pa_mit pa_mit_apb_check u_apb_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr)
);

// ----------------------------------------------------------------------------
// Units
// ----------------------------------------------------------------------------
// Each unit checker names its ports after the signals of its unit.
bind pa_mit_blank pa_mit_blank_check u_blank_check (.*);
bind pa_mit_notch pa_mit_notch_check u_notch_check (.*);
bind pa_mit_requant pa_mit_requant_check u_requant_check (.*);
