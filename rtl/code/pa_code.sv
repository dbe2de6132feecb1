// ============================================================================
// pa_code.sv : code buffers, replica generators and windows
// ============================================================================

module pa_code
  import pa_pkg::*;
#(
    parameter bit BOC_DIRECT_EN = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
          pa_codewr_if.code  writes,
          pa_preload_if.code preload,
          pa_window_if.code  window
);

  localparam int NUM_GENS = 2;
  localparam int BUF_DEPTH = 512;
  localparam int LOAD_W = HYP_W + 1;

  // --------------------------------------------------------------------------
  // Generator and window pairs
  // --------------------------------------------------------------------------
  // Pair "active_q" feeds the filter and pair !active_q is the standby that
  // preloads the next pass.
  logic                   active_q;
  logic                   standby;
  logic                   target;

  logic [   NUM_GENS-1:0] gen_restart;
  logic [   NUM_GENS-1:0] gen_stop;
  logic [   NUM_GENS-1:0] gen_step;
  logic [   NUM_GENS-1:0] gen_ready;
  logic [   NUM_GENS-1:0] gen_bit;
  logic [   NUM_GENS-1:0] gen_buffer;
  logic [   NUM_GENS-1:0] gen_request;
  logic [   NUM_GENS-1:0] gen_grant;
  logic [CODE_ADDR_W-1:0] gen_addr    [NUM_GENS];
  logic [           31:0] gen_data    [NUM_GENS];
  logic [  NUM_LANES-1:0] win_slice   [NUM_GENS];

  logic                   load_step;

  assign standby = !active_q;

  // A request in the same cycle as a swap goes to the pair that the swap
  // makes standby.
  assign target  = window.swap ? active_q : !active_q;

  for (genvar g = 0; g < NUM_GENS; g++) begin : g_pair
    assign gen_restart[g] = preload.request && (target == 1'(g));
    assign gen_stop[g]    = window.swap && (active_q == 1'(g));
    assign gen_step[g]    = (active_q == 1'(g)) ? window.advance : load_step;

    pa_code_gen #(
        .BOC_DIRECT_EN(BOC_DIRECT_EN)
    ) u_gen (
        .clk          (clk),
        .rst_n        (rst_n),
        .restart      (gen_restart[g]),
        .cfg          (preload.cfg),
        .stop         (gen_stop[g]),
        .step         (gen_step[g]),
        .ready        (gen_ready[g]),
        .replica_bit  (gen_bit[g]),
        .buffer       (gen_buffer[g]),
        .fetch_request(gen_request[g]),
        .fetch_addr   (gen_addr[g]),
        .fetch_grant  (gen_grant[g]),
        .fetch_data   (gen_data[g])
    );

    pa_code_window u_window (
        .clk        (clk),
        .shift      (gen_step[g]),
        .bit_in     (gen_bit[g]),
        .fold_select(window.fold_select),
        .slice      (win_slice[g])
    );
  end

  // --------------------------------------------------------------------------
  // Code buffers
  // --------------------------------------------------------------------------
  // Host writes win the port, then the active generator, then the standby.
  // The code aperture takes whole words only, and a partial write is dropped.
  logic [NUM_CODE_BUFS-1:0] host_hit;
  logic [NUM_CODE_BUFS-1:0] active_hit;
  logic [NUM_CODE_BUFS-1:0] standby_hit;
  logic [NUM_CODE_BUFS-1:0] ram_enable;
  logic [  CODE_ADDR_W-1:0] ram_addr    [NUM_CODE_BUFS];
  logic [             31:0] ram_rdata   [NUM_CODE_BUFS];

  for (genvar b = 0; b < NUM_CODE_BUFS; b++) begin : g_buffer
    assign host_hit[b]    = writes.write && (&writes.strb) && (writes.buffer == 1'(b));
    assign active_hit[b]  = gen_request[active_q] && (gen_buffer[active_q] == 1'(b));
    assign standby_hit[b] = gen_request[standby] && (gen_buffer[standby] == 1'(b));
    assign ram_enable[b]  = host_hit[b] || active_hit[b] || standby_hit[b];

    always_comb begin
      if (host_hit[b]) begin
        ram_addr[b] = writes.addr;
      end else if (active_hit[b]) begin
        ram_addr[b] = gen_addr[active_q];
      end else begin
        ram_addr[b] = gen_addr[standby];
      end
    end

    pa_ram_sp #(
        .DEPTH (BUF_DEPTH),
        .WIDTH (32),
        .SLICES(1)
    ) u_ram (
        .clk   (clk),
        .enable(ram_enable[b]),
        .write (host_hit[b]),
        .addr  (ram_addr[b]),
        .wdata (writes.data),
        .rdata (ram_rdata[b])
    );
  end

  for (genvar g = 0; g < NUM_GENS; g++) begin : g_grant
    assign gen_grant[g] = gen_request[g] && !host_hit[gen_buffer[g]] &&
                          ((active_q == 1'(g)) || !active_hit[gen_buffer[g]]);
  end

  assign gen_data[0] = ram_rdata[gen_buffer[0]];
  assign gen_data[1] = ram_rdata[gen_buffer[1]];

  // --------------------------------------------------------------------------
  // Preload and swap
  // --------------------------------------------------------------------------
  logic              loading_q;
  logic              loaded_q;
  logic [LOAD_W-1:0] load_count_q;
  logic              done_q;
  logic              swapped_q;

  assign load_step = loading_q && gen_ready[standby];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      loading_q    <= 1'b0;
      loaded_q     <= 1'b0;
      load_count_q <= '0;
      done_q       <= 1'b0;
      swapped_q    <= 1'b0;
    end else begin
      swapped_q <= window.swap;
      if (window.swap) begin
        active_q <= !active_q;
      end

      if (preload.request) begin
        loading_q    <= 1'b1;
        loaded_q     <= 1'b0;
        load_count_q <= '0;
      end else if (window.swap) begin
        loading_q <= 1'b0;
        loaded_q  <= 1'b0;
      end else if (load_step) begin
        load_count_q <= load_count_q + LOAD_W'(1);
        if (load_count_q == LOAD_W'(NUM_HYP - 1)) begin
          loading_q <= 1'b0;
          loaded_q  <= 1'b1;
        end
      end

      done_q <= loaded_q && gen_ready[standby] && !preload.request && !window.swap;
    end
  end

  assign preload.done    = done_q;
  assign preload.swapped = swapped_q;

  // --------------------------------------------------------------------------
  // Window slices
  // --------------------------------------------------------------------------
  logic [NUM_LANES-1:0] slice_q;

  always_ff @(posedge clk) begin
    if (window.read) begin
      slice_q <= win_slice[active_q];
    end
  end

  assign window.slice = slice_q;

endmodule
