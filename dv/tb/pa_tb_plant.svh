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

// ---- Complex tone ----
// Power is a jammer-to-noise ratio in dB against the complex noise power.
// The frequency drifts linearly from the onset, and a stop below 0 leaves the
// tone on.
class pa_tb_tone;
  int     port;
  real    frequency;
  real    jnr;
  longint onset;
  longint stop;
  real    drift;
  real    phase;

  function new(int port, real frequency, real jnr, longint onset = 0, real drift = 0.0,
               longint stop = -1, real phase = 0.0);
    this.port      = port;
    this.frequency = frequency;
    this.jnr       = jnr;
    this.onset     = onset;
    this.drift     = drift;
    this.stop      = stop;
    this.phase     = phase;
  endfunction

  function bit active(int port, longint k);
    return this.port == port && k >= onset && (stop < 0 || k < stop);
  endfunction

  function real angle_at(longint k);
    real two_pi = 2.0 * 3.14159265358979323846;
    real time_s = real'(k - onset) / ADC_RATE;
    return phase + two_pi * (frequency * time_s + 0.5 * drift * time_s * time_s);
  endfunction
endclass

// ---- DME-like pulse pairs ----
// Gaussian pulses with a half-amplitude width of 3.5 us, two to a pair 12 us
// apart. Pairs come at explicit centres (the first pulse, in samples) or,
// with a rate, at a mean gap of 1/rate jittered by up to +-jitter of it. The
// train draws its gaps from its own generator, so the noise of the plant
// stays the same with or without it.
class pa_tb_pulse_train;
  localparam real WIDTH = 3.5e-6;
  localparam real SPACING = 12.0e-6;
  localparam real REACH = 3.0;

  int       port;
  real      peak;
  real      frequency;
  real      rate;
  real      jitter;
  real      centres         [$];
  pa_tb_rng rng;
  real      generated;
  real      spacing_samples;
  real      width_samples;
  real      coefficient;
  int       next;

  function new(int port, real peak, real frequency, real rate = 0.0, longint first = 0,
               longint unsigned seed = 1, real jitter = 0.5);
    this.port       = port;
    this.peak       = peak;
    this.frequency  = frequency;
    this.rate       = rate;
    this.jitter     = jitter;
    rng             = new(seed);
    generated       = real'(first);
    spacing_samples = SPACING * ADC_RATE;
    width_samples   = WIDTH * ADC_RATE;
    coefficient     = 4.0 * $ln(2.0) / (width_samples * width_samples);
    next            = 0;
    if (rate > 0.0) centres.push_back(generated);
  endfunction

  function void add_pair(real centre);
    int position = centres.size();
    while (position > 0 && centres[position-1] > centre) position--;
    centres.insert(position, centre);
    next = 0;
  endfunction

  // Pairs with a first pulse up to `last`
  function void extend(real last);
    if (rate <= 0.0) return;
    while (generated < last) begin
      generated += ADC_RATE / rate * (1.0 + jitter * (2.0 * rng.uniform() - 1.0));
      centres.push_back(generated);
    end
  endfunction

  // Sum of the pulse amplitudes at sample k, 1.0 at a pulse peak
  function real envelope(longint k);
    real position = real'(k);
    real reach = REACH * width_samples;
    real sum = 0.0;
    extend(position + reach);
    while (next > 0 && centres[next-1] + spacing_samples + reach >= position) next--;
    while (next < centres.size() && centres[next] + spacing_samples + reach < position) next++;
    for (int p = next; p < centres.size() && centres[p] - reach <= position; p++) begin
      real first_offset = position - centres[p];
      real second_offset = first_offset - spacing_samples;
      if (first_offset < reach && first_offset > -reach)
        sum += $exp(-coefficient * first_offset * first_offset);
      if (second_offset < reach && second_offset > -reach)
        sum += $exp(-coefficient * second_offset * second_offset);
    end
    return sum;
  endfunction
endclass

// ---- Plant ----
// Complex noise of unit variance per component, quantized to 4 bits with a
// fixed step that an AGC would hold at 2.5 LSB of noise, or to the codes of a
// 10-bit ADC with a gain per port.
class pa_tb_plant;
  localparam real ADC_FULL_SCALE = 512.0;
  localparam int ADC_CODE_MAX = 511;
  localparam int ADC_CODE_MIN = -512;

  real              noise_sigma;
  real              step;
  bit               noise_on;
  bit               keep_analog;
  pa_tb_satellite   satellites      [        $];
  pa_tb_burst       bursts          [        $];
  pa_tb_rng         rng             [NUM_PORTS];
  real              analog_i        [NUM_PORTS] [$];
  real              analog_q        [NUM_PORTS] [$];

  // ---- Tones, pulses and the 10-bit ADC ----
  pa_tb_tone        tones           [        $];
  pa_tb_pulse_train trains          [        $];
  real              adc_gain        [NUM_PORTS];
  bit               keep_reference;
  real              reference_i     [NUM_PORTS] [$];
  real              reference_q     [NUM_PORTS] [$];
  real              envelope        [NUM_PORTS] [$];

  // ---- Last sample drawn ----
  // Signal plus noise without interference, and the pulse envelope
  real              last_reference_i[NUM_PORTS];
  real              last_reference_q[NUM_PORTS];
  real              last_envelope   [NUM_PORTS];

  function new(longint unsigned seed);
    noise_sigma    = 1.0;
    step           = 0.4;
    noise_on       = 1;
    keep_analog    = 0;
    keep_reference = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rng[port]      = new(seed + 7919 * (port + 1));
      adc_gain[port] = 0.0;
    end
  endfunction

  function void add_satellite(pa_tb_satellite satellite);
    satellites.push_back(satellite);
  endfunction

  function void add_burst(pa_tb_burst burst);
    bursts.push_back(burst);
  endfunction

  function void add_tone(pa_tb_tone tone);
    tones.push_back(tone);
  endfunction

  function void add_pulse_train(pa_tb_pulse_train train);
    trains.push_back(train);
  endfunction

  // Amplitude of a power given in dB over the complex noise power
  function real relative_amplitude(real ratio_db);
    return $sqrt(2.0 * noise_sigma * noise_sigma * (10.0 ** (ratio_db / 10.0)));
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
    last_reference_i[port] = value_i;
    last_reference_q[port] = value_q;
    last_envelope[port]    = 0.0;
    foreach (bursts[b]) begin
      pa_tb_burst burst = bursts[b];
      if (burst.port == port && k >= burst.first && k < burst.first + burst.length) begin
        real angle = two_pi * burst.frequency * real'(k) / ADC_RATE;
        value_i += burst.amplitude * $cos(angle);
        value_q += burst.amplitude * $sin(angle);
      end
    end
    foreach (tones[t]) begin
      pa_tb_tone tone = tones[t];
      if (tone.active(port, k)) begin
        real level = relative_amplitude(tone.jnr);
        real angle = tone.angle_at(k);
        value_i += level * $cos(angle);
        value_q += level * $sin(angle);
      end
    end
    foreach (trains[p]) begin
      pa_tb_pulse_train train = trains[p];
      if (train.port == port) begin
        real level = train.envelope(k) * relative_amplitude(train.peak);
        if (level > 0.0) begin
          real angle = two_pi * train.frequency * real'(k) / ADC_RATE;
          value_i += level * $cos(angle);
          value_q += level * $sin(angle);
          last_envelope[port] += level;
        end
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

  // ---- 10-bit ADC ----
  // For tones the gain puts the rms of signal, noise and tones at a quarter
  // of full scale. For pulses it is set on the noise alone, at 1/16 of full
  // scale, since the RF gain control is slower than a pulse, so pulses clip.
  function void set_adc_gain_total(int port);
    real power = noise_on ? 2.0 * noise_sigma * noise_sigma : 0.0;
    foreach (satellites[s])
    if (satellites[s].port == port) power += amplitude(satellites[s].cn0) ** 2;
    foreach (tones[t]) if (tones[t].port == port) power += relative_amplitude(tones[t].jnr) ** 2;
    adc_gain[port] = ADC_FULL_SCALE / 4.0 / $sqrt(power / 2.0);
  endfunction

  function void set_adc_gain_noise(int port);
    adc_gain[port] = ADC_FULL_SCALE / 16.0 / noise_sigma;
  endfunction

  function int adc_code(int port, real value);
    real scaled = value * adc_gain[port];
    int  level;
    if (scaled >= ADC_FULL_SCALE) return ADC_CODE_MAX;
    if (scaled <= -ADC_FULL_SCALE) return ADC_CODE_MIN;
    level = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
    if (level > ADC_CODE_MAX) level = ADC_CODE_MAX;
    if (level < ADC_CODE_MIN) level = ADC_CODE_MIN;
    return level;
  endfunction

  function void adc_sample(int port, longint k, output int code_i, output int code_q);
    real value_i;
    real value_q;
    if (adc_gain[port] == 0.0) pa_tb_log::error($sformatf("port %0d: ADC gain not set", port));
    analog_sample(port, k, value_i, value_q);
    if (keep_reference) begin
      while (reference_i[port].size() < k) begin
        reference_i[port].push_back(0.0);
        reference_q[port].push_back(0.0);
        envelope[port].push_back(0.0);
      end
      if (k < reference_i[port].size()) begin
        reference_i[port][k] = last_reference_i[port];
        reference_q[port][k] = last_reference_q[port];
        envelope[port][k]    = last_envelope[port];
      end else begin
        reference_i[port].push_back(last_reference_i[port]);
        reference_q[port].push_back(last_reference_q[port]);
        envelope[port].push_back(last_envelope[port]);
      end
    end
    code_i = adc_code(port, value_i);
    code_q = adc_code(port, value_q);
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
