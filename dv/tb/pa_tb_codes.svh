// ============================================================================
// pa_tb_codes.svh : GPS C/A, random and tiered spreading codes
// ============================================================================

// Chip value 1 stands for -1, as in the replica.
class pa_tb_code;
  bit    primary[];
  bit    secondary[];
  string name;

  function new(int length = 1023);
    primary = new[length];
    secondary = new[1];
    secondary[0] = 0;
    name = "code";
  endfunction

  function int length();
    return primary.size();
  endfunction

  function int secondary_length();
    return secondary.size();
  endfunction

  // Chip i of the tiered code, counted from chip 0 of secondary chip 0
  function bit chip(longint i);
    longint length_total = longint'(primary.size()) * secondary.size();
    longint index = i % length_total;
    if (index < 0) index += length_total;
    return primary[index%primary.size()] ^ secondary[index/primary.size()];
  endfunction

  function void set_secondary(bit [31:0] code, int length);
    secondary = new[length];
    for (int s = 0; s < length; s++) secondary[s] = code[s];
  endfunction

  // Word w of a code buffer
  function bit [31:0] buffer_word(int w);
    bit [31:0] word = '0;
    for (int i = 0; i < 32; i++) if (32 * w + i < primary.size()) word[i] = primary[32*w+i];
    return word;
  endfunction

  // ---- GPS C/A ----
  // G2 phase-selector taps of PRN 1 to 32
  static function void ca_taps(int prn, output int first, output int second);
    int taps[32][2] = '{
        '{2, 6},
        '{3, 7},
        '{4, 8},
        '{5, 9},
        '{1, 9},
        '{2, 10},
        '{1, 8},
        '{2, 9},
        '{3, 10},
        '{2, 3},
        '{3, 4},
        '{5, 6},
        '{6, 7},
        '{7, 8},
        '{8, 9},
        '{9, 10},
        '{1, 4},
        '{2, 5},
        '{3, 6},
        '{4, 7},
        '{5, 8},
        '{6, 9},
        '{1, 3},
        '{4, 6},
        '{5, 7},
        '{6, 8},
        '{7, 9},
        '{8, 10},
        '{1, 6},
        '{2, 7},
        '{3, 8},
        '{4, 9}
    };
    first  = taps[prn-1][0];
    second = taps[prn-1][1];
  endfunction

  static function pa_tb_code gps_ca(int prn);
    pa_tb_code        code = new(1023);
    bit        [10:1] g1 = '1;
    bit        [10:1] g2 = '1;
    int               first;
    int               second;
    ca_taps(prn, first, second);
    for (int i = 0; i < 1023; i++) begin
      bit feedback1;
      bit feedback2;
      code.primary[i] = g1[10] ^ g2[first] ^ g2[second];
      feedback1 = g1[3] ^ g1[10];
      feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      g1 = {g1[9:1], feedback1};
      g2 = {g2[9:1], feedback2};
    end
    code.name = $sformatf("C/A PRN %0d", prn);
    return code;
  endfunction

  // ---- Random codes ----
  static function pa_tb_code random(int length, pa_tb_rng rng);
    pa_tb_code code = new(length);
    for (int i = 0; i < length; i++) code.primary[i] = rng.next64() >> 63;
    code.name = $sformatf("random %0d", length);
    return code;
  endfunction

  static function pa_tb_code tiered(int length, int secondary_length, pa_tb_rng rng);
    pa_tb_code code = random(length, rng);
    bit [31:0] secondary = rng.bits32();
    code.set_secondary(secondary, secondary_length);
    code.name = $sformatf("tiered %0d x %0d", secondary_length, length);
    return code;
  endfunction

  // First ten chips as an octal number, as the GPS interface tables give them
  function int first_ten_octal();
    int value = 0;
    for (int i = 0; i < 10; i++) value = (value << 1) | primary[i];
    return value;
  endfunction
endclass
