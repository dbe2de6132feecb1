// ============================================================================
// tb_trk_lane.sv : unit testbench of the tracking lane
// ============================================================================

module tb_trk_lane;
  import pa_trk_pkg::*;
  import trk_lane_model_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CLOCK_HALF = 5;
  localparam int DECIDE_DELAY = 2;
  localparam int BLOCK_CYCLES = NUM_SLOTS * SLOT_CYCLES;
  localparam int FIRST_BEGIN = (BLOCK_PAIRS - 1) * STROBE_CYCLES + PROC_OFFSET;
  localparam int TAKE_LIMIT = 48;
  localparam int GRANT_LIMIT = 48;
  localparam int RESET_CYCLES = 8;
  localparam int DRAIN_CYCLES = 200;

  // The wraps test starts 42 blocks before the sample counter wraps
  localparam int WRAP_BLOCKS = 42;
  localparam int WRAP_FIRST_BLOCK = (1 << BLOCK_W) - WRAP_BLOCKS;

  localparam int FAMILY_CA = 0;
  localparam int FAMILY_L5 = 1;
  localparam int FAMILY_E5A = 2;

  // 1,023 x 2^21: exactly 2,048 samples an epoch at L = 1,023
  localparam logic [NCO_W-1:0] EXACT_RATE = 32'h7FE0_0000;

  // G2 delays of GPS PRNs 1 to 10 and the octal first ten chips of each
  localparam int CA_DELAY[10] = '{5, 6, 7, 8, 17, 18, 139, 140, 141, 251};
  localparam int CA_FIRST[10] = '{
      'o1440,
      'o1620,
      'o1710,
      'o1744,
      'o1133,
      'o1455,
      'o1131,
      'o1454,
      'o1626,
      'o1504
  };

  typedef enum int {
    AT_FIRST,
    AT_LAST,
    AT_RANDOM
  } position_e;

  typedef enum int {
    SAMPLES_RANDOM,
    SAMPLES_FULL_SCALE
  } samples_e;

  typedef enum int {
    DELAY_RANDOM,
    DELAY_NONE,
    DELAY_LONG
  } delay_e;

  localparam int EXPECT_ANY = -1;
  localparam int EXPECT_REFUSE = 0;
  localparam int EXPECT_ACCEPT = 1;

  typedef struct {
    pa_trk_cmd_e   kind;
    int            slot;
    int            stamp;
    int            issue_cycle;
    int            outcome;
    pa_trk_cfg_t   cfg;
    pa_trk_words_t words;
  } planned_command_t;

  typedef struct {
    bit proc;
    int slot;
    int index;
    int block;
    bit gap;
    int gap_cycle;
    bit write_back;
    int wb_slot;
    int load_slot;
    int load_block;
    bit done;
    int done_block;
  } phase_t;

  typedef struct {
    int                     cycle;
    int                     source;
    logic [CODE_ADDR_W-1:0] addr;
  } response_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  longint edges;
  longint watchdog_cycles;

  initial clk = 1'b0;
  always #CLOCK_HALF clk = !clk;

  initial begin
    edges           = 0;
    watchdog_cycles = 2_000_000;
  end

  always @(posedge clk) begin
    edges++;
    if (edges > watchdog_cycles) $fatal(1, "watchdog: no end after %0d cycles", edges);
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  pa_trk_sched_if sched ();
  pa_trk_chan_if chan ();
  pa_trk_fetch_if fetch ();
  pa_trk_dump_if dump ();
  pa_trk_family_if family ();

  pa_trk_lane u_lane (
      .clk   (clk),
      .rst_n (rst_n),
      .sched (sched.lane),
      .chan  (chan.lane),
      .fetch (fetch.lane),
      .dump  (dump.lane),
      .family(family.lane)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  string                              test_name;
  bit                                 verbose;
  int                                 lane_index;
  int                                 wb_cycle;
  int                                 load_cycle;
  int                                 errors;
  samples_e                           sample_mode;
  delay_e                             grant_mode;
  delay_e                             take_mode;
  int                                 idle_percent;
  int                                 idle_most;

  code_memory                         code;
  carrier_table                       wipe_table;
  channel_model                       models            [    NUM_SLOTS];
  pa_trk_family_t                     families          [ NUM_FAMILIES];

  // Schedule
  int                                 first_block;
  int                                 cycle;
  int                                 next_block;
  int                                 filling;
  bit                                 gap_done;
  bit                                 in_block;
  int                                 cursor_slot;
  int                                 cursor_cycle;
  int                                 begin_cycles      [int];
  phase_t                             phase;
  phase_t                             upcoming;
  pa_trk_pair_t                       pairs             [  BLOCK_PAIRS];

  // Group memory
  logic             [    STATE_W-1:0] state_rows        [    NUM_SLOTS];
  bit                                 state_written     [    NUM_SLOTS];
  cfg_words_t                         cfg_rows          [    NUM_SLOTS];
  pa_trk_run_t                        run_rows          [    NUM_SLOTS];
  pa_trk_commit_t                     commit_rows       [    NUM_SLOTS];
  logic             [    STATE_W-1:0] state_held;
  bit                                 expected_started  [    NUM_SLOTS];
  bit                                 expected_missed   [    NUM_SLOTS];

  // Host
  pa_trk_chstate_e                    host_state        [    NUM_SLOTS];
  int                                 host_stop_stamp   [    NUM_SLOTS];
  int                                 host_commit_stamp [    NUM_SLOTS];
  planned_command_t                   plan              [            $];
  int                                 refused;
  int                                 accepted;

  // Code RAM responder
  int                                 request_since     [FETCH_SOURCES];
  int                                 request_due       [FETCH_SOURCES];
  logic             [CODE_ADDR_W-1:0] request_addr      [FETCH_SOURCES];
  response_t                          responses         [            $];
  int                                 grants;
  int                                 longest_grant;

  // Combiner
  expected_dump_t                     expected          [    NUM_SLOTS] [$];
  bit                                 dump_open;
  int                                 dump_rise_cycle;
  int                                 dump_delay;
  int                                 dump_rise_block;
  int                                 dump_rise_slot;
  bit                                 dump_rise_in_time;
  pa_trk_dump_t                       dump_held;
  int                                 dumps_checked;
  int                                 saturated_dumps;
  int                                 events_checked;
  int                                 latest_rise;
  int                                 last_seq          [    NUM_SLOTS];
  int                                 seq_wraps;
  int                                 late_dumps;

  // SEQ of the stored state
  bit                                 seq_probe_on;
  logic             [    STATE_W-1:0] probe_rows        [            $];
  int                                 probe_seqs        [            $];
  int                                 seq_field;
  int                                 seq_poke          [    NUM_SLOTS];

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int channel_of(input int slot);
    return lane_index * NUM_SLOTS + slot;
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int begin_cycle(input int block);
    int extra;
    if (begin_cycles.exists(block)) return begin_cycles[block];
    extra = 0;
    if (idle_percent > 0 && random_range(1, 100) <= idle_percent)
      extra = random_range(1, idle_most);
    if (block == first_block) begin_cycles[block] = FIRST_BEGIN + extra;
    else begin_cycles[block] = begin_cycle(block - 1) + BLOCK_CYCLES + extra;
    return begin_cycles[block];
  endfunction

  // A block is full in the cycle of its last strobe, PROC_OFFSET cycles
  // before its processing begins.
  function automatic int full_cycle(input int block);
    return begin_cycle(block) - PROC_OFFSET;
  endfunction

  function automatic int filling_at(input int at_cycle);
    int block = first_block;
    while (full_cycle(block) < at_cycle) block++;
    return block;
  endfunction

  function automatic int draw_delay(input delay_e mode, input int limit);
    int choice;
    case (mode)
      DELAY_NONE: return 0;
      DELAY_LONG: return limit - 1 - random_range(0, 3);
      default: begin
        choice = random_range(1, 100);
        if (choice <= 40) return 0;
        if (choice <= 70) return random_range(1, 8);
        if (choice <= 90) return random_range(9, limit - 8);
        return random_range(limit - 7, limit - 1);
      end
    endcase
  endfunction

  // ==========================================================================
  // Configuration builders
  // ==========================================================================
  function automatic pa_trk_cfg_t new_cfg();
    pa_trk_cfg_t cfg;
    cfg           = '0;
    cfg.data_en   = 1'b1;
    cfg.code_len  = CHIP_W'(1023);
    cfg.n         = N_W'(1);
    cfg.code_rate = 32'h7000_0000;
    return cfg;
  endfunction

  function automatic pa_trk_comp_cfg_t generator_comp(
      input int family_index, input logic [LFSR_W-1:0] init_a, input logic [LFSR_W-1:0] init_b,
      input int spacing);
    pa_trk_comp_cfg_t comp;
    comp         = '0;
    comp.family  = FAMILY_W'(family_index);
    comp.init_a  = init_a;
    comp.init_b  = init_b;
    comp.spacing = SPACING_W'(spacing);
    return comp;
  endfunction

  function automatic pa_trk_comp_cfg_t ca_comp(input int delay, input int spacing);
    return generator_comp(FAMILY_CA, LFSR_W'(14'h3FF), ca_init_b(delay), spacing);
  endfunction

  function automatic pa_trk_comp_cfg_t memory_comp(input int base, input int spacing);
    pa_trk_comp_cfg_t comp;
    comp         = '0;
    comp.memory  = 1'b1;
    comp.base    = CODE_ADDR_W'(base);
    comp.spacing = SPACING_W'(spacing);
    return comp;
  endfunction

  function automatic void add_secondary(inout pa_trk_comp_cfg_t comp, input int base,
                                        input int length, input int start);
    comp.sec_base  = CODE_ADDR_W'(base);
    comp.sec_len   = SEC_LEN_W'(length);
    comp.sec_start = SEC_IDX_W'(start);
  endfunction

  // XB of GPS L5, advanced from all ones by the given number of chips
  function automatic logic [LFSR_W-1:0] l5_init_b(input int advance);
    logic [LFSR_W-1:0] value;
    value = LFSR_W'(13'h1FFF);
    for (int i = 0; i < advance; i++) value = lfsr_step(value, LFSR_W'(14'h18ED), 13);
    return value;
  endfunction

  function automatic int random_spacing();
    int choice = random_range(1, 10);
    if (choice == 1) return 0;
    if (choice == 2) return int'(MAX_SPACING);
    return random_range(1, int'(MAX_SPACING));
  endfunction

  // A rate between the given fractions of a chip per sample, in 1/1000
  function automatic logic [NCO_W-1:0] random_rate(input int low, input int high);
    longint value;
    value = (longint'(random_range(low, high)) << 32) / 1000 + longint'(random_range(0, 999));
    if (value >= longint'(RATE_LIMIT)) value = longint'(RATE_LIMIT) - 1;
    return NCO_W'(value);
  endfunction

  function automatic logic [NCO_W-1:0] random_carrier();
    return NCO_W'($signed(random_range(-20_000_000, 20_000_000)));
  endfunction

  // Random chips stored in the code RAM
  function automatic void store_random_code(input int base, input int length);
    bit chips[];
    chips = new[length];
    foreach (chips[i]) chips[i] = 1'($urandom());
    code.store_code(base, chips);
  endfunction

  // Chips of a short code written first chip leftmost
  function automatic void store_pattern(input int base, input int length,
                                        input logic [127:0] pattern);
    bit chips[];
    chips = new[length];
    foreach (chips[i]) chips[i] = pattern[length-1-i];
    code.store_code(base, chips);
  endfunction

  function automatic void store_constant_code(input int base, input int length, input bit value);
    bit chips[];
    chips = new[length];
    foreach (chips[i]) chips[i] = value;
    code.store_code(base, chips);
  endfunction

  function automatic longint first_interval_samples(input pa_trk_cfg_t cfg);
    longint target;
    target = (longint'(cfg.n) * longint'(cfg.code_len)) << 32;
    return (target - longint'(cfg.code_frac) + longint'(cfg.code_rate) - 1) / longint'(cfg.code_rate);
  endfunction

  // ==========================================================================
  // Family table
  // ==========================================================================
  function automatic void set_family(input int index, input int stages, input int taps_a,
                                     input int taps_b, input int short_a);
    families[index].stages  = STAGES_W'(stages);
    families[index].taps_a  = LFSR_W'(taps_a);
    families[index].taps_b  = LFSR_W'(taps_b);
    families[index].short_a = LFSR_W'(short_a);
  endfunction

  function automatic void load_families();
    set_family(FAMILY_CA, 10, 'h0204, 'h03A6, 0);
    set_family(FAMILY_L5, 13, 'h1B00, 'h18ED, 8190);
    set_family(FAMILY_E5A, 14, 'h20A1, 'h28D8, 0);
    for (int f = 3; f < NUM_FAMILIES; f++) begin
      set_family(f, random_range(2, MAX_STAGES), random_range(1, 'h3FFF), random_range(1, 'h3FFF),
                 (f % 2 == 0) ? random_range(3, 1000) : 0);
    end
    for (int f = 0; f < NUM_FAMILIES; f++) family.families[f] = families[f];
    foreach (models[s]) models[s].set_families(families);
  endfunction

  // ==========================================================================
  // Model self-check
  // ==========================================================================
  function automatic void check_model();
    bit chips [];
    int first;
    if (wipe_table.check() != 0) begin
      $error("model: carrier table differs from the specification");
      errors++;
    end
    for (int p = 0; p < 10; p++) begin
      generate_code(families[FAMILY_CA], LFSR_W'(14'h3FF), ca_init_b(CA_DELAY[p]), 1023, chips);
      first = 0;
      for (int i = 0; i < 10; i++) first = (first << 1) | int'(chips[i]);
      if (first != CA_FIRST[p]) begin
        $error("model: PRN %0d starts with %o, not %o", p + 1, first, CA_FIRST[p]);
        errors++;
      end
    end
  endfunction

  // ==========================================================================
  // Host commands
  // ==========================================================================
  function automatic void plan_command(input pa_trk_cmd_e kind, input int slot, input int stamp,
                                       input position_e where, input int outcome,
                                       input pa_trk_cfg_t cfg, input pa_trk_words_t words);
    planned_command_t command;
    int               first;
    int               last;
    first = (stamp == first_block) ? 0 : full_cycle(stamp - 1) + 1;
    last  = full_cycle(stamp);
    if (last <= cycle || (where == AT_FIRST && first <= cycle)) begin
      $fatal(1, "scenario: the window of block %0d has passed", stamp);
    end
    if (first <= cycle) first = cycle + 1;
    command.kind = kind;
    command.slot = slot;
    command.stamp = stamp;
    command.outcome = outcome;
    command.cfg = cfg;
    command.words = words;
    case (where)
      AT_FIRST: command.issue_cycle = first;
      AT_LAST:  command.issue_cycle = last;
      default:  command.issue_cycle = random_range(first, last);
    endcase
    plan.push_back(command);
  endfunction

  function automatic void plan_start(input int slot, input int stamp, input position_e where,
                                     input pa_trk_cfg_t cfg, input int outcome = EXPECT_ACCEPT);
    plan_command(CMD_START, slot, stamp, where, outcome, cfg, '0);
  endfunction

  function automatic void plan_stop(input int slot, input int stamp, input position_e where,
                                    input int outcome = EXPECT_ACCEPT);
    plan_command(CMD_STOP, slot, stamp, where, outcome, '0, '0);
  endfunction

  function automatic void plan_commit(input int slot, input int stamp, input position_e where,
                                      input pa_trk_words_t words,
                                      input int outcome = EXPECT_ACCEPT);
    plan_command(CMD_COMMIT, slot, stamp, where, outcome, '0, words);
  endfunction

  // The earliest block stamp that a command planned now can still take
  function automatic int next_stamp();
    return filling_at(cycle + 1);
  endfunction

  // Acceptance follows the controller's checks, and an accepted command
  // reaches the group memory rows and the model.
  function automatic void issue(input planned_command_t command);
    model_command_t entry;
    bit             ok;
    int             slot;
    slot = command.slot;
    ok   = 1'b0;
    case (command.kind)
      CMD_START: begin
        if (host_state[slot] == CH_IDLE || host_state[slot] == CH_MISSED) begin
          cfg_rows[slot] = pack_cfg(command.cfg);
          ok             = cfg_legal(unpack_cfg(cfg_rows[slot]), families);
        end
        if (ok) begin
          run_rows[slot].start_gen   = !run_rows[slot].start_gen;
          run_rows[slot].start_stamp = STAMP_W'(command.stamp);
          run_rows[slot].stop_valid  = 1'b0;
          commit_rows[slot]          = '0;
          host_state[slot]           = CH_ARMED;
          host_commit_stamp[slot]    = -100;
          last_seq[slot]             = -1;
        end
      end
      CMD_STOP: begin
        ok = host_state[slot] == CH_ARMED || host_state[slot] == CH_RUNNING;
        if (ok) begin
          run_rows[slot].stop_valid = 1'b1;
          run_rows[slot].stop_stamp = STAMP_W'(command.stamp);
          host_state[slot]          = CH_STOPPING;
          host_stop_stamp[slot]     = command.stamp;
        end
      end
      default: begin
        ok = (host_state[slot] == CH_ARMED || host_state[slot] == CH_RUNNING) && words_legal(
            command.words) && !((command.stamp - host_commit_stamp[slot]) inside {1, 2});
        if (ok) begin
          commit_rows[slot] = '{
              valid: 1'b1,
              stamp: STAMP_W'(command.stamp),
              words: command.words
          };
          host_commit_stamp[slot] = command.stamp;
        end
      end
    endcase

    if (command.outcome == EXPECT_ACCEPT && !ok) begin
      $error("scenario: %s of channel %0d stamped %0d was refused", command.kind.name(),
             channel_of(slot), command.stamp);
      errors++;
    end
    if (command.outcome == EXPECT_REFUSE && ok) begin
      $error("scenario: %s of channel %0d stamped %0d was accepted", command.kind.name(),
             channel_of(slot), command.stamp);
      errors++;
    end
    if (verbose) begin
      $display("cycle %0d: %s of channel %0d stamped %0d %s", cycle, command.kind.name(),
               channel_of(slot), command.stamp, ok ? "accepted" : "refused");
    end
    if (!ok) begin
      refused++;
      return;
    end
    accepted++;
    entry.kind  = command.kind;
    entry.stamp = command.stamp;
    entry.cfg   = unpack_cfg(cfg_rows[slot]);
    entry.words = command.words;
    models[slot].accept(entry);
  endfunction

  function automatic void issue_planned();
    int i = 0;
    while (i < plan.size()) begin
      if (plan[i].issue_cycle == cycle) begin
        if (plan[i].stamp != filling)
          $fatal(1, "scenario: stamp %0d planned, %0d filling", plan[i].stamp, filling);
        issue(plan[i]);
        plan.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // A STOPPING channel is idle once the block after its stamp is processed
  function automatic void host_done(input int block);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (host_state[s] == CH_STOPPING && host_stop_stamp[s] + 1 == block) host_state[s] = CH_IDLE;
    end
  endfunction

  // ==========================================================================
  // Model run
  // ==========================================================================
  function automatic void make_pairs();
    for (int t = 0; t < BLOCK_PAIRS; t++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sample_mode == SAMPLES_FULL_SCALE) begin
          pairs[t][p].i = -4'sd8;
          pairs[t][p].q = -4'sd8;
        end else begin
          pairs[t][p].i = SAMPLE_W'($urandom());
          pairs[t][p].q = SAMPLE_W'($urandom());
        end
      end
    end
  endfunction

  function automatic void run_model(input int slot, input int block);
    if (expected[slot].size() != 0) begin
      $error("dump of channel %0d for block %0d never came", channel_of(slot),
             expected[slot][0].block);
      errors++;
      expected[slot].delete();
    end
    models[slot].begin_block(block);
    for (int t = 0; t < BLOCK_PAIRS; t++) models[slot].process(t, pairs[t]);
    while (models[slot].dumps.size() != 0) expected[slot].push_back(models[slot].dumps.pop_front());
    expected_started[slot] = models[slot].started;
    expected_missed[slot]  = models[slot].missed;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Inputs change on the falling edge. Grants and takes follow two time
  // units later, so that they see the lane's outputs of the same cycle.
  function automatic void drive_schedule();
    sched.count      = COUNT_W'(filling) << PAIR_W;
    sched.rate_error = 1'b0;
    sched.proc       = phase.proc;
    sched.slot       = SLOT_W'(phase.slot);
    sched.index      = PAIR_W'(phase.index);
    sched.block      = BLOCK_W'(phase.block);
    sched.pair       = phase.proc ? pairs[phase.index] : pa_trk_pair_t'(16'($urandom()));
    sched.gap        = phase.gap;
    sched.gap_cycle  = GAP_W'(phase.gap_cycle);
    sched.write_back = phase.write_back;
    sched.wb_slot    = SLOT_W'(phase.wb_slot);
    sched.load_slot  = SLOT_W'(phase.load_slot);
    sched.load_block = BLOCK_W'(phase.load_block);
    sched.done       = phase.done;
    sched.done_block = BLOCK_W'(phase.done_block);
  endfunction

  function automatic void drive_load();
    int slot;
    if (phase.gap && phase.gap_cycle == load_cycle) begin
      slot                  = phase.load_slot;
      chan.load             = 1'b1;
      chan.load_channel     = CHANNEL_W'(channel_of(slot));
      chan.load_block       = BLOCK_W'(phase.load_block);
      chan.load_state_valid = state_written[slot];
      chan.load_state       = state_written[slot] ? state_rows[slot] : '0;
      chan.load_cfg         = unpack_cfg(cfg_rows[slot]);
      chan.load_run         = run_rows[slot];
      chan.load_commit      = commit_rows[slot];
    end else if (chan.load) begin
      chan.load             = 1'b0;
      chan.load_channel     = ~chan.load_channel;
      chan.load_block       = ~chan.load_block;
      chan.load_state_valid = ~chan.load_state_valid;
      chan.load_state       = ~chan.load_state;
      chan.load_cfg         = pa_trk_cfg_t'(~chan.load_cfg);
      chan.load_run         = pa_trk_run_t'(~chan.load_run);
      chan.load_commit      = pa_trk_commit_t'(~chan.load_commit);
    end
  endfunction

  function automatic void drive_response();
    fetch.rvalid  = 1'b0;
    fetch.rsource = SOURCE_W'($urandom());
    fetch.rdata   = $urandom();
    if (responses.size() != 0 && responses[0].cycle == cycle) begin
      fetch.rvalid  = 1'b1;
      fetch.rsource = SOURCE_W'(responses[0].source);
      fetch.rdata   = code.words[responses[0].addr];
      void'(responses.pop_front());
    end
  endfunction

  function automatic bit request_window_closed();
    return phase.gap && phase.gap_cycle >= 1 && phase.gap_cycle <= load_cycle;
  endfunction

  // One grant a cycle, earliest due first
  function automatic void decide_grants();
    int best = -1;
    fetch.gnt = '0;
    if (request_window_closed()) return;
    for (int s = 0; s < FETCH_SOURCES; s++) begin
      if (fetch.req[s] === 1'b1) begin
        if (request_since[s] < 0) begin
          request_since[s] = cycle;
          request_due[s]   = cycle + draw_delay(grant_mode, GRANT_LIMIT - FETCH_SOURCES + 1);
          request_addr[s]  = fetch.addr[s];
        end
        if (request_due[s] <= cycle && (best < 0 || request_due[s] < request_due[best])) best = s;
      end
    end
    if (best >= 0) fetch.gnt[best] = 1'b1;
  endfunction

  function automatic void decide_take();
    dump.take = 1'b0;
    if (dump.valid === 1'b1) begin
      if (!dump_open) begin
        dump_open         = 1'b1;
        dump_rise_cycle   = cycle;
        dump_delay        = draw_delay(take_mode, TAKE_LIMIT);
        dump_rise_block   = phase.block;
        dump_rise_slot    = phase.slot;
        dump_rise_in_time = phase.proc || (phase.gap && phase.gap_cycle <= GAP_WRITE);
        if (phase.gap && phase.gap_cycle > latest_rise) latest_rise = phase.gap_cycle;
        dump_held = dump.dump;
      end else if (dump.dump !== dump_held) begin
        $error("dump of channel %0d changed while valid", dump_held.channel);
        errors++;
        dump_held = dump.dump;
      end
      dump.take = cycle >= dump_rise_cycle + dump_delay;
    end else if (dump_open) begin
      $error("dump of channel %0d withdrawn before its take", dump_held.channel);
      errors++;
      dump_open = 1'b0;
    end
  endfunction

  task automatic drive_cycle();
    @(negedge clk);
    phase = upcoming;
    cycle++;
    while (full_cycle(filling) < cycle) filling++;
    rst_n = 1'b1;
    if (phase.proc && phase.index == 0) begin
      if (phase.slot == 0) make_pairs();
      run_model(phase.slot, phase.block);
    end
    drive_schedule();
    issue_planned();
    drive_load();
    drive_response();
    if (phase.done) host_done(phase.done_block);
    #DECIDE_DELAY;
    decide_grants();
    decide_take();
  endtask

  task automatic reset_design();
    rst_n                 = 1'b0;
    cycle                 = -1;
    filling               = first_block;
    phase                 = '{default: 0};
    upcoming              = '{default: 0};
    sched.count           = '0;
    sched.rate_error      = 1'b0;
    sched.proc            = 1'b0;
    sched.slot            = '0;
    sched.index           = '0;
    sched.block           = '0;
    sched.pair            = '0;
    sched.gap             = 1'b0;
    sched.gap_cycle       = '0;
    sched.write_back      = 1'b0;
    sched.wb_slot         = '0;
    sched.load_slot       = '0;
    sched.load_block      = '0;
    sched.done            = 1'b0;
    sched.done_block      = '0;
    chan.load             = 1'b0;
    chan.load_channel     = '0;
    chan.load_block       = '0;
    chan.load_state_valid = 1'b0;
    chan.load_state       = '0;
    chan.load_cfg         = '0;
    chan.load_run         = '0;
    chan.load_commit      = '0;
    fetch.gnt             = '0;
    fetch.rvalid          = 1'b0;
    fetch.rsource         = '0;
    fetch.rdata           = '0;
    dump.take             = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
  endtask

  // The cycle after the current one: the gap after reset, then blocks from
  // their start cycles on with idle cycles between them, then the drain.
  function automatic bit next_phase(input int stop_block, inout int drain);
    upcoming.done = 1'b0;
    if (!gap_done) begin
      upcoming = '{
          proc: 1'b0,
          slot: 0,
          index: 0,
          block: first_block,
          gap: 1'b1,
          gap_cycle: cursor_cycle,
          write_back: 1'b0,
          wb_slot: 0,
          load_slot: 0,
          load_block: first_block,
          done: 1'b0,
          done_block: 0
      };
      cursor_cycle++;
      if (cursor_cycle == GAP_CYCLES) begin
        gap_done     = 1'b1;
        cursor_cycle = 0;
      end
      return 1'b1;
    end

    if (!in_block) begin
      upcoming.proc = 1'b0;
      upcoming.gap  = 1'b0;
      if (next_block < stop_block) begin
        if (cycle + 1 < begin_cycle(next_block)) return 1'b1;
        in_block     = 1'b1;
        cursor_slot  = 0;
        cursor_cycle = 0;
      end else begin
        if (drain == 0) return 1'b0;
        drain--;
        return 1'b1;
      end
    end

    if (cursor_cycle < PROC_CYCLES) begin
      upcoming.proc  = 1'b1;
      upcoming.gap   = 1'b0;
      upcoming.slot  = cursor_slot;
      upcoming.index = cursor_cycle;
      upcoming.block = next_block;
    end else begin
      upcoming.proc       = 1'b0;
      upcoming.gap        = 1'b1;
      upcoming.gap_cycle  = cursor_cycle - PROC_CYCLES;
      upcoming.write_back = 1'b1;
      upcoming.wb_slot    = cursor_slot;
      upcoming.load_slot  = (cursor_slot + 1) % NUM_SLOTS;
      upcoming.load_block = (cursor_slot == NUM_SLOTS - 1) ? next_block + 1 : next_block;
      upcoming.done       = (cursor_slot == NUM_SLOTS - 1) && (cursor_cycle == SLOT_CYCLES - 1);
      upcoming.done_block = next_block;
    end
    cursor_cycle++;
    if (cursor_cycle == SLOT_CYCLES) begin
      cursor_cycle = 0;
      cursor_slot++;
      if (cursor_slot == NUM_SLOTS) begin
        in_block = 1'b0;
        next_block++;
      end
    end
    return 1'b1;
  endfunction

  // The only caller of drive_cycle, so that the simulator inlines it once
  task automatic drive(input int blocks, input int drain_cycles);
    int stop_block;
    int drain;
    stop_block = next_block + blocks;
    drain      = drain_cycles;
    while (next_phase(stop_block, drain)) drive_cycle();
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // Group memory: state rows and events in the write-back cycles, and a
  // state that holds still until the load.
  always @(posedge clk) begin
    int slot;
    if (rst_n && phase.gap && phase.write_back) begin
      slot = phase.wb_slot;
      if (phase.gap_cycle == GAP_WRITE) state_held = chan.state;
      if (phase.gap_cycle > GAP_WRITE && phase.gap_cycle <= load_cycle && chan.state !== state_held) begin
        $error("state of channel %0d changed in gap cycle %0d", channel_of(slot), phase.gap_cycle);
        errors++;
        state_held = chan.state;
      end
      if (phase.gap_cycle == wb_cycle) begin
        state_rows[slot][STATE_ROW_W-1:0] = chan.state[STATE_ROW_W-1:0];
        check_events(slot);
      end
      if (phase.gap_cycle == wb_cycle + 1) begin
        state_rows[slot][STATE_W-1:STATE_ROW_W] = chan.state[STATE_W-1:STATE_ROW_W];
        state_written[slot] = 1'b1;
        if (seq_probe_on) probe_state(slot);
      end
    end
  end

  function automatic void check_events(input int slot);
    if (chan.started !== expected_started[slot] || chan.missed !== expected_missed[slot]) begin
      $error("channel %0d block %0d: started %b missed %b, expected %b %b", channel_of(slot),
             phase.block, chan.started, chan.missed, expected_started[slot], expected_missed[slot]);
      errors++;
    end
    if (expected_started[slot] || expected_missed[slot]) begin
      events_checked++;
      if (verbose) begin
        $display("cycle %0d: channel %0d %s in block %0d", cycle, channel_of(slot),
                 expected_started[slot] ? "started" : "missed", phase.block);
      end
    end
    if (host_state[slot] == CH_ARMED && expected_started[slot]) host_state[slot] = CH_RUNNING;
    if (host_state[slot] == CH_ARMED && expected_missed[slot]) host_state[slot] = CH_MISSED;
    expected_started[slot] = 1'b0;
    expected_missed[slot]  = 1'b0;
  endfunction

  // SEQ of a stored state row. The wraps test finds its place as the one
  // field that equals the model's SEQ in every row written by a running
  // channel, then rewrites it in the row and the model alike.
  function automatic void probe_state(input int slot);
    if (models[slot].state != MODEL_RUNNING) return;
    if (seq_field < 0) begin
      probe_rows.push_back(state_rows[slot]);
      probe_seqs.push_back(models[slot].seq);
    end else if (seq_poke[slot] >= 0) begin
      state_rows[slot][seq_field+:SEQ_W] = SEQ_W'(seq_poke[slot]);
      models[slot].seq = seq_poke[slot];
      $display("cycle %0d: SEQ of channel %0d set to 0x%04h in block %0d", cycle, channel_of(slot),
               seq_poke[slot], phase.block);
      seq_poke[slot] = -1;
    end
  endfunction

  function automatic void find_seq_field();
    int found [$];
    bit values[int];
    bit match;
    foreach (probe_seqs[i]) values[probe_seqs[i]] = 1'b1;
    if (values.num() < 3) begin
      $error("SEQ probe: only %0d values of SEQ in %0d state rows", values.num(),
             probe_rows.size());
      errors++;
      return;
    end
    for (int p = 0; p <= STATE_W - SEQ_W; p++) begin
      match = 1'b1;
      foreach (probe_rows[i]) begin
        if (probe_rows[i][p+:SEQ_W] !== SEQ_W'(probe_seqs[i])) begin
          match = 1'b0;
          break;
        end
      end
      if (match) found.push_back(p);
    end
    if (found.size() != 1) begin
      $error("SEQ probe: %0d fields of the state match SEQ in %0d rows", found.size(),
             probe_rows.size());
      errors++;
      return;
    end
    seq_field = found[0];
    $display("SEQ is bit %0d up of the state, from %0d rows with %0d values", seq_field,
             probe_rows.size(), values.num());
  endfunction

  // Code RAM: requests held until granted, answered FETCH_LATENCY cycles
  // after the grant
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < FETCH_SOURCES; s++) begin
        if (fetch.req[s] === 1'b1 && request_window_closed()) begin
          $error("fetch request of source %0d in gap cycle %0d, before the load", s,
                 phase.gap_cycle);
          errors++;
        end
        if (fetch.req[s] === 1'b1 && fetch.gnt[s] === 1'b1) begin
          responses.push_back('{cycle: cycle + FETCH_LATENCY, source: s, addr: fetch.addr[s]});
          if (cycle - request_since[s] > longest_grant) longest_grant = cycle - request_since[s];
          request_since[s] = -1;
          grants++;
        end else if (request_since[s] >= 0) begin
          if (fetch.req[s] !== 1'b1) begin
            if (!phase.gap) begin
              $error("fetch request of source %0d withdrawn before its grant", s);
              errors++;
            end
            request_since[s] = -1;
          end else if (fetch.addr[s] !== request_addr[s]) begin
            $error("fetch address of source %0d changed before its grant", s);
            errors++;
            request_addr[s] = fetch.addr[s];
          end
        end
      end
    end
  end

  // Control outputs known after reset
  always @(posedge clk) begin
    if (rst_n && ($isunknown(
            dump.valid
        ) || $isunknown(
            fetch.req
        ) || (phase.gap && phase.gap_cycle == wb_cycle && phase.write_back && $isunknown(
            {chan.started, chan.missed}
        )))) begin
      $error("lane control output unknown in cycle %0d", cycle);
      errors++;
    end
  end

  // Combiner: every dump against the model, in order per channel
  always @(posedge clk) begin
    if (rst_n && dump.valid === 1'b1 && dump.take === 1'b1) begin
      check_dump(dump.dump);
      dump_open = 1'b0;
    end
  end

  function automatic void check_dump(input pa_trk_dump_t seen);
    expected_dump_t entry;
    pa_trk_dump_t   want;
    int             slot;
    slot = int'(seen.channel) % NUM_SLOTS;
    if (int'(seen.channel) / NUM_SLOTS != lane_index) begin
      $error("dump names channel %0d, which lane %0d does not serve", seen.channel, lane_index);
      errors++;
      return;
    end
    if (expected[slot].size() == 0) begin
      $error("unexpected dump of channel %0d, SEQ %0d, sample %0d", seen.channel, seen.seq,
             seen.stamp.sample);
      errors++;
      return;
    end
    entry = expected[slot].pop_front();
    want  = entry.dump;
    dumps_checked++;
    if (last_seq[slot] == (1 << SEQ_W) - 1 && want.seq == '0) seq_wraps++;
    last_seq[slot] = int'(want.seq);
    if (entry.block >= (1 << BLOCK_W)) late_dumps++;
    if (verbose) begin
      $display(
          "cycle %0d: dump of channel %0d, block %0d, SEQ %0d, TAG %0d, sample %0d, EPOCH %0d%s",
          cycle, want.channel, entry.block, want.seq, want.tag, want.stamp.sample,
          want.stamp.epoch, want.acc_sat ? ", ACC_SAT" : "");
    end
    if (want.acc_sat) saturated_dumps++;
    if (!dump_rise_in_time || dump_rise_block != entry.block || dump_rise_slot != slot) begin
      $error("dump of channel %0d for block %0d came in block %0d slot %0d %s", seen.channel,
             entry.block, dump_rise_block, dump_rise_slot,
             dump_rise_in_time ? "" : "after the write-back");
      errors++;
    end
    if (seen !== want) begin
      errors++;
      $error("dump of channel %0d, block %0d differs from the model", want.channel, entry.block);
      compare_field("channel", longint'(seen.channel), longint'(want.channel));
      compare_field("SEQ", longint'(seen.seq), longint'(want.seq));
      compare_field("TAG", longint'(seen.tag), longint'(want.tag));
      compare_field("SHIFT", longint'(seen.shift), longint'(want.shift));
      compare_field("ROTATION", longint'(seen.rotation), longint'(want.rotation));
      compare_field("COMBINE", longint'(seen.combine), longint'(want.combine));
      compare_field("DATA_EN", longint'(seen.data_en), longint'(want.data_en));
      compare_field("PILOT_EN", longint'(seen.pilot_en), longint'(want.pilot_en));
      compare_field("ACC_SAT", longint'(seen.acc_sat), longint'(want.acc_sat));
      compare_field("SAMPLE", longint'(seen.stamp.sample), longint'(want.stamp.sample));
      compare_field("CODE_FRAC", longint'(seen.stamp.code_frac), longint'(want.stamp.code_frac));
      compare_field("CARR_CYCLES", longint'(seen.stamp.carr_cycles),
                    longint'(want.stamp.carr_cycles));
      compare_field("CARR_FRAC", longint'(seen.stamp.carr_frac), longint'(want.stamp.carr_frac));
      compare_field("EPOCH", longint'(seen.stamp.epoch), longint'(want.stamp.epoch));
      for (int s = 0; s < NUM_SUMS; s++) begin
        compare_field($sformatf("sum %0d I", s), longint'(seen.sums[s].i),
                      longint'(want.sums[s].i));
        compare_field($sformatf("sum %0d Q", s), longint'(seen.sums[s].q),
                      longint'(want.sums[s].q));
      end
    end
  endfunction

  function automatic void compare_field(input string name, input longint seen, input longint want);
    if (seen != want) $display("  %s: seen %0d, expected %0d", name, seen, want);
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  // ---- GPS C/A ----
  function automatic int step_gps_ca(input int step);
    pa_trk_cfg_t cfg;
    int          prn;
    if (step != 0) return 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      prn                  = random_range(0, 9);
      cfg                  = new_cfg();
      cfg.port             = 1'($urandom());
      cfg.data_en          = (s != 1);
      cfg.pilot_en         = (s == 1) || (s == 3);
      cfg.combine          = (s == 3);
      cfg.rotation         = ROT_W'($urandom());
      cfg.n                = N_W'(random_range(1, 2));
      cfg.shift            = SHIFT_W'($urandom());
      cfg.tag              = TAG_W'($urandom());
      cfg.start_sample     = 32'(256 * random_range(2, 4) + random_range(0, 255));
      cfg.start_epoch      = EPOCH_W'($urandom());
      cfg.code_frac        = $urandom();
      cfg.carr_frac        = $urandom();
      cfg.carr_word        = random_carrier();
      cfg.code_rate        = random_rate(300, 499);
      cfg.comp[COMP_DATA]  = ca_comp(CA_DELAY[prn], random_spacing());
      cfg.comp[COMP_PILOT] = ca_comp(random_range(1, 1022), random_spacing());
      plan_start(s, 0, AT_RANDOM, cfg);
    end
    return 40;
  endfunction

  // ---- GPS L5 across the XA short cycle ----
  function automatic int step_l5(input int step);
    pa_trk_cfg_t cfg;
    if (step != 0) return 0;
    store_pattern(100, 10, 128'b0000110101);
    store_pattern(101, 20, 128'b00000100110101001110);
    for (int s = 0; s < NUM_SLOTS; s += 2) begin
      cfg = new_cfg();
      cfg.port = 1'(s / 2);
      cfg.pilot_en = 1'b1;
      cfg.combine = 1'b1;
      cfg.rotation = ROT_W'($urandom());
      cfg.code_len = CHIP_W'(10230);
      cfg.n = N_W'(1);
      cfg.shift = SHIFT_W'(random_range(4, 12));
      cfg.tag = TAG_W'($urandom());
      cfg.start_sample = 32'(256 * 2 + 256 * s + random_range(0, 255));
      cfg.start_epoch = EPOCH_W'($urandom());
      cfg.code_frac = $urandom();
      cfg.carr_frac = $urandom();
      cfg.carr_word = random_carrier();
      cfg.code_rate = random_rate(495, 499);
      cfg.comp[COMP_DATA] = generator_comp(FAMILY_L5, LFSR_W'(14'h1FFF),
                                           l5_init_b(random_range(1, 8000)), random_spacing());
      cfg.comp[COMP_PILOT] = generator_comp(FAMILY_L5, LFSR_W'(14'h1FFF),
                                            l5_init_b(random_range(1, 8000)), random_spacing());
      add_secondary(cfg.comp[COMP_DATA], 100, 10, random_range(0, 9));
      add_secondary(cfg.comp[COMP_PILOT], 101, 20, random_range(0, 19));
      plan_start(s, 0, AT_RANDOM, cfg);
    end
    return 180;
  endfunction

  // ---- Memory codes of 4,092 chips ----
  function automatic int step_memory(input int step);
    pa_trk_cfg_t cfg;
    int          base;
    if (step != 0) return 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      base = (s == 0) ? CODE_WORDS - 60 : 256 * s;
      store_random_code(base, 4092);
      store_random_code(base + 128, 4092);
      cfg                  = new_cfg();
      cfg.port             = 1'($urandom());
      cfg.pilot_en         = 1'b1;
      cfg.combine          = 1'(s % 2);
      cfg.boc              = (s == 3);
      cfg.rotation         = ROT_W'($urandom());
      cfg.code_len         = CHIP_W'(4092);
      cfg.shift            = SHIFT_W'(random_range(0, 10));
      cfg.tag              = TAG_W'($urandom());
      cfg.start_sample     = 32'(256 * random_range(2, 5) + random_range(0, 255));
      cfg.start_epoch      = EPOCH_W'($urandom());
      cfg.code_frac        = $urandom();
      cfg.carr_frac        = $urandom();
      cfg.carr_word        = random_carrier();
      cfg.code_rate        = random_rate(400, 499);
      cfg.comp[COMP_DATA]  = memory_comp(base, random_spacing());
      cfg.comp[COMP_PILOT] = memory_comp(base + 128, random_spacing());
      plan_start(s, 0, AT_RANDOM, cfg);
    end
    return 80;
  endfunction

  // ---- Secondary codes of 100 chips ----
  function automatic int step_secondary(input int step);
    pa_trk_cfg_t cfg;
    int          start[NUM_SLOTS] = '{29, 97, 0, 31};
    if (step != 0) return 0;
    store_random_code(200, 100);
    store_random_code(210, 100);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg                  = new_cfg();
      cfg.port             = 1'($urandom());
      cfg.pilot_en         = 1'b1;
      cfg.combine          = 1'($urandom());
      cfg.rotation         = ROT_W'($urandom());
      cfg.shift            = SHIFT_W'(random_range(0, 8));
      cfg.tag              = TAG_W'($urandom());
      cfg.start_sample     = 32'(256 * random_range(2, 4) + random_range(0, 255));
      cfg.start_epoch      = EPOCH_W'($urandom());
      cfg.code_frac        = $urandom();
      cfg.carr_frac        = $urandom();
      cfg.carr_word        = random_carrier();
      cfg.code_rate        = random_rate(470, 499);
      cfg.comp[COMP_DATA]  = ca_comp(CA_DELAY[s], random_spacing());
      cfg.comp[COMP_PILOT] = ca_comp(CA_DELAY[s+4], random_spacing());
      add_secondary(cfg.comp[COMP_DATA], 200, 100, start[s]);
      add_secondary(cfg.comp[COMP_PILOT], 210, 100, (start[s] + 50) % 100);
      plan_start(s, 0, AT_RANDOM, cfg);
    end
    return 50;
  endfunction

  // ---- BOC(1,1) ----
  function automatic int step_boc(input int step);
    pa_trk_cfg_t cfg;
    if (step != 0) return 0;
    store_random_code(400, 4092);
    store_random_code(528, 4092);
    store_random_code(700, 25);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg              = new_cfg();
      cfg.port         = 1'($urandom());
      cfg.pilot_en     = 1'b1;
      cfg.combine      = 1'b1;
      cfg.boc          = 1'b1;
      cfg.rotation     = ROT_W'(s);
      cfg.shift        = SHIFT_W'(random_range(0, 8));
      cfg.tag          = TAG_W'($urandom());
      cfg.start_sample = 32'(256 * random_range(2, 4) + random_range(0, 255));
      cfg.start_epoch  = EPOCH_W'($urandom());
      cfg.code_frac    = $urandom();
      cfg.carr_frac    = $urandom();
      cfg.carr_word    = random_carrier();
      cfg.code_rate    = random_rate(300, 499);
      if (s < 2) begin
        cfg.code_len         = CHIP_W'(4092);
        cfg.comp[COMP_DATA]  = memory_comp(400, (s == 0) ? 'h1000 : 'h2000);
        cfg.comp[COMP_PILOT] = memory_comp(528, (s == 0) ? 'h8000 : 'h0800);
        add_secondary(cfg.comp[COMP_PILOT], 700, 25, random_range(0, 24));
      end else begin
        cfg.comp[COMP_DATA]  = ca_comp(CA_DELAY[s], random_spacing());
        cfg.comp[COMP_PILOT] = ca_comp(CA_DELAY[s+2], random_spacing());
      end
      plan_start(s, 0, AT_RANDOM, cfg);
    end
    return 40;
  endfunction

  // ---- Spacings of the two components ----
  function automatic int step_spacing(input int step);
    pa_trk_cfg_t cfg;
    int          data_spacing [NUM_SLOTS] = '{'h8000, 'h0000, 'h0100, 'h4000};
    int          pilot_spacing[NUM_SLOTS] = '{'h0000, 'h8000, 'h7FFF, 'h1000};
    if (step != 0) return 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg                  = new_cfg();
      cfg.port             = 1'($urandom());
      cfg.pilot_en         = 1'b1;
      cfg.combine          = 1'b0;
      cfg.boc              = (s == 3);
      cfg.rotation         = ROT_W'($urandom());
      cfg.shift            = SHIFT_W'(random_range(0, 8));
      cfg.tag              = TAG_W'($urandom());
      cfg.start_sample     = 32'(256 * random_range(2, 4) + random_range(0, 255));
      cfg.start_epoch      = EPOCH_W'($urandom());
      cfg.code_frac        = $urandom();
      cfg.carr_frac        = $urandom();
      cfg.carr_word        = random_carrier();
      cfg.code_rate        = random_rate(300, 499);
      cfg.comp[COMP_DATA]  = ca_comp(CA_DELAY[s], data_spacing[s]);
      cfg.comp[COMP_PILOT] = ca_comp(CA_DELAY[s+5], pilot_spacing[s]);
      plan_start(s, 0, AT_RANDOM, cfg);
    end
    return 30;
  endfunction

  // A C/A channel whose epochs last exactly 2,048 samples from S
  function automatic pa_trk_cfg_t exact_cfg(input int slot, input int start_sample);
    pa_trk_cfg_t cfg;
    cfg                  = new_cfg();
    cfg.port             = 1'($urandom());
    cfg.pilot_en         = 1'b1;
    cfg.combine          = 1'b1;
    cfg.rotation         = ROT_W'($urandom());
    cfg.shift            = SHIFT_W'(random_range(0, 8));
    cfg.tag              = TAG_W'($urandom());
    cfg.start_sample     = 32'(start_sample);
    cfg.start_epoch      = EPOCH_W'($urandom());
    cfg.code_frac        = '0;
    cfg.carr_frac        = $urandom();
    cfg.carr_word        = random_carrier();
    cfg.code_rate        = EXACT_RATE;
    cfg.comp[COMP_DATA]  = ca_comp(CA_DELAY[slot], random_spacing());
    cfg.comp[COMP_PILOT] = ca_comp(CA_DELAY[slot+4], random_spacing());
    return cfg;
  endfunction

  function automatic pa_trk_words_t random_words(input int n_most);
    pa_trk_words_t words;
    words.carr_word = random_carrier();
    words.code_rate = random_rate(400, 499);
    words.n         = N_W'(random_range(1, n_most));
    words.shift     = SHIFT_W'($urandom());
    words.tag       = TAG_W'($urandom());
    return words;
  endfunction

  // ---- Start samples and interval ends at block edges ----
  // Channels of slots 0 and 3 end their intervals on the last and the
  // first sample of a block, then swap after a restart. Slot 2 starts at
  // the last sample of block k + 1, which is missed, and slot 1 at the last
  // sample of block k + 2 and later far outside the allowed range.
  function automatic int step_start(input int step);
    pa_trk_cfg_t cfg;
    int          stamp;
    if (step == 0) begin
      stamp = 0;
      plan_start(0, stamp, AT_LAST, exact_cfg(0, 256 * (stamp + 2)));
      plan_start(1, stamp, AT_FIRST, exact_cfg(1, 256 * (stamp + 2) + 255));
      plan_start(2, stamp, AT_LAST, exact_cfg(2, 256 * (stamp + 1) + 255));
      plan_start(3, stamp, AT_RANDOM, exact_cfg(3, 256 * (stamp + 2) + 1));
      return 20;
    end

    if (step == 1) begin
      stamp = next_stamp() + 1;
      plan_stop(0, stamp, AT_RANDOM);
      plan_stop(3, stamp, AT_RANDOM);
      plan_stop(1, stamp, AT_FIRST);
      plan_start(2, stamp + 1, AT_FIRST, exact_cfg(2, 256 * (stamp + 3)));
      return 5;
    end

    if (step == 2) begin
      stamp = next_stamp() + 1;
      plan_start(0, stamp, AT_FIRST, exact_cfg(0, 256 * (stamp + 2) + 1));
      plan_start(3, stamp, AT_LAST, exact_cfg(3, 256 * (stamp + 2)));
      cfg              = exact_cfg(1, 0);
      cfg.start_sample = 32'(256 * (stamp + 2)) + RATE_LIMIT;
      plan_start(1, stamp, AT_RANDOM, cfg);
      return 22;
    end

    if (step == 3) begin
      stamp = next_stamp();
      plan_stop(1, stamp, AT_RANDOM, EXPECT_REFUSE);
      cfg              = exact_cfg(1, 0);
      cfg.start_sample = 32'(256 * (stamp + 3)) + RATE_LIMIT - 1;
      plan_start(1, stamp + 1, AT_RANDOM, cfg);
      return 4;
    end
    return 0;
  endfunction

  // ---- STOP ----
  // Intervals end on the last sample of blocks k + 9, k + 17 and so on. A
  // STOP stamped k + 9 keeps the record of that block, one stamped k + 8
  // loses it. Slot 0 ends on the first sample of a block and its STOP
  // lands just before it. Slot 3 is stopped before its start.
  function automatic int step_stop(input int step);
    int stamp;
    if (step == 0) begin
      stamp = 0;
      plan_start(0, stamp, AT_RANDOM, exact_cfg(0, 256 * (stamp + 2) + 1));
      plan_start(1, stamp, AT_RANDOM, exact_cfg(1, 256 * (stamp + 2)));
      plan_start(2, stamp, AT_RANDOM, exact_cfg(2, 256 * (stamp + 2)));
      plan_start(3, stamp, AT_RANDOM, exact_cfg(3, 256 * (stamp + 20)));
      plan_stop(1, stamp + 9, AT_LAST);
      plan_stop(2, stamp + 8, AT_LAST);
      plan_stop(0, stamp + 9, AT_FIRST);
      plan_stop(3, stamp + 5, AT_RANDOM);
      plan_start(1, stamp + 10, AT_RANDOM, exact_cfg(1, 256 * (stamp + 12)), EXPECT_REFUSE);
      return 14;
    end

    if (step == 1) begin
      stamp = next_stamp() + 1;
      plan_start(1, stamp, AT_FIRST, exact_cfg(1, 256 * (stamp + 2) + 17));
      plan_start(2, stamp, AT_RANDOM, exact_cfg(2, 256 * (stamp + 3) + 255));
      plan_start(3, stamp, AT_LAST, exact_cfg(3, 256 * (stamp + 2) + 128));
      return 12;
    end

    if (step == 2) begin
      plan_stop(2, next_stamp(), AT_RANDOM);
      return 4;
    end
    return 0;
  endfunction

  // ---- COMMIT ----
  // Slot 0 has a boundary on the first sample of block k + 10 and a commit
  // stamped k + 9, which applies there. Slot 1 has a boundary on the last
  // sample of block k + 10 and a commit stamped k + 10, which waits for the
  // next boundary. Slot 2 gets two commits in one block, slot 3 two
  // commits in one interval and one refused as busy.
  function automatic int step_commit(input int step);
    int stamp;
    if (step == 0) begin
      stamp = 0;
      plan_start(0, stamp, AT_RANDOM, exact_cfg(0, 256 * (stamp + 2)));
      plan_start(1, stamp, AT_RANDOM, exact_cfg(1, 256 * (stamp + 2) + 255));
      plan_start(2, stamp, AT_RANDOM, exact_cfg(2, 256 * (stamp + 2) + 100));
      plan_start(3, stamp, AT_RANDOM, exact_cfg(3, 256 * (stamp + 2) + 7));
      plan_commit(0, stamp + 9, AT_LAST, random_words(3));
      plan_commit(1, stamp + 10, AT_FIRST, random_words(3));
      plan_commit(2, stamp + 5, AT_FIRST, random_words(3));
      plan_commit(2, stamp + 5, AT_LAST, random_words(3));
      plan_commit(3, stamp + 3, AT_RANDOM, random_words(3));
      plan_commit(3, stamp + 4, AT_RANDOM, random_words(3), EXPECT_REFUSE);
      plan_commit(3, stamp + 6, AT_RANDOM, random_words(3));
      return 14;
    end

    // Commits in every slot
    if (step == 1) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        plan_commit(s, next_stamp() + 1, AT_RANDOM, random_words(2));
      end
      return 10;
    end

    if (step == 2) begin
      stamp = next_stamp();
      plan_stop(1, stamp, AT_RANDOM);
      plan_start(1, stamp + 4, AT_RANDOM, exact_cfg(1, 256 * (stamp + 6)));
      plan_commit(1, stamp + 5, AT_RANDOM, random_words(2));
      return 30;
    end
    return 0;
  endfunction

  // ---- Mixed kinds ----
  function automatic pa_trk_cfg_t kind_cfg(input int kind, input int start_sample);
    pa_trk_cfg_t cfg;
    int          base;
    cfg              = new_cfg();
    cfg.port         = 1'($urandom());
    cfg.rotation     = ROT_W'($urandom());
    cfg.shift        = SHIFT_W'(random_range(0, 12));
    cfg.tag          = TAG_W'($urandom());
    cfg.start_sample = 32'(start_sample);
    cfg.start_epoch  = EPOCH_W'($urandom());
    cfg.code_frac    = $urandom();
    cfg.carr_frac    = $urandom();
    cfg.carr_word    = random_carrier();
    cfg.code_rate    = random_rate(350, 499);
    case (kind)
      0: begin
        cfg.n               = N_W'(random_range(1, 3));
        cfg.data_en         = 1'b1;
        cfg.comp[COMP_DATA] = ca_comp(random_range(1, 1022), random_spacing());
      end
      1: begin
        cfg.code_len = CHIP_W'(10230);
        cfg.pilot_en = 1'b1;
        cfg.combine = 1'b1;
        cfg.code_rate = random_rate(490, 499);
        cfg.comp[COMP_DATA] = generator_comp(FAMILY_L5, LFSR_W'(14'h1FFF),
                                             l5_init_b(random_range(1, 8000)), random_spacing());
        cfg.comp[COMP_PILOT] = generator_comp(FAMILY_L5, LFSR_W'(14'h1FFF),
                                              l5_init_b(random_range(1, 8000)), random_spacing());
        add_secondary(cfg.comp[COMP_DATA], 1000, 10, random_range(0, 9));
        add_secondary(cfg.comp[COMP_PILOT], 1001, 20, random_range(0, 19));
      end
      2: begin
        base                 = 1100;
        cfg.code_len         = CHIP_W'(4092);
        cfg.pilot_en         = 1'b1;
        cfg.combine          = 1'b1;
        cfg.boc              = 1'b1;
        cfg.comp[COMP_DATA]  = memory_comp(base, random_spacing());
        cfg.comp[COMP_PILOT] = memory_comp(base + 128, random_spacing());
        add_secondary(cfg.comp[COMP_PILOT], 1400, 25, random_range(0, 24));
      end
      default: begin
        cfg.code_len = CHIP_W'(10230);
        cfg.pilot_en = 1'b1;
        cfg.combine = 1'($urandom());
        cfg.code_rate = random_rate(490, 499);
        cfg.comp[COMP_DATA] = generator_comp(FAMILY_E5A, LFSR_W'(14'h3FFF),
                                             LFSR_W'(random_range(1, 'h3FFF)), random_spacing());
        cfg.comp[COMP_PILOT] = generator_comp(FAMILY_E5A, LFSR_W'(14'h3FFF),
                                              LFSR_W'(random_range(1, 'h3FFF)), random_spacing());
        add_secondary(cfg.comp[COMP_DATA], 1500, 20, random_range(0, 19));
        add_secondary(cfg.comp[COMP_PILOT], 1510, 100, random_range(0, 99));
      end
    endcase
    return cfg;
  endfunction

  function automatic int step_mixed(input int step);
    int stamp;
    if (step == 0) begin
      store_random_code(1000, 20);
      store_random_code(1001, 20);
      store_random_code(1100, 4092);
      store_random_code(1228, 4092);
      store_random_code(1400, 25);
      store_random_code(1500, 20);
      store_random_code(1510, 100);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        plan_start(s, 0, AT_RANDOM, kind_cfg(s, 256 * 2 + random_range(0, 600)));
      end
      return 8;
    end

    // Commits every eight blocks
    if (step <= 12) begin
      stamp = next_stamp();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (random_range(1, 3) == 1) plan_commit(s, stamp, AT_RANDOM, random_words(2), EXPECT_ANY);
      end
      return (step == 12) ? 4 : 8;
    end
    return 0;
  endfunction

  // ---- Random ----
  function automatic pa_trk_cfg_t random_cfg(input int start_sample);
    pa_trk_cfg_t cfg;
    int          kind;
    kind = random_range(0, 9);
    if (kind >= 6) kind = (kind == 9) ? 0 : kind - 2;
    if (kind < 4) begin
      cfg = kind_cfg(kind, start_sample);
    end else begin
      cfg          = kind_cfg(0, start_sample);
      cfg.code_len = CHIP_W'(random_range(1023, 3000));
      cfg.data_en  = 1'($urandom());
      cfg.pilot_en = !cfg.data_en || 1'($urandom());
      cfg.combine  = cfg.data_en && cfg.pilot_en && 1'($urandom());
      cfg.boc      = 1'($urandom());
      cfg.n        = N_W'(random_range(1, 2));
      for (int c = 0; c < NUM_COMPS; c++) begin
        if (kind == 4) begin
          cfg.comp[c] = memory_comp(random_range(0, CODE_WORDS - 1), random_spacing());
        end else begin
          cfg.comp[c] = generator_comp(
              random_range(
                  3, NUM_FAMILIES - 1
              ),
              LFSR_W'($urandom()),
              LFSR_W'($urandom()),
              random_spacing()
          );
          cfg.comp[c].init_a &= lfsr_mask(int'(families[cfg.comp[c].family].stages));
          cfg.comp[c].init_b &= lfsr_mask(int'(families[cfg.comp[c].family].stages));
        end
        if (random_range(0, 2) == 0) begin
          add_secondary(cfg.comp[c], random_range(0, CODE_WORDS - 1), random_range(1, MAX_SEC_LEN),
                        0);
          cfg.comp[c].sec_start = SEC_IDX_W'(random_range(0, int'(cfg.comp[c].sec_len) - 1));
        end
      end
    end
    return cfg;
  endfunction

  function automatic int step_random(input int step, input int rounds);
    int stamp;
    int choice;
    int start_sample;
    if (step > rounds) return 0;
    if (step == rounds) return 2;
    if (step == 0) begin
      store_random_code(1000, 20);
      store_random_code(1001, 20);
      store_random_code(1100, 4092);
      store_random_code(1228, 4092);
      store_random_code(1400, 25);
      store_random_code(1500, 20);
      store_random_code(1510, 100);
    end

    begin
      stamp = next_stamp();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        choice = random_range(1, 100);
        case (host_state[s])
          CH_IDLE, CH_MISSED: begin
            if (choice <= 60) begin
              start_sample = 256 * (stamp + 2) + random_range(0, 1200);
              if (choice <= 5) start_sample = 256 * (stamp + 1) + random_range(0, 255);
              plan_start(s, stamp, AT_RANDOM, random_cfg(start_sample));
            end
          end
          CH_ARMED, CH_RUNNING: begin
            if (choice <= 4) plan_stop(s, stamp, AT_RANDOM, EXPECT_ANY);
            else if (choice <= 40) plan_commit(s, stamp, AT_RANDOM, random_words(2), EXPECT_ANY);
          end
          default: ;
        endcase
      end
    end
    return random_range(2, 6);
  endfunction

  // ---- Accumulator saturation ----
  // Full-scale samples at carrier phase index 3 wipe to (-176, -16) on
  // every sample. An all-ones data code and an all-zeros pilot code drive
  // the I sums to the upper and lower limits after 3,050,403 samples. A
  // second channel ends its interval after exactly 2,621,440 samples,
  // which must not saturate.
  function automatic int step_saturation(input int step);
    pa_trk_cfg_t cfg;
    int          first_slot;
    int          second_slot;
    longint      samples;
    if (step != 0) return 0;
    first_slot  = random_range(0, NUM_SLOTS - 1);
    second_slot = (first_slot + 1 + random_range(0, 2)) % NUM_SLOTS;
    sample_mode = SAMPLES_FULL_SCALE;
    store_constant_code(0, 10230, 1'b1);
    store_constant_code(512, 10230, 1'b0);

    cfg                  = new_cfg();
    cfg.port             = 1'($urandom());
    cfg.pilot_en         = 1'b1;
    cfg.combine          = 1'b1;
    cfg.code_len         = CHIP_W'(10230);
    cfg.n                = N_W'(32);
    cfg.shift            = SHIFT_W'(14);
    cfg.tag              = TAG_W'($urandom());
    cfg.start_sample     = 32'(256 * 2);
    cfg.carr_frac        = 32'h1C00_0000;
    cfg.carr_word        = '0;
    cfg.code_rate        = NCO_W'((longint'(327360) << 32) / 64'd3_100_000);
    cfg.comp[COMP_DATA]  = memory_comp(0, random_spacing());
    cfg.comp[COMP_PILOT] = memory_comp(512, random_spacing());
    plan_start(first_slot, 0, AT_RANDOM, cfg);
    samples = first_interval_samples(cfg);

    cfg.code_rate = 32'd536_346_624;
    cfg.code_frac = '0;
    plan_start(second_slot, 0, AT_RANDOM, cfg);
    $display(
        "saturating interval of %0d samples on channel %0d, %0d-sample interval on channel %0d",
        samples, channel_of(first_slot), first_interval_samples(cfg), channel_of(second_slot));
    watchdog_cycles = (samples / longint'(BLOCK_PAIRS) + 8) * longint'(BLOCK_CYCLES);
    return int'(samples / longint'(BLOCK_PAIRS)) + 4;
  endfunction

  // ---- Counter wraps ----
  // The schedule starts at block 2^24 - 42, so that the sample counter
  // wraps after block B + 41. Slots 0 to 2 run exact-rate channels whose
  // intervals end on the last sample of block B + 41 (SAMPLE 0), on the
  // first sample of block B + 42 and inside it. Once SEQ is found in the
  // state, it is set to 0xFFFE or 0xFFFF. Commits stamped before the wrap
  // apply after it, slot 2 is stopped in the first block after the wrap and
  // restarted, and slot 3 misses a start whose lead is exactly 2^31 and then
  // starts on a sample after the wrap from a START stamped before it.
  function automatic int step_wraps(input int step);
    pa_trk_cfg_t cfg;
    int          base;
    base = first_block;
    if (step == 0) begin
      seq_probe_on = 1'b1;
      plan_start(0, base, AT_RANDOM, exact_cfg(0, 256 * (base + 2)));
      plan_start(1, base, AT_RANDOM, exact_cfg(1, 256 * (base + 2) + 1));
      plan_start(2, base, AT_RANDOM, exact_cfg(2, 256 * (base + 2) + 128));

      // Slot 3 across the wrap
      cfg              = exact_cfg(3, 0);
      cfg.start_sample = 32'(256 * (base + 38)) + RATE_LIMIT;
      plan_start(3, base + 36, AT_RANDOM, cfg);
      cfg              = exact_cfg(3, 0);
      cfg.code_rate    = random_rate(400, 499);
      cfg.code_frac    = $urandom();
      cfg.start_sample = 32'(256 * (base + WRAP_BLOCKS) + 17);
      plan_start(3, base + 39, AT_RANDOM, cfg);
      return 30;
    end

    if (step == 1) begin
      find_seq_field();
      seq_poke[0] = 'hFFFE;
      seq_poke[1] = 'hFFFF;
      seq_poke[2] = 'hFFFE;

      // Commits due after the wrap
      plan_commit(0, base + WRAP_BLOCKS - 1, AT_LAST, random_words(1));
      plan_commit(1, base + WRAP_BLOCKS - 2, AT_RANDOM, random_words(2));

      // Slot 2 stopped and restarted after the wrap
      plan_stop(2, base + WRAP_BLOCKS, AT_FIRST);
      plan_start(2, base + WRAP_BLOCKS + 4, AT_RANDOM, exact_cfg(
                 2, 256 * (base + WRAP_BLOCKS + 6) + 255));
      return 30;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  // Each step plans commands and returns the number of blocks to run
  function automatic int scenario_step(input int step);
    case (test_name)
      "gps_ca":     return step_gps_ca(step);
      "l5":         return step_l5(step);
      "memory":     return step_memory(step);
      "secondary":  return step_secondary(step);
      "boc":        return step_boc(step);
      "spacing":    return step_spacing(step);
      "start":      return step_start(step);
      "stop":       return step_stop(step);
      "commit":     return step_commit(step);
      "mixed":      return step_mixed(step);
      "random":     return step_random(step, 40);
      "saturation": return step_saturation(step);
      "wraps":      return step_wraps(step);
      default: begin
        if (step == 0) begin
          $error("unknown test %s", test_name);
          errors++;
        end
        return 0;
      end
    endcase
  endfunction

  initial begin
    process this_process;
    int     seed;
    int     step;
    int     blocks;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if ($value$plusargs("SEED=%d", seed)) begin
      this_process = process::self();
      this_process.srandom(seed);
    end
    verbose = $test$plusargs("VERBOSE");
    if (!$value$plusargs("LANE=%d", lane_index)) lane_index = random_range(0, NUM_LANES - 1);
    lane_in_group_setup();
    first_block     = (test_name == "wraps") ? WRAP_FIRST_BLOCK : 0;

    errors          = 0;
    refused         = 0;
    accepted        = 0;
    grants          = 0;
    longest_grant   = 0;
    dumps_checked   = 0;
    saturated_dumps = 0;
    events_checked  = 0;
    latest_rise     = -1;
    seq_wraps       = 0;
    late_dumps      = 0;
    seq_probe_on    = 1'b0;
    seq_field       = -1;
    dump_open       = 1'b0;
    gap_done        = 1'b0;
    in_block        = 1'b0;
    cursor_slot     = 0;
    cursor_cycle    = 0;
    next_block      = first_block;
    sample_mode     = SAMPLES_RANDOM;
    grant_mode      = DELAY_RANDOM;
    take_mode       = DELAY_RANDOM;
    idle_percent    = 0;
    idle_most       = 0;
    code            = new();
    wipe_table      = new();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      models[s]            = new(channel_of(s), code, wipe_table);
      state_written[s]     = 1'b0;
      state_rows[s]        = '0;
      cfg_rows[s]          = '0;
      run_rows[s]          = '0;
      commit_rows[s]       = '0;
      host_state[s]        = CH_IDLE;
      host_stop_stamp[s]   = -100;
      host_commit_stamp[s] = -100;
      expected_started[s]  = 1'b0;
      expected_missed[s]   = 1'b0;
      last_seq[s]          = -1;
      seq_poke[s]          = -1;
    end
    foreach (request_since[s]) request_since[s] = -1;
    load_families();
    check_model();
    $display("test %s, seed %0d, lane %0d", test_name, seed, lane_index);

    case (test_name)
      "random", "mixed": begin
        idle_percent = 20;
        idle_most    = 400;
      end
      "commit": grant_mode = DELAY_LONG;
      "stop":   take_mode = DELAY_LONG;
      "saturation": begin
        grant_mode = DELAY_NONE;
        take_mode  = DELAY_NONE;
      end
      default:  ;
    endcase
    if (seed % 3 == 1 && test_name != "saturation") begin
      grant_mode = DELAY_LONG;
      take_mode  = DELAY_LONG;
    end

    reset_design();
    step = 0;
    do begin
      blocks = scenario_step(step);
      step++;
      drive(blocks, (blocks == 0) ? DRAIN_CYCLES : 0);
    end while (blocks != 0);

    // Everything expected has come
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (expected[s].size() != 0) begin
        $error("%0d dumps of channel %0d never came", expected[s].size(), channel_of(s));
        errors++;
      end
    end
    if (plan.size() != 0) begin
      $error("scenario: %0d planned commands were never issued", plan.size());
      errors++;
    end
    if (dump_open) begin
      $error("a dump is still waiting");
      errors++;
    end

    $display("%0d dumps checked (%0d saturated), %0d events, %0d commands accepted, %0d refused",
             dumps_checked, saturated_dumps, events_checked, accepted, refused);
    $display("%0d fetches, longest grant wait %0d cycles, %0d blocks, %0d cycles", grants,
             longest_grant, next_block - first_block, cycle);
    if (latest_rise >= 0) $display("latest dump in gap cycle %0d", latest_rise);
    if (test_name == "wraps") begin
      $display("%0d SEQ wraps, %0d dumps after the sample counter wrapped", seq_wraps, late_dumps);
      if (seq_wraps == 0 || late_dumps == 0) begin
        $error("no dump crossed a wrap");
        errors++;
      end
      foreach (seq_poke[s]) begin
        if (seq_poke[s] >= 0) begin
          $error("SEQ of channel %0d was never set", channel_of(s));
          errors++;
        end
      end
    end
    if (test_name == "saturation" && saturated_dumps == 0) begin
      $error("no dump saturated");
      errors++;
    end
    if (errors == 0 && dumps_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  function automatic void lane_in_group_setup();
    wb_cycle   = GAP_WRITE + 2 * (lane_index % GROUP_LANES);
    load_cycle = GAP_LOAD + 2 * (lane_index % GROUP_LANES);
  endfunction

endmodule
