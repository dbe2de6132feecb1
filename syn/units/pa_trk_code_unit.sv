// ============================================================================
// pa_trk_code_unit.sv : flat-port wrapper of pa_trk_code for layout
// ============================================================================
module pa_trk_code_unit
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Code fetches of every lane
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] fetch_req,
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] fetch_addr,
    output logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] fetch_gnt,
    output logic [NUM_LANES-1:0] fetch_rvalid,
    output logic [NUM_LANES-1:0][SOURCE_W-1:0] fetch_rsource,
    output logic [NUM_LANES-1:0][31:0] fetch_rdata,
    // Host accesses
    input logic hostcode_req,
    input logic hostcode_write,
    input logic [CODE_ADDR_W-1:0] hostcode_addr,
    input logic [31:0] hostcode_wdata,
    output logic hostcode_ack,
    output logic [31:0] hostcode_rdata
);
  pa_trk_fetch_if fetches[NUM_LANES] ();
  pa_trk_hostcode_if host ();

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign fetches[lane].req   = fetch_req[lane];
    assign fetches[lane].addr  = fetch_addr[lane];
    assign fetch_gnt[lane]     = fetches[lane].gnt;
    assign fetch_rvalid[lane]  = fetches[lane].rvalid;
    assign fetch_rsource[lane] = fetches[lane].rsource;
    assign fetch_rdata[lane]   = fetches[lane].rdata;
  end

  assign host.req       = hostcode_req;
  assign host.write     = hostcode_write;
  assign host.addr      = hostcode_addr;
  assign host.wdata     = hostcode_wdata;
  assign hostcode_ack   = host.ack;
  assign hostcode_rdata = host.rdata;

  pa_trk_code u_code (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetches(fetches),
      .host   (host.code)
  );
endmodule
