// ============================================================================
// pa_apb_if.sv : APB4 completer bus
// ============================================================================

interface pa_apb_if;
  import pa_pkg::*;

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0]       pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic              pready;
  logic [31:0]       prdata;
  logic              pslverr;

  modport requester(
      output psel,
      output penable,
      output pwrite,
      output paddr,
      output pwdata,
      output pstrb,
      output pprot,
      input  pready,
      input  prdata,
      input  pslverr
  );

  modport completer(
      input  psel,
      input  penable,
      input  pwrite,
      input  paddr,
      input  pwdata,
      input  pstrb,
      input  pprot,
      output pready,
      output prdata,
      output pslverr
  );

  modport monitor(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      input pready,
      input prdata,
      input pslverr
  );
endinterface
