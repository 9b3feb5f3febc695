# Levee-TDOA

Levee-TDOA is an eight-hydrophone, eight-code acoustic positioning engine in
SystemVerilog. It takes 24-bit sample frames from a synchronized hydrophone
field, finds the first arrival of each BPSK beacon code on every channel,
associates the arrivals of a ping into time differences and solves for the
beacon position in binary32 arithmetic with a constant latency. It runs on one
450 MHz clock, and ASAP7 is the reference technology.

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
- A DDC with a shared 32-bit NCO and a 63-tap decimating filter to 24 kS/s
  complex baseband at 24 bits, one channel decimating per frame.
- A BPSK matched filter for eight codes of up to 511 chips, one delay-line
  read a cycle into 16 add/subtract lanes and an energy lane.
- CFAR detection with an absolute floor and an energy gate, first-path
  selection within 12 dB of the window maximum, parabolic interpolation to
  12 fractional bits with a generated bias correction.
- Association of each code's arrivals into TDOAs and range differences, with
  gap detection over the ping's extent and two geometry banks.
- A constant-latency solve on a microcoded binary32 engine: Chan's two-step
  weighted least squares, then four Gauss-Newton iterations with compensated
  final residuals.
- APB4 registers, a 16-record fix queue released at a fixed latency after each
  window closes, and a level interrupt.

The ports, registers and record layout are specified in
`doc/interface.rst`, the arithmetic of every stage in `doc/datapath.rst` and
the solver program in `doc/solver.rst`. Software uses
`include/lv_tdoa_regs.h`.

## Using the repository

```
make lint       # Verilator -Wall and slang at full and proof size
make elab       # synthesis read of the whole design: latches, loops, drivers
make test       # unit testbenches and top-level cases against the model
make formal     # SymbiYosys proofs at the proof parameters
make coverage   # the same tests with line and branch coverage of the RTL
make mutants    # planted faults in the units with their own testbenches
make test-long  # top-level cases that take tens of minutes
make synth      # synthesis and timing at the ASAP7 slow corner
```

`bash .ci/run` installs the Python packages it needs and runs lint, elab,
formal, test, coverage and mutants. The RTL file list is `rtl/lv_top.f`, and the
simulation models of the ASAP7 memory macros are listed in
`rtl/sim/macros.f`. The tools that run each step, and their versions, are
listed in `tools/README.rst`, and the timing constraints are in `syn/`.

The top-level tests replay stimulus and expected records written by the
Python reference model in `dv/model` from case definitions in
`dv/tests/cases`. The model is bit-exact for the fixed-point front end, steps
the solver's operation list through softfloatpy and carries a NumPy float64
reference for accuracy.

## Measured results

Each figure names the make target that measured it. The test names are those
printed by `make test`.

| figure | value | target | make target |
| --- | --- | --- | --- |
| absolute arrival error, noise-free 63-chip pings over 64 fractional delays | 0.946 us worst | 2 us | `make test` (top_sweep_63) |
| absolute arrival error, one noise-free 511-chip ping | 0.212 us worst | 2 us | `make test-long` (top_ping_511) |
| rms arrival error at 0 dB per-sample SNR, 24 pings, against the float64 front end | 1.473 us against 1.469 us, ratio 1.002 | ratio 1.25 | `make test` (top_snr_0db) |
| fix against the float64 Chan-plus-Taylor solve | 0.009 mm worst | 5 mm | `make test` |
| fix records equal to the model, bit for bit | every record of every case | all | `make test` |
| close of a window to the first beat of its record | 20,000 cycles for every record, also in close and abort bursts | constant, at most 20,000 | `make test` (top_close_burst, top_abort_burst) |
| frames late at 192 kS/s with eight overlapping 511-chip codes | 0 of 53,615, every ping reported | 0 | `make test-long` (top_realrate_8x511) |
| binary32 operations equal to softfloatpy | 227,015 of 227,015 vectors | all | `make test` (unit_fpe) |
| solve latency T_SOLVE | 2,347 cycles, constant | at most 2,400 | `make test` (unit_solver_program) |
| correlator, one channel-sample at 511 chips | 2,045 cycles | at most 2,048 | `make test` (unit_corr) |
| detector, cycles per update | 16.0 | 32 | `make test` (unit_detect_full) |
| line and branch coverage of the RTL, generated tables excluded | 99.7 % of 4,054 lines, 99.8 % of 1,822 branches | 90 % | `make coverage` |
| mutants killed, units with their own testbenches | 13 of 13 run; 1 row proved equivalent, 1 waived, 1 does not build, 2 lines rewritten | all | `make mutants` |
| frames processed once per code in index order; one arrival per detector window, closed within its bound; solver done a fixed number of cycles after start; no fix lost or duplicated under backpressure | proved unbounded by k-induction (k = 3 to 16) at 2 channels, 2 codes, 8 taps | proved | `make formal` |
| synthesis, ASAP7 slow corner at 450 MHz | 182,941 cells, 89,314 um2; worst slack +36.1 ps by the layout estimate, -122.2 ps in the netlist | no negative slack | `make synth` |

## Known issues

Tests that fail on a known weakness stay in the suite and are listed in
`dv/tests/known_issues.txt`, so that they do not fail the run. Each of the
first four fails in the reference model as it does in the block, so the limit
lies in the algorithm as specified.

- Two or more beacons whose pings overlap at equal level bias each other's
  correlation peaks through cross-correlation. Two 63-chip beacons give up to
  5.5 us (top_two_beacons), eight 511-chip beacons at the real rate give up to
  8.4 us (top_realrate_8x511), against the 2 us bound.
- A 63-chip echo 10 dB stronger and 8 ms later overlaps the direct code and
  cancels part of its peak, which then falls more than 12 dB below the echo,
  so the echo is reported (top_multipath).
- Carriers at multiples of 3 kHz give noise-free arrival errors of 3.0 to
  4.7 us in the model, 3.55 us at 18 kHz in the block (top_carrier_18k). Twice
  the carrier is then a multiple of the chip rate.
- The bias correction table was generated for one code and one carrier. Across
  codes and carriers the model leaves 0.15 to 1.09 us, above the 1 us share of
  the budget in a few combinations.
- Some geometries with exactly five arrivals give fixes metres off without a
  status flag, or a false SINGULAR, in the assembler's accuracy check.
- The lower edge of the association window (an arrival timed exactly G samples
  before the anchor) cannot be reached at the top level and is covered only
  by the association unit test.
- top_ping_511, top_realrate_8x511 and top_commit_1km take 13 to 35 minutes
  each in the simulator and run only under `make test-long`, outside
  continuous integration.
- `make synth` fails. The netlist misses the clock by 119 ps in the detector
  (its power sums and interpolation divider) and by 122 ps in the engine (the
  square-root and FMA alignment steps), although the layout estimate meets it
  with 36 ps to spare. Long adder chains come out about 5 % slower in the
  netlist than in the estimate. The ingest, DDC, correlator, association,
  solver and register units meet it in both. Layout (`make pnr`) and the
  equivalence check of a routed netlist are not set up.
- Mutants in lv_ingest, lv_ddc, lv_regs and lv_solve are checked by a
  top-level case and are not yet in continuous integration. Of these, m05
  (LATE held under a full queue), m07 (a stale frame inside a run), m14 and m15
  (reset right after a complete frame) and m25 (the DDC at two channels)
  survive and need new tests. m20 in the solver is waived because the changed
  loop counter runs the same three passes.
- The proofs cut parts of the datapath (the detector's CFAR decision and
  divider, the engine's outputs, the links in front of the DDC and the
  correlator), as `formal/README.rst` lists, and prove no liveness. A cover
  run cannot reach a solved record, an armed detector or a full fix queue.
- The counters reflect an accepted frame about 200 to 300 cycles after its
  handshake, and the specification gives no latency for them.
- The close cycle of a job is taken from the design's own stamp at the job
  queue; the testbench does not yet measure it independently.
