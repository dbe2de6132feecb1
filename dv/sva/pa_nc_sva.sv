// ============================================================================
// pa_nc_sva.sv : checker for non-coherent RAM accesses and cell rows
// ============================================================================

module pa_nc_sva
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FFT points
    input logic                 in_desc_valid,
    input pa_desc_t             in_desc,
    input logic                 point_valid,
    input logic     [HYP_W-1:0] point_hyp,
    input logic     [BIN_W-1:0] point_bin,

    // Non-coherent RAM
    input logic             ram_read,
    input logic             ram_write,
    input logic [HYP_W-1:0] read_addr,
    input logic [HYP_W-1:0] write_addr,

    // Cells
    input logic                 out_desc_valid,
    input pa_desc_t             out_desc,
    input logic                 row_valid,
    input logic     [HYP_W-1:0] row_hyp
);

  localparam int WRITE_LAG = 4;

  // ---- Hypothesis tracking ----
  logic      [   BIN_W-1:0] point_count;
  logic      [NUM_BINS-1:0] bins_seen;
  logic      [   HYP_W-1:0] current_hyp;
  logic                     first_int;
  logic                     unread;
  logic                     first_of_hyp;
  logic                     last_of_hyp;
  pa_flags_t                in_flags;

  assign first_of_hyp = point_valid && point_count == '0;
  assign last_of_hyp  = point_valid && point_count == BIN_W'(NUM_BINS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point_count <= '0;
      bins_seen   <= '0;
      first_int   <= 1'b0;
      unread      <= 1'b0;
      in_flags    <= '0;
      current_hyp <= '0;
    end else if (in_desc_valid) begin
      point_count <= '0;
      bins_seen   <= '0;
      first_int   <= in_desc.first_int;
      unread      <= in_desc.rec.aborted || in_desc.flags.overrun;
      in_flags    <= in_desc.flags;
    end else if (point_valid) begin
      point_count <= point_count + 1'b1;
      bins_seen   <= last_of_hyp ? '0 : (bins_seen | (NUM_BINS'(1) << point_bin));
      current_hyp <= point_hyp;
    end
  end

  // ---- Rows written since reset ----
  logic [NUM_HYP-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (ram_write) begin
      written[write_addr] <= 1'b1;
    end
  end

  // ---- Cell rows of the pass ----
  logic           rows_open;
  logic [HYP_W:0] rows_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_open <= 1'b0;
      rows_sent <= '0;
    end else if (out_desc_valid) begin
      rows_open <= !(out_desc.rec.aborted || out_desc.flags.overrun);
      rows_sent <= '0;
    end else if (row_valid) begin
      rows_sent <= rows_sent + 1'b1;
      if (rows_sent == (HYP_W + 1)'(NUM_HYP - 1)) begin
        rows_open <= 1'b0;
      end
    end
  end

  // ---- Input contract ----
  a_desc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_desc_valid |=> !in_desc_valid [* WRITE_LAG])
  else $error("interval descriptors too close");

  a_desc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_desc_valid && point_valid))
  else $error("descriptor and point in one cycle");

  // Only the reader sets OVERRUN, and only on an interval it does not read
  a_unread_alone :
  assert property (@(posedge clk) disable iff (!rst_n) point_valid |-> !unread)
  else $error("point after an aborted or overrun descriptor");

  a_hyp_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      point_count != '0 |-> point_valid && point_hyp == current_hyp)
  else $error("points of a hypothesis not contiguous");

  a_bins_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) point_valid |-> !bins_seen[point_bin])
  else $error("bin repeated within a hypothesis");

  a_hyp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) last_of_hyp |-> ##3 !first_of_hyp)
  else $error("hypothesis starts three cycles after the last one");

  // ---- One read and one write per hypothesis ----
  a_read_per_hyp :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_of_hyp && !first_int && !in_desc_valid |=> ram_read && read_addr == $past(
      point_hyp
  ))
  else $error("hypothesis without its read");

  a_read_only_per_hyp :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> $past(
      first_of_hyp && !first_int
  ))
  else $error("read without a hypothesis");

  a_write_per_hyp :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_of_hyp |-> ##WRITE_LAG ram_write && write_addr == $past(
      point_hyp, WRITE_LAG
  ))
  else $error("hypothesis without its write");

  a_write_only_per_hyp :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> $past(last_of_hyp, WRITE_LAG))
  else $error("write without a hypothesis");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("read and write of the non-coherent RAM in one cycle");

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> written[read_addr])
  else $error("read of a row not written since reset");

  // ---- Cells ----
  a_cells_desc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_desc_valid && row_valid))
  else $error("cell descriptor and row in one cycle");

  a_cells_desc_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> (out_desc.last_int || out_desc.rec.aborted) && !rows_open)
  else $error("cell descriptor of a middle interval or inside a pass's rows");

  a_cells_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> (out_desc.flags & in_flags) == in_flags)
  else $error("forwarded descriptor lost a flag");

  a_cells_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> rows_open && row_hyp == rows_sent[HYP_W-1:0])
  else $error("cell row out of order");

endmodule

bind pa_nc pa_nc_sva u_nc_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_desc_valid (spectrum.desc_valid),
    .in_desc       (spectrum.desc),
    .point_valid   (spectrum.point_valid),
    .point_hyp     (spectrum.point_hyp),
    .point_bin     (spectrum.point_bin),
    .ram_read      (ram_read),
    .ram_write     (ram_write),
    .read_addr     (read_addr),
    .write_addr    (write_addr),
    .out_desc_valid(cells.desc_valid),
    .out_desc      (cells.desc),
    .row_valid     (cells.row_valid),
    .row_hyp       (cells.row_hyp)
);
