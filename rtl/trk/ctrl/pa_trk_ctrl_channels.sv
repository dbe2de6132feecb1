// ============================================================================
// pa_trk_ctrl_channels.sv : channel states and command checks
// ============================================================================

module pa_trk_ctrl_channels
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample counter and finished blocks
    input logic [COUNT_W-1:0] count,
    input logic               done,
    input logic [STAMP_W-1:0] done_stamp,

    // Channel of a transfer in its setup cycle
    input logic                 lookup,
    input logic [CHANNEL_W-1:0] lookup_channel,

    // Command from the bus, checked in its completion cycle
    input  logic                          command_valid,
    input  pa_trk_cmd_e                   command,
    input  logic          [CHANNEL_W-1:0] command_channel,
    input  logic                          config_error,
    input  logic                          range_error,
    input  pa_trk_words_t                 command_words,
    output pa_trk_error_e                 command_error,

    // Accepted command to the group memories
    output logic                           cmd_valid,
    output pa_trk_cmd_e                    cmd,
    output logic          [   GROUP_W-1:0] cmd_group,
    output logic          [GROUP_CH_W-1:0] cmd_channel,
    output logic          [   STAMP_W-1:0] cmd_stamp,
    output pa_trk_words_t                  cmd_words,

    // Events from the group memories
    input logic [NUM_GROUPS-1:0]                 event_valid,
    input logic [NUM_GROUPS-1:0][GROUP_CH_W-1:0] event_channel,
    input logic [NUM_GROUPS-1:0]                 event_started,
    input logic [NUM_GROUPS-1:0]                 event_missed,

    // State masks
    output logic [NUM_CHANNELS-1:0] idle,
    output logic [NUM_CHANNELS-1:0] armed,
    output logic [NUM_CHANNELS-1:0] running,
    output logic [NUM_CHANNELS-1:0] stopping,
    output logic [NUM_CHANNELS-1:0] missed,
    output logic [NUM_CHANNELS-1:0] free_next,
    output logic                    missed_raise
);

  localparam int AGE_W = 2;
  localparam int INDEX_RANGE = 2 ** CHANNEL_W;
  localparam logic [AGE_W-1:0] AGE_CLEAR = '1;

  // --------------------------------------------------------------------------
  // Filling block
  // --------------------------------------------------------------------------
  // The count steps by one at most, so its block bit toggles exactly when a
  // new block starts filling.
  logic [STAMP_W-1:0] stamp;
  logic               block_bit_q;
  logic               new_block;

  assign stamp     = count[PAIR_W+:STAMP_W];
  assign new_block = count[PAIR_W] != block_bit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_bit_q <= 1'b0;
    end else begin
      block_bit_q <= count[PAIR_W];
    end
  end

  // --------------------------------------------------------------------------
  // Channel registers
  // --------------------------------------------------------------------------
  pa_trk_chstate_e [NUM_CHANNELS-1:0]              state_q;
  pa_trk_chstate_e [NUM_CHANNELS-1:0]              state_d;
  logic            [NUM_CHANNELS-1:0][STAMP_W-1:0] stop_stamp_q;
  logic            [NUM_CHANNELS-1:0][  AGE_W-1:0] age_q;
  logic            [NUM_CHANNELS-1:0][  AGE_W-1:0] age;
  logic            [NUM_CHANNELS-1:0]              to_missed;

  // Commit age in the current cycle, counted in filling blocks and held at 3
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      age[c] = age_q[c] + AGE_W'(new_block && age_q[c] != AGE_CLEAR);
    end
  end

  // --------------------------------------------------------------------------
  // Settled transitions
  // --------------------------------------------------------------------------
  // Events and finished blocks move only channels that no command can reach
  // in that state, and a command of the cycle wins over them.
  pa_trk_chstate_e [NUM_CHANNELS-1:0] settled;
  logic            [NUM_CHANNELS-1:0] settled_missed;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic reported;
      int   group;

      group = c / GROUP_CHANNELS;
      reported = event_valid[group] && event_channel[group] == GROUP_CH_W'(c % GROUP_CHANNELS);

      settled[c] = state_q[c];
      settled_missed[c] = 1'b0;
      if (reported && state_q[c] == CH_ARMED && event_started[group]) begin
        settled[c] = CH_RUNNING;
      end else if (reported && state_q[c] == CH_ARMED && event_missed[group]) begin
        settled[c]        = CH_MISSED;
        settled_missed[c] = 1'b1;
      end else if (done && state_q[c] == CH_STOPPING &&
                   done_stamp == stop_stamp_q[c] + STAMP_W'(1)) begin
        settled[c] = CH_IDLE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Channel lookup
  // --------------------------------------------------------------------------
  // The channel of a command is looked up in its setup cycle. No transfer
  // completes in a setup cycle, so the settled state and age there are the
  // state and stored age of the next cycle, where a STOP or COMMIT completes.
  // A START that finds its channel free keeps it free until it completes,
  // because only a START leaves IDLE or MISSED. free_next is the same
  // settled view, for the setup cycle of a configuration access.
  logic [INDEX_RANGE-1:0]            startable_next;
  logic [INDEX_RANGE-1:0]            active_next;
  logic [INDEX_RANGE-1:0][AGE_W-1:0] age_next;
  logic                              lookup_in_range_q;
  logic                              lookup_startable_q;
  logic                              lookup_active_q;
  logic [      AGE_W-1:0]            lookup_age_q;

  always_comb begin
    startable_next = '0;
    active_next    = '0;
    age_next       = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      startable_next[c] = settled[c] == CH_IDLE || settled[c] == CH_MISSED;
      active_next[c]    = settled[c] == CH_ARMED || settled[c] == CH_RUNNING;
      age_next[c]       = age[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_in_range_q  <= 1'b0;
      lookup_startable_q <= 1'b0;
      lookup_active_q    <= 1'b0;
      lookup_age_q       <= AGE_CLEAR;
    end else if (lookup) begin
      lookup_in_range_q  <= lookup_channel < CHANNEL_W'(NUM_CHANNELS);
      lookup_startable_q <= startable_next[lookup_channel];
      lookup_active_q    <= active_next[lookup_channel];
      lookup_age_q       <= age_next[lookup_channel];
    end
  end

  // --------------------------------------------------------------------------
  // Command checks
  // --------------------------------------------------------------------------
  logic [AGE_W-1:0] command_age;
  logic             busy;
  logic             accepted;

  assign command_age = lookup_age_q + AGE_W'(new_block && lookup_age_q != AGE_CLEAR);
  assign busy        = command_age == AGE_W'(1) || command_age == AGE_W'(2);

  always_comb begin
    command_error = ERR_NONE;
    if (!lookup_in_range_q) begin
      command_error = ERR_CHANNEL;
    end else begin
      case (command)
        CMD_START: begin
          if (!lookup_startable_q) command_error = ERR_STATE;
          else if (config_error) command_error = ERR_CONFIG;
        end
        CMD_STOP: begin
          if (!lookup_active_q) command_error = ERR_STATE;
        end
        CMD_COMMIT: begin
          if (!lookup_active_q) command_error = ERR_STATE;
          else if (range_error) command_error = ERR_RANGE;
          else if (busy) command_error = ERR_BUSY;
        end
        default: command_error = ERR_STATE;
      endcase
    end
  end

  assign accepted = command_valid && command_error == ERR_NONE;

  // --------------------------------------------------------------------------
  // State transitions
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic commanded;

      commanded    = accepted && command_channel == CHANNEL_W'(c);
      state_d[c]   = settled[c];
      to_missed[c] = settled_missed[c] && !(commanded && command != CMD_COMMIT);
      if (commanded && command == CMD_START) begin
        state_d[c] = CH_ARMED;
      end else if (commanded && command == CMD_STOP) begin
        state_d[c] = CH_STOPPING;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_stamp_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        state_q[c] <= CH_IDLE;
        age_q[c]   <= AGE_CLEAR;
      end
    end else begin
      state_q <= state_d;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        age_q[c] <= age[c];
        if (accepted && command_channel == CHANNEL_W'(c)) begin
          case (command)
            CMD_START:  age_q[c] <= AGE_CLEAR;
            CMD_STOP:   stop_stamp_q[c] <= stamp;
            CMD_COMMIT: age_q[c] <= '0;
            default:    ;
          endcase
        end
      end
    end
  end

  assign missed_raise = |to_missed;

  // --------------------------------------------------------------------------
  // Masks
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      idle[c]     = state_q[c] == CH_IDLE;
      armed[c]    = state_q[c] == CH_ARMED;
      running[c]  = state_q[c] == CH_RUNNING;
      stopping[c] = state_q[c] == CH_STOPPING;
      missed[c]   = state_q[c] == CH_MISSED;
    end
  end

  assign free_next = startable_next[NUM_CHANNELS-1:0];

  // --------------------------------------------------------------------------
  // Commands to the group memories
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid   <= 1'b0;
      cmd         <= CMD_START;
      cmd_group   <= '0;
      cmd_channel <= '0;
      cmd_stamp   <= '0;
      cmd_words   <= '0;
    end else begin
      cmd_valid <= accepted;
      if (accepted) begin
        cmd         <= command;
        cmd_group   <= command_channel[CHANNEL_W-1:GROUP_CH_W];
        cmd_channel <= command_channel[GROUP_CH_W-1:0];
        cmd_stamp   <= stamp;
        cmd_words   <= command_words;
      end
    end
  end

endmodule
