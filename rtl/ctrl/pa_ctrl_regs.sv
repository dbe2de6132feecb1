// ============================================================================
// pa_ctrl_regs.sv : APB4 register file, job queue and host commands
// ============================================================================

module pa_ctrl_regs
  import pa_pkg::*;
#(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
           pa_apb_if.completer  apb,
           pa_fecfg_if.control  fecfg0,
           pa_fecfg_if.control  fecfg1,
           pa_codewr_if.control codewr,
           pa_job_if.registers  jobs,
           pa_result_if.control results,
    output logic                irq
);

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TARGET_NONE       = 4'd0,
    TARGET_ID         = 4'd1,
    TARGET_CMD        = 4'd2,
    TARGET_ABORT      = 4'd3,
    TARGET_STATUS     = 4'd4,
    TARGET_IRQ_ENABLE = 4'd5,
    TARGET_IRQ_STATUS = 4'd6,
    TARGET_ERROR      = 4'd7,
    TARGET_JOB        = 4'd8,
    TARGET_RESULT     = 4'd9,
    TARGET_PORT       = 4'd10,
    TARGET_CODE       = 4'd11
  } target_e;

  localparam int WORD_W = CODE_ADDR_W;
  localparam int JOB_WORD_W = 4;
  localparam int JOB_WORDS = 12;
  localparam int PORT_WORD_W = 5;
  localparam int QUEUE_W = $clog2(JOB_QUEUE_DEPTH + 1);

  localparam logic [PORT_WORD_W-1:0] PORT_WORD_NTAPS0 = PORT_BANK0_NTAPS[6:2];
  localparam logic [PORT_WORD_W-1:0] PORT_WORD_NTAPS1 = PORT_BANK1_NTAPS[6:2];

  target_e              decode_target;
  logic    [WORD_W-1:0] decode_word;
  logic                 decode_unit;
  logic    [ADDR_W-3:0] word_address;

  assign word_address = apb.paddr[ADDR_W-1:2];

  always_comb begin
    decode_target = TARGET_NONE;
    decode_word   = '0;
    decode_unit   = 1'b0;

    if (word_address == REG_ID[ADDR_W-1:2]) decode_target = TARGET_ID;
    if (word_address == REG_CMD[ADDR_W-1:2]) decode_target = TARGET_CMD;
    if (word_address == REG_ABORT[ADDR_W-1:2]) decode_target = TARGET_ABORT;
    if (word_address == REG_STATUS[ADDR_W-1:2]) decode_target = TARGET_STATUS;
    if (word_address == REG_IRQ_ENABLE[ADDR_W-1:2]) decode_target = TARGET_IRQ_ENABLE;
    if (word_address == REG_IRQ_STATUS[ADDR_W-1:2]) decode_target = TARGET_IRQ_STATUS;
    if (word_address == REG_ERROR[ADDR_W-1:2]) decode_target = TARGET_ERROR;

    // Job staging, 0x0040 to 0x006C
    if (apb.paddr[ADDR_W-1:6] == REG_JOB_MODE[ADDR_W-1:6] &&
        apb.paddr[5:2] < JOB_WORD_W'(JOB_WORDS)) begin
      decode_target = TARGET_JOB;
      decode_word   = WORD_W'(apb.paddr[5:2]);
    end

    // Result words, 0x0080 to 0x00A4
    if (apb.paddr[ADDR_W-1:7] == REG_RESULT[ADDR_W-1:7] && apb.paddr[6:2] < 5'(RESULT_WORDS)) begin
      decode_target = TARGET_RESULT;
      decode_word   = WORD_W'(apb.paddr[6:2]);
    end

    // Port windows, 0x0100 to 0x01FF, holes between NTAPS and the taps
    if (apb.paddr[ADDR_W-1:8] == REG_PORT_BASE[ADDR_W-1:8] &&
        (apb.paddr[6:2] <= PORT_WORD_NTAPS1 || apb.paddr[6])) begin
      decode_target = TARGET_PORT;
      decode_word   = WORD_W'(apb.paddr[6:2]);
      decode_unit   = apb.paddr[7];
    end

    // Code buffers, 320 words at 0x1000 and at 0x1800
    if (apb.paddr[ADDR_W-1:12] == REG_CODE_BASE[ADDR_W-1:12] &&
        apb.paddr[10:2] < WORD_W'(CODE_WORDS)) begin
      decode_target = TARGET_CODE;
      decode_word   = apb.paddr[10:2];
      decode_unit   = apb.paddr[11];
    end
  end

  // --------------------------------------------------------------------------
  // APB completer
  // --------------------------------------------------------------------------
  // A transfer is captured when psel is high on an idle completer, normally in
  // its setup phase, so penable is not read. A write completes in the next
  // cycle, and a read one cycle later, after its data is registered. A
  // transfer whose setup phase fell in reset is still captured and served.
  logic                 request_q;
  logic                 write_q;
  target_e              target_q;
  logic    [WORD_W-1:0] word_q;
  logic                 unit_q;
  logic    [      31:0] wdata_q;
  logic    [       3:0] strb_q;
  logic                 pready_q;
  logic    [      31:0] prdata_q;
  logic                 read_error_q;

  logic                 capture;
  logic                 read_stage;
  logic                 write_now;
  logic                 read_done;
  logic    [      31:0] read_value;

  assign capture    = apb.psel && !request_q;
  assign read_stage = request_q && !write_q && !pready_q;
  assign write_now  = pready_q && write_q;
  assign read_done  = pready_q && !write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q    <= 1'b0;
      write_q      <= 1'b0;
      target_q     <= TARGET_NONE;
      word_q       <= '0;
      unit_q       <= 1'b0;
      wdata_q      <= '0;
      strb_q       <= '0;
      pready_q     <= 1'b0;
      prdata_q     <= '0;
      read_error_q <= 1'b0;
    end else begin
      request_q    <= capture || (request_q && !pready_q);
      pready_q     <= (capture && apb.pwrite) || read_stage;
      prdata_q     <= read_stage ? read_value : '0;
      read_error_q <= read_stage && target_q == TARGET_NONE;
      if (capture) begin
        write_q  <= apb.pwrite;
        target_q <= decode_target;
        word_q   <= decode_word;
        unit_q   <= decode_unit;
        wdata_q  <= apb.pwdata;
        strb_q   <= apb.pwrite ? apb.pstrb : '0;
      end
    end
  end

  // pslverr comes from the write decisions below in the write's only access
  // cycle, and from a registered flag on reads.
  //
  // pready_q can be set in the cycle before a reset and clears only at the
  // end of the reset's first cycle, so rst_n gates pready and pslverr, and
  // the host holds the transfer until it is captured after the reset. The
  // strobes of that cycle reach only registers that the same reset clears,
  // so they take no gate, which keeps rst_n out of the write decisions.
  logic write_refused;

  assign apb.pready  = pready_q && rst_n;
  assign apb.prdata  = prdata_q;
  assign apb.pslverr = apb.pready && (write_q ? write_refused : read_error_q);

  // --------------------------------------------------------------------------
  // Job staging and queue
  // --------------------------------------------------------------------------
  pa_job_t                                    staged_job;
  logic    [             31:0]                job_rdata;
  logic                                       staged_absent;
  logic                                       staged_out_of_range;
  logic                                       stage_write;

  logic    [      QUEUE_W-1:0]                queue_count;
  logic    [      QUEUE_W-1:0]                queue_kept;
  logic                                       queue_push;
  logic                                       queue_flush;
  pa_job_t                                    queue_head;
  logic    [NUM_CODE_BUFS-1:0]                buffer_named;
  logic    [    NUM_PORTS-1:0][NUM_BANKS-1:0] bank_named;

  assign stage_write = write_now && target_q == TARGET_JOB;

  pa_job_stage #(
      .PORT1_EN     (PORT1_EN),
      .BOC_DIRECT_EN(BOC_DIRECT_EN)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (stage_write),
      .write_word  (word_q[JOB_WORD_W-1:0]),
      .wdata       (wdata_q),
      .strb        (strb_q),
      .read_word   (word_q[JOB_WORD_W-1:0]),
      .rdata       (job_rdata),
      .job         (staged_job),
      .absent      (staged_absent),
      .out_of_range(staged_out_of_range)
  );

  pa_job_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (queue_push),
      .push_job    (staged_job),
      .pop         (jobs.start),
      .flush       (queue_flush),
      .count       (queue_count),
      .count_kept  (queue_kept),
      .head        (queue_head),
      .buffer_named(buffer_named),
      .bank_named  (bank_named)
  );

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][31:0] port_rdata;
  logic                       port_write;

  pa_port_regs #(
      .BLANKING_EN(BLANKING_EN)
  ) u_port0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (port_write && !unit_q),
      .write_word(word_q[PORT_WORD_W-1:0]),
      .wdata     (wdata_q),
      .strb      (strb_q),
      .read_word (word_q[PORT_WORD_W-1:0]),
      .rdata     (port_rdata[0]),
      .fecfg     (fecfg0)
  );

  if (PORT1_EN) begin : g_port1
    pa_port_regs #(
        .BLANKING_EN(BLANKING_EN)
    ) u_port1 (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (port_write && unit_q),
        .write_word(word_q[PORT_WORD_W-1:0]),
        .wdata     (wdata_q),
        .strb      (strb_q),
        .read_word (word_q[PORT_WORD_W-1:0]),
        .rdata     (port_rdata[1]),
        .fecfg     (fecfg1)
    );
  end else begin : g_no_port1
    assign fecfg1.blank_cfg = '0;
    assign fecfg1.ntaps_m1  = '0;
    assign fecfg1.taps      = '0;
    assign port_rdata[1]    = '0;
  end

  // --------------------------------------------------------------------------
  // Resources in use
  // --------------------------------------------------------------------------
  logic [NUM_CODE_BUFS-1:0]                buffer_in_use;
  logic [    NUM_PORTS-1:0][NUM_BANKS-1:0] bank_in_use;

  always_comb begin
    for (int c = 0; c < NUM_CODE_BUFS; c++) begin
      buffer_in_use[c] = buffer_named[c] || (jobs.busy && jobs.busy_code_buf == c[0]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_in_use[p][b] = bank_named[p][b] ||
                            (jobs.busy && jobs.busy_port == p[0] && jobs.busy_tap_bank == b[0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write decisions
  // --------------------------------------------------------------------------
  logic      command;
  logic      cmd_pop;
  logic      cmd_flush;
  logic      cmd_submit;
  logic      pop_refused;
  logic      submit_full;
  logic      submit_absent;
  logic      submit_range;
  logic      submit_accepted;
  logic      abort_command;
  logic      abort_accepted;
  logic      code_target;
  logic      code_busy;
  logic      code_partial;
  logic      port_present;
  logic      port_tap_target;
  logic      port_bank;
  logic      bank_busy;
  pa_error_e write_error;
  logic      refusal;
  pa_error_e refusal_code;

  // A report that becomes visible in the cycle of a pop was never readable,
  // so that pop finds the FIFO empty.
  logic      head_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_seen_q <= 1'b0;
    end else begin
      head_seen_q <= results.head_valid;
    end
  end

  assign command = write_now && target_q == TARGET_CMD && strb_q[0];
  assign cmd_pop = command && wdata_q[CMD_POP];
  assign cmd_flush = command && wdata_q[CMD_FLUSH];
  assign cmd_submit = command && wdata_q[CMD_SUBMIT];

  // POP, then FLUSH, then SUBMIT. The submit sees the queue after a start
  // and a flush of the same cycle.
  assign pop_refused = cmd_pop && !(results.head_valid && head_seen_q);
  assign submit_full = cmd_submit && queue_kept == QUEUE_W'(JOB_QUEUE_DEPTH);
  assign submit_absent = cmd_submit && !submit_full && staged_absent;
  assign submit_range = cmd_submit && !submit_full && !staged_absent && staged_out_of_range;
  assign submit_accepted = cmd_submit && !submit_full && !staged_absent && !staged_out_of_range;

  assign abort_command = write_now && target_q == TARGET_ABORT && strb_q[0];
  assign abort_accepted = abort_command && jobs.abort_allowed &&
                          jobs.running_seq == wdata_q[SEQ_W-1:0];

  assign code_target = write_now && target_q == TARGET_CODE;
  assign code_busy = code_target && buffer_in_use[unit_q];
  assign code_partial = code_target && !code_busy && strb_q != 4'hF;

  assign port_present = !unit_q || PORT1_EN;
  assign port_tap_target = word_q[PORT_WORD_W-1] || word_q[PORT_WORD_W-1:0] == PORT_WORD_NTAPS0 ||
                           word_q[PORT_WORD_W-1:0] == PORT_WORD_NTAPS1;
  assign port_bank = word_q[PORT_WORD_W-1] ? word_q[PORT_WORD_W-2] : word_q[0];
  assign bank_busy       = write_now && target_q == TARGET_PORT && port_present &&
                           port_tap_target && bank_in_use[unit_q][port_bank];

  always_comb begin
    write_error = ERR_NONE;
    if (pop_refused) write_error = ERR_POP_EMPTY;
    if (submit_full) write_error = ERR_QUEUE_FULL;
    if (submit_absent) write_error = ERR_ABSENT;
    if (submit_range) write_error = ERR_RANGE;
    if (abort_command && !abort_accepted) write_error = ERR_ABORT_SEQ;
    if (code_busy) write_error = ERR_CODE_BUSY;
    if (code_partial) write_error = ERR_RANGE;
    if (bank_busy) write_error = ERR_BANK_BUSY;
    if (write_now && target_q == TARGET_NONE) write_error = ERR_ADDRESS;
  end

  assign write_refused   = write_error != ERR_NONE;
  assign refusal         = (write_now && write_refused) || (read_done && read_error_q);
  assign refusal_code    = write_now ? write_error : ERR_ADDRESS;

  // ---- Actions ----
  assign queue_push      = submit_accepted;
  assign queue_flush     = cmd_flush;

  assign port_write      = write_now && target_q == TARGET_PORT && !bank_busy;

  assign jobs.abort      = abort_accepted;
  assign jobs.result_pop = cmd_pop && !pop_refused;
  assign results.pop     = cmd_pop && !pop_refused;

  // ---- Code buffer writes ----
  logic                   code_write_q;
  logic                   code_buffer_q;
  logic [CODE_ADDR_W-1:0] code_addr_q;
  logic [           31:0] code_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_write_q  <= 1'b0;
      code_buffer_q <= 1'b0;
      code_addr_q   <= '0;
      code_data_q   <= '0;
    end else begin
      code_write_q <= code_target && !code_busy && !code_partial;
      if (code_target) begin
        code_buffer_q <= unit_q;
        code_addr_q   <= word_q;
        code_data_q   <= wdata_q;
      end
    end
  end

  assign codewr.write  = code_write_q;
  assign codewr.buffer = code_buffer_q;
  assign codewr.addr   = code_addr_q;
  assign codewr.data   = code_data_q;
  assign codewr.strb   = 4'hF;

  // --------------------------------------------------------------------------
  // Queue head
  // --------------------------------------------------------------------------
  // The head is withheld for one cycle after a flush, so that a job submitted
  // with the flush shows the sequencer a fresh head.
  logic flushed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= queue_flush;
    end
  end

  assign jobs.head = queue_head;
  assign jobs.head_valid = queue_count != '0 && !flushed_q;

  // --------------------------------------------------------------------------
  // Error and interrupt
  // --------------------------------------------------------------------------
  pa_error_e       error_q;
  logic      [2:0] irq_enable_q;
  logic            job_done_q;
  logic            error_flag_q;
  logic      [2:0] irq_status;
  logic            status_write;

  assign status_write = write_now && target_q == TARGET_IRQ_STATUS && strb_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q      <= ERR_NONE;
      irq_enable_q <= '0;
      job_done_q   <= 1'b0;
      error_flag_q <= 1'b0;
    end else begin
      if (refusal) begin
        error_q <= refusal_code;
      end
      if (write_now && target_q == TARGET_IRQ_ENABLE && strb_q[0]) begin
        irq_enable_q <= wdata_q[2:0];
      end

      // A set in the cycle of its clear wins
      if (results.written_last) begin
        job_done_q <= 1'b1;
      end else if (status_write && wdata_q[IRQ_JOB_DONE]) begin
        job_done_q <= 1'b0;
      end
      if (refusal) begin
        error_flag_q <= 1'b1;
      end else if (status_write && wdata_q[IRQ_ERROR]) begin
        error_flag_q <= 1'b0;
      end
    end
  end

  always_comb begin
    irq_status               = '0;
    irq_status[IRQ_RESULT]   = results.head_valid;
    irq_status[IRQ_JOB_DONE] = job_done_q;
    irq_status[IRQ_ERROR]    = error_flag_q;
  end

  assign irq = |(irq_status & irq_enable_q);

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [            31:0]       id_word;
  logic [            31:0]       status_word;
  logic [RESULT_WORDS-1:0][31:0] result_words;

  always_comb begin
    id_word        = '0;
    id_word[31:16] = ID_MAGIC;
    id_word[15:12] = ID_VERSION_MAJOR;
    id_word[11:8]  = ID_VERSION_MINOR;
    id_word[2]     = BLANKING_EN;
    id_word[1]     = BOC_DIRECT_EN;
    id_word[0]     = PORT1_EN;
  end

  always_comb begin
    status_word        = '0;
    status_word[2:0]   = queue_count;
    status_word[7:4]   = results.count;
    status_word[8]     = jobs.running;
    status_word[11:9]  = jobs.running_seq;
    status_word[12]    = jobs.held;
    status_word[13]    = jobs.running_port;
    status_word[19:16] = jobs.reserved;
    status_word[20]    = jobs.busy;
  end

  always_comb begin
    result_words = '0;
    if (results.head_valid) begin
      result_words[0][7:0]   = results.head.rec.tag;
      result_words[0][10:8]  = results.head.rec.seq;
      result_words[0][11]    = results.head.rec.port;
      result_words[0][12]    = results.head.rec.last_job;
      result_words[0][13]    = results.head.rec.aborted;
      result_words[0][14]    = results.head.flags.overrun;
      result_words[0][15]    = results.head.flags.acc_sat;
      result_words[0][16]    = results.head.flags.dump_clip;
      result_words[0][17]    = results.head.flags.nc_sat;
      result_words[0][20:18] = results.head.npeaks;
      result_words[1][15:0]  = results.head.rec.pass;
      result_words[2]        = results.head.rec.start[31:0];
      result_words[3][15:0]  = results.head.rec.start[INDEX_W-1:32];
      for (int k = 0; k < NUM_PEAKS; k++) begin
        result_words[4+k][15:0]  = results.head.peaks[k].value;
        result_words[4+k][25:16] = results.head.peaks[k].hyp;
        result_words[4+k][29:26] = results.head.peaks[k].bin;
      end
      result_words[8] = results.head.noise;
      result_words[9] = results.head.rec.blanked;
    end
  end

  always_comb begin
    read_value = '0;
    case (target_q)
      TARGET_ID:         read_value = id_word;
      TARGET_STATUS:     read_value = status_word;
      TARGET_IRQ_ENABLE: read_value[2:0] = irq_enable_q;
      TARGET_IRQ_STATUS: read_value[2:0] = irq_status;
      TARGET_ERROR:      read_value[3:0] = error_q;
      TARGET_JOB:        read_value = job_rdata;
      TARGET_RESULT: begin
        if (word_q < WORD_W'(RESULT_WORDS)) begin
          read_value = result_words[word_q];
        end
      end
      TARGET_PORT:       read_value = port_rdata[unit_q];
      default:           read_value = '0;
    endcase
  end

endmodule
