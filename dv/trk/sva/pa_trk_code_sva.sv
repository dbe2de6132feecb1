// ============================================================================
// pa_trk_code_sva.sv : code fetch arbiter and read return checks
// ============================================================================

module pa_trk_code_sva
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane fetches
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0]                  lane_req,
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] lane_addr,
    input logic [NUM_LANES-1:0][FETCH_SOURCES-1:0]                  lane_gnt,
    input logic [NUM_LANES-1:0]                                     lane_rvalid,
    input logic [NUM_LANES-1:0][     SOURCE_W-1:0]                  lane_rsource,
    input logic [         31:0]                                     rdata,

    // Host port
    input logic                   host_req,
    input logic                   host_write,
    input logic [CODE_ADDR_W-1:0] host_addr,
    input logic [           31:0] host_wdata,
    input logic                   host_ack,
    input logic                   host_gnt,

    // RAM, accessed in the cycle after the grant
    input logic                   ram_enable,
    input logic                   ram_write,
    input logic [CODE_ADDR_W-1:0] ram_addr,
    input logic [           31:0] ram_wdata
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A lane request is granted within LANE_BOUND cycles of its raise, one
  // more for every host access granted meanwhile, and always within the
  // fetch deadline. PREADY of a host access follows its ack by a cycle, so
  // the ack must come within 63 cycles to keep PREADY low at most 64.
  localparam int LANE_BOUND = NUM_LANES * FETCH_SOURCES;
  localparam int FETCH_DEADLINE = 64;
  localparam int HOST_BOUND = 63;
  localparam int WAIT_W = 8;

  // Cycles since reset, so that no check looks back into reset
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // One access a cycle
  // --------------------------------------------------------------------------
  a_one_grant :
  assert property ($onehot0({host_gnt, lane_gnt}))
  else $error("more than one code RAM grant in a cycle");

  a_access_granted :
  assert property (since_reset_q != '0 |-> ram_enable == $past(host_gnt || |lane_gnt))
  else $error("code RAM access without a grant in the cycle before");

  a_host_requested :
  assert property (host_gnt |-> host_req)
  else $error("host granted without a request");

  a_host_access :
  assert property (host_gnt |=> ram_write == $past(host_write) && ram_addr == $past(host_addr))
  else $error("host grant with the wrong RAM access");

  a_host_wdata :
  assert property (host_gnt && host_write |=> ram_wdata == $past(host_wdata))
  else $error("host write with the wrong RAM data");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    for (genvar s = 0; s < FETCH_SOURCES; s++) begin : g_source
      a_grant_requested :
      assert property (lane_gnt[l][s] |-> lane_req[l][s])
      else $error("lane %0d source %0d granted without a request", l, s);

      a_lane_access :
      assert property (lane_gnt[l][s] |=> !ram_write && ram_addr == $past(lane_addr[l][s]))
      else $error("lane %0d source %0d grant with the wrong RAM access", l, s);

      // Source contract: the address holds until the grant
      a_addr_held :
      assert property (lane_req[l][s] && !lane_gnt[l][s] |=> !lane_req[l][s] || $stable(
          lane_addr[l][s]
      ))
      else $error("lane %0d source %0d address changed before its grant", l, s);
    end

    a_rvalid_latency :
    assert property (since_reset_q >= FETCH_LATENCY |-> lane_rvalid[l] == $past(
        |lane_gnt[l], FETCH_LATENCY
    ))
    else $error("lane %0d rvalid not %0d cycles after its grant", l, FETCH_LATENCY);
  end

  // --------------------------------------------------------------------------
  // Lane waits
  // --------------------------------------------------------------------------
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0][WAIT_W-1:0] lane_wait_q;
  logic [NUM_LANES-1:0][FETCH_SOURCES-1:0][WAIT_W-1:0] host_grants_q;
  logic [NUM_LANES-1:0][SOURCE_W-1:0] source_d1_q;
  logic [NUM_LANES-1:0][SOURCE_W-1:0] source_d2_q;
  logic [NUM_LANES-1:0][SOURCE_W-1:0] granted_source;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      granted_source[l] = '0;
      for (int s = 0; s < FETCH_SOURCES; s++) begin
        if (lane_gnt[l][s]) begin
          granted_source[l] = SOURCE_W'(s);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_wait_q   <= '0;
      host_grants_q <= '0;
      source_d1_q   <= '0;
      source_d2_q   <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < FETCH_SOURCES; s++) begin
          if (lane_req[l][s] && !lane_gnt[l][s]) begin
            lane_wait_q[l][s]   <= lane_wait_q[l][s] + 1'b1;
            host_grants_q[l][s] <= host_grants_q[l][s] + WAIT_W'(host_gnt);
          end else begin
            lane_wait_q[l][s]   <= '0;
            host_grants_q[l][s] <= '0;
          end
        end
      end
      source_d1_q <= granted_source;
      source_d2_q <= source_d1_q;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_wait
    for (genvar s = 0; s < FETCH_SOURCES; s++) begin : g_source
      a_lane_bound :
      assert property (lane_req[l][s] |->
          lane_wait_q[l][s] < WAIT_W'(LANE_BOUND) + host_grants_q[l][s])
      else
        $error(
            "lane %0d source %0d waited %0d cycles with %0d host grants",
            l,
            s,
            lane_wait_q[l][s],
            host_grants_q[l][s]
        );

      a_lane_deadline :
      assert property (lane_req[l][s] |-> lane_wait_q[l][s] < WAIT_W'(FETCH_DEADLINE))
      else $error("lane %0d source %0d missed the fetch deadline", l, s);
    end

    a_rsource :
    assert property (lane_rvalid[l] |-> lane_rsource[l] == source_d2_q[l])
    else $error("lane %0d word returned with the wrong source", l);
  end

  // --------------------------------------------------------------------------
  // Host
  // --------------------------------------------------------------------------
  logic [WAIT_W-1:0] host_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (host_req && !host_ack) begin
      host_wait_q <= host_wait_q + 1'b1;
    end else begin
      host_wait_q <= '0;
    end
  end

  a_host_bound :
  assert property (host_req |-> host_wait_q <= WAIT_W'(HOST_BOUND))
  else $error("host code access waited %0d cycles", host_wait_q);

  a_ack_requested :
  assert property (host_ack |-> host_req)
  else $error("host ack without a request");

  a_ack_latency :
  assert property (since_reset_q >= FETCH_LATENCY |-> host_ack == $past(host_gnt, FETCH_LATENCY))
  else $error("host ack not %0d cycles after its grant", FETCH_LATENCY);

  // Host contract: the access holds until its ack
  a_host_held :
  assert property (host_req && !host_ack |=> host_req && $stable(
      {host_write, host_addr, host_wdata}
  ))
  else $error("host code access changed before its ack");

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  // A shadow of the words that the host has written since reset, kept in
  // grant order, which is the order of the RAM accesses.
  logic [             31:0] shadow         [   CODE_WORDS];
  logic [   CODE_WORDS-1:0] known_q;
  logic [             31:0] expect_q       [FETCH_LATENCY];
  logic [FETCH_LATENCY-1:0] expect_known_q;
  logic                     read_gnt;
  logic [  CODE_ADDR_W-1:0] read_addr;

  always_comb begin
    read_gnt  = host_gnt && !host_write;
    read_addr = host_addr;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < FETCH_SOURCES; s++) begin
        if (lane_gnt[l][s]) begin
          read_gnt  = 1'b1;
          read_addr = lane_addr[l][s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q        <= '0;
      expect_known_q <= '0;
    end else begin
      if (host_gnt && host_write) begin
        known_q[host_addr] <= 1'b1;
        shadow[host_addr]  <= host_wdata;
      end
      expect_q[0]       <= shadow[read_addr];
      expect_known_q[0] <= read_gnt && known_q[read_addr];
      for (int d = 1; d < FETCH_LATENCY; d++) begin
        expect_q[d]       <= expect_q[d-1];
        expect_known_q[d] <= expect_known_q[d-1];
      end
    end
  end

  a_rdata :
  assert property ((|lane_rvalid || (host_ack && !$past(
      host_write, FETCH_LATENCY
  ))) && expect_known_q[FETCH_LATENCY-1] |-> rdata == expect_q[FETCH_LATENCY-1])
  else $error("code word read back differs from the last write");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_host_write_in_burst :
  cover property (host_gnt && host_write && $countones(lane_req) >= NUM_LANES);

  c_every_source_requests :
  cover property (&lane_req);

endmodule

bind pa_trk_code pa_trk_code_sva u_code_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .lane_req    (lane_req),
    .lane_addr   (lane_addr),
    .lane_gnt    (lane_gnt),
    .lane_rvalid (lane_rvalid),
    .lane_rsource(lane_rsource),
    .rdata       (ram_rdata),
    .host_req    (host.req),
    .host_write  (host.write),
    .host_addr   (host.addr),
    .host_wdata  (host.wdata),
    .host_ack    (host.ack),
    .host_gnt    (host_gnt),
    .ram_enable  (ram_enable),
    .ram_write   (write_q),
    .ram_addr    (addr_q),
    .ram_wdata   (host.wdata)
);
