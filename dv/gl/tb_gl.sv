// ============================================================================
// tb_gl.sv : gate-level testbench of the pa_top netlist
// ============================================================================

// The netlist has no parameters, so these name the build that it was
// synthesized for. Only the ports of pa_top are used.
module tb_gl
  import pa_pkg::*;
  import pa_tb_pkg::*;
#(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
);

  `include "pa_tb_harness.svh"

  // ---- Netlist ----
  pa_top dut (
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

  // ---- Unknown start ----
  // irq comes from registers alone, so it reads unknown before the first
  // edge unless the simulator started the flops from known values.
  initial begin
    #(HALF_PERIOD / 2);
    if (!$isunknown(irq))
      pa_tb_log::error($sformatf("irq is %b before the first edge, the start is not unknown", irq));
  end

  // ---- Control outputs ----
  // Checked at every edge from the first cycle with rst_n high. In reset
  // pready must be low once one reset edge has passed.
  int     reset_edges;
  longint known_cycles;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      known_cycles <= known_cycles + 1;
      if ($isunknown({bus.pready, bus.pslverr, irq}))
        pa_tb_log::error($sformatf(
                         "cycle %0d after reset: pready %b pslverr %b irq %b",
                         known_cycles,
                         bus.pready,
                         bus.pslverr,
                         irq
                         ));
    end else begin
      if (reset_edges > 0 && bus.pready !== 1'b0)
        pa_tb_log::error($sformatf("pready is %b in reset", bus.pready));
      reset_edges  <= reset_edges + 1;
      known_cycles <= 0;
    end
  end

  // ---- Test helpers ----
  `include "pa_tb_tests.svh"

  localparam int RESET_CYCLES = 8;

  // Every flop and macro word starts unknown. The reset is held for
  // RESET_CYCLES, and ID is read with its setup phase in the first cycle
  // after it.
  task automatic start_from_unknown(input longint limit);
    bit     [31:0] value;
    bit     [31:0] expected;
    longint        first_cycle;
    cycle_limit = limit;
    adc_enable  = 1;
    repeat (RESET_CYCLES) @(posedge clk);
    release_reset(1, REG_ID, value, first_cycle);
    after_reset();
    expected = {16'h5041, 4'd1, 4'd0, 5'b0, BLANKING_EN, BOC_DIRECT_EN, PORT1_EN};
    pa_tb_log::check(value[31:8] == expected[31:8] && value[2:0] == expected[2:0], $sformatf(
                     "ID reads %h in the first cycle, expected %h", value, expected));
    pa_tb_log::check(host.last_waits == 1, $sformatf(
                     "first read took %0d wait states, expected 1", host.last_waits));
  endtask

  // ---- x_start ----
  task automatic test_x_start();
    bit [31:0] value;
    start_from_unknown(2000);
    host.read_ok(REG_STATUS, value);
    pa_tb_log::check(value == 0, $sformatf("STATUS resets to %h", value));
    host.read_ok(REG_IRQ_STATUS, value);
    pa_tb_log::check(value == 0, $sformatf("IRQ_STATUS resets to %h", value));
    host.read_ok(REG_ERROR, value);
    pa_tb_log::check(value == 0, $sformatf("ERROR resets to %h", value));
    host.read_ok(REG_RESULT, value);
    pa_tb_log::check(value == 0, $sformatf("RESULT0 of an empty FIFO reads %h", value));
    wait_cycles(1000);
    pa_tb_log::check(irq === 1'b0, $sformatf("irq is %b with no interrupt enabled", irq));
  endtask

  // ---- short_job ----
  // One pass of two intervals on a 3,600-chip random code at the BPSK(10)
  // rate, so that the second interval adds into the cells. At P = 8 a partial
  // is 900 samples (18,000 cycles), above the 17,000 cycles that keep the
  // FFT clear of overrun.
  task automatic test_short_job();
    pa_tb_code             code;
    pa_tb_job              job;
    pa_tb_satellite        satellite;
    int                    lowpass   [] = new[8];
    bit             [31:0] value;
    start_from_unknown(400_000);
    host.reader_on = 1;
    foreach (lowpass[t]) lowpass[t] = LOWPASS_TAPS[t];
    host.load_taps(0, 0, lowpass);
    code = pa_tb_code::random(3600, rng);
    host.load_code(0, code);
    host.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_JOB_DONE);

    job           = new_job("short", 8'h5A, 0, 3600, 8, 2);
    job.mag_shift = 4;
    satellite     = place(job, code, 300.0, 2.5 * bin_width(job), 50.0, predict_start(job));
    add_other_satellite(0, 45.0);
    host.submit_ok(job);
    wait_idle(350_000);

    check_reports(job_context(0), 1, 0, "short job");
    check_found(job_context(0), 0, satellite, "short job");
    pa_tb_log::check(scoreboard.reports == 1, $sformatf(
                     "%0d reports read, expected 1", scoreboard.reports));
    host.read_ok(REG_IRQ_STATUS, value);
    pa_tb_log::check(value[IRQ_JOB_DONE], "JOB_DONE is not set after the last report");
    pa_tb_log::check(irq === 1'b1, "irq is low with JOB_DONE enabled and set");
    check_idle_status("after the job");
  endtask

  // ---- Test selection ----
  initial begin
    rst_n        = 1'b0;
    cycle        = 0;
    cycle_limit  = 0;
    reset_edges  = 0;
    known_cycles = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "x_start";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    $display("INFO    gate-level test %s seed %0d build %0d%0d%0d", test_name, seed, PORT1_EN,
             BOC_DIRECT_EN, BLANKING_EN);

    create_objects();
    scoreboard.cells_visible = 0;

    fork
      host.reader();
    join_none

    case (test_name)
      "x_start":   test_x_start();
      "short_job": test_short_job();
      default:     pa_tb_log::error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  task automatic finish_test();
    $display("INFO    control outputs checked in %0d cycles after reset", known_cycles);
    $display("INFO    %0d reports compared with the model, worst latency %0d cycles",
             scoreboard.reports, scoreboard.worst_latency);
    $display("INFO    %0d pass starts checked, worst job start %0d cycles after its last event",
             scoreboard.starts_checked, scoreboard.worst_start_delay);
    $display("INFO    %0d cycles simulated", cycle);
    if (pa_tb_log::errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, pa_tb_log::errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

endmodule
