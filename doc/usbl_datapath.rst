Levee-USBL datapath specification
=================================

This document gives the arithmetic of every stage that decides a field of a
Levee-USBL direction record, exactly enough to build a bit-exact model. The
front end up to the correlator is that of Levee-TDOA, given in the Levee-TDOA
datapath specification, and the fields seen at the ports are given in the
Levee-USBL interface specification.

Carrier phase
-------------

Association window
------------------

Unwrap
------

Direction solve
---------------

``lv_usbl_dir`` turns each unwrapped job into one direction record. Like the
Levee-TDOA solver it is a microcode sequencer that drives its own binary32
engine (``lv_fpe``) through one fixed program with no data-dependent control
flow, so every solved job takes the same number of cycles. The program, its
schedule, its registers and the ROM ``rtl/lv_usbl_dir_rom.svh`` come from
``scripts/lv_usbl_dir_asm.py``, which uses the scheduler, register allocator
and encoder of the Levee-TDOA assembler, and ``make check-tables`` rebuilds
the ROM and compares it with the committed one. The arithmetic of each engine
operation is that of the section Floating-point engine of the Levee-TDOA
datapath specification.

Timing
~~~~~~

The unit takes one job at a time, and ``ujobs.ready`` is high only while it
is idle. A job accepted in cycle t has its record offered on ``fixes`` in
cycle t + T_DIR, or in cycle t + T_ABORT when the job carries ABORTED. The
record is held until the record queue takes it, and the unit is idle again
in the following cycle. Records therefore leave in job order.

==========  ======  ==============================================================
constant    cycles  span
==========  ======  ==============================================================
T_DIR       411     job accepted to record offered, every job without ABORTED
T_ABORT     16      job accepted to record offered, ABORTED jobs
==========  ======  ==============================================================

T_DIR is made of 3 cycles of fetch, decode and ext select, 402 program
cycles, and 6 cycles that read the four results, sample the predicates and
build the record. An ABORTED job is never sent to the engine, and its record
is built from the job alone. ``geom.solve_busy[b]`` is high while the job
offered on ``ujobs``, the job in progress or the record waiting on ``fixes``
uses bank b. LATE follows the rule of the Levee-TDOA solver: the record
carries LATE when the queue refuses it in the cycle it is first offered, and
keeps it until it is taken.

Inputs
~~~~~~

The element slots are those of the Levee-TDOA solver. Slot j, for j from 1
to 7, holds element ``(ref_ch + j) mod N_CH`` when j is below N_CH. A slot is
absent when j is N_CH or more or when the job's mask (the elements that take
part) has its bit clear. Every input of an absent slot loads as 0. Slot 0 is
the reference element, whose coordinates relative to itself and whose F are
0, so it is never loaded. The program reads its inputs through CVT and LDX,
whose ext sources are:

==================  =====  ===================================================================
ext source          scale  integer that is converted, or bits that are loaded
==================  =====  ===================================================================
``CONST``           0      binary32 constant of the table below (LDX)
``COUNT``           0      job count m, the elements that take part
``REL_X``, ``_Y``   24     ``ELEM_X[ch] - ELEM_X[ref_ch]`` of the job's bank, 32-bit wrap, Q8.24
``REL_Z``           24     the same for ELEM_Z, and 0 in planar mode
``FINE``            20     F of element ch, signed Q12.20 cycles
``SPEED``           16     SOUND_SPEED of the bank, Q11.16 metres per second
``NCO``             32     NCO_FWORD taken as a signed 32-bit integer
``PLANAR``          0      1 when PLANAR of the bank is set, else 0
``SIDE``            0      -1 when BELOW of the bank is set, else 1
``RESIDUAL_LIMIT``  0      RESIDUAL_LIMIT bits (LDX)
``NORM_LIMIT``      0      NORM_LIMIT bits (LDX)
==================  =====  ===================================================================

A CVT converts the signed 32-bit integer to binary32, rounding to nearest
even, and multiplies by ``2**-scale``, which is exact. The coordinate
differences are formed in fixed point, so they are exact whenever they are
at most 1 m, as for every pair of elements inside the 0.5 m aperture. A
reference element that does not take part can lie up to 2 m from another
element, and such a difference is rounded by the conversion. F is exact below
16 cycles. SOUND_SPEED and NCO_FWORD are rounded to 24 bits, which moves the
wavelength by a few parts in 10**8. NCO_FWORD must be below 2**31 (carriers
below 96 kHz).

NCO_FWORD, RESIDUAL_LIMIT, NORM_LIMIT and the bank's PLANAR and BELOW are
sampled in the cycle the job is accepted. SOUND_SPEED and the coordinates are
read while the program runs, and the rules of the section Geometry banks of
the Levee-USBL interface specification keep them constant for the job.

=====  ========  ==============  ==================================
index  name      value           use
=====  ========  ==============  ==================================
0      ONE       1.0             reciprocals, unit radicand
1      FLAT      ``2**-19``      flatness test
2      RATE      192,000.0       input sample rate
3      INF       +inf            planar mode skips the norm test
=====  ========  ==============  ==================================

Program
~~~~~~~

Below, b_j is the coordinate row of slot j (x, y, z), sums run over slots 1
to 7, and every product and sum is one binary32 operation in the order of the
operation list.

1. Wavelength, by one divide: ``lambda = c / ((w * 2**-32) * RATE)``, with c
   from SPEED and w from NCO. ``1/m`` is formed by a second divide.
2. Range differences ``r_j = lambda * F_j``. An absent slot has ``r_j = 0``
   and ``b_j = 0``, so it adds nothing to any sum. The reference adds a zero
   row too, and takes part only through m.
3. Centred normal equations from raw sums, as in the Levee-TDOA solver:
   ``N_kl = sum b_jk b_jl - (S_k / m) S_l`` and
   ``g_k = sum b_jk r_j - (S_k / m) S_r``, where S are the column sums. N is
   the sum of ``(b_i - b_mean)(b_i - b_mean)^T`` over the m elements that
   take part, and g the sum of ``(b_i - b_mean)(r_i - r_mean)``. A plane wave
   from the unit direction u gives ``r_i = -b_i . u``, so ``N u = -g``.
4. Flatness test (below), setting SINGULAR.
5. LDL^T factorization of the 3x3 N without pivoting, one reciprocal per
   pivot, then the solve ``N x = g`` by forward and back substitution. The
   leading 2x2 block of the same factors gives the planar solve
   ``N2 x2 = g2`` for x and y.
6. 3D mode: ``v = -x``, ``|v| = sqrt(x . x)``, and
   ``u = -x * (1 / |v|)`` with one divide.
7. Planar mode: ``u_x = -x2_0``, ``u_y = -x2_1``, the radicand
   ``q = 1 - u_x**2 - u_y**2`` by two FMAs, CLAMPED when ``q < 0``, and
   ``u_z = copysign(sqrt(max(q, 0)), SIDE)``. A clamped radicand gives
   ``u_z = +0`` or ``-0``.
8. The mode selects u. Both modes are computed for every job, and the
   predicate ``0 < PLANAR`` chooses between them.
9. Residual. For every slot ``e_j = r_j + b_j . u`` (three FMAs, so 0 for an
   absent slot), ``E = sum e_j**2 - (sum e_j / m) sum e_j``, floored at 0, and
   ``rho = sqrt(E / m) / lambda`` in cycles. This is the rms over the elements
   that take part of ``(r_i - r_mean + (b_i - b_mean) . u) / lambda``.
10. Fit tests and the record values (below).

The flatness rule is that of the Levee-TDOA solver specification, section
Solved geometry: with ``t = N_00 + N_11 + N_22``, ``n_k = N_kk - FLAT t``,
``M = n_0 n_1 - N_01**2`` and ``n_0 det(N - FLAT t I) = M M' - X**2``,
SINGULAR is set when ``n_0 <= 0``, ``M <= 0`` or ``M M' - X**2 <= 0``. It
holds when the smallest eigenvalue of N is at most FLAT times its trace, so
it does not depend on the orientation of the array or on which element is the
reference. In planar mode every z is 0, so t is the trace of the 2x2 block,
and the third test is replaced by ``1 <= 0``, which never holds. SINGULAR then
holds when the smallest eigenvalue of the x-y block is at most FLAT t, the
2x2 form of the same rule, so a collinear set is SINGULAR. An exactly
coplanar (3D) or collinear (planar) set rounded to Q8.24 has a flatness far
below FLAT and is SINGULAR in every orientation. A set with flatness of at
least ``2**-17`` is never SINGULAR.

The binary32 error of the direction grows with the conditioning of N, as
about ``2**-24 / f`` radians for a set of flatness f (the 2x2 figure in planar
mode). The 0.05 degree target against the float64 solve of the same algorithm
therefore applies to sets with f of at least ``2**-10``, with a margin of
about 14. Between FLAT and ``2**-10`` a set is solved and can be VALID
without any flag while its direction is further off, up to 0.065 degree near
``f = 2**-15`` and 0.45 degree in the band below ``2**-17`` in the runs of
``make unit-dir-program``.

RESIDUAL is set when ``RESIDUAL_LIMIT < rho``, or, in 3D mode only, when
``NORM_LIMIT < abs(|v| - 1)``. Both comparisons are strict and quiet, so a
NaN on either side compares false and never sets RESIDUAL. In planar mode
the norm side compares against -inf. NONFINITE is set when u_x, u_y, u_z or
rho is not finite. The four values are moved to their result registers at the
end of the program, so the record reads them after the last write.

Status
~~~~~~

=============  ===============================================================================
status bit     set when
=============  ===============================================================================
VALID          none of SINGULAR, FEW, GAP, ABORTED and NONFINITE is set
SINGULAR       the flatness test holds, and the job is not ABORTED
CLAMPED        planar mode, ``q < 0`` and VALID
FEW            the job's FEW, or m below 4 in 3D mode or below 3 in planar mode
RESIDUAL       a fit test above holds and VALID
GAP            copied from the job
ABORTED        copied from the job
DUPLICATE      copied from the job
LATE           the record queue refuses the record in the cycle it is first offered
CAND_OVERFLOW  copied from the job's overflow flag
NONFINITE      u_x, u_y, u_z or rho is not finite, and the job is not ABORTED
MARGIN         copied from the job
=============  ===============================================================================

The program runs for every job without ABORTED, including FEW and GAP jobs,
and its predicates are reported as above whatever m is. When VALID is clear,
u_x, u_y, u_z and rho hold 0x7FC00000. FEW is judged with the bank's PLANAR
even for an ABORTED job.

Record
~~~~~~

The unit hands ``usbl_fix_t`` to the record queue, which adds the sequence
number.

=================  ====================================================================
field              value
=================  ====================================================================
``status``         the status bits above
``code``           from the job
``bank``           from the job
``ref_ch``         from the job
``planar``         PLANAR of the job's bank
``mask``           from the job, the elements that take part
``count``          from the job, m
``t_ref``          from the job
``ux``, ``uy``     u_x and u_y, or the quiet NaN
``uz``             u_z, or the quiet NaN
``rho``            rho in cycles, or the quiet NaN
``fine``           F of every element, from the job
``release_cycle``  ``close_cycle + T_UFIX`` (T_UFIX = 10,000), modulo 2**32
=================  ====================================================================

Operation list
~~~~~~~~~~~~~~

``python3 scripts/lv_usbl_dir_asm.py --ops FILE`` writes the scheduled
operation list as JSON, and the function ``ops()`` of the same script returns
it. It has the layout of the Levee-TDOA solver's list, so the model steps it
with ``run_program`` of its solver module, given an ext source for the table
above. The differences are the format name ``lv_usbl_dir operation list 1``,
``t_dir`` in place of ``t_solve``, the ext kinds, the result registers
``ux``, ``uy``, ``uz`` and ``rho``, and the predicates ``singular``,
``clamped``, ``residual`` and ``nonfinite``. There is no loop, so every
cycle of the program is listed once. Cycles count from the first program
cycle, and an operation of program cycle p is on the engine's issue port
``issue_offset`` (3) cycles after the job is accepted.

``make unit-dir-program`` checks T_DIR and steps the list over 4,000 random
noise-free arrays (3D and planar, 3 to 8 elements, 18 to 32 kHz, directions
within 60 degrees of the axis). Every set with f of at least ``2**-10`` must
be within 0.05 degree of the float64 solve, and no set with f of at least
``2**-17`` may be SINGULAR. It also solves 400 sets in six orientations
each. Every coplanar (3D) or collinear (planar) set must be SINGULAR, and
every set with f of at least ``2**-15`` must not be, in all six. The worst
direction in the first group was 0.0021 degree from float64 in 3D mode and
0.0046 degree in planar mode.

Limits
------
