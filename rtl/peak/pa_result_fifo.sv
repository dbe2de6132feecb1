// ============================================================================
// pa_result_fifo.sv : eight-entry result FIFO with in-order commit
// ============================================================================

module pa_result_fifo
  import pa_pkg::*;
#(
    localparam int PTR_W = $clog2(RESULT_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Entry allocation at the descriptor
    input  logic                    alloc,
    input  pa_passrec_t             alloc_rec,
    input  pa_flags_t               alloc_flags,
    input  logic                    alloc_complete,
    output logic        [PTR_W-1:0] alloc_slot,

    // Scan results
    input logic                     fill,
    input logic     [    PTR_W-1:0] fill_slot,
    input logic     [          2:0] fill_npeaks,
    input pa_peak_t [NUM_PEAKS-1:0] fill_peaks,
    input logic     [  NOISE_W-1:0] fill_noise,
    input logic                     fill_nc_sat,

    // Host side
    input  logic             pop,
    output logic             head_valid,
    output pa_report_t       head,
    output logic       [3:0] count,
    output logic             written,
    output logic             written_last
);

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // Entries are allocated in descriptor order when a pass's descriptor
  // arrives, and filled when its scan ends. An aborted report is complete at
  // allocation, so it can never overtake the scan of an earlier pass.
  logic       [         PTR_W:0] alloc_ptr_q;
  logic       [         PTR_W:0] commit_ptr_q;
  logic       [         PTR_W:0] read_ptr_q;
  logic       [RESULT_DEPTH-1:0] complete_q;
  pa_report_t                    entry_q        [RESULT_DEPTH];
  logic                          commit;
  logic                          written_q;
  logic                          written_last_q;
  logic       [       PTR_W-1:0] commit_slot;
  logic       [       PTR_W-1:0] read_slot;

  assign commit_slot = commit_ptr_q[PTR_W-1:0];
  assign read_slot   = read_ptr_q[PTR_W-1:0];
  assign commit      = (commit_ptr_q != alloc_ptr_q) && complete_q[commit_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_q    <= '0;
      commit_ptr_q   <= '0;
      read_ptr_q     <= '0;
      complete_q     <= '0;
      written_q      <= 1'b0;
      written_last_q <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_ptr_q                        <= alloc_ptr_q + 1'b1;
        complete_q[alloc_ptr_q[PTR_W-1:0]] <= alloc_complete;
      end
      if (fill) begin
        complete_q[fill_slot] <= 1'b1;
      end
      if (commit) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      written_q      <= commit;
      written_last_q <= commit && entry_q[commit_slot].rec.last_job;
    end
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (alloc) begin
      entry_q[alloc_ptr_q[PTR_W-1:0]].rec    <= alloc_rec;
      entry_q[alloc_ptr_q[PTR_W-1:0]].flags  <= alloc_flags;
      entry_q[alloc_ptr_q[PTR_W-1:0]].npeaks <= '0;
      entry_q[alloc_ptr_q[PTR_W-1:0]].peaks  <= '0;
      entry_q[alloc_ptr_q[PTR_W-1:0]].noise  <= '0;
    end
    if (fill) begin
      entry_q[fill_slot].npeaks <= fill_npeaks;
      entry_q[fill_slot].peaks <= fill_peaks;
      entry_q[fill_slot].noise <= fill_noise;
      entry_q[fill_slot].flags.nc_sat <= entry_q[fill_slot].flags.nc_sat | fill_nc_sat;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign alloc_slot   = alloc_ptr_q[PTR_W-1:0];
  assign count        = commit_ptr_q - read_ptr_q;
  assign head_valid   = (commit_ptr_q != read_ptr_q);
  assign head         = entry_q[read_slot];
  assign written      = written_q;
  assign written_last = written_last_q;

endmodule
