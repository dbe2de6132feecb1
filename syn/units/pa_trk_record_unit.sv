// ============================================================================
// pa_trk_record_unit.sv : flat-port wrapper of pa_trk_record for layout
// ============================================================================
module pa_trk_record_unit
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Records
    input logic record_valid,
    input pa_trk_record_t record_data,
    input logic [CHANNEL_W-1:0] record_channel,
    // Head, count, pop and lost mask
    output logic head_valid,
    output pa_trk_record_t head_data,
    output logic [REC_COUNT_W-1:0] head_count,
    input logic head_pop,
    output logic [NUM_CHANNELS-1:0] head_lost,
    input logic [NUM_CHANNELS-1:0] lost_clear,
    output logic head_overflow
);
  pa_trk_rec_if records ();
  pa_trk_head_if head ();

  assign records.valid   = record_valid;
  assign records.data    = record_data;
  assign records.channel = record_channel;

  assign head_valid      = head.head_valid;
  assign head_data       = head.head;
  assign head_count      = head.count;
  assign head.pop        = head_pop;
  assign head_lost       = head.lost;
  assign head.lost_clear = lost_clear;
  assign head_overflow   = head.overflow;

  pa_trk_record u_record (
      .clk    (clk),
      .rst_n  (rst_n),
      .records(records.record),
      .head   (head.record)
  );
endmodule
