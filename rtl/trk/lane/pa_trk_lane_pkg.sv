// ============================================================================
// pa_trk_lane_pkg.sv : lane channel state layout and helpers
// ============================================================================

package pa_trk_lane_pkg;
  import pa_trk_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int WORD_W = 32;
  localparam int BIT_W = 5;
  localparam int WORD_IDX_W = CHIP_W - BIT_W;
  localparam int CODE_STORE_W = 3 * WORD_W;
  localparam int PRIME_W = 2;
  localparam int PRIME_STEPS = 2;
  localparam int DELTA_W = 2;
  localparam logic [DELTA_W-1:0] DELTA_PLUS = 2'b01;
  localparam logic [DELTA_W-1:0] DELTA_MINUS = 2'b11;

  // Destinations of a component's two fetch sources, in priority order
  localparam int FETCH_DESTS = 3;
  localparam int WORD_FIRST = 0;
  localparam int WORD_LAST = 1;
  localparam int WORD_NEXT = 2;
  localparam int SEC_PREV = 0;
  localparam int SEC_CUR = 1;
  localparam int SEC_NEXT = 2;

  // --------------------------------------------------------------------------
  // Configuration kept while a channel is loaded
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   memory;
    logic [FAMILY_W-1:0]    family;
    logic [CODE_ADDR_W-1:0] base;
    logic [LFSR_W-1:0]      init_a;
    logic [LFSR_W-1:0]      init_b;
    logic [CODE_ADDR_W-1:0] sec_base;
    logic [SEC_LEN_W-1:0]   sec_len;
  } pa_trk_lane_code_cfg_t;

  typedef struct packed {
    logic [NUM_COMPS-1:0]                  enable;
    logic                                  boc;
    logic                                  combine;
    logic [ROT_W-1:0]                      rotation;
    logic [CHIP_W-1:0]                     code_len_m1;
    logic [NUM_COMPS-1:0][SPACING_W-1:0]   spacing;
    pa_trk_lane_code_cfg_t [NUM_COMPS-1:0] code;
  } pa_trk_lane_cfg_t;

  // --------------------------------------------------------------------------
  // Stored channel state
  // --------------------------------------------------------------------------
  // A memory code keeps its first, next and current words in code_store,
  // and a generator code keeps the registers A, B and A's short-cycle count
  // in the low bits of the same field.
  typedef struct packed {
    logic                    chip_prev;
    logic                    chip_cur;
    logic                    chip_next;
    logic                    sec_cur;
    logic                    sec_next;
    logic [SEC_IDX_W-1:0]    sec_index;
    logic                    first_valid;
    logic                    last_valid;
    logic                    next_valid;
    logic                    sec_prev_valid;
    logic                    sec_cur_valid;
    logic                    sec_next_valid;
    logic [CODE_STORE_W-1:0] code_store;
  } pa_trk_lane_comp_t;

  // The lead index is the chip count of the prompt plus two, modulo L.
  typedef struct packed {
    logic               fresh;
    logic [PRIME_W-1:0] prime;
    logic [NCO_W-1:0]   code_frac;
    logic [CHIP_W-1:0]  lead_index;
    logic [EPOCH_W-1:0] epoch;
    logic [N_W-1:0]     interval_epochs;
    logic [NCO_W-1:0]   carr_frac;
    logic [NCO_W-1:0]   carr_cycles;
    pa_trk_words_t      words;
    logic               pending_valid;
    pa_trk_words_t      pending;
    logic [SEQ_W-1:0]   seq;
  } pa_trk_lane_nco_t;

  typedef struct packed {
    logic                       sat;
    pa_trk_sum_t [NUM_SUMS-1:0] sums;
  } pa_trk_lane_acc_t;

  typedef struct packed {
    pa_trk_chstate_e                   chstate;
    logic                              start_gen;
    pa_trk_lane_nco_t                  nco;
    pa_trk_lane_acc_t                  acc;
    pa_trk_lane_comp_t [NUM_COMPS-1:0] comp;
  } pa_trk_lane_fields_t;

  localparam int FIELDS_W = $bits(pa_trk_lane_fields_t);
  localparam int SPARE_W = STATE_W - FIELDS_W;

  typedef struct packed {
    logic [SPARE_W-1:0]  spare;
    pa_trk_lane_fields_t fields;
  } pa_trk_lane_state_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Count stepped by -1, 0 or +1. Both halves are incremented and
  // decremented from the register in parallel, and the low half's end
  // values pick the upper half, so no carry runs the full width.
  function automatic logic [NCO_W-1:0] step_count(input logic [NCO_W-1:0] count,
                                                  input logic [DELTA_W-1:0] delta);
    localparam int HALF_W = NCO_W / 2;
    logic [HALF_W-1:0] low;
    logic [HALF_W-1:0] high;
    low  = count[HALF_W-1:0];
    high = count[NCO_W-1:HALF_W];
    case (delta)
      DELTA_PLUS:  return {(&low) ? high + HALF_W'(1) : high, low + HALF_W'(1)};
      DELTA_MINUS: return {(low == '0) ? high - HALF_W'(1) : high, low - HALF_W'(1)};
      default:     return count;
    endcase
  endfunction

endpackage
