// ============================================================================
// pa_tb_scoreboard.svh : cell monitor and report scoreboard
// ============================================================================

// ---- Final cells of one pass ----
class pa_tb_capture;
  pa_desc_t desc;
  int       cells      [NUM_HYP*NUM_BINS];
  int       rows;
  longint   desc_cycle;
  longint   done_cycle;
endclass

// ---- Monitor of the cells entering the peak search ----
class pa_tb_cell_monitor;
  pa_tb_capture finished[$];
  pa_tb_capture current;

  function void reset();
    finished.delete();
    current = null;
  endfunction

  function void sample (logic desc_valid, pa_desc_t desc, logic row_valid,
                        logic [HYP_W-1:0] row_hyp, logic [CELL_ROW_W-1:0] row_cells, longint cycle);
    if ($isunknown(desc_valid) || $isunknown(row_valid)) begin
      pa_tb_log::error($sformatf("cell interface valid is unknown at cycle %0d", cycle));
      return;
    end
    if (desc_valid && current != null && current.desc.flags.overrun) current = null;
    if (desc_valid) begin
      if (current != null)
        pa_tb_log::error($sformatf(
                         "descriptor at cycle %0d while pass %0d has only %0d rows",
                         cycle,
                         current.desc.rec.pass,
                         current.rows
                         ));
      if (desc.rec.aborted) begin
        pa_tb_capture capture = new();
        capture.desc       = desc;
        capture.rows       = 0;
        capture.desc_cycle = cycle;
        capture.done_cycle = cycle;
        finished.push_back(capture);
        current = null;
      end else if (desc.flags.overrun) begin
        // The cells of an overrun pass carry no meaning. Any rows that follow
        // are taken into the same capture, which is queued at once.
        current            = new();
        current.desc       = desc;
        current.rows       = 0;
        current.desc_cycle = cycle;
        current.done_cycle = cycle;
        finished.push_back(current);
      end else if (desc.last_int) begin
        current            = new();
        current.desc       = desc;
        current.rows       = 0;
        current.desc_cycle = cycle;
      end else begin
        pa_tb_log::error($sformatf("descriptor at cycle %0d is neither last nor aborted", cycle));
      end
    end
    if (row_valid) begin
      if (current == null) begin
        pa_tb_log::error($sformatf("cell row %0d at cycle %0d without a descriptor", row_hyp, cycle
                         ));
        return;
      end
      if ($isunknown(row_cells) || $isunknown(row_hyp))
        pa_tb_log::error($sformatf("cell row at cycle %0d holds unknown bits", cycle));
      if (row_hyp != current.rows)
        pa_tb_log::error(
            $sformatf("cell row %0d at cycle %0d, expected row %0d", row_hyp, cycle, current.rows));
      if (current.rows < NUM_HYP)
        for (int b = 0; b < NUM_BINS; b++)
        current.cells[current.rows*NUM_BINS+b] = row_cells[b*CELL_W+:CELL_W];
      current.rows++;
      if (current.rows == NUM_HYP) begin
        current.done_cycle = cycle;
        if (!current.desc.flags.overrun) finished.push_back(current);
        current = null;
      end
    end
  endfunction
endclass

// ---- Job as the scoreboard follows it ----
class pa_tb_job_context;
  pa_tb_job         job;
  int               seq;
  int               next_pass;
  bit               done;
  pa_tb_job_model   model;
  longint           abort_index;
  bit               abort_sent;
  pa_tb_report      reports     [$];
  pa_tb_pass_result results     [$];
endclass

// ---- Scoreboard ----
class pa_tb_scoreboard;
  pa_tb_job          pending             [        $];
  pa_tb_job_context  current;
  pa_tb_job_context  history             [        $];
  pa_tb_cell_monitor monitor;
  pa_tb_stream       streams             [NUM_PORTS];
  pa_tb_blanker      blankers            [NUM_PORTS];
  int                next_seq;
  int                reports;
  int                cells_checked;
  pa_tb_report       all_reports         [        $];
  pa_tb_pass_result  all_results         [        $];
  longint            worst_latency;
  longint            pending_aborts[int];
  int                overruns;
  int                skipped;
  // Cleared where the cell interface cannot be probed, as in a netlist, so
  // that the reports alone are compared
  bit                cells_visible;

  function new(pa_tb_cell_monitor monitor, pa_tb_stream streams[NUM_PORTS],
               pa_tb_blanker blankers[NUM_PORTS]);
    this.monitor  = monitor;
    this.streams  = streams;
    this.blankers = blankers;
    cells_visible = 1;
    reset();
  endfunction

  function void reset();
    pending.delete();
    history.delete();
    current  = null;
    next_seq = 0;
    overruns = 0;
    skipped  = 0;
    pending_aborts.delete();
    worst_latency = 0;
  endfunction

  function void add_job(pa_tb_job job);
    pending.push_back(job);
  endfunction

  // A flush drops every queued job. The running job, if it has not yet
  // reported, stays at the head.
  function void flush(bit running);
    int keep = (running && (current == null || current.done)) ? 1 : 0;
    while (pending.size() > keep) void'(pending.pop_back());
  endfunction

  // Input index at which an accepted abort of job seq was written. The job
  // may not have reported yet, so the abort waits for its context.
  function void note_abort(int seq, longint index);
    if (current != null && !current.done && current.seq == seq) begin
      current.abort_index = index;
      current.abort_sent  = 1;
    end else begin
      pending_aborts[seq] = index;
    end
  endfunction

  function int running_seq();
    if (current != null && !current.done) return current.seq;
    return next_seq;
  endfunction

  function bit idle();
    return pending.size() == 0 && (current == null || current.done);
  endfunction

  // ---- Report check ----
  function void check_report(pa_tb_report report, longint arrival);
    pa_tb_job_context job_context;
    pa_tb_capture     capture;
    reports++;
    all_reports.push_back(report);
    pa_tb_log::info($sformatf("report %s", report.describe()));

    if (current == null || current.done) begin
      if (pending.size() == 0) begin
        pa_tb_log::error($sformatf("report with no job expected: %s", report.describe()));
        return;
      end
      current           = new();
      current.job       = pending.pop_front();
      current.seq       = next_seq;
      current.next_pass = 0;
      current.done      = 0;
      if (pending_aborts.exists(next_seq)) begin
        current.abort_index = pending_aborts[next_seq];
        current.abort_sent  = 1;
        pending_aborts.delete(next_seq);
      end
      next_seq = (next_seq + 1) % 8;
      history.push_back(current);
    end
    job_context = current;
    job_context.reports.push_back(report);

    pa_tb_log::check(report.seq == job_context.seq, $sformatf(
                     "report SEQ %0d, expected %0d", report.seq, job_context.seq));
    pa_tb_log::check(report.tag == job_context.job.tag, $sformatf(
                     "report TAG %0d, expected %0d", report.tag, job_context.job.tag));
    pa_tb_log::check(report.port == job_context.job.port, $sformatf(
                     "report PORT %0d, expected %0d", report.port, job_context.job.port));
    pa_tb_log::check(report.pass == job_context.next_pass, $sformatf(
                     "report PASS %0d, expected %0d", report.pass, job_context.next_pass));

    // Overrun passes may leave no capture, so a stale overrun capture of an
    // earlier pass is dropped, and an overrun report need not find one.
    while (monitor.finished.size() > 0 && monitor.finished[0].desc.flags.overrun &&
           !monitor.finished[0].desc.rec.aborted &&
           (monitor.finished[0].desc.rec.seq != report.seq ||
            monitor.finished[0].desc.rec.pass != report.pass || report.aborted))
    void'(monitor.finished.pop_front());
    if (monitor.finished.size() == 0) begin
      if (!report.overrun && cells_visible)
        pa_tb_log::error($sformatf("no cells were captured for the report of pass %0d", report.pass
                         ));
      capture = null;
    end else if (report.overrun && (monitor.finished[0].desc.rec.seq != report.seq ||
                                    monitor.finished[0].desc.rec.pass != report.pass)) begin
      capture = null;
    end else begin
      capture = monitor.finished.pop_front();
      if (capture.desc.rec.pass != report.pass || capture.desc.rec.seq != report.seq ||
          capture.desc.rec.aborted != report.aborted)
        pa_tb_log::error($sformatf(
                         "captured cells are of seq %0d pass %0d aborted %0d, the report of seq %0d pass %0d",
                         capture.desc.rec.seq,
                         capture.desc.rec.pass,
                         capture.desc.rec.aborted,
                         report.seq,
                         report.pass
                         ));
    end

    if (report.aborted) begin
      check_aborted(job_context, report);
      job_context.done = 1;
      return;
    end

    if (job_context.abort_sent && report.last)
      pa_tb_log::error("a job whose abort was accepted ended without an aborted report");

    // Replay
    begin
      string            problem;
      pa_tb_pass_result result;
      longint           latency;
      if (job_context.model == null) begin
        if (report.pass != 0) begin
          pa_tb_log::error("first report of a job is not pass 0, no time base");
          job_context.next_pass++;
          return;
        end
        job_context.model = new(
            job_context.job,
            streams[job_context.job.port],
            blankers[job_context.job.port],
            report.start
        );
      end
      result = job_context.model.run_pass(report.pass, report.start, problem);
      if (problem != "") pa_tb_log::error($sformatf("pass %0d: %s", report.pass, problem));
      if (result == null) begin
        job_context.next_pass++;
        return;
      end
      if (report.overrun) begin
        check_overrun(report, result);
      end else begin
        all_results.push_back(result);
        job_context.results.push_back(result);
        if (capture != null) compare_cells(capture, result);
        compare_report(job_context, report, result);
      end

      latency = arrival - streams[job_context.job.port].edge_cycle[result.last_index];
      if (latency > worst_latency) worst_latency = latency;
      pa_tb_log::check(
          latency <= REPORT_LIMIT, $sformatf(
          "report of pass %0d arrived %0d cycles after its last selection", report.pass, latency));
    end

    pa_tb_log::check(
        report.last == (report.pass == job_context.job.passes() - 1), $sformatf(
        "report LAST %0d on pass %0d of %0d", report.last, report.pass, job_context.job.passes()));
    if (report.last) job_context.done = 1;
    job_context.next_pass++;
  endfunction

  function void check_aborted(pa_tb_job_context job_context, pa_tb_report report);
    pa_tb_log::check(job_context.abort_sent, "aborted report of a job that was not aborted");
    pa_tb_log::check(report.last, "aborted report without LAST");
    pa_tb_log::check(report.npeaks == 0 && report.noise == 0 && report.blanked == 0, $sformatf(
                     "aborted report carries data: %s", report.describe()));
    for (int p = 0; p < NUM_PEAKS; p++)
    pa_tb_log::check(report.value[p] == 0 && report.hyp[p] == 0 && report.bin[p] == 0, $sformatf(
                     "aborted report peak slot %0d is not zero", p));
    if (job_context.abort_sent) begin
      // The end token is the next selection scheduled, so it lies within one
      // selection spacing (plus the pre-sum group) of the write. A selection is
      // scheduled up to four cycles after its strobe, so it may be the one
      // whose strobe came just before the write.
      longint spacing = ((longint'(1) << 32) / job_context.job.code_word(
          job_context.next_pass
      ) + 2) * (longint'(1) << job_context.job.presum);
      pa_tb_log::check(
          report.start + 1 >= job_context.abort_index &&
                       report.start <= job_context.abort_index + spacing + 2,
          $sformatf(
          "aborted report START %0d, abort written at index %0d",
          report.start,
          job_context.abort_index
          ));
    end
  endfunction

  // An overrun report keeps its START and BLANKED, and has no peaks and a
  // zero NOISE. Its saturation flags are not defined.
  function void check_overrun(pa_tb_report report, pa_tb_pass_result result);
    string prefix = $sformatf("pass %0d overrun report", result.pass);
    overruns++;
    pa_tb_log::check(report.npeaks == 0 && report.noise == 0, $sformatf(
                     "%s carries data: %s", prefix, report.describe()));
    for (int p = 0; p < NUM_PEAKS; p++)
    pa_tb_log::check(report.value[p] == 0 && report.hyp[p] == 0 && report.bin[p] == 0, $sformatf(
                     "%s peak slot %0d is not zero", prefix, p));
    pa_tb_log::check(report.start == result.start_index, $sformatf(
                     "%s START %0d, model %0d", prefix, report.start, result.start_index));
    pa_tb_log::check(report.blanked == result.blanked, $sformatf(
                     "%s BLANKED %0d, model %0d", prefix, report.blanked, result.blanked));
  endfunction

  // The single-pass job at the head was popped unread by the host. Its
  // capture is dropped and the order checks go on with the next job.
  function void skip_job();
    pa_tb_job_context job_context = new();
    if (pending.size() == 0) begin
      pa_tb_log::error("a report was popped unread with no job expected");
      return;
    end
    if (current != null && !current.done)
      pa_tb_log::error("a report was popped unread in the middle of a job");
    job_context.job       = pending.pop_front();
    job_context.seq       = next_seq;
    job_context.next_pass = 1;
    job_context.done      = 1;
    next_seq              = (next_seq + 1) % 8;
    current               = job_context;
    history.push_back(job_context);
    if (monitor.finished.size() > 0 && monitor.finished[0].desc.rec.seq == job_context.seq)
      void'(monitor.finished.pop_front());
    skipped++;
  endfunction

  // The newest `count` queued jobs were dropped by a flush
  function void drop_newest(int count);
    repeat (count) begin
      if (pending.size() == 0) begin
        pa_tb_log::error("flush drops more jobs than were submitted");
        return;
      end
      void'(pending.pop_back());
    end
  endfunction

  function void compare_cells(pa_tb_capture capture, pa_tb_pass_result result);
    int wrong = 0;
    if (capture.rows != NUM_HYP) begin
      pa_tb_log::error($sformatf("pass %0d: %0d rows captured", result.pass, capture.rows));
      return;
    end
    for (int c = 0; c < NUM_HYP * NUM_BINS; c++) begin
      if (capture.cells[c] != result.cells[c]) begin
        if (wrong < 8)
          pa_tb_log::error($sformatf(
                           "pass %0d cell h %0d bin %0d: %0d, model %0d",
                           result.pass,
                           c / NUM_BINS,
                           c % NUM_BINS,
                           capture.cells[c],
                           result.cells[c]
                           ));
        wrong++;
      end
    end
    if (wrong > 0)
      pa_tb_log::error($sformatf("pass %0d: %0d of 16384 cells differ", result.pass, wrong));
    cells_checked += NUM_HYP * NUM_BINS;
  endfunction

  function void compare_report(pa_tb_job_context job_context, pa_tb_report report,
                               pa_tb_pass_result result);
    string prefix = $sformatf("pass %0d report", result.pass);
    pa_tb_log::check(report.start == result.start_index, $sformatf(
                     "%s START %0d, model %0d", prefix, report.start, result.start_index));
    pa_tb_log::check(!report.overrun, $sformatf("%s OVERRUN set", prefix));
    pa_tb_log::check(report.acc_sat == result.acc_sat, $sformatf(
                     "%s ACC_SAT %0d, model %0d", prefix, report.acc_sat, result.acc_sat));
    pa_tb_log::check(report.dump_clip == result.dump_clip, $sformatf(
                     "%s DUMP_CLIP %0d, model %0d", prefix, report.dump_clip, result.dump_clip));
    pa_tb_log::check(report.nc_sat == result.nc_sat, $sformatf(
                     "%s NC_SAT %0d, model %0d", prefix, report.nc_sat, result.nc_sat));
    pa_tb_log::check(report.npeaks == result.npeaks, $sformatf(
                     "%s NPEAKS %0d, model %0d", prefix, report.npeaks, result.npeaks));
    for (int p = 0; p < NUM_PEAKS; p++)
    pa_tb_log::check(
        report.value[p] == result.value[p] && report.hyp[p] == result.hyp[p] &&
              report.bin[p] == result.bin[p],
        $sformatf(
        "%s peak %0d: %0d at h %0d bin %0d, model %0d at h %0d bin %0d",
        prefix,
        p,
        report.value[p],
        report.hyp[p],
        report.bin[p],
        result.value[p],
        result.hyp[p],
        result.bin[p]
        ));
    pa_tb_log::check(report.noise == result.noise, $sformatf(
                     "%s NOISE %0d, model %0d", prefix, report.noise, result.noise));
    pa_tb_log::check(report.blanked == result.blanked, $sformatf(
                     "%s BLANKED %0d, model %0d", prefix, report.blanked, result.blanked));
    pa_tb_log::check(!report.aborted, $sformatf("%s ABORTED set", prefix));
  endfunction
endclass
