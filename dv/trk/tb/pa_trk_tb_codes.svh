// ============================================================================
// pa_trk_tb_codes.svh : GPS L5, Galileo E5a and secondary codes
// ============================================================================

// The plant draws its codes from here and from pa_tb_code (GPS C/A by the
// G2 phase selector). These generators follow the signal definitions and do
// not use the family table, so the model's generator is checked against
// them.
class pa_trk_tb_codes;

  // ---- GPS C/A ----
  // G2 delay in chips of PRN 1 to 32, as IS-GPS-200 table 3-Ia lists it
  static function int ca_delay(int prn);
    int delays[32] = '{
        5,
        6,
        7,
        8,
        17,
        18,
        139,
        140,
        141,
        251,
        252,
        254,
        255,
        256,
        257,
        258,
        469,
        470,
        471,
        472,
        473,
        474,
        509,
        512,
        513,
        514,
        515,
        516,
        859,
        860,
        861,
        862
    };
    return delays[prn-1];
  endfunction

  // ---- GPS L5 ----
  // XB code advance in chips of PRN 1 to 12, I5 and Q5 (IS-GPS-705 table 3-Ia)
  static function int l5_advance(int prn, bit pilot);
    int i5[12] = '{266, 365, 804, 1138, 1509, 1559, 1756, 2084, 2170, 2303, 2527, 2687};
    int q5[12] = '{1701, 323, 5292, 2020, 5429, 7136, 1041, 5947, 4315, 148, 535, 1939};
    return pilot ? q5[prn-1] : i5[prn-1];
  endfunction

  // XA has the polynomial 1 + x^9 + x^10 + x^12 + x^13 and restarts from all
  // ones after 8,190 chips. XB has 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12
  // + x^13 and runs its full 8,191 chips, so the code advance is an offset
  // into that sequence.
  static function pa_tb_code gps_l5(int prn, bit pilot);
    pa_tb_code        code = new(10230);
    bit        [1:13] xa = '1;
    bit        [1:13] xb = '1;
    bit               xb_sequence                      [8191];
    int               advance = l5_advance(prn, pilot);
    for (int i = 0; i < 8191; i++) begin
      bit feedback = xb[1] ^ xb[3] ^ xb[4] ^ xb[6] ^ xb[7] ^ xb[8] ^ xb[12] ^ xb[13];
      xb_sequence[i] = xb[13];
      xb = {feedback, xb[1:12]};
    end
    for (int i = 0; i < 10230; i++) begin
      bit feedback = xa[9] ^ xa[10] ^ xa[12] ^ xa[13];
      code.primary[i] = xa[13] ^ xb_sequence[(i+advance)%8191];
      if (i % 8190 == 8189) xa = '1;
      else xa = {feedback, xa[1:12]};
    end
    code.name = $sformatf("L5 %s PRN %0d", pilot ? "Q5" : "I5", prn);
    return code;
  endfunction

  // ---- Galileo E5a ----
  // Octal start values of register 2 of PRN 1 to 4 (Galileo OS SIS ICD,
  // section 3.5), E5a-I and E5a-Q
  static function int e5a_start(int prn, bit pilot);
    int i_values[4] = '{'o30305, 'o14234, 'o27213, 'o20577};
    int q_values[4] = '{'o25652, 'o05142, 'o24723, 'o31751};
    return pilot ? q_values[prn-1] : i_values[prn-1];
  endfunction

  // Both registers have 14 cells. Register 1 (octal 40503) starts from all
  // ones, register 2 (octal 50661) from the PRN's start value with its least
  // significant bit in stage 1. The chip is the XOR of both stages 14.
  static function pa_tb_code galileo_e5a(int prn, bit pilot);
    pa_tb_code        code = new(10230);
    int               polynomial1 = 'o40503;
    int               polynomial2 = 'o50661;
    int               start = e5a_start(prn, pilot);
    bit        [14:1] register1 = '1;
    bit        [14:1] register2;
    for (int stage = 1; stage <= 14; stage++) register2[stage] = start[stage-1];
    for (int i = 0; i < 10230; i++) begin
      bit feedback1 = 0;
      bit feedback2 = 0;
      for (int stage = 1; stage <= 14; stage++) begin
        if (polynomial1[stage]) feedback1 ^= register1[stage];
        if (polynomial2[stage]) feedback2 ^= register2[stage];
      end
      code.primary[i] = register1[14] ^ register2[14];
      register1 = {register1[13:1], feedback1};
      register2 = {register2[13:1], feedback2};
    end
    code.name = $sformatf("E5a-%s PRN %0d", pilot ? "Q" : "I", prn);
    return code;
  endfunction

  // ---- Secondary codes ----
  // First chip first
  static function void set_secondary(pa_tb_code code, string chips);
    code.secondary = new[chips.len()];
    for (int s = 0; s < chips.len(); s++) code.secondary[s] = chips[s] == "1";
  endfunction

  static function void random_secondary(pa_tb_code code, int length, pa_tb_rng rng);
    code.secondary = new[length];
    for (int s = 0; s < length; s++) code.secondary[s] = rng.next64() >> 63;
  endfunction

  // Neuman-Hofman codes of L5 I and Q, and CS20 of E5a-I (hex 842E9)
  static function string nh10();
    return "0000110101";
  endfunction

  static function string nh20();
    return "00000100110101001110";
  endfunction

  static function string cs20();
    return "10000100001011101001";
  endfunction

  // First ten chips as an octal number, as the interface tables give them
  static function int first_ten_octal(pa_tb_code code);
    int value = 0;
    for (int i = 0; i < 10; i++) value = (value << 1) | code.primary[i];
    return value;
  endfunction

endclass
