// ============================================================================
// pa_cell_if.sv : final cells of a pass to the peak search
// ============================================================================

// A pass's last-interval descriptor comes before its 1,024 rows, which come in
// hypothesis order. An aborted descriptor comes alone. Bin b of a row sits in
// cells[b]. Saturation in the last interval is only known as its rows are
// written, so row_nc_sat gives the pass's flag up to and including each row.
interface pa_cell_if;
  import pa_pkg::*;

  logic                                desc_valid;
  pa_desc_t                            desc;
  logic                                row_valid;
  logic     [   HYP_W-1:0]             row_hyp;
  logic     [NUM_BINS-1:0][CELL_W-1:0] row_cells;
  logic                                row_nc_sat;

  modport nc(
      output desc_valid,
      output desc,
      output row_valid,
      output row_hyp,
      output row_cells,
      output row_nc_sat
  );

  modport peak(
      input desc_valid,
      input desc,
      input row_valid,
      input row_hyp,
      input row_cells,
      input row_nc_sat
  );

  modport monitor(
      input desc_valid,
      input desc,
      input row_valid,
      input row_hyp,
      input row_cells,
      input row_nc_sat
  );
endinterface
