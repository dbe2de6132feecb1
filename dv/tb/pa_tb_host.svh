// ============================================================================
// pa_tb_host.svh : APB host with register, job and report tasks
// ============================================================================

class pa_tb_host extends pa_tb_apb_host;

  // ---- Shared state ----
  pa_tb_scoreboard       scoreboard;
  pa_tb_stream           streams     [    NUM_PORTS];
  pa_tb_blanker          blankers    [    NUM_PORTS];
  bit                    code_shadow [NUM_CODE_BUFS] [MAX_CODE_LEN];
  bit              [7:0] tap_shadow  [    NUM_PORTS] [   NUM_BANKS] [MAX_TAPS];
  int                    ntaps_shadow[    NUM_PORTS] [   NUM_BANKS];
  pa_tb_job              submitted   [            $];

  // ---- Report reader state ----
  bit                    reader_on;
  bit                    reader_hold;
  bit                    reader_busy;
  int                    poll_gap;
  longint                arrivals    [            $];
  int                    seen;
  int                    popped;

  function new(virtual pa_tb_bus_if bus);
    super.new(bus, REG_ERROR);
    reader_on   = 0;
    reader_hold = 0;
    reader_busy = 0;
    poll_gap    = 8;
    seen        = 0;
    popped      = 0;
    foreach (ntaps_shadow[p, b]) ntaps_shadow[p][b] = 0;
    foreach (tap_shadow[p, b, t]) tap_shadow[p][b][t] = 0;
  endfunction

  virtual function string error_name(int code);
    pa_error_e name = pa_error_e'(code);
    return name.name();
  endfunction

  // ---- Shadows of code buffers and tap banks ----
  virtual function void shadow_write(bit [ADDR_W-1:0] address, bit [31:0] data, bit [3:0] strobe);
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

endclass
