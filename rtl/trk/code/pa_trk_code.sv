// ============================================================================
// pa_trk_code.sv : shared code RAM with lane and host access
// ============================================================================

module pa_trk_code
  import pa_trk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pa_trk_fetch_if.code    fetches[NUM_LANES],
          pa_trk_hostcode_if.code host
);

  // --------------------------------------------------------------------------
  // Lane ports
  // --------------------------------------------------------------------------
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0]                  lane_req;
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] lane_addr;
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0]                  lane_gnt;
  logic [NUM_LANES-1:0]                                     lane_rvalid;
  logic [NUM_LANES-1:0][     SOURCE_W-1:0]                  lane_rsource;

  logic [ SOURCE_W-1:0]                                     rsource_q;
  logic [         31:0]                                     ram_rdata;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lane_req[l]        = fetches[l].req;
    assign lane_addr[l]       = fetches[l].addr;
    assign fetches[l].gnt     = lane_gnt[l];
    assign fetches[l].rvalid  = lane_rvalid[l];
    assign fetches[l].rsource = lane_rsource[l];
    assign fetches[l].rdata   = ram_rdata;
    assign lane_rsource[l]    = rsource_q;
  end

  // --------------------------------------------------------------------------
  // Arbiter
  // --------------------------------------------------------------------------
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] lane_offer;
  logic [NUM_LANES-1:0]                    lane_win;
  logic                                    host_win;
  logic                                    host_gnt;
  logic                                    host_busy;
  logic [ SOURCE_W-1:0]                    gnt_source;

  pa_trk_code_arbiter u_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane_req  (lane_req),
      .host_req  (host.req),
      .host_busy (host_busy),
      .lane_offer(lane_offer),
      .lane_win  (lane_win),
      .host_win  (host_win),
      .lane_gnt  (lane_gnt),
      .host_gnt  (host_gnt),
      .gnt_source(gnt_source)
  );

  // --------------------------------------------------------------------------
  // Address select
  // --------------------------------------------------------------------------
  logic [CODE_ADDR_W-1:0]                  gnt_addr;

  // Each lane's offered address is selected beside the ring, which then
  // picks one of thirteen.
  logic [  NUM_LANES-1:0][CODE_ADDR_W-1:0] offer_addr;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      offer_addr[l] = '0;
      for (int s = 0; s < FETCH_SOURCES; s++) begin
        if (lane_offer[l][s]) begin
          offer_addr[l] = offer_addr[l] | lane_addr[l][s];
        end
      end
    end

    gnt_addr = host_win ? host.addr : '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_win[l]) begin
        gnt_addr = gnt_addr | offer_addr[l];
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM access
  // --------------------------------------------------------------------------
  // The winner's address and write are registered, and the RAM is accessed
  // in the cycle after the grant. Its read data then goes to the lanes and
  // the host without a register, which keeps the latency at FETCH_LATENCY.
  logic                   access_q;
  logic                   write_q;
  logic [CODE_ADDR_W-1:0] addr_q;
  logic                   ram_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      access_q <= host_gnt || |lane_gnt;
      write_q  <= host_gnt && host.write;
    end
  end

  always_ff @(posedge clk) begin
    addr_q <= gnt_addr;
  end

  // An access granted just before a reset is dropped, so the RAM is never
  // written while the block is in reset. The reset gates the enable alone
  // and stays off the address path.
  assign ram_enable = access_q && rst_n;

  // The host holds wdata until its ack, so it is still valid here.
  pa_ram_sp #(
      .DEPTH(CODE_WORDS),
      .WIDTH(32)
  ) u_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (write_q),
      .addr  (addr_q),
      .wdata (host.wdata),
      .rdata (ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  logic [NUM_LANES-1:0] lane_read_q;
  logic                 host_grant_q;
  logic [ SOURCE_W-1:0] source_q;
  logic                 host_ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_read_q  <= '0;
      host_grant_q <= 1'b0;
      source_q     <= '0;
      lane_rvalid  <= '0;
      rsource_q    <= '0;
      host_ack_q   <= 1'b0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_read_q[l] <= |lane_gnt[l];
      end
      host_grant_q <= host_gnt;
      source_q     <= gnt_source;
      lane_rvalid  <= lane_read_q;
      rsource_q    <= source_q;
      host_ack_q   <= host_grant_q;
    end
  end

  // The host request stays high through its ack, so it is kept out of the
  // ring until then.
  assign host_busy  = host_grant_q || host_ack_q;
  assign host.ack   = host_ack_q;
  assign host.rdata = ram_rdata;

endmodule
