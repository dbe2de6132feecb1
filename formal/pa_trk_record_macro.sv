// ============================================================================
// pa_trk_record_macro.sv : record RAM macro kept at one watched entry
// ============================================================================

// Stands in for fakeram7_256x256 in the record FIFO proof. Only the two rows
// of one entry, chosen freely at the start, are stored. A read of any other
// row returns free data, which covers every content of the real macro.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [  6:0] watch_q;
  logic [255:0] row_q       [2];
  logic         read_q;
  logic         read_half_q;
  logic [255:0] free_data;

  // Free in the first cycle, then held
  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  always_ff @(posedge clk) begin
    if (ce_in && we_in && addr_in[7:1] == watch_q) begin
      row_q[addr_in[0]] <= wd_in;
    end
    read_q      <= ce_in && !we_in && addr_in[7:1] == watch_q;
    read_half_q <= addr_in[0];
  end

  assign rd_out = read_q ? row_q[read_half_q] : free_data;

endmodule
