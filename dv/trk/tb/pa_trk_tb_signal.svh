// ============================================================================
// pa_trk_tb_signal.svh : satellite signals and the channels that track them
// ============================================================================

typedef enum int {
  SIGNAL_CA,
  SIGNAL_L5,
  SIGNAL_E5A,
  SIGNAL_E1
} pa_trk_tb_kind_e;

// A signal of one satellite on one port, its plant satellite and the channel
// configuration that tracks it. Times are sample indices n.
class pa_trk_tb_signal;
  pa_trk_tb_kind_e kind;
  int              prn;
  int              port;
  pa_tb_code       data_code;
  pa_tb_code       pilot_code;
  int              code_len;
  real             chip_rate;
  real             doppler;
  real             cn0;
  real             carrier_phase;
  pa_tb_satellite  satellite;

  // ---- Code RAM placement of memory and secondary codes ----
  int              base          [NUM_COMPS];
  int              sec_base      [NUM_COMPS];

  function new(pa_trk_tb_kind_e kind, int prn, int port, real doppler, real cn0, pa_tb_rng rng);
    this.kind          = kind;
    this.prn           = prn;
    this.port          = port;
    this.doppler       = doppler;
    this.cn0           = cn0;
    this.carrier_phase = rng.uniform() * 6.283185307179586;
    pilot_code         = null;
    foreach (base[c]) begin
      base[c]     = 0;
      sec_base[c] = 0;
    end
    case (kind)
      SIGNAL_CA: begin
        data_code = pa_tb_code::gps_ca(prn);
        code_len  = 1023;
        chip_rate = 1.023e6 * (1.0 + doppler / 1575.42e6);
      end
      SIGNAL_L5: begin
        data_code  = pa_trk_tb_codes::gps_l5(prn, 0);
        pilot_code = pa_trk_tb_codes::gps_l5(prn, 1);
        pa_trk_tb_codes::set_secondary(data_code, pa_trk_tb_codes::nh10());
        pa_trk_tb_codes::set_secondary(pilot_code, pa_trk_tb_codes::nh20());
        code_len  = 10230;
        chip_rate = 10.23e6 * (1.0 + doppler / 1176.45e6);
      end
      SIGNAL_E5A: begin
        data_code  = pa_trk_tb_codes::galileo_e5a(prn, 0);
        pilot_code = pa_trk_tb_codes::galileo_e5a(prn, 1);
        pa_trk_tb_codes::set_secondary(data_code, pa_trk_tb_codes::cs20());
        pa_trk_tb_codes::random_secondary(pilot_code, 100, rng);
        code_len  = 10230;
        chip_rate = 10.23e6 * (1.0 + doppler / 1176.45e6);
      end
      default: begin
        data_code  = pa_tb_code::random(4092, rng);
        pilot_code = pa_tb_code::random(4092, rng);
        pa_trk_tb_codes::random_secondary(pilot_code, 25, rng);
        data_code.name  = $sformatf("E1-B %0d", prn);
        pilot_code.name = $sformatf("E1-C %0d", prn);
        code_len        = 4092;
        chip_rate       = 1.023e6 * (1.0 + doppler / 1575.42e6);
      end
    endcase
  endfunction

  function bit memory();
    return kind == SIGNAL_E1;
  endfunction

  function int family();
    case (kind)
      SIGNAL_CA: return FAMILY_CA;
      SIGNAL_L5: return FAMILY_L5;
      default:   return FAMILY_E5A;
    endcase
  endfunction

  function pa_tb_code component_code(int c);
    return c == COMP_DATA ? data_code : pilot_code;
  endfunction

  function int init_b(int c);
    case (kind)
      SIGNAL_CA: return pa_trk_tb_host::ca_init_b(prn);
      SIGNAL_L5: return pa_trk_tb_host::l5_init_b(prn, c == COMP_PILOT);
      default:   return pa_trk_tb_host::e5a_init_b(prn, c == COMP_PILOT);
    endcase
  endfunction

  // Places the codes from word `next` on and returns the next free word
  function int place(int next);
    for (int c = 0; c < NUM_COMPS; c++) begin
      pa_tb_code code = component_code(c);
      if (code == null) continue;
      if (memory()) begin
        base[c] = next;
        next += (code_len + 31) / 32;
      end
      if (code.secondary_length() > 1) begin
        sec_base[c] = next;
        next += (code.secondary_length() + 31) / 32;
      end
    end
    return next;
  endfunction

  // Sample rate words of the signal's true rates
  function bit [31:0] code_rate_word();
    return 32'(longint'(chip_rate / ADC_RATE * 4294967296.0 + 0.5));
  endfunction

  function bit [31:0] carrier_word();
    real value = doppler / ADC_RATE * 4294967296.0;
    return 32'(longint'(value < 0.0 ? value - 0.5 : value + 0.5));
  endfunction

  // Channel configuration that starts at sample `start` with the replica on
  // the signal, at plant epoch `epoch` of the tiered code
  function pa_trk_tb_config channel_config(longint start, int epoch, int spacing, int n, int shift,
                                           int tag);
    pa_trk_tb_config cfg = new();
    real             angle;
    cfg.port         = port;
    cfg.data_en      = 1;
    cfg.pilot_en     = pilot_code != null;
    cfg.boc          = kind == SIGNAL_E1;
    cfg.combine      = pilot_code != null;
    cfg.rotation     = kind == SIGNAL_E1 ? 2 : 1;
    cfg.code_len     = code_len;
    cfg.n            = n;
    cfg.shift        = shift;
    cfg.tag          = tag;
    cfg.start_sample = 32'(start);
    cfg.start_epoch  = epoch;
    cfg.code_rate    = code_rate_word();
    cfg.carr_word    = carrier_word();
    cfg.code_frac    = 32'h4000_0000;
    angle            = doppler * real'(start) / ADC_RATE + carrier_phase / 6.283185307179586;
    angle            = angle - $floor(angle);
    cfg.carr_frac    = 32'(longint'(angle * 4294967296.0));
    for (int c = 0; c < NUM_COMPS; c++) begin
      pa_tb_code code = component_code(c);
      if (code == null) continue;
      cfg.comp[c].memory  = memory();
      cfg.comp[c].family  = memory() ? 0 : family();
      cfg.comp[c].base    = base[c];
      cfg.comp[c].init_a  = memory() ? 0 : pa_trk_tb_host::init_a(family());
      cfg.comp[c].init_b  = memory() ? 0 : init_b(c);
      cfg.comp[c].spacing = spacing;
      if (code.secondary_length() > 1) begin
        cfg.comp[c].sec_base  = sec_base[c];
        cfg.comp[c].sec_len   = code.secondary_length();
        cfg.comp[c].sec_start = epoch % code.secondary_length();
      end
    end
    return cfg;
  endfunction

  // Plant satellite whose code phase at sample `start` is chip 0 of plant
  // epoch `epoch` plus the configuration's code fraction
  function pa_tb_satellite make_satellite(longint start, int epoch, bit [31:0] code_frac);
    real phase = real'(epoch) * code_len + real'(code_frac) / 4294967296.0;
    satellite = new(port, data_code, chip_rate, 0.0, doppler, cn0, kind == SIGNAL_E1);
    satellite.chip_phase    = phase - chip_rate * real'(start) / ADC_RATE;
    satellite.carrier_phase = carrier_phase;
    if (pilot_code != null) begin
      satellite.pilot       = pilot_code;
      satellite.pilot_phase = kind == SIGNAL_E1 ? 3.14159265358979323846 : 1.5707963267948966;
    end
    return satellite;
  endfunction
endclass
