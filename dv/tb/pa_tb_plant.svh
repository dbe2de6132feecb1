// ============================================================================
// pa_tb_plant.svh : RF front-end plant with satellites and bursts
// ============================================================================

// ---- Satellite ----
// chip_rate includes the code Doppler. The chip phase counts chips of the
// tiered code at input index 0. A satellite with a pilot code carries a data
// and a pilot component on the same chip phase, the pilot turned by
// pilot_phase radians and holding pilot_share of the power. Data symbols
// last symbol_epochs primary periods each and repeat.
class pa_tb_satellite;
  int        port;
  pa_tb_code code;
  bit        boc;
  real       chip_rate;
  real       chip_phase;
  real       doppler;
  real       carrier_phase;
  real       cn0;

  // ---- Second component, symbols and ramps ----
  pa_tb_code pilot;
  real       pilot_share;
  real       pilot_phase;
  bit        symbols        [];
  int        symbol_epochs;
  real       chip_rate_ramp;
  real       doppler_ramp;

  function new(int port, pa_tb_code code, real chip_rate, real chip_phase, real doppler, real cn0,
               bit boc = 0);
    this.port          = port;
    this.code          = code;
    this.chip_rate     = chip_rate;
    this.chip_phase    = chip_phase;
    this.doppler       = doppler;
    this.cn0           = cn0;
    this.boc           = boc;
    this.carrier_phase = 0.0;
    pilot              = null;
    pilot_share        = 0.5;
    pilot_phase        = 0.0;
    symbol_epochs      = 1;
    chip_rate_ramp     = 0.0;
    doppler_ramp       = 0.0;
  endfunction

  // Ramps are in chips per second and Hz per second from input index 0
  function real phase_at(real k);
    real phase = chip_phase + chip_rate * k / ADC_RATE;
    if (chip_rate_ramp != 0.0) phase += 0.5 * chip_rate_ramp * (k / ADC_RATE) * (k / ADC_RATE);
    return phase;
  endfunction

  function real angle_at(real k);
    real two_pi = 2.0 * 3.14159265358979323846;
    real angle = two_pi * doppler * k / ADC_RATE + carrier_phase;
    if (doppler_ramp != 0.0) angle += two_pi * 0.5 * doppler_ramp * (k / ADC_RATE) * (k / ADC_RATE);
    return angle;
  endfunction

  // Sign of one component at a chip phase, with the BOC subcarrier
  function real component(pa_tb_code component_code, real phase);
    longint chip = longint'($floor(phase));
    real    value = component_code.chip(chip) ? -1.0 : 1.0;
    if (boc && (phase - $floor(phase)) >= 0.5) value = -value;
    return value;
  endfunction

  // Data symbol at a chip phase, counted in periods of the data code
  function real symbol(real phase);
    longint period;
    longint index;
    if (symbols.size() == 0) return 1.0;
    period = longint'($floor(phase / real'(code.length() * symbol_epochs)));
    index  = period % symbols.size();
    if (index < 0) index += symbols.size();
    return symbols[index] ? -1.0 : 1.0;
  endfunction
endclass

// ---- Interference burst ----
class pa_tb_burst;
  int     port;
  longint first;
  longint length;
  real    amplitude;
  real    frequency;

  function new(int port, longint first, longint length, real amplitude, real frequency = 1.3e6);
    this.port      = port;
    this.first     = first;
    this.length    = length;
    this.amplitude = amplitude;
    this.frequency = frequency;
  endfunction
endclass

// ---- Plant ----
// Complex noise of unit variance per component, quantized to 4 bits with a
// fixed step that an AGC would hold at 2.5 LSB of noise.
class pa_tb_plant;
  real            noise_sigma;
  real            step;
  bit             noise_on;
  bit             keep_analog;
  pa_tb_satellite satellites  [        $];
  pa_tb_burst     bursts      [        $];
  pa_tb_rng       rng         [NUM_PORTS];
  real            analog_i    [NUM_PORTS] [$];
  real            analog_q    [NUM_PORTS] [$];

  function new(longint unsigned seed);
    noise_sigma = 1.0;
    step        = 0.4;
    noise_on    = 1;
    keep_analog = 0;
    for (int port = 0; port < NUM_PORTS; port++) rng[port] = new(seed + 7919 * (port + 1));
  endfunction

  function void add_satellite(pa_tb_satellite satellite);
    satellites.push_back(satellite);
  endfunction

  function void add_burst(pa_tb_burst burst);
    bursts.push_back(burst);
  endfunction

  function real amplitude(real cn0);
    return $sqrt(2.0 * noise_sigma * noise_sigma * (10.0 ** (cn0 / 10.0)) / ADC_RATE);
  endfunction

  function void analog_sample(int port, longint k, output real value_i, output real value_q);
    real two_pi = 2.0 * 3.14159265358979323846;
    value_i = 0.0;
    value_q = 0.0;
    if (noise_on) begin
      value_i = noise_sigma * rng[port].gauss();
      value_q = noise_sigma * rng[port].gauss();
    end
    foreach (satellites[s]) begin
      pa_tb_satellite satellite = satellites[s];
      if (satellite.port == port && satellite.pilot == null) begin
        real phase = satellite.phase_at(real'(k));
        real value = satellite.component(satellite.code, phase);
        real angle = satellite.angle_at(real'(k));
        if (satellite.symbols.size() > 0) value = value * satellite.symbol(phase);
        value = value * amplitude(satellite.cn0);
        value_i += value * $cos(angle);
        value_q += value * $sin(angle);
      end else if (satellite.port == port) begin
        real phase = satellite.phase_at(real'(k));
        real angle = satellite.angle_at(real'(k));
        real data = satellite.component(
            satellite.code, phase
        ) * satellite.symbol(
            phase
        ) * amplitude(
            satellite.cn0
        ) * $sqrt(
            1.0 - satellite.pilot_share
        );
        real pilot = satellite.component(
            satellite.pilot, phase
        ) * amplitude(
            satellite.cn0
        ) * $sqrt(
            satellite.pilot_share
        );
        value_i += data * $cos(angle) + pilot * $cos(angle + satellite.pilot_phase);
        value_q += data * $sin(angle) + pilot * $sin(angle + satellite.pilot_phase);
      end
    end
    foreach (bursts[b]) begin
      pa_tb_burst burst = bursts[b];
      if (burst.port == port && k >= burst.first && k < burst.first + burst.length) begin
        real angle = two_pi * burst.frequency * real'(k) / ADC_RATE;
        value_i += burst.amplitude * $cos(angle);
        value_q += burst.amplitude * $sin(angle);
      end
    end
  endfunction

  function byte quantize(real value);
    real scaled = value / step;
    int  level = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
    if (level > 7) level = 7;
    if (level < -8) level = -8;
    return byte'(level);
  endfunction

  function void sample (int port, longint k, output byte sample_i, output byte sample_q);
    real value_i;
    real value_q;
    analog_sample(port, k, value_i, value_q);
    if (keep_analog) begin
      if (k < analog_i[port].size()) begin
        analog_i[port][k] = value_i;
        analog_q[port][k] = value_q;
      end else begin
        while (analog_i[port].size() < k) begin
          analog_i[port].push_back(0.0);
          analog_q[port].push_back(0.0);
        end
        analog_i[port].push_back(value_i);
        analog_q[port].push_back(value_q);
      end
    end
    sample_i = quantize(value_i);
    sample_q = quantize(value_q);
  endfunction

  // Unquantized samples first to last, one "k I Q" line each
  function void write_analog(int port, longint first, longint last, string file_name);
    int handle;
    if (!keep_analog) begin
      pa_tb_log::error("write_analog needs keep_analog set before the samples are drawn");
      return;
    end
    handle = $fopen(file_name, "w");
    if (handle == 0) begin
      pa_tb_log::error($sformatf("cannot open %s", file_name));
      return;
    end
    $fwrite(handle, "# port %0d, %0d samples, quantizer step %f\n", port, last - first + 1, step);
    for (longint k = first; k <= last && k < analog_i[port].size(); k++)
    $fwrite(handle, "%0d %.9e %.9e\n", k, analog_i[port][k], analog_q[port][k]);
    $fclose(handle);
  endfunction
endclass
