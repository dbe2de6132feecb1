// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package also serves the testbenches, which use constants that the
// RTL does not.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pa_pkg.sv"

// The register file captures a transfer in its setup phase, so penable adds
// nothing. Registers are word aligned and pprot is ignored by the
// specification.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pa_apb_if.sv" -match "*penable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pa_apb_if.sv" -match "*paddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pa_apb_if.sv" -match "*pprot*"

// The RESULT interrupt follows the FIFO's head, so the register file has no
// use for the pulse that marks each report's entry into the FIFO.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pa_result_if.sv" -match "*written*"

// Macro columns are 46 bits wide, so the last column has unused bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/pa_ram_1r1w.sv" -match "*padded_rdata*"

// The name clashes only with a C library function of the generated model.
lint_off -rule SYMRSVDWORD -file "*rtl/if/pa_job_if.sv" -match "*abort*"

// Without blanking the front end never reads the blanking settings.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pa_fecfg_if.sv" -match "*blank_cfg*"

// The minimal build keeps the second port's pins for a common pin-out and
// never reads them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pa_top.sv" -match "*adc1_*"
