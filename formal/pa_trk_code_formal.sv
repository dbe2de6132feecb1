// ============================================================================
// pa_trk_code_formal.sv : grant and service bounds of the code RAM arbiter
// ============================================================================

module pa_trk_code_formal
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane fetches
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0]                  lane_req,
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] lane_addr,

    // Host port
    input logic                   host_req,
    input logic                   host_write,
    input logic [CODE_ADDR_W-1:0] host_addr,
    input logic [           31:0] host_wdata
);

  localparam int RING = NUM_LANES + 1;
  localparam int HOST = NUM_LANES;
  localparam int LANE_BOUND = NUM_LANES * FETCH_SOURCES;
  localparam int FETCH_DEADLINE = 64;
  localparam int HOST_BOUND = 63;
  localparam int WAIT_W = 8;
  localparam int RANK_W = 5;

  pa_trk_fetch_if fetches[NUM_LANES] ();
  pa_trk_hostcode_if host ();

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign fetches[l].req  = lane_req[l];
    assign fetches[l].addr = lane_addr[l];
  end

  assign host.req   = host_req;
  assign host.write = host_write;
  assign host.addr  = host_addr;
  assign host.wdata = host_wdata;

  pa_trk_code u_code (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetches(fetches),
      .host   (host)
  );

  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] lane_gnt;
  logic                                    host_gnt;
  logic [   RANK_W+1:0]                    grants;

  assign lane_gnt = u_code.lane_gnt;
  assign host_gnt = u_code.host_gnt;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Host obligation
  // --------------------------------------------------------------------------
  // The host holds its access until the ack. A lane may drop a request
  // before its grant, and nothing limits how often requests come.
  logic host_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_held_q <= 1'b0;
    end else begin
      host_held_q <= host_req && !host.ack;
    end
  end

  always_comb begin
    if (rst_n && host_held_q) assume (host_req);
  end

  // --------------------------------------------------------------------------
  // Tracked source
  // --------------------------------------------------------------------------
  // The lane and source are free in the first cycle and then held.
  logic [  LANE_W-1:0] tracked_lane_q;
  logic [SOURCE_W-1:0] tracked_source_q;

  always_ff @(posedge clk) begin
    tracked_lane_q   <= tracked_lane_q;
    tracked_source_q <= tracked_source_q;
  end

  always_comb begin
    assume (tracked_lane_q < LANE_W'(NUM_LANES));
  end

  logic tracked_req;
  logic tracked_gnt;

  assign tracked_req = lane_req[tracked_lane_q][tracked_source_q];
  assign tracked_gnt = lane_gnt[tracked_lane_q][tracked_source_q];

  // --------------------------------------------------------------------------
  // Waits
  // --------------------------------------------------------------------------
  logic [WAIT_W-1:0] lane_wait_q;
  logic [WAIT_W-1:0] host_grants_q;
  logic [WAIT_W-1:0] host_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_wait_q   <= '0;
      host_grants_q <= '0;
      host_wait_q   <= '0;
    end else begin
      if (tracked_req && !tracked_gnt) begin
        lane_wait_q   <= lane_wait_q + 1'b1;
        host_grants_q <= host_grants_q + WAIT_W'(host_gnt);
      end else begin
        lane_wait_q   <= '0;
        host_grants_q <= '0;
      end
      if (host_req && !host.ack) begin
        host_wait_q <= host_wait_q + 1'b1;
      end else begin
        host_wait_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------
  // Grants go to requesters, one a cycle. The tracked source is granted
  // within LANE_BOUND cycles plus one for each host grant meanwhile, and
  // within the fetch deadline. The host access is acked within HOST_BOUND
  // cycles, so PREADY, a cycle after the ack, is low at most 64 cycles.
  always_comb begin
    grants = (RANK_W + 2)'(host_gnt);
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < FETCH_SOURCES; s++) begin
        grants = grants + (RANK_W + 2)'(lane_gnt[l][s]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (grants <= 1);
      assert ((lane_gnt & ~lane_req) == '0);
      if (host_gnt) assert (host_req);
      if (tracked_req) assert (lane_wait_q < WAIT_W'(LANE_BOUND) + host_grants_q);
      if (tracked_req) assert (lane_wait_q < WAIT_W'(FETCH_DEADLINE));
      if (host_req) assert (host_wait_q <= WAIT_W'(HOST_BOUND));
    end
  end

  // --------------------------------------------------------------------------
  // Ring ranks
  // --------------------------------------------------------------------------
  function automatic int pair(input int first, input int second);
    return first * RING - first * (first + 1) / 2 + second - first - 1;
  endfunction

  logic [  RING-1:0][RING-1:0] precedes;
  logic [RANK_W-1:0]           lanes_above_tracked;
  logic [RANK_W-1:0]           lanes_above_host;
  logic                        host_above_tracked;

  always_comb begin
    for (int i = 0; i < RING; i++) begin
      for (int j = 0; j < RING; j++) begin
        if (i < j) begin
          precedes[i][j] = u_code.u_arbiter.order_q[pair(i, j)];
        end else if (i > j) begin
          precedes[i][j] = !u_code.u_arbiter.order_q[pair(j, i)];
        end else begin
          precedes[i][j] = 1'b0;
        end
      end
    end

    lanes_above_tracked = '0;
    lanes_above_host    = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lanes_above_tracked = lanes_above_tracked + RANK_W'(precedes[l][tracked_lane_q]);
      lanes_above_host    = lanes_above_host + RANK_W'(precedes[l][HOST]);
    end
    host_above_tracked = precedes[HOST][tracked_lane_q];
  end

  // Sources of the tracked lane that can be granted before the tracked one
  logic [FETCH_SOURCES-1:0] mask;
  logic [       RANK_W-1:0] sources_ahead;

  always_comb begin
    mask          = u_code.u_arbiter.source_mask_q[tracked_lane_q];
    sources_ahead = '0;
    for (int s = 0; s < FETCH_SOURCES; s++) begin
      if (mask[tracked_source_q]) begin
        sources_ahead = sources_ahead + RANK_W'(mask[s] && SOURCE_W'(s) < tracked_source_q);
      end else begin
        sources_ahead = sources_ahead + RANK_W'(mask[s] || SOURCE_W'(s) < tracked_source_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  // The ring order stays a total order, each source mask keeps the sources
  // above the last grant, and the wait so far plus the grants still ahead
  // never exceed the bounds.
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < RING; i++) begin
        for (int j = 0; j < RING; j++) begin
          for (int k = 0; k < RING; k++) begin
            if (precedes[i][j] && precedes[j][k]) assert (precedes[i][k]);
          end
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s + 1 < FETCH_SOURCES; s++) begin
          if (u_code.u_arbiter.source_mask_q[l][s]) assert (u_code.u_arbiter.source_mask_q[l][s+1]);
        end
      end
      if (tracked_req) begin
        assert (int'(lane_wait_q) + int'(lanes_above_tracked) + NUM_LANES * int'(sources_ahead)
                <= LANE_BOUND - 1 + int'(host_grants_q));
        assert (int'(host_grants_q) + int'(host_above_tracked) + int'(sources_ahead) <= FETCH_SOURCES);
      end
      if (!host_req) assert (host_wait_q == '0);
      if (host_req && !u_code.host_busy)
        assert (int'(host_wait_q) + int'(lanes_above_host) <= NUM_LANES);
      if (u_code.host_grant_q) assert (host_req && host_wait_q <= WAIT_W'(NUM_LANES + 1));
      if (u_code.host_ack_q) assert (host_req && host_wait_q <= WAIT_W'(NUM_LANES + 2));
      assert (!(u_code.host_grant_q && u_code.host_ack_q));
    end
  end

endmodule
