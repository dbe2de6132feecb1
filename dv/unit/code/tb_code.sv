// ============================================================================
// tb_code.sv : random replica window test for pa_code
// ============================================================================

module tb_code;
  import pa_pkg::*;

  parameter bit BOC_DIRECT_EN = 1'b1;
  parameter int PASSES = 28;

  localparam int LOAD_LIMIT = 1200;
  localparam int FOLD_CYCLES = NUM_FOLDS;

  // --------------------------------------------------------------------------
  // Clock, reset and interfaces
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pa_codewr_if writes ();
  pa_preload_if preload ();
  pa_window_if window ();

  pa_code #(
      .BOC_DIRECT_EN(BOC_DIRECT_EN)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .writes (writes.code),
      .preload(preload.code),
      .window (window.code)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  // A pass is the job's code settings plus its start r0 = n0 + E. The bit of
  // replica sample r follows the schedule formula, with nothing shared with
  // the counters of the design.
  typedef struct {
    logic        buffer;
    longint      length;
    longint      spc;
    bit          boc;
    logic [31:0] sec_code;
    longint      sec_len;
    longint      sec_start;
    longint      r0;
    int          samples;
  } pass_t;

  logic [31:0] code_words[NUM_CODE_BUFS][512];

  function automatic bit replica(pass_t p, longint r);
    longint chip;
    longint period;
    int     sec;
    bit     sub;
    chip   = (r / p.spc) % p.length;
    period = r / (p.spc * p.length);
    sec    = int'((p.sec_start + period) % p.sec_len);
    sub    = p.boc && ((r % 6) >= 3);
    return code_words[p.buffer][int'(chip/32)][int'(chip%32)] ^ p.sec_code[sec] ^ sub;
  endfunction

  function automatic pa_precfg_t start_cfg(pass_t p);
    pa_precfg_t cfg;
    cfg.code_buf   = p.buffer;
    cfg.code_len   = CHIP_W'(p.length);
    cfg.six_spc    = (p.spc == 6);
    cfg.boc        = p.boc;
    cfg.sec_code   = p.sec_code;
    cfg.sec_len_m1 = 5'(p.sec_len - 1);
    cfg.chip       = CHIP_W'((p.r0 / p.spc) % p.length);
    cfg.sample     = SUBCHIP_W'(p.r0 % p.spc);
    cfg.sec_index  = SEC_IDX_W'((p.sec_start + p.r0 / (p.spc * p.length)) % p.sec_len);
    return cfg;
  endfunction

  string test_name;

  // The wrap test keeps to codes shorter than the window, so every pass
  // wraps many times and steps the secondary chip at each wrap.
  function automatic int pick_length();
    int choice;
    choice = (test_name == "wrap") ? $urandom_range(0, 5) : $urandom_range(0, 11);
    case (choice)
      0:       return MIN_CODE_LEN;
      1:       return 17;
      2:       return 31;
      3:       return 32;
      4:       return 33;
      5:       return 97;
      6:       return 1023;
      7:       return 4092;
      8:       return MAX_CODE_LEN;
      9:       return 32 * $urandom_range(1, 40) + 1;
      default: return $urandom_range(MIN_CODE_LEN, MAX_CODE_LEN);
    endcase
  endfunction

  function automatic pass_t random_pass();
    pass_t  p;
    longint span;
    p.buffer = 1'($urandom_range(0, 1));
    p.length = longint'(pick_length());
    if (BOC_DIRECT_EN && ($urandom_range(0, 3) == 0)) begin
      p.spc = 6;
      p.boc = 1'b1;
    end else begin
      p.spc = 2;
      p.boc = 1'b0;
    end
    p.sec_len   = ($urandom_range(0, 3) == 0) ? 1 : longint'($urandom_range(1, MAX_SEC_LEN));
    p.sec_code  = $urandom();
    p.sec_start = longint'($urandom_range(0, int'(p.sec_len) - 1));
    span        = longint'(p.spc) * p.length;

    // Starts just short of a period end make the window wrap past the code end.
    if ((test_name == "wrap") || ($urandom_range(0, 1) == 0)) begin
      p.r0 = span * longint'($urandom_range(1, 40)) - longint'($urandom_range(1, 1100));
      if (p.r0 < 0) p.r0 = 0;
    end else begin
      p.r0 = longint'($urandom_range(0, 200000));
    end
    p.samples = ($urandom_range(0, 7) == 0) ? $urandom_range(2000, 4000) : $urandom_range(20, 700);
    return p;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus state
  // --------------------------------------------------------------------------
  int                    errors;
  int                    checks;
  int                    passes_started;
  int                    load_max;

  // Filter side
  bit                    active_valid;
  pass_t                 active;
  bit                    expected        [];
  int                    advances;
  int                    samples_done;
  int                    fold;
  int                    gap;
  bit                    reading;
  int                    advance_delay;

  // Preload side
  bit                    pending_valid;
  bit                    pending_loaded;
  pass_t                 pending;
  int                    request_age;
  int                    request_delay;
  int                    rerequest_delay;

  // Read check of the previous cycle
  bit                    check_slice;
  logic  [NUM_LANES-1:0] check_bits;
  int                    check_base;
  bit                    expect_swapped;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endfunction

  function automatic void begin_pass();
    active_valid  = 1'b1;
    active        = pending;
    pending_valid = 1'b0;
    expected      = new[active.samples + NUM_HYP + 1];
    foreach (expected[k]) expected[k] = replica(active, active.r0 + longint'(k));
    advances      = 0;
    samples_done  = 0;
    fold          = 0;
    gap           = 0;
    reading       = 1'b1;
    advance_delay = -1;
    passes_started++;
    request_delay = $urandom_range(0, 400);
  endfunction

  function automatic void reset_model();
    active_valid    = 1'b0;
    pending_valid   = 1'b0;
    pending_loaded  = 1'b0;
    reading         = 1'b0;
    advance_delay   = -1;
    request_delay   = 0;
    rerequest_delay = -1;
    check_slice     = 1'b0;
    expect_swapped  = 1'b0;
  endfunction

  function automatic bit buffer_free(logic buffer);
    if (active_valid && (active.buffer == buffer)) return 1'b0;
    if (pending_valid && (pending.buffer == buffer)) return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // One cycle of stimulus, driven after the falling edge
  // --------------------------------------------------------------------------
  task automatic cycle();
    @(negedge clk);
    step();
  endtask

  task automatic step();
    bit want_swap;
    bit can_swap;

    // Checks on the previous cycle
    if (check_slice) begin
      checks++;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (window.slice[l] !== check_bits[l]) begin
          fail($sformatf(
               "slice bit %0d: got %b, expected %b (k+h = %0d, r0 %0d, L %0d, spc %0d)",
               l,
               window.slice[l],
               check_bits[l],
               check_base + l,
               active.r0,
               active.length,
               active.spc
               ));
          break;
        end
      end
    end
    if (preload.swapped !== expect_swapped) fail("swapped pulse wrong");
    if (pending_valid && !pending_loaded && preload.done) begin
      if (request_age < NUM_HYP) fail($sformatf("done %0d cycles after the request", request_age));
      pending_loaded = 1'b1;
      if (request_age > load_max) load_max = request_age;
    end
    if (pending_valid && !pending_loaded && (request_age > LOAD_LIMIT)) begin
      fail($sformatf("preload not done after %0d cycles", request_age));
      pending_loaded = 1'b1;
    end
    if (!pending_valid && preload.done) fail("done without a pending preload");

    writes.write       = 1'b0;
    writes.buffer      = 1'b0;
    writes.addr        = '0;
    writes.data        = '0;
    writes.strb        = 4'hF;
    preload.request    = 1'b0;
    window.read        = 1'b0;
    window.fold_select = '0;
    window.advance     = 1'b0;
    window.swap        = 1'b0;
    check_slice        = 1'b0;
    expect_swapped     = 1'b0;
    request_age++;

    // Filter: 16 fold reads per sample, then the advance
    want_swap = 1'b0;
    if (active_valid && reading) begin
      window.read = 1'b1;
      window.fold_select = {FOLD_COPIES{NUM_FOLDS'(1'b1) << fold}};
      check_slice = 1'b1;
      check_base = advances + fold * NUM_LANES;
      for (int l = 0; l < NUM_LANES; l++) check_bits[l] = expected[check_base+l];
      if (fold == FOLD_CYCLES - 1) begin
        reading       = 1'b0;
        advance_delay = ($urandom_range(0, 1) != 0) ? 0 : $urandom_range(1, 6);
      end else begin
        fold++;
      end
    end
    if (active_valid && (advance_delay == 0)) begin
      window.advance = 1'b1;
      advances++;
      samples_done++;
      advance_delay = -1;
      gap           = ($urandom_range(0, 1) != 0) ? 0 : $urandom_range(1, 12);
      if (samples_done == active.samples) begin
        want_swap = 1'b1;
      end
    end else if (active_valid && (advance_delay > 0)) begin
      advance_delay--;
    end else if (active_valid && !reading && (advance_delay < 0)) begin
      if (samples_done == active.samples) begin
        want_swap = 1'b1;
      end else if (gap == 0) begin
        reading = 1'b1;
        fold    = 0;
      end else begin
        gap--;
      end
    end
    if (!active_valid) want_swap = 1'b1;

    // Swap when the next window is loaded, possibly with the last advance
    can_swap = pending_valid && pending_loaded && (passes_started < PASSES);
    if (want_swap && can_swap && ($urandom_range(0, 3) != 0)) begin
      window.swap    = 1'b1;
      expect_swapped = 1'b1;
      pending_loaded = 1'b0;
      begin_pass();
    end

    // Preload of the next pass, sometimes restarted midway
    if (!pending_valid && (passes_started < PASSES)) begin
      if (request_delay == 0) begin
        pending         = random_pass();
        pending_valid   = 1'b1;
        pending_loaded  = 1'b0;
        request_age     = 0;
        preload.request = 1'b1;
        preload.cfg     = start_cfg(pending);
        rerequest_delay = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 1300) : -1;
      end else begin
        request_delay--;
      end
    end else if (pending_valid && (rerequest_delay >= 0) && !window.swap) begin
      if (rerequest_delay == 0) begin
        pending         = random_pass();
        pending_loaded  = 1'b0;
        request_age     = 0;
        preload.request = 1'b1;
        preload.cfg     = start_cfg(pending);
        rerequest_delay = -1;
      end else begin
        rerequest_delay--;
      end
    end

    // Host writes to a buffer that no generator reads
    if ($urandom_range(0, 5) == 0) begin
      logic buffer;
      buffer = 1'($urandom_range(0, 1));
      if (buffer_free(buffer)) begin
        writes.write = 1'b1;
        writes.buffer = buffer;
        writes.addr = CODE_ADDR_W'($urandom_range(0, CODE_WORDS - 1));
        writes.data = $urandom();
        code_words[buffer][writes.addr] = writes.data;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic run_until(int pass_count);
    while ((passes_started < pass_count) || (active_valid && (samples_done < active.samples))) begin
      cycle();
    end
  endtask

  task automatic idle_inputs();
    writes.write       = 1'b0;
    writes.buffer      = 1'b0;
    writes.addr        = '0;
    writes.data        = '0;
    writes.strb        = 4'hF;
    preload.request    = 1'b0;
    preload.cfg        = '0;
    window.read        = 1'b0;
    window.fold_select = '0;
    window.advance     = 1'b0;
    window.swap        = 1'b0;
  endtask

  initial begin
    int reset_pass;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    errors         = 0;
    checks         = 0;
    passes_started = 0;
    load_max       = 0;
    request_age    = 0;
    reset_model();
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // Both buffers start full of random words, written while in reset as the
    // RAM ignores the reset.
    for (int b = 0; b < NUM_CODE_BUFS; b++) begin
      for (int w = 0; w < 512; w++) begin
        code_words[b][w] = $urandom();
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int b = 0; b < NUM_CODE_BUFS; b++) begin
      for (int w = 0; w < CODE_WORDS; w++) begin
        writes.write  = 1'b1;
        writes.buffer = 1'(b);
        writes.addr   = CODE_ADDR_W'(w);
        writes.data   = code_words[b][w];
        @(negedge clk);
      end
    end
    writes.write = 1'b0;

    // First half, then a reset in mid-pass, then the rest
    reset_pass   = PASSES / 2;
    run_until(reset_pass);
    repeat ($urandom_range(1, 700)) cycle();
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    reset_model();
    if (preload.done !== 1'b0) fail("done high after reset");
    step();
    run_until(PASSES);
    repeat (4) cycle();

    $display("tb_code: %0d passes, %0d slice checks, longest preload %0d cycles, BOC_DIRECT_EN %0d",
             passes_started, checks, load_max, BOC_DIRECT_EN);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
