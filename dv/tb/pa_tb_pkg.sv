// ============================================================================
// pa_tb_pkg.sv : classes of the top-level testbench
// ============================================================================

package pa_tb_pkg;
  import pa_pkg::*;

  // ---- Constants ----
  localparam real ADC_RATE = 81.84e6;
  localparam int STROBE_CYCLES = 5;
  localparam int REPORT_LIMIT = 20000;

  `include "pa_tb_util.svh"
  `include "pa_tb_codes.svh"
  `include "pa_tb_plant.svh"
  `include "pa_tb_job.svh"
  `include "pa_tb_model.svh"
  `include "pa_tb_scoreboard.svh"
  `include "pa_tb_apb_host.svh"
  `include "pa_tb_host.svh"
  `include "pa_tb_selfcheck.svh"

  // ---- Events counted by bound probes ----
  class pa_tb_probes;
    static int last_reads = 0;
    static int rows_at_last_read = 0;
  endclass

endpackage
