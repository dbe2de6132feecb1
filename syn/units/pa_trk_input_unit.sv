// ============================================================================
// pa_trk_input_unit.sv : flat-port wrapper of pa_trk_input for layout
// ============================================================================
module pa_trk_input_unit
  import pa_trk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // ADC ports
    input  logic                        adc_valid,
    input  logic signed  [SAMPLE_W-1:0] adc0_i,
    input  logic signed  [SAMPLE_W-1:0] adc0_q,
    input  logic signed  [SAMPLE_W-1:0] adc1_i,
    input  logic signed  [SAMPLE_W-1:0] adc1_q,
    // Schedule
    output logic         [ COUNT_W-1:0] sched_count,
    output logic                        sched_rate_error,
    output logic                        sched_proc,
    output logic         [  SLOT_W-1:0] sched_slot,
    output logic         [  PAIR_W-1:0] sched_index,
    output logic         [ BLOCK_W-1:0] sched_block,
    output pa_trk_pair_t                sched_pair,
    output logic                        sched_gap,
    output logic         [   GAP_W-1:0] sched_gap_cycle,
    output logic                        sched_write_back,
    output logic         [  SLOT_W-1:0] sched_wb_slot,
    output logic         [  SLOT_W-1:0] sched_load_slot,
    output logic         [ BLOCK_W-1:0] sched_load_block,
    output logic                        sched_done,
    output logic         [ BLOCK_W-1:0] sched_done_block
);
  pa_trk_sched_if sched ();

  assign sched_count      = sched.count;
  assign sched_rate_error = sched.rate_error;
  assign sched_proc       = sched.proc;
  assign sched_slot       = sched.slot;
  assign sched_index      = sched.index;
  assign sched_block      = sched.block;
  assign sched_pair       = sched.pair;
  assign sched_gap        = sched.gap;
  assign sched_gap_cycle  = sched.gap_cycle;
  assign sched_write_back = sched.write_back;
  assign sched_wb_slot    = sched.wb_slot;
  assign sched_load_slot  = sched.load_slot;
  assign sched_load_block = sched.load_block;
  assign sched_done       = sched.done;
  assign sched_done_block = sched.done_block;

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
endmodule
