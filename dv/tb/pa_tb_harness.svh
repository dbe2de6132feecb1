// ============================================================================
// pa_tb_harness.svh : clock, pins and drivers of both testbench tops
// ============================================================================

// Include this inside the module ahead of the pa_top instance, whose
// connections use the nets declared here. The module must define
// finish_test(), which the watchdog calls.

// ---- Clock and reset ----
// Half of the 2.444 ns period, in whatever time unit the simulator uses
localparam int HALF_PERIOD = 1222;

logic   clk;
logic   rst_n;
longint cycle;

initial begin
  clk = 1'b0;
  forever #(HALF_PERIOD) clk = ~clk;
end

always @(posedge clk) cycle <= cycle + 1;

// ---- Pins ----
logic                       adc_valid[NUM_PORTS];
logic signed [SAMPLE_W-1:0] adc_i    [NUM_PORTS];
logic signed [SAMPLE_W-1:0] adc_q    [NUM_PORTS];
logic                       irq;

pa_tb_bus_if bus (.clk(clk));

assign bus.rst_n = rst_n;
assign bus.cycle = cycle;
assign bus.irq   = irq;

// ---- Testbench objects ----
pa_tb_host         host;
pa_tb_rng          rng;
pa_tb_plant        plant;
pa_tb_stream       streams     [NUM_PORTS];
pa_tb_blanker      blankers    [NUM_PORTS];
pa_tb_cell_monitor monitor;
pa_tb_scoreboard   scoreboard;
string             test_name;
longint unsigned   seed;
longint            cycle_limit;

function automatic void create_objects();
  rng   = new(seed);
  plant = new(seed);
  foreach (streams[p]) begin
    streams[p]  = new();
    blankers[p] = new(streams[p], BLANKING_EN);
  end
  monitor         = new();
  scoreboard      = new(monitor, streams, blankers);
  host            = new(bus);
  host.scoreboard = scoreboard;
  host.streams    = streams;
  host.blankers   = blankers;
endfunction

// ---- ADC drivers ----
// A strobe every fifth cycle per port, port 1 two cycles after port 0.
// Setting adc_restart makes the next falling edge a port 0 strobe, and
// port 1 strobes two cycles later.
int                adc_phase   [NUM_PORTS];
bit                adc_restart;
bit                adc_enable;

initial begin
  adc_restart = 0;
  adc_enable  = 0;
  adc_phase   = '{0, 2};
  foreach (adc_valid[p]) begin
    adc_valid[p] = 1'b0;
    adc_i[p]     = '0;
    adc_q[p]     = '0;
  end
end

always @(negedge clk) begin
  for (int port = 0; port < NUM_PORTS; port++) begin
    byte value_i;
    byte value_q;
    if (adc_restart) adc_phase[port] = (port == 0) ? 0 : 3;
    else adc_phase[port] = (adc_phase[port] == STROBE_CYCLES - 1) ? 0 : adc_phase[port] + 1;
    if (adc_enable && adc_phase[port] == 0 && plant != null) begin
      plant.sample(port, streams[port].size(), value_i, value_q);
      adc_valid[port] = 1'b1;
      adc_i[port]     = value_i[SAMPLE_W-1:0];
      adc_q[port]     = value_q[SAMPLE_W-1:0];
    end else begin
      adc_valid[port] = 1'b0;
    end
  end
  adc_restart = 0;
end

// Strobes that the design counts, with their input index
always @(posedge clk) begin
  if (streams[0] != null) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rst_n !== 1'b1) begin
        if (streams[port].size() != 0) streams[port].clear();
      end else if (adc_valid[port] === 1'b1) begin
        streams[port].push(byte'(adc_i[port]), byte'(adc_q[port]), cycle);
      end
    end
  end
end

// ---- Bus monitor ----
always @(posedge clk) begin
  if (scoreboard != null && rst_n === 1'b1)
    scoreboard.sample_bus(bus.psel, bus.penable, bus.pwrite, bus.pready, bus.pslverr, bus.paddr,
                          bus.pwdata, bus.pstrb, cycle);
end

// ---- Watchdog ----
always @(posedge clk) begin
  if (cycle_limit > 0 && cycle > cycle_limit) begin
    pa_tb_log::error($sformatf(
                     "watchdog: test %s still running after %0d cycles", test_name, cycle_limit));
    finish_test();
  end
end
