// ============================================================================
// tb_fft.sv : unit testbench of the FFT and non-coherent accumulation
// ============================================================================

module tb_fft;
  import pa_pkg::*;

  // ---- Settings ----
  localparam int ROWS = NUM_FOLDS * MAX_PARTIALS;
  localparam int POINTS = NUM_HYP * NUM_BINS;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int IDLE_TIMEOUT = 120_000;
  localparam int MODEL_TOLERANCE = 4;

  // ---- Clock and reset ----
  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $finish;
    end
  end

  // ---- Design ----
  pa_dump_if dump ();
  pa_bin_if spectrum ();
  pa_cell_if cells ();

  pa_fft u_fft (
      .clk     (clk),
      .rst_n   (rst_n),
      .dump    (dump.fft),
      .spectrum(spectrum.fft)
  );

  pa_nc u_nc (
      .clk     (clk),
      .rst_n   (rst_n),
      .spectrum(spectrum.nc),
      .cells   (cells.nc)
  );

  // ---- Expected results ----
  class interval_c;
    pa_desc_t desc;
    int       re   [NUM_HYP][NUM_BINS];
    int       im   [NUM_HYP][NUM_BINS];
  endclass

  class pass_c;
    pa_desc_t desc;
    int       cell_value[NUM_HYP][NUM_BINS];
  endclass

  // ---- Reference model ----
  // The FFT is a direct evaluation of the stage equations with
  // n = 8 n1 + 4 n2 + n3, k = k1 + 2 k2 + 4 k3 and the twiddle
  // W^(n3 (k1 + 2 k2)) rounded to 12 bits. The coherent RAM is a shadow
  // that takes only the rows that the guard must accept.
  //
  // A descriptor is overrun when a row was dropped since the previous one
  // or, unless it opens its pass, when an earlier interval of the pass was
  // overrun. An overrun middle interval is absorbed. An overrun last
  // interval passes through unread, as an aborted one does.
  typedef enum int {
    DESC_ABSORBED,
    DESC_UNREAD,
    DESC_READ
  } desc_fate_e;

  class model_c;
    logic      [DUMP_ROW_W-1:0] shadow          [    ROWS];
    int                         nc_cell         [ NUM_HYP] [NUM_BINS];
    pa_flags_t                  nc_sticky;
    bit                         nc_pass_open;
    bit                         overrun_pending;
    bit                         pass_overrun;
    int                         cos_table       [NUM_BINS];
    int                         sin_table       [NUM_BINS];
    int                         errors;
    interval_c                  spectrum_queue  [       $];
    pass_c                      cells_queue     [       $];

    function new();
      real angle;
      for (int m = 0; m < NUM_BINS; m++) begin
        angle        = 2.0 * 3.14159265358979323846 * m / 16.0;
        cos_table[m] = $rtoi($floor(4096.0 * $cos(angle) + 0.5));
        sin_table[m] = $rtoi($floor(4096.0 * $sin(angle) + 0.5));
      end
      for (int r = 0; r < ROWS; r++) shadow[r] = 'x;
      errors = 0;
      reset();
    endfunction

    function void reset();
      spectrum_queue.delete();
      cells_queue.delete();
      nc_sticky       = '0;
      nc_pass_open    = 1'b0;
      overrun_pending = 1'b0;
      pass_overrun    = 1'b0;
    endfunction

    function void fft(input int xr[NUM_BINS], input int xi[NUM_BINS], output int fr[NUM_BINS],
                      output int fi[NUM_BINS]);
      int ur[2][4], ui[2][4], vr[2][4], vi[2][4];
      int yr[2][2][4], yi[2][2][4];
      int zr[2][2][4], zi[2][2][4];
      int a, b, c, s, rot, pr, pi, k;
      for (int n2 = 0; n2 < 2; n2++) begin
        for (int n3 = 0; n3 < 4; n3++) begin
          ur[n2][n3] = xr[4*n2+n3] + xr[4*n2+n3+8];
          ui[n2][n3] = xi[4*n2+n3] + xi[4*n2+n3+8];
          vr[n2][n3] = xr[4*n2+n3] - xr[4*n2+n3+8];
          vi[n2][n3] = xi[4*n2+n3] - xi[4*n2+n3+8];
        end
      end
      for (int n3 = 0; n3 < 4; n3++) begin
        yr[0][0][n3] = ur[0][n3] + ur[1][n3];
        yi[0][0][n3] = ui[0][n3] + ui[1][n3];
        yr[0][1][n3] = ur[0][n3] - ur[1][n3];
        yi[0][1][n3] = ui[0][n3] - ui[1][n3];
        yr[1][0][n3] = vr[0][n3] + vi[1][n3];
        yi[1][0][n3] = vi[0][n3] - vr[1][n3];
        yr[1][1][n3] = vr[0][n3] - vi[1][n3];
        yi[1][1][n3] = vi[0][n3] + vr[1][n3];
      end
      for (int k1 = 0; k1 < 2; k1++) begin
        for (int k2 = 0; k2 < 2; k2++) begin
          for (int n3 = 0; n3 < 4; n3++) begin
            a = yr[k1][k2][n3];
            b = yi[k1][k2][n3];
            c = cos_table[n3*(k1+2*k2)];
            s = sin_table[n3*(k1+2*k2)];
            zr[k1][k2][n3] = (a * c + b * s + 2048) >>> 12;
            zi[k1][k2][n3] = (b * c - a * s + 2048) >>> 12;
          end
        end
      end
      for (int k1 = 0; k1 < 2; k1++) begin
        for (int k2 = 0; k2 < 2; k2++) begin
          for (int k3 = 0; k3 < 4; k3++) begin
            k     = k1 + 2 * k2 + 4 * k3;
            fr[k] = 0;
            fi[k] = 0;
            for (int n3 = 0; n3 < 4; n3++) begin
              rot = (n3 * k3) % 4;
              a   = zr[k1][k2][n3];
              b   = zi[k1][k2][n3];
              case (rot)
                0: begin
                  pr = a;
                  pi = b;
                end
                1: begin
                  pr = b;
                  pi = -a;
                end
                2: begin
                  pr = -a;
                  pi = -b;
                end
                default: begin
                  pr = -b;
                  pi = a;
                end
              endcase
              fr[k] += pr;
              fi[k] += pi;
            end
          end
        end
      end
    endfunction

    // Floating-point DFT, a sanity check of the model itself
    function void check_fft(input int xr[NUM_BINS], input int xi[NUM_BINS], input int fr[NUM_BINS],
                            input int fi[NUM_BINS]);
      real sr, si, angle;
      for (int k = 0; k < NUM_BINS; k++) begin
        sr = 0.0;
        si = 0.0;
        for (int n = 0; n < NUM_BINS; n++) begin
          angle = 2.0 * 3.14159265358979323846 * n * k / 16.0;
          sr += xr[n] * $cos(angle) + xi[n] * $sin(angle);
          si += xi[n] * $cos(angle) - xr[n] * $sin(angle);
        end
        if ((fr[k] - sr) > MODEL_TOLERANCE || (sr - fr[k]) > MODEL_TOLERANCE ||
            (fi[k] - si) > MODEL_TOLERANCE || (si - fi[k]) > MODEL_TOLERANCE) begin
          $error("model: bin %0d is (%0d, %0d), DFT (%f, %f)", k, fr[k], fi[k], sr, si);
          errors++;
        end
      end
    endfunction

    function int round_shift(int value, int shift);
      if (shift == 0) return value;
      return (value + (1 << (shift - 1))) >>> shift;
    endfunction

    // A row met by a pending or running interval is dropped
    function void write_row(int part, int fold, logic [DUMP_ROW_W-1:0] data, bit busy);
      if (busy) begin
        overrun_pending = 1'b1;
      end else begin
        shadow[part*NUM_FOLDS+fold] = data;
      end
    endfunction

    function logic [DUMP_ROW_W-1:0] make_row(int mode, logic [DUMP_ROW_W-1:0] tone);
      logic [DUMP_ROW_W-1:0] data;
      for (int l = 0; l < NUM_LANES; l++) begin
        case (mode)
          0: begin
            data[l*16+:8]   = 8'($urandom);
            data[l*16+8+:8] = 8'($urandom);
          end
          1: begin
            data[l*16+:8]   = 8'($signed(4'($urandom)));
            data[l*16+8+:8] = 8'($signed(4'($urandom)));
          end
          2: begin
            data[l*16+:8]   = $urandom_range(1) ? 8'sd127 : -8'sd128;
            data[l*16+8+:8] = $urandom_range(1) ? 8'sd127 : -8'sd127;
          end
          default: data[l*16+:16] = tone[l*16+:16];
        endcase
      end
      return data;
    endfunction

    function desc_fate_e push_desc(input pa_desc_t desc);
      interval_c iv;
      pass_c     ps;
      int xr[NUM_BINS], xi[NUM_BINS], fr[NUM_BINS], fi[NUM_BINS];
      int npart, lane, mag, m;
      logic [DUMP_ROW_W-1:0] row;
      pa_flags_t carried;
      bit saturated;
      bit overrun;
      bit final_desc;

      overrun         = desc.flags.overrun || overrun_pending || (!desc.first_int && pass_overrun);
      final_desc      = desc.last_int || desc.rec.aborted;
      overrun_pending = 1'b0;
      pass_overrun    = overrun;
      if (overrun && !final_desc) return DESC_ABSORBED;

      iv                    = new();
      iv.desc               = desc;
      iv.desc.flags.overrun = overrun;
      npart                 = int'(desc.cfg.npart);
      saturated             = 1'b0;

      if (!desc.rec.aborted && !overrun) begin
        for (int h = 0; h < NUM_HYP; h++) begin
          lane = h % NUM_LANES;
          for (int p = 0; p < NUM_BINS; p++) begin
            if (p < npart) begin
              row   = shadow[p*NUM_FOLDS+h/NUM_LANES];
              xr[p] = int'($signed(row[lane*16+:8]));
              xi[p] = int'($signed(row[lane*16+8+:8]));
            end else begin
              xr[p] = 0;
              xi[p] = 0;
            end
          end
          fft(xr, xi, fr, fi);
          if (h % 97 == 0) check_fft(xr, xi, fr, fi);
          for (int k = 0; k < NUM_BINS; k++) begin
            iv.re[h][k] = fr[k];
            iv.im[h][k] = fi[k];
            mag         = fr[k] * fr[k] + fi[k] * fi[k];
            m           = round_shift(mag, int'(desc.cfg.mag_shift));
            if (m > CELL_MAX) begin
              m         = CELL_MAX;
              saturated = 1'b1;
            end
            if (desc.first_int) begin
              nc_cell[h][k] = m;
            end else if (nc_cell[h][k] + m > CELL_MAX) begin
              nc_cell[h][k] = CELL_MAX;
              saturated     = 1'b1;
            end else begin
              nc_cell[h][k] += m;
            end
          end
        end
      end
      spectrum_queue.push_back(iv);

      // Flags of the pass reach the peak search with the last interval's
      // descriptor, which leaves before that interval's own cells. Only
      // intervals of the same pass that were not absorbed add to them.
      carried      = (iv.desc.first_int || !nc_pass_open) ? '0 : nc_sticky;
      nc_sticky    = iv.desc.flags | carried;
      nc_pass_open = !final_desc;
      if (final_desc) begin
        ps            = new();
        ps.desc       = iv.desc;
        ps.desc.flags = iv.desc.flags | carried;
        ps.cell_value = nc_cell;
        cells_queue.push_back(ps);
      end
      if (saturated) nc_sticky.nc_sat = 1'b1;
      return (desc.rec.aborted || overrun) ? DESC_UNREAD : DESC_READ;
    endfunction
  endclass

  model_c                 model;

  // ---- Counters ----
  int                     held;
  int                     held_most;
  int                     open_intervals;
  int                     errors;
  int                     intervals_checked;
  int                     points_checked;
  int                     rows_checked;
  int                     passes_checked;
  int                     overruns_seen;
  int                     aborts_seen;
  int                     absorbed_seen;
  int                     overrun_reports;
  int                     finals_outstanding;

  // ---- Spectrum monitor state ----
  interval_c              current;
  int                     point_index;
  bit                     interval_open;

  // ---- Scenario state ----
  logic      [ TAG_W-1:0] tag;
  logic      [ SEQ_W-1:0] seq;
  logic      [PASS_W-1:0] pass_number;
  logic      [       3:0] pass_mag_shift;
  logic      [       3:0] pass_excl;

  // ---- Driver ----
  // Inputs change on the falling edge with blocking assignments, so that a
  // signal set twice in one time step takes its last value in every
  // simulator.
  task automatic idle_dump();
    dump.row_valid  = 1'b0;
    dump.row_part   = '0;
    dump.row_fold   = '0;
    dump.row_data   = '0;
    dump.desc_valid = 1'b0;
    dump.desc       = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_fft_idle();
    int waited = 0;
    while (open_intervals != 0) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        $error("FFT made no progress for %0d cycles", waited);
        $finish;
      end
    end
  endtask

  // A descriptor that ends a pass owns a result entry, so no more than
  // eight of them are on their way to the peak search, as the control's
  // reservation keeps it.
  task automatic wait_room();
    int waited = 0;
    while (finals_outstanding >= RESULT_DEPTH) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        $error("pass descriptors never left");
        $finish;
      end
    end
  endtask

  // The reader frees the coherent RAM a few cycles before the last point of
  // an interval leaves, which the points do not show. A row due in that
  // window waits until the last point is out, so that the model knows
  // whether it is taken.
  task automatic wait_not_ending();
    while (open_intervals == 1 && interval_open && point_index >= POINTS - 64) @(negedge clk);
  endtask

  // A whole interval of rows; rows met by a pending interval are dropped by
  // the design, so the model keeps its shadow unchanged and flags overrun.
  task automatic write_rows(int npart, int mode, int max_gap = 40);
    logic [DUMP_ROW_W-1:0] tone;
    logic [DUMP_ROW_W-1:0] data;
    int                    gap;
    tone = model.make_row(0, '0);
    for (int p = 0; p < npart; p++) begin
      for (int f = 0; f < NUM_FOLDS; f++) begin
        if (open_intervals == 1 && interval_open && point_index >= POINTS - 64) begin
          dump.row_valid = 1'b0;
          wait_not_ending();
        end
        data = model.make_row(mode, tone);
        model.write_row(p, f, data, open_intervals != 0);
        dump.row_valid = 1'b1;
        dump.row_part  = PART_W'(p);
        dump.row_fold  = FOLD_W'(f);
        dump.row_data  = data;
        @(negedge clk);
        gap = ($urandom_range(3) == 0) ? $urandom_range(3) : 0;
        if (f == NUM_FOLDS - 1) gap += $urandom_range(max_gap);
        if (gap > 0) begin
          dump.row_valid = 1'b0;
          wait_cycles(gap);
        end
      end
    end
    dump.row_valid = 1'b0;
  endtask

  function automatic pa_desc_t make_desc(int npart, bit first, bit last, bit aborted);
    pa_desc_t desc;
    desc                 = '0;
    desc.rec.tag         = tag;
    desc.rec.seq         = seq;
    desc.rec.port        = 1'($urandom);
    desc.rec.pass        = pass_number;
    desc.rec.last_job    = aborted || 1'($urandom);
    desc.rec.aborted     = aborted;
    desc.rec.start       = {16'($urandom), 32'($urandom)};
    desc.rec.blanked     = 32'($urandom);
    desc.cfg.dump_shift  = 4'($urandom);
    desc.cfg.npart       = NPART_W'(npart);
    desc.cfg.mag_shift   = pass_mag_shift;
    desc.cfg.excl        = pass_excl;
    desc.first_int       = first;
    desc.last_int        = last;
    desc.flags.acc_sat   = ($urandom_range(7) == 0);
    desc.flags.dump_clip = ($urandom_range(7) == 0);
    return desc;
  endfunction

  task automatic push_desc(pa_desc_t desc);
    desc_fate_e fate;
    if (desc.last_int || desc.rec.aborted) begin
      wait_room();
      finals_outstanding++;
    end
    fate = model.push_desc(desc);
    if (fate != DESC_ABSORBED) held++;
    if (held > held_most) held_most = held;
    if (fate == DESC_READ) open_intervals++;
    if (fate == DESC_ABSORBED) absorbed_seen++;
    if (desc.rec.aborted) aborts_seen++;
    dump.desc_valid = 1'b1;
    dump.desc       = desc;
    @(negedge clk);
    dump.desc_valid = 1'b0;
  endtask

  function automatic int random_npart();
    return $urandom_range(MAX_PARTIALS, MIN_PARTIALS);
  endfunction

  task automatic new_pass();
    pass_number++;
    pass_mag_shift = ($urandom_range(3) == 0) ? 4'd0 : 4'($urandom_range(10));
    pass_excl      = 4'($urandom);
  endtask

  task automatic new_job();
    tag = 8'($urandom);
    seq++;
    pass_number = '0;
  endtask

  // One clean interval: the FFT is idle, so every row is written.
  task automatic clean_interval(bit first, bit last, int npart = 0);
    int np;
    np = (npart == 0) ? random_npart() : npart;
    wait_fft_idle();
    write_rows(np, $urandom_range(3));
    push_desc(make_desc(np, first, last, 1'b0));
  endtask

  task automatic clean_pass(int intervals);
    new_pass();
    for (int k = 0; k < intervals; k++) begin
      clean_interval(k == 0, k == intervals - 1);
    end
  endtask

  task automatic abort_burst(int count);
    for (int a = 0; a < count; a++) begin
      push_desc(make_desc(random_npart(), 1'($urandom), 1'b1, 1'b1));
      if ($urandom_range(1) == 1) wait_cycles($urandom_range(30));
    end
  endtask

  // ---- Scenarios ----
  task automatic scenario_basic();
    new_job();
    clean_pass(1);
    clean_pass(3);
    new_job();
    clean_pass(2);
    clean_pass(4);
  endtask

  // Several aborted descriptors queue behind an interval that is being read.
  task automatic scenario_abort();
    new_job();
    new_pass();
    clean_interval(1'b1, 1'b0);
    wait_cycles(200);
    abort_burst(3);
    clean_interval(1'b0, 1'b1);
    new_pass();
    clean_interval(1'b1, 1'b0);
    abort_burst(1);
    new_job();
    clean_pass(2);
    new_pass();
    clean_interval(1'b1, 1'b0);
    wait_cycles(5000);
    abort_burst(4);
    clean_pass(1);
  endtask

  // Eight aborts follow a middle interval back to back, before that
  // interval's descriptor has left the reader. The reader then holds one
  // interval and eight pass ends, the most that it can hold.
  task automatic scenario_full();
    new_job();
    new_pass();
    wait_fft_idle();
    while (finals_outstanding != 0) @(negedge clk);
    clean_interval(1'b1, 1'b0);
    for (int a = 0; a < RESULT_DEPTH; a++) begin
      push_desc(make_desc(random_npart(), 1'($urandom), 1'b1, 1'b1));
    end
    if (held_most < RESULT_DEPTH + 1) begin
      $error("the reader held at most %0d descriptors, expected %0d", held_most, RESULT_DEPTH + 1);
      errors++;
    end
    new_job();
    clean_pass(2);
  endtask

  // Rows of the next interval meet an interval that is being read. They are
  // dropped, the middle interval is absorbed and the last one passes unread
  // with OVERRUN.
  task automatic scenario_overrun();
    int np;
    new_job();
    new_pass();
    clean_interval(1'b1, 1'b0, MAX_PARTIALS);
    np = random_npart();
    write_rows(np, 0);
    push_desc(make_desc(np, 1'b0, 1'b0, 1'b0));
    overruns_seen++;
    wait_cycles(3000);
    np = random_npart();
    write_rows(np, 3);
    push_desc(make_desc(np, 1'b0, 1'b1, 1'b0));
    overruns_seen++;
    abort_burst(2);
    clean_pass(2);
  endtask

  task automatic reset_model();
    model.reset();
    held               = 0;
    held_most          = 0;
    open_intervals     = 0;
    finals_outstanding = 0;
  endtask

  // Reset in the middle of a read, then a row in the first cycle after it.
  task automatic scenario_reset();
    new_job();
    clean_pass(1);
    new_pass();
    clean_interval(1'b1, 1'b0, MAX_PARTIALS);
    wait_cycles(4000 + $urandom_range(4000));
    abort_burst(2);
    rst_n = 1'b0;
    idle_dump();
    wait_cycles(3);
    reset_model();
    rst_n = 1'b1;
    new_job();
    new_pass();
    clean_interval(1'b1, 1'b0, MAX_PARTIALS);
    clean_interval(1'b0, 1'b1);
  endtask

  task automatic scenario_random(int steps);
    for (int step = 0; step < steps; step++) begin
      case ($urandom_range(
          5
      ))
        0: new_job();
        1: clean_pass($urandom_range(4, 1));
        2: scenario_abort_short();
        3: scenario_overrun_short();
        default: clean_pass(1);
      endcase
    end
  endtask

  task automatic scenario_abort_short();
    new_pass();
    clean_interval(1'b1, 1'b0);
    wait_cycles($urandom_range(12000));
    abort_burst($urandom_range(4, 1));
  endtask

  task automatic scenario_overrun_short();
    int np;
    new_pass();
    clean_interval(1'b1, 1'b0);
    wait_cycles($urandom_range(6000));
    np = random_npart();
    write_rows(np, $urandom_range(3));
    push_desc(make_desc(np, 1'b0, 1'b1, 1'b0));
    overruns_seen++;
  endtask

  // Intervals of a few hundred cycles, far shorter than a read: a pass's
  // first interval may be read, the rest of the pass is overrun. Some passes
  // start on an idle reader, some jobs end in an abort.
  task automatic scenario_short(int passes);
    int intervals;
    int np;
    for (int count = 0; count < passes; count++) begin
      if ($urandom_range(3) == 0) new_job();
      new_pass();
      intervals = $urandom_range(6, 2);
      if ($urandom_range(3) == 0) wait_fft_idle();
      for (int k = 0; k < intervals; k++) begin
        np = random_npart();
        write_rows(np, $urandom_range(3), 8);
        if (k > 0 && $urandom_range(9) == 0) begin
          push_desc(make_desc(np, 1'b0, 1'b1, 1'b1));
          new_job();
          break;
        end
        push_desc(make_desc(np, k == 0, k == intervals - 1, 1'b0));
      end
      if ($urandom_range(5) == 0) begin
        abort_burst(1);
        new_job();
      end
    end
  endtask

  // ---- Spectrum monitor ----
  always @(posedge clk) begin
    if (!rst_n) begin
      interval_open = 1'b0;
      point_index   = 0;
    end else begin
      if (spectrum.desc_valid) begin
        if (model.spectrum_queue.size() == 0) begin
          $error("unexpected interval descriptor");
          errors++;
        end else begin
          current = model.spectrum_queue.pop_front();
          held--;
          intervals_checked++;
          if (spectrum.desc !== current.desc) begin
            $error("interval descriptor %p, expected %p", spectrum.desc, current.desc);
            errors++;
          end
          interval_open = !(current.desc.rec.aborted || current.desc.flags.overrun);
          point_index   = 0;
        end
      end
      if (spectrum.point_valid) begin
        if (!interval_open) begin
          $error("point outside an interval");
          errors++;
        end else begin
          if (spectrum.point_hyp !== HYP_W'(point_index / NUM_BINS) ||
              spectrum.point_re !== FFT_W'(current.re[point_index/NUM_BINS][spectrum.point_bin]) ||
              spectrum.point_im !== FFT_W'(current.im[point_index/NUM_BINS][spectrum.point_bin])) begin
            if (errors < 20) begin
              $error("point %0d hyp %0d bin %0d is (%0d, %0d), expected hyp %0d (%0d, %0d)",
                     point_index, spectrum.point_hyp, spectrum.point_bin, spectrum.point_re,
                     spectrum.point_im, point_index / NUM_BINS,
                     current.re[point_index/NUM_BINS][spectrum.point_bin],
                     current.im[point_index/NUM_BINS][spectrum.point_bin]);
            end
            errors++;
          end
          points_checked++;
          point_index++;
          if (point_index == POINTS) begin
            interval_open = 1'b0;
            open_intervals--;
          end
        end
      end
    end
  end

  // ---- Cell monitor ----
  pass_c pass_expected;
  int    row_index;
  bit    rows_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_open = 1'b0;
      row_index = 0;
    end else begin
      if (cells.desc_valid) begin
        if (model.cells_queue.size() == 0) begin
          $error("unexpected cell descriptor");
          errors++;
        end else begin
          pass_expected = model.cells_queue.pop_front();
          passes_checked++;
          finals_outstanding--;
          if (pass_expected.desc.flags.overrun) overrun_reports++;
          if (cells.desc !== pass_expected.desc) begin
            $error("cell descriptor %p, expected %p", cells.desc, pass_expected.desc);
            errors++;
          end
          rows_open = !(pass_expected.desc.rec.aborted || pass_expected.desc.flags.overrun);
          row_index = 0;
        end
      end
      if (cells.row_valid) begin
        if (!rows_open) begin
          $error("cell row outside a pass");
          errors++;
        end else begin
          if (cells.row_hyp !== HYP_W'(row_index)) begin
            $error("cell row %0d, expected %0d", cells.row_hyp, row_index);
            errors++;
          end
          for (int b = 0; b < NUM_BINS; b++) begin
            if (cells.row_cells[b] !== CELL_W'(pass_expected.cell_value[row_index][b])) begin
              if (errors < 20) begin
                $error("cell (%0d, %0d) is %0d, expected %0d", row_index, b, cells.row_cells[b],
                       pass_expected.cell_value[row_index][b]);
              end
              errors++;
            end
          end
          rows_checked++;
          row_index++;
          if (row_index == NUM_HYP) rows_open = 1'b0;
        end
      end
    end
  end

  // ---- Test ----
  initial begin
    string test_name;
    int    waited;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    model = new();
    reset_model();
    errors            = 0;
    intervals_checked = 0;
    points_checked    = 0;
    rows_checked      = 0;
    passes_checked    = 0;
    overruns_seen     = 0;
    aborts_seen       = 0;
    absorbed_seen     = 0;
    overrun_reports   = 0;
    tag               = '0;
    seq               = '0;
    pass_number       = '0;
    pass_mag_shift    = '0;
    pass_excl         = '0;
    rst_n             = 1'b0;
    idle_dump();
    wait_cycles(5);
    rst_n = 1'b1;

    // Every row once, so that no interval reads a row unwritten since reset
    new_job();
    new_pass();
    clean_interval(1'b1, 1'b1, MAX_PARTIALS);

    case (test_name)
      "basic":   scenario_basic();
      "abort":   scenario_abort();
      "overrun": scenario_overrun();
      "reset":   scenario_reset();
      "full":    scenario_full();
      "short":   scenario_short(40);
      "random": begin
        scenario_basic();
        scenario_abort();
        scenario_overrun();
        scenario_random(6);
        scenario_short(10);
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    waited = 0;
    while ((model.spectrum_queue.size() != 0 || model.cells_queue.size() != 0 || open_intervals != 0 ||
            rows_open) && waited < IDLE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= IDLE_TIMEOUT) begin
      $error("%0d intervals and %0d passes never came out", model.spectrum_queue.size(),
             model.cells_queue.size());
      errors++;
    end
    wait_cycles(50);

    $display(
        "%0d intervals, %0d points, %0d passes, %0d rows, %0d aborted, %0d overruns, %0d absorbed, %0d overrun reports, %0d held at most, %0d cycles",
        intervals_checked, points_checked, passes_checked, rows_checked, aborts_seen,
        overruns_seen, absorbed_seen, overrun_reports, held_most, cycle);
    errors += model.errors;
    if (errors == 0 && points_checked > 0 && rows_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
