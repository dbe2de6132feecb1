// ============================================================================
// pa_peak_row.sv : largest bin and cell sum of one row
// ============================================================================

module pa_peak_row
  import pa_pkg::*;
#(
    localparam int ROW_SUM_W = CELL_W + BIN_W
) (
    input logic clk,
    input logic rst_n,

    // Row in
    input logic                            in_valid,
    input logic [   HYP_W-1:0]             in_hyp,
    input logic [NUM_BINS-1:0][CELL_W-1:0] in_cells,

    // Row maximum and sum
    output logic                 out_valid,
    output logic [    HYP_W-1:0] out_hyp,
    output logic [   CELL_W-1:0] out_value,
    output logic [    BIN_W-1:0] out_bin,
    output logic [ROW_SUM_W-1:0] out_sum
);

  localparam int GROUPS = 4;
  localparam int GROUP_W = 2;
  localparam int PART_SUM_W = CELL_W + GROUP_W;

  typedef struct packed {
    logic [CELL_W-1:0] value;
    logic [BIN_W-1:0]  bin;
  } pa_binmax_t;

  // Larger value wins, and the lower bin wins a tie.
  function automatic pa_binmax_t pick(pa_binmax_t low, pa_binmax_t high);
    return (high.value > low.value) ? high : low;
  endfunction

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic                            row_valid_q;
  logic [   HYP_W-1:0]             row_hyp_q;
  logic [NUM_BINS-1:0][CELL_W-1:0] row_cells_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      row_hyp_q   <= in_hyp;
      row_cells_q <= in_cells;
    end
  end

  // --------------------------------------------------------------------------
  // Groups of four bins
  // --------------------------------------------------------------------------
  pa_binmax_t                  group_max     [GROUPS];
  logic       [PART_SUM_W-1:0] group_sum     [GROUPS];
  pa_binmax_t                  group_max_q   [GROUPS];
  logic       [PART_SUM_W-1:0] group_sum_q   [GROUPS];
  logic                        group_valid_q;
  logic       [     HYP_W-1:0] group_hyp_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pa_binmax_t candidate[GROUPS];
      for (int c = 0; c < GROUPS; c++) begin
        candidate[c].value = row_cells_q[g*GROUPS+c];
        candidate[c].bin   = BIN_W'(unsigned'(g * GROUPS + c));
      end
      group_max[g] = pick(pick(candidate[0], candidate[1]), pick(candidate[2], candidate[3]));
      group_sum[g] = (PART_SUM_W'(candidate[0].value) + PART_SUM_W'(candidate[1].value)) +
                     (PART_SUM_W'(candidate[2].value) + PART_SUM_W'(candidate[3].value));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= row_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q) begin
      group_max_q <= group_max;
      group_sum_q <= group_sum;
      group_hyp_q <= row_hyp_q;
    end
  end

  // --------------------------------------------------------------------------
  // Whole row
  // --------------------------------------------------------------------------
  pa_binmax_t                 row_max;
  logic       [ROW_SUM_W-1:0] row_sum;
  pa_binmax_t                 row_max_q;
  logic       [ROW_SUM_W-1:0] row_sum_q;
  logic                       out_valid_q;
  logic       [    HYP_W-1:0] out_hyp_q;

  assign row_max = pick(pick(group_max_q[0], group_max_q[1]), pick(group_max_q[2], group_max_q[3]));
  assign row_sum = (ROW_SUM_W'(group_sum_q[0]) + ROW_SUM_W'(group_sum_q[1])) +
                   (ROW_SUM_W'(group_sum_q[2]) + ROW_SUM_W'(group_sum_q[3]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= group_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      row_max_q <= row_max;
      row_sum_q <= row_sum;
      out_hyp_q <= group_hyp_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_hyp   = out_hyp_q;
  assign out_value = row_max_q.value;
  assign out_bin   = row_max_q.bin;
  assign out_sum   = row_sum_q;

endmodule
