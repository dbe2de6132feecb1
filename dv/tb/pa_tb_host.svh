// ============================================================================
// pa_tb_host.svh : APB host with register, job and report tasks
// ============================================================================

class pa_tb_host;
  virtual pa_tb_bus_if       bus;

  // ---- Shared state ----
  pa_tb_scoreboard           scoreboard;
  pa_tb_stream               streams     [    NUM_PORTS];
  pa_tb_blanker              blankers    [    NUM_PORTS];
  semaphore                  bus_lock;
  bit                        code_shadow [NUM_CODE_BUFS] [MAX_CODE_LEN];
  bit                  [7:0] tap_shadow  [    NUM_PORTS] [   NUM_BANKS] [MAX_TAPS];
  int                        ntaps_shadow[    NUM_PORTS] [   NUM_BANKS];
  int                        last_waits;
  longint                    last_done;
  pa_tb_job                  submitted   [            $];
  int                        error_codes [            $];

  // ---- Report reader state ----
  bit                        reader_on;
  bit                        reader_hold;
  bit                        reader_busy;
  int                        poll_gap;
  longint                    arrivals    [            $];
  int                        seen;
  int                        popped;

  function new(virtual pa_tb_bus_if bus);
    this.bus    = bus;
    bus_lock    = new(1);
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = 1'b0;
    bus.paddr   = '0;
    bus.pwdata  = '0;
    bus.pstrb   = '0;
    bus.pprot   = '0;
    reader_on   = 0;
    reader_hold = 0;
    reader_busy = 0;
    poll_gap    = 8;
    seen        = 0;
    popped      = 0;
    foreach (ntaps_shadow[p, b]) ntaps_shadow[p][b] = 0;
    foreach (tap_shadow[p, b, t]) tap_shadow[p][b][t] = 0;
  endfunction

  // ---- Bus transfer ----
  task transfer(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    bus_lock.get(1);
    @(negedge bus.clk);
    transfer_body(write, address, data, strobe, read_data, error);
    bus_lock.put(1);
  endtask

  // Transfer whose access phase is sampled by the edge that ends cycle
  // `at_cycle`, the cycle numbering of the recorded strobes. The bus is taken
  // early, so the report reader cannot delay it.
  task transfer_at(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                   input longint at_cycle, output bit [31:0] read_data, output bit error,
                   input bit [3:0] strobe = 4'hF);
    bus_lock.get(1);
    @(negedge bus.clk);
    if (bus.cycle > at_cycle - 1)
      pa_tb_log::error($sformatf("transfer for cycle %0d asked at cycle %0d", at_cycle, bus.cycle));
    while (bus.cycle < at_cycle - 1) @(negedge bus.clk);
    transfer_body(write, address, data, strobe, read_data, error);
    if (last_done - 1 != at_cycle)
      pa_tb_log::error($sformatf("transfer for cycle %0d took cycle %0d", at_cycle, last_done - 1));
    bus_lock.put(1);
  endtask

  // Inputs change on the falling edge, and outputs are read at the rising
  // edge that completes the transfer. The select drops just after that edge
  // so that a following transfer can start at the next falling edge. The
  // caller holds the bus and starts at a falling edge.
  task transfer_body(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                     input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    int waits = 0;
    bus.psel    = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite  = write;
    bus.paddr   = address;
    bus.pwdata  = write ? data : 32'h0;
    bus.pstrb   = write ? strobe : 4'h0;
    bus.pprot   = 3'b000;
    @(negedge bus.clk);
    bus.penable = 1'b1;
    forever begin
      @(posedge bus.clk);
      if (bus.pready === 1'b1) break;
      waits++;
      if (waits == 64) begin
        pa_tb_log::error(
            $sformatf(
            "APB %s of %h: no bus.pready after 64 cycles", write ? "write" : "read", address));
        break;
      end
    end
    read_data = bus.prdata;
    error     = bus.pslverr;
    if ($isunknown(bus.prdata) && !write)
      pa_tb_log::error($sformatf("APB read of %h returns unknown bits", address));
    if ($isunknown(bus.pslverr))
      pa_tb_log::error($sformatf("APB bus.pslverr unknown at %h", address));
    #1;
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    last_waits  = waits;
    last_done   = bus.cycle;
  endtask

  // Write at a given cycle, with the shadows kept
  task write_at(input bit [ADDR_W-1:0] address, input bit [31:0] data, input longint at_cycle,
                output bit error);
    bit [31:0] ignored;
    transfer_at(1'b1, address, data, at_cycle, ignored, error);
    if (!error) shadow_write(address, data, 4'hF);
  endtask

  task write(input bit [ADDR_W-1:0] address, input bit [31:0] data, output bit error,
             input bit [3:0] strobe = 4'hF);
    bit [31:0] ignored;
    transfer(1'b1, address, data, strobe, ignored, error);
    if (!error) shadow_write(address, data, strobe);
  endtask

  task read(input bit [ADDR_W-1:0] address, output bit [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

  // Write that must be accepted
  task write_ok(input bit [ADDR_W-1:0] address, input bit [31:0] data,
                input bit [3:0] strobe = 4'hF);
    bit error;
    write(address, data, error, strobe);
    if (error) pa_tb_log::error($sformatf("write of %h to %h refused", data, address));
  endtask

  task read_ok(input bit [ADDR_W-1:0] address, output bit [31:0] data);
    bit error;
    read(address, data, error);
    if (error) pa_tb_log::error($sformatf("read of %h refused", address));
  endtask

  // Access that must be refused with the given code
  task expect_refusal(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                      input pa_error_e code, input string what, input bit [3:0] strobe = 4'hF);
    bit [31:0] value;
    bit        error;
    transfer(write, address, data, strobe, value, error);
    if (!error) begin
      pa_tb_log::error($sformatf("%s: accepted, expected error %s", what, code.name()));
      if (write) shadow_write(address, data, strobe);
      return;
    end
    if (!write && value != 0)
      pa_tb_log::error($sformatf("%s: refused read returns %h", what, value));
    read_ok(REG_ERROR, value);
    error_codes.push_back(value[3:0]);
    if (value[3:0] != code)
      pa_tb_log::error($sformatf("%s: ERROR reads %0d, expected %0d", what, value[3:0], code));
  endtask

  // ---- Shadows of code buffers and tap banks ----
  function void shadow_write(bit [ADDR_W-1:0] address, bit [31:0] data, bit [3:0] strobe);
    for (int buffer = 0; buffer < NUM_CODE_BUFS; buffer++) begin
      int base = REG_CODE_BASE + buffer * CODE_STRIDE;
      if (address >= base && address < base + 4 * CODE_WORDS && strobe == 4'hF) begin
        int w = (address - base) / 4;
        for (int i = 0; i < 32; i++)
        if (32 * w + i < MAX_CODE_LEN) code_shadow[buffer][32*w+i] = data[i];
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int base = REG_PORT_BASE + port * PORT_STRIDE;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        int taps_base = base + (bank ? PORT_BANK1_TAPS : PORT_BANK0_TAPS);
        if (address == base + (bank ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS) && strobe[0])
          ntaps_shadow[port][bank] = data[4:0];
        if (address >= taps_base && address < taps_base + 32) begin
          int w = (address - taps_base) / 4;
          for (int b = 0; b < 4; b++) if (strobe[b]) tap_shadow[port][bank][4*w+b] = data[8*b+:8];
        end
      end
    end
  endfunction

  function bit [31:0] tap_word(int port, int bank, int w);
    bit [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = tap_shadow[port][bank][4*w+b];
    return word;
  endfunction

  // ---- Loading ----
  task load_code(input int buffer, input pa_tb_code code);
    int words = (code.length() + 31) / 32;
    for (int w = 0; w < words; w++)
      write_ok(REG_CODE_BASE + buffer * CODE_STRIDE + 4 * w, code.buffer_word(w));
  endtask

  task load_taps(input int port, input int bank, input int taps[]);
    bit [ADDR_W-1:0] base = REG_PORT_BASE + port * PORT_STRIDE;
    for (int w = 0; w < MAX_TAPS / 4; w++) begin
      bit [31:0] word = '0;
      for (int b = 0; b < 4; b++) if (4 * w + b < taps.size()) word[8*b+:8] = taps[4*w+b];
      write_ok(base + (bank ? PORT_BANK1_TAPS : PORT_BANK0_TAPS) + 4 * w, word);
    end
    write_ok(base + (bank ? PORT_BANK1_NTAPS : PORT_BANK0_NTAPS), taps.size() - 1);
  endtask

  // Blanking applies from the next strobe in the model. The specification
  // allows up to four strobes, so tests change it only on quiet samples.
  task blank_config(input int port, input bit enable, input int threshold, input int hold);
    bit [31:0] word = '0;
    word[31]   = enable;
    word[15:8] = hold;
    word[4:0]  = threshold;
    write_ok(REG_PORT_BASE + port * PORT_STRIDE + PORT_BLANK_CFG, word);
    blankers[port].configure(streams[port].size(), enable, threshold, hold);
  endtask

  // ---- Jobs ----
  // Writes the staging registers and submits. An accepted job is handed to
  // the scoreboard with the code and taps it will use.
  task submit(input pa_tb_job job, output bit accepted, output int code);
    bit error;
    stage(job);
    write(REG_CMD, 32'h1 << CMD_SUBMIT, error);
    settle_submit(job, error, accepted, code);
  endtask

  task stage(input pa_tb_job job);
    bit [ADDR_W-1:0] address[12];
    bit [      31:0] data   [12];
    job.staging(address, data);
    foreach (address[r]) write_ok(address[r], data[r]);
  endtask

  // Submit of a staged job at a given cycle
  task submit_at(input pa_tb_job job, input longint at_cycle, output bit accepted, output int code);
    bit        error;
    bit [31:0] ignored;
    transfer_at(1'b1, REG_CMD, 32'h1 << CMD_SUBMIT, at_cycle, ignored, error);
    settle_submit(job, error, accepted, code);
  endtask

  task settle_submit(input pa_tb_job job, input bit error, output bit accepted, output int code);
    bit [31:0] value;
    accepted = !error;
    code     = 0;
    if (error) begin
      read_ok(REG_ERROR, value);
      code = value[3:0];
      error_codes.push_back(code);
      return;
    end
    job.code = new[job.code_len];
    for (int i = 0; i < job.code_len; i++) job.code[i] = code_shadow[job.code_buf][i];
    job.ntaps_m1 = ntaps_shadow[job.port][job.tap_bank];
    for (int t = 0; t < MAX_TAPS; t++) job.taps[t] = $signed(tap_shadow[job.port][job.tap_bank][t]);
    pa_tb_log::info($sformatf("cycle %0d submitted %s", bus.cycle, job.describe()));
    submitted.push_back(job.copy());
    scoreboard.add_job(job.copy());
  endtask

  task submit_ok(input pa_tb_job job);
    bit accepted;
    int code;
    submit(job, accepted, code);
    if (!accepted) pa_tb_log::error($sformatf("submit of %s refused with %0d", job.name, code));
  endtask

  task command(input int bits, output bit error);
    write(REG_CMD, bits, error);
  endtask

  task abort(input int seq, input int port, output bit accepted);
    bit error;
    write(REG_ABORT, seq, error);
    accepted = !error;
    if (accepted) begin
      scoreboard.note_abort(seq, streams[port].size());
      pa_tb_log::info(
          $sformatf(
          "cycle %0d abort of seq %0d accepted at index %0d", bus.cycle, seq, streams[port].size()
          ));
    end
  endtask

  // Abort at a given cycle
  task abort_at(input int seq, input int port, input longint at_cycle, output bit accepted);
    bit        error;
    bit [31:0] ignored;
    transfer_at(1'b1, REG_ABORT, seq, at_cycle, ignored, error);
    accepted = !error;
    if (accepted) begin
      scoreboard.note_abort(seq, streams[port].size());
      pa_tb_log::info(
          $sformatf(
          "cycle %0d abort of seq %0d accepted at index %0d", at_cycle, seq, streams[port].size()));
    end
  endtask

  // ---- Reports ----
  task read_report(output pa_tb_report report);
    bit [31:0] words[RESULT_WORDS];
    foreach (words[w]) read_ok(REG_RESULT + 4 * w, words[w]);
    report = new();
    report.decode(words);
  endtask

  task pop();
    write_ok(REG_CMD, 32'h1 << CMD_POP);
  endtask

  // Polls STATUS, notes when each report is first seen, then reads and pops
  // it unless the reads are held.
  task reader();
    forever begin
      bit          [31:0] status;
      int                 results;
      pa_tb_report        report;
      if (!reader_on) begin
        reader_busy = 0;
        @(posedge bus.clk);
        continue;
      end
      reader_busy = 1;
      read_ok(REG_STATUS, status);
      results = status[7:4];
      while (seen < results) begin
        arrivals.push_back(bus.cycle);
        seen++;
      end
      if (results > 0 && !reader_hold) begin
        read_report(report);
        pop();
        popped++;
        seen--;
        scoreboard.check_report(report, arrivals.pop_front());
      end else begin
        repeat (poll_gap) @(posedge bus.clk);
      end
    end
  endtask

  task stop_reader();
    reader_on = 0;
    while (reader_busy) @(posedge bus.clk);
  endtask

  // Registers return to their reset values, code buffers keep theirs
  function void reset_state();
    arrivals.delete();
    seen = 0;
    foreach (ntaps_shadow[p, b]) ntaps_shadow[p][b] = 0;
    foreach (tap_shadow[p, b, t]) tap_shadow[p][b][t] = 0;
  endfunction

  // Holds a transfer open while bus.rst_n is low and checks that it never
  // completes
  task probe_reset(input int cycles);
    bus_lock.get(1);
    @(negedge bus.clk);
    bus.psel    = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite  = 1'b0;
    bus.paddr   = REG_ID;
    @(negedge bus.clk);
    bus.penable = 1'b1;
    repeat (cycles) begin
      @(posedge bus.clk);
      if (bus.rst_n !== 1'b0) pa_tb_log::error("probe_reset ran past the reset");
      if (bus.pready !== 1'b0) pa_tb_log::error("bus.pready is not low while bus.rst_n is low");
    end
    #1;
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus_lock.put(1);
  endtask

endclass
