// ============================================================================
// pa_mit_ctrl.sv : mitigation register file, apply, windows and interrupt
// ============================================================================

module pa_mit_ctrl
  import pa_mit_pkg::*;
  import pa_mit_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    pa_apb_if.completer apb,

    // ADC pins
    input logic                            adc_valid,
    input logic [NUM_PORTS-1:0][ADC_W-1:0] adc_i,
    input logic [NUM_PORTS-1:0][ADC_W-1:0] adc_q,

    // Chains
    pa_mit_stream_if.source adc_stream[           NUM_PORTS],
    pa_mit_blank_if.ctrl    blank     [           NUM_PORTS],
    pa_mit_notch_if.ctrl    notch     [NUM_PORTS*NUM_STAGES],
    pa_mit_requant_if.ctrl  requant   [           NUM_PORTS],

    output logic [NUM_PORTS-1:0] output_clear,
    output logic                 irq
);

  localparam int ADDR_W = pa_pkg::ADDR_W;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TARGET_NONE     = 2'd0,
    TARGET_GLOBAL   = 2'd1,
    TARGET_PORT     = 2'd2,
    TARGET_SNAPSHOT = 2'd3
  } target_e;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int STAGE_W = $clog2(NUM_STAGES);

  logic    [  PAGE_W-1:0] page;
  logic    [OFFSET_W-1:0] offset;
  logic    [  PORT_W-1:0] page_port;
  target_e                decode_target;
  logic                   port_word;
  logic                   snapshot_word;

  assign page = apb.paddr[ADDR_W-1:ADDR_W-PAGE_W];
  assign offset = apb.paddr[OFFSET_W+1:2];
  assign page_port = PORT_W'(page[PAGE_W-1:2] == PAGE_SNAPSHOT[PAGE_W-1:2] ? page - PAGE_SNAPSHOT :
                                                                             page - PAGE_PORT);

  // Port page: control words, staging words, then three live words a stage
  always_comb begin
    port_word = offset <= WORD_GAIN || staging_word(offset);
    if (offset >= WORD_LIVE_BASE &&
        offset < WORD_LIVE_BASE + OFFSET_W'(NUM_STAGES * STAGE_WORDS)) begin
      port_word = offset[1:0] <= LIVE_LOCK;
    end
  end

  // Snapshot page: blanker, requantizer, then six words a stage
  always_comb begin
    snapshot_word = offset <= WORD_IN_POWER_HI ||
                    (offset >= WORD_OUT_POWER_LO && offset <= WORD_END_GAIN);
    if (offset >= WORD_SNAP_BASE &&
        offset < WORD_SNAP_BASE + OFFSET_W'(NUM_STAGES * SNAP_STAGE_WORDS)) begin
      snapshot_word = offset[2:0] <= SNAP_REMOVED_HI;
    end
  end

  always_comb begin
    decode_target = TARGET_NONE;
    if (page == PAGE_GLOBAL && offset <= WORD_IRQ_ENABLE) begin
      decode_target = TARGET_GLOBAL;
    end else if (page >= PAGE_PORT && page < PAGE_PORT + PAGE_W'(NUM_PORTS) && port_word) begin
      decode_target = TARGET_PORT;
    end else if (page >= PAGE_SNAPSHOT && page < PAGE_SNAPSHOT + PAGE_W'(NUM_PORTS) &&
                 snapshot_word) begin
      decode_target = TARGET_SNAPSHOT;
    end
  end

  // --------------------------------------------------------------------------
  // APB completer
  // --------------------------------------------------------------------------
  // A transfer is taken when psel is high on an idle completer, so penable
  // is not read. Writes complete in the next cycle and reads one cycle later.
  logic                    request_q;
  logic                    write_q;
  target_e                 target_q;
  logic    [   PORT_W-1:0] port_q;
  logic    [ OFFSET_W-1:0] offset_q;
  logic    [         31:0] wdata_q;
  logic                    illegal_q;
  logic                    pready_q;
  logic    [         31:0] prdata_q;

  logic                    capture;
  logic                    read_sample;
  logic                    illegal;
  logic                    refused;
  logic                    write_done;
  logic    [         31:0] read_value;
  logic    [NUM_PORTS-1:0] busy;

  assign capture     = apb.psel && !request_q;
  assign read_sample = request_q && !write_q && !pready_q;

  always_comb begin
    illegal = 1'b0;
    if (decode_target == TARGET_GLOBAL && offset == WORD_WINDOW) begin
      illegal = apb.pwdata[WINDOW_SHIFT_W-1:0] < WINDOW_SHIFT_W'(MIN_WINDOW) ||
                apb.pwdata[WINDOW_SHIFT_W-1:0] > WINDOW_SHIFT_W'(MAX_WINDOW);
    end else if (decode_target == TARGET_PORT && staging_word(offset)) begin
      illegal = cfg_illegal(offset, apb.pwdata);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      write_q   <= 1'b0;
      target_q  <= TARGET_NONE;
      port_q    <= '0;
      offset_q  <= '0;
      wdata_q   <= '0;
      illegal_q <= 1'b0;
      pready_q  <= 1'b0;
    end else begin
      request_q <= capture || (request_q && !pready_q);
      pready_q  <= (capture && apb.pwrite) || read_sample;
      if (capture) begin
        write_q   <= apb.pwrite;
        target_q  <= decode_target;
        port_q    <= page_port;
        offset_q  <= offset;
        wdata_q   <= apb.pwdata;
        illegal_q <= apb.pwrite && illegal;
      end
    end
  end

  // Read data has no reset. It loads zero in every cycle without a read, so
  // it is known long before the first read completes.
  always_ff @(posedge clk) begin
    prdata_q <= read_sample ? read_value : '0;
  end

  // An APPLY without IMMEDIATE is refused while the port is busy
  assign refused = target_q == TARGET_NONE || illegal_q ||
                   (write_q && target_q == TARGET_PORT && offset_q == WORD_APPLY &&
                    !wdata_q[0] && busy[port_q]);

  assign apb.pready = pready_q && rst_n;
  assign apb.prdata = prdata_q;
  assign apb.pslverr = apb.pready && refused;

  assign write_done = apb.pready && write_q && !refused;

  // --------------------------------------------------------------------------
  // Global registers
  // --------------------------------------------------------------------------
  logic [WINDOW_SHIFT_W-1:0] window_size_q;
  logic                      global_write;

  assign global_write = write_done && target_q == TARGET_GLOBAL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_size_q <= WINDOW_SHIFT_W'(WINDOW_RESET);
    end else if (global_write && offset_q == WORD_WINDOW) begin
      window_size_q <= wdata_q[WINDOW_SHIFT_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Input, sample counter and windows
  // --------------------------------------------------------------------------
  logic                 accept;
  logic                 rate_error;
  logic                 window_end;
  logic                 window_done;
  logic [  COUNT_W-1:0] count;
  logic [    SEQ_W-1:0] sequence_number;
  logic [NUM_PORTS-1:0] armed;
  logic [NUM_PORTS-1:0] immediate;

  pa_mit_ctrl_input u_input (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_i      (adc_i),
      .adc_q      (adc_q),
      .window_size(window_size_q),
      .apply_armed(armed),
      .immediate  (immediate),
      .accept     (accept),
      .rate_error (rate_error),
      .window_end (window_end),
      .count      (count),
      .adc_stream (adc_stream)
  );

  pa_mit_ctrl_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept         (accept),
      .window_end     (window_end),
      .sequence_number(sequence_number),
      .window_done    (window_done)
  );

  // --------------------------------------------------------------------------
  // Unit views
  // --------------------------------------------------------------------------
  pa_mit_blank_fig_t   [           NUM_PORTS-1:0] blank_snapshot;
  pa_mit_requant_fig_t [           NUM_PORTS-1:0] requant_snapshot;
  pa_mit_notch_fig_t   [NUM_PORTS*NUM_STAGES-1:0] notch_snapshot;
  pa_mit_z_t           [NUM_PORTS*NUM_STAGES-1:0] live_z;
  logic                [NUM_PORTS*NUM_STAGES-1:0] live_locked;
  logic                [NUM_PORTS*NUM_STAGES-1:0] stage_lock_changed;
  logic                [           NUM_PORTS-1:0] run_ended;
  logic                [           NUM_PORTS-1:0] lock_changed;

  logic signed         [              GAIN_W-1:0] live_gain          [NUM_PORTS];
  pa_mit_port_cfg_t                               staging            [NUM_PORTS];
  pa_mit_port_cfg_t                               pending            [NUM_PORTS];
  logic                [           NUM_PORTS-1:0] load;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unit
    assign blank[p].cfg           = pending[p].blank;
    assign blank[p].port_enable   = pending[p].enable;
    assign blank[p].load          = load[p];
    assign blank_snapshot[p]      = blank[p].snapshot;
    assign run_ended[p]           = blank[p].run_ended;

    assign requant[p].cfg         = pending[p].requant;
    assign requant[p].port_enable = pending[p].enable;
    assign requant[p].load        = load[p];
    assign requant_snapshot[p]    = requant[p].snapshot;
    assign live_gain[p]           = requant[p].gain;

    assign lock_changed[p]        = |stage_lock_changed[p*NUM_STAGES+:NUM_STAGES];
  end

  for (genvar k = 0; k < NUM_PORTS * NUM_STAGES; k++) begin : g_stage
    assign notch[k].cfg          = pending[k/NUM_STAGES].notch[k%NUM_STAGES];
    assign notch[k].port_enable  = pending[k/NUM_STAGES].enable;
    assign notch[k].load         = load[k/NUM_STAGES];
    assign notch_snapshot[k]     = notch[k].snapshot;
    assign live_z[k]             = notch[k].z;
    assign live_locked[k]        = notch[k].locked;
    assign stage_lock_changed[k] = notch[k].lock_changed;
  end

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                  port_write;
  logic [NUM_PORTS-1:0][    COUNT_W-1:0] applied_at;
  logic [NUM_PORTS-1:0][FIG_COUNT_W-1:0] blank_limit;
  logic [NUM_PORTS-1:0][FIG_COUNT_W-1:0] clip_limit;
  logic [NUM_PORTS-1:0]                  blank_high;
  logic [NUM_PORTS-1:0]                  clip_high;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_write[p] = write_done && target_q == TARGET_PORT && port_q == PORT_W'(p);
    assign immediate[p]  = port_write[p] && offset_q == WORD_APPLY && wdata_q[0];

    pa_mit_ctrl_port u_port (
        .clk          (clk),
        .rst_n        (rst_n),
        .staging_write(port_write[p] && staging_word(offset_q)),
        .apply_write  (port_write[p] && offset_q == WORD_APPLY),
        .limit_write  (port_write[p]),
        .offset       (offset_q),
        .wdata        (wdata_q),
        .accept       (accept),
        .count        (count),
        .window_done  (window_done),
        .blanked      (blank_snapshot[p].blanked),
        .full_scale   (blank_snapshot[p].full_scale),
        .staging      (staging[p]),
        .pending      (pending[p]),
        .load         (load[p]),
        .armed        (armed[p]),
        .busy         (busy[p]),
        .applied_at   (applied_at[p]),
        .blank_limit  (blank_limit[p]),
        .clip_limit   (clip_limit[p]),
        .blank_high   (blank_high[p]),
        .clip_high    (clip_high[p])
    );
  end

  // The output register clears the samples that leave the requantizer in the
  // cycle of an immediate apply and in its load cycle
  assign output_clear = immediate | load;

  // --------------------------------------------------------------------------
  // Events and interrupt
  // --------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;

  pa_mit_ctrl_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable_write(global_write && offset_q == WORD_IRQ_ENABLE),
      .status_write(global_write && offset_q == WORD_IRQ_STATUS),
      .wdata       (wdata_q[IRQ_W-1:0]),
      .window_done (window_done),
      .rate_error  (rate_error),
      .lock_changed(lock_changed),
      .blank_high  (blank_high),
      .run_ended   (run_ended),
      .clip_high   (clip_high),
      .status      (irq_status),
      .enable      (irq_enable),
      .irq         (irq)
  );

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][31:0] port_rdata;
  logic [NUM_PORTS-1:0][31:0] snapshot_rdata;
  logic [         31:0]       global_rdata;

  always_comb begin
    case (offset_q)
      WORD_ID:
      global_rdata = {ID_MAGIC, ID_VERSION_MAJOR, ID_VERSION_MINOR, 4'(NUM_STAGES), 4'(NUM_PORTS)};
      WORD_SAMPLE_COUNT: global_rdata = count;
      WORD_WINDOW: global_rdata = 32'(window_size_q);
      WORD_SEQUENCE: global_rdata = 32'(sequence_number);
      WORD_IRQ_STATUS: global_rdata = 32'(irq_status);
      WORD_IRQ_ENABLE: global_rdata = 32'(irq_enable);
      default: global_rdata = '0;
    endcase
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_read
    logic [STAGE_W-1:0] stage;
    logic [STAGE_W-1:0] snapshot_stage;
    pa_mit_notch_fig_t figures;

    assign stage          = offset_q[STAGE_W+1:2];
    assign snapshot_stage = STAGE_W'((offset_q - WORD_SNAP_BASE) >> $clog2(SNAP_STAGE_WORDS));
    assign figures        = notch_snapshot[p*NUM_STAGES+int'(snapshot_stage)];

    always_comb begin
      port_rdata[p] = '0;
      if (staging_word(offset_q)) begin
        port_rdata[p] = cfg_read(staging[p], offset_q);
      end else if (offset_q >= WORD_LIVE_BASE) begin
        case (offset_q[1:0])
          LIVE_Z_RE: port_rdata[p] = extend_z(live_z[p*NUM_STAGES+int'(stage)].re);
          LIVE_Z_IM: port_rdata[p] = extend_z(live_z[p*NUM_STAGES+int'(stage)].im);
          default:   port_rdata[p] = 32'(live_locked[p*NUM_STAGES+int'(stage)]);
        endcase
      end else begin
        case (offset_q)
          WORD_BUSY:        port_rdata[p] = 32'(busy[p]);
          WORD_APPLIED_AT:  port_rdata[p] = applied_at[p];
          WORD_BLANK_LIMIT: port_rdata[p] = blank_limit[p];
          WORD_CLIP_LIMIT:  port_rdata[p] = clip_limit[p];
          WORD_GAIN:        port_rdata[p] = extend_gain(live_gain[p]);
          default:          port_rdata[p] = '0;
        endcase
      end
    end

    always_comb begin
      snapshot_rdata[p] = '0;
      if (offset_q >= WORD_SNAP_BASE) begin
        case (offset_q[2:0])
          SNAP_Z_RE: snapshot_rdata[p] = extend_z(figures.z.re);
          SNAP_Z_IM: snapshot_rdata[p] = extend_z(figures.z.im);
          SNAP_Z_MEAN: snapshot_rdata[p] = 32'(figures.z_mean);
          SNAP_LOCKED: snapshot_rdata[p] = 32'(figures.locked);
          SNAP_REMOVED_LO: snapshot_rdata[p] = figures.removed[31:0];
          default: snapshot_rdata[p] = $unsigned(32'($signed(figures.removed[REMOVED_W-1:32])));
        endcase
      end else begin
        case (offset_q)
          WORD_OVER:         snapshot_rdata[p] = blank_snapshot[p].over;
          WORD_BLANKED:      snapshot_rdata[p] = blank_snapshot[p].blanked;
          WORD_PULSES:       snapshot_rdata[p] = blank_snapshot[p].pulses;
          WORD_FULL_SCALE:   snapshot_rdata[p] = blank_snapshot[p].full_scale;
          WORD_IN_POWER_LO:  snapshot_rdata[p] = blank_snapshot[p].power[31:0];
          WORD_IN_POWER_HI:  snapshot_rdata[p] = 32'(blank_snapshot[p].power[FIG_POWER_W-1:32]);
          WORD_OUT_POWER_LO: snapshot_rdata[p] = requant_snapshot[p].power[31:0];
          WORD_OUT_POWER_HI: snapshot_rdata[p] = 32'(requant_snapshot[p].power[FIG_POWER_W-1:32]);
          WORD_SATURATED:    snapshot_rdata[p] = requant_snapshot[p].saturated;
          WORD_END_GAIN:     snapshot_rdata[p] = extend_gain(requant_snapshot[p].gain);
          default:           snapshot_rdata[p] = '0;
        endcase
      end
    end
  end

  always_comb begin
    case (target_q)
      TARGET_GLOBAL:   read_value = global_rdata;
      TARGET_PORT:     read_value = port_rdata[port_q];
      TARGET_SNAPSHOT: read_value = snapshot_rdata[port_q];
      default:         read_value = '0;
    endcase
  end

endmodule
