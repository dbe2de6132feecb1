// ============================================================================
// pa_trk_fetch_if.sv : code word fetches of one lane
// ============================================================================

// A source holds req and addr until gnt. The word arrives FETCH_LATENCY
// cycles after gnt with rvalid and the source number.
interface pa_trk_fetch_if;
  import pa_trk_pkg::*;

  logic [FETCH_SOURCES-1:0]                  req;
  logic [FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] addr;
  logic [FETCH_SOURCES-1:0]                  gnt;
  logic                                      rvalid;
  logic [     SOURCE_W-1:0]                  rsource;
  logic [             31:0]                  rdata;

  modport lane(output req, output addr, input gnt, input rvalid, input rsource, input rdata);

  modport code(input req, input addr, output gnt, output rvalid, output rsource, output rdata);

  modport monitor(input req, input addr, input gnt, input rvalid, input rsource, input rdata);
endinterface
