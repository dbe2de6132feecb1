// ============================================================================
// pa_tb_scoreboard.svh : cell monitor and report scoreboard
// ============================================================================

// ---- Limits of pass starts ----
// The interface specification gives a window load as about 1,100 cycles.
// The testbench takes 1,200 cycles as the longest window load and as the
// longest delay from the last event that a job's start waits for to the
// start itself.
localparam int START_DELAY_MAX = 1200;
localparam int WINDOW_LOAD_MAX = 1200;
localparam int RESULT_ENTRIES = 8;
localparam int TARGET_STEP_MAX = 64;

// A pop within this many cycles of the strobe of the selection that ends a
// pass may or may not count for the next pass, because a selection is
// scheduled up to four cycles after its strobe.
localparam int ENTRY_MARGIN = 8;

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
  longint           submit_cycle;
  // Result entries that the job took, and the strobe cycle of its last
  // selection or end token where a report gave it
  int               entries;
  bit               end_known;
  longint           end_cycle;
endclass

// ---- Scoreboard ----
class pa_tb_scoreboard;
  pa_tb_job          pending             [        $];
  longint            pending_submits     [        $];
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

  // Accepted submits and pops seen on the bus, and the pass starts checked
  longint            last_submit_cycle;
  longint            pop_cycles          [        $];
  longint            worst_start_delay;
  int                starts_checked;
  int                starts_unbounded;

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
    pending_submits.delete();
    pop_cycles.delete();
    history.delete();
    last_submit_cycle = -1;
    current  = null;
    next_seq = 0;
    overruns = 0;
    skipped  = 0;
    pending_aborts.delete();
    worst_latency = 0;
  endfunction

  // Called just after the submit's access cycle, which sample_bus has seen
  function void add_job(pa_tb_job job);
    pending.push_back(job);
    pending_submits.push_back(last_submit_cycle);
  endfunction

  // A flush drops every queued job. The running job, if it has not yet
  // reported, stays at the head.
  function void flush(bit running);
    int keep = (running && (current == null || current.done)) ? 1 : 0;
    while (pending.size() > keep) begin
      void'(pending.pop_back());
      void'(pending_submits.pop_back());
    end
  endfunction

  // ---- Bus monitor ----
  // Accepted submits and pops, from the pins at every rising edge after
  // reset. A CMD write that returns pslverr is taken to have popped nothing,
  // which can only loosen the start limits.
  function void sample_bus(logic psel, logic penable, logic pwrite, logic pready, logic pslverr,
                           logic [ADDR_W-1:0] paddr, logic [31:0] pwdata, logic [3:0] pstrb,
                           longint cycle);
    if (psel !== 1'b1 || penable !== 1'b1 || pwrite !== 1'b1 || pready !== 1'b1) return;
    if (pslverr !== 1'b0 || pstrb[0] !== 1'b1 || paddr[ADDR_W-1:2] !== REG_CMD[ADDR_W-1:2]) return;
    if (pwdata[CMD_SUBMIT] === 1'b1) last_submit_cycle = cycle;
    if (pwdata[CMD_POP] === 1'b1) pop_cycles.push_back(cycle);
  endfunction

  // Accepted pops up to and including the given cycle
  function int pops_until(longint cycle);
    int count = 0;
    foreach (pop_cycles[p]) if (pop_cycles[p] <= cycle) count++;
    return count;
  endfunction

  // Result entries taken by the jobs before this one since reset
  function int entries_before(pa_tb_job_context job_context);
    int count = 0;
    foreach (history[h]) begin
      if (history[h] == job_context) break;
      count += history[h].entries;
    end
    return count;
  endfunction

  function pa_tb_job_context previous_job(pa_tb_job_context job_context);
    pa_tb_job_context previous = null;
    foreach (history[h]) begin
      if (history[h] == job_context) break;
      previous = history[h];
    end
    return previous;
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
      current              = new();
      current.job          = pending.pop_front();
      current.submit_cycle = pending_submits.pop_front();
      current.seq          = next_seq;
      current.next_pass    = 0;
      current.done         = 0;
      current.entries      = 0;
      current.end_known    = 0;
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
    job_context.entries++;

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
      if (report.start >= 0 && report.start < streams[job_context.job.port].size()) begin
        job_context.end_known = 1;
        job_context.end_cycle = streams[job_context.job.port].edge_cycle[report.start];
      end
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
      longint           before_start;
      longint           before_end;
      if (job_context.model == null) begin
        if (report.pass != 0) begin
          pa_tb_log::error("first report of a job is not pass 0, no time base");
          job_context.next_pass++;
          return;
        end
        check_job_start(job_context, report.start);
        job_context.model = new(
            job_context.job,
            streams[job_context.job.port],
            blankers[job_context.job.port],
            report.start
        );
      end
      before_start = job_context.model.pass_start_index;
      before_end   = job_context.model.pass_end_index;
      result       = job_context.model.run_pass(report.pass, report.start, problem);
      if (problem != "") pa_tb_log::error($sformatf("pass %0d: %s", report.pass, problem));
      if (result == null) begin
        job_context.next_pass++;
        return;
      end
      if (report.pass > 0) check_pass_start(job_context, result, before_start, before_end);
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
    if (report.last) begin
      job_context.done      = 1;
      job_context.end_known = job_context.model != null && job_context.model.pass_end_index >= 0;
      if (job_context.end_known)
        job_context.end_cycle =
            streams[job_context.job.port].edge_cycle[job_context.model.pass_end_index];
    end
    job_context.next_pass++;
  endfunction

  // ---- Start of a job ----
  // The job's input sample j = 0 is the first strobe of its port at or after
  // its start, and its first selection follows from the resampler alone. The
  // start comes after the submit, after the previous job's last selection or
  // end token on either port, and no earlier than the pop that frees a result
  // entry when all eight are taken. It comes at most START_DELAY_MAX cycles
  // after the latest of these.
  function void check_job_start(pa_tb_job_context job_context, longint start);
    pa_tb_job         job = job_context.job;
    pa_tb_stream      stream = streams[job.port];
    pa_tb_job_context previous = previous_job(job_context);
    int               entries = entries_before(job_context);
    longint           first = start - pa_tb_math::first_selection_offset(job);
    longint           earliest = job_context.submit_cycle + 1;
    longint           latest = job_context.submit_cycle;
    string            limit = "submit";
    bit               bounded = 1;
    longint           strobe;
    longint           delay;
    string            prefix = $sformatf("seq %0d pass 0 START %0d", job_context.seq, start);

    if (job_context.submit_cycle < 0) begin
      pa_tb_log::error($sformatf("%s: no accepted submit was seen on the bus", prefix));
      return;
    end
    if (first < 0 || first >= stream.size()) begin
      pa_tb_log::error($sformatf("%s puts j = 0 at index %0d, outside the %0d strobes recorded",
                                 prefix, first, stream.size()));
      return;
    end
    strobe = stream.edge_cycle[first];

    if (previous != null) begin
      if (previous.end_known) begin
        if (previous.end_cycle + 1 > earliest) earliest = previous.end_cycle + 1;
        if (previous.end_cycle > latest) begin
          latest = previous.end_cycle;
          limit  = "previous job's last selection";
        end
      end else begin
        bounded = 0;
      end
    end
    if (entries >= RESULT_ENTRIES) begin
      if (pop_cycles.size() <= entries - RESULT_ENTRIES) begin
        pa_tb_log::error($sformatf("%s: %0d entries taken and %0d popped, none was free", prefix,
                                   entries, pop_cycles.size()));
        return;
      end
      // The specification does not say whether an entry freed by a pop can
      // be reserved in the pop's own cycle, so that cycle is allowed
      if (pop_cycles[entries-RESULT_ENTRIES] > earliest)
        earliest = pop_cycles[entries-RESULT_ENTRIES];
      if (pop_cycles[entries-RESULT_ENTRIES] > latest) begin
        latest = pop_cycles[entries-RESULT_ENTRIES];
        limit  = "pop that freed an entry";
      end
    end

    pa_tb_log::check(strobe >= earliest, $sformatf(
                     "%s puts j = 0 at index %0d, strobe of cycle %0d, before the earliest start %0d",
                     prefix, first, strobe, earliest));
    if (!bounded) begin
      starts_unbounded++;
      pa_tb_log::info($sformatf(
                      "%s: latest start not checked, the previous job's report was popped unread",
                      prefix));
      return;
    end
    delay = strobe - latest;
    if (delay > worst_start_delay) worst_start_delay = delay;
    starts_checked++;
    pa_tb_log::info($sformatf("%s: j = 0 at index %0d, %0d cycles after the %s", prefix, first,
                              delay, limit));
    pa_tb_log::check(delay <= START_DELAY_MAX + STROBE_CYCLES - 1, $sformatf(
                     "%s puts j = 0 at index %0d, %0d cycles after the %s, limit %0d", prefix,
                     first, delay, limit, START_DELAY_MAX + STROBE_CYCLES - 1));
  endfunction

  // ---- Start of a later pass ----
  // A pass starts with the selection after the pass before when a result
  // entry is free at that selection and its window had a whole window load
  // to be made. Otherwise it waits, and starts at one of the boundaries that
  // the pop freeing its entry targets: the next interval boundary, then 2, 4
  // and so on up to 64 intervals further each time. It starts no later than
  // the first target that leaves WINDOW_LOAD_MAX cycles for the load.
  function void check_pass_start(pa_tb_job_context job_context, pa_tb_pass_result result,
                                 longint before_start, longint before_end);
    pa_tb_job_model model = job_context.model;
    pa_tb_stream    stream = streams[job_context.job.port];
    int             need = entries_before(job_context) + result.pass - RESULT_ENTRIES;
    longint         end_cycle;
    bit             free_surely;
    bit             held_surely;
    bit             window_ready;
    int             start_boundary;
    int             lowest;
    int             highest;
    longint         pop_cycle;
    bit             matched = 0;
    string          prefix = $sformatf("seq %0d pass %0d START %0d", job_context.seq, result.pass,
                                       result.start_index);

    if (before_end < 0 || model.boundary_first.size() == 0 || model.boundary_last.size() == 0 ||
        model.boundary_last[0] != before_end) begin
      pa_tb_log::error($sformatf("%s: the pass before was not replayed", prefix));
      return;
    end
    // A START that is no interval boundary has been reported by the model
    if (model.boundary_first[model.boundary_first.size()-1] != result.start_index) return;
    end_cycle      = stream.edge_cycle[before_end];
    free_surely    = need < 0 || pops_until(end_cycle - ENTRY_MARGIN - 1) > need;
    held_surely    = need >= 0 && pops_until(end_cycle + ENTRY_MARGIN) <= need;
    window_ready   = end_cycle - stream.edge_cycle[before_start] >= WINDOW_LOAD_MAX;
    start_boundary = model.boundary_first.size() - 1;
    starts_checked++;

    // Back to back
    if (free_surely && window_ready) begin
      pa_tb_log::check(result.start_index == model.boundary_first[0], $sformatf(
                       "%s, expected %0d, the selection after the pass before", prefix,
                       model.boundary_first[0]));
      return;
    end
    if (!held_surely && start_boundary == 0) return;
    if (free_surely) begin
      starts_unbounded++;
      pa_tb_log::info($sformatf(
                      "%s: waited for its window alone, only the interval boundary is checked",
                      prefix));
      return;
    end

    // Held for an entry
    if (need >= pop_cycles.size()) begin
      pa_tb_log::error($sformatf("%s: started with all %0d result entries taken", prefix,
                                 RESULT_ENTRIES));
      return;
    end
    pop_cycle = pop_cycles[need];
    lowest    = -1;
    highest   = -1;
    for (int g = 0; g <= start_boundary; g++) begin
      if (lowest < 0 && stream.edge_cycle[model.boundary_first[g]] >= pop_cycle - ENTRY_MARGIN)
        lowest = g;
      if (highest < 0 && stream.edge_cycle[model.boundary_last[g]] > pop_cycle + ENTRY_MARGIN)
        highest = g;
    end
    if (lowest < 0) begin
      pa_tb_log::error($sformatf("%s: starts before the pop of cycle %0d that freed its entry",
                                 prefix, pop_cycle));
      return;
    end
    if (highest < 0) highest = start_boundary;
    for (int target = lowest; target <= highest && !matched; target++) begin
      int  step = 2;
      int  previous = -1;
      bit  reached = 0;
      for (int g = target; g <= start_boundary && !reached; g += step) begin
        longint from = (previous < 0) ? pop_cycle :
            stream.edge_cycle[model.boundary_first[previous]];
        if (from < pop_cycle) from = pop_cycle;
        if (g == start_boundary) matched = 1;
        if (stream.edge_cycle[model.boundary_last[g]] - from >= WINDOW_LOAD_MAX) reached = 1;
        if (previous >= 0) step = (step * 2 > TARGET_STEP_MAX) ? TARGET_STEP_MAX : step * 2;
        previous = g;
      end
    end
    pa_tb_log::info($sformatf("%s: waited %0d intervals, entry freed by the pop of cycle %0d",
                              prefix, start_boundary, pop_cycle));
    pa_tb_log::check(matched, $sformatf(
                     "%s, %0d intervals after the pass before, is not a target of the pop of cycle %0d (first target %0d to %0d intervals on)",
                     prefix, start_boundary, pop_cycle, lowest, highest));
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
    job_context.job          = pending.pop_front();
    job_context.submit_cycle = pending_submits.pop_front();
    job_context.seq          = next_seq;
    job_context.next_pass    = 1;
    job_context.done         = 1;
    job_context.entries      = 1;
    job_context.end_known    = 0;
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
      void'(pending_submits.pop_back());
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
