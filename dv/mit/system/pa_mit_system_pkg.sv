// ============================================================================
// pa_mit_system_pkg.sv : tracker plant as the front end's sample source
// ============================================================================

package pa_mit_system_pkg;

  // The tracker testbench's plant gives the ADC codes of pa_mit, so that the
  // tracker's signal classes place the satellites
  class pa_mit_system_source extends pa_mit_tb_pkg::pa_mit_tb_source;
    pa_trk_tb_pkg::pa_tb_plant plant;

    function new(pa_trk_tb_pkg::pa_tb_plant plant);
      this.plant = plant;
    endfunction

    virtual function void next(int port, longint count, output int value_i, output int value_q);
      plant.adc_sample(port, count, value_i, value_q);
    endfunction
  endclass

endpackage
