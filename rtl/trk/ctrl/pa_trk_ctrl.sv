// ============================================================================
// pa_trk_ctrl.sv : tracker register file, commands and interrupt
// ============================================================================

module pa_trk_ctrl
  import pa_trk_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           pa_apb_if.completer     apb,
           pa_trk_sched_if.ctrl    sched,
           pa_trk_cfg_if.ctrl      cfgs  [NUM_GROUPS],
           pa_trk_hostcode_if.host code,
           pa_trk_head_if.ctrl     head,
           pa_trk_family_if.ctrl   family,
    output logic                   irq
);

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  typedef enum logic [4:0] {
    TARGET_NONE         = 5'd0,
    TARGET_ID           = 5'd1,
    TARGET_START        = 5'd2,
    TARGET_STOP         = 5'd3,
    TARGET_COMMIT       = 5'd4,
    TARGET_POP          = 5'd5,
    TARGET_STATUS       = 5'd6,
    TARGET_SAMPLE_COUNT = 5'd7,
    TARGET_THRESHOLD    = 5'd8,
    TARGET_IRQ_ENABLE   = 5'd9,
    TARGET_IRQ_STATUS   = 5'd10,
    TARGET_ERROR        = 5'd11,
    TARGET_STAGE_CARR   = 5'd12,
    TARGET_STAGE_RATE   = 5'd13,
    TARGET_STAGE_CTRL   = 5'd14,
    TARGET_MASK         = 5'd15,
    TARGET_LOST         = 5'd16,
    TARGET_FAMILY       = 5'd17,
    TARGET_RECORD       = 5'd18,
    TARGET_CHANNEL      = 5'd19,
    TARGET_CODE         = 5'd20
  } target_e;

  localparam int INDEX_W = CODE_ADDR_W;
  localparam int WINDOW_W = 4;
  localparam int WORD_ADDR_W = ADDR_W - 2;
  localparam int MASK_WORDS = 10;
  localparam int GROUP_RANGE = 2 ** GROUP_W;
  localparam int CHANNEL_RANGE = 2 ** CHANNEL_W;
  localparam logic [31:0] STAGE_CTRL_MASK = 32'h000F_1F3F;

  localparam logic [WINDOW_W-1:0] LOST_WORD = REG_LOST[WINDOW_W+1:2];

  target_e                   decode_target;
  logic    [    INDEX_W-1:0] decode_index;
  logic    [WORD_ADDR_W-1:0] word_address;
  logic    [   WINDOW_W-1:0] window_word;
  logic    [  CHANNEL_W-1:0] channel_field;

  assign word_address  = apb.paddr[ADDR_W-1:2];
  assign window_word   = apb.paddr[WINDOW_W+1:2];
  assign channel_field = apb.paddr[CFG_WORD_W+2+:CHANNEL_W];

  always_comb begin
    decode_target = TARGET_NONE;
    decode_index  = '0;

    case (word_address)
      REG_ID[ADDR_W-1:2]:           decode_target = TARGET_ID;
      REG_START[ADDR_W-1:2]:        decode_target = TARGET_START;
      REG_STOP[ADDR_W-1:2]:         decode_target = TARGET_STOP;
      REG_COMMIT[ADDR_W-1:2]:       decode_target = TARGET_COMMIT;
      REG_POP[ADDR_W-1:2]:          decode_target = TARGET_POP;
      REG_STATUS[ADDR_W-1:2]:       decode_target = TARGET_STATUS;
      REG_SAMPLE_COUNT[ADDR_W-1:2]: decode_target = TARGET_SAMPLE_COUNT;
      REG_THRESHOLD[ADDR_W-1:2]:    decode_target = TARGET_THRESHOLD;
      REG_IRQ_ENABLE[ADDR_W-1:2]:   decode_target = TARGET_IRQ_ENABLE;
      REG_IRQ_STATUS[ADDR_W-1:2]:   decode_target = TARGET_IRQ_STATUS;
      REG_ERROR[ADDR_W-1:2]:        decode_target = TARGET_ERROR;
      REG_STAGE_CARR[ADDR_W-1:2]:   decode_target = TARGET_STAGE_CARR;
      REG_STAGE_RATE[ADDR_W-1:2]:   decode_target = TARGET_STAGE_RATE;
      REG_STAGE_CTRL[ADDR_W-1:2]:   decode_target = TARGET_STAGE_CTRL;
      default:                      decode_target = TARGET_NONE;
    endcase

    // State masks and LOST, 0x0040 to 0x006C
    if (apb.paddr[ADDR_W-1:6] == REG_IDLE[ADDR_W-1:6]) begin
      decode_index = INDEX_W'(window_word);
      if (window_word < WINDOW_W'(MASK_WORDS)) begin
        decode_target = TARGET_MASK;
      end else if (window_word[WINDOW_W-1:1] == LOST_WORD[WINDOW_W-1:1]) begin
        decode_target = TARGET_LOST;
      end
    end

    // Family table, 0x0080 to 0x00BC
    if (apb.paddr[ADDR_W-1:6] == REG_FAMILY[ADDR_W-1:6]) begin
      decode_target = TARGET_FAMILY;
      decode_index  = INDEX_W'(window_word);
    end

    // Head record, 0x0100 to 0x013C
    if (apb.paddr[ADDR_W-1:6] == REG_RECORD[ADDR_W-1:6]) begin
      decode_target = TARGET_RECORD;
      decode_index  = INDEX_W'(window_word);
    end

    // Channel configuration, 0x1000 to 0x1BFF
    if (apb.paddr[ADDR_W-1:12] == REG_CHANNEL[ADDR_W-1:12] &&
        channel_field < CHANNEL_W'(NUM_CHANNELS)) begin
      decode_target = TARGET_CHANNEL;
      decode_index  = INDEX_W'(apb.paddr[CFG_WORD_W+CHANNEL_W+1:2]);
    end

    // Code RAM, 0x4000 to 0x7FFF
    if (apb.paddr[ADDR_W-1:CODE_ADDR_W+2] == REG_CODE[ADDR_W-1:CODE_ADDR_W+2]) begin
      decode_target = TARGET_CODE;
      decode_index  = apb.paddr[CODE_ADDR_W+1:2];
    end
  end

  // --------------------------------------------------------------------------
  // Channel states
  // --------------------------------------------------------------------------
  logic          [NUM_CHANNELS-1:0]                 idle;
  logic          [NUM_CHANNELS-1:0]                 armed;
  logic          [NUM_CHANNELS-1:0]                 running;
  logic          [NUM_CHANNELS-1:0]                 stopping;
  logic          [NUM_CHANNELS-1:0]                 missed;
  logic          [NUM_CHANNELS-1:0]                 free_next;
  logic                                             missed_raise;
  logic                                             family_locked;

  logic                                             command_valid;
  pa_trk_cmd_e                                      command;
  logic          [   CHANNEL_W-1:0]                 command_channel;
  logic                                             range_error;
  pa_trk_error_e                                    command_error;
  pa_trk_words_t                                    staged_words;

  logic                                             cmd_valid;
  pa_trk_cmd_e                                      cmd;
  logic          [     GROUP_W-1:0]                 cmd_group;
  logic          [  GROUP_CH_W-1:0]                 cmd_channel;
  logic          [     STAMP_W-1:0]                 cmd_stamp;
  pa_trk_words_t                                    cmd_words;

  logic          [  NUM_GROUPS-1:0]                 event_valid;
  logic          [  NUM_GROUPS-1:0][GROUP_CH_W-1:0] event_channel;
  logic          [  NUM_GROUPS-1:0]                 event_started;
  logic          [  NUM_GROUPS-1:0]                 event_missed;

  assign family_locked = |(armed | running | stopping);

  // --------------------------------------------------------------------------
  // APB completer
  // --------------------------------------------------------------------------
  // A transfer is captured when psel is high on an idle completer, so penable
  // is not read. Register writes complete in the next cycle and register
  // reads one cycle later. Configuration, START and code accesses complete in
  // the cycle after the group memory or the code RAM acknowledges.
  logic                              request_q;
  logic                              write_q;
  target_e                           target_q;
  logic          [      INDEX_W-1:0] index_q;
  logic          [             31:0] wdata_q;
  logic                              pready_q;
  logic          [             31:0] prdata_q;
  logic                              read_error_q;
  logic                              sample_count_q;
  logic                              state_refused_q;

  logic                              capture;
  logic                              waiting;
  logic                              finish;
  logic                              read_sample;
  logic                              write_done;
  logic                              read_done;
  logic          [             31:0] read_value;
  pa_trk_error_e                     write_error;

  logic          [CHANNEL_RANGE-1:0] free_padded;
  logic          [    CHANNEL_W-1:0] command_field;
  logic          [    CHANNEL_W-1:0] capture_channel;
  logic                              start_free;
  logic                              config_free;
  logic                              head_settled;
  logic                              cfg_access;
  logic                              code_access;
  logic                              immediate;

  logic                              cfg_req_q;
  logic                              cfg_write_q;
  logic                              cfg_fetch_q;
  logic          [      GROUP_W-1:0] cfg_group_q;
  logic          [   GROUP_CH_W-1:0] cfg_channel_q;
  logic          [   CFG_WORD_W-1:0] cfg_word_q;
  logic          [             31:0] cfg_wdata_q;
  logic                              cfg_ack;
  logic                              code_req_q;

  assign capture = apb.psel && !request_q;
  assign waiting = request_q && !pready_q;
  assign read_sample = waiting && finish && !write_q;
  assign write_done = pready_q && write_q && rst_n;
  assign read_done = pready_q && !write_q && rst_n;

  // A START or a configuration write to a channel that will not be free in
  // the completion cycle is refused there, without a memory access. No
  // transfer completes in a setup cycle, so no command moves a channel there,
  // and both channel fields are looked up before the decode picks one.
  assign free_padded = CHANNEL_RANGE'(free_next);
  assign command_field = apb.pwdata[CHANNEL_W-1:0];
  assign capture_channel = decode_target == TARGET_START ? command_field : channel_field;
  assign start_free = free_padded[command_field];
  assign config_free = free_padded[channel_field];

  // After a pop the head record refills from the FIFO memory
  assign head_settled = head.head_valid || head.count == '0;

  assign cfg_access = (decode_target == TARGET_START && apb.pwrite && start_free) ||
                      (decode_target == TARGET_CHANNEL && (!apb.pwrite || config_free));
  assign code_access = decode_target == TARGET_CODE;
  assign immediate = apb.pwrite && !cfg_access && !code_access &&
                     !(decode_target == TARGET_POP && !head_settled);

  always_comb begin
    case (target_q)
      TARGET_CODE:                  finish = !code_req_q || code.ack;
      TARGET_CHANNEL, TARGET_START: finish = !cfg_req_q || cfg_ack;
      TARGET_RECORD:                finish = head_settled;
      TARGET_POP:                   finish = !write_q || head_settled;
      default:                      finish = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q       <= 1'b0;
      write_q         <= 1'b0;
      target_q        <= TARGET_NONE;
      index_q         <= '0;
      wdata_q         <= '0;
      pready_q        <= 1'b0;
      read_error_q    <= 1'b0;
      sample_count_q  <= 1'b0;
      state_refused_q <= 1'b0;
    end else begin
      request_q      <= capture || (request_q && !pready_q);
      pready_q       <= (capture && immediate) || (waiting && finish);
      read_error_q   <= read_sample && target_q == TARGET_NONE;
      sample_count_q <= read_sample && target_q == TARGET_SAMPLE_COUNT;
      if (capture) begin
        write_q         <= apb.pwrite;
        target_q        <= decode_target;
        index_q         <= decode_index;
        wdata_q         <= apb.pwdata;
        state_refused_q <= decode_target == TARGET_CHANNEL && apb.pwrite && !config_free;
      end
    end
  end

  // Read data has no reset, which keeps rst_n out of the read multiplexer.
  // It loads zero in every cycle without a read, so it is known well before
  // the first read after reset completes.
  always_ff @(posedge clk) begin
    prdata_q <= read_sample ? read_value : '0;
  end

  // SAMPLE_COUNT returns the counter of its completion cycle, the cycle that
  // also stamps commands, so it bypasses the read register.
  assign apb.pready  = pready_q && rst_n;
  assign apb.prdata  = sample_count_q ? sched.count : prdata_q;
  assign apb.pslverr = apb.pready && (write_q ? write_error != ERR_NONE : read_error_q);

  // --------------------------------------------------------------------------
  // Group memory accesses
  // --------------------------------------------------------------------------
  logic        [GROUP_RANGE-1:0]       group_ack;
  logic        [GROUP_RANGE-1:0][31:0] group_rdata;
  pa_trk_cfg_t [GROUP_RANGE-1:0]       group_cfg;
  pa_trk_cfg_t                         fetched;
  logic                                config_illegal;
  logic                                config_error_q;

  assign cfg_ack = group_ack[cfg_group_q];
  assign fetched = group_cfg[cfg_group_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_req_q      <= 1'b0;
      cfg_write_q    <= 1'b0;
      cfg_fetch_q    <= 1'b0;
      cfg_group_q    <= '0;
      cfg_channel_q  <= '0;
      cfg_word_q     <= '0;
      cfg_wdata_q    <= '0;
      config_error_q <= 1'b0;
      code_req_q     <= 1'b0;
    end else begin
      if (capture) begin
        cfg_req_q     <= cfg_access;
        cfg_write_q   <= decode_target == TARGET_CHANNEL && apb.pwrite;
        cfg_fetch_q   <= decode_target == TARGET_START;
        cfg_group_q   <= capture_channel[CHANNEL_W-1:GROUP_CH_W];
        cfg_channel_q <= capture_channel[GROUP_CH_W-1:0];
        cfg_word_q    <= decode_index[CFG_WORD_W-1:0];
        cfg_wdata_q   <= apb.pwdata & cfg_word_mask(decode_index[CFG_WORD_W-1:0]);
        code_req_q    <= code_access;
      end else begin
        cfg_req_q  <= cfg_req_q && !cfg_ack;
        code_req_q <= code_req_q && !code.ack;
      end
      if (cfg_req_q && cfg_ack) begin
        config_error_q <= config_illegal;
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign cfgs[g].req         = cfg_req_q && cfg_group_q == GROUP_W'(g);
    assign cfgs[g].write       = cfg_write_q;
    assign cfgs[g].fetch       = cfg_fetch_q;
    assign cfgs[g].channel     = cfg_channel_q;
    assign cfgs[g].word        = cfg_word_q;
    assign cfgs[g].wdata       = cfg_wdata_q;
    assign cfgs[g].cmd_valid   = cmd_valid && cmd_group == GROUP_W'(g);
    assign cfgs[g].cmd         = cmd;
    assign cfgs[g].cmd_channel = cmd_channel;
    assign cfgs[g].cmd_stamp   = cmd_stamp;
    assign cfgs[g].cmd_words   = cmd_words;

    assign group_ack[g]        = cfgs[g].ack;
    assign group_rdata[g]      = cfgs[g].rdata;
    assign group_cfg[g]        = cfgs[g].cfg;
    assign event_valid[g]      = cfgs[g].event_valid;
    assign event_channel[g]    = cfgs[g].event_channel;
    assign event_started[g]    = cfgs[g].event_started;
    assign event_missed[g]     = cfgs[g].event_missed;
  end

  for (genvar g = NUM_GROUPS; g < GROUP_RANGE; g++) begin : g_absent
    assign group_ack[g]   = 1'b0;
    assign group_rdata[g] = '0;
    assign group_cfg[g]   = '0;
  end

  // --------------------------------------------------------------------------
  // START configuration check
  // --------------------------------------------------------------------------
  logic [NUM_FAMILIES-1:0][STAGES_W-1:0] family_stages;

  always_comb begin
    for (int f = 0; f < NUM_FAMILIES; f++) begin
      family_stages[f] = family.families[f].stages;
    end
  end

  pa_trk_ctrl_check u_check (
      .data_en  (fetched.data_en),
      .pilot_en (fetched.pilot_en),
      .combine  (fetched.combine),
      .code_len (fetched.code_len),
      .n        (fetched.n),
      .code_rate(fetched.code_rate),
      .memory   ({fetched.comp[COMP_PILOT].memory, fetched.comp[COMP_DATA].memory}),
      .family   ({fetched.comp[COMP_PILOT].family, fetched.comp[COMP_DATA].family}),
      .sec_len  ({fetched.comp[COMP_PILOT].sec_len, fetched.comp[COMP_DATA].sec_len}),
      .sec_start({fetched.comp[COMP_PILOT].sec_start, fetched.comp[COMP_DATA].sec_start}),
      .spacing  ({fetched.comp[COMP_PILOT].spacing, fetched.comp[COMP_DATA].spacing}),
      .stages   (family_stages),
      .illegal  (config_illegal)
  );

  // --------------------------------------------------------------------------
  // Code RAM accesses
  // --------------------------------------------------------------------------
  assign code.req   = code_req_q;
  assign code.write = write_q;
  assign code.addr  = index_q;
  assign code.wdata = wdata_q;

  // --------------------------------------------------------------------------
  // Staging registers
  // --------------------------------------------------------------------------
  logic [31:0] stage_carr_q;
  logic [31:0] stage_rate_q;
  logic [31:0] stage_ctrl_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_carr_q <= '0;
      stage_rate_q <= '0;
      stage_ctrl_q <= '0;
    end else if (write_done) begin
      if (target_q == TARGET_STAGE_CARR) stage_carr_q <= wdata_q;
      if (target_q == TARGET_STAGE_RATE) stage_rate_q <= wdata_q;
      if (target_q == TARGET_STAGE_CTRL) stage_ctrl_q <= wdata_q & STAGE_CTRL_MASK;
    end
  end

  assign staged_words = unpack_words(stage_carr_q, stage_rate_q, stage_ctrl_q);
  assign range_error = staged_words.n == '0 || staged_words.n > N_W'(MAX_N) ||
                       staged_words.code_rate >= RATE_LIMIT;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  always_comb begin
    case (target_q)
      TARGET_STOP:   command = CMD_STOP;
      TARGET_COMMIT: command = CMD_COMMIT;
      default:       command = CMD_START;
    endcase
  end

  assign command_valid = write_done &&
                         (target_q == TARGET_START || target_q == TARGET_STOP ||
                          target_q == TARGET_COMMIT);
  assign command_channel = wdata_q[CHANNEL_W-1:0];

  pa_trk_ctrl_channels u_channels (
      .clk            (clk),
      .rst_n          (rst_n),
      .count          (sched.count),
      .done           (sched.done),
      .done_stamp     (sched.done_block[STAMP_W-1:0]),
      .lookup         (capture),
      .lookup_channel (command_field),
      .command_valid  (command_valid),
      .command        (command),
      .command_channel(command_channel),
      .config_error   (config_error_q),
      .range_error    (range_error),
      .command_words  (staged_words),
      .command_error  (command_error),
      .cmd_valid      (cmd_valid),
      .cmd            (cmd),
      .cmd_group      (cmd_group),
      .cmd_channel    (cmd_channel),
      .cmd_stamp      (cmd_stamp),
      .cmd_words      (cmd_words),
      .event_valid    (event_valid),
      .event_channel  (event_channel),
      .event_started  (event_started),
      .event_missed   (event_missed),
      .idle           (idle),
      .armed          (armed),
      .running        (running),
      .stopping       (stopping),
      .missed         (missed),
      .free_next      (free_next),
      .missed_raise   (missed_raise)
  );

  // --------------------------------------------------------------------------
  // Write decisions
  // --------------------------------------------------------------------------
  logic          refusal;
  pa_trk_error_e refusal_code;

  always_comb begin
    case (target_q)
      TARGET_NONE: write_error = ERR_ADDRESS;
      TARGET_START, TARGET_STOP, TARGET_COMMIT: write_error = command_error;
      TARGET_POP: write_error = head.head_valid ? ERR_NONE : ERR_EMPTY;
      TARGET_CHANNEL: write_error = state_refused_q ? ERR_STATE : ERR_NONE;
      TARGET_FAMILY: write_error = family_locked ? ERR_STATE : ERR_NONE;
      default: write_error = ERR_NONE;
    endcase
  end

  assign refusal      = (write_done && write_error != ERR_NONE) || (read_done && read_error_q);
  assign refusal_code = write_q ? write_error : ERR_ADDRESS;

  // ---- Record FIFO ----
  // The pop leaves rst_n out to keep the reset off the window refill. A pop
  // in the first cycle of reset is harmless because the FIFO resets in it.
  assign head.pop     = pready_q && write_q && target_q == TARGET_POP && head.head_valid;

  always_comb begin
    head.lost_clear = '0;
    if (write_done && target_q == TARGET_LOST) begin
      if (index_q[0]) begin
        head.lost_clear[NUM_CHANNELS-1:32] = wdata_q[NUM_CHANNELS-33:0];
      end else begin
        head.lost_clear[31:0] = wdata_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Family table
  // --------------------------------------------------------------------------
  logic [31:0] family_rdata;

  pa_trk_ctrl_family u_family (
      .clk     (clk),
      .rst_n   (rst_n),
      .write   (write_done && target_q == TARGET_FAMILY && !family_locked),
      .word    (index_q[WINDOW_W-1:0]),
      .wdata   (wdata_q),
      .rdata   (family_rdata),
      .families(family.families)
  );

  // --------------------------------------------------------------------------
  // Interrupt and error code
  // --------------------------------------------------------------------------
  logic          [REC_COUNT_W-1:0] threshold;
  logic          [IRQ_SOURCES-1:0] irq_enable;
  logic          [IRQ_SOURCES-1:0] irq_status;
  pa_trk_error_e                   error_code;

  pa_trk_ctrl_irq u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .threshold_write(write_done && target_q == TARGET_THRESHOLD),
      .enable_write   (write_done && target_q == TARGET_IRQ_ENABLE),
      .status_write   (write_done && target_q == TARGET_IRQ_STATUS),
      .wdata          (wdata_q),
      .record_count   (head.count),
      .overflow       (head.overflow),
      .missed         (missed_raise),
      .rate_error     (sched.rate_error),
      .refusal        (refusal),
      .refusal_code   (refusal_code),
      .threshold      (threshold),
      .enable         (irq_enable),
      .status         (irq_status),
      .error          (error_code),
      .irq            (irq)
  );

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [2**WINDOW_W-1:0][31:0] mask_words;
  logic [            1:0][31:0] lost_words;
  logic [           31:0]       id_word;

  always_comb begin
    id_word        = '0;
    id_word[31:16] = ID_MAGIC;
    id_word[15:12] = ID_VERSION_MAJOR;
    id_word[11:8]  = ID_VERSION_MINOR;
    id_word[7:0]   = 8'(NUM_CHANNELS);
  end

  always_comb begin
    mask_words    = '0;
    mask_words[0] = idle[31:0];
    mask_words[1] = 32'(idle[NUM_CHANNELS-1:32]);
    mask_words[2] = armed[31:0];
    mask_words[3] = 32'(armed[NUM_CHANNELS-1:32]);
    mask_words[4] = running[31:0];
    mask_words[5] = 32'(running[NUM_CHANNELS-1:32]);
    mask_words[6] = stopping[31:0];
    mask_words[7] = 32'(stopping[NUM_CHANNELS-1:32]);
    mask_words[8] = missed[31:0];
    mask_words[9] = 32'(missed[NUM_CHANNELS-1:32]);
  end

  assign lost_words = {32'(head.lost[NUM_CHANNELS-1:32]), head.lost[31:0]};

  always_comb begin
    read_value = '0;
    case (target_q)
      TARGET_ID:         read_value = id_word;
      TARGET_STATUS:     read_value = 32'(head.count);
      TARGET_THRESHOLD:  read_value = 32'(threshold);
      TARGET_IRQ_ENABLE: read_value = 32'(irq_enable);
      TARGET_IRQ_STATUS: read_value = 32'(irq_status);
      TARGET_ERROR:      read_value = 32'(error_code);
      TARGET_STAGE_CARR: read_value = stage_carr_q;
      TARGET_STAGE_RATE: read_value = stage_rate_q;
      TARGET_STAGE_CTRL: read_value = stage_ctrl_q;
      TARGET_MASK:       read_value = mask_words[index_q[WINDOW_W-1:0]];
      TARGET_LOST:       read_value = lost_words[index_q[0]];
      TARGET_FAMILY:     read_value = family_rdata;
      TARGET_RECORD: begin
        if (head.head_valid) read_value = head.head[index_q[WINDOW_W-1:0]];
      end
      TARGET_CHANNEL:    read_value = group_rdata[cfg_group_q];
      TARGET_CODE:       read_value = code.rdata;
      default:           read_value = '0;
    endcase
  end

endmodule
