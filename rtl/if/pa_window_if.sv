// ============================================================================
// pa_window_if.sv : replica window slices for the matched filter
// ============================================================================

// A read of fold f in cycle t returns replica bits h = 64 f + lane in t + 1.
// Advance slides the active window by one sample and swap makes the
// preloaded window active. Both take effect for reads from the next cycle.
interface pa_window_if;
  import pa_pkg::*;

  logic                  read;
  logic [FOLD_W-1:0]     fold;
  logic [NUM_LANES-1:0]  slice;
  logic                  advance;
  logic                  swap;

  modport filter(
      output read,
      output fold,
      input  slice,
      output advance,
      output swap
  );

  modport code(
      input  read,
      input  fold,
      output slice,
      input  advance,
      input  swap
  );

  modport monitor(
      input read,
      input fold,
      input slice,
      input advance,
      input swap
  );
endinterface
