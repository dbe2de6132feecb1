// ============================================================================
// pa_mit_tb_env.svh : sample sources, strobe driver and test environment
// ============================================================================

localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
localparam int ADC_MIN = -(1 << (ADC_W - 1));

function automatic int pa_mit_tb_adc_clip(real value);
  int level = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  if (level > ADC_MAX) level = ADC_MAX;
  if (level < ADC_MIN) level = ADC_MIN;
  return level;
endfunction

// ----------------------------------------------------------------------------
// Sample sources
// ----------------------------------------------------------------------------
// A source gives the ADC codes of one port for the strobe that will get
// sample count `count`. The base class gives zeros.
class pa_mit_tb_source;
  virtual function void next(int port, longint count, output int value_i, output int value_q);
    value_i = 0;
    value_q = 0;
  endfunction
endclass

// ---- Uniform random codes ----
class pa_mit_tb_random_source extends pa_mit_tb_source;
  pa_tb_rng rng;
  int       low;
  int       high;

  function new(pa_tb_rng rng, int low = ADC_MIN, int high = ADC_MAX);
    this.rng  = rng;
    this.low  = low;
    this.high = high;
  endfunction

  virtual function void next(int port, longint count, output int value_i, output int value_q);
    value_i = rng.range(low, high);
    value_q = rng.range(low, high);
  endfunction
endclass

// ---- Directed arrays ----
// Entry j of a port's arrays goes to sample count first + j. Counts outside
// the arrays take the background source.
class pa_mit_tb_array_source extends pa_mit_tb_source;
  longint          first;
  int              sample_i   [NUM_PORTS][$];
  int              sample_q   [NUM_PORTS][$];
  pa_mit_tb_source background;

  function new(longint first = 0, pa_mit_tb_source background = null);
    this.first      = first;
    this.background = background;
  endfunction

  function void push(int port, int value_i, int value_q);
    sample_i[port].push_back(value_i);
    sample_q[port].push_back(value_q);
  endfunction

  virtual function void next(int port, longint count, output int value_i, output int value_q);
    longint index = count - first;
    if (index >= 0 && index < sample_i[port].size()) begin
      value_i = sample_i[port][index];
      value_q = sample_q[port][index];
    end else if (background != null) begin
      background.next(port, count, value_i, value_q);
    end else begin
      value_i = 0;
      value_q = 0;
    end
  endfunction
endclass

// ---- Pattern of noise, tones and pulses ----
// Tones and pulses are placed by sample count, so a test can aim them at a
// count that it knows. Amplitudes are in ADC LSB.
class pa_mit_tb_tone;
  int     port;
  real    amplitude;
  real    frequency;
  real    drift;
  longint onset;
  longint stop;
endclass

class pa_mit_tb_pulse;
  int     port;
  longint first;
  longint length;
  real    amplitude;
  real    frequency;
endclass

class pa_mit_tb_pattern_source extends pa_mit_tb_source;
  pa_tb_rng       rng;
  real            noise_sigma;
  pa_mit_tb_tone  tones       [$];
  pa_mit_tb_pulse pulses      [$];

  function new(pa_tb_rng rng, real noise_sigma = 4.0);
    this.rng         = rng;
    this.noise_sigma = noise_sigma;
  endfunction

  // A stop count below 0 leaves the tone on
  function pa_mit_tb_tone add_tone(int port, real amplitude, real frequency, longint onset = 0,
                                   longint stop = -1, real drift = 0.0);
    pa_mit_tb_tone tone = new();
    tone.port      = port;
    tone.amplitude = amplitude;
    tone.frequency = frequency;
    tone.drift     = drift;
    tone.onset     = onset;
    tone.stop      = stop;
    tones.push_back(tone);
    return tone;
  endfunction

  function pa_mit_tb_pulse add_pulse(int port, longint first, longint length, real amplitude,
                                     real frequency = 0.4e6);
    pa_mit_tb_pulse pulse = new();
    pulse.port      = port;
    pulse.first     = first;
    pulse.length    = length;
    pulse.amplitude = amplitude;
    pulse.frequency = frequency;
    pulses.push_back(pulse);
    return pulse;
  endfunction

  virtual function void next(int port, longint count, output int value_i, output int value_q);
    real two_pi = 2.0 * 3.14159265358979323846;
    real sum_i = 0.0;
    real sum_q = 0.0;
    if (noise_sigma > 0.0) begin
      sum_i = noise_sigma * rng.gauss();
      sum_q = noise_sigma * rng.gauss();
    end
    foreach (tones[t]) begin
      pa_mit_tb_tone tone = tones[t];
      if (tone.port == port && count >= tone.onset && (tone.stop < 0 || count < tone.stop)) begin
        real time_s = real'(count - tone.onset) / ADC_RATE;
        real angle = two_pi * (tone.frequency * time_s + 0.5 * tone.drift * time_s * time_s);
        sum_i += tone.amplitude * $cos(angle);
        sum_q += tone.amplitude * $sin(angle);
      end
    end
    foreach (pulses[p]) begin
      pa_mit_tb_pulse pulse = pulses[p];
      if (pulse.port == port && count >= pulse.first && count < pulse.first + pulse.length) begin
        real angle = two_pi * pulse.frequency * real'(count) / ADC_RATE;
        sum_i += pulse.amplitude * $cos(angle);
        sum_q += pulse.amplitude * $sin(angle);
      end
    end
    value_i = pa_mit_tb_adc_clip(sum_i);
    value_q = pa_mit_tb_adc_clip(sum_q);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------
typedef enum int {
  SPACING_REGULAR,
  SPACING_IRREGULAR,
  SPACING_RATE
} pa_mit_tb_spacing_e;

class pa_mit_tb_env;
  localparam int ACCEPT_RING = 4096;

  virtual pa_mit_tb_if pins;
  virtual pa_tb_bus_if bus;
  longint unsigned     seed;
  pa_tb_rng            rng;
  pa_mit_tb_model      model;
  pa_mit_tb_scoreboard scoreboard;
  pa_mit_tb_host       host;
  pa_mit_tb_source     source;
  longint              cycle_limit;

  // ---- Strobe spacing ----
  // REGULAR strobes every `period` cycles. IRREGULAR draws each gap from
  // STROBE_SPACING to max_gap. RATE adds, with rate_percent chance, a strobe
  // 1 to STROBE_SPACING - 1 cycles after an accepted one, which the block
  // must ignore. A gap queued in `gaps` replaces the drawn one once.
  pa_mit_tb_spacing_e  spacing;
  int                  period;
  int                  max_gap;
  int                  rate_percent;
  int                  gaps              [          $];
  bit                  strobes_on;
  bit                  restart;
  int                  countdown;
  longint              next_strobe;

  // ---- Strobes seen at the pins ----
  // The env applies the strobe rule itself, so that it knows the count of
  // the next accepted strobe in every cycle.
  longint              accepted;
  longint              ignored;
  longint              outputs;
  longint              last_accept_cycle;
  bit                  any_accepted;
  longint              total_accepted;
  longint              total_outputs;
  longint              accept_cycles     [ACCEPT_RING];

  // ---- Output log ----
  // With record_outputs set, entry k of a port holds the output of accepted
  // strobe k, which carries sample k - DELAY_SAMPLES.
  bit                  record_outputs;
  byte                 output_i          [  NUM_PORTS] [$];
  byte                 output_q          [  NUM_PORTS] [$];
  bit                  output_blank      [  NUM_PORTS] [$];

  function new(virtual pa_mit_tb_if pins, virtual pa_tb_bus_if bus, longint unsigned seed);
    this.pins         = pins;
    this.bus          = bus;
    this.seed         = seed;
    rng               = new(seed);
    model             = new();
    scoreboard        = new(model, pins, bus);
    host              = new(bus);
    source            = new();
    cycle_limit       = 0;
    spacing           = SPACING_REGULAR;
    period            = STROBE_SPACING;
    max_gap           = 2 * STROBE_SPACING;
    rate_percent      = 10;
    strobes_on        = 0;
    restart           = 0;
    countdown         = 0;
    next_strobe       = 0;
    accepted          = 0;
    ignored           = 0;
    outputs           = 0;
    any_accepted      = 0;
    last_accept_cycle = 0;
    total_accepted    = 0;
    total_outputs     = 0;
    record_outputs    = 0;
    pins.rst_n        = 1'b0;
    pins.adc_valid    = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      pins.adc_i[port] = '0;
      pins.adc_q[port] = '0;
    end
  endfunction

  // ---- Processes ----
  task start();
    fork
      drive();
      watch();
      scoreboard.run();
    join_none
  endtask

  // ---- Strobe driver ----
  // Inputs change on the falling edge. A strobe that will be ignored carries
  // random codes, so that a block that took it would show it at the output.
  function int next_gap();
    if (gaps.size() > 0) return gaps.pop_front();
    case (spacing)
      SPACING_IRREGULAR: return rng.range(STROBE_SPACING, max_gap);
      SPACING_RATE:
      if (rng.range(1, 100) <= rate_percent) return rng.range(1, STROBE_SPACING - 1);
      else return rng.range(STROBE_SPACING, max_gap);
      default: return period;
    endcase
  endfunction

  function bit would_accept(longint at_cycle);
    return !any_accepted || at_cycle - last_accept_cycle >= STROBE_SPACING;
  endfunction

  task drive();
    forever begin
      @(negedge pins.clk);
      pins.adc_valid = 1'b0;
      if (restart) countdown = 0;
      restart = 0;
      if (!strobes_on) continue;
      if (countdown > 0) begin
        countdown--;
        continue;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        int value_i;
        int value_q;
        if (would_accept(pins.cycle)) source.next(port, accepted, value_i, value_q);
        else begin
          value_i = rng.range(ADC_MIN, ADC_MAX);
          value_q = rng.range(ADC_MIN, ADC_MAX);
        end
        pins.adc_i[port] = value_i[ADC_W-1:0];
        pins.adc_q[port] = value_q[ADC_W-1:0];
      end
      pins.adc_valid = 1'b1;
      countdown      = next_gap() - 1;
      next_strobe    = pins.cycle + countdown + 1;
    end
  endtask

  // ---- Strobe and output counts ----
  task watch();
    forever begin
      @(posedge pins.clk);
      if (pins.rst_n !== 1'b1) begin
        accepted     = 0;
        outputs      = 0;
        any_accepted = 0;
        clear_outputs();
        continue;
      end
      if (pins.adc_valid === 1'b1) begin
        if (would_accept(pins.cycle)) begin
          accept_cycles[accepted%ACCEPT_RING] = pins.cycle;
          accepted++;
          total_accepted++;
          last_accept_cycle = pins.cycle;
          any_accepted      = 1;
        end else begin
          ignored++;
        end
      end
      if (pins.out_valid === 1'b1) begin
        if (record_outputs) begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            while (output_i[port].size() < outputs) begin
              output_i[port].push_back(0);
              output_q[port].push_back(0);
              output_blank[port].push_back(0);
            end
            output_i[port].push_back(byte'(pins.out_i[port]));
            output_q[port].push_back(byte'(pins.out_q[port]));
            output_blank[port].push_back(pins.out_blank[port]);
          end
        end
        outputs++;
        total_outputs++;
      end
    end
  endtask

  // Cycle in which strobe `count` was accepted, for recent strobes
  function longint accept_cycle(longint count);
    if (count >= accepted || count < accepted - ACCEPT_RING) begin
      pa_tb_log::error($sformatf("accept cycle of strobe %0d asked at strobe %0d", count, accepted
                       ));
      return -1;
    end
    return accept_cycles[count%ACCEPT_RING];
  endfunction

  function void clear_outputs();
    for (int port = 0; port < NUM_PORTS; port++) begin
      output_i[port].delete();
      output_q[port].delete();
      output_blank[port].delete();
    end
  endfunction

  // ---- Strobe control ----
  // The first strobe comes at the next falling edge
  function void resume();
    strobes_on = 1;
    restart    = 1;
  endfunction

  function void stop();
    strobes_on = 0;
  endfunction

  // Cycle and count of the strobe `ahead` strobes after the next one, at
  // regular spacing. The call waits for a rising edge, so that every strobe
  // driven so far has been counted.
  task plan_strobe(input int ahead, output longint at_cycle, output longint count);
    @(posedge pins.clk);
    #1;
    at_cycle = next_strobe + longint'(ahead) * period;
    count    = accepted + ahead;
  endtask

  // ---- Waits ----
  task wait_cycles(longint count);
    repeat (count) @(posedge pins.clk);
  endtask

  // Until `count` strobes have been accepted since reset
  task wait_count(longint count);
    while (accepted < count) @(posedge pins.clk);
  endtask

  task wait_strobes(longint count);
    wait_count(accepted + count);
  endtask

  // Keeps strobes running until every sample accepted so far has left the
  // block, then lets the last output strobe pass
  task drain();
    bit was_on = strobes_on;
    if (!strobes_on) resume();
    wait_strobes(DELAY_SAMPLES + 1);
    if (!was_on) stop();
    wait_cycles(OUTPUT_DELAY + 2);
  endtask

  // ---- Reset ----
  // rst_n falls and rises on a falling edge. With `then_read` set, a read
  // of `address` starts in the first cycle after the reset ends.
  task reset(int cycles = 8, bit then_read = 0, bit [ADDR_W-1:0] address = '0);
    bit [31:0] value;
    bit        error;
    @(negedge pins.clk);
    pins.rst_n = 1'b0;
    repeat (cycles) @(negedge pins.clk);
    if (then_read) host.bus_lock.get(1);
    pins.rst_n = 1'b1;
    host.reset_state();
    if (then_read) begin
      host.transfer_body(1'b0, address, 32'h0, 4'h0, value, error);
      host.bus_lock.put(1);
    end
  endtask

  // ---- End of test ----
  function void finish();
    pa_tb_log::info($sformatf(
                    "%0d strobes accepted, %0d ignored, %0d output strobes",
                    total_accepted,
                    ignored,
                    total_outputs
                    ));
    scoreboard.final_check();
  endfunction
endclass
