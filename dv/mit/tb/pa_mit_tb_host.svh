// ============================================================================
// pa_mit_tb_host.svh : APB host with settings, apply and snapshot tasks
// ============================================================================

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
// verilog_format: off
localparam bit [ADDR_W-1:0] REG_ID           = 'h0000;
localparam bit [ADDR_W-1:0] REG_SAMPLE_COUNT = 'h0004;
localparam bit [ADDR_W-1:0] REG_WINDOW       = 'h0008;
localparam bit [ADDR_W-1:0] REG_SEQUENCE     = 'h000C;
localparam bit [ADDR_W-1:0] REG_IRQ_STATUS   = 'h0010;
localparam bit [ADDR_W-1:0] REG_IRQ_ENABLE   = 'h0014;
localparam bit [ADDR_W-1:0] PORT_PAGE        = 'h0100;
localparam bit [ADDR_W-1:0] SNAP_PAGE        = 'h0400;
localparam bit [ADDR_W-1:0] PAGE_STRIDE      = 'h0100;

localparam bit [31:0] ID_VALUE     = 32'h504D_0142;
localparam int        RESET_WINDOW = 16;

// ---- Port page ----
localparam int PORT_APPLY        = 'h00;
localparam int PORT_BUSY         = 'h04;
localparam int PORT_APPLIED_AT   = 'h08;
localparam int PORT_BLANK_LIMIT  = 'h0C;
localparam int PORT_CLIP_LIMIT   = 'h10;
localparam int PORT_GAIN         = 'h14;
localparam int PORT_ENABLE       = 'h20;
localparam int PORT_BLANK_CTRL   = 'h24;
localparam int PORT_BLANK_LEVEL  = 'h28;
localparam int PORT_BLANK_MEAN   = 'h2C;
localparam int PORT_BLANK_HOLD   = 'h30;
localparam int PORT_REQUANT_CTRL = 'h34;
localparam int PORT_REQUANT_GAIN = 'h38;
localparam int PORT_NOTCH_CTRL   = 'h40;
localparam int PORT_NOTCH_LOCK   = 'h44;
localparam int PORT_NOTCH_Z_RE   = 'h48;
localparam int PORT_NOTCH_Z_IM   = 'h4C;
localparam int PORT_LIVE_Z_RE    = 'h80;
localparam int PORT_LIVE_Z_IM    = 'h84;
localparam int PORT_LIVE_LOCK    = 'h88;
localparam int PORT_STAGE_STRIDE = 'h10;

// ---- Snapshot page ----
localparam int SNAP_OVER         = 'h00;
localparam int SNAP_BLANKED      = 'h04;
localparam int SNAP_PULSES       = 'h08;
localparam int SNAP_FULL_SCALE   = 'h0C;
localparam int SNAP_IN_POWER_LO  = 'h10;
localparam int SNAP_IN_POWER_HI  = 'h14;
localparam int SNAP_OUT_POWER_LO = 'h20;
localparam int SNAP_OUT_POWER_HI = 'h24;
localparam int SNAP_SATURATED    = 'h28;
localparam int SNAP_END_GAIN     = 'h2C;
localparam int SNAP_Z_RE         = 'h40;
localparam int SNAP_Z_IM         = 'h44;
localparam int SNAP_Z_MEAN       = 'h48;
localparam int SNAP_LOCKED       = 'h4C;
localparam int SNAP_REMOVED_LO   = 'h50;
localparam int SNAP_REMOVED_HI   = 'h54;
localparam int SNAP_STAGE_STRIDE = 'h20;

// ---- IRQ_STATUS bits ----
localparam int        IRQ_WINDOW      = 0;
localparam int        IRQ_RATE        = 1;
localparam int        IRQ_LOCK        = 4;
localparam int        IRQ_BLANK_HIGH  = 5;
localparam int        IRQ_BLANK_LONG  = 6;
localparam int        IRQ_CLIP_HIGH   = 7;
localparam int        IRQ_PORT_STRIDE = 4;
localparam bit [31:0] IRQ_ALL         = 32'h0000_0FF3;
// verilog_format: on

function automatic bit [ADDR_W-1:0] port_register(int port, int offset, int stage = 0);
  return PORT_PAGE + PAGE_STRIDE * port + offset + PORT_STAGE_STRIDE * stage;
endfunction

function automatic bit [ADDR_W-1:0] snapshot_register(int port, int offset, int stage = 0);
  return SNAP_PAGE + PAGE_STRIDE * port + offset + SNAP_STAGE_STRIDE * stage;
endfunction

function automatic int irq_bit(int event_bit, int port);
  return event_bit >= IRQ_LOCK ? event_bit + IRQ_PORT_STRIDE * port : event_bit;
endfunction

// ----------------------------------------------------------------------------
// Settings words
// ----------------------------------------------------------------------------
function automatic bit [31:0] blank_ctrl_word(pa_mit_blank_cfg_t cfg);
  return {9'b0, cfg.pre, 4'b0, cfg.mean_shift, 6'b0, cfg.adaptive, cfg.enable};
endfunction

function automatic bit [31:0] blank_level_word(pa_mit_blank_cfg_t cfg);
  return {8'b0, cfg.factor, 6'b0, cfg.threshold};
endfunction

function automatic bit [31:0] blank_hold_word(pa_mit_blank_cfg_t cfg);
  return {cfg.run_limit, 4'b0, cfg.hold};
endfunction

function automatic bit [31:0] requant_ctrl_word(pa_mit_requant_cfg_t cfg);
  return {cfg.target, 4'b0, cfg.step, 4'b0, cfg.period, 6'b0, cfg.mode};
endfunction

function automatic bit [31:0] notch_ctrl_word(pa_mit_notch_cfg_t cfg);
  return {12'b0, cfg.step, 5'b0, cfg.pole, 3'b0, cfg.freeze, 2'b0, cfg.mode};
endfunction

function automatic bit [31:0] notch_lock_word(pa_mit_notch_cfg_t cfg);
  return {cfg.lock_off, cfg.lock_on};
endfunction

// ----------------------------------------------------------------------------
// Snapshot read
// ----------------------------------------------------------------------------
// Words of one read of a port's snapshot page, framed by two reads of
// SEQUENCE. The words belong to one window when both are equal and even.
class pa_mit_tb_snapshot;
  int            port;
  int            offsets        [$];
  bit     [31:0] values         [$];
  bit     [15:0] first_sequence;
  bit     [15:0] last_sequence;
  longint        first_cycle;
  longint        last_cycle;

  function bit kept();
    return first_sequence == last_sequence && !first_sequence[0];
  endfunction

  function bit [31:0] value(int offset);
    foreach (offsets[w]) if (offsets[w] == offset) return values[w];
    pa_tb_log::error($sformatf("snapshot word %h was not read", offset));
    return '0;
  endfunction
endclass

// Every word of the snapshot page
function automatic void snapshot_offsets(ref int offsets[$]);
  int unit_offsets[10] = '{
      SNAP_OVER,
      SNAP_BLANKED,
      SNAP_PULSES,
      SNAP_FULL_SCALE,
      SNAP_IN_POWER_LO,
      SNAP_IN_POWER_HI,
      SNAP_OUT_POWER_LO,
      SNAP_OUT_POWER_HI,
      SNAP_SATURATED,
      SNAP_END_GAIN
  };
  int stage_offsets[6] = '{
      SNAP_Z_RE,
      SNAP_Z_IM,
      SNAP_Z_MEAN,
      SNAP_LOCKED,
      SNAP_REMOVED_LO,
      SNAP_REMOVED_HI
  };
  offsets.delete();
  foreach (unit_offsets[w]) offsets.push_back(unit_offsets[w]);
  for (int stage = 0; stage < NUM_STAGES; stage++)
  foreach (stage_offsets[w]) offsets.push_back(stage_offsets[w] + SNAP_STAGE_STRIDE * stage);
endfunction

// ----------------------------------------------------------------------------
// Host
// ----------------------------------------------------------------------------
class pa_mit_tb_host extends pa_tb_apb_host;
  // ---- Counts for the test plan ----
  int applies;
  int immediates;
  int apply_refusals;
  int refusals;
  int torn_reads;
  int kept_reads;

  function new(virtual pa_tb_bus_if bus);
    super.new(bus, '0);
    applies        = 0;
    immediates     = 0;
    apply_refusals = 0;
    refusals       = 0;
    torn_reads     = 0;
    kept_reads     = 0;
  endfunction

  function void reset_state();
  endfunction

  // ---- Single registers ----
  task read_port(input int port, input int offset, output bit [31:0] value, input int stage = 0);
    read_ok(port_register(port, offset, stage), value);
  endtask

  task write_port(input int port, input int offset, input bit [31:0] value, input int stage = 0);
    write_ok(port_register(port, offset, stage), value);
  endtask

  // Access that must be refused with pslverr
  task expect_error(input bit write, input bit [ADDR_W-1:0] address, input bit [31:0] data,
                    input string what);
    bit [31:0] value;
    bit        error;
    transfer(write, address, data, 4'hF, value, error);
    refusals++;
    if (!error) begin
      pa_tb_log::error(
          $sformatf(
          "%s: %s of %h accepted, expected pslverr", what, write ? "write" : "read", address));
      if (write) shadow_write(address, data, 4'hF);
    end
  endtask

  // ---- Staging ----
  task stage_blank(input int port, input pa_mit_blank_cfg_t cfg);
    write_port(port, PORT_BLANK_CTRL, blank_ctrl_word(cfg));
    write_port(port, PORT_BLANK_LEVEL, blank_level_word(cfg));
    write_port(port, PORT_BLANK_MEAN, 32'(cfg.mean_start));
    write_port(port, PORT_BLANK_HOLD, blank_hold_word(cfg));
  endtask

  task stage_notch(input int port, input int stage, input pa_mit_notch_cfg_t cfg);
    write_port(port, PORT_NOTCH_CTRL, notch_ctrl_word(cfg), stage);
    write_port(port, PORT_NOTCH_LOCK, notch_lock_word(cfg), stage);
    write_port(port, PORT_NOTCH_Z_RE, 32'(signed'(cfg.z_start.re)), stage);
    write_port(port, PORT_NOTCH_Z_IM, 32'(signed'(cfg.z_start.im)), stage);
  endtask

  task stage_requant(input int port, input pa_mit_requant_cfg_t cfg);
    write_port(port, PORT_REQUANT_CTRL, requant_ctrl_word(cfg));
    write_port(port, PORT_REQUANT_GAIN, 32'(signed'(cfg.gain)));
  endtask

  task stage(input int port, input pa_mit_port_cfg_t cfg);
    write_port(port, PORT_ENABLE, 32'(cfg.enable));
    stage_blank(port, cfg.blank);
    for (int stage = 0; stage < NUM_STAGES; stage++) stage_notch(port, stage, cfg.notch[stage]);
    stage_requant(port, cfg.requant);
  endtask

  // ---- APPLY ----
  task apply(input int port, input bit immediate, output bit accepted);
    bit error;
    write(port_register(port, PORT_APPLY), 32'(immediate), error);
    accepted = !error;
    count_apply(immediate, accepted);
  endtask

  task apply_ok(input int port, input bit immediate = 0);
    bit accepted;
    apply(port, immediate, accepted);
    if (!accepted)
      pa_tb_log::error($sformatf("APPLY of port %0d (immediate %b) refused", port, immediate));
  endtask

  // APPLY whose write completes in cycle `at_cycle`
  task apply_at(input int port, input longint at_cycle, input bit immediate, output bit accepted);
    bit error;
    write_at(port_register(port, PORT_APPLY), 32'(immediate), at_cycle, error);
    accepted = !error;
    count_apply(immediate, accepted);
  endtask

  function void count_apply(bit immediate, bit accepted);
    if (!accepted) apply_refusals++;
    else if (immediate) immediates++;
    else applies++;
  endfunction

  // Stages the settings and applies them
  task configure(input int port, input pa_mit_port_cfg_t cfg, input bit immediate = 0);
    stage(port, cfg);
    apply_ok(port, immediate);
  endtask

  // Polls BUSY until it reads clear
  task wait_idle(input int port, input longint limit_cycles = 100000);
    bit [31:0] value;
    longint    limit = bus.cycle + limit_cycles;
    forever begin
      read_port(port, PORT_BUSY, value);
      if (!value[0]) break;
      if (bus.cycle > limit) begin
        pa_tb_log::error($sformatf("port %0d still BUSY after %0d cycles", port, limit_cycles));
        break;
      end
      repeat (16) @(posedge bus.clk);
    end
  endtask

  // ---- Windows and status ----
  task set_window(input int shift);
    write_ok(REG_WINDOW, 32'(shift));
  endtask

  task enable_irq(input bit [31:0] mask);
    write_ok(REG_IRQ_ENABLE, mask);
  endtask

  task clear_status(input bit [31:0] mask = IRQ_ALL);
    write_ok(REG_IRQ_STATUS, mask);
  endtask

  task read_status(output bit [31:0] status);
    read_ok(REG_IRQ_STATUS, status);
  endtask

  // Polls IRQ_STATUS until `bit_index` is set, then clears it
  task wait_event(input int bit_index, input longint limit_cycles, output bit seen);
    bit [31:0] status;
    longint    limit = bus.cycle + limit_cycles;
    seen = 0;
    while (bus.cycle <= limit) begin
      read_status(status);
      if (status[bit_index]) begin
        seen = 1;
        clear_status(32'(1) << bit_index);
        break;
      end
      repeat (32) @(posedge bus.clk);
    end
  endtask

  // ---- Snapshots ----
  // Reads SEQUENCE, the given words of the port's snapshot page and SEQUENCE
  // again, back to back
  task read_snapshot(input int port, input int offsets[$], output pa_mit_tb_snapshot snapshot);
    bit [31:0] value;
    snapshot      = new();
    snapshot.port = port;
    bus_lock.get(1);
    @(negedge bus.clk);
    snapshot.first_cycle = bus.cycle;
    read_body(REG_SEQUENCE, value);
    snapshot.first_sequence = value[15:0];
    foreach (offsets[w]) begin
      read_body(snapshot_register(port, offsets[w]), value);
      snapshot.offsets.push_back(offsets[w]);
      snapshot.values.push_back(value);
    end
    read_body(REG_SEQUENCE, value);
    snapshot.last_sequence = value[15:0];
    snapshot.last_cycle    = last_done - 1;
    bus_lock.put(1);
    if (snapshot.kept()) kept_reads++;
    else torn_reads++;
  endtask

  task read_body(input bit [ADDR_W-1:0] address, output bit [31:0] value);
    bit error;
    transfer_body(1'b0, address, 32'h0, 4'h0, value, error);
    if (error) pa_tb_log::error($sformatf("read of %h refused", address));
    @(negedge bus.clk);
  endtask

  task read_full_snapshot(input int port, output pa_mit_tb_snapshot snapshot);
    int offsets[$];
    snapshot_offsets(offsets);
    read_snapshot(port, offsets, snapshot);
  endtask

endclass
