// ============================================================================
// pa_codewr_if.sv : host writes into the code buffers
// ============================================================================

interface pa_codewr_if;
  import pa_pkg::*;

  logic                   write;
  logic                   buffer;
  logic [CODE_ADDR_W-1:0] addr;
  logic [31:0]            data;
  logic [3:0]             strb;

  modport control(
      output write,
      output buffer,
      output addr,
      output data,
      output strb
  );

  modport code(
      input write,
      input buffer,
      input addr,
      input data,
      input strb
  );

  modport monitor(
      input write,
      input buffer,
      input addr,
      input data,
      input strb
  );
endinterface
