// ============================================================================
// tb_peak.sv : random peak search and result FIFO test for pa_peak
// ============================================================================

module tb_peak;
  import pa_pkg::*;

  parameter int JOBS = 30;

  localparam int LATENCY_LIMIT = 100;

  // --------------------------------------------------------------------------
  // Clock, reset and interfaces
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pa_cell_if cells ();
  pa_result_if results ();

  pa_peak dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cells  (cells.peak),
      .results(results.peak)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  typedef logic [CELL_W-1:0] row_t[NUM_BINS];

  row_t       rows    [NUM_HYP];
  pa_report_t expected[      $];

  function automatic pa_report_t model_report(pa_desc_t desc);
    pa_report_t report;
    int         value   [NUM_HYP];
    int         bin     [NUM_HYP];
    int         peak_hyp[      $];
    int         excl;
    longint     noise;
    bit         is_peak;

    report       = '0;
    report.rec   = desc.rec;
    report.flags = desc.flags;
    if (desc.rec.aborted || desc.flags.overrun) return report;

    // Row maxima, lowest bin on a tie
    noise = 0;
    for (int h = 0; h < NUM_HYP; h++) begin
      value[h] = -1;
      for (int b = 0; b < NUM_BINS; b++) begin
        noise += longint'(rows[h][b]);
        if (int'(rows[h][b]) > value[h]) begin
          value[h] = int'(rows[h][b]);
          bin[h]   = b;
        end
      end
    end

    // Peaks: strictly above the left neighbours, at least the right ones
    excl = int'(desc.cfg.excl);
    for (int h = 0; h < NUM_HYP; h++) begin
      is_peak = 1'b1;
      for (int d = 1; d <= excl; d++) begin
        if ((h - d >= 0) && (value[h-d] >= value[h])) is_peak = 1'b0;
        if ((h + d < NUM_HYP) && (value[h+d] > value[h])) is_peak = 1'b0;
      end
      if (is_peak) peak_hyp.push_back(h);
    end

    // Four largest, lower hypothesis first among equals
    for (int slot = 0; slot < NUM_PEAKS; slot++) begin
      int best;
      best = -1;
      foreach (peak_hyp[i]) begin
        if ((best < 0) || (value[peak_hyp[i]] > value[peak_hyp[best]]) ||
            ((value[peak_hyp[i]] == value[peak_hyp[best]]) && (peak_hyp[i] < peak_hyp[best]))) begin
          best = i;
        end
      end
      if (best >= 0) begin
        report.peaks[slot].value = CELL_W'(value[peak_hyp[best]]);
        report.peaks[slot].hyp   = HYP_W'(peak_hyp[best]);
        report.peaks[slot].bin   = BIN_W'(bin[peak_hyp[best]]);
        report.npeaks            = report.npeaks + 3'd1;
        peak_hyp.delete(best);
      end
    end
    report.noise = NOISE_W'(noise);
    return report;
  endfunction

  // --------------------------------------------------------------------------
  // Row patterns
  // --------------------------------------------------------------------------
  // Small value sets and plateaus make ties between rows and between bins.
  function automatic void make_rows(int pattern);
    int run_left;
    int run_value;
    run_left  = 0;
    run_value = 0;
    for (int h = 0; h < NUM_HYP; h++) begin
      if (run_left == 0) begin
        run_left  = $urandom_range(1, 40);
        run_value = $urandom_range(0, 9);
      end
      run_left--;
      for (int b = 0; b < NUM_BINS; b++) begin
        case (pattern)
          0: rows[h][b] = CELL_W'($urandom_range(0, 3));
          1: rows[h][b] = CELL_W'($urandom_range(0, CELL_MAX));
          2:
          rows[h][b] = ($urandom_range(0, 200) == 0) ? CELL_W'($urandom_range(100, 120)) :
              CELL_W'($urandom_range(0, 20));
          3: rows[h][b] = CELL_W'(CELL_MAX);
          4: rows[h][b] = '0;
          5: rows[h][b] = (b == (h % NUM_BINS)) ? CELL_W'(run_value) : CELL_W'(0);
          6:
          rows[h][b] = (((h < 2) || (h > NUM_HYP - 3)) && (b == run_value)) ?
                                CELL_W'($urandom_range(500, 501)) : CELL_W'($urandom_range(0, 499));
          default: rows[h][b] = CELL_W'(run_value + $urandom_range(0, 1));
        endcase
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors;
  int reports_checked;
  int written_total;
  int pops_total;
  int max_count;
  int max_latency;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, what);
  endfunction

  function automatic string show(pa_report_t r);
    string text;
    text = $sformatf(
        "seq %0d pass %0d last %0d aborted %0d flags %b npeaks %0d noise %0d |",
        r.rec.seq,
        r.rec.pass,
        r.rec.last_job,
        r.rec.aborted,
        r.flags,
        r.npeaks,
        r.noise
    );
    for (int s = 0; s < NUM_PEAKS; s++) begin
      text = {
        text, $sformatf(" (%0d h%0d b%0d)", r.peaks[s].value, r.peaks[s].hyp, r.peaks[s].bin)
      };
    end
    return text;
  endfunction

  // Host side: pops at a random rate with long pauses, and checks every
  // written pulse and the count.
  bit popping;
  int pop_phase;
  int written_index;
  int last_row_cycle;
  int cycle_count;
  bit latency_armed;

  task automatic host_cycle();
    if (results.written === 1'b1) begin
      if (written_index >= expected.size()) begin
        fail("report written with none expected");
      end else if (results.written_last !== expected[written_index].rec.last_job) begin
        fail("written_last differs from the report's last-job flag");
      end
      if (latency_armed) begin
        if (cycle_count - last_row_cycle > max_latency) max_latency = cycle_count - last_row_cycle;
        if (cycle_count - last_row_cycle > LATENCY_LIMIT) begin
          fail($sformatf("report %0d cycles after the last row", cycle_count - last_row_cycle));
        end
        latency_armed = 1'b0;
      end
      written_index++;
      written_total++;
    end else if (results.written_last === 1'b1) begin
      fail("written_last without written");
    end
    if (results.count !== 4'(written_total - pops_total)) begin
      fail($sformatf("count %0d, expected %0d", results.count, written_total - pops_total));
    end
    if (results.head_valid !== (written_total != pops_total)) fail("head_valid wrong");
    if (int'(results.count) > max_count) max_count = int'(results.count);

    if (pop_phase == 0) begin
      popping   = ($urandom_range(0, 2) != 0);
      pop_phase = $urandom_range(50, 6000);
    end
    pop_phase--;

    results.pop = 1'b0;
    if (results.head_valid && popping && ($urandom_range(0, 3) == 0)) begin
      results.pop = 1'b1;
      if (results.head !== expected[0]) begin
        fail($sformatf(
             "report mismatch\n  got      %s\n  expected %s", show(results.head), show(expected[0])
             ));
      end
      expected.pop_front();
      written_index--;
      reports_checked++;
      pops_total++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Descriptor and row source
  // --------------------------------------------------------------------------
  string             test_name;
  logic  [SEQ_W-1:0] seq;
  int                sent;

  task automatic cycle();
    @(negedge clk);
    cycle_count++;
    cells.desc_valid = 1'b0;
    cells.row_valid  = 1'b0;
    host_cycle();
  endtask

  task automatic send_desc(pa_desc_t desc);
    // Hold until an entry is free, as the control's reservation would.
    while (sent - pops_total >= RESULT_DEPTH) cycle();
    cells.desc_valid = 1'b1;
    cells.desc       = desc;
    expected.push_back(model_report(desc));
    sent++;
    cycle();
  endtask

  task automatic send_pass(pa_desc_t desc, int spacing);
    int ties[5] = '{0, 3, 4, 5, 7};
    int sat_row = $urandom_range(0, 4 * NUM_HYP);
    make_rows((test_name == "ties") ? ties[$urandom_range(0, 4)] : $urandom_range(0, 7));
    send_desc(desc);
    // Saturation of the last interval, reported with the rows from sat_row on
    if (sat_row < NUM_HYP) expected[$].flags.nc_sat = 1'b1;
    for (int h = 0; h < NUM_HYP; h++) begin
      repeat (spacing - 1) cycle();
      cells.row_valid  = 1'b1;
      cells.row_hyp    = HYP_W'(h);
      cells.row_nc_sat = desc.flags.nc_sat || (h >= sat_row);
      for (int b = 0; b < NUM_BINS; b++) cells.row_cells[b] = rows[h][b];
      if (h == NUM_HYP - 1) begin
        last_row_cycle = cycle_count;
        latency_armed  = 1'b1;
      end
      cycle();
    end
  endtask

  function automatic pa_desc_t random_desc(int pass, bit last, bit aborted);
    pa_desc_t desc;
    desc                = '0;
    desc.rec.tag        = TAG_W'($urandom());
    desc.rec.seq        = seq;
    desc.rec.port       = 1'($urandom());
    desc.rec.pass       = PASS_W'(pass);
    desc.rec.last_job   = last;
    desc.rec.aborted    = aborted;
    desc.rec.start      = {16'($urandom()), 32'($urandom())};
    desc.rec.blanked    = $urandom();
    desc.cfg.dump_shift = 4'($urandom());
    desc.cfg.npart      = NPART_W'($urandom_range(MIN_PARTIALS, MAX_PARTIALS));
    desc.cfg.mag_shift  = 4'($urandom());
    desc.cfg.excl       = ($urandom_range(0, 3) == 0) ? 4'd15 : 4'($urandom_range(0, 15));
    desc.first_int      = 1'($urandom());
    desc.last_int       = 1'b1;
    desc.flags          = 4'($urandom());
    desc.flags.overrun  = aborted && desc.flags.overrun;
    return desc;
  endfunction

  // An overrun pass comes as its descriptor alone, with no rows
  function automatic pa_desc_t overrun_desc(int pass, bit last);
    pa_desc_t desc;
    desc               = random_desc(pass, last, 1'b0);
    desc.flags.overrun = 1'b1;
    return desc;
  endfunction

  function automatic bit pick_overrun();
    return (test_name == "overrun") ? ($urandom_range(0, 1) == 0) : ($urandom_range(0, 7) == 0);
  endfunction

  // A job has passes, and may end early with an aborted report. Aborted
  // descriptors come back to back and right after the last row of a pass.
  task automatic run_job();
    int passes;
    bit abort;
    int spacing;
    passes = $urandom_range(0, 3);
    if (test_name == "abort") passes = $urandom_range(0, 1);
    abort = (passes == 0) || ($urandom_range(0, 2) == 0);
    for (int p = 0; p < passes; p++) begin
      bit last;
      last = (p == passes - 1) && !abort;
      repeat ($urandom_range(40, 200)) cycle();
      case ($urandom_range(
          0, 5
      ))
        0:       spacing = 1;
        1:       spacing = $urandom_range(17, 24);
        default: spacing = 16;
      endcase
      if (pick_overrun()) begin
        send_desc(overrun_desc(p, last));
      end else begin
        send_pass(random_desc(p, last, 1'b0), spacing);
      end
    end
    if (abort) begin
      if ($urandom_range(0, 1) != 0) repeat ($urandom_range(0, 30)) cycle();
      send_desc(random_desc(passes, 1'b1, 1'b1));
    end
    seq++;
  endtask

  // Reports pile up while the host pauses: a pass, then aborted jobs back to
  // back from the cycle after its last row, until the FIFO is full.
  task automatic burst();
    popping   = 1'b0;
    pop_phase = 3000;
    repeat ($urandom_range(40, 200)) cycle();
    send_pass(random_desc(0, 1'b0, 1'b0), 16);
    send_desc(random_desc(1, 1'b1, 1'b1));
    seq++;
    for (int j = 0; j < RESULT_DEPTH + 2; j++) begin
      if (pick_overrun()) begin
        send_desc(overrun_desc(0, 1'b1));
      end else begin
        send_desc(random_desc(0, 1'b1, 1'b1));
      end
      seq++;
    end
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected.size() != 0) && (wait_cycles < 100000)) begin
      popping   = 1'b1;
      pop_phase = 10;
      cycle();
      wait_cycles++;
    end
    if (expected.size() != 0) fail($sformatf("%0d reports never left", expected.size()));
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    errors           = 0;
    reports_checked  = 0;
    written_total    = 0;
    pops_total       = 0;
    written_index    = 0;
    max_count        = 0;
    max_latency      = 0;
    cycle_count      = 0;
    latency_armed    = 1'b0;
    pop_phase        = 0;
    popping          = 1'b0;
    sent             = 0;
    seq              = SEQ_W'($urandom());
    cells.desc_valid = 1'b0;
    cells.desc       = '0;
    cells.row_valid  = 1'b0;
    cells.row_hyp    = '0;
    cells.row_cells  = '0;
    cells.row_nc_sat = 1'b0;
    results.pop      = 1'b0;
    rst_n            = 1'b0;
    repeat (3) @(negedge clk);

    // A descriptor in the first cycle after reset
    rst_n = 1'b1;
    send_desc(random_desc(0, 1'b1, 1'b1));
    seq++;

    for (int j = 0; j < JOBS / 2; j++) run_job();
    burst();
    if (test_name == "abort") burst();

    // Reset in the middle of a pass's rows, with reports held
    fork
      begin
        popping   = 1'b1;
        pop_phase = $urandom_range(100, 2000);
        run_job();
      end
      begin
        repeat ($urandom_range(2000, 9000)) @(negedge clk);
      end
    join_any
    disable fork;
    $display("tb_peak: reset at cycle %0d with %0d reports held", cycle_count, expected.size());
    rst_n            = 1'b0;
    cells.desc_valid = 1'b0;
    cells.row_valid  = 1'b0;
    results.pop      = 1'b0;
    @(negedge clk);
    expected.delete();
    written_total = 0;
    pops_total    = 0;
    written_index = 0;
    sent          = 0;
    latency_armed = 1'b0;
    pop_phase     = 0;
    rst_n         = 1'b1;
    if (results.head_valid !== 1'b0 || results.count !== 4'd0) fail("FIFO not empty after reset");
    send_desc(random_desc(0, 1'b1, 1'b1));
    seq++;

    burst();
    if (test_name == "abort") burst();
    for (int j = 0; j < JOBS / 2; j++) run_job();
    drain();

    $display("tb_peak: %0d reports checked, largest count %0d, longest scan latency %0d cycles",
             reports_checked, max_count, max_latency);
    if (errors == 0 && reports_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
