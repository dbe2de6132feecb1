// ============================================================================
// pa_trk_tb_harness.svh : clock, pins and drivers of the tracker testbenches
// ============================================================================

// Include inside the module ahead of the pa_trk instance. The module must
// define finish_test(), which the watchdog calls.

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
logic                adc_valid;
logic [SAMPLE_W-1:0] adc0_i;
logic [SAMPLE_W-1:0] adc0_q;
logic [SAMPLE_W-1:0] adc1_i;
logic [SAMPLE_W-1:0] adc1_q;
logic                irq;

pa_tb_bus_if bus (.clk(clk));

assign bus.rst_n = rst_n;
assign bus.cycle = cycle;
assign bus.irq   = irq;

// ---- Testbench objects ----
pa_trk_tb_host       host;
pa_tb_rng            rng;
pa_tb_plant          plant;
pa_trk_tb_samples    samples;
pa_trk_tb_model      model;
pa_trk_tb_scoreboard scoreboard;
string               test_name;
longint unsigned     seed;
longint              cycle_limit;

function automatic void create_objects();
  rng             = new(seed);
  plant           = new(seed);
  samples         = new();
  model           = new(samples);
  scoreboard      = new(model);
  host            = new(bus);
  host.scoreboard = scoreboard;
endfunction

// ---- ADC driver ----
// One strobe every adc_period cycles. A gap queued in adc_gaps replaces
// the period once, and adc_restart makes the next falling edge a strobe.
bit adc_enable;
bit adc_restart;
int adc_period;
int adc_countdown;
int adc_gaps      [$];

initial begin
  adc_enable    = 0;
  adc_restart   = 0;
  adc_period    = STROBE_CYCLES;
  adc_countdown = 0;
  adc_valid     = 1'b0;
  adc0_i        = '0;
  adc0_q        = '0;
  adc1_i        = '0;
  adc1_q        = '0;
end

always @(negedge clk) begin
  adc_valid = 1'b0;
  if (adc_restart) adc_countdown = 0;
  adc_restart = 0;
  if (adc_enable && plant != null) begin
    if (adc_countdown == 0) begin
      byte value_i;
      byte value_q;
      plant.sample(0, samples.size(), value_i, value_q);
      adc0_i = value_i[SAMPLE_W-1:0];
      adc0_q = value_q[SAMPLE_W-1:0];
      plant.sample(1, samples.size(), value_i, value_q);
      adc1_i        = value_i[SAMPLE_W-1:0];
      adc1_q        = value_q[SAMPLE_W-1:0];
      adc_valid     = 1'b1;
      adc_countdown = (adc_gaps.size() > 0 ? adc_gaps.pop_front() : adc_period) - 1;
    end else begin
      adc_countdown--;
    end
  end
end

// ---- Accepted strobes ----
// A strobe counts when no strobe was accepted in the four cycles before it
longint last_strobe;
bit     strobe_since_reset;

always @(posedge clk) begin
  if (samples != null) begin
    if (rst_n !== 1'b1) begin
      if (samples.size() != 0 || samples.ignored != 0) samples.clear();
      strobe_since_reset = 0;
    end else if (adc_valid === 1'b1) begin
      if (!strobe_since_reset || cycle - last_strobe >= STROBE_CYCLES) begin
        samples.push($signed(adc0_i), $signed(adc0_q), $signed(adc1_i), $signed(adc1_q), cycle);
        last_strobe        = cycle;
        strobe_since_reset = 1;
      end else begin
        samples.ignored++;
        samples.ignored_last_cycle = cycle;
      end
    end
  end
end

// ---- Bus monitor ----
always @(posedge clk) begin
  if (scoreboard != null)
    scoreboard.sample_bus(rst_n, bus.psel, bus.penable, bus.pwrite, bus.pready, bus.pslverr,
                          bus.paddr, bus.pwdata, bus.prdata, cycle);
end

// ---- Watchdog ----
always @(posedge clk) begin
  if (cycle_limit > 0 && cycle > cycle_limit) begin
    pa_tb_log::error($sformatf(
                     "watchdog: test %s still running after %0d cycles", test_name, cycle_limit));
    finish_test();
  end
end
