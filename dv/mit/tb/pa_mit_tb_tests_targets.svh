// ============================================================================
// pa_mit_tb_tests_targets.svh : trials of the signal-to-noise targets
// ============================================================================

// The real GPS L5 codes of the tracker testbench
`include "../../trk/tb/pa_trk_tb_codes.svh"

// ----------------------------------------------------------------------------
// Trial settings
// ----------------------------------------------------------------------------
// A trial warms up for TRIAL_ONSET samples, switches its tones on, and is
// measured over TRIAL_INTERVALS intervals of 1 ms from TRIAL_FIRST, which
// leaves three times the lock bound after the onset.
// verilog_format: off
localparam real    TRIAL_CN0          = 40.0;
localparam int     TRIAL_SATELLITES   = 12;
localparam real    TRIAL_DOPPLER      = 5000.0;
localparam longint TRIAL_INTERVAL     = 81840;
localparam int     TRIAL_INTERVALS    = 2;
localparam longint TRIAL_ONSET        = 16368;
localparam longint TRIAL_FIRST        = TRIAL_ONSET + 3 * 8184;
localparam longint TRIAL_COUNT        = TRIAL_INTERVALS * TRIAL_INTERVAL;
localparam int     TRIAL_LOCK_LIMIT   = 8184;
localparam int     TRIAL_LOCK_POLL    = 16;

localparam real    TRIAL_L1_CARRIER   = 1575.42e6;
localparam real    TRIAL_L5_CARRIER   = 1176.45e6;
localparam real    TRIAL_CA_RATE      = 1.023e6;
localparam real    TRIAL_L5_RATE      = 10.23e6;

localparam real    TRIAL_JNR          = 30.0;
localparam real    TRIAL_SECOND_JNR   = 24.0;
localparam real    TRIAL_L1_TONE      = 1.7e6;
localparam real    TRIAL_L1_SECOND    = -0.6e6;
localparam real    TRIAL_L5_TONE      = -3.1e6;

// A pair blanks 2 x 738 samples where the envelope exceeds the noise rms, so
// 5,543 pairs a second remove 10% of the samples.
localparam real    TRIAL_PULSE_PEAK   = 40.0;
localparam real    TRIAL_PULSE_RATE   = 5543.0;
localparam real    TRIAL_PULSE_OFFSET = 0.8e6;
localparam real    TRIAL_PULSE_JITTER = 0.25;

// Block settings. The output noise is held at 3 steps rms (TARGET 77 is the
// mean of |I| + |Q| in 1/16 step), and the adaptive threshold at 4 times
// the mean envelope, which is 1.36 times the noise rms.
localparam int     TRIAL_MEAN_SHIFT   = 10;
localparam int     TRIAL_FACTOR       = 64;
localparam int     TRIAL_PRE          = 60;
localparam int     TRIAL_HOLD         = 60;
localparam int     TRIAL_RUN_LIMIT    = 2048;
localparam real    TRIAL_MEAN_PER_RMS = 1.36;
localparam int     TRIAL_GAIN_PERIOD  = 10;
localparam int     TRIAL_GAIN_STEP    = 2;
localparam int     TRIAL_GAIN_TARGET  = 77;
localparam real    TRIAL_OUTPUT_RMS   = 3.0;
localparam int     TRIAL_POLE         = 7;
localparam int     TRIAL_NOTCH_STEP   = 10;
localparam int     TRIAL_LOCK_ON      = 58982;
localparam int     TRIAL_LOCK_OFF     = 45875;
// verilog_format: on

// ----------------------------------------------------------------------------
// Block settings of the trials
// ----------------------------------------------------------------------------
// Every stage in AUTO with the adaptive blanker, or bypassed with stages OFF
// and blanking off. The gain loop runs in both, from the gain that puts a
// noise of noise_steps ADC steps rms at TRIAL_OUTPUT_RMS.
function automatic pa_mit_port_cfg_t trial_settings(real noise_steps, bit bypass);
  pa_mit_port_cfg_t cfg = reset_settings();
  int gain = int'($floor(256.0 * $ln(TRIAL_OUTPUT_RMS / noise_steps) / $ln(2.0) + 0.5));
  cfg.enable = 1'b1;
  set_gain_loop(cfg, TRIAL_GAIN_TARGET, TRIAL_GAIN_PERIOD, TRIAL_GAIN_STEP, gain);
  if (bypass) return cfg;
  set_adaptive_blanking(cfg, TRIAL_FACTOR, int'(TRIAL_MEAN_PER_RMS * noise_steps + 0.5),
                        TRIAL_MEAN_SHIFT, TRIAL_PRE, TRIAL_HOLD, TRIAL_RUN_LIMIT);
  for (int stage = 0; stage < NUM_STAGES; stage++)
  set_notch(cfg, stage, NOTCH_AUTO, TRIAL_POLE, TRIAL_NOTCH_STEP, TRIAL_LOCK_ON, TRIAL_LOCK_OFF);
  return cfg;
endfunction

// ----------------------------------------------------------------------------
// Plant as a sample source
// ----------------------------------------------------------------------------
class pa_mit_tb_plant_source extends pa_mit_tb_source;
  pa_tb_plant plant;

  function new(pa_tb_plant plant);
    this.plant = plant;
  endfunction

  virtual function void next(int port, longint count, output int value_i, output int value_q);
    plant.adc_sample(port, count, value_i, value_q);
  endfunction
endclass

// ----------------------------------------------------------------------------
// One trial
// ----------------------------------------------------------------------------
// Case of each port: clean, tone, two_tones, pulses or pulses_tone. Port 0
// carries GPS L1 C/A and port 1 GPS L5.
class pa_mit_tb_trial;
  pa_mit_tb_env         env;
  string                name;
  string                folder;
  string                cases       [NUM_PORTS];
  bit                   bypass;
  pa_tb_plant           plant;
  pa_tb_rng             rng;
  pa_tb_satellite       satellites  [NUM_PORTS] [$];
  longint               locked_at   [NUM_PORTS];

  // ---- Output samples of the measured range ----
  bit             [7:0] output_i    [NUM_PORTS] [$];
  bit             [7:0] output_q    [NUM_PORTS] [$];
  bit                   output_blank[NUM_PORTS] [$];
  bit                   capturing;

  function new(pa_mit_tb_env env, string name, string case0, string case1);
    this.env  = env;
    this.name = name;
    cases[0]  = case0;
    cases[1]  = case1;
    bypass    = $test$plusargs("BYPASS");
    rng       = new(env.seed * 7 + 3);
    plant     = new(env.seed);
    foreach (locked_at[port]) locked_at[port] = -1;
    if (!$value$plusargs("TRIAL_DIR=%s", folder)) begin
      pa_tb_log::error($sformatf("%s needs +TRIAL_DIR", name));
      folder = "";
    end
  endfunction

  function bit has_pulses(int port);
    return cases[port] == "pulses" || cases[port] == "pulses_tone";
  endfunction

  // ---- Plant ----
  function void build_plant();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int s = 0; s < TRIAL_SATELLITES; s++) begin
        real            doppler = TRIAL_DOPPLER * (2.0 * rng.uniform() - 1.0);
        pa_tb_code      code;
        real            chip_rate;
        pa_tb_satellite satellite;
        if (port == 0) begin
          code      = pa_tb_code::gps_ca(s + 1);
          chip_rate = TRIAL_CA_RATE * (1.0 + doppler / TRIAL_L1_CARRIER);
        end else begin
          code      = pa_trk_tb_codes::gps_l5(s + 1, 0);
          chip_rate = TRIAL_L5_RATE * (1.0 + doppler / TRIAL_L5_CARRIER);
        end
        satellite =
            new(port, code, chip_rate, real'(code.length()) * rng.uniform(), doppler, TRIAL_CN0);
        satellite.carrier_phase = 2.0 * 3.14159265358979323846 * rng.uniform();
        plant.add_satellite(satellite);
        satellites[port].push_back(satellite);
      end

      case (cases[port])
        "tone": begin
          pa_tb_tone tone = new(
              port, port == 0 ? TRIAL_L1_TONE : TRIAL_L5_TONE, TRIAL_JNR, TRIAL_ONSET
          );
          plant.add_tone(tone);
        end
        "two_tones": begin
          pa_tb_tone first = new(port, TRIAL_L1_TONE, TRIAL_JNR, TRIAL_ONSET);
          pa_tb_tone second = new(port, TRIAL_L1_SECOND, TRIAL_SECOND_JNR, TRIAL_ONSET);
          plant.add_tone(first);
          plant.add_tone(second);
        end
        "pulses_tone": begin
          pa_tb_tone tone = new(port, TRIAL_L5_TONE, TRIAL_JNR, TRIAL_ONSET);
          plant.add_tone(tone);
        end
        default: ;
      endcase
      if (has_pulses(port)) begin
        pa_tb_pulse_train train = new(
            port,
            TRIAL_PULSE_PEAK,
            TRIAL_PULSE_OFFSET,
            TRIAL_PULSE_RATE,
            1000,
            rng.next64(),
            TRIAL_PULSE_JITTER
        );
        plant.add_pulse_train(train);
      end

      // The pulses leave the RF gain alone, but a tone is part of the total
      if (cases[port] == "pulses") plant.set_adc_gain_noise(port);
      else plant.set_adc_gain_total(port);
    end
    plant.keep_reference = 1;
  endfunction

  // ---- Block settings ----
  function pa_mit_port_cfg_t settings(int port);
    return trial_settings(plant.adc_gain[port] * plant.noise_sigma, bypass);
  endfunction

  // ---- Output capture ----
  // Output strobe m after reset carries sample m - DELAY_SAMPLES.
  task capture();
    longint output_count = 0;
    capturing = 1;
    while (capturing) begin
      @(posedge env.pins.clk);
      if (env.pins.rst_n !== 1'b1) begin
        output_count = 0;
        continue;
      end
      if (env.pins.out_valid === 1'b1) begin
        longint sample = output_count - DELAY_SAMPLES;
        if (sample >= TRIAL_FIRST && sample < TRIAL_FIRST + TRIAL_COUNT)
          for (int port = 0; port < NUM_PORTS; port++) begin
            output_i[port].push_back(8'(env.pins.out_i[port]));
            output_q[port].push_back(8'(env.pins.out_q[port]));
            output_blank[port].push_back(env.pins.out_blank[port] === 1'b1);
          end
        output_count++;
      end
    end
  endtask

  // ---- Lock after the onset ----
  // LIVE_LOCK is read every TRIAL_LOCK_POLL strobes. A stage holds the
  // sample accepted DELAY_SAMPLES strobes earlier, so the sample recorded is
  // at most one poll late.
  task watch_lock();
    bit waiting = 0;
    foreach (cases[port]) if (cases[port] == "tone" && !bypass) waiting = 1;
    if (!waiting) return;
    env.wait_count(TRIAL_ONSET + DELAY_SAMPLES);
    while (waiting && env.accepted < TRIAL_ONSET + DELAY_SAMPLES + 2 * TRIAL_LOCK_LIMIT) begin
      waiting = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cases[port] != "tone" || locked_at[port] >= 0) continue;
        for (int stage = 0; stage < NUM_STAGES; stage++) begin
          bit [31:0] value;
          env.host.read_port(port, PORT_LIVE_LOCK, value, stage);
          if (value[0] && locked_at[port] < 0) locked_at[port] = env.accepted - DELAY_SAMPLES;
        end
        if (locked_at[port] < 0) waiting = 1;
      end
      env.wait_strobes(TRIAL_LOCK_POLL);
    end
  endtask

  // ---- Trial folder ----
  function int open(string file_name, string mode);
    int handle = $fopen({folder, "/", file_name}, mode);
    if (handle == 0) pa_tb_log::error($sformatf("cannot open %s/%s", folder, file_name));
    return handle;
  endfunction

  function void write_reals(int handle, real value);
    bit [63:0] bits = $realtobits(value);
    $fwrite(handle, "%u%u", bits[31:0], bits[63:32]);
  endfunction

  function void write_folder();
    int handle = open("trial.txt", "w");
    if (handle == 0) return;
    $fwrite(handle, "trial %s\nmode %s\nseed %0d\n", name, bypass ? "bypass" : "mitigated",
            env.seed);
    $fwrite(handle, "samples.first %0d\nsamples.count %0d\ninterval %0d\nnoise_sigma %.16e\n",
            TRIAL_FIRST, TRIAL_COUNT, TRIAL_INTERVAL, plant.noise_sigma);
    for (int port = 0; port < NUM_PORTS; port++) begin
      $fwrite(handle, "port %0d %s %s\n", port, port == 0 ? "ca" : "l5", cases[port]);
      for (int s = 0; s < satellites[port].size(); s++) begin
        pa_tb_satellite satellite = satellites[port][s];
        $fwrite(handle, "satellite %0d %0d %.16e %.16e %.16e %.16e %.1f\n", port, s,
                satellite.chip_rate, satellite.chip_phase, satellite.doppler,
                satellite.carrier_phase, satellite.cn0);
        write_code(port, s, satellite.code);
      end
      foreach (plant.tones[t])
      if (plant.tones[t].port == port)
        $fwrite(
            handle,
            "tone %0d %.6e %.1f %0d %.6e\n",
            port,
            plant.tones[t].frequency,
            plant.tones[t].jnr,
            plant.tones[t].onset,
            plant.tones[t].drift
        );
      foreach (plant.trains[p])
      if (plant.trains[p].port == port)
        $fwrite(
            handle,
            "pulses %0d %.1f %.1f %.6e\n",
            port,
            plant.trains[p].peak,
            plant.trains[p].rate,
            plant.trains[p].frequency
        );
      if (cases[port] == "tone" && !bypass)
        $fwrite(handle, "lock %0d %0d %0d\n", port, TRIAL_ONSET, locked_at[port]);
      $fwrite(handle, "adc_gain %0d %.6e\n", port, plant.adc_gain[port]);
      write_samples(port);
    end
    $fclose(handle);
  endfunction

  function void write_code(int port, int index, pa_tb_code code);
    int handle = open($sformatf("code_%0d_%0d.txt", port, index), "w");
    if (handle == 0) return;
    for (int chip = 0; chip < code.length(); chip++) $fwrite(handle, "%0d", code.primary[chip]);
    $fwrite(handle, "\n");
    $fclose(handle);
  endfunction

  // Output samples as I, Q, blank and a pad byte, and the reference and
  // envelope as little-endian doubles
  function void write_samples(int port);
    int handle;
    if (output_i[port].size() != TRIAL_COUNT || plant.reference_i[port].size() <
        TRIAL_FIRST + TRIAL_COUNT) begin
      pa_tb_log::error($sformatf(
                       "port %0d: %0d outputs and %0d plant samples, the trial needs %0d",
                       port,
                       output_i[port].size(),
                       plant.reference_i[port].size(),
                       TRIAL_COUNT
                       ));
      return;
    end
    handle = open($sformatf("output_%0d.i8", port), "wb");
    if (handle == 0) return;
    for (int k = 0; k < output_i[port].size(); k++)
    $fwrite(
        handle, "%u", {8'h0, 7'h0, output_blank[port][k], output_q[port][k], output_i[port][k]}
    );
    $fclose(handle);
    handle = open($sformatf("reference_%0d.f64", port), "wb");
    if (handle == 0) return;
    for (longint k = TRIAL_FIRST; k < TRIAL_FIRST + TRIAL_COUNT; k++) begin
      write_reals(handle, plant.reference_i[port][k]);
      write_reals(handle, plant.reference_q[port][k]);
    end
    $fclose(handle);
    handle = open($sformatf("envelope_%0d.f64", port), "wb");
    if (handle == 0) return;
    for (longint k = TRIAL_FIRST; k < TRIAL_FIRST + TRIAL_COUNT; k++)
    write_reals(handle, plant.envelope[port][k]);
    $fclose(handle);
  endfunction

  // ---- Run ----
  task run();
    pa_mit_tb_plant_source source;
    longint                last = TRIAL_FIRST + TRIAL_COUNT + DELAY_SAMPLES;
    if (folder == "") return;
    build_plant();
    source          = new(plant);
    env.source      = source;
    env.cycle_limit = (last + 1000) * STROBE_SPACING + 100000;
    env.reset();
    for (int port = 0; port < NUM_PORTS; port++) env.host.configure(port, settings(port), 1'b1);
    fork
      capture();
    join_none
    env.resume();
    watch_lock();
    env.wait_count(last);
    env.stop();
    env.wait_cycles(OUTPUT_DELAY + 2);
    capturing = 0;
    env.wait_cycles(1);
    write_folder();
  endtask
endclass

// ----------------------------------------------------------------------------
// Trials and their table
// ----------------------------------------------------------------------------
task automatic run_trial(pa_mit_tb_env env, string name, string case0, string case1);
  pa_mit_tb_trial trial = new(env, name, case0, case1);
  trial.run();
endtask

task automatic run_target_test(pa_mit_tb_env env, string name, output bit found);
  found = 1;
  case (name)
    "trial_clean":       run_trial(env, "clean", "clean", "clean");
    "trial_tone":        run_trial(env, "tone", "tone", "tone");
    "trial_mixed":       run_trial(env, "mixed", "two_tones", "pulses");
    "trial_pulses_tone": run_trial(env, "pulses_tone", "clean", "pulses_tone");
    default:             found = 0;
  endcase
endtask
