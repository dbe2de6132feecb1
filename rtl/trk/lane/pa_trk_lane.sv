// ============================================================================
// pa_trk_lane.sv : tracker lane serving four channels in turn
// ============================================================================

module pa_trk_lane
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          pa_trk_sched_if.lane  sched,
          pa_trk_chan_if.lane   chan,
          pa_trk_fetch_if.lane  fetch,
          pa_trk_dump_if.lane   dump,
          pa_trk_family_if.lane family
);

  // --------------------------------------------------------------------------
  // Local reset
  // --------------------------------------------------------------------------
  // The lane resets from its own registered copy of rst_n, one cycle late.
  // This keeps the port's reset tree off the restore multiplexers, and the
  // first load comes many cycles after reset.
  logic lane_rst_n;

  always_ff @(posedge clk) begin
    lane_rst_n <= rst_n;
  end

  // The outward strobes are gated by a flop of their own, to keep the lane's
  // reset tree off the port paths. It also takes lane_rst_n, which holds it
  // low one cycle longer with no effect, so that synthesis cannot join it
  // with lane_rst_n.
  logic strobe_enable;

  always_ff @(posedge clk) begin
    strobe_enable <= rst_n && lane_rst_n;
  end

  // --------------------------------------------------------------------------
  // Loaded state
  // --------------------------------------------------------------------------
  pa_trk_lane_fields_t restore;

  // The spare bits above the fields are written as zero and never read.
  assign restore = chan.load_state_valid ?
      pa_trk_lane_fields_t'(chan.load_state[FIELDS_W-1:0]) : '0;

  // --------------------------------------------------------------------------
  // Loaded configuration
  // --------------------------------------------------------------------------
  pa_trk_lane_cfg_t                 load_cfg;
  pa_trk_words_t                    start_words;
  logic             [NUM_COMPS-1:0] start_memory;
  logic             [NUM_COMPS-1:0] start_sec;

  always_comb begin
    load_cfg.enable      = {chan.load_cfg.pilot_en, chan.load_cfg.data_en};
    load_cfg.boc         = chan.load_cfg.boc;
    load_cfg.combine     = chan.load_cfg.combine;
    load_cfg.rotation    = chan.load_cfg.rotation;
    load_cfg.code_len_m1 = chan.load_cfg.code_len - CHIP_W'(1);
    for (int c = 0; c < NUM_COMPS; c++) begin
      load_cfg.spacing[c]       = chan.load_cfg.comp[c].spacing;
      load_cfg.code[c].memory   = chan.load_cfg.comp[c].memory;
      load_cfg.code[c].family   = chan.load_cfg.comp[c].family;
      load_cfg.code[c].base     = chan.load_cfg.comp[c].base;
      load_cfg.code[c].init_a   = chan.load_cfg.comp[c].init_a;
      load_cfg.code[c].init_b   = chan.load_cfg.comp[c].init_b;
      load_cfg.code[c].sec_base = chan.load_cfg.comp[c].sec_base;
      load_cfg.code[c].sec_len  = chan.load_cfg.comp[c].sec_len;
      start_memory[c]           = load_cfg.enable[c] && chan.load_cfg.comp[c].memory;
      start_sec[c]              = load_cfg.enable[c] && chan.load_cfg.comp[c].sec_len != '0;
    end
    start_words.carr_word = chan.load_cfg.carr_word;
    start_words.code_rate = chan.load_cfg.code_rate;
    start_words.n         = chan.load_cfg.n;
    start_words.shift     = chan.load_cfg.shift;
    start_words.tag       = chan.load_cfg.tag;
  end

  // --------------------------------------------------------------------------
  // Schedule and commands
  // --------------------------------------------------------------------------
  logic                             start;
  logic                             commit_now;
  logic                             commit_pend;
  pa_trk_lane_cfg_t                 cfg;
  logic             [CHANNEL_W-1:0] channel;
  pa_trk_chstate_e                  chstate;
  logic                             start_gen;
  logic                             active;
  logic                             armed;
  logic                             settled;
  logic                             step;
  pa_trk_sample_t                   sample;
  logic             [  COUNT_W-1:0] sample_index;
  logic                             fetch_open;
  logic                             fetch_close;
  logic                             started;
  logic                             missed;

  pa_trk_lane_ctrl u_ctrl (
      .clk              (clk),
      .rst_n            (lane_rst_n),
      .proc             (sched.proc),
      .index            (sched.index),
      .block            (sched.block),
      .pair             (sched.pair),
      .gap              (sched.gap),
      .gap_cycle        (sched.gap_cycle),
      .load             (chan.load),
      .load_channel     (chan.load_channel),
      .load_block       (chan.load_block),
      .load_port        (chan.load_cfg.port),
      .load_start_sample(chan.load_cfg.start_sample),
      .load_cfg         (load_cfg),
      .load_run         (chan.load_run),
      .load_commit_valid(chan.load_commit.valid),
      .load_commit_stamp(chan.load_commit.stamp),
      .restore_chstate  (restore.chstate),
      .restore_start_gen(restore.start_gen),
      .restore_fresh    (restore.nco.fresh),
      .start            (start),
      .commit_now       (commit_now),
      .commit_pend      (commit_pend),
      .cfg              (cfg),
      .channel          (channel),
      .chstate          (chstate),
      .start_gen        (start_gen),
      .active           (active),
      .armed            (armed),
      .settled          (settled),
      .step             (step),
      .sample           (sample),
      .sample_index     (sample_index),
      .fetch_open       (fetch_open),
      .fetch_close      (fetch_close),
      .started          (started),
      .missed           (missed)
  );

  // --------------------------------------------------------------------------
  // Code and carrier NCOs
  // --------------------------------------------------------------------------
  logic                             prime_ready;
  logic                             lead_adv;
  logic             [   CHIP_W-1:0] lead_index;
  logic                             lead_last;
  logic                             word_end;
  logic                             entering_last;
  logic                             interval_end;
  logic             [    NCO_W-1:0] code_frac;
  logic             [    NCO_W-1:0] carr_frac;
  logic             [    NCO_W-1:0] carr_cycles;
  logic             [  EPOCH_W-1:0] epoch;
  logic             [    SEQ_W-1:0] seq;
  logic             [    TAG_W-1:0] tag;
  logic             [  SHIFT_W-1:0] shift;
  pa_trk_lane_nco_t                 nco_state;
  logic             [NUM_COMPS-1:0] comp_ready;

  assign prime_ready = armed && settled && (&comp_ready);

  pa_trk_lane_nco u_nco (
      .clk            (clk),
      .rst_n          (lane_rst_n),
      .load           (chan.load),
      .restore        (restore.nco),
      .start          (start),
      .start_code_frac(chan.load_cfg.code_frac),
      .start_carr_frac(chan.load_cfg.carr_frac),
      .start_epoch    (chan.load_cfg.start_epoch),
      .start_words    (start_words),
      .commit_now     (commit_now),
      .commit_pend    (commit_pend),
      .commit_words   (chan.load_commit.words),
      .code_len_m1    (cfg.code_len_m1),
      .step           (step),
      .prime_ready    (prime_ready),
      .lead_adv       (lead_adv),
      .lead_index     (lead_index),
      .lead_last      (lead_last),
      .word_end       (word_end),
      .entering_last  (entering_last),
      .interval_end   (interval_end),
      .code_frac      (code_frac),
      .carr_frac      (carr_frac),
      .carr_cycles    (carr_cycles),
      .epoch          (epoch),
      .seq            (seq),
      .tag            (tag),
      .shift          (shift),
      .state          (nco_state)
  );

  // --------------------------------------------------------------------------
  // Components
  // --------------------------------------------------------------------------
  logic              [    NUM_COMPS-1:0]                  chip_prev;
  logic              [    NUM_COMPS-1:0]                  chip_cur;
  logic              [    NUM_COMPS-1:0]                  chip_next;
  logic              [    NUM_COMPS-1:0]                  word_req;
  logic              [    NUM_COMPS-1:0][CODE_ADDR_W-1:0] word_addr;
  logic              [    NUM_COMPS-1:0]                  sec_req;
  logic              [    NUM_COMPS-1:0][CODE_ADDR_W-1:0] sec_addr;
  pa_trk_lane_comp_t [    NUM_COMPS-1:0]                  comp_state;
  logic              [FETCH_SOURCES-1:0]                  source_rvalid;
  logic              [FETCH_SOURCES-1:0]                  source_req;

  for (genvar s = 0; s < FETCH_SOURCES; s++) begin : g_source
    assign source_rvalid[s] = fetch.rvalid && fetch.rsource == SOURCE_W'(s);
  end

  for (genvar c = 0; c < NUM_COMPS; c++) begin : g_comp
    pa_trk_lane_comp u_comp (
        .clk            (clk),
        .rst_n          (lane_rst_n),
        .load           (chan.load),
        .restore        (restore.comp[c]),
        .start          (start),
        .start_memory   (start_memory[c]),
        .start_sec      (start_sec[c]),
        .start_init_a   (chan.load_cfg.comp[c].init_a),
        .start_init_b   (chan.load_cfg.comp[c].init_b),
        .start_sec_index(chan.load_cfg.comp[c].sec_start),
        .enable         (cfg.enable[c]),
        .cfg            (cfg.code[c]),
        .code_len_m1    (cfg.code_len_m1),
        .families       (family.families),
        .active         (active),
        .lead_adv       (lead_adv),
        .lead_index     (lead_index),
        .lead_last      (lead_last),
        .word_end       (word_end),
        .entering_last  (entering_last),
        .fetch_open     (fetch_open),
        .fetch_close    (fetch_close),
        .word_req       (word_req[c]),
        .word_addr      (word_addr[c]),
        .word_gnt       (fetch.gnt[SRC_DATA_WORD+c]),
        .word_rvalid    (source_rvalid[SRC_DATA_WORD+c]),
        .sec_req        (sec_req[c]),
        .sec_addr       (sec_addr[c]),
        .sec_gnt        (fetch.gnt[SRC_DATA_SEC+c]),
        .sec_rvalid     (source_rvalid[SRC_DATA_SEC+c]),
        .rdata          (fetch.rdata),
        .chip_prev      (chip_prev[c]),
        .chip_cur       (chip_cur[c]),
        .chip_next      (chip_next[c]),
        .start_ready    (comp_ready[c]),
        .state          (comp_state[c])
    );
  end

  always_comb begin
    source_req = '0;
    fetch.addr = '0;
    for (int c = 0; c < NUM_COMPS; c++) begin
      source_req[SRC_DATA_WORD+c] = word_req[c];
      fetch.addr[SRC_DATA_WORD+c] = word_addr[c];
      source_req[SRC_DATA_SEC+c]  = sec_req[c];
      fetch.addr[SRC_DATA_SEC+c]  = sec_addr[c];
    end
  end

  // --------------------------------------------------------------------------
  // Taps, wipe-off and sums
  // --------------------------------------------------------------------------
  logic                            wiped_valid;
  logic                            wiped_last;
  logic signed      [  WIPE_W-1:0] wipe_i;
  logic signed      [  WIPE_W-1:0] wipe_q;
  logic             [NUM_SUMS-1:0] replica;
  logic                            sums_valid;
  pa_trk_sum_t      [NUM_SUMS-1:0] sums;
  logic                            sums_sat;
  pa_trk_lane_acc_t                acc_state;

  pa_trk_lane_taps u_taps (
      .clk       (clk),
      .rst_n     (lane_rst_n),
      .valid     (step),
      .last      (interval_end),
      .sample    (sample),
      .code_phase(code_frac[NCO_W-1-:NCO_W/2]),
      .carr_phase(carr_frac[NCO_W-1-:PHASE_W]),
      .chip_prev (chip_prev),
      .chip_cur  (chip_cur),
      .chip_next (chip_next),
      .spacing   (cfg.spacing),
      .boc       (cfg.boc),
      .out_valid (wiped_valid),
      .out_last  (wiped_last),
      .wipe_i    (wipe_i),
      .wipe_q    (wipe_q),
      .replica   (replica)
  );

  pa_trk_lane_acc u_acc (
      .clk       (clk),
      .rst_n     (lane_rst_n),
      .load      (chan.load),
      .restore   (restore.acc),
      .start     (start),
      .valid     (wiped_valid),
      .last      (wiped_last),
      .wipe_i    (wipe_i),
      .wipe_q    (wipe_q),
      .replica   (replica),
      .enable    (cfg.enable),
      .dump_valid(sums_valid),
      .dump_sums (sums),
      .dump_sat  (sums_sat),
      .state     (acc_state)
  );

  // --------------------------------------------------------------------------
  // Dump register
  // --------------------------------------------------------------------------
  logic dump_valid;

  pa_trk_lane_dump u_dump (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .interval_end(interval_end),
      .channel     (channel),
      .sample      (sample_index),
      .seq         (seq),
      .tag         (tag),
      .shift       (shift),
      .rotation    (cfg.rotation),
      .combine     (cfg.combine),
      .enable      (cfg.enable),
      .code_frac   (code_frac),
      .carr_frac   (carr_frac),
      .carr_cycles (carr_cycles),
      .epoch       (epoch),
      .sums_valid  (sums_valid),
      .sums        (sums),
      .sums_sat    (sums_sat),
      .valid       (dump_valid),
      .dump        (dump.dump),
      .take        (dump.take)
  );

  // --------------------------------------------------------------------------
  // Stored state
  // --------------------------------------------------------------------------
  pa_trk_lane_state_t stored;

  always_comb begin
    stored                  = '0;
    stored.fields.chstate   = chstate;
    stored.fields.start_gen = start_gen;
    stored.fields.nco       = nco_state;
    stored.fields.acc       = acc_state;
    stored.fields.comp      = comp_state;
  end

  assign chan.state = stored;

  // --------------------------------------------------------------------------
  // Outward strobes
  // --------------------------------------------------------------------------
  // In the first cycle after a reset the lane is still in reset from its own
  // copy and its registers hold their values from before, while the code
  // RAM, the combiner and the channel memory already run. The strobes are
  // therefore held low in that cycle. The buses beside them need no gate,
  // because the code RAM takes an address only with its request, the
  // combiner picks a dump only by its valid, and the channel memory reads
  // the state only in its write-back window, which opens many cycles after
  // reset.
  assign fetch.req    = strobe_enable ? source_req : '0;
  assign dump.valid   = strobe_enable && dump_valid;
  assign chan.started = strobe_enable && started;
  assign chan.missed  = strobe_enable && missed;

endmodule
