// ============================================================================
// pa_mit_tb_scoreboard.svh : pin monitor and comparison against the model
// ============================================================================

class pa_mit_tb_scoreboard;
  localparam int MAX_SHOWN = 20;

  pa_mit_tb_model      model;
  virtual pa_mit_tb_if pins;
  virtual pa_tb_bus_if bus;

  // ---- Counts ----
  int                  mismatches;
  longint              outputs_checked;
  longint              reads_checked;
  longint              writes_checked;
  longint              cycles_checked;
  longint              strobes_seen;

  // ---- Monitor ----
  bit                  started;
  bit                  enabled;

  function new(pa_mit_tb_model model, virtual pa_mit_tb_if pins, virtual pa_tb_bus_if bus);
    this.model      = model;
    this.pins       = pins;
    this.bus        = bus;
    mismatches      = 0;
    outputs_checked = 0;
    reads_checked   = 0;
    writes_checked  = 0;
    cycles_checked  = 0;
    strobes_seen    = 0;
    started         = 0;
    enabled         = 1;
  endfunction

  function void mismatch(string message);
    mismatches++;
    pa_tb_log::errors++;
    if (mismatches <= MAX_SHOWN) $error("%s", message);
    if (mismatches == MAX_SHOWN) $display("ERROR   further mismatches are counted, not shown");
  endfunction

  // ---- Monitor ----
  // Pins are read at the rising edge that ends a cycle, before the design's
  // registers take their new values, so every value belongs to `cycle`.
  task run();
    forever begin
      @(posedge pins.clk);
      if (enabled) watch_cycle(pins.cycle);
    end
  endtask

  // Nothing is compared before the first reset, since the design starts
  // from random state
  function void watch_cycle(longint cycle);
    if (pins.rst_n !== 1'b1) begin
      if (pins.rst_n !== 1'b0) mismatch($sformatf("cycle %0d: reset is unknown", cycle));
      model.reset(cycle);
      check_reset_pins(cycle);
      check_outputs(cycle);
      if (started) check_irq(cycle);
      started = 1;
      cycles_checked++;
      return;
    end
    if (!started) return;
    cycles_checked++;

    // The bus ahead of the strobe, since a read returns the state of the
    // cycle before and the model moves on to this cycle with the strobe
    sample_bus(cycle);
    if (pins.adc_valid === 1'b1) begin
      int value_i[NUM_PORTS];
      int value_q[NUM_PORTS];
      strobes_seen++;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if ($isunknown(pins.adc_i[port]) || $isunknown(pins.adc_q[port]))
          mismatch($sformatf("cycle %0d: unknown sample driven on port %0d", cycle, port));
        value_i[port] = int'(pins.adc_i[port]);
        value_q[port] = int'(pins.adc_q[port]);
      end
      model.strobe(cycle, value_i, value_q);
    end else if (pins.adc_valid !== 1'b0) begin
      mismatch($sformatf("cycle %0d: adc_valid is unknown", cycle));
    end
    check_outputs(cycle);
    check_irq(cycle);
  endfunction

  // ---- APB ----
  function void sample_bus(longint cycle);
    bit [31:0] expected_data;
    bit        expected_error;
    if (bus.psel !== 1'b1 || bus.penable !== 1'b1 || bus.pready !== 1'b1) return;
    if ($isunknown(bus.pwrite) || $isunknown(bus.paddr) || $isunknown(bus.pslverr)) begin
      mismatch($sformatf("cycle %0d: unknown APB control at completion", cycle));
      return;
    end
    model.access(cycle, bus.pwrite, bus.paddr, bus.pwdata, bus.pstrb, bus.pprot, expected_data,
                 expected_error);
    if (bus.pslverr !== expected_error)
      mismatch($sformatf(
               "cycle %0d: %s of %h (data %h) pslverr %b, model %b",
               cycle,
               bus.pwrite ? "write" : "read",
               bus.paddr,
               bus.pwdata,
               bus.pslverr,
               expected_error
               ));
    if (bus.pwrite) begin
      writes_checked++;
      return;
    end
    reads_checked++;
    if (bus.prdata !== expected_data)
      mismatch($sformatf(
               "cycle %0d: read of %h (%s) gave %h, model %h",
               cycle,
               bus.paddr,
               model.register_name(
                   bus.paddr
               ),
               bus.prdata,
               expected_data
               ));
  endfunction

  // ---- Sample outputs ----
  function void check_outputs(longint cycle);
    pa_mit_tb_output_t expected;
    model.output_at(cycle, expected);
    if (!expected.valid) begin
      if (pins.out_valid !== 1'b0)
        mismatch($sformatf("cycle %0d: out_valid %b, model 0", cycle, pins.out_valid));
      for (int port = 0; port < NUM_PORTS; port++)
      if (pins.out_i[port] !== '0 || pins.out_q[port] !== '0 || pins.out_blank[port] !== 1'b0)
        mismatch($sformatf(
                 "cycle %0d: port %0d out (%0d, %0d) blank %b with out_valid low",
                 cycle,
                 port,
                 pins.out_i[port],
                 pins.out_q[port],
                 pins.out_blank[port]
                 ));
      return;
    end
    if (pins.out_valid !== 1'b1) begin
      mismatch($sformatf(
               "cycle %0d: out_valid %b, model %b (sample %0d)",
               cycle,
               pins.out_valid,
               expected.valid,
               expected.sample
               ));
      return;
    end
    outputs_checked++;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pins.out_i[port] !== OUT_W'(expected.i[port]) ||
          pins.out_q[port] !== OUT_W'(expected.q[port]) ||
          pins.out_blank[port] !== expected.blank[port])
        mismatch($sformatf(
                 "cycle %0d: port %0d sample %0d out (%0d, %0d) blank %b, model (%0d, %0d) blank %b",
                 cycle,
                 port,
                 expected.sample,
                 pins.out_i[port],
                 pins.out_q[port],
                 pins.out_blank[port],
                 expected.i[port],
                 expected.q[port],
                 expected.blank[port]
                 ));
    end
  endfunction

  function void check_irq(longint cycle);
    bit expected = model.irq_at(cycle);
    if (bus.irq !== expected)
      mismatch($sformatf("cycle %0d: irq %b, model %b", cycle, bus.irq, expected));
  endfunction

  // No transfer completes while reset is asserted
  function void check_reset_pins(longint cycle);
    if (bus.pready === 1'b1) mismatch($sformatf("cycle %0d: pready high in reset", cycle));
    if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1)
      mismatch($sformatf("cycle %0d: APB transfer completed in reset", cycle));
  endfunction

  // ---- End of test ----
  function void final_check();
    pa_tb_log::info($sformatf(
                    "scoreboard: %0d output strobes, %0d reads, %0d writes, %0d cycles compared",
                    outputs_checked,
                    reads_checked,
                    writes_checked,
                    cycles_checked
                    ));
    pa_tb_log::info($sformatf(
                    "model: %0d windows closed, %0d applies taken, %0d accesses refused",
                    model.windows_closed,
                    model.applies,
                    model.refusals
                    ));
    if (mismatches != 0) pa_tb_log::info($sformatf("scoreboard: %0d mismatches", mismatches));
  endfunction
endclass
