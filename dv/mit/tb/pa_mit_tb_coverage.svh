// ============================================================================
// pa_mit_tb_coverage.svh : cover points of the test plan
// ============================================================================

// Covergroups sit in the module, not in a class, so that the coverage data
// names each group as the source does. Every group samples the pins.
typedef enum int {
  APPLY_AWAY,
  APPLY_STROBE_CYCLE,
  APPLY_CYCLE_BEFORE,
  APPLY_STOPPED
} pa_mit_tb_apply_edge_e;

typedef enum int {
  ACCESS_OUTSIDE,
  ACCESS_UNUSED,
  ACCESS_WINDOW_RANGE,
  ACCESS_STAGING_RANGE,
  ACCESS_APPLY_BUSY,
  ACCESS_OTHER
} pa_mit_tb_refusal_e;

// ---- Strobe spacing ----
covergroup pa_mit_tb_strobe_cg with function sample (int gap, bit first);
  cp_gap: coverpoint gap {
    bins rate[] = {[1 : STROBE_SPACING - 1]};
    bins nominal = {STROBE_SPACING};
    bins slow = {[STROBE_SPACING + 1 : 64]};
    bins paused = {[65 : $]};
  }
  cp_first: coverpoint first {bins first_after_reset = {1};}
endgroup

// ---- APPLY ----
covergroup pa_mit_tb_apply_cg with function sample (
    int port, bit immediate, bit refused, pa_mit_tb_apply_edge_e edge_kind
);
  cp_port: coverpoint port {bins ports[] = {[0 : NUM_PORTS - 1]};}
  cp_immediate: coverpoint immediate;
  cp_refused: coverpoint refused;
  cp_edge: coverpoint edge_kind {
    bins away = {APPLY_AWAY};
    bins strobe_cycle = {APPLY_STROBE_CYCLE};
    bins cycle_before = {APPLY_CYCLE_BEFORE};
    bins stopped = {APPLY_STOPPED};
  }
  immediate_edge: cross cp_immediate, cp_edge;
  refused_port: cross cp_refused, cp_port;
endgroup

// ---- Output samples ----
covergroup pa_mit_tb_output_cg with function sample (int port, int value_i, bit blank);
  cp_port: coverpoint port {bins ports[] = {[0 : NUM_PORTS - 1]};}
  cp_value: coverpoint value_i {
    bins negative_full = {-OUT_MAX};
    bins negative = {[-OUT_MAX + 1 : -1]};
    bins zero = {0};
    bins positive = {[1 : OUT_MAX - 1]};
    bins positive_full = {OUT_MAX};
  }
  cp_blank: coverpoint blank;
  port_blank: cross cp_port, cp_blank;
endgroup

// ---- Refusals ----
covergroup pa_mit_tb_refusal_cg with function sample (pa_mit_tb_refusal_e kind, bit write);
  cp_kind: coverpoint kind {
    bins outside = {ACCESS_OUTSIDE};
    bins unused = {ACCESS_UNUSED};
    bins window_range = {ACCESS_WINDOW_RANGE};
    bins staging_range = {ACCESS_STAGING_RANGE};
    bins apply_busy = {ACCESS_APPLY_BUSY};
  }
  cp_write: coverpoint write;
endgroup

// ---- Status bits read as set ----
covergroup pa_mit_tb_status_cg with function sample (int bit_index);
  cp_bit: coverpoint bit_index {
    bins window = {IRQ_WINDOW};
    bins rate = {IRQ_RATE};
    bins lock[] = {IRQ_LOCK, IRQ_LOCK + IRQ_PORT_STRIDE};
    bins blank_high[] = {IRQ_BLANK_HIGH, IRQ_BLANK_HIGH + IRQ_PORT_STRIDE};
    bins blank_long[] = {IRQ_BLANK_LONG, IRQ_BLANK_LONG + IRQ_PORT_STRIDE};
    bins clip_high[] = {IRQ_CLIP_HIGH, IRQ_CLIP_HIGH + IRQ_PORT_STRIDE};
  }
endgroup

// ---- Live values read ----
covergroup pa_mit_tb_live_cg with function sample (int port, int stage, bit locked);
  cp_port: coverpoint port {bins ports[] = {[0 : NUM_PORTS - 1]};}
  cp_stage: coverpoint stage {bins stages[] = {[0 : NUM_STAGES - 1]};}
  cp_locked: coverpoint locked;
  stage_locked: cross cp_stage, cp_locked;
endgroup

covergroup pa_mit_tb_gain_cg with function sample (int gain);
  cp_gain: coverpoint gain {
    bins minimum = {GAIN_MIN};
    bins inside_range = {[GAIN_MIN + 1 : GAIN_MAX - 1]};
    bins maximum = {GAIN_MAX};
  }
endgroup

// ---- Snapshot reads ----
covergroup pa_mit_tb_sequence_cg with function sample (bit odd);
  cp_odd: coverpoint odd {bins even = {0}; bins odd = {1};}
endgroup

// ---- Settings written ----
// A field that the write does not hold is sampled as -1.
covergroup pa_mit_tb_settings_cg with function sample (
    int pre, int hold, int adaptive, int run_limit_on
);
  cp_pre: coverpoint pre {bins none = {0}; bins some = {[1 : 126]}; bins most = {127};}
  cp_hold: coverpoint hold {bins none = {0}; bins some = {[1 : 4094]}; bins most = {4095};}
  cp_adaptive: coverpoint adaptive {bins fixed = {0}; bins adaptive = {1};}
  cp_run_limit: coverpoint run_limit_on {bins off = {0}; bins on = {1};}
endgroup

covergroup pa_mit_tb_notch_cg with function sample (int mode, int pole, bit freeze);
  cp_mode: coverpoint mode {
    bins off = {NOTCH_OFF};
    bins monitor = {NOTCH_MONITOR};
    bins auto_mode = {NOTCH_AUTO};
    bins on = {NOTCH_ON};
  }
  cp_pole: coverpoint pole {bins poles[] = {[MIN_POLE : MAX_POLE]};}
  cp_freeze: coverpoint freeze;
endgroup

covergroup pa_mit_tb_loop_cg with function sample (int mode);
  cp_mode: coverpoint mode {bins run = {GAIN_RUN}; bins hold = {GAIN_HOLD}; bins set = {GAIN_SET};}
endgroup

// ---- Reset ----
covergroup pa_mit_tb_reset_cg with function sample (bit in_traffic, bit first_cycle_access);
  cp_traffic: coverpoint in_traffic {bins mid_traffic = {1};}
  cp_access: coverpoint first_cycle_access {bins first_cycle = {1};}
endgroup

pa_mit_tb_strobe_cg   strobe_coverage = new();
pa_mit_tb_apply_cg    apply_coverage = new();
pa_mit_tb_output_cg   output_coverage = new();
pa_mit_tb_refusal_cg  refusal_coverage = new();
pa_mit_tb_status_cg   status_coverage = new();
pa_mit_tb_live_cg     live_coverage = new();
pa_mit_tb_gain_cg     gain_coverage = new();
pa_mit_tb_sequence_cg sequence_coverage = new();
pa_mit_tb_settings_cg settings_coverage = new();
pa_mit_tb_notch_cg    notch_coverage = new();
pa_mit_tb_loop_cg     loop_coverage = new();
pa_mit_tb_reset_cg    reset_coverage = new();

// ----------------------------------------------------------------------------
// Samplers
// ----------------------------------------------------------------------------
longint               cover_last_accept;
bit                   cover_any_accept;
longint               cover_last_output;
longint               cover_reset_end;
bit                   cover_apply_pending;
int                   cover_apply_port;
bit                   cover_apply_immediate;
bit                   cover_apply_refused;
bit                   cover_apply_on_strobe;

initial begin
  cover_any_accept    = 0;
  cover_last_accept   = 0;
  cover_last_output   = -1000;
  cover_reset_end     = -1000;
  cover_apply_pending = 0;
end

function automatic pa_mit_tb_refusal_e refusal_kind(bit [ADDR_W-1:0] address, bit write);
  int offset = address & (PAGE_STRIDE - 1);
  if (address < PORT_PAGE)
    return address == REG_WINDOW && write ? ACCESS_WINDOW_RANGE : ACCESS_OUTSIDE;
  if (address >= PORT_PAGE + NUM_PORTS * PAGE_STRIDE && address < SNAP_PAGE) return ACCESS_OUTSIDE;
  if (address >= SNAP_PAGE + NUM_PORTS * PAGE_STRIDE) return ACCESS_OUTSIDE;
  if (address >= SNAP_PAGE) return ACCESS_UNUSED;
  if (offset == PORT_APPLY && write) return ACCESS_APPLY_BUSY;
  if (write && offset >= PORT_ENABLE && offset < PORT_LIVE_Z_RE &&
      (offset < PORT_REQUANT_GAIN + 4 || offset >= PORT_NOTCH_CTRL))
    return ACCESS_STAGING_RANGE;
  return ACCESS_UNUSED;
endfunction

always @(posedge clk) begin
  if (pins.rst_n !== 1'b1) begin
    if (cycle - cover_last_output < OUTPUT_DELAY) reset_coverage.sample(1, 0);
    cover_any_accept    = 0;
    cover_reset_end     = cycle + 1;
    cover_apply_pending = 0;
  end else begin
    // Strobes and outputs
    if (pins.adc_valid === 1'b1) begin
      strobe_coverage.sample(cover_any_accept ? int'(cycle - cover_last_accept) : 0,
                             !cover_any_accept);
      if (!cover_any_accept || cycle - cover_last_accept >= STROBE_SPACING) begin
        cover_last_accept = cycle;
        cover_any_accept  = 1;
      end
    end
    if (pins.out_valid === 1'b1) begin
      cover_last_output = cycle;
      for (int port = 0; port < NUM_PORTS; port++)
      output_coverage.sample(port, int'(pins.out_i[port]), pins.out_blank[port]);
    end

    // An APPLY is judged a cycle later, when the next strobe is known
    if (cover_apply_pending)
      apply_coverage.sample(cover_apply_port, cover_apply_immediate, cover_apply_refused,
                            cover_apply_on_strobe ? APPLY_STROBE_CYCLE :
          pins.adc_valid === 1'b1 ? APPLY_CYCLE_BEFORE :
          env != null && !env.strobes_on ? APPLY_STOPPED : APPLY_AWAY);
    cover_apply_pending = 0;

    // Bus transfers
    if (bus.psel === 1'b1 && bus.penable !== 1'b1 && cycle == cover_reset_end)
      reset_coverage.sample(0, 1);
    if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1) begin
      bit [ADDR_W-1:0] address;
      int              offset;
      int              port;
      bit              port_page;
      address   = bus.paddr & ~ADDR_W'(3);
      offset    = address & (PAGE_STRIDE - 1);
      port      = (address >> 8) - 1;
      port_page = address >= PORT_PAGE && address < PORT_PAGE + NUM_PORTS * PAGE_STRIDE;
      if (bus.pslverr === 1'b1)
        refusal_coverage.sample(refusal_kind(address, bus.pwrite), bus.pwrite);
      if (port_page && offset == PORT_APPLY && bus.pwrite) begin
        cover_apply_pending   = 1;
        cover_apply_port      = port;
        cover_apply_immediate = bus.pwdata[0];
        cover_apply_refused   = bus.pslverr;
        cover_apply_on_strobe = pins.adc_valid === 1'b1;
      end
      if (!bus.pwrite && bus.pslverr !== 1'b1) begin
        if (address == REG_IRQ_STATUS)
          for (int index = 0; index < 12; index++)
          if (bus.prdata[index]) status_coverage.sample(index);
        if (address == REG_SEQUENCE) sequence_coverage.sample(bus.prdata[0]);
        if (port_page && offset == PORT_GAIN)
          gain_coverage.sample(int'(signed'(bus.prdata[GAIN_W-1:0])));
        if (port_page && offset >= PORT_LIVE_LOCK &&
            (offset - PORT_LIVE_LOCK) % PORT_STAGE_STRIDE == 0)
          live_coverage.sample(port, (offset - PORT_LIVE_LOCK) / PORT_STAGE_STRIDE, bus.prdata[0]);
      end
      if (bus.pwrite && bus.pslverr !== 1'b1 && port_page) begin
        if (offset == PORT_BLANK_CTRL)
          settings_coverage.sample(int'(bus.pwdata[22:16]), -1, int'(bus.pwdata[1]), -1);
        if (offset == PORT_BLANK_HOLD)
          settings_coverage.sample(-1, int'(bus.pwdata[11:0]), -1, int'(bus.pwdata[31:16] != 0));
        if (offset >= PORT_NOTCH_CTRL && offset < PORT_LIVE_Z_RE &&
            (offset - PORT_NOTCH_CTRL) % PORT_STAGE_STRIDE == 0)
          notch_coverage.sample(int'(bus.pwdata[1:0]), int'(bus.pwdata[10:8]), bus.pwdata[4]);
        if (offset == PORT_REQUANT_CTRL) loop_coverage.sample(int'(bus.pwdata[1:0]));
      end
    end
  end
end

task automatic sample_coverage();
  $display("INFO    %0d snapshot reads kept, %0d torn", env.host.kept_reads, env.host.torn_reads);
endtask
