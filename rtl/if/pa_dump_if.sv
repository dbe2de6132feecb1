// ============================================================================
// pa_dump_if.sv : partial sum rows and interval descriptors
// ============================================================================

// Each interval's descriptor follows the last row of its last dump. An
// aborted descriptor comes alone.
interface pa_dump_if;
  import pa_pkg::*;

  logic                  row_valid;
  logic [PART_W-1:0]     row_part;
  logic [FOLD_W-1:0]     row_fold;
  logic [DUMP_ROW_W-1:0] row_data;
  logic                  desc_valid;
  pa_desc_t              desc;

  modport filter(
      output row_valid,
      output row_part,
      output row_fold,
      output row_data,
      output desc_valid,
      output desc
  );

  modport fft(
      input row_valid,
      input row_part,
      input row_fold,
      input row_data,
      input desc_valid,
      input desc
  );

  modport monitor(
      input row_valid,
      input row_part,
      input row_fold,
      input row_data,
      input desc_valid,
      input desc
  );
endinterface
