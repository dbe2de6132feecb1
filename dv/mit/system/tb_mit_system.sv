// ============================================================================
// tb_mit_system.sv : pa_mit driving pa_trk under a tone
// ============================================================================

module tb_mit_system;
  import pa_trk_pkg::*;
  import pa_trk_tb_pkg::*;

  // The tracker's harness holds the clock, its reset, APB host, plant,
  // model and scoreboard. Its ADC driver stays off, since pa_trk takes its
  // samples from pa_mit.
  `include "pa_trk_tb_harness.svh"

  // ---- Front end pins ----
  logic mit_irq;
  pa_tb_bus_if mit_bus (.clk(clk));
  pa_mit_tb_if mit_pins (.clk(clk));

  assign mit_bus.rst_n  = mit_pins.rst_n;
  assign mit_bus.cycle  = cycle;
  assign mit_bus.irq    = mit_irq;
  assign mit_pins.cycle = cycle;

  // ---- Designs ----
  pa_mit mit (
      .clk       (clk),
      .rst_n     (mit_pins.rst_n),
      .adc_valid (mit_pins.adc_valid),
      .adc0_i    (mit_pins.adc_i[0]),
      .adc0_q    (mit_pins.adc_q[0]),
      .adc1_i    (mit_pins.adc_i[1]),
      .adc1_q    (mit_pins.adc_q[1]),
      .out_valid (mit_pins.out_valid),
      .out0_i    (mit_pins.out_i[0]),
      .out0_q    (mit_pins.out_q[0]),
      .out1_i    (mit_pins.out_i[1]),
      .out1_q    (mit_pins.out_q[1]),
      .out0_blank(mit_pins.out_blank[0]),
      .out1_blank(mit_pins.out_blank[1]),
      .psel      (mit_bus.psel),
      .penable   (mit_bus.penable),
      .pwrite    (mit_bus.pwrite),
      .paddr     (mit_bus.paddr),
      .pwdata    (mit_bus.pwdata),
      .pstrb     (mit_bus.pstrb),
      .pprot     (mit_bus.pprot),
      .pready    (mit_bus.pready),
      .prdata    (mit_bus.prdata),
      .pslverr   (mit_bus.pslverr),
      .irq       (mit_irq)
  );

  pa_trk dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(mit_pins.out_valid),
      .adc0_i   (mit_pins.out_i[0]),
      .adc0_q   (mit_pins.out_q[0]),
      .adc1_i   (mit_pins.out_i[1]),
      .adc1_q   (mit_pins.out_q[1]),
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

  // ---- Tracker helpers ----
  `include "pa_trk_tb_tests.svh"

  // ---- Front end environment ----
  pa_mit_tb_pkg::pa_mit_tb_env mit_env;

  // ---- Tracker samples from the front end's model ----
  // Each output strobe of pa_mit is a strobe of pa_trk. The strobe is seen
  // at the edge that ends its cycle, and the front end model's output for
  // that cycle is taken at the next falling edge, once the front end's
  // scoreboard has moved the model to it.
  bit                          mit_strobe;
  longint                      mit_strobe_cycle;

  always @(posedge clk) begin
    mit_strobe       = rst_n === 1'b1 && mit_pins.out_valid === 1'b1;
    mit_strobe_cycle = cycle;
  end

  always @(negedge clk) begin
    pa_mit_tb_pkg::pa_mit_tb_output_t expected;
    if (mit_env != null && samples != null && mit_strobe) begin
      mit_env.model.output_at(mit_strobe_cycle, expected);
      if (!expected.valid)
        pa_tb_log::error($sformatf(
                         "cycle %0d: pa_mit strobes where its model does not", mit_strobe_cycle));
      samples.push(byte'(expected.i[0]), byte'(expected.q[0]), byte'(expected.i[1]),
                   byte'(expected.q[1]), mit_strobe_cycle);
    end
  end

  // ----------------------------------------------------------------------------
  // tone: a C/A channel on port 0 behind a 30 dB tone at +1.7 MHz
  // ----------------------------------------------------------------------------
  // verilog_format: off
  localparam longint SYSTEM_ONSET     = 2000;
  localparam int     SYSTEM_INTERVALS = 2;
  localparam int     SYSTEM_CHANNEL   = 13;
  // verilog_format: on

  task automatic test_tone();
    pa_mit_system_pkg::pa_mit_system_source source = new(plant);
    pa_trk_tb_signal                        ca;
    pa_trk_tb_config                        cfg;
    pa_tb_satellite                         satellite;
    pa_tb_tone                              tone;
    longint                                 start;
    real                                    delay = real'(pa_mit_tb_spec_pkg::DELAY_SAMPLES);

    // Tracker out of reset, with no strobe until the front end runs
    cycle_limit = longint'(SYSTEM_INTERVALS + 4) * INTERVAL_1MS * STROBE_CYCLES + 200_000;
    rst_n       = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    host.reset_state();
    host.reader_on = 1;
    host.load_families();

    // The tracker sees plant sample k as its sample k + DELAY_SAMPLES, so the
    // satellite is moved that much ahead
    ca        = new(SIGNAL_CA, 7, 0, -3100.0, 47.0, rng);
    start     = block_ahead(3) + 99;
    cfg       = ca.channel_config(start, 40, 'h4000, 1, 3, 6);
    satellite = ca.make_satellite(start, 40, cfg.code_frac);
    satellite.chip_phase += satellite.chip_rate * delay / ADC_RATE;
    satellite.carrier_phase += 2.0 * 3.14159265358979323846 * satellite.doppler * delay / ADC_RATE;
    plant.add_satellite(satellite);
    tone = new(0, pa_mit_tb_pkg::TRIAL_L1_TONE, pa_mit_tb_pkg::TRIAL_JNR, SYSTEM_ONSET);
    plant.add_tone(tone);
    for (int port = 0; port < NUM_PORTS; port++) plant.set_adc_gain_total(port);

    // Front end set as in the trials, then the channel, then the strobes
    mit_env.source = source;
    mit_env.reset();
    for (int port = 0; port < pa_mit_tb_spec_pkg::NUM_PORTS; port++)
      mit_env.host.configure(port, pa_mit_tb_pkg::trial_settings(
                             plant.adc_gain[port] * plant.noise_sigma, 1'b0), 1'b1);
    host.configure(SYSTEM_CHANNEL, cfg);
    host.start_ok(SYSTEM_CHANNEL);
    mit_env.resume();

    run_intervals(start, SYSTEM_INTERVALS, INTERVAL_1MS);
    report_prompt(SYSTEM_CHANNEL);
    mit_env.stop();
  endtask

  // ---- Test selection ----
  initial begin
    rst_n       = 1'b0;
    cycle       = 0;
    cycle_limit = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tone";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("INFO    test %s seed %0d", test_name, seed);

    create_objects();
    mit_env = new(mit_pins, mit_bus, seed);
    mit_env.start();
    fork
      host.reader();
    join_none

    case (test_name)
      "tone":  test_tone();
      default: pa_tb_log::error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  // Errors of both testbench packages count
  task automatic finish_test();
    int errors;
    mit_env.finish();
    errors = pa_tb_log::errors + pa_mit_tb_pkg::pa_tb_log::errors;
    $display("INFO    %0d records compared with the model, %0d cycles simulated",
             scoreboard.records_checked, cycle);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $error("test %s failed", test_name);
      $finish;
    end
  endtask

endmodule
