// ============================================================================
// pa_result_if.sv : result FIFO head, pop and write events
// ============================================================================

interface pa_result_if;
  import pa_pkg::*;

  logic                         head_valid;
  pa_report_t                   head;
  logic [3:0]                   count;
  logic                         pop;
  logic                         written;
  logic                         written_last;

  modport peak(
      output head_valid,
      output head,
      output count,
      input  pop,
      output written,
      output written_last
  );

  modport control(
      input  head_valid,
      input  head,
      input  count,
      output pop,
      input  written,
      input  written_last
  );

  modport monitor(
      input head_valid,
      input head,
      input count,
      input pop,
      input written,
      input written_last
  );
endinterface
