// ============================================================================
// pa_mit_tb_pkg.sv : classes of the mitigation front end testbench
// ============================================================================

package pa_mit_tb_pkg;
  import pa_mit_tb_spec_pkg::*;

  // ---- Constants ----
  localparam real ADC_RATE = 81.84e6;

  // ---- Shared with the acquisition and tracker testbenches ----
  `include "pa_tb_util.svh"
  `include "pa_tb_codes.svh"
  `include "pa_tb_plant.svh"
  `include "pa_tb_apb_host.svh"

  // ---- Mitigation front end ----
  `include "pa_mit_tb_model.svh"
  `include "pa_mit_tb_scoreboard.svh"
  `include "pa_mit_tb_host.svh"
  `include "pa_mit_tb_env.svh"
  `include "pa_mit_tb_tests.svh"
  `include "pa_mit_tb_tests_resets.svh"
  `include "pa_mit_tb_tests_signals.svh"
  `include "pa_mit_tb_tests_targets.svh"

endpackage
