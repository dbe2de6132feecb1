// ============================================================================
// pa_trk_code_arbiter.sv : two-level arbiter of lanes, sources and host
// ============================================================================

// A ring of the twelve lanes and the host picks one requester a cycle, and
// each lane's own round-robin of four sources picks its offer in parallel,
// so the grant path is a four-input OR, a 13-way pick and an AND rather than
// a 49-way pick.
module pa_trk_code_arbiter
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] lane_req,
    input logic                                    host_req,
    input logic                                    host_busy,

    // Grants
    output logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] lane_offer,
    output logic [NUM_LANES-1:0]                    lane_win,
    output logic                                    host_win,
    output logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] lane_gnt,
    output logic                                    host_gnt,
    output logic [ SOURCE_W-1:0]                    gnt_source
);

  localparam int RING = NUM_LANES + 1;
  localparam int HOST = NUM_LANES;

  // --------------------------------------------------------------------------
  // Source offers
  // --------------------------------------------------------------------------
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] source_mask_q;
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] source_above;
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] source_pick;
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0] offer;
  logic [NUM_LANES-1:0]                    lane_any;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_any[l]     = |lane_req[l];
      source_above[l] = lane_req[l] & source_mask_q[l];
      source_pick[l]  = |source_above[l] ? source_above[l] : lane_req[l];
      offer[l]        = source_pick[l] & (~source_pick[l] + FETCH_SOURCES'(1));
    end
  end

  // --------------------------------------------------------------------------
  // Ring of lanes and host
  // --------------------------------------------------------------------------
  // The ring is kept as a priority matrix in which the member granted last
  // drops below every other, so a waiting member is passed by each of the
  // others at most once, as in a round-robin, in a few gate levels. Bit
  // pair(i, j) of the order, for i below j, is set while i goes before j.
  localparam int PAIRS = RING * (RING - 1) / 2;

  function automatic int pair(input int first, input int second);
    return first * RING - first * (first + 1) / 2 + second - first - 1;
  endfunction

  logic [PAIRS-1:0] order_q;
  logic [ RING-1:0] ring_req;
  logic [ RING-1:0] ring_winner;
  logic [ RING-1:0] ring_blocked;

  assign ring_req = {host_req && !host_busy, lane_any};

  always_comb begin
    ring_blocked = '0;
    for (int i = 0; i < RING; i++) begin
      for (int j = 0; j < RING; j++) begin
        if (j < i) begin
          ring_blocked[i] = ring_blocked[i] | (ring_req[j] && order_q[pair(j, i)]);
        end else if (j > i) begin
          ring_blocked[i] = ring_blocked[i] | (ring_req[j] && !order_q[pair(i, j)]);
        end
      end
    end
    ring_winner = ring_req & ~ring_blocked;
  end

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  // Nothing is granted in a reset cycle, whatever the state before it. The
  // reset gates the grants alone, and the address select and the source
  // number take the ungated winners, to keep the reset off those paths.
  always_comb begin
    gnt_source = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_gnt[l] = (rst_n && ring_winner[l]) ? offer[l] : '0;
      for (int s = 0; s < FETCH_SOURCES; s++) begin
        if (ring_winner[l] && offer[l][s]) begin
          gnt_source = gnt_source | s[SOURCE_W-1:0];
        end
      end
    end
  end

  assign host_gnt   = rst_n && ring_winner[HOST];
  assign host_win   = ring_winner[HOST];
  assign lane_win   = ring_winner[NUM_LANES-1:0];
  assign lane_offer = offer;

  // --------------------------------------------------------------------------
  // Ring state
  // --------------------------------------------------------------------------
  // A source mask marks the sources after the last one granted. The order
  // starts with the lanes in number order and the host last.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_mask_q <= '1;
      order_q       <= '1;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (ring_winner[l]) begin
          source_mask_q[l] <= ~((offer[l] << 1) - FETCH_SOURCES'(1));
        end
      end
      for (int i = 0; i < RING; i++) begin
        for (int j = i + 1; j < RING; j++) begin
          if (ring_winner[i]) begin
            order_q[pair(i, j)] <= 1'b0;
          end else if (ring_winner[j]) begin
            order_q[pair(i, j)] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
