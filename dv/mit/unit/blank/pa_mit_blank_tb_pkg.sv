// ============================================================================
// pa_mit_blank_tb_pkg.sv : model classes of the blanker unit testbench
// ============================================================================

package pa_mit_blank_tb_pkg;
  import pa_pkg::ADDR_W;
  import pa_mit_pkg::*;

  `include "pa_tb_util.svh"
  `include "pa_mit_tb_model.svh"

endpackage
