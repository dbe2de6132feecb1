// ============================================================================
// tb_trk_gl.sv : gate-level testbench of the pa_trk netlist
// ============================================================================

module tb_trk_gl;
  import pa_trk_pkg::*;
  import pa_trk_tb_pkg::*;

  `include "pa_trk_tb_harness.svh"

  // ---- Netlist ----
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

  // ---- Tests ----
  `include "pa_trk_tb_tests.svh"

  // ---- x_start ----
  localparam bit [ADDR_W-1:0] CLEARED_REGISTERS[5] = '{
      REG_STATUS,
      REG_THRESHOLD,
      REG_IRQ_ENABLE,
      REG_IRQ_STATUS,
      REG_ERROR
  };

  // Every flop and macro word starts unknown. ID is read with its setup
  // phase in the first cycle after reset, then the state masks, the
  // registers that reset clears, the empty record head and every channel
  // word.
  task automatic test_x_start();
    bit [31:0] value;
    bit        error;
    cycle_limit = 20_000;
    adc_enable  = 1;
    repeat (8) @(posedge clk);
    @(posedge clk);
    adc_restart = 1;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      host.read(REG_ID, value, error);
    join
    host.reset_state();
    pa_tb_log::check(!error && value == EXPECTED_ID, $sformatf(
                     "ID reads %h in the first cycle, expected %h", value, EXPECTED_ID));

    host.read_masks();
    foreach (CLEARED_REGISTERS[r]) begin
      host.read_ok(CLEARED_REGISTERS[r], value);
      pa_tb_log::check(value == 0, $sformatf(
                       "register %h reads %h after reset", CLEARED_REGISTERS[r], value));
    end
    for (int w = 0; w < RECORD_WORDS; w++) begin
      host.read_ok(REG_RECORD + 4 * w, value);
      pa_tb_log::check(value == 0, $sformatf("empty record word %0d reads %h", w, value));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 0; w < CFG_WORDS; w++) begin
        host.read_ok(REG_CHANNEL + CHANNEL_STRIDE * c + 4 * w, value);
        pa_tb_log::check(value == 0, $sformatf(
                         "channel %0d word %0d reads %h after reset", c, w, value));
      end
    end

    wait_cycles(1000);
    pa_tb_log::check(irq === 1'b0, $sformatf("irq is %b with no interrupt enabled", irq));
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
    if ($test$plusargs("VERBOSE")) pa_tb_log::verbose = 1;
    $display("INFO    gate-level test %s seed %0d", test_name, seed);

    create_objects();

    fork
      host.reader();
    join_none

    case (test_name)
      "x_start": test_x_start();
      "smoke":   test_smoke();
      default:   pa_tb_log::error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  task automatic finish_test();
    $display("INFO    control outputs checked in %0d cycles after reset", known_cycles);
    $display("INFO    %0d records compared with the model, %0d counted lost",
             scoreboard.records_checked, scoreboard.records_lost);
    $display("INFO    %0d commands, %0d refusals", scoreboard.commands, scoreboard.refusals);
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
