# Pasilla

Pasilla is baseband IP for a dual-frequency (L1/E1 plus L5/E5a) GNSS receiver
chip, written in SystemVerilog for ASAP7 with one 409.2 MHz clock. It holds
three blocks, each usable alone with its own ports, registers and interrupt:
the acquisition engine Pasilla-ACQ (`pa_top`), the tracking correlator
engine Pasilla-TRK (`pa_trk`) and the interference mitigation front end
Pasilla-MIT (`pa_mit`), which can feed either of the other two. They share
the RAM wrappers, the APB interface, package types and the testbench's RF
plant and APB host, and no logic.

## Pasilla-ACQ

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

### Features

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

### Measured results

The results below were measured on release 1.0. Each names the make target
that measured it, and the limits are the requirements'.

| Item | Measured | Limit | Target |
|---|---|---|---|
| Detection, 40 trials of BPSK(10) at 40 dB-Hz, P = 13, K = 8 | 40 of 40 within one hypothesis and one bin | at least 90% | `make targets` |
| Implementation loss, mean peak-to-mean ratio against the NumPy model | 0.11 dB (8.49 dB against 8.60 dB) | 1.5 dB | `make targets` |
| Report latency after a pass's last selection, worst of all top-level tests | 16,531 cycles | 20,000 cycles | `make test` |
| Samples lost or used twice | none, asserted in every test | none | `make test` |
| Standard-cell area, default build | 14,706 µm² | 30,000 µm² | `make synth` |
| Standard-cell area, minimal build | 12,741 µm² | reported only | `make synth` |
| SRAM macros | 623,296 bits | 655,360 bits | `make synth` |
| Setup slack at 409.2 MHz, slow corner, synthesis with ideal clocks and its layout estimate | ideal +55 ps default, +251 ps minimal; estimate +6 ps default, +43 ps minimal | 0 ps | `make synth` |
| Line and branch coverage of the RTL outside `rtl/trk/` and `rtl/mit/`, by lcov | 100.0% of 1,876 lines, 99.1% of 6,164 branches, all 75 cover points hit, on the list of runs of the coverage document (section 7) | 90%, 90% | `make coverage` |
| Proofs of the coherent RAM guard, queues, FIFOs and input index counter | 7 of 7 proved, unbounded | all | `make formal` |
| Mutants | 27 killed, 2 proved equivalent, 1 waived, of 30 | at most 2 waived | `make mutants` |
| Layout of the seven units, default build | every net routed, no router DRC violation, each routed netlist proved equal to its RTL, worst setup slack +57.8 ps (pa_nc, slow corner), worst hold slack +10.7 ps (pa_nc, fast corner), 17,792 µm² of standard cells with 23,206 hold buffers (front end counted twice) | no violation, no negative slack | `make pnr` |
| Layout of pa_frontend, pa_code and pa_ctrl, minimal build | every net routed, no router DRC violation, each routed netlist proved equal to its RTL, worst setup slack +80.1 ps (pa_frontend, slow corner), worst hold slack +22.9 ps (pa_ctrl, fast corner); with the unchanged units of the default build, 15,986 µm² of standard cells with 21,460 hold buffers | no violation, no negative slack | `make pnr` |
| Gate-level test and start from unknown values, synthesized netlist of each build | default and minimal: one job's report equal to the model, pready, pslverr and irq known from the first cycle after reset, prdata known in the first read | pass, every control output known | `make gl` |

The setup slack in the synthesis row is taken after area recovery, which
spends spare time on area. The layout runs unit by unit (see above), and
[doc/layout.rst](doc/layout.rst) gives the slack of every unit at both
corners.


## Pasilla-TRK

Pasilla-TRK is a tracking correlator engine of 48 channels. Each channel
tracks one signal on one of the two ADC ports (GPS L1 C/A, Galileo E1 B/C,
GPS L5 I/Q, Galileo E5a I/Q or any signal built the same way), correlates it
against a data and a pilot replica at early, prompt and late taps, and at the
end of every interval combines the two components coherently into a record
for the host's tracking loops. Twelve lanes each serve four channels, one
sample a cycle, while the next block of 256 sample pairs fills.

This is release 1.0. The version field of the ID register reads 1.0 (major 1,
minor 0), as section 7.2 of the specification gives. Its open items, among
them a standard-cell area after layout above the specification's limit, are
listed in [doc/known_issues.rst](doc/known_issues.rst).

```
 adc_valid, port 0, port 1 --> pa_trk_input: rate check, sample counter, block buffer 2 x 256 pairs, slot schedule
                                    | one sample pair a cycle to every lane
                                    v
 pa_trk_chanmem x 3 <------> pa_trk_lane x 12 ------> pa_trk_comb ----------> pa_trk_record ------+
 state, configuration and    NCOs, code generators,   scale, rotate,          record FIFO           |
 commit memories per group   taps, 12 accumulators    sign, combine           128 x 512 bits        |
        ^                          ^ code words and secondary chips                                 |
        |                    pa_trk_code: code RAM 4,096 x 32, fetch arbiter                        |
        |                          ^                                                                v
 APB4 <-------------------> pa_trk_ctrl: registers, family table, commands, NCO staging, masks, interrupt
```

### Features

- 48 channels on two 4-bit complex ports, any mix of signals, all running at
  once, with a 32-bit carrier NCO and cycle count, a 32-bit code NCO and a
  32-phase wipe-off table.
- Two components a channel, each with its own spacing of up to half a chip,
  a primary code from a programmable generator (two Fibonacci registers of
  up to 14 stages from a table of eight families, with a short cycle for
  GPS L5) or from the code RAM, a secondary code of up to 128 chips and the
  sine-phased BOC(1,1) subcarrier.
- Six 30-bit saturating complex sums a channel, sized for 2,621,440
  full-scale samples, and intervals of 1 to 32 primary epochs.
- Scaling with rounding and symmetric saturation, exact rotation of the data
  sums by a multiple of 90 degrees, and coherent data and pilot combining by
  the sign of their prompt product, into a 16-word record with a timestamp.
- A 128-record FIFO with a head window, a threshold interrupt and a lost mask.
- Commands stamped with the filling block, so that the records depend only on
  the samples, the commands and the sample counter at each command, and NCO
  commits that apply whole at interval starts.

The specification is [doc/trk_interface.rst](doc/trk_interface.rst), and the
C register header is [sw/pa_trk_regs.h](sw/pa_trk_regs.h).

### Measured results

The results below were measured on release 1.0. Each names the make target
that measured it, and the limits are the specification's.

| Item | Measured | Limit | Target |
|---|---|---|---|
| Records against the transaction-level model | every record of every top-level test and trial equal, bit for bit | every record | `make test`, `make targets` |
| Record latency with nominal strobes and an empty FIFO, worst of all top-level tests | 2,252 cycles (block_edges) | 3,000 cycles | `make test` |
| Samples lost or used twice | none, asserted in every test | none | `make test` |
| Implementation loss of the prompt SNR at 40 dB-Hz against the NumPy correlator, NCOs at the true rates | C/A data 0.15 dB; L5 data 0.06, pilot 0.22, combined 0.15 dB; E5a data 0.09, pilot -0.01, combined 0.05 dB; E1 data 0.05, pilot 0.10, combined 0.16 dB | 0.5 dB | `make targets` |
| Combining gain of the combined over the pilot prompt SNR at 40 dB-Hz | L5 2.78 dB and E5a 2.65 dB with 1 ms intervals, E1 2.95 dB with 4 ms (figure built as known issue 3 of the tracker describes) | 2.5 dB | `make targets` |
| Closed loop through a Doppler ramp | 12 channels, C/A and E1 on port 0, L5 and E5a on port 1, in lock for 51 to 52 ms, carrier phase error at most 20.8 degrees, code error within the spacing | at least 8 channels on both ports, 50 ms | `make targets` |
| Standard-cell area, synthesis | 23,177 µm² | 25,000 µm² | `make synth` |
| Standard-cell area after layout, units counted with 12 lanes and 3 channel memories | 34,167 µm² with 41,523 hold buffers (missed, known issue 1 of the tracker) | 25,000 µm² | `make pnr` |
| SRAM macros | 284,928 bits | 327,680 bits | `make synth` |
| Setup slack at 409.2 MHz, slow corner, synthesis with ideal clocks and its layout estimate | ideal +25.7 ps, estimate +7 ps | 0 ps | `make synth` |
| Layout of the seven units (input, lane, channel memory, code RAM, combiner, record FIFO, controller) | every net routed, no router DRC violation, each routed netlist proved equal to its RTL, worst setup slack +128.5 ps (pa_trk_chanmem, slow corner), worst hold slack +11.0 ps (pa_trk_code, fast corner); the lane's path into the words in force keeps +476.1 ps at the slow corner | no violation, no negative slack | `make pnr` |
| Unit tests of the lane and the combiner against models of their own | 21 and 10 runs pass | all | `make test` |
| Proofs of the record FIFO, code RAM arbiter, sample input, channel memory and command stamps | 12 properties in 6 proofs, all unbounded, and 2 cover runs that reach the counter wraps | all | `make formal` |
| Line and branch coverage of `rtl/trk/`, by lcov | 100.0% of 1,349 lines and 100.0% of 2,415 branches after the exclusions of `dv/coverage.lcovrc`, all 94 cover points hit, with long_interval and acc_saturation left out of the coverage runs (known issue 12 of the tracker), on the list of runs of the coverage document (section 7) | 90%, 90% | `make coverage` |
| Mutants of `dv/trk/mutants/mutants.tsv` | 25 killed, 3 proved equivalent, 2 waived, of 30 | at most 2 waived | `make mutants` |
| Gate-level test and start from unknown values, synthesized netlist | smoke's records equal to the model, pready, pslverr and irq known from the first cycle after reset, prdata known in the first read | pass, every control output known | `make gl` |

## Pasilla-MIT

Pasilla-MIT is the interference mitigation front end of the same receiver.
It sits between the two 10-bit ADC ports and the baseband blocks, blanks
pulsed interference, removes tones with adaptive notch filters and
requantizes each port to the 4-bit complex samples that Pasilla-ACQ and
Pasilla-TRK take, so its outputs can drive the ADC ports of either block.
Each port is one chain of a pulse blanker, four notch stages and a
requantizer, which passes one sample at a time and delays it by exactly 127
samples plus 27 cycles, the same on both ports and for every setting.

This is version 0.1, which the version field of the ID register reads. It is
not released: its open items, among them a standard-cell area above the
specification's limit and one missed trial, are listed in
[doc/known_issues.rst](doc/known_issues.rst).

```
 adc_valid, port 0 --> pa_mit_blank --> pa_mit_notch x 4 --> pa_mit_requant --> out_valid, port 0 (4-bit I/Q, blank)
 (10-bit I/Q)          envelope,        complex adaptive     gain, round,
                       threshold,       notch, prediction    saturate, gain loop
                       128-sample line  through blanking
 adc_valid, port 1 --> pa_mit_blank --> pa_mit_notch x 4 --> pa_mit_requant --> port 1
                            ^                  ^                    ^
                            | settings, apply and window marks; snapshots, live z, gain, events
 APB4 <-------------> pa_mit_ctrl: registers, rate check, sample counter, apply, windows, interrupt
```

### Features

- A pulse blanker per port with an envelope within 12% of the magnitude, a
  fixed threshold or a factor times a running mean that adapts only outside
  pulses, blanking from P samples before to H samples after each over
  sample (P up to 127, H up to 4,095), and a run limit that ends a blanking
  run under a steady tone or a gain step.
- Four complex first-order notch stages per port, each adapting its zero by
  a normalized gradient with the power exponent from a leading-one search,
  a bound of 1 - 2^-16 on abs(z)^2 with radial scale-back, its own
  prediction carried through blanked samples, lock detection with
  hysteresis, the modes OFF, MONITOR, AUTO and ON, and FREEZE.
- A requantizer with a log-domain gain from 2^-8 to 2^4 in steps of 1/256
  octave, round to nearest, symmetric saturation to plus and minus 7, and a
  gain loop in RUN, HOLD and SET.
- Staged settings that every unit of a port takes at one marked sample, an
  IMMEDIATE APPLY for start-up and stopped strobes, measurement windows of
  2^10 to 2^24 samples with snapshots guarded by an odd and even sequence
  number, sticky events and a level interrupt.

The specification is [doc/mit_interface.rst](doc/mit_interface.rst), and the
C register header is [sw/pa_mit_regs.h](sw/pa_mit_regs.h).

### Measured results

The results below were measured on version 0.1. Each names the make target
that measured it, and the limits are the specification's. A loss is the
prompt SNR of a NumPy double-precision correlator fed the block's output
against the same correlator fed the unquantized samples of the same noise
without interference, with its spread over 200 bootstrap draws.

| Item | Measured | Limit | Target |
|---|---|---|---|
| Output samples, blank flags, register reads and interrupt against the transaction-level model | equal, bit for bit, in every test, unit test and trial (s_change with seed 3 fails a check of its own on saturated outputs, known issue 4 of the block) | every sample | `make test`, `make targets` |
| Latency and throughput | every accepted strobe gives one output strobe 127 samples plus 27 cycles later, asserted in every test | 127 samples plus at most 40 cycles | `make test` |
| Clean loss at 40 dB-Hz, blanker adaptive, stages in AUTO, gain loop running | L1 C/A -0.01 dB (spread 0.08), L5 0.08 dB (0.07) | 0.5 dB | `make targets` |
| One tone at 30 dB (L1 C/A +1.7 MHz, L5 -3.1 MHz) | L1 C/A 0.24 dB (0.09), L5 0.27 dB (0.15) (bypassed 14.22 and 17.36 dB); locked 3,698 and 3,663 samples after the onset | 1.5 dB, 8,184 samples | `make targets` |
| Two tones at 30 and 24 dB (+1.7 and -0.6 MHz, L1 C/A) | 1.18 dB (0.24) (bypassed 19.32 dB) | 2.0 dB | `make targets` |
| DME-like pulses on L5, against the ideal blanker at 10% blanked | 0.18 dB (0.14) (bypassed 8.34 dB) | 1.0 dB | `make targets` |
| Pulses and a 30 dB tone on L5, against the ideal blanker without the tone | 10.28 dB (1.31), missed (known issue 3 of the block; bypassed 17.11 dB) | 2.0 dB | `make targets` |
| Standard-cell area, synthesis | 12,199 µm², missed (known issue 1 of the block) | 10,000 µm² | `make synth` |
| Memory macros | 5,888 bits (four fakeregfile_32x46 for the delay lines) | 8,192 bits | `make synth` |
| Setup slack at 409.2 MHz, slow corner, synthesis with ideal clocks and its layout estimate | ideal -224.8 ps, missed (known issue 2 of the block); estimate +6 ps | 0 ps | `make synth` |
| Unit tests of the blanker and the notch stage against the model's unit classes | 8 and 12 runs pass | all | `make test` |
| System test: pa_trk fed pa_mit's outputs under a tone, its records against its own model fed pa_mit's model output | passes | pass | `make test` |
| Line and branch coverage of `rtl/mit/`, by lcov | 99.1% of 1,353 lines and 97.6% of 1,786 branches with no exclusions, all 110 cover points hit, the system test left out (Pasilla code coverage, section 9) | 90%, 90% | `make coverage` |
| Mutants of `dv/mit/mutants/mutants.tsv` | 30 killed, 1 proved equivalent, of 31 (30 drawn and one kept from outside the draw) | at most 2 waived | `make mutants` |

The block has not been laid out and has no gate-level run or proofs of its
own (known issues 7 and 9 of the block).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | acquisition RTL by unit, tracker RTL in `rtl/trk/`, mitigation RTL in `rtl/mit/`, shared package, interfaces and RAM wrappers, file lists `rtl/pa_rtl.f`, `rtl/pa_trk.f` and `rtl/pa_mit.f`, simulation models of the macros in `rtl/macros/` |
| dv/ | acquisition testbench `dv/tb/` (with the shared plant and APB host), unit testbenches `dv/unit/`, bound checkers `dv/sva/`, floating-point models `dv/model/`, mutant table `dv/mutants/`; tracker testbench, unit testbenches, checkers and mutant table in `dv/trk/`; mitigation testbench, unit testbenches, system test with the tracker, checkers and mutant table in `dv/mit/` |
| formal/ | proof harnesses of the acquisition engine (coherent RAM guard, queues, input index counter) and of the tracker (record FIFO, code RAM arbiter, sample input, channel memory, command stamps) |
| doc/ | specifications, design review, test plans, coverage, layout, known issues |
| syn/ | constraints and layout settings |
| sw/ | register headers |
| scripts/ | coverage, formal, mutant and target scripts, and the generator of the requantizer's gain table |
| tools/ | the commands of synthesis, the router, the simulator and the equivalence checker (see [tools/README.rst](tools/README.rst)) |

## Running

The test command, which continuous integration runs, is

```
make -j"$(nproc)" ci
```

The target `ci` runs the targets `lint`, `test`, `targets`, `elab`, `formal`,
`coverage` and `mutants` in one make, so that all of their runs share the job
slots, and it starts the longest runs first. It lints both builds of the
acquisition engine, the tracker and the mitigation front end with Verilator
and slang, and runs every unit, top-level and system test of `dv/tests.mk`,
`dv/unit/*/tests.mk`, `dv/trk/tests.mk`, `dv/trk/unit/*/tests.mk`,
`dv/mit/tests.mk`, `dv/mit/unit/*/tests.mk` and `dv/mit/system/tests.mk` with
the simulator, with assertions on. The tests of `KNOWN_FAILURES` are
reported apart and listed in the known issues. It runs the 40 detection and
implementation-loss trials of the acquisition engine, the tracker's loss,
combining-gain and closed-loop trials and the mitigation front end's SNR
trials, also with assertions on, checks the three elaborated designs for
latches, loops and undriven or multiply driven nets, runs the proofs of
`formal/`, measures the line and branch coverage of each block and runs the
mutants of `dv/mutants/mutants.tsv`, `dv/trk/mutants/mutants.tsv` and
`dv/mit/mutants/mutants.tsv`. Its run times on eight and on two cores are
given in [tools/README.rst](tools/README.rst). Further targets are `synth`,
`gl` and `pnr`, which need the ASAP7 platform of the layout flow and run
outside continuous integration. `make synth` synthesizes the three blocks.
`make gl` runs the gate-level tests and the start from unknown values on the
synthesized netlist of each build of the acquisition engine and of the
tracker, in about 23 minutes with synthesis on a shared machine, most of it
the tracker's smoke test. The acquisition engine and the tracker are past
the size at which the layout flow takes a whole block, so `make pnr` lays
them out unit by unit from the flat-port wrappers in `syn/units/`, with the
one config `syn/config.mk` and the one constraint file `syn/pa_top.sdc`, then
signs off each unit at the slow and fast corners and proves its routed
netlist equal to its RTL. The acquisition engine's units are pa_frontend,
pa_code, pa_mf, pa_fft, pa_nc, pa_peak and pa_ctrl, and the minimal build
lays out again pa_frontend, pa_code and pa_ctrl, the units that take a build
parameter. The tracker's are pa_trk_input, one pa_trk_lane, one
pa_trk_chanmem, pa_trk_code, pa_trk_comb, pa_trk_record and pa_trk_ctrl.
[doc/layout.rst](doc/layout.rst) and [doc/trk_layout.rst](doc/trk_layout.rst)
give the port budgets and the results of every unit. The mitigation front
end is synthesized whole and not yet laid out
([doc/mit_layout.rst](doc/mit_layout.rst)). The tools that each step uses are
listed in [tools/README.rst](tools/README.rst).

Open items of the three blocks are listed in [doc/known_issues.rst](doc/known_issues.rst).
