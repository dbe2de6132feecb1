// ============================================================================
// pa_window_if.sv : replica window slices for the matched filter
// ============================================================================

// A read with fold f selected in cycle t returns replica bits h = 64 f + lane
// in t + 1. The fold select is one-hot and comes in FOLD_COPIES equal copies,
// copy c serving lanes 16 c to 16 c + 15, so that no copy drives the whole
// window. Advance slides the active window by one sample and swap makes the
// preloaded window active. Both take effect for reads from the next cycle.
// The filter drives read, fold_select, advance and swap from flops.
interface pa_window_if;
  import pa_pkg::*;

  logic                                  read;
  logic [FOLD_COPIES-1:0][NUM_FOLDS-1:0] fold_select;
  logic [  NUM_LANES-1:0]                slice;
  logic                                  advance;
  logic                                  swap;

  modport filter(
      output read,
      output fold_select,
      input  slice,
      output advance,
      output swap
  );

  modport code(
      input  read,
      input  fold_select,
      output slice,
      input  advance,
      input  swap
  );

  modport monitor(
      input read,
      input fold_select,
      input slice,
      input advance,
      input swap
  );
endinterface
