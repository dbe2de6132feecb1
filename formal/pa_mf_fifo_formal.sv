// ============================================================================
// pa_mf_fifo_formal.sv : order and occupancy proof of the sample FIFO
// ============================================================================

module pa_mf_fifo_formal #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] head;
  logic             empty;
  logic [WIDTH-1:0] next_head;
  logic             next_empty;

  pa_mf_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head      (head),
      .empty     (empty),
      .next_head (next_head),
      .next_empty(next_empty)
  );

  // ---- Reset in the first cycle ----
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // ---- Reference occupancy ----
  // A pop of an empty FIFO is ignored. A push and a pop in one cycle are
  // both taken.
  logic [LEVEL_W-1:0] model_level;
  logic               pop_taken;
  logic [LEVEL_W-1:0] model_kept;

  assign pop_taken  = pop && (model_level != '0);
  assign model_kept = model_level - LEVEL_W'(pop_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_level <= '0;
    end else begin
      model_level <= model_kept + LEVEL_W'(push);
    end
  end

  // ---- Filter obligation ----
  // The filter never pushes into a full FIFO unless it pops in the same
  // cycle, which its own checker asserts.
  always_comb begin
    if (rst_n && push) assume (model_kept < LEVEL_W'(DEPTH));
  end

  // ---- Tracked entry ----
  logic               tracked;
  logic [LEVEL_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      ahead   <= '0;
    end else if (tracked) begin
      if (pop_taken && ahead == '0) begin
        tracked <= 1'b0;
      end else if (pop_taken) begin
        ahead <= ahead - 1'b1;
      end
    end else if (push && pick) begin
      tracked      <= 1'b1;
      ahead        <= model_kept;
      tracked_data <= push_data;
    end
  end

  // ---- Proved properties ----
  always_comb begin
    if (rst_n) begin
      assert (empty == (model_level == '0));
      assert (model_level <= LEVEL_W'(DEPTH));
      if (tracked) assert (ahead < model_level);
      if (tracked && ahead == '0) assert (head == tracked_data);
    end
  end

  // ---- Lookahead ----
  // Next head and next empty are the head and empty of the following cycle.
  logic             ahead_valid;
  logic [WIDTH-1:0] ahead_head;
  logic             ahead_empty;

  always_ff @(posedge clk) begin
    ahead_valid <= rst_n;
    ahead_head  <= next_head;
    ahead_empty <= next_empty;
  end

  always_comb begin
    if (rst_n && ahead_valid) begin
      assert (empty == ahead_empty);
      if (!empty) assert (head == ahead_head);
    end
  end

  // ---- Induction helpers ----
  always_comb begin
    if (rst_n) begin
      assert (u_fifo.level == model_level);
      assert (u_fifo.read_ptr < DEPTH);
      assert (u_fifo.write_ptr < DEPTH);
      assert ((u_fifo.read_ptr + model_level) % DEPTH == u_fifo.write_ptr);
      if (tracked) assert (u_fifo.entries[(u_fifo.read_ptr+ahead)%DEPTH] == tracked_data);
    end
  end

endmodule
