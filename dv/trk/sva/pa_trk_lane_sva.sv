// ============================================================================
// pa_trk_lane_sva.sv : lane handshakes, schedule and channel checks
// ============================================================================

module pa_trk_lane_sva
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,

    // Schedule
    input logic             proc,
    input logic             gap,
    input logic [GAP_W-1:0] gap_cycle,

    // Channel swap
    input logic               load,
    input logic [STATE_W-1:0] state,
    input logic               started,
    input logic               missed,

    // Fetches
    input logic [FETCH_SOURCES-1:0]                  req,
    input logic [FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] addr,
    input logic [FETCH_SOURCES-1:0]                  gnt,
    input logic                                      rvalid,
    input logic [     SOURCE_W-1:0]                  rsource,

    // Dump
    input logic         dump_valid,
    input pa_trk_dump_t dump,
    input logic         take,

    // Lane internals
    input logic                              step,
    input logic              [  COUNT_W-1:0] sample_index,
    input logic              [CHANNEL_W-1:0] channel,
    input pa_trk_chstate_e                   chstate,
    input logic                              interval_end,
    input logic                              wiped_valid,
    input logic                              sums_valid,
    input logic                              lead_adv,
    input logic                              lead_last,
    input logic                              word_end,
    input pa_trk_lane_cfg_t                  cfg,
    input pa_trk_lane_nco_t                  nco_state,
    input pa_trk_lane_comp_t [NUM_COMPS-1:0] comp_state
);

  default clocking cb @(posedge clk);
  endclocking

  // The lane resets from a flop of rst_n, so its registers clear at the end
  // of the cycle after each cycle of rst_n low, and only its outward strobes
  // are held low in the first cycle after a reset. The flops that follow the
  // lane's state clear with the block's reset and the lane's. The checks
  // hold off for both and one cycle more, because the simulator may take
  // the disable condition after the edge that updates the flop.
  logic lane_rst_n;
  logic lane_settled;
  logic lane_reset;
  logic lane_running;

  always_ff @(posedge clk) begin
    lane_rst_n   <= rst_n;
    lane_settled <= lane_rst_n;
  end

  assign lane_reset   = !rst_n || !lane_rst_n;
  assign lane_running = rst_n && lane_rst_n && lane_settled;

  default disable iff (!lane_running);

  a_lane_reset :
  assert property (disable iff (!rst_n) unit_rst_n == lane_rst_n)
  else $error("lane reset is not rst_n one cycle late");

  // The other units run in the lane's last reset cycle, so nothing that
  // they act on may be up while the lane is in reset. The check starts from
  // the cycle after a cycle of rst_n low, because the registers are random
  // before the first reset.
  a_strobes_in_reset :
  assert property (disable iff (1'b0) !rst_n |=>
      !unit_rst_n && !dump_valid && req == '0 && !started && !missed)
  else $error("lane strobe up while the lane is in reset");

  // Cycles after the last processing cycle by which the pipeline is empty
  localparam int DRAIN_CYCLES = 3;

  logic fetch_close;

  assign fetch_close = gap && gap_cycle == '0;

  // --------------------------------------------------------------------------
  // Dump register
  // --------------------------------------------------------------------------
  a_dump_hold :
  assert property (dump_valid && !take |=> dump_valid && $stable(dump))
  else $error("dump changed or dropped before the combiner took it");

  a_take_valid :
  assert property (take |-> dump_valid)
  else $error("combiner took an empty dump register");

  // The register fills from the interval end on, so it must be free then
  a_dump_free :
  assert property (interval_end |-> !dump_valid || take)
  else $error("interval ended while the dump register was still full");

  a_dump_sums :
  assert property (sums_valid |-> $past(interval_end, 2) && !dump_valid)
  else $error("final sums without an interval end two cycles before");

  // --------------------------------------------------------------------------
  // Fetches
  // --------------------------------------------------------------------------
  // Requests are dropped only at gap cycle 0, and none is raised again
  // until the next channel has been loaded.
  logic closed_q;

  always_ff @(posedge clk) begin
    if (lane_reset) begin
      closed_q <= 1'b1;
    end else if (load) begin
      closed_q <= 1'b0;
    end else if (fetch_close) begin
      closed_q <= 1'b1;
    end
  end

  for (genvar s = 0; s < FETCH_SOURCES; s++) begin : g_source
    a_req_hold :
    assert property (req[s] && !gnt[s] && !fetch_close |=> req[s] && $stable(addr[s]))
    else $error("fetch request of source %0d withdrawn or changed before its grant", s);

    a_gnt_req :
    assert property (gnt[s] |-> req[s])
    else $error("grant of source %0d without a request", s);

    a_return :
    assert property (gnt[s] |-> ##FETCH_LATENCY rvalid && rsource == SOURCE_W'(s))
    else $error("word of source %0d not returned %0d cycles after its grant", s, FETCH_LATENCY);
  end

  a_closed :
  assert property (closed_q |-> req == '0)
  else $error("fetch request between gap cycle 0 and the load");

  // A word returns only for a grant of its source since the block's reset
  logic [FETCH_LATENCY-1:0][FETCH_SOURCES-1:0] granted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      granted_q[0] <= gnt;
      for (int d = 1; d < FETCH_LATENCY; d++) begin
        granted_q[d] <= granted_q[d-1];
      end
    end
  end

  a_return_granted :
  assert property (rvalid |-> granted_q[FETCH_LATENCY-1][rsource])
  else $error("returned word that was not granted");

  // --------------------------------------------------------------------------
  // Gap
  // --------------------------------------------------------------------------
  a_load_in_gap :
  assert property (load |-> gap && !proc)
  else $error("channel loaded outside a gap");

  a_step_in_processing :
  assert property (step |-> $past(proc))
  else $error("lane stepped on a cycle without a sample");

  a_no_gap_accumulation :
  assert property (gap && gap_cycle >= GAP_W'(DRAIN_CYCLES) |-> !wiped_valid && !step)
  else $error("accumulation in the gap after the drain");

  a_drained :
  assert property (gap && gap_cycle == GAP_W'(GAP_WRITE) |->
      !interval_end && !sums_valid && !wiped_valid)
  else $error("pipeline not drained at the write-back");

  // The state is written back from gap cycle GAP_WRITE and must hold until
  // the lane loads its next channel.
  logic hold_q;

  always_ff @(posedge clk) begin
    if (lane_reset) begin
      hold_q <= 1'b0;
    end else if (load) begin
      hold_q <= 1'b0;
    end else if (gap && gap_cycle == GAP_W'(GAP_WRITE)) begin
      hold_q <= 1'b1;
    end
  end

  a_state_stable :
  assert property (hold_q |-> $stable(state))
  else $error("channel state changed between the write-back and the load");

  // --------------------------------------------------------------------------
  // Samples of a running channel
  // --------------------------------------------------------------------------
  // Every processing cycle of a running channel steps it, and its samples
  // follow one another across slots and blocks.
  logic [NUM_SLOTS-1:0]              seen_q;
  logic [NUM_SLOTS-1:0][COUNT_W-1:0] next_sample_q;
  logic [   SLOT_W-1:0]              slot;

  assign slot = channel[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (lane_reset) begin
      seen_q        <= '0;
      next_sample_q <= '0;
    end else if (step) begin
      seen_q[slot]        <= 1'b1;
      next_sample_q[slot] <= sample_index + COUNT_W'(1'b1);
    end
  end

  a_every_sample :
  assert property ($past(proc) && chstate == CH_RUNNING |-> step)
  else $error("running channel skipped a sample");

  a_sample_order :
  assert property (step && chstate == CH_RUNNING && seen_q[slot] |->
      sample_index == next_sample_q[slot])
  else $error("running channel took sample %0d out of order", sample_index);

  a_step_state :
  assert property (step |-> chstate == CH_RUNNING || chstate == CH_ARMED)
  else $error("step of a channel that is neither armed nor running");

  // --------------------------------------------------------------------------
  // Chip supply
  // --------------------------------------------------------------------------
  a_primed :
  assert property (step && chstate == CH_ARMED |-> nco_state.prime == PRIME_W'(PRIME_STEPS))
  else $error("channel started before its first chips were ready");

  for (genvar c = 0; c < NUM_COMPS; c++) begin : g_comp
    a_word_ready :
    assert property (lead_adv && cfg.enable[c] && cfg.code[c].memory && word_end && !lead_last
        |-> comp_state[c].next_valid)
    else $error("component %0d entered a code word that had not arrived", c);

    a_first_ready :
    assert property (lead_adv && cfg.enable[c] && cfg.code[c].memory |-> comp_state[c].first_valid)
    else $error("component %0d stepped without its first code word", c);

    a_secondary_ready :
    assert property (lead_adv && cfg.enable[c] && cfg.code[c].sec_len != '0 && lead_last
        |-> comp_state[c].sec_next_valid)
    else $error("component %0d began an epoch without its secondary chip", c);
  end

  // --------------------------------------------------------------------------
  // Intervals
  // --------------------------------------------------------------------------
  // An interval lasts at least 8,184 samples, so a channel ends at most one
  // interval in a slot.
  logic ended_q;

  always_ff @(posedge clk) begin
    if (lane_reset) begin
      ended_q <= 1'b0;
    end else if (load) begin
      ended_q <= 1'b0;
    end else if (interval_end) begin
      ended_q <= 1'b1;
    end
  end

  a_one_end_per_slot :
  assert property (interval_end |-> !ended_q)
  else $error("two interval ends in one slot");

  c_interval_end :
  cover property (interval_end);

  c_fetch_dropped :
  cover property (fetch_close && |(req & ~gnt));

  c_dump_at_load :
  cover property (dump_valid && load);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_sample_count_wrap :
  cover property (step && sample_index == '1);

  c_sequence_wrap :
  cover property (dump_valid && take && dump.seq == '1);

  c_saturated_dump :
  cover property (dump_valid && take && dump.acc_sat);

endmodule

bind pa_trk_lane pa_trk_lane_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .unit_rst_n  (lane_rst_n),
    .proc        (sched.proc),
    .gap         (sched.gap),
    .gap_cycle   (sched.gap_cycle),
    .load        (chan.load),
    .state       (chan.state),
    .started     (chan.started),
    .missed      (chan.missed),
    .req         (fetch.req),
    .addr        (fetch.addr),
    .gnt         (fetch.gnt),
    .rvalid      (fetch.rvalid),
    .rsource     (fetch.rsource),
    .dump_valid  (dump.valid),
    .dump        (dump.dump),
    .take        (dump.take),
    .step        (step),
    .sample_index(sample_index),
    .channel     (channel),
    .chstate     (chstate),
    .interval_end(interval_end),
    .wiped_valid (wiped_valid),
    .sums_valid  (sums_valid),
    .lead_adv    (lead_adv),
    .lead_last   (lead_last),
    .word_end    (word_end),
    .cfg         (cfg),
    .nco_state   (nco_state),
    .comp_state  (comp_state)
);
