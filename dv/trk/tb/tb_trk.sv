// ============================================================================
// tb_trk.sv : top-level testbench of Pasilla-TRK
// ============================================================================

module tb_trk;
  import pa_trk_pkg::*;
  import pa_trk_tb_pkg::*;

  `include "pa_trk_tb_harness.svh"

  // ---- Design ----
  pa_trk dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc_valid),
      .adc0_i   (adc0_i),
      .adc0_q   (adc0_q),
      .adc1_i   (adc1_i),
      .adc1_q   (adc1_q),
      .psel     (bus.psel),
      .penable  (bus.penable),
      .pwrite   (bus.pwrite),
      .paddr    (bus.paddr),
      .pwdata   (bus.pwdata),
      .pstrb    (bus.pstrb),
      .pprot    (bus.pprot),
      .pready   (bus.pready),
      .prdata   (bus.prdata),
      .pslverr  (bus.pslverr),
      .irq      (irq)
  );

  // ---- Tests ----
  `include "pa_trk_tb_tests.svh"
  `include "pa_trk_tb_coverage.svh"

  // ---- Test selection ----
  initial begin
    rst_n       = 1'b0;
    cycle       = 0;
    cycle_limit = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    if ($test$plusargs("VERBOSE")) pa_tb_log::verbose = 1;
    $display("INFO    test %s seed %0d", test_name, seed);

    create_objects();

    fork
      host.reader();
    join_none

    run_test(test_name);
    finish_test();
  end

  task automatic finish_test();
    $display("INFO    %0d records compared with the model, %0d counted lost",
             scoreboard.records_checked, scoreboard.records_lost);
    $display("INFO    worst record latency of the test %0d cycles (limit %0d)",
             scoreboard.worst_latency, scoreboard.latency_limit);
    $display("INFO    %0d commands, %0d refusals, %0d cycles simulated", scoreboard.commands,
             scoreboard.refusals, cycle);
    sample_coverage();
    if (pa_tb_log::errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, pa_tb_log::errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

endmodule
