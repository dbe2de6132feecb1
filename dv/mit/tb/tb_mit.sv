// ============================================================================
// tb_mit.sv : top-level testbench of Pasilla-MIT
// ============================================================================

module tb_mit;
  import pa_mit_tb_spec_pkg::*;
  import pa_mit_tb_pkg::*;

  // ---- Clock ----
  // Half of the 2.444 ns period, in whatever time unit the simulator uses
  localparam int HALF_PERIOD = 1222;

  logic   clk;
  longint cycle;
  logic   irq;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---- Pins ----
  pa_tb_bus_if bus (.clk(clk));
  pa_mit_tb_if pins (.clk(clk));

  assign bus.rst_n = pins.rst_n;
  assign bus.cycle = cycle;
  assign bus.irq = irq;
  assign pins.cycle = cycle;

  // ---- Design ----
  pa_mit dut (
      .clk       (clk),
      .rst_n     (pins.rst_n),
      .adc_valid (pins.adc_valid),
      .adc0_i    (pins.adc_i[0]),
      .adc0_q    (pins.adc_q[0]),
      .adc1_i    (pins.adc_i[1]),
      .adc1_q    (pins.adc_q[1]),
      .out_valid (pins.out_valid),
      .out0_i    (pins.out_i[0]),
      .out0_q    (pins.out_q[0]),
      .out1_i    (pins.out_i[1]),
      .out1_q    (pins.out_q[1]),
      .out0_blank(pins.out_blank[0]),
      .out1_blank(pins.out_blank[1]),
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

  // ---- Environment ----
  pa_mit_tb_env    env;
  string           test_name;
  longint unsigned seed;

  `include "pa_mit_tb_coverage.svh"

  // ---- Watchdog ----
  // Tests set their own limit in env.cycle_limit, in clock cycles.
  always @(posedge clk) begin
    if (env != null && env.cycle_limit > 0 && cycle > env.cycle_limit) begin
      pa_tb_log::error(
          $sformatf("watchdog: test %s still running after %0d cycles", test_name, env.cycle_limit
          ));
      finish_test();
    end
  end

  // ---- Trace ----
  // +TRACE logs every completed APB transfer and every reset cycle
  bit trace;
  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace && pins.rst_n !== 1'b1) $display("TRACE   cycle %0d reset", cycle);
    if (trace && bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1)
      $display(
          "TRACE   cycle %0d %s %h data %h%s",
          cycle,
          bus.pwrite ? "write" : "read ",
          bus.paddr,
          bus.pwrite ? bus.pwdata : bus.prdata,
          bus.pslverr === 1'b1 ? " refused" : ""
      );
  end

  // ---- Test selection ----
  // Tests of the targets are looked up last, by run_target_test.
  task automatic run_test(string name);
    bit found;
    run_named_test(env, name, found);
    if (!found) run_target_test(env, name, found);
    if (!found) pa_tb_log::error($sformatf("no test named %s", name));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($test$plusargs("VERBOSE")) pa_tb_log::verbose = 1;
    $display("INFO    test %s seed %0d", test_name, seed);

    env = new(pins, bus, seed);
    env.start();

    // Tests start after the first rising edge, because the clock's first
    // value at time 0 counts as a falling edge in some simulators and not in
    // others.
    @(posedge clk);
    run_test(test_name);
    finish_test();
  end

  task automatic finish_test();
    env.finish();
    sample_coverage();
    $display("INFO    %0d cycles simulated", cycle);
    if (pa_tb_log::errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, pa_tb_log::errors);
      $error("test %s failed", test_name);
      $finish;
    end
  endtask

endmodule
