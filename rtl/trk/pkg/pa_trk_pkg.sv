// ============================================================================
// pa_trk_pkg.sv : tracker widths, types and register map
// ============================================================================

package pa_trk_pkg;

  // --------------------------------------------------------------------------
  // Array sizes
  // --------------------------------------------------------------------------
  localparam int NUM_PORTS = 2;
  localparam int NUM_LANES = 12;
  localparam int NUM_SLOTS = 4;
  localparam int NUM_CHANNELS = NUM_LANES * NUM_SLOTS;
  localparam int GROUP_LANES = 4;
  localparam int NUM_GROUPS = NUM_LANES / GROUP_LANES;
  localparam int GROUP_CHANNELS = GROUP_LANES * NUM_SLOTS;
  localparam int NUM_COMPS = 2;
  localparam int NUM_TAPS = 3;
  localparam int NUM_SUMS = NUM_COMPS * NUM_TAPS;
  localparam int NUM_FAMILIES = 8;
  localparam int FETCH_SOURCES = 4;
  localparam int CODE_WORDS = 4096;
  localparam int RECORD_DEPTH = 128;
  localparam int RECORD_WORDS = 16;
  localparam int CFG_WORDS = 16;

  // --------------------------------------------------------------------------
  // Index widths
  // --------------------------------------------------------------------------
  localparam int CHANNEL_W = 6;
  localparam int LANE_W = 4;
  localparam int SLOT_W = 2;
  localparam int GROUP_W = 2;
  localparam int GROUP_CH_W = 4;
  localparam int PAIR_W = 8;
  localparam int COUNT_W = 32;
  localparam int BLOCK_W = COUNT_W - PAIR_W;
  localparam int STAMP_W = 4;
  localparam int GAP_W = 6;
  localparam int CODE_ADDR_W = 12;
  localparam int CHIP_W = 14;
  localparam int LFSR_W = 14;
  localparam int FAMILY_W = 3;
  localparam int STAGES_W = 4;
  localparam int SEC_LEN_W = 8;
  localparam int SEC_IDX_W = 7;
  localparam int EPOCH_W = 16;
  localparam int N_W = 6;
  localparam int SHIFT_W = 5;
  localparam int TAG_W = 4;
  localparam int SEQ_W = 16;
  localparam int ROT_W = 2;
  localparam int SPACING_W = 16;
  localparam int SOURCE_W = 2;
  localparam int CFG_WORD_W = 4;
  localparam int REC_COUNT_W = 8;
  localparam int REC_ADDR_W = 8;

  // --------------------------------------------------------------------------
  // Datapath widths
  // --------------------------------------------------------------------------
  localparam int SAMPLE_W = 4;
  localparam int NCO_W = 32;
  localparam int PHASE_W = 5;
  localparam int TABLE_AMP = 15;
  localparam int TABLE_W = 5;
  localparam int WIPE_W = 9;
  localparam int ACC_W = 30;
  localparam int OUT_W = 16;
  localparam int X_W = 32;

  localparam int ACC_MAX = (1 << (ACC_W - 1)) - 1;
  localparam int ACC_MIN = -(1 << (ACC_W - 1));
  localparam int OUT_MAX = 32767;

  // --------------------------------------------------------------------------
  // Limits of a channel
  // --------------------------------------------------------------------------
  localparam int MIN_CODE_LEN = 1023;
  localparam int MAX_CODE_LEN = 10230;
  localparam int MIN_N = 1;
  localparam int MAX_N = 32;
  localparam int MAX_SEC_LEN = 128;
  localparam logic [SPACING_W:0] MAX_SPACING = 17'h0_8000;
  localparam logic [NCO_W-1:0] RATE_LIMIT = 32'h8000_0000;
  localparam int MAX_STAGES = 14;

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  // A block is processed in four slots of PROC_CYCLES processing cycles,
  // each followed by a gap. Gap cycles are counted from 0. Within a group,
  // lane j writes its state rows back in gap cycles GAP_WRITE + 2j and
  // GAP_WRITE + 2j + 1 and receives the next channel in gap cycle
  // GAP_LOAD + 2j. Code words that a lane requested in the slot are back by
  // GAP_WRITE.
  localparam int STROBE_CYCLES = 5;
  localparam int BLOCK_PAIRS = 256;
  localparam int PROC_CYCLES = 256;
  localparam int GAP_CYCLES = 64;
  localparam int SLOT_CYCLES = PROC_CYCLES + GAP_CYCLES;
  localparam int PROC_OFFSET = 4;
  localparam int GAP_WRITE = 16;
  localparam int GAP_READ = 24;
  localparam int GAP_LOAD = 26;
  localparam int GAP_READY = 48;
  localparam int FETCH_LATENCY = 2;
  localparam int STATE_ROWS = 2;
  localparam int STATE_ROW_W = 460;
  localparam int STATE_W = STATE_ROWS * STATE_ROW_W;
  localparam int CFG_ROWS = 2;
  localparam int CFG_ROW_W = 256;

  // --------------------------------------------------------------------------
  // Samples
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } pa_trk_sample_t;

  typedef pa_trk_sample_t [NUM_PORTS-1:0] pa_trk_pair_t;

  // --------------------------------------------------------------------------
  // Channel configuration
  // --------------------------------------------------------------------------
  // Component 0 is data and component 1 is pilot.
  localparam int COMP_DATA = 0;
  localparam int COMP_PILOT = 1;

  typedef struct packed {
    logic                   memory;
    logic [FAMILY_W-1:0]    family;
    logic [CODE_ADDR_W-1:0] base;
    logic [LFSR_W-1:0]      init_a;
    logic [LFSR_W-1:0]      init_b;
    logic [CODE_ADDR_W-1:0] sec_base;
    logic [SEC_LEN_W-1:0]   sec_len;
    logic [SEC_IDX_W-1:0]   sec_start;
    logic [SPACING_W-1:0]   spacing;
  } pa_trk_comp_cfg_t;

  typedef struct packed {
    logic                             port;
    logic                             data_en;
    logic                             pilot_en;
    logic                             boc;
    logic                             combine;
    logic [ROT_W-1:0]                 rotation;
    logic [CHIP_W-1:0]                code_len;
    logic [N_W-1:0]                   n;
    logic [SHIFT_W-1:0]               shift;
    logic [TAG_W-1:0]                 tag;
    logic [COUNT_W-1:0]               start_sample;
    logic [EPOCH_W-1:0]               start_epoch;
    logic [NCO_W-1:0]                 code_frac;
    logic [NCO_W-1:0]                 carr_frac;
    logic [NCO_W-1:0]                 carr_word;
    logic [NCO_W-1:0]                 code_rate;
    pa_trk_comp_cfg_t [NUM_COMPS-1:0] comp;
  } pa_trk_cfg_t;

  // NCO words that a commit replaces, and the tag that names them
  typedef struct packed {
    logic [NCO_W-1:0]   carr_word;
    logic [NCO_W-1:0]   code_rate;
    logic [N_W-1:0]     n;
    logic [SHIFT_W-1:0] shift;
    logic [TAG_W-1:0]   tag;
  } pa_trk_words_t;

  typedef struct packed {
    logic               valid;
    logic [STAMP_W-1:0] stamp;
    pa_trk_words_t      words;
  } pa_trk_commit_t;

  typedef struct packed {
    logic               start_gen;
    logic [STAMP_W-1:0] start_stamp;
    logic               stop_valid;
    logic [STAMP_W-1:0] stop_stamp;
  } pa_trk_run_t;

  // Channel states as the host sees them
  typedef enum logic [2:0] {
    CH_IDLE     = 3'd0,
    CH_ARMED    = 3'd1,
    CH_RUNNING  = 3'd2,
    CH_STOPPING = 3'd3,
    CH_MISSED   = 3'd4
  } pa_trk_chstate_e;

  typedef enum logic [1:0] {
    CMD_START  = 2'd0,
    CMD_STOP   = 2'd1,
    CMD_COMMIT = 2'd2
  } pa_trk_cmd_e;

  // A stamp applies to a load for block B when B - 1 - stamp, modulo
  // 2^STAMP_W, lies in the lower half of the range.
  function automatic logic stamp_due(input logic [BLOCK_W-1:0] block,
                                     input logic [STAMP_W-1:0] stamp);
    logic [STAMP_W-1:0] age;
    age = block[STAMP_W-1:0] - STAMP_W'(1) - stamp;
    return !age[STAMP_W-1];
  endfunction

  // Fetch sources of a lane
  localparam int SRC_DATA_WORD = 0;
  localparam int SRC_PILOT_WORD = 1;
  localparam int SRC_DATA_SEC = 2;
  localparam int SRC_PILOT_SEC = 3;

  // --------------------------------------------------------------------------
  // Code families
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [STAGES_W-1:0] stages;
    logic [LFSR_W-1:0]   taps_a;
    logic [LFSR_W-1:0]   taps_b;
    logic [LFSR_W-1:0]   short_a;
  } pa_trk_family_t;

  // --------------------------------------------------------------------------
  // Dumps and records
  // --------------------------------------------------------------------------
  // Sums are ordered data early, prompt, late, then pilot early, prompt, late.
  localparam int SUM_EARLY = 0;
  localparam int SUM_PROMPT = 1;
  localparam int SUM_LATE = 2;

  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } pa_trk_sum_t;

  typedef struct packed {
    logic [COUNT_W-1:0] sample;
    logic [NCO_W-1:0] code_frac;
    logic [NCO_W-1:0] carr_cycles;
    logic [NCO_W-1:0] carr_frac;
    logic [EPOCH_W-1:0] epoch;
  } pa_trk_stamp_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0]       channel;
    logic [SEQ_W-1:0]           seq;
    logic [TAG_W-1:0]           tag;
    logic [SHIFT_W-1:0]         shift;
    logic [ROT_W-1:0]           rotation;
    logic                       combine;
    logic                       data_en;
    logic                       pilot_en;
    logic                       acc_sat;
    pa_trk_stamp_t              stamp;
    pa_trk_sum_t [NUM_SUMS-1:0] sums;
  } pa_trk_dump_t;

  typedef logic [RECORD_WORDS-1:0][31:0] pa_trk_record_t;

  // Record words
  localparam int REC_HEAD = 0;
  localparam int REC_FLAGS = 1;
  localparam int REC_X = 2;
  localparam int REC_SAMPLE = 3;
  localparam int REC_CODE_FRAC = 4;
  localparam int REC_CARR_CYCLES = 5;
  localparam int REC_CARR_FRAC = 6;
  localparam int REC_DATA = 7;
  localparam int REC_PILOT = 10;
  localparam int REC_COMBINED = 13;

  // Flag bits of record word 1
  localparam int FLAG_ACC_SAT = 0;
  localparam int FLAG_OUT_SAT = 1;
  localparam int FLAG_COMB_SAT = 2;
  localparam int FLAG_SIGN = 3;
  localparam int FLAG_COMBINE = 4;
  localparam int FLAG_DATA = 5;
  localparam int FLAG_PILOT = 6;

  // --------------------------------------------------------------------------
  // Register map, byte addresses
  // --------------------------------------------------------------------------
  localparam int ADDR_W = 16;

  localparam logic [ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] REG_START = 16'h0004;
  localparam logic [ADDR_W-1:0] REG_STOP = 16'h0008;
  localparam logic [ADDR_W-1:0] REG_COMMIT = 16'h000C;
  localparam logic [ADDR_W-1:0] REG_POP = 16'h0010;
  localparam logic [ADDR_W-1:0] REG_STATUS = 16'h0014;
  localparam logic [ADDR_W-1:0] REG_SAMPLE_COUNT = 16'h0018;
  localparam logic [ADDR_W-1:0] REG_THRESHOLD = 16'h001C;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0020;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 16'h0024;
  localparam logic [ADDR_W-1:0] REG_ERROR = 16'h0028;
  localparam logic [ADDR_W-1:0] REG_STAGE_CARR = 16'h0030;
  localparam logic [ADDR_W-1:0] REG_STAGE_RATE = 16'h0034;
  localparam logic [ADDR_W-1:0] REG_STAGE_CTRL = 16'h0038;
  localparam logic [ADDR_W-1:0] REG_IDLE = 16'h0040;
  localparam logic [ADDR_W-1:0] REG_ARMED = 16'h0048;
  localparam logic [ADDR_W-1:0] REG_RUNNING = 16'h0050;
  localparam logic [ADDR_W-1:0] REG_STOPPING = 16'h0058;
  localparam logic [ADDR_W-1:0] REG_MISSED = 16'h0060;
  localparam logic [ADDR_W-1:0] REG_LOST = 16'h0068;
  localparam logic [ADDR_W-1:0] REG_FAMILY = 16'h0080;
  localparam logic [ADDR_W-1:0] REG_RECORD = 16'h0100;
  localparam logic [ADDR_W-1:0] REG_CHANNEL = 16'h1000;
  localparam logic [ADDR_W-1:0] REG_CODE = 16'h4000;

  localparam int FAMILY_STRIDE = 8;
  localparam int CHANNEL_STRIDE = 64;

  // Words of a channel's configuration block
  localparam int CFG_CTRL = 0;
  localparam int CFG_INTERVAL = 1;
  localparam int CFG_START = 2;
  localparam int CFG_EPOCH = 3;
  localparam int CFG_CODE_FRAC = 4;
  localparam int CFG_CARR_FRAC = 5;
  localparam int CFG_CARR_WORD = 6;
  localparam int CFG_CODE_RATE = 7;
  localparam int CFG_COMP = 8;
  localparam int CFG_COMP_WORDS = 4;
  localparam int CFG_COMP_CODE = 0;
  localparam int CFG_COMP_INIT = 1;
  localparam int CFG_COMP_SEC = 2;
  localparam int CFG_COMP_SPACING = 3;

  localparam logic [15:0] ID_MAGIC = 16'h5054;
  localparam logic [3:0] ID_VERSION_MAJOR = 4'd1;
  localparam logic [3:0] ID_VERSION_MINOR = 4'd0;

  // --------------------------------------------------------------------------
  // Interrupt sources and error codes
  // --------------------------------------------------------------------------
  localparam int IRQ_RECORDS = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_MISSED = 2;
  localparam int IRQ_RATE = 3;
  localparam int IRQ_ERROR = 4;
  localparam int IRQ_SOURCES = 5;

  typedef enum logic [3:0] {
    ERR_NONE    = 4'd0,
    ERR_ADDRESS = 4'd1,
    ERR_CHANNEL = 4'd2,
    ERR_STATE   = 4'd3,
    ERR_CONFIG  = 4'd4,
    ERR_RANGE   = 4'd5,
    ERR_BUSY    = 4'd6,
    ERR_EMPTY   = 4'd7
  } pa_trk_error_e;

  // --------------------------------------------------------------------------
  // Configuration words
  // --------------------------------------------------------------------------
  // Defined bits of each configuration word. Other bits read as zero.
  function automatic logic [31:0] cfg_word_mask(input logic [CFG_WORD_W-1:0] word);
    case (word)
      4'd0:         return 32'h3FFF_031F;
      4'd1:         return 32'h000F_1F3F;
      4'd3:         return 32'h0000_FFFF;
      4'd8, 4'd12:  return 32'h0FFF_0071;
      4'd9, 4'd13:  return 32'h3FFF_3FFF;
      4'd10, 4'd14: return 32'h7FFF_0FFF;
      4'd11, 4'd15: return 32'h0000_FFFF;
      default:      return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic pa_trk_comp_cfg_t unpack_comp(input logic [31:0] code, input logic [31:0] init,
                                                   input logic [31:0] sec,
                                                   input logic [31:0] spacing);
    pa_trk_comp_cfg_t comp;
    comp.memory    = code[0];
    comp.family    = code[6:4];
    comp.base      = code[27:16];
    comp.init_a    = init[13:0];
    comp.init_b    = init[29:16];
    comp.sec_base  = sec[11:0];
    comp.sec_len   = sec[23:16];
    comp.sec_start = sec[30:24];
    comp.spacing   = spacing[15:0];
    return comp;
  endfunction

  // The two rows hold words 0 to 7 and 8 to 15, word w in bits 32(w mod 8)
  // and up.
  function automatic pa_trk_cfg_t unpack_cfg(input logic [CFG_ROWS*CFG_ROW_W-1:0] rows);
    logic [CFG_WORDS-1:0][31:0] words;
    pa_trk_cfg_t cfg;
    for (int w = 0; w < CFG_WORDS; w++) begin
      words[w] = rows[32*w+:32];
    end
    cfg.port         = words[CFG_CTRL][0];
    cfg.data_en      = words[CFG_CTRL][1];
    cfg.pilot_en     = words[CFG_CTRL][2];
    cfg.boc          = words[CFG_CTRL][3];
    cfg.combine      = words[CFG_CTRL][4];
    cfg.rotation     = words[CFG_CTRL][9:8];
    cfg.code_len     = words[CFG_CTRL][29:16];
    cfg.n            = words[CFG_INTERVAL][5:0];
    cfg.shift        = words[CFG_INTERVAL][12:8];
    cfg.tag          = words[CFG_INTERVAL][19:16];
    cfg.start_sample = words[CFG_START];
    cfg.start_epoch  = words[CFG_EPOCH][15:0];
    cfg.code_frac    = words[CFG_CODE_FRAC];
    cfg.carr_frac    = words[CFG_CARR_FRAC];
    cfg.carr_word    = words[CFG_CARR_WORD];
    cfg.code_rate    = words[CFG_CODE_RATE];
    for (int c = 0; c < NUM_COMPS; c++) begin
      cfg.comp[c] = unpack_comp(
          words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_CODE],
          words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_INIT],
          words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_SEC],
          words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_SPACING]
      );
    end
    return cfg;
  endfunction

  // Staged words of a commit: N in bits 5:0, shift in 12:8, tag in 19:16
  function automatic pa_trk_words_t unpack_words(input logic [NCO_W-1:0] carr_word,
                                                 input logic [NCO_W-1:0] code_rate,
                                                 input logic [31:0] interval);
    pa_trk_words_t words;
    words.carr_word = carr_word;
    words.code_rate = code_rate;
    words.n         = interval[5:0];
    words.shift     = interval[12:8];
    words.tag       = interval[19:16];
    return words;
  endfunction

endpackage
