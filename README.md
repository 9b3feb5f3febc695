# Levee-TDOA

Levee-TDOA is an eight-hydrophone, eight-code acoustic positioning engine in
SystemVerilog. It takes 24-bit sample frames from a synchronized hydrophone
field, finds the first arrival of each BPSK beacon code on every channel,
associates the arrivals of a ping into time differences and solves for the
beacon position in binary32 arithmetic with a constant latency. It runs on one
450 MHz clock, and ASAP7 is the reference technology. This is release 1.0,
and its VERSION register reads 1.0. The repository also holds its first
companion, Levee-USBL, a direction finder with its own top level (see
Levee-USBL below).

```
 s_axis (frames)                                                    m_axis (fix records)
      |                                                                    ^
      v                                                                    |
 +-----------+   +--------+   +---------+   +-----------+   +----------+   |
 | lv_ingest |-->| lv_ddc |-->| lv_corr |-->| lv_detect |-->| lv_assoc |   |
 +-----------+   +--------+   +---------+   +-----------+   +----------+   |
  index checks    NCO, mixer   16 lanes x    CFAR, first     windows,      |
  cable delays    decimating   delay lines   path, parabola  TDOA, jobs    |
                  filter                                         |         |
                                                                 v         |
 APB4 --------> +---------+ <------------- fix_t ------ +----------+       |
                | lv_regs | ----------------------------| lv_solve |       |
 irq <--------- | queue   | --------------------------------------------->-+
                +---------+                             | + lv_fpe |
                                                        +----------+
```

## Features

- AXI4-Stream frame input of eight 24-bit samples and a 48-bit index, with
  gap, stale-frame and wrap handling and per-channel cable-delay correction.
- A DDC with a shared 32-bit NCO and a 63-tap Kaiser-windowed decimating
  filter to 24 kS/s complex baseband at 24 bits, one channel decimating per
  frame.
- A BPSK matched filter for eight codes of up to 511 chips, one delay-line
  read a cycle into 16 add/subtract lanes and an energy lane.
- CFAR detection with an absolute floor and an energy gate, first-path
  selection within 12 dB of the window maximum, parabolic interpolation to
  12 fractional bits with a bias correction measured on a single band-limited
  chip, so that it holds for every code and carrier.
- Association of each code's arrivals into TDOAs and range differences, with
  gap detection over the ping's extent and two geometry banks.
- A constant-latency solve on a microcoded binary32 engine: Chan's two-step
  weighted least squares, with Chan's closed form for as many equations as
  unknowns as the start when the first step is near singular, then four
  Gauss-Newton iterations with compensated final residuals. Degenerate
  hydrophone sets are judged by their flatness, the same in every frame, and
  a fix that another position may fit as well carries AMBIGUOUS.
- APB4 registers, a 16-record fix queue released at a fixed latency after each
  window closes, and a level interrupt.

The ports, registers, record layout and what the block assumes of the
digitizers and the beacon's ping are specified in `doc/interface.rst`, the
arithmetic of every stage in `doc/datapath.rst` and the solver program in
`doc/solver.rst`. Software uses `include/lv_tdoa_regs.h`.

Timing to 2 us is promised only for a code whose correlation, through the chip
shape, stays more than 12 dB below its main peak one chip or more from it
(datapath specification, Arrival accuracy), and a ping that meets the
assumption of the interface specification (Digitizer and ping): its chips are
shaped before they are mixed to the carrier, or hard-switched chips flip
within 4 degrees of a carrier peak or zero crossing. A hard-switched ping
whose chip edges fall elsewhere on a carrier that is a multiple of 3 kHz is
timed several microseconds late, because its mirror image lies in band.

## Using the repository

```
make lint              # Verilator -Wall and slang at full and proof size
make elab              # synthesis read of the whole design: latches, loops, drivers
make test              # the regression: unit testbenches and top-level cases, with coverage
make formal            # SymbiYosys proofs at the proof parameters, tasks side by side
make coverage          # line, branch and cover-point coverage of the last make test
make mutants           # planted faults in every unit against their named tests
make test-long         # full sweeps and long cases, run for each release
make prop-sim          # the Levee-USBL proof properties in the four-state simulator
make solve-equivalence # lv_solve proved equal to the release 1.0 RTL
make unit-cordic-4state # the CORDIC unit bench in the four-state simulator
make solver-check      # random, moved and near-singular fields through the solver program
make bias-study        # float64 study of the peak bias, the carrier and the filter
make multipath-study   # float64 study of first-path selection under a stronger echo
make usbl-limits-study # float64 study of the Levee-USBL limits
make synth             # synthesis and timing of both tops at the ASAP7 slow corner
make pnr               # layout of every unit of both tops, sign-off checks and equivalence
make netlist-reset     # the synthesized netlist from unknown state through reset
make netlist-test      # one top-level case on the synthesized netlist
```

`bash .ci/run` installs the Python packages it needs and runs lint, elab, test
with formal beside it, coverage and mutants, printing the time of each. `make
test` runs every test of the regression once, built with coverage but for the
cases named below, and `make coverage` reports from the data that it left. The
testbenches are built at -O2 with link-time optimization, coverage counts the
lines and branches of the RTL alone, and the model keeps the case folders that
it writes in `build/model_cache` by the content of the model and the case
definition, so that a second run and the mutant runs skip that step. On a
clean clone with CI set and an empty HOME, on an otherwise idle 8-core
machine, the whole `.ci/run` passed in 1,843 s (31 minutes): lint 2 s,
elab 0 s, test 1,452 s with formal beside it (99 tests: 93 passed and 6
failed only their listed known-issue check, and 17 of 17 proof and cover
tasks passed in 295 s), coverage 3 s (every file at 90 % or more, every cover
point hit but the one excluded), and mutants 388 s (40 of 40 rows run
killed). A second such run passed in about 2,590 s (43 minutes) with the
same results: test 2,090 s with formal in 456 s beside it, and mutants
500 s. The first is within the 40 minutes on 8 cores that a release allows
and the second is not, and both are above the half hour that the
requirements aim at (see Known issues). Both runs were made on commits whose
RTL, model, tests and scripts are those of this one, and no run with its
jobs held to 4 cores was made.

The RTL file list is `rtl/lv_top.f`, and the simulation models of the ASAP7
memory macros are listed in `rtl/sim/macros.f`. The tools that run each step,
and their versions, are listed in `tools/README.rst`. The timing constraints,
the layout settings and the layout results of each unit are in `syn/`. Each
top holds 188,000 to 199,000 cells at full size, past the 40,000 that are laid
out whole, so `make pnr` lays both out unit by unit at full size, from one
configuration and one set of constraints, with every unit of each top laid
out, checked and proved equivalent in the same run. The detector of
`lv_usbl_top`, which holds more than 40,000 cells with its CORDIC, is laid
out around the CORDIC, which is laid out first as a block of its own (Layout
in `syn/README.rst`).

### Where each test runs

`make test` is the regression that every change must pass. It runs every unit
testbench and at least one top-level case of every feature and every status
bit of both top levels, and it measures every figure of the results tables,
some at a reduced count. `make test-long` runs the full sweeps and the long
cases in the plain build, and is run for each release. Every case runs in one
of the two, and the results tables name the target that measured each figure.

| case | runs in | reason |
| --- | --- | --- |
| top_usbl_sweep_3d_18k, _25k, _32k and top_usbl_sweep_planar_18k, _25k, _32k | `make test-long` | 64 pings each, about 15 minutes each in the plain build |
| top_usbl_sweep_3d_18k_16of64 and the five others named the same way | `make test` | 16 of the 64 pings of the full sweep, every code twice, the fractions of the decimation period and the directions spread over the sweep |
| top_usbl_snr_slip | `make test-long` | 64 pings, as long as a full sweep |
| top_usbl_snr_slip_16of64 | `make test` | 16 of its 64 pings, chosen as for the sweeps |
| top_ping_511, top_usbl_ping_511 | `make test-long` | 134 and 106 million cycles, 1,200 s to 1,700 s in the plain build |
| top_usbl_echo_255 | `make test-long` | two 255-chip pings at about 1,020 cycles a frame, about 50 million cycles |
| top_sweep_21k, top_sweep_22k7, top_sweep_24k, top_sweep_27k, top_sweep_30k | `make test-long` | `make test` keeps the band-limited arrival sweeps at the edges of the carrier band (top_sweep_18k, top_sweep_32k), the hard-switched sweeps (top_sweep_63, top_sweep_switched_24k) and top_sweep_127 |
| top_sweep_127, top_multipath_255 | `make test-long` | the 127- and 255-chip cases of `lv_top`, the two longest of `make test` at about 2.5 times a 63-chip case |
| top_realrate_8x511, top_commit_1km, top_sweep_255, top_ping_511_18k, top_multipath_511, top_latency_real, top_usbl_realrate_8x511 | `make test-long` | up to 35 minutes each |

`dv/tests/reduced_cases.py` writes the reduced cases from the full ones, and
the test reduced_cases of `make test` checks that they still match. The top
level runs 63-chip codes alone in `make test`. Codes of 127, 255 and 511
chips run there only in the correlator's unit testbench (unit_corr, at full
size), and on both tops in `make test-long`.

The noise cases (top_snr_0db, top_usbl_snr_0db, top_usbl_snr_slip_16of64)
and the sweeps of `make test` (top_sweep_18k, top_sweep_32k, top_sweep_63,
top_sweep_switched_24k and the six Levee-USBL sweeps of 16 pings) run in the
plain build with their assertions on, because they measure targets over many
pings and coverage would make them about twice as slow. Without their data,
`make coverage` on an earlier clean-clone run in which every test collected
coverage met every file's target and hit every cover point, and the run
given above passed it. Every other test of `make test` runs in the coverage
build.

The top-level tests replay stimulus and expected records written by the
Python reference model in `dv/model` from case definitions in
`dv/tests/cases`. The model is bit-exact for the fixed-point front end, steps
the solver's operation list through softfloatpy and carries a NumPy float64
reference for accuracy. Every solve in a top-level case is also compared with
the model operation by operation at the engine's issue port and write-back.
The test plan, with the cover point of each feature, is `dv/testplan.rst`.

`make solver-check` solves the 20,000 random fields of the solver's accuracy
check (5,000 with five arrivals) as they are, translated by up to 14,336 m on
each axis, rotated about a random axis, and with another channel as the
reference. It then solves 600 exactly coplanar or collinear sets at random
tilts, each also moved without rounding and turned with rounding, and 1,200
five-arrival targets placed 1 um to 1 m off the singular surface in tilted and
turned fields. The original, translated and rotated fields and the
near-singular targets are held to the accuracy and status rules of the solver
specification. With another channel as the reference, only the SINGULAR
decision and the absence of NaN are checked, because the block always takes the
earliest arrival as the reference and the last Taylor iteration relies on it.
A degenerate set fails when it is not SINGULAR, and so does a turned copy of
one with an rms extent of 1 m or more. A SINGULAR decision outside the band
must not change with the frame. The study prints what each frame checks.

## Release 1.0

Release 1.0 was signed off with the runs below, on the RTL of this release.
Every figure of the results table that names one of these targets comes from
these runs. The float64 studies (`make bias-study`, `make multipath-study`)
use the model alone and were not repeated.

| make target | result |
| --- | --- |
| `bash .ci/run` on a clean clone, with CI set and an empty HOME, 8 cores | all targets passed (lint, elab, formal, test, coverage, mutants) in 95 minutes, while the other sign-off runs shared the machine; the commits after it changed only documents and the coordinate range of `make solver-check` |
| `make lint` | passed: Verilator -Wall and slang, at full and proof size |
| `make elab` | passed: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | 9 of 9 proof and cover tasks passed |
| `make test` | 54 tests: 48 passed, and 6 fail only their listed known-issue check |
| `make coverage` | 99.7 % of 4,297 lines and 99.7 % of 4,136 branches, 57 of 57 cover points hit (top_ping_511 left out, as the target prints) |
| `make mutants` | 25 of 25 mutants run killed; of the other 9 rows, 3 proved equivalent, 2 waived, 1 does not build and 3 lines were rewritten since the draw |
| `make test-long` | 6 cases in 67 minutes on 3 jobs: 3 passed, and 3 fail only their listed known-issue check (top_realrate_8x511, top_latency_real, top_multipath_511) |
| `make solver-check` | passed, 0 failed |
| `make synth` | clock met, worst slack +95.3 ps in the netlist |
| `make pnr` | all eight units laid out in one run, every net routed, no DRC violation, no negative slack at either corner, and all eight proved equivalent; `lv_solve` was laid out again after its microcode changed (see `syn/README.rst`) |
| `make netlist-test` | passed: top_netlist_ping bit-exact on the gate netlist, 2,001 s |
| `make netlist-reset` | passed |

## Measured results

Each figure names the make target that measured it. The test names are those
printed by `make test`.

| figure | value | target | make target |
| --- | --- | --- | --- |
| absolute arrival error, noise-free band-limited 63-chip pings over 64 fractional delays at 18, 21, 22.7, 24, 27, 30 and 32 kHz | 0.122 us worst | 2 us | `make test` (top_sweep_18k, top_sweep_32k), `make test-long` (top_sweep_21k to top_sweep_30k) |
| the same, 127-chip code at 19.5 kHz | 0.092 us | 2 us | `make test-long` (top_sweep_127) |
| the same, 255-chip code at 28.5 kHz | 0.020 us | 2 us | `make test-long` (top_sweep_255) |
| one noise-free hard-switched 511-chip ping at 25 kHz | 0.061 us | 2 us | `make test-long` (top_ping_511) |
| one noise-free band-limited 511-chip ping at 18 kHz | 0.012 us | 2 us | `make test-long` (top_ping_511_18k) |
| hard-switched 63-chip pings over 64 delays, edges at carrier peaks, 24 kHz | 0.214 us | 2 us | `make test` (top_sweep_switched_24k) |
| hard-switched 63-chip pings over 64 delays at 21.5 kHz | 0.671 us | 2 us | `make test` (top_sweep_63) |
| rms arrival error at 0 dB per-sample SNR, 24 pings, against the float64 front end | 1.763 us against 1.760 us, ratio 1.002 | ratio 1.25 | `make test` (top_snr_0db) |
| echo 10 dB stronger and 8 ms later, 255-chip code | direct path reported, 0.034 us | direct path | `make test-long` (top_multipath_255) |
| echo 10 dB stronger and 8 ms later, 511-chip code | direct path reported, 4.978 us (known issue) | direct path, 2 us | `make test-long` (top_multipath_511) |
| echo 10 dB stronger and 8 ms later, 63-chip code, echo carrier turned by 90 degrees (a phase picked from `make multipath-study`) | direct path reported, 0.247 us | direct path, 2 us | `make test` (top_multipath_direct) |
| echo 10 dB stronger, 8 ms plus or minus half a chip, 16 echo phases, 144 pings of eight channels per code length, float64 front end | direct path on 78.0, 66.0, 100 and 100 % of arrivals at 63, 127, 255 and 511 chips; worst direct-path error 8.91, 29.73, 5.54 and 18.41 us | direct path, 2 us | `make multipath-study` |
| two overlapping 63-chip beacons | 7.1 us worst, every ping reported once | 2 us (timing use case) | `make test` (top_two_beacons) |
| eight overlapping 511-chip beacons at 192 kS/s | 11.8 us worst, every ping reported, no frame late | 2 us (timing use case), no frame late | `make test-long` (top_realrate_8x511) |
| fix against the float64 Chan-plus-Taylor solve, assembler check | 196 of 200 fixes within 5 mm, the other 4 SINGULAR and outside the solved geometry; 181 of 181 inside it; 0.052 mm worst without a status bit | 5 mm | `make test` (unit_solver_program) |
| fix against the float64 solve, random fields up to 1 km, 2 to 200 m height spread, 5 to 8 arrivals | 19,429 of 20,000 fixes (5,000 with five arrivals) within 5 mm, the other 571 SINGULAR and outside the solved geometry; 17,947 of 17,947 inside it, 105 of them AMBIGUOUS; 0.093 mm worst without a status bit, none beyond 5 mm without one | 20,000 of 20,000 | `make solver-check` (original frame) |
| the same fields translated by up to 14,336 m on each axis | 19,428 of 20,000 within 5 mm, the other 572 SINGULAR or AMBIGUOUS; 17,947 of 17,947 inside the solved geometry; 1.391 mm worst without a status bit | 5 mm | `make solver-check` (translated frame) |
| the same fields rotated about a random axis | 19,414 of 20,000 within 5 mm; 17,941 of 17,948 inside the solved geometry, the other 7 AMBIGUOUS; 0.134 mm worst without a status bit, none beyond 5 mm without one | 5 mm | `make solver-check` (rotated frame) |
| five-arrival targets 1 um to 1 m off the singular surface, tilted and turned fields | 929 of 1,200 within 5 mm, 894 of the 1,054 inside the solved geometry; every fix beyond 5 mm flagged (1,099 AMBIGUOUS, 51 SINGULAR in all); 0.033 mm worst without a status bit | 5 mm unless flagged | `make solver-check` (near-singular study) |
| SINGULAR decision over the original, translated, rotated and other-reference frames | the same in 17,947 of 17,947 fields outside the band, changed in 6 of the 2,053 in it; none SINGULAR inside the solved geometry; 3,000 of 3,000 coplanar and collinear fixes SINGULAR in five frames, largest rounded flatness 2**-36.4; no NaN with another reference | the same in every frame outside the band | `make solver-check` |
| solver RTL against the model, engine write by engine write | 72 of 72 jobs, 163,584 engine writes compared, including former failures, near-singular five-arrival, coplanar at five tilts, collinear and ring-centre cases; 12 of 12 cases meet the specification's rules | all | `make test` (unit_solve), `make unit-solve` |
| binary32 operations equal to softfloatpy | 227,015 of 227,015 vectors, and every engine operation of every solve in the top-level cases | all | `make test` (unit_fpe, trace check of every top case) |
| fix records equal to the model, bit for bit | every record of every case | all | `make test` |
| close of a window (its job queued in association) to the first beat of its record, measured by the testbench at the job queue | 20,000 cycles for every record, good, failed or aborted, also in close and abort bursts | constant, at most 20,000 | `make test` (latency check of every top case) |
| handshake of the closing frame to the first beat of the record | 20,556 cycles at 192 kS/s with 63-chip codes, within 20,548 to 20,563 by the detector's 16-cycle slot (interface specification, Latency); 22,241 to 36,548 under input backpressure, growing with code length | at most 20,000 | `make test-long` (top_latency_real), `make test` |
| solve latency T_SOLVE | 2,396 cycles, constant | at most 2,400 | `make test` (unit_solver_program) |
| correlator, one channel-sample at 511 chips | 2,045 cycles | at most 2,048 | `make test` (unit_corr) |
| detector, cycles per update | 16.0 | 32 | `make test` (unit_detect_full) |
| line and branch coverage of the Levee-TDOA and shared RTL with the data of both top levels, generated tables excluded | 99.8 % of 4,435 lines, 99.7 % of 4,962 branches, every file at 90 % or more | 90 % | `make coverage` |
| cover points of the Levee-TDOA checkers | 58 of 58 hit, none excluded | all | `make coverage` |
| mutants (deliberate one-line faults, 50 rows drawn across the units of both tops) | 40 of 40 run killed; 3 proved equivalent by eqy, 2 waived with reasons, 1 does not build, 4 lines rewritten since the draw | all | `make mutants` |
| frames processed once per code in index order; one arrival per detector window, closed within its bound; solver done a fixed number of cycles after start; no fix lost or duplicated under backpressure | proved unbounded by k-induction (k = 3 to 16) at 2 channels, 2 codes, 8 taps | proved | `make formal` |
| synthesis, full size, ASAP7 slow corner at 450 MHz, release 1.0 RTL | 186,739 cells, 89,664 um2; worst slack +95.3 ps in the netlist, +267.3 ps by the layout estimate (the RTL as it is now: see Levee-USBL measured results) | no negative slack | `make synth` |
| layout of each unit of `lv_top` at full size, slow and fast corners, with the memory macros derated to each corner | all eight units laid out on the current RTL in one run of `make pnr`: every net routed, 0 DRC violations, worst setup +17.2 ps (lv_ddc, slow corner), worst hold +5.1 ps (lv_fpe, fast corner); tables in `syn/README.rst` | every net routed, no DRC violation, no negative slack | `make pnr` (pnr-top, pnr-check) |
| routed unit netlists against the RTL | all eight units proved equivalent to the current RTL in the same run, each inside `lv_top` with the other units compared at their ports | proved | `make pnr` (pnr-equivalence) |
| synthesized netlist of the current RTL from unknown state | every control output known one cycle into reset and for 200 cycles after it | known | `make netlist-reset` |
| one 63-chip ping through the synthesized netlist of the current RTL in the four-state simulator (top_netlist_ping, 2,038,135 cycles) | record bit-exact with the model, every check passed but the engine trace, which the netlist does not give; 44 minutes beside other runs | record bit-exact | `make netlist-test` (netlist-test-lv_top) |

## Levee-USBL

Levee-USBL is the first companion of Levee-TDOA: a direction finder for a
compact array of up to eight hydrophones, built as its own top level
(`lv_usbl_top`) in this repository, which you can use alone. It measures the
carrier phase of each beacon ping at the correlation peak of every element,
resolves the integer cycles between elements with the time difference of the
peaks, and solves for the direction of the plane wave. It reuses the
Levee-TDOA front end and binary32 engine as library units, and its ports are
those of `lv_top`. Its VERSION register reads 0.1. Its closing runs
(coverage, proofs, mutants, layout and netlist) are in this repository and
their results are given below, and the VERSION register moves to 1.0 once the
items listed under Known issues as open for its release are done.

```
 s_axis (frames)                                                   m_axis (direction records)
      |                                                                   ^
      v                                                                   |
 +-----------+   +--------+   +---------+   +-------------+   +-------------+
 | lv_ingest |-->| lv_ddc |-->| lv_corr |-->| lv_detect   |-->| lv_assoc    |
 +-----------+   +--------+   +---------+   | + lv_cordic |   | phase build |
                                            +-------------+   +-------------+
                                             phase of every    dt and phase |
                                             candidate peak    per element  v
 APB4 --------> +--------------+ <--- records --- +-------------+   +----------------+
                | lv_usbl_regs |                  | lv_usbl_dir | <-| lv_usbl_unwrap |
 irq <--------- | queue        |                  | + lv_fpe    |   +----------------+
                +--------------+                  +-------------+    cable and trim
                       |                           centred least     correction, F_i
                       +--> m_axis                 squares, 3D or planar
```

### Features

- The Levee-TDOA frame input, DDC, correlator, detector and association, with
  eight BPSK codes of up to 511 chips on an 18 to 32 kHz carrier.
- The carrier phase of every correlation sample from a pipelined vectoring
  CORDIC (`lv_cordic`, 16 bits of a turn, one sample a cycle), kept with each
  candidate peak in the detector state and sent with the arrival.
- Association windows widened to `W + W/16 + 2` samples, so that an element at
  the end of the longest baseline stays inside the window with the sound speed
  a few per cent off.
- An exact fixed-point unwrap (`lv_usbl_unwrap`): cable-delay and phase-trim
  correction, coarse cycles from the time difference and the NCO word, the
  fine phase difference F of every element in signed Q12.20 cycles, and a
  margin flag when phase and time disagree.
- A direction solve (`lv_usbl_dir`) in binary32 microcode on its own engine,
  sharing the Levee-TDOA sequencer: wavelength from the sound speed and the
  carrier, centred least squares over the elements that take part, 3D mode
  (LDL^T, normalized) or planar mode (2x2, u_z from the side), three passes of
  iterative refinement that keep flat arrays within the float64 solve,
  SINGULAR by the flatness rule of the Levee-TDOA solver with the reference
  element's distance added to its scale, a residual and a norm test, and a
  constant T_DIR of 878 cycles.
- APB4 registers with two geometry banks (element coordinates in Q8.24 metres,
  element mask, mode, side, phase trims, sound speed and aperture), a
  16-record queue released T_UFIX = 10,000 cycles after each window closes,
  and a level interrupt.

The ports, registers, record and targets are specified in
`doc/usbl_interface.rst`, and the carrier phase, association window, unwrap,
direction solve and limits in `doc/usbl_datapath.rst`. Software uses
`include/lv_usbl_regs.h`. The RTL file list is `rtl/lv_usbl_top.f`.
`make synth` and `make pnr` take it after `lv_top` (`make synth-top
TOP=lv_usbl_top` and `make pnr-top TOP=lv_usbl_top` take it alone), and
`make usbl-limits-study` runs the float64 study of its limits.

Every Levee-USBL top-level case (`top_usbl_*` in `make test`) runs through
`lv_usbl_top`, compares every record bit for bit with the model and every
operation of the direction solve at the engine, and checks that every record
leaves exactly T_UFIX after its close. The model adds a plane-wave source on a
compact array with cable delays and phase trims, the CORDIC and the unwrap bit
for bit, the direction program stepped through softfloatpy, and a NumPy
float64 reference of the same algorithm on the same samples.

### Levee-USBL measured results

The test arrays are a six-element 3D array of 0.3 m aperture and a five-element
planar array of 10 to 20 cm. The figures of `make test` come from the
clean-clone run of `.ci/run` given under Using the repository. The figures of
`make test-long` were measured before the direction solve gained its
refinement passes and have not been measured again since (see Known issues).

| figure | value | target | make target |
| --- | --- | --- | --- |
| noise-free band-limited 63-chip pings, 16 of the 64 fractional delays of each full sweep, directions up to 60 degrees off the axis, 3D and planar array at 18, 25 and 32 kHz | no wrong integer; F within 0.000020, 0.000020 and 0.00036 cycle of the truth on the 3D array and 0.000018, 0.000017 and 0.00035 cycle on the planar one; u within 0.00022, 0.00028 and 0.0039 degree (3D) and 0.00041, 0.00060 and 0.011 degree (planar) | no wrong integer, 0.001 cycle, 0.05 degree | `make test` (top_usbl_sweep_3d_18k_16of64 and the five others) |
| the same over all 64 fractional delays, 3D array at 18, 25 and 32 kHz, before the refinement passes | no wrong integer; F within 0.000024, 0.000022 and 0.00038 cycle of the truth; u within 0.00037, 0.00037 and 0.0049 degree | no wrong integer, 0.001 cycle, 0.05 degree | `make test-long` (top_usbl_sweep_3d_18k, _25k, _32k) |
| the same on the planar array, before the refinement passes | no wrong integer; F within 0.000022, 0.000021 and 0.00038 cycle; u within 0.0007, 0.0005 and 0.018 degree | no wrong integer, 0.001 cycle, 0.05 degree | `make test-long` (top_usbl_sweep_planar_18k, _25k, _32k) |
| a flat 3D array (flatness 2**-17) at 25 kHz, four pings | no wrong integer; F within 0.000018 cycle; u within 0.012 degree of the truth | no wrong integer, 0.001 cycle, 0.05 degree | `make test` (top_usbl_flat_3d) |
| rms direction error at 0 dB per-sample SNR, against the float64 model on the same samples | 0.0853 degree against 0.0848, ratio 1.006 | ratio 1.25 | `make test` (top_usbl_snr_0db) |
| integer slips at -10.75 dB, where the float64 model slips about 1 % of elements, 16 of 64 pings | 0 of 80 elements, the float64 model 1 | no more than the model | `make test` (top_usbl_snr_slip_16of64) |
| the same, all 64 pings, before the refinement passes | 4 of 320 elements, the float64 model 4 | no more than the model | `make test-long` (top_usbl_snr_slip) |
| a one-cycle slip forced on each element of a redundant array | every record flagged RESIDUAL | flagged | `make test` (top_usbl_slip_each) |
| slip on the apex of the review's apex array (leverage 1) | VALID with no flag, 71.5 degrees off, as specified, bit-exact with the model | specified as unflagged | `make test` (top_usbl_apex) |
| coplanar 3D sets at three tilts, a collinear planar set | SINGULAR | SINGULAR | `make test` (top_usbl_coplanar_0, _35, _70, top_usbl_collinear_planar) |
| endfire source on a 0.5 m array, the true sound speed 1 % below the register | every element in the window, 16 of 16 records VALID | every element taken | `make test` (top_usbl_endfire) |
| hard-switched 63-chip pings at 18 kHz | F off by up to 0.0044 cycle; rms direction 0.0621 against 0.0620 degree in the float64 model | against the float64 model | `make test` (top_usbl_switched_18k) |
| echo 10 dB stronger and 8 ms later, 63 chips | the echo is reported, by the block and the float64 model alike | against the float64 model | `make test` (top_usbl_echo_63) |
| echo 10 dB stronger and 8 ms later, 255 chips, before the refinement passes | the direct path, u within 0.00011 degree | against the float64 model | `make test-long` (top_usbl_echo_255) |
| one noise-free 511-chip ping, before the refinement passes | record bit-exact | bit-exact | `make test-long` (top_usbl_ping_511) |
| eight overlapping 511-chip codes at 192 kS/s, before the refinement passes | no frame late, every ping reported | the same | `make test-long` (top_usbl_realrate_8x511) |
| interrupt causes QUEUE, STALE and GAP and the irq port behind a stalled sink | as the interface specification gives them | as specified | `make test` (top_usbl_irq) |
| close of a window to the first beat of its record | 10,000 cycles for every record, good, failed or aborted, in close and abort bursts | constant, at most 10,000 | `make test` (latency check of every top_usbl case) |
| direction solve latency T_DIR | 878 cycles, constant (ABORTED 16) | at most 1,000 | `make unit-dir-program`, `make formal` (direction) |
| direction program against a float64 solve of the same inputs, random noise-free arrays over flatness 2**-20 to 1, both modes, the reference element in and out of the mask | every VALID direction within 0.0020 degree (3D 0.0016 and 0.0019, planar 0.0008 and 0.0020 degree, reference in and out); 3,737 checks passed; SINGULAR the same in six orientations for 400 of 400 sets | 0.05 degree | `make unit-dir-program` |
| direction solve RTL against the model, engine write by write | 101 of 101 jobs | all | `make unit-dir` |
| CORDIC against an exact atan2 of the same inputs, 120,335 vectors | 1.008 LSB worst | 2 LSB | `make unit-cordic` |
| the same bench in the four-state simulator | 0 of 120,335 results differ from Verilator's | the same as Verilator | `make unit-cordic-4state` |
| constant T_DIR, records neither lost nor duplicated at the record queue, unwrap jobs once and in order, detector windows in the phase build | 8 tasks passed: 5 proved unbounded by k-induction (k = 3 to 10), the release of records by BMC to depth 32, 2 cover tasks (table in `formal/README.rst`) | proved | `make formal` |
| the same properties as concurrent assertions in the four-state simulator, 80,000 cycles with two seeds | no assertion failure | none | `make prop-sim` |
| line and branch coverage of the Levee-USBL-only RTL and the phase-build blocks, every file judged | 99.6 % of 995 lines and 99.6 % of 983 branches, the lowest file lv_usbl_dir at 93.4 % and 94.7 %; the phase-build blocks of lv_detect and lv_assoc 100 % of 65 lines and 93 branches | 90 % on every file | `make coverage` |
| cover points of the Levee-USBL checkers | 53 of 54 hit, 1 excluded with its reason (see Known issues) | all | `make coverage` |
| mutants of the companion's units (16 rows: lv_cordic, lv_usbl_unwrap, lv_usbl_dir, lv_usbl_regs, lv_regs_core, lv_fpe_seq and the phase-build lines of lv_detect and lv_assoc) | 16 of 16 killed, each by the test its row names | all | `make mutants` |
| limits: Doppler, a sidelobe on the direct peak, hard-switched pings, near sources, a slip on an element of leverage 1 | tables in the datapath specification (Limits) | stated | `make usbl-limits-study` |
| layout of each unit of `lv_usbl_top` at full size, slow and fast corners, with the memory macros derated to each corner | all ten units, the detector and the association unit in their phase builds and the CORDIC as a block of the detector, laid out on the current RTL in the same run of `make pnr` as `lv_top`: every net routed, 0 DRC violations, worst setup +70.0 ps (lv_fpe, slow corner), worst hold +4.7 ps (lv_usbl_unwrap, fast corner); tables in `syn/README.rst` | every net routed, no DRC violation, no negative slack | `make pnr` (pnr-top, pnr-check) |
| routed unit netlists against the RTL | all ten units proved equivalent to the current RTL in the same run, each inside `lv_usbl_top`, with the detector and the association unit taken whole in every proof | proved | `make pnr` (pnr-equivalence) |
| one Levee-USBL ping through the `lv_usbl_top` netlist of the current RTL in the four-state simulator (usbl_ping_3d, 2,358,659 cycles) | record bit-exact, offered 10,000 cycles after its close; every check passed but the engine trace, which the netlist does not give | bit-exact | `make netlist-test` (netlist-test-lv_usbl_top) |
| the `lv_usbl_top` netlist from unknown state | every control output known one cycle into reset and for 200 cycles after it | known | `make netlist-reset` (netlist-reset-lv_usbl_top) |
| synthesis of `lv_usbl_top`, full size, ASAP7 slow corner at 450 MHz, memory macros derated | 199,055 cells, 91,678.8 um2; worst slack +14.0 ps in the netlist, +252.7 ps by the layout estimate | no negative slack | `make synth` (synth-top) |
| synthesis of `lv_top` with the shared units as they are now, memory macros derated | 187,881 cells (0.61 % above the 186,739 of release 1.0), 89,775.9 um2; worst slack +166.3 ps in the netlist, +254.8 ps by the layout estimate | no negative slack | `make synth` |
| `lv_solve` with the shared sequencer against the `lv_solve` of release 1.0 | sequentially equivalent, cycle by cycle at every output, in 47 s | proved | `make solve-equivalence` |

## Known issues

Checks that fail on a known weakness stay in the suite. Each line of
`dv/tests/known_issues.txt` excuses one named check of one test, and every
other check of that test still fails the run.

- A hard-switched ping whose chip edges fall away from a carrier peak or zero
  crossing, on a carrier that is a multiple of 3 kHz, is timed up to several
  microseconds late (3.55 us at 18 kHz, top_carrier_18k), in the model as in
  the block. Such a ping lies outside the input assumption. No DDC filter can
  remove the error, because the ping's mirror image lies in band.
- An echo 10 dB stronger and 8 ms later is reported instead of the direct path
  with 63- and 127-chip codes (top_multipath, top_multipath_127), and with a
  511-chip code the direct path is reported 4.978 us late by the block,
  bit-exact with the model (top_multipath_511, `make test-long`). The echo's
  correlation sidelobe lies on the direct peak. With the echo's carrier turned
  by 90 degrees, a phase picked for the purpose, the 63-chip direct path is
  reported within 0.247 us (top_multipath_direct). Over 16 echo phases and
  lags within half a chip of 8 ms, no code length meets the target in the
  float64 model (`make multipath-study`). The echo is reported in 22 % of the
  63-chip and 34 % of the 127-chip arrivals, and a direct path, where
  reported, is off by up to 8.9, 29.7, 5.5 and 18.4 us at 63, 127, 255 and 511
  chips. top_multipath_255 passes only because its echo lies exactly 48 chips
  behind. These misses are the float64 model's own, so the first-path
  algorithm is at fault, not the target.
- Overlapping pings of equal level bias each other through cross-correlation:
  7.1 us with two 63-chip beacons (top_two_beacons), 11.8 us with eight
  511-chip beacons (top_realrate_8x511), and 17.0 us with eight 63-chip
  pings closing together, against the 15 us bound of those cases
  (top_close_burst, top_abort_burst). The narrower DDC filter that made the
  timing hold at every carrier raised these figures (from 5.5 and 8.4 us) and
  the 0 dB rms error (from 1.47 to 1.76 us).
- Measured from the handshake of the frame that closes a window, a record
  leaves 20,548 to 20,563 cycles later at 192 kS/s with codes of up to 64
  chips (20,556 in top_latency_real, the range over the 16 positions of the
  detector's update slot), more with longer codes (interface specification,
  Latency), above 20,000, and 22,241 (63 chips) to 36,548 cycles (511 chips)
  later under input backpressure, because T_FIX counts from the close in
  association. While the sink stalls and the job queue is full, a close waits
  for room without bound.
- Hydrophone sets flatter than the SINGULAR threshold (flatness 2**-19, an
  out-of-plane spread below 1/724 of the extent) are not solved. In make
  solver-check that is 571 of 20,000 fields (285 with five arrivals), 446 of
  them with 4 m of height spread or less, most across 500 m to 1 km, which the
  solver placed within 7 mm of float64 before the rule. The solved geometry,
  where a fix is guaranteed, starts at flatness 2**-17, so fields between the
  two may be flagged or not. The other 1,482 fields there were solved within
  5 mm as they are.
- At a double root the rounding of the range start's discriminant can exceed
  its slack, so a correct fix can carry NEG_RADICAND. In `make solver-check`
  one rotated field in the band (field 11136, flatness 2**-17.8), which takes
  the range start because its fourth pivot is below 2**-17 of its rounding
  scale, is 0.045 mm from float64 with NEG_RADICAND (discriminant -539.9
  against a slack of 538.8).
- The range start chooses its root by the linear residual along its line,
  which depends on where binary32 places the first step on that line. A
  review of that choice, in a binary32 model that does not follow the
  program's operations, found band fields whose start lay nearer the mirror
  root and whose fix was metres off with no status bit. Replayed through the
  operation list, its case is 0.015 mm from float64 (band_mirror_root in
  unit_solve), and 2,000 fields of its kind gave no such fix, but the
  mechanism is not ruled out. A choice by the TDOA cost at both roots needs
  schedule room that T_SOLVE of at most 2,400 cycles does not leave.
- That every exactly coplanar or collinear set is SINGULAR rests on the
  roundings that occur in the geometry test (14u at most in an adversarial
  search), not on its worst-case bound (79u for eight hydrophones), which lies
  above the threshold of 32u.
- Targets near the surface on which a five-arrival solve is singular carry
  AMBIGUOUS, which leaves VALID set. The reported fix may then be the wrong
  root, metres to hundreds of metres off. In make solver-check 105 of the
  20,000 fixes carry it, all within 5 mm of float64, and 7 rotated copies
  inside the solved geometry carry it 4.3 to 14.8 m off.
- The record holds the fix as binary32 coordinates from the origin of the
  hydrophone coordinates, and their spacing is 7.8 mm from 65,536 m on, so the
  solver specification limits the 5 mm target to fixes within 2**14 m
  (16,384 m) of that origin, where the two roundings of the reference's
  coordinates and of their sum with the fix add up to 3.4 mm. A field placed farther out gets fixes up to half
  that spacing off with no status bit. A probe outside the make targets moved
  40 random fields by 100 km and by 400 km and found 14 and 38 fixes beyond
  5 mm (7.8 and 34.5 mm worst), none flagged.
- On the synthesized netlist, `make netlist-test` runs one short ping
  (top_netlist_ping) and passes, and top_regs_map passes too. The engine
  trace is not compared there, because the engine's write-backs lie inside a
  unit of the netlist. top_ping_63 has not been run to its end on the
  netlist, and the netlist build in Verilator did not finish.
- The layout covers each unit alone. The wires between units and the skew
  between their clock trees are not timed, because the top level is not laid
  out, and the equivalence proof of the whole top level ran out of its budget,
  so each unit is proved inside the top level with the other units compared
  at their ports.
- The equivalence checker takes none of the synthesis stages that each proof
  names as hints, so every routed unit is proved without them. The proof of
  `lv_usbl_unwrap` inside `lv_usbl_top` then needs four threads: on two it
  ended without an answer at its 1,800 s budget, which `make pnr` fails.
- The cases of `make test-long` (see Where each test runs) run in the plain
  build, so their coverage is not counted, and codes longer than 63 chips
  reach the top level of either block only there.
- The proofs cut parts of the datapath (the detector's CFAR decision and
  divider, the engine's outputs, the links in front of the DDC and the
  correlator), as `formal/README.rst` lists, and prove no liveness. No formal
  cover run reaches a solved record, an armed detector or a full fix queue;
  simulation cover points count those instead.
- Levee-USBL with a 63-chip code reports the echo 10 dB stronger and 8 ms
  later instead of the direct path (top_usbl_echo_63), as Levee-TDOA does, and
  the float64 model does the same. An echo from another direction can slip
  integers at 63 chips and 32 kHz in the float64 model (`make
  usbl-limits-study`).
- A hard-switched ping turns the Levee-USBL phase by up to 0.003 turn at
  18 kHz, so F is off by up to 0.0044 cycle (top_usbl_switched_18k), above the
  0.001 cycle of a band-limited ping. Such a ping lies outside the input
  assumption of the Levee-USBL interface specification.
- On an array thinner than the interface specification's test arrays (the
  smallest eigenvalue of its centred moment matrix below a quarter of the
  wavelength squared), a VALID direction carries no flag but can miss the
  0.05 degree target against the true direction, because the front end's F
  error is magnified by about the wavelength over the square root of that
  eigenvalue (datapath specification, Limits). The direction stays within
  0.05 degree of a float64 solve of the same F at every flatness. For a
  10 cm square with one corner 0.55 mm out of plane (flatness 2**-17) at
  32 kHz, 0.0004 cycle of F error on one element moves the float64 direction
  1.0 degree. No status bit flags such an array.
- A bank whose reference element does not take part and lies far from the
  array is SINGULAR up to a larger flatness, because the flatness test adds
  the reference's squared distance to its scale: about 2**-11.5 for a small
  array with the reference 1.9 m away.
- A one-cycle slip on an element that alone spans one direction of the array
  (leverage 1) is not flagged by the residual test and moves the direction to
  a mirror image (top_usbl_apex, 71.5 degrees). Only arrays that stay
  solvable with any one element removed are promised a flag.
- Levee-USBL is not yet released, and its VERSION register reads 0.1. Two
  items stand open. The cases of `make test-long` on `lv_usbl_top` were
  measured before the direction solve gained its refinement passes and have
  not been run since. The VERSION change to 1.0 alters `lv_usbl_regs`, so its
  layout, its proof and the netlist runs of `lv_usbl_top` follow it.
- The record queue of Levee-USBL is proved free of loss and duplication
  without bound, but the release of records only by BMC to 32 cycles from
  reset, and `lv_prop_record` checks it in simulation beyond that. It is not
  proved that a record without LATE reaches the queue 12 cycles before its
  release cycle, nor anything of `lv_assoc` in either build (no Levee-TDOA
  proof covers it). The queue compares cycle counts as signed 32-bit
  differences, so a record that waited upstream more than 2**31 cycles (4.8 s)
  past its release cycle would be held for up to 2**31 more.
- One Levee-USBL cover point is excluded,
  `lv_usbl_regs_checker.c_record_held_by_sink` (the last beat of one record
  leaving in the cycle before the next record's release), because no case
  reaches it. No case resets the block with a job inside the unwrap or the
  direction solve, because the model's timeline expects every record of a
  segment to leave before its reset.
- top_usbl_snr_slip_16of64 sees one slip of the float64 model in 80 elements
  (the block none), a thin statistic for the slip target, which
  top_usbl_snr_slip in `make test-long` measures over 320 elements.
- When the reference element of a ping does not take part, its coordinates
  can lie up to 2 m from an element that does, and that difference is rounded
  when it is converted to binary32.
- The 0.25 us of the datapath specification (Arrival accuracy) holds for
  pings shaped flat to 12 kHz, on which the bias table was measured. Pings
  that the interface specification admits but that roll off inside the DDC
  filter's band are timed with a bias of their own shape. A model of the
  documented algorithm timed chips through a Gaussian of 10 to 28 input
  samples standard deviation up to 0.60 to 1.03 us from the truth, within the
  2 us of the requirements, in a probe outside the make targets.
- Codes whose cross-correlation passes the energy gate break the promise of
  one record per ping (interface specification, Fix records). Eight 9-chip
  codes at GATE_SHIFT 1 gave ten records for eight pings in a probe outside
  the make targets, some of them VALID fixes from arrivals of several pings. A
  ping of 96 or more equal chips gives no record at the reset GATE_SHIFT and
  CFAR_ALPHA, because its correlation ramps up too slowly to cross the
  detection rule once the gate passes it: in probes outside the make targets
  the block gave none for 96 and 127 chips, and a model of the documented
  algorithm none for 96, 127, 255 and 511. No status bit flags either case. A
  W_DET below 64 can close a detection window before the correlation peak of a
  short code and report a VALID fix from an early arrival.
- A code whose correlation has a peak ahead of the main peak within 12 dB of
  it can be timed whole chips early, outside the 2 us of the requirements,
  because first-path selection takes that peak (datapath specification,
  Arrival accuracy). No status bit flags it. In a probe outside the make
  targets, the 8-chip code 0x000000C8 gave every arrival 999.8 to 1,000.3 us
  early in VALID records, the peak 6 chips ahead, bit for bit with a model of
  the documented algorithm; Levee-USBL gave its reference arrival tag as
  early.
- An arrival that waits behind a close while the sink stalls and the job
  queue is full is taken as current after 16 disables of its code or 16 rises
  of RUN during the wait, because the enable count and the epoch are 4 bits,
  and it can then open a second window for its ping (datapath specification,
  Association).
- With fewer than eight channels, as at the proof size, a run start on a
  frame without a channel-sample is carried by the next channel-sample, so
  the gap interval ends up to 8 - N_CH frames late and a ping that begins
  there also carries GAP, and run starts between two channel-samples that
  together span 2**47 samples or more can wrap the index under an open
  window (datapath specification, Decimating filter). Neither can happen at
  full size.
- Continuous integration misses its aim. Two runs of `.ci/run` on an
  otherwise idle 8-core machine took 31 and 43 minutes (see Using the
  repository), above the requirements' aim of 30 minutes, and the slower one
  above the 40 minutes on 8 cores that a release allows. The run with its
  jobs held to 4 cores, which a release allows 80 minutes, has not been
  measured.
  About 70 top-level cases of 100 to 700 s each share the time, most of it
  in the coverage build and in fields where most frames pass while an
  association window waits. A second attempt that ran 49 more top-level
  cases in the plain build took 1,709 s for test but left ten cover points
  unhit, because the tests that kept coverage did not reach them, and was
  taken back.
