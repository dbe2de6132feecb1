// ============================================================================
// pa_trk_ctrl_sva.sv : bus, channel state and interrupt checks
// ============================================================================

module pa_trk_ctrl_sva
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,

    // Transfer class, from the captured address
    input logic write,
    input logic code_access,
    input logic cfg_access,
    input logic head_access,

    // Group memory and code RAM requests
    input logic [NUM_GROUPS-1:0] cfg_req,
    input logic [NUM_GROUPS-1:0] cfg_ack,
    input logic [GROUP_CH_W-1:0] cfg_channel,
    input logic [CFG_WORD_W-1:0] cfg_word,
    input logic [          31:0] cfg_wdata,
    input logic                  cfg_write,
    input logic                  cfg_fetch,
    input logic                  code_req,
    input logic                  code_ack,

    // Setup cycles and channel lookups
    input logic capture,
    input logic lookup_in_range,
    input logic lookup_startable,
    input logic lookup_active,

    // Commands and channel states
    input logic                           command_valid,
    input logic                           command_done,
    input logic                           command_accepted,
    input logic        [   CHANNEL_W-1:0] command_channel,
    input pa_trk_cmd_e                    command,
    input logic        [     COUNT_W-1:0] count,
    input logic        [  NUM_GROUPS-1:0] cmd_valid,
    input logic        [     STAMP_W-1:0] cmd_stamp,
    input logic        [NUM_CHANNELS-1:0] idle,
    input logic        [NUM_CHANNELS-1:0] armed,
    input logic        [NUM_CHANNELS-1:0] running,
    input logic        [NUM_CHANNELS-1:0] stopping,
    input logic        [NUM_CHANNELS-1:0] missed,

    // Schedule and the configuration fetched for a START
    input logic [BLOCK_W-1:0] block,
    input logic               done,
    input logic [BLOCK_W-1:0] done_block,
    input logic [COUNT_W-1:0] fetched_start,

    // Record FIFO
    input logic                    pop,
    input logic                    head_valid,
    input logic [NUM_CHANNELS-1:0] lost_clear,
    input logic                    lost_write,

    // Interrupt
    input logic [REC_COUNT_W-1:0] record_count,
    input logic [REC_COUNT_W-1:0] threshold,
    input logic [IRQ_SOURCES-1:0] raise,
    input logic [IRQ_SOURCES-1:0] status_clear,
    input logic [IRQ_SOURCES-1:0] irq_status,
    input logic [IRQ_SOURCES-1:0] irq_enable,
    input logic                   irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // APB4 completer
  // --------------------------------------------------------------------------
  localparam int WAIT_W = 8;
  localparam int CFG_WAITS = 16;
  localparam int CODE_WAITS = 64;
  localparam int HEAD_WAITS = 4;

  logic [WAIT_W-1:0] waits_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) begin
      waits_q <= '0;
    end else begin
      waits_q <= waits_q + 1'b1;
    end
  end

  a_ready_in_access :
  assert property (pready |-> psel && penable);
  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !pready && !pslverr);

  a_register_write_waits :
  assert property (pready && write && !code_access && !cfg_access && !head_access |->
                   waits_q == '0);
  a_register_read_waits :
  assert property (pready && !write && !code_access && !cfg_access && !head_access |->
                   waits_q == WAIT_W'(1));
  a_head_waits :
  assert property (pready && head_access |-> waits_q <= WAIT_W'(HEAD_WAITS));
  a_cfg_waits :
  assert property (pready && cfg_access |-> waits_q <= WAIT_W'(CFG_WAITS));
  a_code_waits :
  assert property (pready && code_access |-> waits_q <= WAIT_W'(CODE_WAITS));

  // --------------------------------------------------------------------------
  // Group memory and code RAM requests
  // --------------------------------------------------------------------------
  a_cfg_one_group :
  assert property ($onehot0(cfg_req));
  a_cfg_ack_requested :
  assert property ((cfg_ack & ~cfg_req) == '0);
  a_cfg_held :
  assert property (|(cfg_req & ~cfg_ack) |=> $stable(
      cfg_req
  ) && $stable(
      cfg_channel
  ) && $stable(
      cfg_word
  ) && $stable(
      cfg_wdata
  ) && $stable(
      cfg_write
  ) && $stable(
      cfg_fetch
  ));
  a_cfg_released :
  assert property (|(cfg_req & cfg_ack) |=> cfg_req == '0);
  a_cfg_not_both :
  assert property (|cfg_req |-> !(cfg_write && cfg_fetch));

  a_code_ack_requested :
  assert property (code_ack |-> code_req);
  a_code_held :
  assert property (code_req && !code_ack |=> code_req);
  a_code_released :
  assert property (code_req && code_ack |=> !code_req);

  // --------------------------------------------------------------------------
  // Channel states
  // --------------------------------------------------------------------------
  // Accepted commands of the previous cycle, by channel
  logic [NUM_CHANNELS-1:0] started_q;
  logic [NUM_CHANNELS-1:0] stopped_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      started_q[c] <= command_accepted && command == CMD_START && command_channel == CHANNEL_W'(c);
      stopped_q[c] <= command_accepted && command == CMD_STOP && command_channel == CHANNEL_W'(c);
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_one_state :
    assert property ($onehot({idle[c], armed[c], running[c], stopping[c], missed[c]}));

    a_idle_next :
    assert property (idle[c] |=> idle[c] || armed[c]);
    a_armed_next :
    assert property (armed[c] |=> armed[c] || running[c] || missed[c] || stopping[c]);
    a_running_next :
    assert property (running[c] |=> running[c] || stopping[c]);
    a_stopping_next :
    assert property (stopping[c] |=> stopping[c] || idle[c]);
    a_missed_next :
    assert property (missed[c] |=> missed[c] || armed[c]);

    a_armed_by_start :
    assert property ($rose(armed[c]) |-> started_q[c]);
    a_stopping_by_stop :
    assert property ($rose(stopping[c]) |-> stopped_q[c]);
    a_start_arms :
    assert property (started_q[c] |-> armed[c]);
    a_stop_stops :
    assert property (stopped_q[c] |-> stopping[c]);
  end

  a_accepted_completes :
  assert property (command_accepted |-> command_done);

  // The command checks read the channel as it was looked up in the setup
  // cycle, which holds only if no transfer completes in a setup cycle.
  a_setup_not_complete :
  assert property (capture |-> !pready);

  a_lookup_channel :
  assert property (command_valid |->
                   lookup_in_range == (command_channel < CHANNEL_W'(NUM_CHANNELS)));

  a_lookup_current :
  assert property (command_valid && command_channel < CHANNEL_W'(NUM_CHANNELS) |->
                   lookup_startable == (idle[command_channel] || missed[command_channel]) &&
                   lookup_active == (armed[command_channel] || running[command_channel]));

  // Commands reach one group in the next cycle with the block filling in
  // their completion cycle
  a_cmd_one_group :
  assert property ($onehot0(cmd_valid));
  a_cmd_follows :
  assert property (|cmd_valid == $past(command_accepted));
  a_cmd_stamp :
  assert property (|cmd_valid |-> cmd_stamp == $past(count[PAIR_W+:STAMP_W]));

  // --------------------------------------------------------------------------
  // Command stamps
  // --------------------------------------------------------------------------
  // Stamps are kept here as whole block numbers, so that the checks hold
  // across the wrap of the 4-bit stamp. A START's sample is taken from its
  // configuration fetch, which completes before the START does.
  function automatic logic window_missed(input logic [COUNT_W-1:0] start_sample,
                                         input logic [BLOCK_W-1:0] stamp);
    logic [COUNT_W-1:0] offset;
    offset = start_sample - {stamp + BLOCK_W'(2), PAIR_W'(0)};
    return offset[COUNT_W-1];
  endfunction

  logic [COUNT_W-1:0] fetched_start_q;
  logic [BLOCK_W-1:0] block_q;

  always_ff @(posedge clk) begin
    block_q <= block;
    if (|(cfg_req & cfg_ack) && cfg_fetch) begin
      fetched_start_q <= fetched_start;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_stamp
    logic [BLOCK_W-1:0] start_block;
    logic [COUNT_W-1:0] start_sample;
    logic [BLOCK_W-1:0] stop_block;
    logic               stop_done;
    logic               start_missed;
    logic               was_missed;
    logic               was_running;

    always_ff @(posedge clk) begin
      was_missed  <= missed[c];
      was_running <= running[c];
      if (command_accepted && command_channel == CHANNEL_W'(c)) begin
        if (command == CMD_START) begin
          start_block  <= count[COUNT_W-1:PAIR_W];
          start_sample <= fetched_start_q;
        end
        if (command == CMD_STOP) begin
          stop_block <= count[COUNT_W-1:PAIR_W];
        end
      end
    end

    assign stop_done    = done && done_block == stop_block + 1'b1;
    assign start_missed = window_missed(start_sample, start_block);

    // A START stamped k misses when its sample lies before block k + 2 or
    // 2^31 samples or more after the first sample of that block, and the lane
    // finds that in block k + 1.
    a_missed_window :
    assert property (missed[c] && !was_missed |-> start_missed && block_q == start_block + 1'b1)
    else $error("channel %0d missed a start inside its window or outside block k + 1", c);

    a_running_window :
    assert property (running[c] && !was_running |-> !start_missed &&
        block_q == start_sample[COUNT_W-1:PAIR_W])
    else $error("channel %0d ran from a start outside its window or block", c);

    // A STOP stamped k holds STOPPING until block k + 1 has been processed.
    a_stopping_end :
    assert property (stopping[c] && stop_done |=> idle[c])
    else $error("channel %0d still STOPPING after block k + 1", c);

    a_stopping_held :
    assert property (stopping[c] && !stop_done |=> stopping[c])
    else $error("channel %0d left STOPPING before block k + 1 was processed", c);
  end

  // --------------------------------------------------------------------------
  // Record FIFO
  // --------------------------------------------------------------------------
  a_pop_with_head :
  assert property (pop |-> head_valid);
  a_lost_clear_written :
  assert property (lost_clear != '0 |-> lost_write);

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  a_irq :
  assert property (irq == |(irq_status & irq_enable));
  a_records :
  assert property (irq_status[IRQ_RECORDS] == (record_count != '0 && record_count >= threshold));

  for (genvar s = 0; s < IRQ_SOURCES; s++) begin : g_source
    if (s != IRQ_RECORDS) begin : g_sticky
      a_raised :
      assert property (raise[s] |=> irq_status[s]);
      a_kept :
      assert property (irq_status[s] && !status_clear[s] |=> irq_status[s]);
      a_cleared :
      assert property (status_clear[s] && !raise[s] |=> !irq_status[s]);
      a_set_by_source :
      assert property ($rose(irq_status[s]) |-> $past(raise[s]));
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_start_while_stopping :
  cover property (command_valid && command == CMD_START &&
                  command_channel < CHANNEL_W'(NUM_CHANNELS) && stopping[command_channel]);

endmodule

bind pa_trk_ctrl pa_trk_ctrl_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .write(write_q),
    .code_access(target_q == TARGET_CODE),
    .cfg_access(target_q == TARGET_CHANNEL || target_q == TARGET_START),
    .head_access(target_q == TARGET_RECORD || target_q == TARGET_POP),
    .cfg_req({cfgs[2].req, cfgs[1].req, cfgs[0].req}),
    .cfg_ack({cfgs[2].ack, cfgs[1].ack, cfgs[0].ack}),
    .cfg_channel(cfg_channel_q),
    .cfg_word(cfg_word_q),
    .cfg_wdata(cfg_wdata_q),
    .cfg_write(cfg_write_q),
    .cfg_fetch(cfg_fetch_q),
    .code_req(code.req),
    .code_ack(code.ack),
    .capture(capture),
    .lookup_in_range(u_channels.lookup_in_range_q),
    .lookup_startable(u_channels.lookup_startable_q),
    .lookup_active(u_channels.lookup_active_q),
    .command_valid(command_valid),
    .command_done(write_done),
    .command_accepted(command_valid && command_error == ERR_NONE),
    .command_channel(command_channel),
    .command(command),
    .count(sched.count),
    .cmd_valid({cfgs[2].cmd_valid, cfgs[1].cmd_valid, cfgs[0].cmd_valid}),
    .cmd_stamp(cmd_stamp),
    .idle(idle),
    .armed(armed),
    .running(running),
    .stopping(stopping),
    .missed(missed),
    .block(sched.block),
    .done(sched.done),
    .done_block(sched.done_block),
    .fetched_start(fetched.start_sample),
    .pop(head.pop),
    .head_valid(head.head_valid),
    .lost_clear(head.lost_clear),
    .lost_write(write_done && target_q == TARGET_LOST),
    .record_count(head.count),
    .threshold(threshold),
    .raise({refusal, sched.rate_error, missed_raise, head.overflow, 1'b0}),
    .status_clear((write_done && target_q == TARGET_IRQ_STATUS) ? wdata_q[IRQ_SOURCES-1:0] : '0),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq)
);
