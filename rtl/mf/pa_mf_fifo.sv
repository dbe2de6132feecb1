// ============================================================================
// pa_mf_fifo.sv : small flop FIFO of the matched filter
// ============================================================================

// A push and a pop in the same cycle are both taken, also when the FIFO is
// full. The head is undefined while the FIFO is empty. Next head and next
// empty give the head and empty of the following cycle, from this cycle's
// push and pop.
module pa_mf_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] head,
    output logic             empty,
    output logic [WIDTH-1:0] next_head,
    output logic             next_empty
);

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] entries       [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [LEVEL_W-1:0] level;
  logic               full;
  logic               take_push;
  logic               take_pop;
  logic [  PTR_W-1:0] next_read_ptr;
  logic               next_pushed;

  assign empty         = (level == '0);
  assign full          = (level == LEVEL_W'(DEPTH));
  assign take_pop      = pop && !empty;
  assign take_push     = push && (!full || take_pop);
  assign head          = entries[read_ptr];

  // ---- Lookahead ----
  assign next_read_ptr = !take_pop ? read_ptr : (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;
  assign next_pushed   = take_push && (write_ptr == next_read_ptr);
  assign next_head     = next_pushed ? push_data : entries[next_read_ptr];
  assign next_empty    = (level == LEVEL_W'(take_pop)) && !take_push;

  // ---- Storage ----
  always_ff @(posedge clk) begin
    if (take_push) begin
      entries[write_ptr] <= push_data;
    end
  end

  // ---- Pointers and level ----
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (take_push) begin
        write_ptr <= (write_ptr == LAST_SLOT) ? '0 : write_ptr + 1'b1;
      end
      if (take_pop) begin
        read_ptr <= (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;
      end
      case ({
        take_push, take_pop
      })
        2'b10:   level <= level + 1'b1;
        2'b01:   level <= level - 1'b1;
        default: level <= level;
      endcase
    end
  end

endmodule
