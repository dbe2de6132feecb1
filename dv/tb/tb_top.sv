// ============================================================================
// tb_top.sv : top-level testbench of Pasilla-ACQ
// ============================================================================

module tb_top
  import pa_pkg::*;
  import pa_tb_pkg::*;
#(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
);

  `include "pa_tb_harness.svh"

  // ---- Design ----
  pa_top #(
      .PORT1_EN     (PORT1_EN),
      .BOC_DIRECT_EN(BOC_DIRECT_EN),
      .BLANKING_EN  (BLANKING_EN)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc0_valid(adc_valid[0]),
      .adc0_i    (adc_i[0]),
      .adc0_q    (adc_q[0]),
      .adc1_valid(adc_valid[1]),
      .adc1_i    (adc_i[1]),
      .adc1_q    (adc_q[1]),
      .psel      (bus.psel),
      .penable   (bus.penable),
      .pwrite    (bus.pwrite),
      .paddr     (bus.paddr),
      .pwdata    (bus.pwdata),
      .pstrb     (bus.pstrb),
      .pprot     (bus.pprot),
      .pready    (bus.pready),
      .prdata    (bus.prdata),
      .pslverr   (bus.pslverr),
      .irq       (irq)
  );

  // ---- Cell monitor ----
  always @(posedge clk) begin
    if (monitor != null && rst_n === 1'b1)
      monitor.sample(dut.cells.desc_valid, dut.cells.desc, dut.cells.row_valid, dut.cells.row_hyp,
                     dut.cells.row_cells, cycle);
  end

  // ---- Timing probes ----
  localparam int PROBE_ROW = 1000;

  // Job starts, port 0 selections and result FIFO writes, read from the
  // top's unit interfaces. Tests use them only to time their requests.
  longint probe_start_cycle;
  int     probe_start_count;
  bit     probe_first_pending;
  longint probe_first_index;
  longint probe_first_count;
  longint probe_written_cycle;
  int     probe_written_count;
  longint probe_written_last_cycle;
  longint probe_sel_cycle;
  longint probe_row_cycle;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      probe_start_count   <= 0;
      probe_first_pending <= 0;
      probe_first_count   <= 0;
      probe_written_count <= 0;
    end else begin
      if (dut.sched0.start === 1'b1) begin
        probe_start_cycle   <= cycle;
        probe_start_count   <= probe_start_count + 1;
        probe_first_pending <= 1;
      end else if (probe_first_pending && dut.sched0.sel === 1'b1 && probe_selection_after(
              dut.sched0.sel_index, probe_start_cycle
          )) begin
        probe_first_index   <= dut.sched0.sel_index;
        probe_first_count   <= probe_first_count + 1;
        probe_first_pending <= 0;
      end
      if (dut.sched0.sel === 1'b1) probe_sel_cycle <= cycle;
      if (dut.cells.row_valid === 1'b1 && dut.cells.row_hyp == PROBE_ROW) probe_row_cycle <= cycle;
      if (dut.results.written === 1'b1) begin
        probe_written_cycle <= cycle;
        probe_written_count <= probe_written_count + 1;
      end
      if (dut.results.written_last === 1'b1) probe_written_last_cycle <= cycle;
    end
  end

  // A selection belongs to the new job when its strobe came at or after the
  // start cycle
  function automatic bit probe_selection_after(longint index, longint start_cycle);
    if (index >= streams[0].size()) return 1;
    return streams[0].edge_cycle[index] >= start_cycle;
  endfunction

  // ---- Test helpers ----
  `include "pa_tb_coverage.svh"
  `include "pa_tb_tests.svh"
  `include "pa_tb_tests_more.svh"
  `include "pa_tb_corners.svh"
  `include "pa_tb_detect.svh"
  `include "pa_tb_limits.svh"

  // ---- Test selection ----
  initial begin
    rst_n       = 1'b0;
    cycle       = 0;
    cycle_limit = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    if ($test$plusargs("VERBOSE")) pa_tb_log::verbose = 1;
    $display("INFO    test %s seed %0d build %0d%0d%0d", test_name, seed, PORT1_EN, BOC_DIRECT_EN,
             BLANKING_EN);

    create_objects();

    fork
      host.reader();
    join_none

    case (test_name)
      "model_selfcheck":   test_model_selfcheck();
      "smoke_regs":        test_smoke_regs();
      "bpsk10_single":     test_bpsk10_single();
      "back_to_back_jobs": test_back_to_back_jobs();
      "errors":            test_errors();
      "host_backpressure": test_host_backpressure();
      "abort_queued":      test_abort_queued();
      "reset_mid_pass":    test_reset_mid_pass();
      "code_wrap":         test_code_wrap();
      "doppler_edges":     test_doppler_edges();
      "tiered_code":       test_tiered_code();
      "boc_direct":        test_boc_direct();
      "blanking":          test_blanking();
      "second_port":       test_second_port();
      "strong_signal":     test_strong_signal();
      "abort_burst":       test_abort_burst();
      "first_pass_held":   test_first_pass_held();
      "sideband":          test_sideband();
      "ca_then_boc":       test_ca_then_boc();
      "boc_saturation":    test_boc_saturation();
      "presum_ca":         test_presum_ca();
      "grid_steps":        test_grid_steps();
      "sparse_peaks":      test_sparse_peaks();
      "collisions":        test_collisions();
      "overrun_short":     test_overrun_short();
      "reset_each_build":  test_reset_each_build();
      "tiered_e1":         test_tiered_e1();
      "boc_side_peaks":    test_boc_side_peaks();
      "reset_held_access": test_reset_held_access();
      "partials_one":      test_partials_one();
      "partials_two":      test_partials_two();
      "partials_two_half": test_partials_two_half();
      "partials_four":     test_partials_four();
      "partials_sustained": test_partials_sustained();
      "fft_row_at_last_read": test_fft_row_at_last_read();
      "detect_trial":      test_detect_trial();
      default:             pa_tb_log::error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  task automatic finish_test();
    sample_coverage();
    $display("INFO    %0d reports and %0d cells compared with the model", scoreboard.reports,
             scoreboard.cells_checked);
    $display("INFO    worst report latency of the test %0d cycles", scoreboard.worst_latency);
    $display("INFO    %0d pass starts checked, worst job start %0d cycles after its last event",
             scoreboard.starts_checked, scoreboard.worst_start_delay);
    if (pa_tb_log::errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, pa_tb_log::errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

endmodule
