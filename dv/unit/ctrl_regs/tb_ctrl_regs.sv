// ============================================================================
// tb_ctrl_regs.sv : unit testbench of the register file and job queue
// ============================================================================

module tb_ctrl_regs
  import pa_pkg::*;
#(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
);

  localparam int WATCHDOG_CYCLES = 200_000;

  // --------------------------------------------------------------------------
  // Clock, reset and interfaces
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pa_apb_if apb ();
  pa_fecfg_if fecfg0 ();
  pa_fecfg_if fecfg1 ();
  pa_codewr_if codewr ();
  pa_job_if jobs ();
  pa_result_if results ();
  logic irq;

  pa_ctrl_regs #(
      .PORT1_EN     (PORT1_EN),
      .BOC_DIRECT_EN(BOC_DIRECT_EN),
      .BLANKING_EN  (BLANKING_EN)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.completer),
      .fecfg0 (fecfg0.control),
      .fecfg1 (fecfg1.control),
      .codewr (codewr.control),
      .jobs   (jobs.registers),
      .results(results.control),
      .irq    (irq)
  );

  // --------------------------------------------------------------------------
  // Check bookkeeping
  // --------------------------------------------------------------------------
  int errors;
  int checks;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed at %0t: %s", $time, message);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // --------------------------------------------------------------------------
  // Sequencer stub
  // --------------------------------------------------------------------------
  // Starts the offered head while allowed, holds the job's resources until the
  // testbench finishes it, and counts aborts.
  logic                seq_go;
  logic                hook_start;
  logic                hook_last_selection;
  logic                seq_finish;
  logic                seq_running_q;
  logic                seq_busy_q;
  logic                seq_abort_pending_q;
  logic    [SEQ_W-1:0] seq_number_q;
  logic    [SEQ_W-1:0] seq_next_q;
  logic                seq_port_q;
  logic                seq_buf_q;
  logic                seq_bank_q;
  logic                stub_held;
  logic    [      3:0] stub_reserved;
  pa_job_t             started_jobs        [$];
  int                  abort_count;
  logic    [SEQ_W-1:0] aborted_seq;
  bit                  check_taps_at_start;

  assign jobs.start         = jobs.head_valid && (seq_go || hook_start) && !seq_busy_q;
  assign jobs.abort_allowed = seq_running_q && !seq_abort_pending_q && !hook_last_selection;
  assign jobs.running_seq   = seq_number_q;
  assign jobs.running       = seq_running_q;
  assign jobs.held          = stub_held;
  assign jobs.running_port  = seq_port_q;
  assign jobs.reserved      = stub_reserved;
  assign jobs.busy          = seq_busy_q;
  assign jobs.busy_code_buf = seq_buf_q;
  assign jobs.busy_port     = seq_port_q;
  assign jobs.busy_tap_bank = seq_bank_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_running_q       <= 1'b0;
      seq_busy_q          <= 1'b0;
      seq_abort_pending_q <= 1'b0;
      seq_number_q        <= '0;
      seq_next_q          <= '0;
      seq_port_q          <= 1'b0;
      seq_buf_q           <= 1'b0;
      seq_bank_q          <= 1'b0;
    end else begin
      if (jobs.start) begin
        started_jobs.push_back(jobs.head);
        seq_running_q       <= 1'b1;
        seq_busy_q          <= 1'b1;
        seq_abort_pending_q <= 1'b0;
        seq_number_q        <= seq_next_q;
        seq_next_q          <= seq_next_q + 1'b1;
        seq_port_q          <= jobs.head.port;
        seq_buf_q           <= jobs.head.code_buf;
        seq_bank_q          <= jobs.head.tap_bank;
        if (check_taps_at_start) begin
          check_start_taps(int'(jobs.head.port), int'(jobs.head.tap_bank));
        end
      end
      if (jobs.abort) begin
        abort_count++;
        aborted_seq = jobs.running_seq;
        seq_abort_pending_q <= 1'b1;
      end
      if (seq_finish) begin
        seq_running_q <= 1'b0;
        seq_busy_q    <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result FIFO stub
  // --------------------------------------------------------------------------
  logic             push_request;
  logic             hook_push;
  pa_report_t       push_data;
  pa_report_t       fifo_mem     [RESULT_DEPTH];
  logic       [3:0] fifo_count;
  logic             report_write;
  int               fifo_kept;

  assign report_write         = push_request || hook_push;
  assign results.head_valid   = fifo_count != '0;
  assign results.head         = fifo_mem[0];
  assign results.count        = fifo_count;
  assign results.written      = report_write;
  assign results.written_last = report_write && push_data.rec.last_job;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count <= '0;
    end else begin
      fifo_kept = int'(fifo_count);
      if (results.pop) begin
        check(fifo_count != 0, "pop of an empty result FIFO");
        for (int i = 0; i < RESULT_DEPTH - 1; i++) fifo_mem[i] <= fifo_mem[i+1];
        fifo_kept = fifo_kept - 1;
      end
      if (report_write) begin
        check(fifo_kept < RESULT_DEPTH, "result FIFO overflow in the stub");
        fifo_mem[fifo_kept] <= push_data;
        fifo_kept = fifo_kept + 1;
      end
      fifo_count <= 4'(fifo_kept);
    end
  end

  // --------------------------------------------------------------------------
  // Front end and code buffer models
  // --------------------------------------------------------------------------
  logic [7:0] expected_taps[NUM_PORTS][NUM_BANKS][MAX_TAPS];
  logic [31:0] blank_count_value[NUM_PORTS];

  typedef struct packed {
    logic                   buffer;
    logic [CODE_ADDR_W-1:0] addr;
    logic [31:0]            data;
    logic [3:0]             strb;
  } code_write_t;

  code_write_t code_log[$];

  assign fecfg0.blank_count = blank_count_value[0];
  assign fecfg1.blank_count = blank_count_value[1];

  // The front end reads the taps bus directly
  function automatic logic [7:0] bus_tap(input int port, input int bank, input int tap);
    return (port == 0) ? fecfg0.taps[bank][tap] : fecfg1.taps[bank][tap];
  endfunction

  always @(posedge clk) begin
    if (rst_n && !PORT1_EN && fecfg1.taps != '0) begin
      check(1'b0, "taps of an absent port 1 are not zero");
    end
    if (rst_n && codewr.write) begin
      code_log.push_back('{codewr.buffer, codewr.addr, codewr.data, codewr.strb});
    end
  end

  task automatic check_start_taps(input int port, input int bank);
    for (int t = 0; t < MAX_TAPS; t++) begin
      check(bus_tap(port, bank, t) == expected_taps[port][bank][t], $sformatf(
            "tap %0d of port %0d bank %0d wrong on the bus at the start", t, port, bank));
    end
  endtask

  // --------------------------------------------------------------------------
  // APB requester
  // --------------------------------------------------------------------------
  // Signals change on the falling edge. Hooks raise testbench events in the
  // first access cycle, so that they meet the write in the same cycle.
  bit hook_start_request;
  bit hook_push_request;
  bit hook_last_request;

  task automatic apply_hooks();
    hook_start          = hook_start_request;
    hook_push           = hook_push_request;
    hook_last_selection = hook_last_request;
  endtask

  task automatic clear_hooks();
    hook_start          = 1'b0;
    hook_push           = 1'b0;
    hook_last_selection = 1'b0;
    hook_start_request  = 0;
    hook_push_request   = 0;
    hook_last_request   = 0;
  endtask

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit at_edge, output logic [31:0] rdata,
                              output logic error);
    int waits;
    if (!at_edge) @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = write ? data : 32'hDEAD_BEEF;
    apb.pstrb   = write ? strb : 4'h0;
    apb.pprot   = 3'b010;
    @(negedge clk);
    apb.penable = 1'b1;
    apply_hooks();
    #1;
    waits = 0;
    while (apb.pready !== 1'b1 && waits < 8) begin
      @(negedge clk);
      clear_hooks();
      #1;
      waits++;
    end
    rdata = apb.prdata;
    error = apb.pslverr;
    check(waits == (write ? 0 : 1), $sformatf(
          "%s of 0x%04h took %0d wait states", write ? "write" : "read", addr, waits));
    @(negedge clk);
    clear_hooks();
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
  endtask

  task automatic write_strb(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input pa_error_e expected);
    logic [31:0] rdata;
    logic        error;
    apb_transfer(1'b1, addr, data, strb, 1'b0, rdata, error);
    check(error == (expected != ERR_NONE), $sformatf(
          "write 0x%04h: pslverr %0b, expected code %0d", addr, error, expected));
    if (expected != ERR_NONE) begin
      check_error(expected);
    end else if (error) begin
      read(REG_ERROR, rdata, error);
      $display("unexpected refusal of the write to 0x%04h, ERROR %0d", addr, rdata);
      write(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input pa_error_e expected = ERR_NONE);
    write_strb(addr, data, 4'hF, expected);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata, output logic error);
    apb_transfer(1'b0, addr, '0, 4'h0, 1'b0, rdata, error);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    logic        error;
    read(addr, rdata, error);
    check(!error, $sformatf("read of %s (0x%04h) refused", what, addr));
    check(rdata == expected, $sformatf(
          "%s (0x%04h) read 0x%08h, expected 0x%08h", what, addr, rdata, expected));
  endtask

  // A refusal leaves its code in ERROR and sets IRQ_STATUS.ERROR, which is
  // then cleared.
  task automatic check_error(input pa_error_e expected);
    logic [31:0] rdata;
    logic        error;
    read(REG_ERROR, rdata, error);
    check(!error && rdata == 32'(expected), $sformatf(
          "ERROR reads %0d, expected %0d", rdata, expected));
    read(REG_IRQ_STATUS, rdata, error);
    check(rdata[IRQ_ERROR], "IRQ_STATUS.ERROR not set by a refusal");
    write(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Register encodings
  // --------------------------------------------------------------------------
  function automatic logic [15:0] job_address(input int word);
    return REG_JOB_MODE + 16'(4 * word);
  endfunction

  function automatic logic [15:0] port_address(input int port, input logic [15:0] offset);
    return REG_PORT_BASE + 16'(port) * PORT_STRIDE + offset;
  endfunction

  function automatic logic [15:0] code_address(input int buffer, input int word);
    return REG_CODE_BASE + 16'(buffer) * CODE_STRIDE + 16'(4 * word);
  endfunction

  function automatic logic [11:0][31:0] job_words(input pa_job_t job);
    logic [11:0][31:0] words;
    words[0] = {
      4'b0,
      job.presum_log2,
      job.tap_bank,
      job.k_m1,
      job.npart,
      job.periods_m1,
      job.code_buf,
      job.mode,
      job.port,
      job.tag
    };
    words[1] = {12'b0, job.excl, job.mag_shift, job.dump_shift, 3'b0, job.out_shift};
    words[2] = {2'b0, job.start_chip, 2'b0, job.code_len};
    words[3] = {8'b0, job.dopp_steps_m1, job.code_steps_m1, 5'b0, job.start_sample};
    words[4] = job.sec_code;
    words[5] = {19'b0, job.sec_start, 3'b0, job.sec_len_m1};
    words[6] = job.carr_start;
    words[7] = job.carr_step;
    words[8] = job.rate;
    words[9] = job.cdopp_start;
    words[10] = job.cdopp_step;
    words[11] = job.lobe;
    return words;
  endfunction

  // Defined bits of the staging words
  localparam logic [11:0][31:0] JOB_MASKS = {
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_1F1F,
    32'hFFFF_FFFF,
    32'h00FF_FF07,
    32'h3FFF_3FFF,
    32'h000F_FF1F,
    32'h0FFF_FFFF
  };

  function automatic pa_job_t base_job(input logic [7:0] tag);
    pa_job_t job;
    job               = '0;
    job.tag           = tag;
    job.mode          = MODE_BPSK10;
    job.npart         = 5'd13;
    job.k_m1          = 6'd7;
    job.out_shift     = 5'd4;
    job.dump_shift    = 4'd3;
    job.mag_shift     = 4'd5;
    job.excl          = 4'd3;
    job.code_len      = 14'd10230;
    job.code_steps_m1 = 8'd3;
    job.dopp_steps_m1 = 8'd9;
    job.sec_code      = 32'h0000_0001;
    job.carr_start    = 32'hFFF0_0000;
    job.carr_step     = 32'h0002_0000;
    job.rate          = 32'h4000_0000;
    job.cdopp_start   = 32'hFFFF_F000;
    job.cdopp_step    = 32'h0000_0100;
    job.lobe          = 32'h0320_0000;
    return job;
  endfunction

  task automatic stage(input pa_job_t job);
    logic [11:0][31:0] words;
    words = job_words(job);
    for (int w = 0; w < 12; w++) write(job_address(w), words[w]);
  endtask

  task automatic command(input logic [31:0] bits, input pa_error_e expected = ERR_NONE);
    write(REG_CMD, bits, expected);
  endtask

  function automatic logic [9:0][31:0] report_words(input pa_report_t report);
    logic [9:0][31:0] words;
    words = '0;
    words[0] = {
      11'b0,
      report.npeaks,
      report.flags.nc_sat,
      report.flags.dump_clip,
      report.flags.acc_sat,
      report.flags.overrun,
      report.rec.aborted,
      report.rec.last_job,
      report.rec.port,
      report.rec.seq,
      report.rec.tag
    };
    words[1] = {16'b0, report.rec.pass};
    words[2] = report.rec.start[31:0];
    words[3] = {16'b0, report.rec.start[47:32]};
    for (int k = 0; k < NUM_PEAKS; k++) begin
      words[4+k] = {2'b0, report.peaks[k].bin, report.peaks[k].hyp, report.peaks[k].value};
    end
    words[8] = report.noise;
    words[9] = report.rec.blanked;
    return words;
  endfunction

  function automatic pa_report_t random_report(input bit last);
    pa_report_t report;
    report              = '0;
    report.rec.tag      = 8'($urandom);
    report.rec.seq      = 3'($urandom);
    report.rec.port     = 1'($urandom);
    report.rec.pass     = 16'($urandom);
    report.rec.last_job = last;
    report.rec.aborted  = 1'($urandom);
    report.rec.start    = {16'($urandom), 32'($urandom)};
    report.rec.blanked  = 32'($urandom);
    report.flags        = 4'($urandom);
    report.npeaks       = 3'($urandom_range(0, 4));
    for (int k = 0; k < NUM_PEAKS; k++) begin
      report.peaks[k] = {16'($urandom), 10'($urandom), 4'($urandom)};
    end
    report.noise = 32'($urandom);
    return report;
  endfunction

  task automatic push_report(input pa_report_t report);
    @(negedge clk);
    push_data    = report;
    push_request = 1'b1;
    @(negedge clk);
    push_request = 1'b0;
  endtask

  task automatic finish_job();
    @(negedge clk);
    seq_finish = 1'b1;
    @(negedge clk);
    seq_finish = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n        = 1'b0;
    apb.psel     = 1'b0;
    apb.penable  = 1'b0;
    reset_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic reset_models();
    seq_go       = 1'b0;
    seq_finish   = 1'b0;
    push_request = 1'b0;
    clear_hooks();
    check_taps_at_start = 0;
    started_jobs.delete();
    code_log.delete();
    abort_count = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int b = 0; b < NUM_BANKS; b++)
        for (int t = 0; t < MAX_TAPS; t++) expected_taps[p][b][t] = 8'h00;
  endtask

  // A reset that starts after the first lead access cycles of a transfer,
  // which the host holds until pready
  task automatic reset_in_access(input bit write, input logic [15:0] addr,
                                 input logic [31:0] data, input int lead, input int cycles,
                                 output logic [31:0] rdata, output logic error);
    int waits;
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = write ? data : 32'hDEAD_BEEF;
    apb.pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb.penable = 1'b1;
    repeat (lead) begin
      #1;
      check(apb.pready == 1'b0, $sformatf("transfer to 0x%04h completed early", addr));
      @(negedge clk);
    end
    rst_n = 1'b0;
    reset_models();
    for (int i = 0; i < cycles; i++) begin
      #1;
      check(apb.pready == 1'b0 && apb.pslverr == 1'b0, $sformatf(
            "transfer to 0x%04h completed in cycle %0d of a %0d-cycle reset", addr, i, cycles));
      @(negedge clk);
    end
    rst_n = 1'b1;
    #1;
    waits = 0;
    while (apb.pready !== 1'b1 && waits < 8) begin
      @(negedge clk);
      #1;
      waits++;
    end
    check(apb.pready === 1'b1, $sformatf("transfer to 0x%04h held over a reset never completed",
                                         addr));
    rdata = apb.prdata;
    error = apb.pslverr;
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Register table
  // --------------------------------------------------------------------------
  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset_value;
    logic [31:0]     mask;
    string           name;
  } register_t;

  register_t registers[$];

  function automatic void add_register(input logic [15:0] addr, input access_e access,
                                       input logic [31:0] reset_value, input logic [31:0] mask,
                                       input string name);
    registers.push_back('{addr, access, reset_value, mask, name});
  endfunction

  function automatic void build_register_table();
    logic [31:0] id_value;
    logic        port_here;
    id_value = {16'h5041, 4'd1, 4'd0, 5'b0, BLANKING_EN, BOC_DIRECT_EN, PORT1_EN};
    registers.delete();
    add_register(REG_ID, ACCESS_RO, id_value, '0, "ID");
    add_register(REG_CMD, ACCESS_WO, '0, '0, "CMD");
    add_register(REG_ABORT, ACCESS_WO, '0, '0, "ABORT");
    add_register(REG_STATUS, ACCESS_RO, '0, '0, "STATUS");
    add_register(REG_IRQ_ENABLE, ACCESS_RW, '0, 32'h7, "IRQ_ENABLE");
    add_register(REG_ERROR, ACCESS_RO, '0, '0, "ERROR");
    for (int w = 0; w < 12; w++) begin
      add_register(job_address(w), ACCESS_RW, '0, JOB_MASKS[w], $sformatf("JOB word %0d", w));
    end
    for (int w = 0; w < RESULT_WORDS; w++) begin
      add_register(REG_RESULT + 16'(4 * w), ACCESS_RO, '0, '0, $sformatf("RESULT%0d", w));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_here = (p == 0) || PORT1_EN;
      add_register(port_address(p, PORT_BLANK_CFG), ACCESS_RW, '0,
                   (port_here && BLANKING_EN) ? 32'h8000_FF1F : 32'h0, $sformatf(
                   "PORT%0d_BLANK_CFG", p));
      add_register(port_address(p, PORT_BLANK_COUNT), ACCESS_RO,
                   (port_here && BLANKING_EN) ? blank_count_value[p] : 32'h0, '0, $sformatf(
                   "PORT%0d_BLANK_COUNT", p));
      add_register(port_address(p, PORT_BANK0_NTAPS), ACCESS_RW, '0, port_here ? 32'h1F : 32'h0,
                   $sformatf("PORT%0d_BANK0_NTAPS", p));
      add_register(port_address(p, PORT_BANK1_NTAPS), ACCESS_RW, '0, port_here ? 32'h1F : 32'h0,
                   $sformatf("PORT%0d_BANK1_NTAPS", p));
      for (int w = 0; w < 16; w++) begin
        add_register(port_address(p, PORT_BANK0_TAPS + 16'(4 * w)), ACCESS_RW, '0,
                     port_here ? 32'hFFFF_FFFF : 32'h0, $sformatf("PORT%0d_TAPS word %0d", p, w));
      end
    end
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Expected taps follow every accepted tap word write, and the written
  // word is on the bus by the end of the transfer.
  task automatic note_tap_write(input logic [15:0] addr, input logic [31:0] data,
                                input logic [3:0] strb);
    int port, word, bank, tap;
    logic [7:0] seen;
    port = int'(addr[7]);
    word = int'(addr[6:2]) - 16;
    if (addr[15:8] != 8'h01 || word < 0 || (port == 1 && !PORT1_EN)) return;
    bank = word / 8;
    for (int b = 0; b < 4; b++) begin
      tap = 4 * (word % 8) + b;
      if (strb[b]) expected_taps[port][bank][tap] = data[8*b+:8];
      seen = bus_tap(port, bank, tap);
      check(seen == expected_taps[port][bank][tap], $sformatf(
            "tap %0d of port %0d bank %0d is 0x%02h on the bus after its write, expected 0x%02h",
            tap,
            port,
            bank,
            seen,
            expected_taps[port][bank][tap]
            ));
    end
  endtask

  // Every tap on the bus matches the accepted writes. Port 1 of the minimal
  // build is checked for zero every cycle instead.
  task automatic check_taps_bus();
    logic [7:0] seen;
    @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == 1 && !PORT1_EN) continue;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int t = 0; t < MAX_TAPS; t++) begin
          seen = bus_tap(p, b, t);
          check(seen == expected_taps[p][b][t], $sformatf(
                "front end tap %0d of port %0d bank %0d is 0x%02h, expected 0x%02h",
                t,
                p,
                b,
                seen,
                expected_taps[p][b][t]
                ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // ---- Reset values and access types ----
  task automatic test_registers();
    logic          [31:0] rdata;
    logic                 error;
    logic          [31:0] value;
    logic          [ 3:0] strb;
    logic          [31:0] expected;
    pa_blank_cfg_t        blank_expected;
    build_register_table();

    foreach (registers[i]) begin
      expect_read(registers[i].addr, registers[i].reset_value, {registers[i].name, " reset value"});
    end
    for (int c = 0; c < NUM_CODE_BUFS; c++) begin
      expect_read(code_address(c, 0), '0, "code word read");
      expect_read(code_address(c, CODE_WORDS - 1), '0, "code word read");
    end

    // Writes of all ones and all zeros, then random values and strobes
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_RW) begin
        write(registers[i].addr, 32'hFFFF_FFFF);
        note_tap_write(registers[i].addr, 32'hFFFF_FFFF, 4'hF);
        expect_read(registers[i].addr, registers[i].mask, {registers[i].name, " after all ones"});
        write(registers[i].addr, 32'h0);
        note_tap_write(registers[i].addr, 32'h0, 4'hF);
        expect_read(registers[i].addr, 32'h0, {registers[i].name, " after zero"});
        expected = 32'h0;
        for (int k = 0; k < 4; k++) begin
          value = $urandom;
          strb  = 4'($urandom);
          write_strb(registers[i].addr, value, strb, ERR_NONE);
          note_tap_write(registers[i].addr, value, strb);
          expected = ((expected & ~strobe_mask(strb)) | (value & strobe_mask(strb))) &
              registers[i].mask;
          expect_read(registers[i].addr, expected, $sformatf(
                      "%s after strobe %04b", registers[i].name, strb));
        end
        write(registers[i].addr, 32'h0);
        note_tap_write(registers[i].addr, 32'h0, 4'hF);
      end else if (registers[i].access == ACCESS_RO) begin
        write(registers[i].addr, 32'hFFFF_FFFF);
        expect_read(registers[i].addr, registers[i].reset_value, {
                    registers[i].name, " after a write"});
      end
    end

    // Write-only registers read as zero with work outstanding
    write(REG_IRQ_ENABLE, 32'h7);
    expect_read(REG_CMD, '0, "CMD");
    expect_read(REG_ABORT, '0, "ABORT");
    write(REG_IRQ_ENABLE, 32'h0);
    check(started_jobs.size() == 0 && abort_count == 0, "register sweep started or aborted a job");
    check(code_log.size() == 0, "register sweep wrote a code buffer");
    check_taps_bus();

    // Port settings reach the front end
    if (BLANKING_EN) begin
      blank_expected.enable    = 1'b1;
      blank_expected.threshold = 5'h13;
      blank_expected.hold      = 8'h2A;
      write(port_address(0, PORT_BLANK_CFG), 32'h8000_2A13);
      idle(2);
      check(fecfg0.blank_cfg == blank_expected, "port 0 blanking settings");
      write(port_address(0, PORT_BLANK_CFG), 32'h0);
    end else begin
      check(fecfg0.blank_cfg == '0 && fecfg1.blank_cfg == '0,
            "blanking settings in a build without blanking");
    end
    write(port_address(0, PORT_BANK1_NTAPS), 32'h0000_0011);
    idle(2);
    check(fecfg0.ntaps_m1[1] == 5'h11 && fecfg0.ntaps_m1[0] == 5'h0, "port 0 tap counts");
    if (PORT1_EN) begin
      write(port_address(1, PORT_BANK0_NTAPS), 32'h0000_001F);
      idle(2);
      check(fecfg1.ntaps_m1[0] == 5'h1F, "port 1 tap counts");
    end else begin
      check(fecfg1.ntaps_m1 == '0, "port 1 tap counts in a build without port 1");
    end
  endtask

  // ---- Address map holes ----
  task automatic test_address();
    logic [15:0] holes [$];
    logic [31:0] rdata;
    logic        error;
    holes = '{
        16'h001C,
        16'h003C,
        16'h0070,
        16'h007C,
        16'h00A8,
        16'h00FC,
        16'h0110,
        16'h013C,
        16'h0190,
        16'h01BC,
        16'h0200,
        16'h0FFC,
        16'h1500,
        16'h17FC,
        16'h1D00,
        16'h1FFC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    foreach (holes[i]) begin
      command(32'(1) << CMD_POP, ERR_POP_EMPTY);
      read(holes[i], rdata, error);
      check(error && rdata == '0, $sformatf(
            "read of hole 0x%04h: pslverr %0b data 0x%08h", holes[i], error, rdata));
      check_error(ERR_ADDRESS);
      command(32'(1) << CMD_POP, ERR_POP_EMPTY);
      write(holes[i], 32'hFFFF_FFFF, ERR_ADDRESS);
    end
    check(code_log.size() == 0, "a refused write reached a code buffer");
  endtask

  // ---- Submit validation ----
  task automatic submit_case(input pa_job_t job, input pa_error_e expected, input string what);
    logic [31:0] rdata;
    logic        error;
    stage(job);
    command(32'(1) << CMD_SUBMIT, expected);
    read(REG_STATUS, rdata, error);
    check(rdata[2:0] == ((expected == ERR_NONE) ? 3'd1 : 3'd0), $sformatf(
          "%s: QUEUED is %0d", what, rdata[2:0]));
    if (expected == ERR_NONE) begin
      check(jobs.head_valid && jobs.head == job, $sformatf(
            "%s: queued job differs from the staged one", what));
    end
    command(32'(1) << CMD_FLUSH);
  endtask

  task automatic test_validation();
    pa_job_t   job;
    pa_job_t   base;
    pa_error_e bad_absent;
    int        bad_partials[4];
    bad_partials = '{0, 7, 17, 31};
    base = base_job(8'h11);

    submit_case(base, ERR_NONE, "base job");

    job = base;
    job.tag = 8'hFF;
    job.k_m1 = 6'd63;
    job.dump_shift = 4'd15;
    job.mag_shift = 4'd15;
    job.excl = 4'd15;
    job.code_steps_m1 = 8'd255;
    job.dopp_steps_m1 = 8'd255;
    job.presum_log2 = 2'd3;
    job.tap_bank = 1'b1;
    job.code_buf = 1'b1;
    job.sec_code = 32'hFFFF_FFFF;
    job.carr_start = 32'hFFFF_FFFF;
    job.carr_step = 32'hFFFF_FFFF;
    job.lobe = 32'hFFFF_FFFF;
    submit_case(job, ERR_NONE, "full-range fields at their tops");

    // Periods
    job = base;
    job.periods_m1 = 2'd1;
    submit_case(job, ERR_RANGE, "BPSK(10) with two periods");
    job = base;
    job.mode = MODE_BPSK1;
    job.periods_m1 = 2'd3;
    job.code_len = 14'd1023;
    submit_case(job, ERR_NONE, "BPSK(1) with four periods");
    job = base;
    job.mode = MODE_BOC_SIDE;
    job.periods_m1 = 2'd3;
    job.code_len = 14'd4092;
    submit_case(job, ERR_NONE, "side-band BOC with four periods");

    // Partials
    foreach (bad_partials[i]) begin
      job = base;
      job.npart = 5'(bad_partials[i]);
      submit_case(job, ERR_RANGE, $sformatf("P = %0d", job.npart));
    end
    job = base;
    job.npart = 5'd8;
    submit_case(job, ERR_NONE, "P = 8");
    job = base;
    job.npart = 5'd16;
    submit_case(job, ERR_NONE, "P = 16");

    // Shifts
    job = base;
    job.out_shift = 5'd23;
    submit_case(job, ERR_NONE, "OUT_SHIFT = 23");
    job = base;
    job.out_shift = 5'd24;
    submit_case(job, ERR_RANGE, "OUT_SHIFT = 24");
    job = base;
    job.out_shift = 5'd31;
    submit_case(job, ERR_RANGE, "OUT_SHIFT = 31");

    // Code length and start chip
    job = base;
    job.code_len = 14'd0;
    submit_case(job, ERR_RANGE, "L = 0");
    job = base;
    job.code_len = 14'd15;
    submit_case(job, ERR_RANGE, "L = 15");
    job = base;
    job.code_len = 14'd16;
    submit_case(job, ERR_NONE, "L = 16");
    job = base;
    job.code_len = 14'd10231;
    submit_case(job, ERR_RANGE, "L = 10231");
    job = base;
    job.code_len = 14'h3FFF;
    submit_case(job, ERR_RANGE, "L = 16383");
    job = base;
    job.code_len = 14'd1023;
    job.start_chip = 14'd1022;
    submit_case(job, ERR_NONE, "START_CHIP = L - 1");
    job = base;
    job.code_len = 14'd1023;
    job.start_chip = 14'd1023;
    submit_case(job, ERR_RANGE, "START_CHIP = L");
    job = base;
    job.start_chip = 14'h3FFF;
    submit_case(job, ERR_RANGE, "START_CHIP = 16383");

    // Start sample
    job = base;
    job.start_sample = 3'd1;
    submit_case(job, ERR_NONE, "START_SAMPLE 1 at 2 per chip");
    job = base;
    job.start_sample = 3'd2;
    submit_case(job, ERR_RANGE, "START_SAMPLE 2 at 2 per chip");
    job = base;
    job.mode = MODE_BOC_SIDE;
    job.code_len = 14'd4092;
    job.start_sample = 3'd2;
    submit_case(job, ERR_RANGE, "START_SAMPLE 2 in side-band BOC");
    if (BOC_DIRECT_EN) begin
      job = base;
      job.mode = MODE_BOC_DIR;
      job.code_len = 14'd4092;
      job.start_sample = 3'd5;
      submit_case(job, ERR_NONE, "START_SAMPLE 5 in direct BOC");
      job.start_sample = 3'd6;
      submit_case(job, ERR_RANGE, "START_SAMPLE 6 in direct BOC");
      job.start_sample = 3'd7;
      submit_case(job, ERR_RANGE, "START_SAMPLE 7 in direct BOC");
    end

    // Secondary code
    job = base;
    job.sec_len_m1 = 5'd4;
    job.sec_start = 5'd4;
    submit_case(job, ERR_NONE, "SEC_START = SEC_LEN");
    job = base;
    job.sec_len_m1 = 5'd4;
    job.sec_start = 5'd5;
    submit_case(job, ERR_RANGE, "SEC_START > SEC_LEN");
    job = base;
    job.sec_len_m1 = 5'd31;
    job.sec_start = 5'd31;
    submit_case(job, ERR_NONE, "SEC_START = 31");
    job = base;
    job.sec_len_m1 = 5'd0;
    job.sec_start = 5'd1;
    submit_case(job, ERR_RANGE, "SEC_START 1 of 1");

    // Code rate
    job = base;
    job.rate = 32'h0;
    submit_case(job, ERR_RANGE, "RATE = 0");
    job = base;
    job.rate = 32'h1;
    submit_case(job, ERR_NONE, "RATE = 1");
    job = base;
    job.rate = 32'h4100_0000;
    submit_case(job, ERR_NONE, "RATE at its top");
    job = base;
    job.rate = 32'h4100_0001;
    submit_case(job, ERR_RANGE, "RATE above its top");
    job = base;
    job.rate = 32'hFFFF_FFFF;
    submit_case(job, ERR_RANGE, "RATE all ones");

    // Code Doppler
    job = base;
    job.cdopp_start = 32'h0010_0000;
    submit_case(job, ERR_NONE, "CDOPP_START = 2^20");
    job = base;
    job.cdopp_start = 32'h0010_0001;
    submit_case(job, ERR_RANGE, "CDOPP_START = 2^20 + 1");
    job = base;
    job.cdopp_start = 32'hFFF0_0000;
    submit_case(job, ERR_NONE, "CDOPP_START = -2^20");
    job = base;
    job.cdopp_start = 32'hFFEF_FFFF;
    submit_case(job, ERR_RANGE, "CDOPP_START = -2^20 - 1");
    job = base;
    job.cdopp_start = 32'h8000_0000;
    submit_case(job, ERR_RANGE, "CDOPP_START = -2^31");
    job = base;
    job.cdopp_step = 32'h0000_1000;
    submit_case(job, ERR_NONE, "CDOPP_STEP = 2^12");
    job = base;
    job.cdopp_step = 32'h0000_1001;
    submit_case(job, ERR_RANGE, "CDOPP_STEP = 2^12 + 1");
    job = base;
    job.cdopp_step = 32'hFFFF_F000;
    submit_case(job, ERR_NONE, "CDOPP_STEP = -2^12");
    job = base;
    job.cdopp_step = 32'hFFFF_EFFF;
    submit_case(job, ERR_RANGE, "CDOPP_STEP = -2^12 - 1");
    job = base;
    job.cdopp_step = 32'h7FFF_FFFF;
    submit_case(job, ERR_RANGE, "CDOPP_STEP = 2^31 - 1");

    // Absent features, ahead of range errors
    bad_absent = PORT1_EN ? ERR_NONE : ERR_ABSENT;
    job = base;
    job.port = 1'b1;
    submit_case(job, bad_absent, "port 1");
    job = base;
    job.port = 1'b1;
    job.npart = 5'd3;
    submit_case(job, PORT1_EN ? ERR_RANGE : ERR_ABSENT, "port 1 with P = 3");
    job = base;
    job.mode = MODE_BOC_DIR;
    job.code_len = 14'd4092;
    submit_case(job, BOC_DIRECT_EN ? ERR_NONE : ERR_ABSENT, "direct BOC");
    job = base;
    job.mode = MODE_BOC_DIR;
    job.code_len = 14'd4092;
    job.rate = 32'h0;
    submit_case(job, BOC_DIRECT_EN ? ERR_RANGE : ERR_ABSENT, "direct BOC with RATE = 0");

    // The staging registers keep their values after a submit
    stage(base);
    command(32'(1) << CMD_SUBMIT);
    begin
      logic [11:0][31:0] words;
      words = job_words(base);
      for (int w = 0; w < 12; w++)
      expect_read(job_address(w), words[w], "staging word after a submit");
    end
    command(32'(1) << CMD_FLUSH);
  endtask

  // ---- Queue, order, flush ----
  task automatic expect_queued(input int count, input string what);
    logic [31:0] rdata;
    logic        error;
    read(REG_STATUS, rdata, error);
    check(int'(rdata[2:0]) == count, $sformatf(
          "%s: QUEUED is %0d, expected %0d", what, rdata[2:0], count));
  endtask

  task automatic run_queue(input int count);
    seq_go = 1'b1;
    for (int i = 0; i < count; i++) begin
      idle(3);
      finish_job();
    end
    idle(3);
    seq_go = 1'b0;
  endtask

  task automatic test_queue();
    pa_job_t job;
    pa_job_t expected_order[$];

    // Fill, overflow, and drain in order
    for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
      job = base_job(8'(8'h20 + i));
      job.code_buf = 1'(i);
      job.tap_bank = 1'(i >> 1);
      stage(job);
      command(32'(1) << CMD_SUBMIT);
      expected_order.push_back(job);
      expect_queued(i + 1, "filling the queue");
    end
    job = base_job(8'h2F);
    stage(job);
    command(32'(1) << CMD_SUBMIT, ERR_QUEUE_FULL);
    job.npart = 5'd2;
    stage(job);
    command(32'(1) << CMD_SUBMIT, ERR_QUEUE_FULL);
    expect_queued(4, "after a refused submit");

    run_queue(4);
    check(started_jobs.size() == 4, $sformatf("%0d jobs started, expected 4", started_jobs.size()));
    foreach (started_jobs[i]) begin
      check(i < expected_order.size() && started_jobs[i] == expected_order[i], $sformatf(
            "job %0d left the queue out of order or changed", i));
    end
    expect_queued(0, "after the queue drained");
    started_jobs.delete();
    expected_order.delete();

    // A submit in the cycle of a start sees the queue after the start
    for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
      job = base_job(8'(8'h30 + i));
      stage(job);
      command(32'(1) << CMD_SUBMIT);
      expected_order.push_back(job);
    end
    job = base_job(8'h34);
    stage(job);
    expected_order.push_back(job);
    hook_start_request = 1;
    command(32'(1) << CMD_SUBMIT);
    check(started_jobs.size() == 1, "head did not start with the submit");
    expect_queued(4, "submit in the cycle of a start");
    finish_job();
    run_queue(4);
    check(started_jobs.size() == 5, $sformatf("%0d jobs started, expected 5", started_jobs.size()));
    foreach (started_jobs[i]) begin
      check(started_jobs[i].tag == expected_order[i].tag, $sformatf(
            "start %0d has tag 0x%02h", i, started_jobs[i].tag));
    end
    started_jobs.delete();
    expected_order.delete();

    // Flush drops the jobs that have not started
    for (int i = 0; i < 3; i++) begin
      stage(base_job(8'(8'h40 + i)));
      command(32'(1) << CMD_SUBMIT);
    end
    command(32'(1) << CMD_FLUSH);
    expect_queued(0, "after a flush");
    seq_go = 1'b1;
    idle(10);
    seq_go = 1'b0;
    check(started_jobs.size() == 0, "a flushed job started");

    // A flush in the cycle of a start keeps the started job
    for (int i = 0; i < 3; i++) begin
      stage(base_job(8'(8'h50 + i)));
      command(32'(1) << CMD_SUBMIT);
    end
    hook_start_request = 1;
    command(32'(1) << CMD_FLUSH);
    expect_queued(0, "flush in the cycle of a start");
    check(started_jobs.size() == 1 && started_jobs[0].tag == 8'h50,
          "the job started with the flush was dropped");
    finish_job();
    started_jobs.delete();

    // FLUSH and SUBMIT in one write leave the new job alone in the queue
    for (int i = 0; i < 2; i++) begin
      stage(base_job(8'(8'h60 + i)));
      command(32'(1) << CMD_SUBMIT);
    end
    stage(base_job(8'h6F));
    command((32'(1) << CMD_FLUSH) | (32'(1) << CMD_SUBMIT));
    expect_queued(1, "flush with submit");
    run_queue(1);
    check(started_jobs.size() == 1 && started_jobs[0].tag == 8'h6F,
          "flush with submit kept the wrong job");
    started_jobs.delete();

    // Commands act only with byte 0 strobed
    stage(base_job(8'h70));
    write_strb(REG_CMD, 32'(1) << CMD_SUBMIT, 4'b1110, ERR_NONE);
    expect_queued(0, "SUBMIT without byte 0");
    command(32'(1) << CMD_SUBMIT);
    write_strb(REG_CMD, 32'(1) << CMD_FLUSH, 4'b0010, ERR_NONE);
    expect_queued(1, "FLUSH without byte 0");
    write_strb(REG_CMD, 32'(1) << CMD_POP, 4'b1110, ERR_NONE);
    command(32'(1) << CMD_FLUSH);
  endtask

  // ---- Results and POP ----
  task automatic expect_head(input pa_report_t report, input bit valid, input string what);
    logic [9:0][31:0] words;
    words = valid ? report_words(report) : '0;
    for (int w = 0; w < RESULT_WORDS; w++) begin
      expect_read(REG_RESULT + 16'(4 * w), words[w], $sformatf("%s RESULT%0d", what, w));
    end
  endtask

  task automatic test_results();
    pa_report_t        first;
    pa_report_t        second;
    pa_report_t        third;
    logic       [31:0] rdata;
    logic              error;

    command(32'(1) << CMD_POP, ERR_POP_EMPTY);
    expect_head('0, 1'b0, "empty FIFO");

    first  = random_report(1'b0);
    second = random_report(1'b1);
    push_report(first);
    push_report(second);
    read(REG_STATUS, rdata, error);
    check(rdata[7:4] == 4'd2, "STATUS.RESULTS after two reports");
    expect_head(first, 1'b1, "first report");
    command(32'(1) << CMD_POP);
    expect_head(second, 1'b1, "second report");
    command(32'(1) << CMD_POP);
    expect_head('0, 1'b0, "after two pops");
    command(32'(1) << CMD_POP, ERR_POP_EMPTY);

    // A pop in the cycle of a write pops the old head
    push_report(first);
    push_data = second;
    hook_push_request = 1;
    command(32'(1) << CMD_POP);
    read(REG_STATUS, rdata, error);
    check(rdata[7:4] == 4'd1, "STATUS.RESULTS after a pop that met a write");
    expect_head(second, 1'b1, "pop that met a write");
    command(32'(1) << CMD_POP);

    // A pop of an empty FIFO in the cycle of a write is refused
    third = random_report(1'b0);
    push_data = third;
    hook_push_request = 1;
    command(32'(1) << CMD_POP, ERR_POP_EMPTY);
    expect_head(third, 1'b1, "refused pop that met a write");
    command(32'(1) << CMD_POP);

    // Several commands in one write: POP, FLUSH, SUBMIT in that order
    stage(base_job(8'h80));
    command((32'(1) << CMD_POP) | (32'(1) << CMD_SUBMIT), ERR_POP_EMPTY);
    expect_queued(1, "refused POP with SUBMIT");
    push_report(first);
    begin
      pa_job_t job;
      job = base_job(8'h81);
      job.npart = 5'd4;
      stage(job);
    end
    command((32'(1) << CMD_POP) | (32'(1) << CMD_SUBMIT), ERR_RANGE);
    expect_head('0, 1'b0, "POP with refused SUBMIT");
    expect_queued(1, "POP with refused SUBMIT");
    command((32'(1) << CMD_POP) | (32'(1) << CMD_SUBMIT), ERR_RANGE);
    command(32'(1) << CMD_FLUSH);
    for (int i = 0; i < 3; i++) begin
      stage(base_job(8'(8'h90 + i)));
      command(32'(1) << CMD_SUBMIT);
    end
    push_report(first);
    stage(base_job(8'h9F));
    command((32'(1) << CMD_POP) | (32'(1) << CMD_FLUSH) | (32'(1) << CMD_SUBMIT));
    expect_queued(1, "POP, FLUSH and SUBMIT");
    expect_head('0, 1'b0, "POP, FLUSH and SUBMIT");
    run_queue(1);
    check(started_jobs.size() == 1 && started_jobs[0].tag == 8'h9F,
          "POP, FLUSH and SUBMIT kept the wrong job");
    started_jobs.delete();
  endtask

  // ---- Abort ----
  task automatic test_abort();
    logic [31:0] rdata;
    logic        error;

    write(REG_ABORT, 32'h0, ERR_ABORT_SEQ);
    stage(base_job(8'hA0));
    command(32'(1) << CMD_SUBMIT);
    seq_go = 1'b1;
    idle(3);
    seq_go = 1'b0;
    check(jobs.running && jobs.running_seq == 3'd0,
          "first job after reset did not start with sequence 0");

    write(REG_ABORT, 32'h1, ERR_ABORT_SEQ);
    write(REG_ABORT, 32'hFFFF_FFF9, ERR_ABORT_SEQ);
    hook_last_request = 1;
    write(REG_ABORT, 32'h0, ERR_ABORT_SEQ);
    write_strb(REG_ABORT, 32'h0, 4'b1110, ERR_NONE);
    check(abort_count == 0, "a refused abort reached the sequencer");
    write(REG_ABORT, 32'hFFFF_FFF8);
    check(abort_count == 1 && aborted_seq == 3'd0,
          "accepted abort did not reach the sequencer once");
    write(REG_ABORT, 32'h0, ERR_ABORT_SEQ);
    check(abort_count == 1, "second abort of the same job was accepted");
    finish_job();

    // The next job gets sequence 1
    stage(base_job(8'hA1));
    command(32'(1) << CMD_SUBMIT);
    seq_go = 1'b1;
    idle(3);
    seq_go = 1'b0;
    write(REG_ABORT, 32'h0, ERR_ABORT_SEQ);
    write(REG_ABORT, 32'h1);
    check(abort_count == 2, "abort of sequence 1 not accepted");
    read(REG_STATUS, rdata, error);
    check(rdata[8] && rdata[11:9] == 3'd1, "STATUS.RUNNING and RUN_SEQ");
    finish_job();
    started_jobs.delete();
  endtask

  // ---- Tap banks and code buffers in use ----
  task automatic test_busy();
    pa_job_t        job;
    logic    [31:0] rdata;
    logic           error;
    logic    [31:0] value;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == 1 && !PORT1_EN) continue;
      for (int b = 0; b < NUM_BANKS; b++) begin
        job          = base_job(8'(8'hB0 + 2 * p + b));
        job.port     = 1'(p);
        job.tap_bank = 1'(b);
        job.code_buf = 1'(b);
        stage(job);
        command(32'(1) << CMD_SUBMIT);

        for (int phase = 0; phase < 3; phase++) begin
          // Phase 0: queued. Phase 1: started and busy. Phase 2: done.
          pa_error_e bank_error;
          pa_error_e code_error;
          if (phase == 1) begin
            seq_go = 1'b1;
            idle(3);
            seq_go = 1'b0;
            check(jobs.busy, "job did not start");
          end
          if (phase == 2) finish_job();
          bank_error = (phase < 2) ? ERR_BANK_BUSY : ERR_NONE;
          code_error = (phase < 2) ? ERR_CODE_BUSY : ERR_NONE;

          read(port_address(p, b ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS), value, error);
          write(port_address(p, b ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS), value ^ 32'h1F,
                bank_error);
          expect_read(port_address(p, b ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS),
                      (phase < 2) ? value : value ^ 32'h1F, "NTAPS after a write to a bank in use");
          for (int w = 0; w < 8; w++) begin
            logic [15:0] addr;
            logic [ 3:0] strb;
            addr = port_address(p, (b ? PORT_BANK1_TAPS : PORT_BANK0_TAPS) + 16'(4 * w));
            strb = 4'($urandom_range(1, 15));
            read(addr, value, error);
            write_strb(addr, ~value, strb, bank_error);
            if (phase < 2) expect_read(addr, value, "tap word after a refused write");
            else note_tap_write(addr, ~value, strb);
          end
          write(port_address(p, b ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS), 32'h0, bank_error);
          check_taps_bus();

          // The other bank of the port, and the same bank of the other port
          write(port_address(p, b ? PORT_BANK0_NTAPS : PORT_BANK1_NTAPS), 32'h5);
          expect_read(port_address(p, b ? PORT_BANK0_NTAPS : PORT_BANK1_NTAPS), 32'h5,
                      "NTAPS of a free bank");
          write(port_address(p, b ? PORT_BANK0_NTAPS : PORT_BANK1_NTAPS), 32'h0);
          if (PORT1_EN) begin
            write(port_address(1 - p, b ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS), 32'h7);
            write(port_address(1 - p, b ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS), 32'h0);
          end
          if (BLANKING_EN) write(port_address(p, PORT_BLANK_CFG), 32'h0000_0101);
          write(port_address(p, PORT_BLANK_CFG), 32'h0);

          // Code buffers
          code_log.delete();
          write(code_address(b, 17), 32'hC0DE_0000 + 32'(phase), code_error);
          write_strb(code_address(b, 18), 32'hFFFF_FFFF, 4'b0111,
                     (phase < 2) ? ERR_CODE_BUSY : ERR_RANGE);
          write(code_address(1 - b, 5), 32'h1234_5678);
          idle(2);
          if (phase < 2) begin
            check(code_log.size() == 1, $sformatf(
                  "code writes seen: %0d, expected 1", code_log.size()));
            if (code_log.size() >= 1) begin
              check(
                  code_log[0].buffer == 1'(1 - b) && code_log[0].addr == 9'd5 &&
                    code_log[0].data == 32'h1234_5678 && code_log[0].strb == 4'hF,
                  "code write to the free buffer");
            end
          end else begin
            check(code_log.size() == 2, $sformatf(
                  "code writes seen: %0d, expected 2", code_log.size()));
            if (code_log.size() == 2) begin
              check(
                  code_log[0].buffer == 1'(b) && code_log[0].addr == 9'd17 &&
                    code_log[0].data == 32'hC0DE_0002 && code_log[0].strb == 4'hF,
                  "code write to a freed buffer");
              check(
                  code_log[1].buffer == 1'(1 - b) && code_log[1].addr == 9'd5 &&
                    code_log[1].data == 32'h1234_5678,
                  "code write to the free buffer");
            end
          end
        end
        started_jobs.delete();
      end
    end

    // Port 1 of the minimal build ignores writes without refusing them
    if (!PORT1_EN) begin
      write(port_address(1, PORT_BANK0_NTAPS), 32'h1F);
      write(port_address(1, PORT_BANK0_TAPS), 32'hFFFF_FFFF);
      write(port_address(1, PORT_BLANK_CFG), 32'hFFFF_FFFF);
      expect_read(port_address(1, PORT_BANK0_NTAPS), '0, "absent port 1 NTAPS");
      expect_read(port_address(1, PORT_BANK0_TAPS), '0, "absent port 1 taps");
      expect_read(port_address(1, PORT_BLANK_CFG), '0, "absent port 1 BLANK_CFG");
    end

    // Last code word and the word past it
    code_log.delete();
    write(code_address(0, CODE_WORDS - 1), 32'hFEED_F00D);
    write(code_address(1, CODE_WORDS), 32'hFEED_F00D, ERR_ADDRESS);
    idle(2);
    check(code_log.size() == 1 && code_log[0].addr == 9'(CODE_WORDS - 1), "last code word write");
    read(code_address(0, CODE_WORDS - 1), rdata, error);
    check(!error && rdata == '0, "code word read back");
  endtask

  // ---- Taps on the bus and a job behind tap writes ----
  // The job is staged first, so that its submit follows the last tap write
  // at once. It is offered and starts without waiting for the taps, while
  // the other bank of its port is rewritten.
  task automatic test_tap_bus();
    pa_job_t        job;
    logic    [31:0] value;
    logic    [ 3:0] strb;
    logic    [15:0] addr;
    int             port;

    check_taps_bus();
    port = PORT1_EN ? 1 : 0;
    for (int round = 0; round < 2; round++) begin
      job          = base_job(8'hC0);
      job.port     = 1'(port);
      job.tap_bank = 1'(round);
      stage(job);
      for (int w = 15; w >= 0; w--) begin
        value = $urandom;
        strb  = (w < 2) ? 4'hF : 4'($urandom_range(1, 15));
        write_strb(port_address(port, PORT_BANK0_TAPS + 16'(4 * w)), value, strb, ERR_NONE);
        note_tap_write(port_address(port, PORT_BANK0_TAPS + 16'(4 * w)), value, strb);
      end
      command(32'(1) << CMD_SUBMIT);
      check(jobs.head_valid, "head withheld after tap writes");
      check_taps_at_start = 1;
      seq_go = 1'b1;
      idle(2);
      seq_go = 1'b0;
      check_taps_at_start = 0;
      check(started_jobs.size() == 1, "job behind tap writes did not start");
      for (int w = 0; w < 8; w++) begin
        value = $urandom;
        addr  = port_address(port, PORT_BANK0_TAPS + 16'(32 * (1 - round) + 4 * w));
        write(addr, value);
        note_tap_write(addr, value, 4'hF);
        addr = port_address(port, PORT_BANK0_TAPS + 16'(32 * round + 4 * w));
        write(addr, value, ERR_BANK_BUSY);
      end
      check_taps_bus();
      finish_job();
      started_jobs.delete();
    end
    check_taps_bus();
  endtask

  // ---- Interrupt ----
  task automatic expect_irq(input bit expected, input string what);
    @(negedge clk);
    check(irq == expected, $sformatf("%s: irq is %0b", what, irq));
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    logic        error;

    write(REG_IRQ_STATUS, 32'h6);
    expect_irq(1'b0, "nothing enabled");
    write(REG_IRQ_ENABLE, 32'h7);
    expect_irq(1'b0, "all enabled, nothing pending");

    // RESULT follows the FIFO and ignores writes
    push_report(random_report(1'b0));
    expect_irq(1'b1, "result available");
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with one report");
    write(REG_IRQ_STATUS, 32'h7);
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.RESULT after a write of ones");
    write(REG_IRQ_ENABLE, 32'h6);
    expect_irq(1'b0, "result masked");
    write(REG_IRQ_ENABLE, 32'h1);
    expect_irq(1'b1, "result enabled alone");
    command(32'(1) << CMD_POP);
    expect_irq(1'b0, "FIFO emptied");

    // JOB_DONE from a report flagged LAST, cleared by writing one
    write(REG_IRQ_ENABLE, 32'h2);
    push_report(random_report(1'b0));
    expect_read(REG_IRQ_STATUS, 32'h1, "a report without LAST");
    expect_irq(1'b0, "report without LAST");
    push_report(random_report(1'b1));
    expect_read(REG_IRQ_STATUS, 32'h3, "a report with LAST");
    expect_irq(1'b1, "job done");
    write_strb(REG_IRQ_STATUS, 32'h2, 4'b1110, ERR_NONE);
    expect_read(REG_IRQ_STATUS, 32'h3, "JOB_DONE after a clear without byte 0");
    write(REG_IRQ_STATUS, 32'h4);
    expect_read(REG_IRQ_STATUS, 32'h3, "JOB_DONE after a clear of ERROR");
    write(REG_IRQ_STATUS, 32'h2);
    expect_read(REG_IRQ_STATUS, 32'h1, "JOB_DONE after its clear");
    expect_irq(1'b0, "job done cleared");

    // A clear in the cycle of a set leaves the bit set
    command(32'(1) << CMD_POP);
    command(32'(1) << CMD_POP);
    push_data = random_report(1'b1);
    hook_push_request = 1;
    write(REG_IRQ_STATUS, 32'h2);
    expect_read(REG_IRQ_STATUS, 32'h3, "JOB_DONE cleared in the cycle of its set");
    expect_irq(1'b1, "job done set and cleared together");
    write(REG_IRQ_STATUS, 32'h2);
    command(32'(1) << CMD_POP);

    // ERROR from any refusal
    write(REG_IRQ_ENABLE, 32'h4);
    expect_irq(1'b0, "no error yet");
    read(16'h0020, rdata, error);
    check(error, "hole read not refused");
    expect_irq(1'b1, "refused read");
    expect_read(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after a refusal");
    write(REG_IRQ_STATUS, 32'h4);
    expect_irq(1'b0, "error cleared");
    expect_read(REG_ERROR, 32'(ERR_ADDRESS), "ERROR keeps its code after the clear");
    write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // ---- Status fields ----
  task automatic test_status();
    stub_held     = 1'b1;
    stub_reserved = 4'd8;
    push_report(random_report(1'b0));
    push_report(random_report(1'b0));
    push_report(random_report(1'b0));
    stage(base_job(8'hD0));
    command(32'(1) << CMD_SUBMIT);
    command(32'(1) << CMD_SUBMIT);
    expect_read(REG_STATUS, {
                11'b0, 1'b0, 4'd8, 2'b0, seq_port_q, 1'b1, seq_number_q, 1'b0, 4'd3, 1'b0, 3'd2},
                "STATUS");
    stub_held     = 1'b0;
    stub_reserved = 4'd5;
    seq_go        = 1'b1;
    idle(3);
    seq_go = 1'b0;
    check(jobs.running && !seq_port_q, "status job did not start");
    expect_read(REG_STATUS, {
                11'b0, 1'b1, 4'd5, 2'b0, 1'b0, 1'b0, seq_number_q, 1'b1, 4'd3, 1'b0, 3'd1},
                "STATUS with a job running");
    finish_job();
    expect_read(REG_STATUS, {
                11'b0, 1'b0, 4'd5, 2'b0, 1'b0, 1'b0, seq_number_q, 1'b0, 4'd3, 1'b0, 3'd1},
                "STATUS after the job");
    command(32'(1) << CMD_FLUSH);
    for (int i = 0; i < 3; i++) command(32'(1) << CMD_POP);
    stub_reserved = 4'd0;
    started_jobs.delete();
  endtask

  // ---- Reset in mid-traffic and accesses in the first cycle after it ----
  task automatic test_reset();
    logic [31:0] rdata;
    logic        error;

    stage(base_job(8'hE0));
    command(32'(1) << CMD_SUBMIT);
    command(32'(1) << CMD_SUBMIT);
    push_report(random_report(1'b1));
    write(REG_IRQ_ENABLE, 32'h7);
    write(port_address(0, PORT_BANK1_TAPS), 32'h1122_3344);
    note_tap_write(port_address(0, PORT_BANK1_TAPS), 32'h1122_3344, 4'hF);

    // A transfer during reset never completes
    @(negedge clk);
    rst_n       = 1'b0;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = REG_IRQ_ENABLE;
    apb.pwdata  = 32'h7;
    apb.pstrb   = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    for (int i = 0; i < 4; i++) begin
      check(apb.pready == 1'b0 && irq == 1'b0, "pready or irq high during reset");
      @(negedge clk);
    end
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apply_reset();

    // Write in the first cycle with rst_n high
    apb_transfer(1'b1, REG_IRQ_ENABLE, 32'h5, 4'hF, 1'b1, rdata, error);
    check(!error, "first-cycle write refused");
    expect_read(REG_IRQ_ENABLE, 32'h5, "IRQ_ENABLE written in the first cycle after reset");
    expect_read(REG_STATUS, 32'h0, "STATUS after a reset in mid-traffic");
    expect_read(port_address(0, PORT_BANK1_TAPS), 32'h0, "taps after reset");
    write(REG_IRQ_ENABLE, 32'h0);

    // Read in the first cycle with rst_n high
    @(negedge clk);
    rst_n = 1'b0;
    apply_reset();
    apb_transfer(1'b0, REG_ID, '0, 4'h0, 1'b1, rdata, error);
    check(!error && rdata == {16'h5041, 4'd1, 4'd0, 5'b0, BLANKING_EN, BOC_DIRECT_EN, PORT1_EN},
          "first-cycle read of ID");

    // Submit in the first transfer after reset, back to back with staging
    stage(base_job(8'hE1));
    command(32'(1) << CMD_SUBMIT);
    expect_queued(1, "submit after reset");
    command(32'(1) << CMD_FLUSH);
    check_taps_bus();

    // Resets of 1 to 4 cycles from the access cycle of a code write, and of
    // 1 and 2 cycles from the second access cycle of a read
    for (int cycles = 1; cycles <= 4; cycles++) begin
      reset_in_access(1'b1, code_address(0, 7 + cycles), 32'hA5A5_0000 + 32'(cycles), 0,
                      cycles, rdata, error);
      check(!error, "code write held over a reset refused");
      idle(2);
      check(code_log.size() == 1, $sformatf(
            "code writes after a %0d-cycle reset: %0d, expected 1", cycles, code_log.size()));
      if (code_log.size() == 1) begin
        check(code_log[0].buffer == 1'b0 && code_log[0].addr == 9'(7 + cycles) &&
                code_log[0].data == 32'hA5A5_0000 + 32'(cycles) && code_log[0].strb == 4'hF,
              "code write held over a reset");
      end
    end
    for (int cycles = 1; cycles <= 2; cycles++) begin
      reset_in_access(1'b0, REG_ID, '0, 1, cycles, rdata, error);
      check(!error && rdata == {16'h5041, 4'd1, 4'd0, 5'b0, BLANKING_EN, BOC_DIRECT_EN, PORT1_EN},
            "read of ID held over a reset");
    end
  endtask

  // ---- Back-to-back transfers ----
  task automatic test_back_to_back();
    logic    [31:0]       rdata;
    logic                 error;
    pa_job_t              job;
    logic    [11:0][31:0] words;
    job   = base_job(8'hF0);
    words = job_words(job);
    @(negedge clk);
    for (int w = 0; w < 12; w++) begin
      apb_transfer(1'b1, job_address(w), words[w], 4'hF, 1'b1, rdata, error);
      apb.psel = 1'b1;
    end
    apb_transfer(1'b1, REG_CMD, 32'(1) << CMD_SUBMIT, 4'hF, 1'b1, rdata, error);
    check(!error, "back-to-back submit refused");
    apb_transfer(1'b0, REG_STATUS, '0, 4'h0, 1'b1, rdata, error);
    check(rdata[2:0] == 3'd1, "back-to-back submit not queued");
    apb_transfer(1'b0, REG_JOB_RATE, '0, 4'h0, 1'b1, rdata, error);
    check(rdata == job.rate, "back-to-back read of RATE");
    apb.psel = 1'b0;
    command(32'(1) << CMD_FLUSH);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    blank_count_value[0] = 32'h0BAD_0123;
    blank_count_value[1] = 32'h0BAD_4567;
    stub_held            = 1'b0;
    stub_reserved        = 4'd0;
    push_data            = '0;
    apb.psel             = 1'b0;
    apb.penable          = 1'b0;
    apb.pwrite           = 1'b0;
    apb.paddr            = '0;
    apb.pwdata           = '0;
    apb.pstrb            = '0;
    apb.pprot            = '0;
    rst_n                = 1'b0;
    apply_reset();

    if (test_name == "all" || test_name == "registers") begin
      $display("%0t: test registers", $time);
      test_registers();
    end
    if (test_name == "all" || test_name == "address") begin
      $display("%0t: test address", $time);
      test_address();
    end
    if (test_name == "all" || test_name == "validation") begin
      $display("%0t: test validation", $time);
      test_validation();
    end
    if (test_name == "all" || test_name == "queue") begin
      $display("%0t: test queue", $time);
      test_queue();
    end
    if (test_name == "all" || test_name == "results") begin
      $display("%0t: test results", $time);
      test_results();
    end
    if (test_name == "all" || test_name == "abort") begin
      $display("%0t: test abort", $time);
      apply_reset();
      test_abort();
    end
    if (test_name == "all" || test_name == "busy") begin
      $display("%0t: test busy", $time);
      test_busy();
    end
    if (test_name == "all" || test_name == "taps") begin
      $display("%0t: test taps", $time);
      test_tap_bus();
    end
    if (test_name == "all" || test_name == "irq") begin
      $display("%0t: test irq", $time);
      test_irq();
    end
    if (test_name == "all" || test_name == "status") begin
      $display("%0t: test status", $time);
      test_status();
    end
    if (test_name == "all" || test_name == "back_to_back") begin
      $display("%0t: test back_to_back", $time);
      test_back_to_back();
    end
    if (test_name == "all" || test_name == "reset") begin
      $display("%0t: test reset", $time);
      test_reset();
    end

    idle(5);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s, %0d checks", test_name, checks);
    end else begin
      $display("TEST FAILED: %s, %0d of %0d checks failed", test_name, errors, checks);
    end
    $finish;
  end

endmodule
