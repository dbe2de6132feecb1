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

// ----------------------------------------------------------------------------
// Pasilla-TRK
// ----------------------------------------------------------------------------

// The tracker package also serves the testbenches and the register map, so
// some constants have no reader in the RTL. Its unpack functions take whole
// register words and the stamp check a whole block number, of which they
// read only the defined fields and the stamp bits.
lint_off -rule UNUSEDPARAM -file "*rtl/trk/pkg/pa_trk_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/pkg/pa_trk_pkg.sv" -match "*function variable*"

// The tracker writes whole words whatever the write strobes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pa_apb_if.sv" -match "*pstrb*"

// The lanes and memories follow wb_slot and load_slot of the gaps. The slot
// number of the processing cycles is read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/if/pa_trk_sched_if.sv" -match "*'slot'*"

// A STOP ends when the finished block matches its stamp, which holds only the
// low bits of a block number.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/if/pa_trk_sched_if.sv" -match "*done_block*"

// The START check reads only the configuration fields that can make a
// channel illegal.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/ctrl/pa_trk_ctrl.sv" -match "*fetched*"

// Family words have unused bits, which writes drop.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/ctrl/pa_trk_ctrl_family.sv" -match "*wdata*"

// The lane's stored state leaves spare bits above its fields, written as
// zero and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/if/pa_trk_chan_if.sv" -match "*load_state*"

// ----------------------------------------------------------------------------
// Pasilla-MIT
// ----------------------------------------------------------------------------

// The mitigation package also serves the testbenches, so some constants have
// no reader in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/mit/pkg/pa_mit_pkg.sv"

// The staging check takes whole register words and reads only the fields
// that have a range.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mit/ctrl/pa_mit_ctrl_pkg.sv" -match "*function variable*"

// Every link of a chain carries all the stream flags. The ADC samples are
// never blanked or empty, so the blanker reads neither flag at its input, and
// the output register ends the marks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mit/if/pa_mit_stream_if.sv" -match "*'blank'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mit/if/pa_mit_stream_if.sv" -match "*'empty'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mit/if/pa_mit_stream_if.sv" -match "*'apply'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mit/if/pa_mit_stream_if.sv" -match "*'window'*"
