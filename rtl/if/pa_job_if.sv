// ============================================================================
// pa_job_if.sv : job queue, abort and status between control blocks
// ============================================================================

// The running job holds its code buffer and tap bank from its start until
// the filter has swept its last sample or end token (busy).
interface pa_job_if;
  import pa_pkg::*;

  // Queue head
  logic             head_valid;
  pa_job_t          head;
  logic             start;

  // Abort
  logic             abort;
  logic             abort_allowed;
  logic [SEQ_W-1:0] running_seq;

  // Sequencer status
  logic             running;
  logic             held;
  logic             running_port;
  logic [3:0]       reserved;

  // Resources of the current job
  logic             busy;
  logic             busy_code_buf;
  logic             busy_port;
  logic             busy_tap_bank;

  // Host pops of the result FIFO
  logic             result_pop;

  modport registers(
      output head_valid,
      output head,
      input  start,
      output abort,
      input  abort_allowed,
      input  running_seq,
      input  running,
      input  held,
      input  running_port,
      input  reserved,
      input  busy,
      input  busy_code_buf,
      input  busy_port,
      input  busy_tap_bank,
      output result_pop
  );

  modport sequencer(
      input  head_valid,
      input  head,
      output start,
      input  abort,
      output abort_allowed,
      output running_seq,
      output running,
      output held,
      output running_port,
      output reserved,
      output busy,
      output busy_code_buf,
      output busy_port,
      output busy_tap_bank,
      input  result_pop
  );

  modport monitor(
      input head_valid,
      input head,
      input start,
      input abort,
      input abort_allowed,
      input running_seq,
      input running,
      input held,
      input running_port,
      input reserved,
      input busy,
      input busy_code_buf,
      input busy_port,
      input busy_tap_bank,
      input result_pop
  );
endinterface
