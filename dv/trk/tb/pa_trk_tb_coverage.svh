// ============================================================================
// pa_trk_tb_coverage.svh : cover points of the tracker test plan
// ============================================================================

// Covergroups sit in the module, not in a class, so that the coverage data
// names each group as the source does.
typedef enum int {
  EDGE_NONE,
  EDGE_BEFORE_FILL,
  EDGE_AFTER_FILL
} pa_trk_tb_edge_e;

// ---- Accepted STARTs ----
// The lead is S less the first sample of block k + 2, k being the stamp.
covergroup pa_trk_tb_start_cg with function sample (
    int kind, int lead, int n, int rotation, bit combine
);
  cp_signal: coverpoint kind {
    bins gps_ca = {SIGNAL_CA};
    bins gps_l5 = {SIGNAL_L5};
    bins galileo_e5a = {SIGNAL_E5A};
    bins galileo_e1 = {SIGNAL_E1};
  }
  cp_lead: coverpoint lead {
    bins first_of_block_k2 = {0};
    bins last_of_block_k2 = {BLOCK_PAIRS - 1};
    bins missed_last_of_block_k1 = {-1};
  }
  cp_n: coverpoint n {bins one = {MIN_N}; bins two_to_31 = {[MIN_N + 1 : MAX_N - 1]}; bins max = {MAX_N};}
  cp_rotation: coverpoint rotation {bins rotations[] = {[0 : 3]};}
  cp_combine: coverpoint combine {bins off = {0}; bins on = {1};}
endgroup

// ---- Commands at a block edge ----
covergroup pa_trk_tb_edge_cg with function sample (int command, pa_trk_tb_edge_e edge_kind, int slot);
  cp_command: coverpoint command {
    bins start = {CMD_START};
    bins stop = {CMD_STOP};
    bins commit = {CMD_COMMIT};
  }
  cp_edge: coverpoint edge_kind {
    bins before_fill = {EDGE_BEFORE_FILL};
    bins after_fill = {EDGE_AFTER_FILL};
  }
  cp_slot: coverpoint slot {bins slots[] = {[0 : NUM_SLOTS - 1]};}
  command_edge_slot: cross cp_command, cp_edge, cp_slot;
endgroup

// ---- Commits ----
covergroup pa_trk_tb_commit_cg with function sample (
    bit replaced, bit boundary_in_stamp_block, bit boundary_in_next_block, int n
);
  cp_replaced: coverpoint replaced {bins replaced_before_use = {1};}
  cp_stamp_block: coverpoint boundary_in_stamp_block {bins boundary = {1};}
  cp_next_block: coverpoint boundary_in_next_block {bins boundary = {1};}
  cp_n: coverpoint n {bins one = {MIN_N}; bins max = {MAX_N};}
endgroup

// ---- Records checked ----
covergroup pa_trk_tb_record_cg with function sample (int position, int slot, bit [31:0] flags);
  cp_position: coverpoint position {
    bins first_of_block = {0};
    bins last_of_block = {BLOCK_PAIRS - 1};
  }
  cp_slot: coverpoint slot {bins first = {0}; bins last = {NUM_SLOTS - 1};}
  position_slot: cross cp_position, cp_slot;
  cp_out_sat: coverpoint flags[FLAG_OUT_SAT] {bins set = {1};}
  cp_comb_sat: coverpoint flags[FLAG_COMB_SAT] {bins set = {1};}
  cp_sign: coverpoint flags[FLAG_SIGN] {bins positive = {0}; bins negative = {1};}
endgroup

// ---- Records of one block ----
covergroup pa_trk_tb_block_cg with function sample (int records);
  cp_records: coverpoint records {bins every_channel = {NUM_CHANNELS};}
endgroup

pa_trk_tb_start_cg  start_coverage = new();
pa_trk_tb_edge_cg   edge_coverage = new();
pa_trk_tb_commit_cg commit_coverage = new();
pa_trk_tb_record_cg record_coverage = new();
pa_trk_tb_block_cg  block_coverage = new();

// ---- Sampling ----
// The signal of a channel from its configuration, or -1 for another kind
function automatic int signal_kind(pa_trk_tb_config cfg);
  int component = cfg.pilot_en ? COMP_PILOT : COMP_DATA;
  if (cfg.comp[component].memory) return cfg.boc ? SIGNAL_E1 : -1;
  case (cfg.comp[component].family)
    FAMILY_CA:  return SIGNAL_CA;
    FAMILY_L5:  return SIGNAL_L5;
    FAMILY_E5A: return SIGNAL_E5A;
    default:    return -1;
  endcase
endfunction

// A command in the cycle of the strobe that fills its block, or in the cycle
// after the strobe that filled the block before
function automatic pa_trk_tb_edge_e command_edge(longint command_cycle);
  longint count = samples.count_before(command_cycle);
  if (count % BLOCK_PAIRS == BLOCK_PAIRS - 1 && count < samples.size() &&
      samples.edge_cycle[count] == command_cycle)
    return EDGE_BEFORE_FILL;
  if (count % BLOCK_PAIRS == 0 && count > 0 && samples.edge_cycle[count-1] == command_cycle - 1)
    return EDGE_AFTER_FILL;
  return EDGE_NONE;
endfunction

// Samples that begin an interval of a run
function automatic void interval_starts(pa_trk_tb_life life, ref longint starts[$]);
  starts.delete();
  if (life.missed) return;
  starts.push_back(life.start_sample);
  foreach (life.records[r]) starts.push_back(life.records[r].last_sample + 1);
endfunction

function automatic bit start_between(ref longint starts[$], input longint first, input longint last);
  foreach (starts[i]) if (starts[i] >= first && starts[i] < last) return 1;
  return 0;
endfunction

// The runs, commands and records that the model kept, sampled once at the
// end of a test. A reset empties the model, so a test with resets reports
// only what followed the last one.
function automatic void sample_coverage();
  int records_in_block[longint];
  model.advance_all();
  foreach (model.lives[c, l]) begin
    pa_trk_tb_life life = model.lives[c][l];
    longint        starts[$];
    longint        lead = life.start_sample - BLOCK_PAIRS * (life.stamp + 2);
    start_coverage.sample(signal_kind(life.cfg), int'(lead), life.cfg.n, life.cfg.rotation,
                          life.cfg.combine);
    edge_coverage.sample(CMD_START, command_edge(life.start_cycle), c % NUM_SLOTS);
    if (life.stopped) edge_coverage.sample(CMD_STOP, command_edge(life.stop_cycle), c % NUM_SLOTS);

    interval_starts(life, starts);
    foreach (life.commits[i]) begin
      pa_trk_tb_commit commit = life.commits[i];
      longint          first = BLOCK_PAIRS * (commit.stamp + 1);
      bit              replaced = 0;
      if (i + 1 < life.commits.size()) begin
        longint next = BLOCK_PAIRS * (life.commits[i+1].stamp + 1);
        replaced = !start_between(starts, first, next) && start_between(starts, next, 64'h7FFF_FFFF);
      end
      edge_coverage.sample(CMD_COMMIT, command_edge(commit.cycle), c % NUM_SLOTS);
      commit_coverage.sample(replaced, start_between(starts, first - BLOCK_PAIRS, first),
                             start_between(starts, first, first + BLOCK_PAIRS), commit.words.n);
    end

    for (int r = 0; r < life.taken && r < life.records.size(); r++) begin
      pa_trk_tb_record record = life.records[r];
      record_coverage.sample(int'(record.last_sample % BLOCK_PAIRS), c % NUM_SLOTS,
                             record.words[REC_FLAGS]);
      if (records_in_block.exists(record.block)) records_in_block[record.block]++;
      else records_in_block[record.block] = 1;
    end
  end
  foreach (records_in_block[b]) block_coverage.sample(records_in_block[b]);
endfunction
