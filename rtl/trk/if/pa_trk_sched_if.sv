// ============================================================================
// pa_trk_sched_if.sv : sample counter, block schedule and sample pairs
// ============================================================================

// Every unit sees the same schedule. In a processing cycle each lane takes
// pair index of block. In a gap the lanes write back the channels of slot
// wb_slot (unless write_back is low, as in the gap after reset) and load the
// channels of load_slot for block load_block.
interface pa_trk_sched_if;
  import pa_trk_pkg::*;

  logic         [COUNT_W-1:0] count;
  logic                       rate_error;
  logic                       proc;
  logic         [ SLOT_W-1:0] slot;
  logic         [ PAIR_W-1:0] index;
  logic         [BLOCK_W-1:0] block;
  pa_trk_pair_t               pair;
  logic                       gap;
  logic         [  GAP_W-1:0] gap_cycle;
  logic                       write_back;
  logic         [ SLOT_W-1:0] wb_slot;
  logic         [ SLOT_W-1:0] load_slot;
  logic         [BLOCK_W-1:0] load_block;
  logic                       done;
  logic         [BLOCK_W-1:0] done_block;

  modport source(
      output count,
      output rate_error,
      output proc,
      output slot,
      output index,
      output block,
      output pair,
      output gap,
      output gap_cycle,
      output write_back,
      output wb_slot,
      output load_slot,
      output load_block,
      output done,
      output done_block
  );

  modport lane(
      input count,
      input rate_error,
      input proc,
      input slot,
      input index,
      input block,
      input pair,
      input gap,
      input gap_cycle,
      input write_back,
      input wb_slot,
      input load_slot,
      input load_block,
      input done,
      input done_block
  );

  modport chanmem(
      input count,
      input rate_error,
      input proc,
      input slot,
      input index,
      input block,
      input pair,
      input gap,
      input gap_cycle,
      input write_back,
      input wb_slot,
      input load_slot,
      input load_block,
      input done,
      input done_block
  );

  modport ctrl(
      input count,
      input rate_error,
      input proc,
      input slot,
      input index,
      input block,
      input pair,
      input gap,
      input gap_cycle,
      input write_back,
      input wb_slot,
      input load_slot,
      input load_block,
      input done,
      input done_block
  );

  modport monitor(
      input count,
      input rate_error,
      input proc,
      input slot,
      input index,
      input block,
      input pair,
      input gap,
      input gap_cycle,
      input write_back,
      input wb_slot,
      input load_slot,
      input load_block,
      input done,
      input done_block
  );
endinterface
