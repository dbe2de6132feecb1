// ============================================================================
// pa_trk.sv : Pasilla-TRK tracking correlator top level
// ============================================================================

module pa_trk
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC ports
    input logic                       adc_valid,
    input logic signed [SAMPLE_W-1:0] adc0_i,
    input logic signed [SAMPLE_W-1:0] adc0_q,
    input logic signed [SAMPLE_W-1:0] adc1_i,
    input logic signed [SAMPLE_W-1:0] adc1_q,

    // APB4 completer
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic              pready,
    output logic [      31:0] prdata,
    output logic              pslverr,

    // Interrupt
    output logic irq
);

  // --------------------------------------------------------------------------
  // Unit interfaces
  // --------------------------------------------------------------------------
  pa_apb_if apb ();
  pa_trk_sched_if sched ();
  pa_trk_fetch_if fetches[NUM_LANES] ();
  pa_trk_dump_if dumps[NUM_LANES] ();
  pa_trk_cfg_if cfgs[NUM_GROUPS] ();
  pa_trk_family_if family ();
  pa_trk_hostcode_if hostcode ();
  pa_trk_rec_if records ();
  pa_trk_head_if record_head ();

  // --------------------------------------------------------------------------
  // APB pins
  // --------------------------------------------------------------------------
  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.paddr   = paddr;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;
  assign pready      = apb.pready;
  assign prdata      = apb.prdata;
  assign pslverr     = apb.pslverr;

  // --------------------------------------------------------------------------
  // Sample input and schedule
  // --------------------------------------------------------------------------
  pa_trk_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc_valid),
      .adc0_i   (adc0_i),
      .adc0_q   (adc0_q),
      .adc1_i   (adc1_i),
      .adc1_q   (adc1_q),
      .sched    (sched.source)
  );

  // --------------------------------------------------------------------------
  // Lane groups
  // --------------------------------------------------------------------------
  // Each group of four lanes swaps its channels through its own memory.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    pa_trk_chan_if chans[GROUP_LANES] ();

    pa_trk_chanmem #(
        .GROUP(g)
    ) u_chanmem (
        .clk  (clk),
        .rst_n(rst_n),
        .sched(sched.chanmem),
        .chans(chans),
        .cfg  (cfgs[g])
    );

    for (genvar j = 0; j < GROUP_LANES; j++) begin : g_lane
      pa_trk_lane u_lane (
          .clk   (clk),
          .rst_n (rst_n),
          .sched (sched.lane),
          .chan  (chans[j]),
          .fetch (fetches[GROUP_LANES*g+j]),
          .dump  (dumps[GROUP_LANES*g+j]),
          .family(family.lane)
      );
    end
  end

  // --------------------------------------------------------------------------
  // Code RAM
  // --------------------------------------------------------------------------
  pa_trk_code u_code (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetches(fetches),
      .host   (hostcode.code)
  );

  // --------------------------------------------------------------------------
  // Combiner and record FIFO
  // --------------------------------------------------------------------------
  pa_trk_comb u_comb (
      .clk    (clk),
      .rst_n  (rst_n),
      .dumps  (dumps),
      .records(records.comb)
  );

  pa_trk_record u_record (
      .clk    (clk),
      .rst_n  (rst_n),
      .records(records.record),
      .head   (record_head.record)
  );

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  pa_trk_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb.completer),
      .sched (sched.ctrl),
      .cfgs  (cfgs),
      .code  (hostcode.host),
      .head  (record_head.ctrl),
      .family(family.ctrl),
      .irq   (irq)
  );

endmodule
