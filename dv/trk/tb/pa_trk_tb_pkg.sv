// ============================================================================
// pa_trk_tb_pkg.sv : classes of the tracker testbench
// ============================================================================

package pa_trk_tb_pkg;
  import pa_trk_pkg::*;

  // ---- Constants ----
  localparam real ADC_RATE = 81.84e6;
  localparam int FAMILY_CA = 0;
  localparam int FAMILY_L5 = 1;
  localparam int FAMILY_E5A = 2;

  // ID of release 1.0 with 48 channels
  localparam bit [31:0] EXPECTED_ID = 32'h5054_1030;

  // ---- Shared with the acquisition testbench ----
  `include "pa_tb_util.svh"
  `include "pa_tb_codes.svh"
  `include "pa_tb_plant.svh"
  `include "pa_tb_apb_host.svh"

  // ---- Tracker ----
  `include "pa_trk_tb_codes.svh"
  `include "pa_trk_tb_model.svh"
  `include "pa_trk_tb_scoreboard.svh"
  `include "pa_trk_tb_host.svh"
  `include "pa_trk_tb_signal.svh"

endpackage
