// ============================================================================
// pa_trk_comb_unit.sv : flat-port wrapper of pa_trk_comb for layout
// ============================================================================
module pa_trk_comb_unit
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Dumps of every lane
    input logic [NUM_LANES-1:0] dump_valid,
    input pa_trk_dump_t [NUM_LANES-1:0] dump_data,
    output logic [NUM_LANES-1:0] dump_take,
    // Records
    output logic record_valid,
    output pa_trk_record_t record_data,
    output logic [CHANNEL_W-1:0] record_channel
);
  pa_trk_dump_if dumps[NUM_LANES] ();
  pa_trk_rec_if records ();

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign dumps[lane].valid = dump_valid[lane];
    assign dumps[lane].dump  = dump_data[lane];
    assign dump_take[lane]   = dumps[lane].take;
  end

  assign record_valid   = records.valid;
  assign record_data    = records.data;
  assign record_channel = records.channel;

  pa_trk_comb u_comb (
      .clk    (clk),
      .rst_n  (rst_n),
      .dumps  (dumps),
      .records(records.comb)
  );
endmodule
