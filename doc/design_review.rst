Design review record
====================

The plan of the block was reviewed twice before design work by reviewers who
had only the requirements and the plan. They worked concrete cases through it
and reported only faults that they could show with a failing case. Each row
below gives the case, its severity, the change made to the design and the
test or run that covers it. A test named here is part of ``make test``,
except those marked as long runs, which are part of ``make test-long``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The correlator tagged a peak one chip span minus one sample behind the newest sample, so the four taps of each chip sat off its centre and every absolute time read 4 input samples (20.8 us) late while the TDOAs still agreed.
     - high
     - The tag offset is ``(32*L - 4)`` input samples, and the model checks absolute times against the synthetic truth only.
     - ``top_sweep_63``, ``top_ping_63``
   * - R2
     - With an empty CFAR reference any nonzero sample crossed the threshold, so a 511-chip window opened on the ramp-in, closed before the peak and reported a partial-correlation lobe tens of milliseconds early.
     - high
     - An absolute floor, a detection window of ``4L + W_DET`` samples, a holdoff of ``4*L_max + W_DET`` by default, and association bounds widened to match. The energy gate of the second review also rejects ramp-in lobes.
     - ``top_ping_63``, ``top_ping_511`` (long run); ``top_two_beacons`` covers the 133 to 251 sample offsets and misses 2 us (a known issue)
   * - R3
     - All channels decimated on the same frame, so the DDC held a burst of eight channel-samples while the correlator needed 2,048 cycles for each, and the input stalled for five frame periods at the real rate.
     - high
     - Channel ch decimates on frames whose index is ch mod 8, so one channel-sample leaves per frame.
     - ``top_realrate_8x511`` (long run): no frame late, every ping reported
   * - R4
     - A commit that waited for a cycle with no open window never applied under two interleaved beacons, and a queued job could be solved with a mix of old and new geometry.
     - high
     - Two active geometry banks. Each window takes the current bank when it opens and keeps it through its solve.
     - ``top_commit_overlap``
   * - R5
     - Windows open when RUN fell survived the pause, and the delay lines kept samples from before it, so a stale half ping gave a late VALID fix and duplicate records.
     - high
     - A run epoch travels with the data, the first frame after RUN rises starts a new run, and stale or disabled detector and window state is dropped.
     - ``top_run_toggle``, ``top_code_disable``
   * - R6
     - GAP was set only by discontinuities seen while the window was open, so a gap in the nearest channel's code before the first arrival, or in the farthest channel's code after the window, gave a VALID fix.
     - high
     - GAP is set by any discontinuity that overlaps the ping's extent, with marker times and tags on one time base.
     - association unit test (GAP from the last discontinuity and from a marker), ``top_gap_near``, ``top_gap_far``
   * - R7
     - Eight windows closing together, followed by eight aborts, put sixteen full solves inside one T_FIX, so records left LATE and the job queue stalled the input.
     - high
     - ABORTED jobs are not solved and take a few cycles. The job queue is 16 deep.
     - ``top_close_burst``, ``top_abort_burst``
   * - R8
     - In a 1 km field with 2 m of height spread, plain binary32 residuals give 4 to 13 mm of vertical error.
     - high
     - The last Taylor iteration forms compensated residuals from exactly loaded coordinates and range differences.
     - solver accuracy over fields with 2 to 200 m of height spread in ``unit_solver_program``
   * - R9
     - The operation count gave a solve of about 2,370 cycles against a budget of 2,300.
     - medium
     - T_SOLVE is at most 2,400 cycles, absent channels are copies of the reference, and divide and square root issue beside the FMA.
     - T_SOLVE of 2,347 cycles, printed by the assembler and asserted by the solver checker in every top-level case
   * - R10
     - An 18-bit baseband with a fixed scale cannot hold a 24-bit input, and a 0 dB ping over a 10 LSB noise floor rounds to zero.
     - medium
     - Superseded by S4: the baseband is 24 bits wide with a static output shift.
     - ``top_snr_0db``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Two 511-chip beacons at equal level, the second starting 40 ms after the first. The first beacon's opening chip gives the second code's correlator a lobe far above the noise while the CFAR history still holds noise, so the second detector opens, closes before its own peak and holds off across it.
     - high
     - The correlator also sums the signal energy over each code's span. A window opens only when the power reaches ``4L * energy / 2**GATE_SHIFT`` as well as the CFAR threshold and floor.
     - detector unit test (gate decides); ``top_two_beacons`` reports every ping, but its arrival times miss 2 us (a known issue)
   * - S2
     - After a reset in mid-ping the epoch counter restarts at the same value, so detector RAM entries from before the reset matched the new epoch and continued their windows.
     - high
     - One valid flop per detector, cleared by reset, by RUN rising and by disabling its code. Without it the RAM entry counts as fresh.
     - detector unit test (reset and epoch cases), ``top_reset_mid``
   * - S3
     - A gap of 140,000 frames inside a ping with a 128,000-sample window was marked only on the frame after it, which lay outside the ping's extent, so the fix stayed VALID.
     - high
     - Each discontinuity carries the interval from the last accepted index to the new one, and GAP is set when the interval overlaps the extent.
     - association unit test (interval overlap), ``top_gap_near``, ``top_gap_far``
   * - S4
     - With an 18-bit baseband, a shift that keeps a 16 LSB noise floor above zero clips a full-scale ping by 30 dB, and the clipped chips no longer carry sub-sample timing.
     - high
     - The DDC output, delay lines, accumulators and power are widened to 24-bit I and Q, with two delay-line macros per channel.
     - ``top_full_scale``, ``top_snr_0db``
   * - S5
     - A field symmetric about the reference's x makes theta_x exactly zero in Chan step 1, and the reciprocal in step 2 turns the whole solve into NaN with VALID set.
     - high
     - Theta values below a fixed magnitude are raised to it with their sign before the reciprocal, and a position that is not finite clears VALID and sets NONFINITE.
     - symmetric-field solve in ``unit_solver_program``
   * - S6
     - After a long gap, each detector window left open across it closed separately and opened its own association window, giving up to eight FEW records for one ping and more solves than T_FIX allows.
     - high
     - A discontinuity ends every open detector window and holdoff at the next update, and progress markers hold back the time until every channel has been updated after the gap.
     - detector unit test (cut window, held marker), ``top_gap_near``, ``top_gap_far``

Solver review
-------------

The changed solver plan (range start for five arrivals, the SINGULAR rule and
the cycle budget) was reviewed by a reviewer who had only the requirements and
that plan. The ids below belong to that review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - A 1 km field with 2 m of height spread has a vertical dilution of about 370 with five arrivals, so the plain binary32 iterations leave the fix centimetres off, and the single last step from there kept an error quadratic in the step.
     - high
     - The last iteration already forms compensated residuals from exact inputs. Its expanded residuals now feed a second solve with the same adjugate, which removes the quadratic error. T_SOLVE stays within 2,400 (2,396 after the geometry rule review). The fixes that still miss are listed under Accuracy in the solver specification.
     - ``make solver-check``, ``unit_solver_program``
   * - V2
     - A fourth step-1 pivot of exactly 0 (a ring of hydrophones with the target at its centre, or about 2 in 10,000 five-arrival targets) turned theta and the whole range start into NaN.
     - high
     - The fourth pivot is floored at ``EPS A_33 + EPS**2``. Theta then stays finite and on the line that the range start follows.
     - ``ring_centre`` in ``unit_solve``, ``make solver-check``
   * - V3
     - An ambiguity test on the ratio of the two root distances fired near every double root, where both candidates lead to the same fix, and flagged about 1 % of flat five-arrival fixes.
     - high
     - Ambiguity is declared only when both roots are admissible, lie at least 1 m apart and the residual along the line hardly changes (``B <= EPS MARGIN_ABS A_33``).
     - ``near_singular_*`` in ``unit_solve``, ``make solver-check`` (status count)
   * - V4
     - The SINGULAR test compares each pivot with its own diagonal, so it depends on the frame. A tilted field with 2 m of height spread is flagged in a few per cent of cases, and a horizontal field with 2 cm of spread is never flagged.
     - medium
     - None in this revision. A test against the trace of N was tried, but in binary32 the third pivot of a tilted coplanar 1 km field is rounding noise of about 0.1 m2, the same size as the pivot of an in-scope 2 m field, so no threshold separates the two. The per-diagonal test with EPS = 2**-18 still flags every exactly coplanar or collinear set. The limit is listed as a known issue.
     - ``flat_coplanar``, ``tilted_coplanar``, ``collinear`` in ``unit_solve``, ``top_coplanar``
   * - V5
     - A target on the reference hydrophone gives theta = 0, a 0/0 root and ``p/|p|`` = 0/0 in the iterations. A NaN root passed the negative-range test as admissible.
     - medium
     - A root is admissible only when ``0 <= r`` holds, which is false for NaN, the sign of a zero b is taken as positive, and ``EPS**2`` is added to ``|p|^2`` of the reference range in every iteration.
     - ``target_on_hydrophone`` in ``unit_solve``
   * - V6
     - The second solve of V1 costs cycles on top of the range start, and the plan did not say how the close processing is spent when eight windows close at once.
     - medium
     - T_SOLVE is 2,396 (2,398 before the geometry rule review), inside the 2,400 of the plan. Eight solves and eight aborted records take 19,296 cycles, which leaves 704 cycles of T_FIX for the delay from the first close to its job.
     - ``top_close_burst``, ``top_abort_burst``
   * - V7
     - The requirements report the Chan fix when Taylor diverges, but the plan reported the range start in that case.
     - low
     - The range start is Chan's closed form for as many equations as unknowns, and the specification names the Chan fix as the start that the iterations used, which is what DIVERGED reports.
     - solver specification, Chan step 2

Front-end change review
-----------------------

The change that made the timing use case hold at every carrier (the ping
assumption, the DDC filter and the bias table) was reviewed by one reviewer
who had the requirements and the change plan. The plan proposed a Gaussian
filter of 2.8 kHz standard deviation, and FE3 and FE4 led to the filter in
the datapath specification instead.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FE1
     - A hard-switched 63-chip ping with chip edges at a carrier phase of 45 degrees misses 2 us on every carrier of the 3 kHz grid (4.8 us at 18 kHz, 3.2 us at 30 kHz) and near it (3.7 us at 18.01 kHz), not only at 18 kHz.
     - high
     - The interface specification states that a hard-switched beacon must switch within 4 degrees of a carrier peak or zero crossing, measured over the grid carriers. Hard-switched cases that miss stay in the suite as known issues with their figures.
     - ``make bias-study`` (edge phase sweep), ``top_sweep_switched_24k`` (edges at the carrier peaks), ``top_carrier_18k`` (known issue)
   * - FE2
     - The band limit was stated for the received signal. A hard-switched ping band-passed at the receiver to the carrier plus or minus 18 kHz meets it and still gives 4.5 us at 18 kHz, because the image lies inside the band.
     - high
     - The assumption is a property of the transmitted ping: chips shaped by a real linear-phase low-pass before they are mixed up to the carrier, or hard-switched within the edge tolerance of FE1.
     - ``top_sweep_18k`` to ``top_sweep_32k``, ``top_sweep_22k7``, ``top_sweep_127``, ``top_sweep_255`` (long run), ``top_ping_511_18k`` (long run)
   * - FE3
     - The Gaussian filter halves the peak's relative curvature, so an echo 10 dB stronger and 8 ms later moves the direct-path time about twice as far (Gold 511: 2.4 to 4.8 us).
     - medium
     - A filter trade in the float64 model chose a Kaiser-windowed sinc cut off at 5.6 kHz, at least 60 dB down from 12 kHz, which loses less under the echo (511 chips: 4.98 us against 6.66 us for the Gaussian). Each multipath case reports the direct path or is listed with its figure. The datapath specification gives the share of pings with the direct path reported and its worst error at every code length, over echo phases and lags, and no code length holds over all of them.
     - ``make bias-study`` (filter trade), ``top_multipath_127``, ``top_multipath_255``, ``top_multipath_511`` (long run)
   * - FE4
     - The plan gave only the loss of processing gain. At 0 dB per-sample SNR the rms arrival error rises with a narrower filter, by a factor of 1.28 for the Gaussian.
     - low
     - The datapath specification gives the 0 dB figure of the chosen filter, the Gaussian and the previous filter.
     - ``make bias-study`` (0 dB column), ``top_snr_0db``

Geometry rule review
--------------------

The change that made SINGULAR a property of the hydrophone set alone (the
flatness test on the centred moment matrix) and added the AMBIGUOUS status bit
was reviewed by one reviewer who had the requirements and the change plan.
The plan proposed FLAT = 2**-20 with the solved geometry at 2**-18 and a 2 mm
root-separation test, and G2 to G4 changed both.
G8 was found later by ``make solver-check`` in the rotated frame, and its fix
changed the range-start decision. That change was reviewed by one reviewer
who had the requirements and the change plan, with rows G9 to G12 as the
result. The reviewer's cases came from a binary32 model written from the plan,
which does not follow the program's operations, so each was replayed through
the operation list before it was acted on.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - A field translated far from the origin gets a fix whose absolute binary32 coordinates are rounded by up to 27 mm (31.25 mm spacing from 262,144 m). A target at (300123.4567, 250456.7891, -40.1234) m is reported 14.3 mm from float64 with VALID and no status bit.
     - high
     - The solver specification states that the 5 mm target applies to fixes whose absolute coordinates stay below 2**15 m, where the record's rounding adds at most 1.7 mm. No status bit was added, because the rounding belongs to the record format and not to the solve. Translated test fields stay inside that range.
     - ``make solver-check`` (translated and rotated copies of every field)
   * - G2
     - The plan's own aligned worst case of the test's rounding (about 7m u t, 56u for eight hydrophones) exceeded FLAT = 16u, so an exactly coplanar set could pass and an in-scope set could be flagged. A search over coplanar lattice sets with the reference at the far edge reached a computed flatness of 14u.
     - medium
     - FLAT is 2**-19 (32u) and the solved geometry starts at 2**-17 (128u). The first-order bound of the computed flatness, (9m + 7) u or 79u for eight hydrophones, keeps every in-scope set unflagged. That every exactly coplanar or collinear set is flagged rests on the roundings that occur (14u found by search), and the specification says so. Centring the coordinates before the products would shrink the bound but costs about 70 operations in a block that is bound by its issue slots.
     - ``make solver-check`` (rotated coplanar, collinear and in-scope fields), ``unit_solve``, ``make unit-solver-program``
   * - G3
     - In-scope sets could still give fixes beyond 5 mm carrying only DIVERGED or NEG_RADICAND, and the checks failed only on an in-scope SINGULAR. A rotated probe of the plan's program gave one such fix 11 m off, at a double root near the five-arrival singular surface.
     - medium
     - The specification states that the 5 mm target covers every target of an in-scope set except those flagged AMBIGUOUS, and that "flagged" in the geometry rule means SINGULAR. AMBIGUOUS now covers that double root (see G4). The assembler check fails on an in-scope fix beyond 5 mm without AMBIGUOUS.
     - ``make unit-solver-program``, ``make solver-check``
   * - G4
     - The 2 mm separation was formed from two rounded roots. At u near -40,670 m their spacing is 3.9 mm, so roots 5 to 8 mm apart in position can compute as 0 mm apart and leave AMBIGUOUS clear.
     - medium
     - The separation test is gone. AMBIGUOUS is set whenever the range start is used along a line whose range is not determined, unless the line does not move the position (``|p_b|^2 < EPS``, as with every d = 0). The floor of "not determined" is ``ULP (A_33 + |p_b|^2 t)``, the rounding of the terms that form D4 and B, because the plan's ``EPS A_33`` left 2 of 1,000 near-singular targets in rotated 10 m fields 31 to 34 m off with no status bit.
     - ``make solver-check`` (near-singular study), ``near_singular_*`` and ``ring_centre`` in ``unit_solve``
   * - G5
     - Q20.12 rounding of a rotated plane is not negligible in small fields. Planes 0.2 m across stay unflagged in 13 % of orientations, and planes 0.05 m across fall in the solved geometry.
     - low
     - The specification counts a rounded rotated plane as exactly coplanar only for an rms extent of at least 1 m. Tilted coplanar test sets lie on lattice planes with an integer normal, so rounding does not enter.
     - ``unit_solve`` (coplanar sets at several tilts), ``make solver-check``
   * - G6
     - The overflow bound of the test assumed fields up to 3.5 km, while the registers accept coordinates up to 2**19 m. A 200 km set overflows to -inf and reads as SINGULAR.
     - low
     - The specification gives the range the test covers (relative extent up to 2,048 m, where relative coordinates are exact) and states that an overflow reads as SINGULAR.
     - solver specification, Solved geometry (no test beyond the register range of the cases)
   * - G7
     - With four arrivals the fourth pivot is 0 and the range start is always used, so AMBIGUOUS would be set on FEW records, where it means nothing.
     - low
     - AMBIGUOUS is reported only on a VALID record, in the block and in the model, and a checker assertion holds it to that.
     - ``few`` in ``unit_solve``, ``top_few`` (``lv_solve_checker.a_ambiguous_valid``)
   * - G8
     - Fields in the band with a small fourth pivot, still above TAU A_33, were solved by step 2 from a theta that binary32 had not placed along the range-start line. Field 1267 of seed 1, rotated (five arrivals, 953 m across, flatness 2**-18.5, D4 = 0.018 A_33 but only 4.4u of ``A_33 + |p_b|^2 t``), left refinement with theta 6.8 m along the line from float64. The iterations then converged to another minimum of the cost (rms residual near 4 mm), and the record was VALID with no status bit 7.96 m off. Field 16903 (six arrivals, flatness 2**-18.8) was 4.14 m off the same way.
     - high
     - The range start is also used when ``D4 <= 2**-17 (A_33 + |p_b|^2 t)``, where the conditioning of A along the line times u exceeds the 2**-7 of the solved geometry. The float64 solve takes the same decision. The test adds two multiplies, and T_SOLVE stays 2,396 cycles. Both fields are now within 0.04 mm of float64.
     - ``make solver-check`` (rotated frame), ``make unit-solver-program``
   * - G9
     - A job that the new test sends to the range start can get the wrong root with no status bit where step 2 found the right one: binary32 theta lies nearer the mirror root along the line, and the iterations settle there. The reviewer's model gave a six-arrival band field (flatness 2**-17.92) 3.27 m off, and 3 of 25,258 band fields worse and 4 better than under the old rule.
     - high
     - Replayed through the operation list, the reviewer's field is 0.015 mm from float64 under both the old and the new rule, because the refinement and the exact residuals place theta better than that model does. A probe outside the make targets ran 2,000 fields of the reviewer's generator (flatness 2**-20 to 2**-14, five to eight arrivals, turned) through the operation list with both programs and found no unflagged fix beyond 5 mm in either. The root is still chosen by the linear residual along the line. A choice by the TDOA cost at both roots, as suggested, needs two more residual vectors, for which T_SOLVE at most 2,400 leaves no room, so the mechanism stays possible and is listed as a known issue.
     - ``band_mirror_root`` in ``unit_solve``, ``make solver-check`` (rotated frame)
   * - G10
     - The reason given for the test said that D4 is a difference of terms as large as ``A_33 + |p_b|^2 t``, which is not so (``p_b^T N p_b`` never exceeds A_33), and it claimed that the range start needs only the line, while its root choice uses the place of theta along it. The bound is on u, and the position moves ``|p_b|`` times as far.
     - medium
     - The solver specification (Range start) now gives the scale as the rounding of D4, says that the bound is on u and not on position, and drops the claim.
     - solver specification, Range start
   * - G11
     - At a near-double root of the range start, the discriminant is a difference of terms of size ``b^2`` and its rounding can beat the fixed slack, so NEG_RADICAND is set on a correct fix (one band field in ``make solver-check``, 0.045 mm from float64).
     - medium
     - Not changed. A slack scaled to ``b^2 + |a e|`` needs a new derivation of its rounding and more schedule room. The bit is raised on a correct fix, never withheld from a wrong one, so no wrong data follows. Listed as a known issue.
     - ``make solver-check`` (counts NEG_RADICAND on fixes within 5 mm)
   * - G12
     - Near the threshold of the test the float64 reference and the binary32 program can take different starts, so the 5 mm comparison then compares two paths of the algorithm.
     - low
     - The solver specification says so. ``make solver-check`` also judges every VALID fix against the target, so a wrong path in either solve is seen.
     - ``make solver-check``

Levee-USBL review
-----------------

The plan of the companion was reviewed once before design work by one
reviewer who had only the requirements, the Levee-TDOA plan and specification
and the companion's plan. The reviewer worked ordinary operation, the limits
and the budgets through it, and found that the signs, the units, the
plane-wave relation, T_DIR, T_UFIX, the unwrap at 0 dB and the growth of the
detector state close. The four faults below were fixed in the plan before any
RTL was written. The Levee-USBL cases are part of ``make test`` as
``top_usbl_*``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - U1
     - A 0.5 m tetrahedron with a distant source along one edge puts the far element 64.0 samples behind the first, exactly at the association window W = 64. On about half the fractional delays it falls outside the window and the record is FEW, and with the true sound speed 0.7 % below the register it is dropped on every ping.
     - high
     - The phase build of association widens the window to ``W + W/16 + 2`` samples (datapath specification, Association window).
     - ``top_usbl_endfire``: a 0.5 m array, the source along its longest baseline, the true sound speed 1 % off the register
   * - U2
     - A square of four elements with one apex 40 mm above it, 32 kHz, source 54 degrees from the axis. A one-cycle slip on the apex moves the fix to its mirror through the plane, about 72 degrees off, with residual 0 and ``|v| = 1``, so the record is VALID with no flag. The apex alone spans z, so its leverage is 1.
     - high
     - Only arrays that stay solvable with any one element removed are promised a flag. The datapath specification (Limits) states that a slip on element k raises the root sum of squares of the residuals by ``sqrt(1 - h_kk)`` cycles, and gives the apex case as unflagged.
     - ``top_usbl_slip_each`` (a slip forced on each element of a redundant array, each flagged); ``top_usbl_apex`` (specified as unflagged, record bit-exact with the model); ``make usbl-limits-study``
   * - U3
     - A hard-switched ping with its chip edges at carrier peaks, 18 kHz: the time stays within 0.11 us, but the peak phase moves by up to 0.0026 turn across fractional delays, so F_i is off by up to 0.005 cycle, five times the target.
     - high
     - The companion assumes band-limited pings only (interface specification, Ping), and the datapath specification (Limits) gives the hard-switched phase error.
     - ``top_usbl_switched_18k`` against the float64 model; ``make usbl-limits-study``
   * - U4
     - The echo of the requirements at 255 chips turns each element's phase by up to 0.0096 turn through its sidelobe on the direct peak, and at 511 chips its time error of up to 18.4 us exceeds the 15.6 us half cycle at 32 kHz, so integers slip. The plan had said only paths within one chip bend the phase.
     - medium
     - The stated limit covers any path whose sidelobe reaches the direct peak, with the ``asin(s)`` phase bound and the time figures of the Levee-TDOA multipath study (datapath specification, Limits).
     - ``top_usbl_echo_63`` and ``top_usbl_echo_255`` against the float64 model; ``make usbl-limits-study``

Direction solve on flat arrays
------------------------------

The change that made the direction solve accurate on flat arrays was reviewed
before its RTL by one reviewer who had only the requirements and the changed
plan. The reviewer found the algebra of the refinement, its convergence at
every carrier, the behaviour under noise and a slipped integer, and the T_DIR
and T_UFIX budgets to close, and reported the four faults below. The plan
as reviewed refined in three passes without centring, and the rows give the
fix as built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - The pass count was sized from the worst errors of a few arrays per half octave. The worst product of flatness and first error allows a first error near 10 degrees at the lowest flatness that can be VALID, and by the plan's own law of the error after k passes going as the first error to the power k + 1, such a planar set would end at 0.052 degree after three passes.
     - medium
     - The rows are centred before N and g are formed, which lowers the first error, and the flatness test's reference-distance term keeps the least flat solved set at a solve flatness just above ``2**-19``. Three passes hold the target with a margin of four for a first error of up to 7 degrees. The program check searches 400 sets just above the edge and reports the worst first error (datapath specification, Direction solve).
     - ``make unit-dir-program`` (edge search, flatness sweep)
   * - D2
     - Dropping the flatness condition of the direction target left the true-direction target on arrays that cannot meet it. A square of 7.08 cm side with one corner raised 0.553 mm (flatness ``2**-17``), at 32 kHz and 30 degrees off the axis, with 0.0004 cycle of F error on one element, gives a float64 direction 1.0 degree from the truth with VALID set.
     - medium
     - A test array must have a smallest centred moment of at least a quarter of the wavelength squared (interface specification, Targets), and the datapath specification (Limits, Flat arrays) gives the error as ``lambda_c dF / sqrt(lambda_min)``. Flatter arrays are held only to the float64 solve of the same F.
     - ``make unit-dir-program`` (every VALID direction against float64); ``top_usbl_flat_3d``
   * - D3
     - The plan said that the float64 solve of the same quantized inputs is within 0.011 degree of the truth down to the SINGULAR threshold. Four planar elements spanning 10 cm with the middle two 0.077 mm off the line (flatness ``2**-19``), at 32 kHz, give 0.032 degree from the rounding of F to ``2**-20`` cycle alone.
     - low
     - The specification gives the effect of the rounding of F as part of the flat-array limit, with the figure measured by the program check, and the test-array condition of D2 keeps it negligible on test arrays.
     - ``make unit-dir-program`` (worst VALID direction against the truth)
   * - D4
     - The plan did not say what x_z is in planar mode. With every z at 0 the 3x3 path divides by a zero pivot, so a misfit that took its x_z would be NaN and every planar record NONFINITE. With z held in the bank, a finite x_z would bias the misfit without a flag.
     - low
     - In planar mode x_z and the step's z are selected to 0 before the misfit, and REL_Z loads 0 (datapath specification, Direction solve, steps 6 and 7).
     - ``make unit-dir`` (planar jobs with every z at 0, and jobs on planar banks that hold z coordinates)

Repairs of release 1.0
----------------------

Four faults of release 1.0 were repaired at their cause: windows that were
not aborted when RUN or a code enable returned within a few cycles, a code
left stuck by a legal gap near 2**47 samples, a run start on a decimation
phase without a channel at the proof size, and an assertion that fired on a
reset of one clock edge. The rules of the first three were changed in the
datapath specification, and the change was reviewed twice before the RTL by
one reviewer each time, with only the requirements and the changed plan. The
first review found seven faults (E1 to E7) and the second, of the rules as
fixed, five more (E8 to E12). The rows give the fix as built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - The gap test took ``gap_hi - t_a`` as a signed ``gap_lo - t_a`` plus an unsigned ``gap_hi - gap_lo``. A window that opens 300 samples after a gap of 2**47 - 1 samples has ``gap_lo - t_a`` beyond the signed range, so its extent, which reaches back G samples into the gap, was judged clear of it. A missed direct path and an echo then gave a VALID fix 12 m off on one channel.
     - high
     - The gap test reads ``t_a - gap_lo``, ``gap_lo - t_a`` and ``gap_hi - gap_lo`` as unsigned 60-bit values, with one condition for an extent that starts inside the gap and one for a gap that starts inside the extent.
     - ``unit_assoc_full``, ``unit_assoc_proof``, ``unit_assoc_phase`` (``gap_reach``); ``top_gap_2e47_extent``, ``top_usbl_gap_2e47_extent``
   * - E2
     - At two channels, three run starts on phases without a channel, each a gap near 2**47, wrap the index under an open window before one channel-sample carries them, so the window stays open and a later ping joins it.
     - high, at the proof size only
     - None. With eight channels every frame gives a channel-sample. The datapath specification (Decimating filter) states the limit, and the known issues list it.
     - none
   * - E3
     - Which gap_lo the held marker time uses was open to two readings when two run starts came before one channel-sample. One reading closed a window before the second channel had sent its cut arrival, which gave two records for one ping.
     - medium
     - The held time is the gap_lo that the channel-sample with run_len 0 carried (datapath specification, Messages).
     - ``unit_run_start``
   * - E4
     - An arrival that left its detector before CODE_EN was written to 0 and back to 1 reached association after the ABORTED close had left and opened a new window, a second record of the same ping. Nothing told it from an arrival of the new run, because the epoch advances only when RUN rises.
     - medium
     - Each code has a 4-bit enable count that advances when its enable is cleared. Arrivals carry it from the detector, and association drops an arrival whose count is not the code's present one.
     - ``unit_detect_full``, ``unit_detect_proof``, ``unit_assoc_full``, ``unit_assoc_proof``, ``unit_assoc_phase`` (``enable_count``)
   * - E5
     - A RUN fall or a disable that meets a close already due under the close rule could give either an ABORTED record or a solved one.
     - medium
     - A window whose close is already due keeps it, and a close under the close rule becomes due when association takes its marker. The interface specification (Latency) says that a RUN fall or disable within the front end's delay after the closing frame may give either record.
     - ``unit_assoc_full``, ``unit_assoc_phase`` (``abort_order``)
   * - E6
     - When an arrival that waits for the close of its code enters association, and so which geometry bank its window takes, was not stated.
     - medium
     - A waiting arrival enters association when its wait ends, every later message waits behind it, and a window that it opens takes the bank current then.
     - ``unit_assoc_full``, ``unit_assoc_proof``, ``unit_assoc_phase`` (``bank_after_wait``)
   * - E7
     - At two channels the gap interval of a carried run start ends at the frame of the channel-sample that carries it, up to six frames after the frame that started the run, so a ping whose extent begins in those frames also carries GAP.
     - medium, at the proof size only
     - None. The datapath specification (Decimating filter) states it as a limit of fewer than eight channels.
     - ``unit_run_start``
   * - E8
     - The enable count and the epoch are 4 bits. An arrival that waits behind a close while the sink stalls and the job queue is full, through 16 disables of its code or 16 rises of RUN, is taken as current and opens a second window for its ping.
     - high
     - None. The wait needs a stalled sink with a full job queue and 16 register writes to one field. The datapath specification (Association) states the limit, and the known issues list it.
     - none
   * - E9
     - Two gaps of 2**47 - 1 samples in a row wrap the index to just before a window whose extent ended before the first gap. The second gap's marker closes the window and, by the gap test, also reported an overlap, so a clean ping was reported with GAP and no fix.
     - medium
     - A marker sets GAP only in windows that it does not close. A gap that a closing marker reports starts beyond the close bound and so beyond the extent.
     - ``unit_assoc_full``, ``unit_assoc_proof``, ``unit_assoc_phase`` (``closing_gap``); ``top_gap_2e47_extent``, ``top_usbl_gap_2e47_extent``
   * - E10
     - "Unless its close is already due" did not say when a close under the close rule becomes due, so a RUN fall some 100 cycles after the closing frame could give an ABORTED or a solved record by reading.
     - medium
     - As in E5.
     - as in E5
   * - E11
     - The cycle in which the enable count advances was not stated. Counted with the write, an arrival that leaves in the write's access phase carries the new count and reopens the aborted ping.
     - medium
     - The count advances in the cycle after the enable first reads clear, only on a change from set to clear, so an arrival that leaves while the enable reads clear, or before, carries the old count.
     - ``unit_detect_full``, ``unit_detect_proof`` (``enable_count``, an arrival in the first cycle with the enable clear)
   * - E12
     - Wording: the six frames of E7 are 8 - N_CH frames, and a last discontinuity is read correctly only up to 2**47 samples old.
     - low
     - The datapath specification says both.
     - none
