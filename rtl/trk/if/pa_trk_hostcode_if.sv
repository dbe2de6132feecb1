// ============================================================================
// pa_trk_hostcode_if.sv : host accesses to the code RAM
// ============================================================================

// req, write, addr and wdata hold until the one-cycle ack, which carries
// the read data.
interface pa_trk_hostcode_if;
  import pa_trk_pkg::*;

  logic                   req;
  logic                   write;
  logic [CODE_ADDR_W-1:0] addr;
  logic [           31:0] wdata;
  logic                   ack;
  logic [           31:0] rdata;

  modport host(output req, output write, output addr, output wdata, input ack, input rdata);

  modport code(input req, input write, input addr, input wdata, output ack, output rdata);

  modport monitor(input req, input write, input addr, input wdata, input ack, input rdata);
endinterface
