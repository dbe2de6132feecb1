// ============================================================================
// pa_trk_lane_fetch.sv : one code word fetch source of a lane
// ============================================================================

module pa_trk_lane_fetch
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Window
    input logic open,
    input logic close,

    // Destinations
    input logic [FETCH_DESTS-1:0]                  need,
    input logic [FETCH_DESTS-1:0][CODE_ADDR_W-1:0] dest_addr,

    // Code RAM
    output logic                   req,
    output logic [CODE_ADDR_W-1:0] addr,
    input  logic                   gnt,
    input  logic                   rvalid,

    // Returned word
    output logic                   ret_valid,
    output logic [FETCH_DESTS-1:0] ret_dest
);

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------
  logic [  FETCH_DESTS-1:0] busy_q;
  logic                     req_q;
  logic [  CODE_ADDR_W-1:0] addr_q;
  logic [  FETCH_DESTS-1:0] dest_q;
  logic                     accepted;
  logic [  FETCH_DESTS-1:0] pick;
  logic                     launch;
  logic [  CODE_ADDR_W-1:0] pick_addr;
  logic [  FETCH_DESTS-1:0] returned;
  logic [FETCH_LATENCY-1:0] pipe_valid_q;
  logic [  FETCH_DESTS-1:0] pipe_dest_q  [FETCH_LATENCY];

  assign accepted = req_q && gnt;

  // Lowest free destination first
  always_comb begin
    pick      = '0;
    pick_addr = '0;
    for (int d = FETCH_DESTS - 1; d >= 0; d--) begin
      if (need[d] && !busy_q[d]) begin
        pick      = FETCH_DESTS'(1'b1) << d;
        pick_addr = dest_addr[d];
      end
    end
  end

  assign launch = open && (!req_q || accepted) && (pick != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q  <= 1'b0;
      addr_q <= '0;
      dest_q <= '0;
    end else if (launch) begin
      req_q  <= 1'b1;
      addr_q <= pick_addr;
      dest_q <= pick;
    end else if (accepted || close) begin
      req_q  <= 1'b0;
      dest_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Words in flight
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      for (int s = 0; s < FETCH_LATENCY; s++) begin
        pipe_dest_q[s] <= '0;
      end
    end else begin
      pipe_valid_q[0] <= accepted;
      pipe_dest_q[0]  <= accepted ? dest_q : '0;
      for (int s = 1; s < FETCH_LATENCY; s++) begin
        pipe_valid_q[s] <= pipe_valid_q[s-1];
        pipe_dest_q[s]  <= pipe_dest_q[s-1];
      end
    end
  end

  assign ret_valid = rvalid && pipe_valid_q[FETCH_LATENCY-1];
  assign ret_dest  = ret_valid ? pipe_dest_q[FETCH_LATENCY-1] : '0;
  assign returned  = pipe_valid_q[FETCH_LATENCY-1] ? pipe_dest_q[FETCH_LATENCY-1] : '0;

  // A destination is busy from its launch to its word's return. A request
  // still waiting for its grant when the window closes is dropped, so its
  // destination stays wanted and is asked for again after the next load.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~returned & ~((close && req_q && !gnt) ? dest_q : '0)) |
          (launch ? pick : '0);
    end
  end

  assign req  = req_q;
  assign addr = addr_q;

endmodule
