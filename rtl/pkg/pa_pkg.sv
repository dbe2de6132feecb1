// ============================================================================
// pa_pkg.sv : shared widths, types and register map
// ============================================================================

package pa_pkg;

  // --------------------------------------------------------------------------
  // Array sizes
  // --------------------------------------------------------------------------
  localparam int NUM_PORTS     = 2;
  localparam int NUM_HYP       = 1024;
  localparam int NUM_LANES     = 64;
  localparam int NUM_FOLDS     = 16;
  localparam int NUM_BINS      = 16;
  localparam int MAX_PARTIALS  = 16;
  localparam int MIN_PARTIALS  = 8;
  localparam int MAX_TAPS      = 32;
  localparam int NUM_BANKS     = 2;
  localparam int NUM_CODE_BUFS = 2;
  localparam int MAX_CODE_LEN  = 10230;
  localparam int MIN_CODE_LEN  = 16;
  localparam int CODE_WORDS    = 320;
  localparam int MAX_SEC_LEN   = 32;
  localparam int NUM_PEAKS     = 4;
  localparam int JOB_QUEUE_DEPTH = 4;
  localparam int RESULT_DEPTH  = 8;
  localparam int DESC_FIFO_DEPTH = 9;
  localparam int MF_FIFO_DEPTH = 4;
  localparam int FOLD_COPIES   = 4;

  // --------------------------------------------------------------------------
  // Index widths
  // --------------------------------------------------------------------------
  localparam int HYP_W      = 10;
  localparam int LANE_W     = 6;
  localparam int FOLD_W     = 4;
  localparam int BIN_W      = 4;
  localparam int PART_W     = 4;
  localparam int NPART_W    = 5;
  localparam int TAP_IDX_W  = 5;
  localparam int CHIP_W     = 14;
  localparam int SUBCHIP_W  = 3;
  localparam int SEC_IDX_W  = 5;
  localparam int CODE_ADDR_W = 9;
  localparam int STEP_W     = 8;
  localparam int PASS_W     = 16;
  localparam int SEQ_W      = 3;
  localparam int TAG_W      = 8;
  localparam int INDEX_W    = 48;
  localparam int COUNT_W    = 32;
  localparam int INTERVAL_W = 18;

  // --------------------------------------------------------------------------
  // Datapath widths
  // --------------------------------------------------------------------------
  localparam int SAMPLE_W   = 4;
  localparam int TRIG_W     = 8;
  localparam int WIPE_W     = 8;
  localparam int PRESUM_W   = 11;
  localparam int TAP_W      = 8;
  localparam int FIR_W      = 24;
  localparam int NCO_W      = 32;
  localparam int ACC_W      = 16;
  localparam int DUMP_W     = 8;
  localparam int TWIDDLE_W  = 14;
  localparam int FFT_W      = 13;
  localparam int MAG_W      = 24;
  localparam int CELL_W     = 16;
  localparam int NOISE_W    = 32;

  localparam int ACC_ROW_W   = NUM_LANES * 2 * ACC_W;
  localparam int DUMP_ROW_W  = NUM_LANES * 2 * DUMP_W;
  localparam int CELL_ROW_W  = NUM_BINS * CELL_W;

  localparam int ACC_MAX     = 32767;
  localparam int DUMP_MAX    = 127;
  localparam int CELL_MAX    = 65535;
  localparam logic [NCO_W-1:0] RESAMPLER_START = 32'h8000_0000;
  localparam logic [NCO_W-1:0] RATE_MAX        = 32'h4100_0000;
  localparam int CDOPP_START_MAX = 1 << 20;
  localparam int CDOPP_STEP_MAX  = 1 << 12;
  localparam int OUT_SHIFT_MAX   = 23;

  // --------------------------------------------------------------------------
  // Modes
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_BPSK10   = 2'd0,
    MODE_BPSK1    = 2'd1,
    MODE_BOC_DIR  = 2'd2,
    MODE_BOC_SIDE = 2'd3
  } pa_mode_e;

  // --------------------------------------------------------------------------
  // Error codes
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_QUEUE_FULL  = 4'd1,
    ERR_RANGE       = 4'd2,
    ERR_ABSENT      = 4'd3,
    ERR_CODE_BUSY   = 4'd4,
    ERR_BANK_BUSY   = 4'd5,
    ERR_POP_EMPTY   = 4'd6,
    ERR_ABORT_SEQ   = 4'd7,
    ERR_ADDRESS     = 4'd8
  } pa_error_e;

  // --------------------------------------------------------------------------
  // Job descriptor
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  port;
    pa_mode_e              mode;
    logic                  code_buf;
    logic [1:0]            periods_m1;
    logic [NPART_W-1:0]    npart;
    logic [5:0]            k_m1;
    logic                  tap_bank;
    logic [1:0]            presum_log2;
    logic [4:0]            out_shift;
    logic [3:0]            dump_shift;
    logic [3:0]            mag_shift;
    logic [3:0]            excl;
    logic [CHIP_W-1:0]     code_len;
    logic [CHIP_W-1:0]     start_chip;
    logic [SUBCHIP_W-1:0]  start_sample;
    logic [STEP_W-1:0]     code_steps_m1;
    logic [STEP_W-1:0]     dopp_steps_m1;
    logic [31:0]           sec_code;
    logic [4:0]            sec_len_m1;
    logic [SEC_IDX_W-1:0]  sec_start;
    logic [NCO_W-1:0]      carr_start;
    logic [NCO_W-1:0]      carr_step;
    logic [NCO_W-1:0]      rate;
    logic [NCO_W-1:0]      cdopp_start;
    logic [NCO_W-1:0]      cdopp_step;
    logic [NCO_W-1:0]      lobe;
  } pa_job_t;

  // --------------------------------------------------------------------------
  // Sample path
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic use_sample;
    logic first_job;
    logic first_pass;
    logic last_part;
    logic last_int;
    logic last_pass;
    logic last_job;
    logic end_token;
    logic ctx;
    logic lobe;
  } pa_tag_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    pa_tag_t                    tag;
  } pa_sample_t;

  typedef struct packed {
    logic [NCO_W-1:0] carr;
    logic [NCO_W-1:0] rate;
  } pa_retune_t;

  typedef struct packed {
    pa_retune_t  words;
    logic [1:0]  presum_log2;
    logic        tap_bank;
    logic [4:0]  out_shift;
  } pa_festart_t;

  typedef struct packed {
    logic       enable;
    logic [4:0] threshold;
    logic [7:0] hold;
  } pa_blank_cfg_t;

  // --------------------------------------------------------------------------
  // Replica preload
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  code_buf;
    logic [CHIP_W-1:0]     code_len;
    logic                  six_spc;
    logic                  boc;
    logic [31:0]           sec_code;
    logic [4:0]            sec_len_m1;
    logic [CHIP_W-1:0]     chip;
    logic [SUBCHIP_W-1:0]  sample;
    logic [SEC_IDX_W-1:0]  sec_index;
  } pa_precfg_t;

  // --------------------------------------------------------------------------
  // Pass records and interval descriptors
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]         dump_shift;
    logic [NPART_W-1:0] npart;
    logic [3:0]         mag_shift;
    logic [3:0]         excl;
  } pa_mfcfg_t;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SEQ_W-1:0]   seq;
    logic               port;
    logic [PASS_W-1:0]  pass;
    logic               last_job;
    logic               aborted;
    logic [INDEX_W-1:0] start;
    logic [COUNT_W-1:0] blanked;
  } pa_passrec_t;

  typedef struct packed {
    logic               acc_sat;
    logic               dump_clip;
    logic               overrun;
    logic               nc_sat;
  } pa_flags_t;

  typedef struct packed {
    pa_passrec_t        rec;
    pa_mfcfg_t          cfg;
    logic               first_int;
    logic               last_int;
    pa_flags_t          flags;
  } pa_desc_t;

  // --------------------------------------------------------------------------
  // Reports
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0] value;
    logic [HYP_W-1:0]  hyp;
    logic [BIN_W-1:0]  bin;
  } pa_peak_t;

  typedef struct packed {
    pa_passrec_t                  rec;
    pa_flags_t                    flags;
    logic [2:0]                   npeaks;
    pa_peak_t [NUM_PEAKS-1:0]     peaks;
    logic [NOISE_W-1:0]           noise;
  } pa_report_t;

  // --------------------------------------------------------------------------
  // Register map, byte addresses
  // --------------------------------------------------------------------------
  localparam int ADDR_W = 16;

  localparam logic [ADDR_W-1:0] REG_ID          = 16'h0000;
  localparam logic [ADDR_W-1:0] REG_CMD         = 16'h0004;
  localparam logic [ADDR_W-1:0] REG_ABORT       = 16'h0008;
  localparam logic [ADDR_W-1:0] REG_STATUS      = 16'h000C;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE  = 16'h0010;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS  = 16'h0014;
  localparam logic [ADDR_W-1:0] REG_ERROR       = 16'h0018;

  localparam logic [ADDR_W-1:0] REG_JOB_MODE    = 16'h0040;
  localparam logic [ADDR_W-1:0] REG_JOB_SHIFT   = 16'h0044;
  localparam logic [ADDR_W-1:0] REG_JOB_CODE    = 16'h0048;
  localparam logic [ADDR_W-1:0] REG_JOB_STEPS   = 16'h004C;
  localparam logic [ADDR_W-1:0] REG_JOB_SEC_CODE = 16'h0050;
  localparam logic [ADDR_W-1:0] REG_JOB_SEC     = 16'h0054;
  localparam logic [ADDR_W-1:0] REG_JOB_CARR_START = 16'h0058;
  localparam logic [ADDR_W-1:0] REG_JOB_CARR_STEP  = 16'h005C;
  localparam logic [ADDR_W-1:0] REG_JOB_RATE       = 16'h0060;
  localparam logic [ADDR_W-1:0] REG_JOB_CDOPP_START = 16'h0064;
  localparam logic [ADDR_W-1:0] REG_JOB_CDOPP_STEP  = 16'h0068;
  localparam logic [ADDR_W-1:0] REG_JOB_LOBE       = 16'h006C;

  localparam logic [ADDR_W-1:0] REG_RESULT      = 16'h0080;
  localparam int                RESULT_WORDS    = 10;

  localparam logic [ADDR_W-1:0] REG_PORT_BASE   = 16'h0100;
  localparam logic [ADDR_W-1:0] PORT_STRIDE     = 16'h0080;
  localparam logic [ADDR_W-1:0] PORT_BLANK_CFG  = 16'h0000;
  localparam logic [ADDR_W-1:0] PORT_BLANK_COUNT = 16'h0004;
  localparam logic [ADDR_W-1:0] PORT_BANK0_NTAPS = 16'h0008;
  localparam logic [ADDR_W-1:0] PORT_BANK1_NTAPS = 16'h000C;
  localparam logic [ADDR_W-1:0] PORT_BANK0_TAPS = 16'h0040;
  localparam logic [ADDR_W-1:0] PORT_BANK1_TAPS = 16'h0060;

  localparam logic [ADDR_W-1:0] REG_CODE_BASE   = 16'h1000;
  localparam logic [ADDR_W-1:0] CODE_STRIDE     = 16'h0800;

  localparam logic [15:0] ID_MAGIC         = 16'h5041;
  localparam logic [3:0]  ID_VERSION_MAJOR = 4'd1;
  localparam logic [3:0]  ID_VERSION_MINOR = 4'd0;

  // --------------------------------------------------------------------------
  // Command, status and interrupt bits
  // --------------------------------------------------------------------------
  localparam int CMD_SUBMIT = 0;
  localparam int CMD_FLUSH  = 1;
  localparam int CMD_POP    = 2;

  localparam int IRQ_RESULT   = 0;
  localparam int IRQ_JOB_DONE = 1;
  localparam int IRQ_ERROR    = 2;

  // --------------------------------------------------------------------------
  // Split adder
  // --------------------------------------------------------------------------
  // A 32-bit sum built in 16-bit halves, the high half for both carries, so
  // that no carry chain is longer than 17 bits. A difference is the sum with
  // the inverted word and a carry in. Synthesis joins the halves of a plain
  // sum or difference back into one chain, so the form is kept by hand.
  localparam int SPLIT_W      = 32;
  localparam int SPLIT_HALF_W = SPLIT_W / 2;

  // The sum with its carry out, which the tracker's NCOs need.
  function automatic logic [SPLIT_W:0] split_add_carry(input logic [SPLIT_W-1:0] a,
                                                       input logic [SPLIT_W-1:0] b,
                                                       input logic carry_in);
    logic [SPLIT_HALF_W:0] low;
    logic [SPLIT_HALF_W:0] high;
    logic [SPLIT_HALF_W:0] high_carried;
    low = (SPLIT_HALF_W + 1)'(a[SPLIT_HALF_W-1:0]) + (SPLIT_HALF_W + 1)'(b[SPLIT_HALF_W-1:0]) +
        (SPLIT_HALF_W + 1)'(carry_in);
    high = (SPLIT_HALF_W + 1)'(a[SPLIT_W-1:SPLIT_HALF_W]) +
        (SPLIT_HALF_W + 1)'(b[SPLIT_W-1:SPLIT_HALF_W]);
    high_carried = (SPLIT_HALF_W + 1)'(a[SPLIT_W-1:SPLIT_HALF_W]) +
        (SPLIT_HALF_W + 1)'(b[SPLIT_W-1:SPLIT_HALF_W]) + (SPLIT_HALF_W + 1)'(1);
    return {low[SPLIT_HALF_W] ? high_carried : high, low[SPLIT_HALF_W-1:0]};
  endfunction

  function automatic logic [SPLIT_W-1:0] split_add(input logic [SPLIT_W-1:0] a,
                                                   input logic [SPLIT_W-1:0] b,
                                                   input logic carry_in);
    return SPLIT_W'(split_add_carry(a, b, carry_in));
  endfunction

endpackage
