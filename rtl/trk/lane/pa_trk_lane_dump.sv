// ============================================================================
// pa_trk_lane_dump.sv : one-deep dump register of finished intervals
// ============================================================================

module pa_trk_lane_dump
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Interval end at the step of its last sample
    input logic                 interval_end,
    input logic [CHANNEL_W-1:0] channel,
    input logic [  COUNT_W-1:0] sample,
    input logic [    SEQ_W-1:0] seq,
    input logic [    TAG_W-1:0] tag,
    input logic [  SHIFT_W-1:0] shift,
    input logic [    ROT_W-1:0] rotation,
    input logic                 combine,
    input logic [NUM_COMPS-1:0] enable,

    // Phases at the next interval's first sample, a cycle later, and the
    // lagging epoch and carrier cycle counts a cycle after that
    input logic [  NCO_W-1:0] code_frac,
    input logic [  NCO_W-1:0] carr_frac,
    input logic [EPOCH_W-1:0] epoch,
    input logic [  NCO_W-1:0] carr_cycles,

    // Final sums
    input logic                       sums_valid,
    input pa_trk_sum_t [NUM_SUMS-1:0] sums,
    input logic                       sums_sat,

    // Combiner
    output logic         valid,
    output pa_trk_dump_t dump,
    input  logic         take
);

  logic         valid_q;
  logic         stamp_q;
  logic         cycles_q;
  pa_trk_dump_t dump_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      stamp_q  <= 1'b0;
      cycles_q <= 1'b0;
    end else begin
      stamp_q  <= interval_end;
      cycles_q <= stamp_q;
      if (sums_valid) begin
        valid_q <= 1'b1;
      end else if (take) begin
        valid_q <= 1'b0;
      end
    end
  end

  // The fields are filled in four steps as the interval's values become
  // final, all while the register is free.
  always_ff @(posedge clk) begin
    if (interval_end) begin
      dump_q.channel      <= channel;
      dump_q.seq          <= seq;
      dump_q.tag          <= tag;
      dump_q.shift        <= shift;
      dump_q.rotation     <= rotation;
      dump_q.combine      <= combine;
      dump_q.data_en      <= enable[COMP_DATA];
      dump_q.pilot_en     <= enable[COMP_PILOT];
      dump_q.stamp.sample <= step_count(sample, DELTA_PLUS);
    end
    if (stamp_q) begin
      dump_q.stamp.code_frac <= code_frac;
      dump_q.stamp.carr_frac <= carr_frac;
    end
    if (cycles_q) begin
      dump_q.stamp.epoch       <= epoch;
      dump_q.stamp.carr_cycles <= carr_cycles;
    end
    if (sums_valid) begin
      dump_q.sums    <= sums;
      dump_q.acc_sat <= sums_sat;
    end
  end

  assign valid = valid_q;
  assign dump  = dump_q;

endmodule
