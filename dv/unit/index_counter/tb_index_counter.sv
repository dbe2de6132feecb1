// ============================================================================
// tb_index_counter.sv : unit testbench of the split index counter
// ============================================================================

module tb_index_counter;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // Narrow counters reach every carry of the upper half in a short run.
  localparam int CYCLES = 40_000;
  localparam int ERROR_LIMIT = 20;
  localparam int EVEN_W = 12;
  localparam int EVEN_LOW_W = 6;
  localparam int ODD_W = 9;
  localparam int ODD_LOW_W = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and counters
  // --------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              rst_n;
  logic              enable;
  logic [EVEN_W-1:0] even_count;
  logic [ ODD_W-1:0] odd_count;

  always #1 clk = !clk;

  pa_index_counter #(
      .WIDTH(EVEN_W),
      .LOW_W(EVEN_LOW_W)
  ) u_even (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .count (even_count)
  );

  pa_index_counter #(
      .WIDTH(ODD_W),
      .LOW_W(ODD_LOW_W)
  ) u_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .count (odd_count)
  );

  // --------------------------------------------------------------------------
  // Reference counters
  // --------------------------------------------------------------------------
  string              test_name;
  int                 errors;
  int                 cycle;
  int                 even_carries;
  int                 odd_carries;
  int                 even_wraps;
  int                 odd_wraps;
  int                 resets;
  logic  [EVEN_W-1:0] even_model;
  logic  [ ODD_W-1:0] odd_model;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "too many errors");
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      even_model <= '0;
      odd_model  <= '0;
    end else begin
      if (even_count !== even_model) begin
        fail($sformatf("%0d-bit count %h, expected %h", EVEN_W, even_count, even_model));
      end
      if (odd_count !== odd_model) begin
        fail($sformatf("%0d-bit count %h, expected %h", ODD_W, odd_count, odd_model));
      end
      if (enable) begin
        even_model <= even_model + 1'b1;
        odd_model  <= odd_model + 1'b1;
        even_carries += (even_model[EVEN_LOW_W-1:0] == '1) ? 1 : 0;
        odd_carries += (odd_model[ODD_LOW_W-1:0] == '1) ? 1 : 0;
        even_wraps += (even_model == '1) ? 1 : 0;
        odd_wraps += (odd_model == '1) ? 1 : 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // The strobe density changes every few hundred cycles, from every cycle to
  // one in eight, so that carries meet both back-to-back and sparse strobes.
  initial begin
    int density;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    if (test_name != "random") begin
      $fatal(1, "unknown test %s", test_name);
    end

    errors       = 0;
    cycle        = 0;
    even_carries = 0;
    odd_carries  = 0;
    even_wraps   = 0;
    odd_wraps    = 0;
    resets       = 0;
    density      = 1;
    rst_n        = 1'b0;
    enable       = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (cycle < CYCLES) begin
      @(posedge clk);
      if ($urandom_range(299, 0) == 0) begin
        density = ($urandom_range(1, 0) == 0) ? 1 : int'($urandom_range(8, 1));
      end
      if ($urandom_range(9999, 0) == 0) begin
        resets++;
        rst_n <= 1'b0;
      end else begin
        rst_n <= 1'b1;
      end
      enable <= ($urandom_range(density - 1, 0) == 0);
    end

    $display("tb_index_counter %s: %0d cycles, %0d resets", test_name, cycle, resets);
    $display("tb_index_counter %s: %0d-bit %0d carries %0d wraps, %0d-bit %0d carries %0d wraps",
             test_name, EVEN_W, even_carries, even_wraps, ODD_W, odd_carries, odd_wraps);
    if (even_wraps == 0 || odd_wraps == 0) begin
      fail("a counter never wrapped");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
