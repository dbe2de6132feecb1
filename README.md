# Pasilla-ACQ

Pasilla-ACQ is a parallel code-phase and Doppler acquisition engine for a
dual-frequency (L1/E1 plus L5/E5a) GNSS receiver. One pass searches 1,024
code-phase hypotheses by 16 Doppler bins on one of two 4-bit complex ADC
ports. It integrates coherently over one primary code period (up to four at
1.023 Mcps) and non-coherently over up to 64 intervals, for BPSK(1), BPSK(10)
and BOC(1,1) signals with primary codes of up to 10,230 chips and secondary
codes of up to 32 chips. The block is written in SystemVerilog for ASAP7 with
one 409.2 MHz clock.

This is release 1.0. The version field of the ID register reads 1.0 (major 1,
minor 0), as section 4 of the specification gives.

```
 ADC port 0 --> pa_frontend --+
                              +--> pa_mf ----------> pa_fft -----------> pa_nc -----------> pa_peak --> result FIFO
 ADC port 1 --> pa_frontend --+    accumulator RAM   coherent RAM        non-coherent RAM    local-max window    |
                  ^                32 x 2,048 1R1W   256 x 1,024          1,024 x 256                              |
                  | tags,             ^                                                                          |
                  | retunes           | replica window slices                                                    |
                  |              pa_code: two code buffers, two generators, two 1,024-bit windows                 |
                  |                   ^ preloads                                                                 v
 APB4 <-------> pa_ctrl: registers, 4-entry job queue, sweep sequencer and sample schedule, abort, interrupt <---+
```

## Features

- Blanking on |I|+|Q| with hold-off and a per-port blanked count, a 32-bit
  carrier NCO with table wipe-off, pre-sum by 1, 2, 4 or 8, a nearest-sample
  resampler paced by a 32-bit NCO with code Doppler, and a FIR of 1 to 32 taps
  from one of two host-loaded banks per port, on two time-shared multiplier
  pairs.
- Two code buffers of 10,230 chips, written while a job runs, secondary codes
  with a start chip, the sine-phased BOC(1,1) subcarrier at 6 samples per
  chip, and side-band BOC with the lobes alternating by interval.
- A folded matched filter of 64 lanes by 16 folds with saturating 16-bit sums
  and P = 8 to 16 partial dumps per interval, rounded and saturated to 8 bits.
- A radix-2² single-path delay-feedback 16-point FFT with zero padding, a
  guard that keeps every coherent row until it has been read, and
  non-coherent accumulation with saturation.
- The four largest peaks outside an exclusion zone of 0 to 15 hypotheses, the
  sum of all cells and the blanked count, through an 8-entry result FIFO.
- An APB4 register file, a 4-entry job queue, a sweep sequencer that steps the
  code phase by 1,024 hypotheses inside Doppler steps, abort by sequence
  number, flush and a level interrupt.
- A default build with everything and a minimal build without the second
  port, direct-BOC mode and blanking.

The method follows two published designs. "New Fast Signal Acquisition Unit
for GPS/Galileo Receivers" (ENC GNSS 2006) gives the matched filter with an FFT
across partial correlations (section 4), the case for non-coherent over
coherent integration (section 5), direct and side-band BOC(1,1) acquisition
(section 6), pulse blanking and secondary codes (section 4). "A flexible
Galileo E1 Receiver Platform for the Validation of Low Power and Rapid
Acquisition Schemes" gives the partial-correlation FFT with P below N and zero
padding against scalloping loss (section 2 and "Effect of zero padding and
optimum number of PCMFs" in section 3).

The specification is [doc/interface.rst](doc/interface.rst), and the C
register header is [sw/pa_regs.h](sw/pa_regs.h).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, file list `rtl/pa_rtl.f`, simulation models of the macros in `rtl/macros/` |
| dv/ | top-level testbench `dv/tb/`, unit testbenches `dv/unit/`, bound checkers `dv/sva/`, floating-point model `dv/model/`, mutant table `dv/mutants/` |
| formal/ | proof harnesses of the coherent RAM guard, the queues and the input index counter |
| doc/ | specification, design review, test plan, coverage, layout, known issues |
| syn/ | constraints and layout settings |
| sw/ | register header |
| scripts/ | coverage, formal, mutant and target scripts |
| tools/ | the commands of synthesis, the router, the simulator and the equivalence checker (see [tools/README.rst](tools/README.rst)) |

## Running

The test command, which continuous integration runs, is

```
make lint && make -j"$(nproc)" test && make -j"$(nproc)" targets && make elab formal coverage mutants
```

It lints both builds with Verilator and slang, runs every unit and top-level
test of `dv/tests.mk` and `dv/unit/*/tests.mk` with the simulator, runs the
40 detection and implementation-loss trials, checks the elaborated design for
latches, loops and undriven or multiply driven nets, runs the proofs, measures
line and branch coverage and runs the 30 mutants of `dv/mutants/mutants.tsv`.
Further targets are `synth`, `gl` and `pnr`, which need the ASAP7 platform
of the layout flow and run outside continuous integration. `make gl` runs the
gate-level test and the start from unknown values on the synthesized netlist
of each build, in about two minutes with synthesis. The design is past the size at
which the layout flow takes a whole block, so `make pnr` lays it out unit by
unit (pa_frontend, pa_code, pa_mf, pa_fft, pa_nc, pa_peak and pa_ctrl) from the
flat-port wrappers in `syn/units/`, with the one config `syn/config.mk` and
the one constraint file `syn/pa_top.sdc`, then signs off each unit at the slow
and fast corners and proves its routed netlist equal to its RTL. The minimal
build lays out again pa_frontend, pa_code and pa_ctrl, the units that take a
build parameter, and [doc/layout.rst](doc/layout.rst) gives the port budgets
and the results of every unit. The tools that each step uses
are listed in [tools/README.rst](tools/README.rst).

## Measured results

The results below were measured on release 1.0. Each names the make target
that measured it, and the limits are the requirements'.

| Item | Measured | Limit | Target |
|---|---|---|---|
| Detection, 40 trials of BPSK(10) at 40 dB-Hz, P = 13, K = 8 | 40 of 40 within one hypothesis and one bin | at least 90% | `make targets` |
| Implementation loss, mean peak-to-mean ratio against the NumPy model | 0.11 dB (8.49 dB against 8.60 dB) | 1.5 dB | `make targets` |
| Report latency after a pass's last selection, worst of all top-level tests | 16,545 cycles | 20,000 cycles | `make test` |
| Samples lost or used twice | none, asserted in every test | none | `make test` |
| Standard-cell area, default build | 15,120 µm² | 30,000 µm² | `make synth` |
| Standard-cell area, minimal build | 13,137 µm² | reported only | `make synth` |
| SRAM macros | 623,296 bits | 655,360 bits | `make synth` |
| Setup slack at 409.2 MHz, slow corner, synthesis with ideal clocks and its layout estimate | ideal +183 ps default, +158 ps minimal; estimate +273 ps default, +246 ps minimal | 0 ps | `make synth` |
| Line and branch coverage of the RTL, by lcov | 100.0% of 1,871 lines, 99.1% of 6,152 branches, all 74 cover points hit | 90%, 90% | `make coverage` |
| Proofs of the coherent RAM guard, queues, FIFOs and input index counter | 7 of 7 proved, unbounded | all | `make formal` |
| Mutants | 27 killed, 2 proved equivalent, 1 waived, of 30 | at most 2 waived | `make mutants` |
| Layout of the seven units, default build | every net routed, no router DRC violation, each routed netlist proved equal to its RTL, worst setup slack +16.7 ps (pa_frontend, slow corner), worst hold slack +11.5 ps (pa_fft, fast corner) | no violation, no negative slack | `make pnr` |
| Layout of pa_frontend, pa_code and pa_ctrl, minimal build | every net routed, no router DRC violation, each routed netlist proved equal to its RTL, worst setup slack +18.1 ps (pa_frontend, slow corner), worst hold slack +27.9 ps (pa_code, fast corner) | no violation, no negative slack | `make pnr` |
| Gate-level test and start from unknown values, synthesized netlist of each build | default and minimal: one job's report equal to the model, pready, pslverr and irq known from the first cycle after reset, prdata known in the first read | pass, every control output known | `make gl` |

The setup slack in the synthesis row is taken after area recovery, which
spends spare time on area. The layout runs unit by unit (see above), and
[doc/layout.rst](doc/layout.rst) gives the slack of every unit at both
corners.

Open items are listed in [doc/known_issues.rst](doc/known_issues.rst).
