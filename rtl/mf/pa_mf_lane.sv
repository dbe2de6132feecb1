// ============================================================================
// pa_mf_lane.sv : add-subtract lane of the folded matched filter
// ============================================================================

module pa_mf_lane
  import pa_pkg::*;
(
    input  logic                       clk,
    // Read stage
    input  logic        [ 2*ACC_W-1:0] read_word,
    input  logic                       replica,
    // Add stage
    input  logic signed [  SAMPLE_W:0] plus_i,
    input  logic signed [  SAMPLE_W:0] minus_i,
    input  logic signed [  SAMPLE_W:0] plus_q,
    input  logic signed [  SAMPLE_W:0] minus_q,
    input  logic                       first,
    // Write stage
    output logic                       saturated,
    input  logic        [         3:0] prescale,
    input  logic                       round,
    output logic        [ 2*ACC_W-1:0] write_word,
    // Row stage
    output logic                       clipped,
    output logic        [2*DUMP_W-1:0] dump_word
);

  localparam logic signed [ACC_W:0] SUM_MAX = (ACC_W + 1)'(ACC_MAX);
  localparam logic signed [ACC_W:0] SUM_MIN = -(ACC_W + 1)'(ACC_MAX);
  localparam logic signed [ACC_W-1:0] ACC_HIGH = ACC_W'(ACC_MAX);
  localparam logic signed [ACC_W-1:0] ACC_LOW = -ACC_W'(ACC_MAX);
  localparam logic signed [DUMP_W-1:0] DUMP_HIGH = DUMP_W'(DUMP_MAX);
  localparam logic signed [DUMP_W-1:0] DUMP_LOW = -DUMP_W'(DUMP_MAX);
  localparam logic signed [ACC_W-1:0] BYTE_MAX = ACC_W'(DUMP_MAX);
  localparam logic signed [ACC_W-1:0] BYTE_MIN = -ACC_W'(DUMP_MAX);
  localparam logic signed [ACC_W-1:0] HALF_MAX = ACC_W'(2 * DUMP_MAX + 1);
  localparam logic signed [ACC_W-1:0] HALF_MIN = -ACC_W'(2 * DUMP_MAX + 2);

  logic [2*ACC_W-1:0] read_q;
  logic               replica_q;
  logic [        1:0] part_saturated;
  logic               saturated_q;
  logic [        1:0] part_clipped;
  logic               clipped_q;

  // ---- Read registers ----
  always_ff @(posedge clk) begin
    read_q    <= read_word;
    replica_q <= replica;
  end

  // ---- I and Q ----
  // Part 0 is I in the low half of the word, part 1 is Q.
  for (genvar part = 0; part < 2; part++) begin : g_part
    logic signed [ ACC_W-1:0] acc;
    logic signed [SAMPLE_W:0] operand;
    logic signed [   ACC_W:0] sum;
    logic                     over;
    logic                     under;
    logic signed [ ACC_W-1:0] accumulated;
    logic signed [ ACC_W-1:0] staged_q;
    logic signed [ ACC_W-1:0] prescaled;
    logic        [DUMP_W-1:0] rounded;
    logic                     clip_high;
    logic                     clip_low;
    logic signed [DUMP_W-1:0] clamped;
    logic signed [DUMP_W-1:0] dump_q;

    // Add stage, from zero for the first sample of a partial
    assign acc = first ? ACC_W'(0) : $signed(read_q[part*ACC_W+:ACC_W]);
    if (part == 0) begin : g_i
      assign operand = replica_q ? minus_i : plus_i;
    end else begin : g_q
      assign operand = replica_q ? minus_q : plus_q;
    end
    assign sum = (ACC_W + 1)'(acc) + (ACC_W + 1)'(operand);
    assign over = (sum > SUM_MAX);
    assign under = (sum < SUM_MIN);
    assign accumulated = over ? ACC_HIGH : under ? ACC_LOW : $signed(sum[ACC_W-1:0]);
    assign part_saturated[part] = over || under;

    always_ff @(posedge clk) begin
      staged_q <= accumulated;
    end

    // Write stage
    assign prescaled = staged_q >>> prescale;

    // The dump halves the value shifted by one less and adds the bit that
    // the halving drops. Clipping is decided ahead of that add, so that its
    // carry stays off the path to the flag: a rounded value clips exactly
    // when the value shifted by one less is at least 255 or at most -256. A
    // value that does not clip needs only its low bits.
    assign rounded = round ? prescaled[DUMP_W:1] + DUMP_W'(prescaled[0]) : prescaled[DUMP_W-1:0];
    assign clip_high = round ? (prescaled >= HALF_MAX) : (prescaled > BYTE_MAX);
    assign clip_low = round ? (prescaled <= HALF_MIN) : (prescaled < BYTE_MIN);
    assign clamped = clip_high ? DUMP_HIGH : clip_low ? DUMP_LOW : $signed(rounded);
    assign part_clipped[part] = clip_high || clip_low;

    always_ff @(posedge clk) begin
      dump_q <= clamped;
    end

    assign write_word[part*ACC_W+:ACC_W]  = $unsigned(staged_q);
    assign dump_word[part*DUMP_W+:DUMP_W] = $unsigned(dump_q);
  end

  // ---- Saturation and clipping flags ----
  // Each flag leaves from a flop, a cycle after its stage, so that the OR
  // over all lanes does not follow the operands' fan-out and the carry
  // chain or the shifter.
  always_ff @(posedge clk) begin
    saturated_q <= |part_saturated;
    clipped_q   <= |part_clipped;
  end

  assign saturated = saturated_q;
  assign clipped   = clipped_q;

endmodule
