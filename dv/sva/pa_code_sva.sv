// ============================================================================
// pa_code_sva.sv : replica buffer, preload and window checks
// ============================================================================

module pa_code_sva
  import pa_pkg::*;
#(
    parameter bit BOC_DIRECT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic       write,
    input logic       write_buffer,
    input logic       request,
    input pa_precfg_t cfg,
    input logic       done,
    input logic       swapped,
    input logic       swap,
    input logic       advance,

    // Generators
    input logic       active,
    input logic [1:0] gen_restart,
    input logic [1:0] gen_running,
    input logic [1:0] gen_ready,
    input logic [1:0] gen_buffer,
    input logic [1:0] gen_request,
    input logic [1:0] gen_grant
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic standby;

  assign standby = !active;

  // --------------------------------------------------------------------------
  // Filter contract
  // --------------------------------------------------------------------------
  a_swap_when_done :
  assert property (swap |-> done)
  else $error("window swapped before the preload was done");

  a_advance_ready :
  assert property (advance |-> gen_ready[active])
  else $error("advance with no replica bit ready");

  a_advance_spacing :
  assert property (advance |=> !advance [* 14])
  else $error("advances closer than 15 cycles");

  a_swapped_pulse :
  assert property (swapped == $past(swap && rst_n))
  else $error("swapped does not follow the swap");

  a_done_drops :
  assert property (swap || request |=> !done)
  else $error("done still high after a swap or request");

  // --------------------------------------------------------------------------
  // Preload requests
  // --------------------------------------------------------------------------
  a_request_length :
  assert property (request |->
      (cfg.code_len >= CHIP_W'(MIN_CODE_LEN)) && (cfg.code_len <= CHIP_W'(MAX_CODE_LEN)))
  else $error("preload code length out of range");

  a_request_start :
  assert property (request |->
      (cfg.chip < cfg.code_len) && (cfg.sec_index <= cfg.sec_len_m1) &&
      (cfg.sample < (cfg.six_spc ? SUBCHIP_W'(6) : SUBCHIP_W'(2))))
  else $error("preload start position out of range");

  if (!BOC_DIRECT_EN) begin : g_no_boc
    a_no_direct_boc :
    assert property (request |-> !cfg.boc && !cfg.six_spc)
    else $error("direct-BOC preload in a build without it");
  end

  // --------------------------------------------------------------------------
  // Host writes against generator reads
  // --------------------------------------------------------------------------
  // A buffer is free to write once no queued or busy job names it, which can
  // leave a generator loading from it, for example the standby one after its
  // job was flushed. The generator is then marked stale, and the fault is a
  // stale window or bit reaching the filter: a swap of a stale standby, or an
  // advance of a stale active generator. Host writes win the RAM port.
  logic [1:0] stale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        if (gen_restart[g]) begin
          stale_q[g] <= 1'b0;
        end else if (write && gen_running[g] && (write_buffer == gen_buffer[g])) begin
          stale_q[g] <= 1'b1;
        end
      end
    end
  end

  a_write_not_requested :
  assert property (write && request |-> write_buffer != cfg.code_buf)
  else $error("host write to the buffer of a preload request");

  a_no_stale_swap :
  assert property (swap |-> !stale_q[standby])
  else $error("standby window swapped in after a write to its buffer");

  a_no_stale_advance :
  assert property (advance |-> !stale_q[active])
  else $error("active window advanced after a write to its buffer");

  for (genvar g = 0; g < 2; g++) begin : g_gen
    a_grant_requested :
    assert property (gen_grant[g] |-> gen_request[g])
    else $error("grant without a request");
  end

  // --------------------------------------------------------------------------
  // One user per RAM port
  // --------------------------------------------------------------------------
  a_one_generator :
  assert property (&gen_grant |-> gen_buffer[0] != gen_buffer[1])
  else $error("both generators granted one buffer");

  a_write_alone :
  assert property (write |->
      !(gen_grant[0] && (gen_buffer[0] == write_buffer)) &&
      !(gen_grant[1] && (gen_buffer[1] == write_buffer)))
  else $error("generator granted a buffer being written");

endmodule

bind pa_code pa_code_sva #(
    .BOC_DIRECT_EN(BOC_DIRECT_EN)
) u_code_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .write       (writes.write),
    .write_buffer(writes.buffer),
    .request     (preload.request),
    .cfg         (preload.cfg),
    .done        (preload.done),
    .swapped     (preload.swapped),
    .swap        (window.swap),
    .advance     (window.advance),
    .active      (active_q),
    .gen_restart (gen_restart),
    .gen_running ({g_pair[1].u_gen.running_q, g_pair[0].u_gen.running_q}),
    .gen_ready   (gen_ready),
    .gen_buffer  (gen_buffer),
    .gen_request (gen_request),
    .gen_grant   (gen_grant)
);
