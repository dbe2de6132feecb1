// ============================================================================
// pa_mit_apb_check.sv : APB4 protocol and completion timing
// ============================================================================

module pa_mit_apb_check (
    input logic clk,
    input logic rst_n,

    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [pa_pkg::ADDR_W-1:0] paddr,
    input logic [              31:0] pwdata,
    input logic                      pready,
    input logic [              31:0] prdata,
    input logic                      pslverr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic setup_phase;
  logic access_phase;

  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;

  // --------------------------------------------------------------------------
  // Requester
  // --------------------------------------------------------------------------
  a_access_follows_setup :
  assert property (setup_phase |=> access_phase);
  a_enable_after_setup :
  assert property ($rose(penable) |-> $past(setup_phase));
  a_held_in_access :
  assert property (access_phase && !pready |=> access_phase && $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pwdata
  ));

  // --------------------------------------------------------------------------
  // Completer
  // --------------------------------------------------------------------------
  a_ready_in_access :
  assert property (disable iff (1'b0) pready |-> access_phase);
  a_error_with_ready :
  assert property (disable iff (1'b0) pslverr |-> pready);
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready && !pslverr);
  a_write_no_wait :
  assert property (setup_phase && pwrite |=> pready);
  a_read_one_wait :
  assert property (setup_phase && !pwrite |=> !pready ##1 pready);
  a_read_data_known :
  assert property (pready && !pwrite |-> !$isunknown(prdata));
  a_refused_read_zero :
  assert property (pready && !pwrite && pslverr |-> prdata == '0);

endmodule
