// ============================================================================
// pa_tb_fft_probe.sv : dump rows met by the FFT's last read
// ============================================================================

module pa_tb_fft_probe
  import pa_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     row_valid,
    input logic                     read_request,
    input logic [PART_W+FOLD_W-1:0] read_addr,
    input logic [              3:0] read_slice
);

  // An interval of 16 partials is read hypothesis by hypothesis, partials in
  // order. Partial 15 of hypotheses 1008 to 1023 share the last row and
  // slice, so the sixteenth such read is the last read of the interval.
  localparam int LAST_ROW_READS = 16;

  logic   tail_read;
  int     tail_reads;
  longint cycle;

  assign tail_read = read_request === 1'b1 && read_addr == '1 && read_slice == 4'b1000;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      tail_reads <= 0;
      cycle      <= 0;
    end else begin
      cycle <= cycle + 1;
      if (tail_read) tail_reads <= (tail_reads == LAST_ROW_READS - 1) ? 0 : tail_reads + 1;
      if (tail_read && tail_reads == LAST_ROW_READS - 1) begin
        pa_tb_pkg::pa_tb_probes::last_reads++;
        if (row_valid === 1'b1) begin
          pa_tb_pkg::pa_tb_probes::rows_at_last_read++;
          $display("INFO    dump row in the cycle of the FFT's last read, %0d cycles after reset",
                   cycle);
        end
      end
    end
  end

endmodule

bind pa_fft pa_tb_fft_probe u_tb_fft_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .row_valid   (dump.row_valid),
    .read_request(read_request),
    .read_addr   (read_addr),
    .read_slice  (read_slice)
);
