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

Association works as in the section Association of the Levee-TDOA datapath
specification, with three changes: a wider window, the phase carried into the
job, and a lower arrival count for FEW. The bank's window W, computed at
COMMIT from APERTURE and SOUND_SPEED as in Levee-TDOA, is widened to

- ``Wp = W + (W >> 4) + 2`` integer baseband samples,

where ``W >> 4`` is W/16 rounded down. Association forms Wp for every message
from the W of the window's bank (the current bank for an arrival that opens a
window), so COMMIT itself is unchanged. Wp takes the place of W in all three
limits of a window:

- the window accepts tags ``t`` with ``-G*4096 <= t - t_a <= Wp*4096``,
- the ping extent is ``[t_a - G*4096, t_a + (Wp + 32L + 256)*4096]``,
- the window closes when a marker's time exceeds
  ``t_a + (Wp + 64L + 8*W_DET + 320) * 4096``.

The guard G is that of Levee-TDOA. Wp is at most 1,114,112 samples, so every
limit stays inside the 21-bit comparison of the Levee-TDOA unit.

The margin is needed because W is only the aperture's travel time rounded up
to a sample. A distant source along the longest baseline puts the far element
a full aperture's travel time behind the first, so a timing error of a fraction of a sample, or a sound
speed 0.7 % below the register, would move it outside an unwidened window.
W/16 covers a sound speed up to about 6 % slow, and the 2 samples cover the
timing error of the two arrivals.

The job carries, for every channel ch with an arrival:

- ``dt = t[ch] - t_ref``, 32-bit signed Q20.12 input samples, as in
  Levee-TDOA,
- ``theta``, the phase the arrival carried from the detector, 16 bits of a
  turn.

Both are 0 for channels without an arrival. A second arrival on a channel is
dropped with its phase, so the job keeps the phase of the first. The job has
no range differences. FEW is set when fewer than three channels have
arrivals, and the direction solve judges FEW again from the elements that
take part. Reference channel, DUPLICATE, GAP, ABORTED, CAND_OVERFLOW, epochs,
close order and spacing, the close cycle and the 16-job queue are those of
Levee-TDOA.

Unwrap
------

The unwrap turns each job's carrier phases and time differences into the
fine phase difference F of every element against the reference element, in
carrier cycles. It works in fixed point and is exact. Division below is floor
division, ``>>>`` is an arithmetic right shift, and ``wrap(x, n)`` is x
modulo 2**n taken as an n-bit two's-complement value, in the range
``[-2**(n-1), 2**(n-1))``.

Inputs
~~~~~~

The unwrap reads NCO_FWORD, every CABLE_DELAY and MARGIN_LIMIT in the cycle
in which it takes the job, and the element mask and phase trims of the job's
bank. The bank stays unchanged while the unwrap holds the job (see the
section Geometry banks of the Levee-USBL interface specification).

===========  ======================  ====================================================
symbol       source                  format
===========  ======================  ====================================================
``w``        NCO_FWORD               unsigned 32 bits, ``f_w = w / 2**32`` cycles per input sample
``k_i``      CABLE_DELAY[i]          unsigned Q8.12 input samples, 20 bits
``trim_i``   PHASE_TRIM[i] of bank   signed 16 bits, turns * 2**16
``theta_i``  job phase of element i  unsigned 16 bits, turns * 2**16
``dt_i``     job dt of element i     signed Q20.12 input samples, 32 bits
``lim``      MARGIN_LIMIT            unsigned Q0.16 cycles, 16 bits
===========  ======================  ====================================================

Arithmetic
~~~~~~~~~~

Every phase below is in units of 2**-20 cycles. For each element i below
N_CH, with ``r = ref_ch``:

1. Cable term, rounded half up and kept modulo one turn:
   ``a_i = ((k_i * w + 2**23) >> 24) mod 2**20``.
2. Corrected phase, modulo one turn:
   ``psi_i = (theta_i * 16 + a_i + trim_i * 16) mod 2**20``.
3. Coarse cycles, signed Q12.20, rounded half up:
   ``c_i = wrap((dt_i * w + 2**23) >>> 24, 32)``.
4. Measured difference, modulo one turn:
   ``p_i = (psi_r - psi_i) mod 2**20``.
5. Disagreement, wrapped into ``[-1/2, 1/2)`` cycle:
   ``e_i = wrap(p_i - c_i, 20)``.
6. Fine difference: ``F_i = wrap(c_i + e_i, 32)``.

An element takes part when its bit is set both in the job's arrival mask and
in the element mask of the job's bank. The job leaves the unwrap with that
participating mask, the count of its set bits (0 to 8), and F_i for every
element that takes part and is not the reference. F is 0 for the reference
element, for every element that does not take part, and for elements at or
above N_CH. The reference element takes part only when its bit is set in the
element mask. Its F is 0 either way, and the other elements are measured
against it in both cases.

e is exactly -1/2 when p_i - c_i is an odd multiple of half a cycle, so F_i
is then c_i - 1/2. c and F wrap when they reach 2,048 cycles, far outside any
array of the stated aperture.

MARGIN is set when ``abs(e_i) > lim * 16``, with the strict comparison, for
some element that takes part and is not the reference. A limit of 0x8000 or
more never sets MARGIN.

Code, bank, t_ref, ref_ch, the flags and the close cycle pass through
unchanged.

Sign
~~~~

The mixer multiplies by ``exp(-j 2 pi phi / 2**32)`` (``mi = x cos``,
``mq = -x sin``), and the correlation codes and chip shapes are real. The
baseband correlation of an element near its peak therefore has the phase
``-2 pi f_c (tau_i + d_i)``, with tau_i the acoustic arrival time and d_i the
element's whole electrical delay. Because CABLE_DELAY holds d_i, the phase
``theta_i + k_i * f_w`` is ``-f_c tau_i`` turns, and ``p_i`` is
``f_c (tau_i - tau_r)``, the delay of element i behind the reference in
carrier cycles. F_i has the sign of dt_i, so it is positive for an element
that hears the ping later than the reference. PHASE_TRIM is added to the
measured phase, so an element whose own phase reads delta turns high needs
``trim = -delta``.

Rate and latency
~~~~~~~~~~~~~~~~

The unwrap handles one element per cycle. It spends N_CH + 1 cycles on a job
(the reference first, then every element) and can take a new job every
N_CH + 2 cycles. Association hands over at most one job per N_CH + 4 cycles,
the time its queue needs to read a job's words, so the unwrap never holds it
back. A job taken by an empty unwrap is offered on its output N_CH + 11
cycles after the take (19 cycles at full size). The unwrap holds up to three
jobs, one being read in and two results, so it stops taking jobs only when two
finished jobs wait on its output and a third has been taken.

Direction solve
---------------

Limits
------
