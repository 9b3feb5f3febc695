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

Limits
------

The direction is exact only for one band-limited plane wave from a source
that does not move. The cases below bend the measured phases, and the block
corrects none of them. Except for the mixer's rounding, every figure in this
section comes from the float64 model of the same algorithm on noise-free
pings, so it bounds what the block can reach, and the block adds its own
rounding to it. You can repeat the study
with ``make usbl-limits-study``, which takes about two minutes on four cores
and writes the figures to ``build/usbl_limits.json``.

Unless a case says otherwise, the study uses a 63-chip Kasami code, a sound
speed of 1,500 m/s in the water and in SOUND_SPEED, cable delays of 0 to 5.5
samples, and six directions up to 60 degrees off the array axis. It uses these
arrays:

============  ======  ==========================================================  ========
array         mode    elements (mm)                                               aperture
============  ======  ==========================================================  ========
study 3D      3D      (+-35, +-35, 0), (0, 0, 40), (0, 0, -40)                    99 mm
study planar  planar  (+-35, +-35, 0), (0, 0, 0)                                  99 mm
apex          3D      (+-50, +-50, 0), (0, 0, 40)                                 141 mm
============  ======  ==========================================================  ========

Mixer phase table
~~~~~~~~~~~~~~~~~

The mixer looks its sine and cosine up by the top 10 bits of the NCO phase.
When the carrier is 192 kHz divided by a small integer, the NCO phase repeats
with a short period between the table's steps, the truncation does not average
out over the filter, and each element's phase keeps a share of it that depends
on its decimation phase. This is the block's own rounding, so the bit-exact
model shows it and the float64 model does not. The study sends 16 noise-free
pings at each carrier to the study 3D array, at fractional delays spread over
the decimation period.

=============  ==========  ===========================
carrier (kHz)  NCO_FWORD   worst F error (cycle)
=============  ==========  ===========================
18             402653184   0.00002
19.2           429496730   0.00019
24             536870912   0.00002
25             559240533   0.00002
32             715827883   0.00038
=============  ==========  ===========================

Radial speed
~~~~~~~~~~~~

A source that closes or opens at v m/s shifts the carrier by ``f_c * v / c``
and stretches the code by ``v / c``. The baseband then turns across the code
and between the sample instants of different elements, which are up to one
baseband sample apart, so each element's peak phase takes a different share
of the turn. The direction error hardly depends on the carrier, because F and
the wavelength scale together. It grows faster than the speed and goes with
the product of the speed and the ping's duration, so a 255-chip ping reaches
at 0.5 m/s the error of a 63-chip ping at 2 m/s. Pings whose carrier turned by
0.7 cycle over the code were not detected at all, and pings that turned by 0.5
cycle were.

=======  =========  =================  =============================================
chips    speed      direction (deg)    F error (cycle) at 18, 25 and 32 kHz
=======  =========  =================  =============================================
63       0.5 m/s    0.010              0.00022, 0.00031, 0.00040
63       1 m/s      0.036              0.00066, 0.00092, 0.0012
63       2 m/s      0.11               0.0016, 0.0023, 0.0032
63       4 m/s      0.61               0.0094 at 18 kHz, pings at 25 and 32 kHz lost
255      0.25 m/s   0.029              0.00060 at 25 kHz
255      0.5 m/s    0.096              0.0025 at 25 kHz
255      1 m/s      lost               pings at 25 kHz lost
=======  =========  =================  =============================================

The figures are the worst over both signs of the speed and the six directions,
on both study arrays for 63 chips and on the study 3D array for 255 chips.

Paths that reach the direct peak
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second path whose code sidelobe at the direct peak has the amplitude s,
relative to the direct peak, adds a phasor of that size to the peak, and
turns the element's phase by up to ``asin(s)`` radians. This holds for any
delay of the second path, not only within one chip. The study places an echo
15 chips behind a 24 kHz ping, where the code's aperiodic sidelobe is 0.22,
sets its level for the sidelobe s and sweeps its phase in steps of 30
degrees.

=====  =================  ===================
s      worst phase turn   ``asin(s) / (2 pi)``
=====  =================  ===================
0.1    0.0154 turn        0.0159 turn
0.25   0.0378 turn        0.0402 turn
0.5    0.0805 turn        0.0833 turn
=====  =================  ===================

The time of the peak bends too, by up to the figures of the section
Multipath and overlapping codes of the Levee-TDOA datapath specification. An
echo that comes from the direction of the direct ping bends every element
alike and leaves F nearly unchanged. An echo from another direction, such as a
surface reflection, bends the elements differently, and a time error beyond
half a carrier cycle slips the integer. The next table gives the echo case of
Levee-TDOA (10 dB stronger, 8 ms later) on the study 3D array,
from the direction of the direct ping and from its mirror image through the
array's z = 0 plane. The figures are the worst over six echo phases and two
directions (30 and 55 degrees off the axis). A lost arrival is one on which
the detector took the echo, so the element has no direct arrival.

=====  ========  =============  ============  ============  ================  =====  ========
chips  echo      carrier (kHz)  phase (turn)  F (cycle)     direction (deg)   slips  lost
=====  ========  =============  ============  ============  ================  =====  ========
63     same      25             0.036         0.0020        0.037             0      11 of 72
63     same      32             0.036         0.0020        0.029             0      11 of 72
63     mirrored  25             0.036         0.064         2.1               0      7 of 72
63     mirrored  32             0.036         1.0           11                7      7 of 72
255    same      25             0.0077        0.00024       0.008             0      0 of 72
255    same      32             0.0077        0.00024       0.006             0      0 of 72
255    mirrored  25             0.0077        0.011         0.51              0      0 of 72
255    mirrored  32             0.0077        0.014         0.055             0      0 of 72
=====  ========  =============  ============  ============  ================  =====  ========

Hard-switched pings
~~~~~~~~~~~~~~~~~~~

A beacon that switches the carrier phase at the chip edges puts part of its
spectrum through 0 Hz and back into the band. The mirror image moves the
arrival time little but turns the peak phase. The study sends hard-switched
pings at 18 kHz, where every chip edge falls at one carrier phase, at 64
fractional delays over the decimation period, from 40 degrees off the axis
onto the study 3D array.

=====================  ============  =========  ===============
carrier phase at edge  phase (turn)  F (cycle)  direction (deg)
=====================  ============  =========  ===============
0 (peak)               0.0026        0.0046     0.34
45 degrees             0.0008        0.0005     0.035
90 degrees (zero)      0.0029        0.0049     0.37
=====================  ============  =========  ===============

No integer slipped. F is the difference of two elements' phases, so it can
reach twice the worst phase error (0.006 cycle) when two elements sit at
opposite extremes. An F error of this size is the reason the Levee-USBL
interface specification assumes band-limited pings.

Near sources
~~~~~~~~~~~~

A source at range R curves the wavefront across the aperture, and the plane
fit then leaves a residual and turns the direction. The study computes the
exact delays of a point source at 25 kHz from 40 directions up to 60 degrees
off the axis, solves them without noise and compares the direction with the
one from the array origin to the source. The study 3D array is scaled to each
aperture.

========  =============================  =============================
range     0.3 m aperture                 0.5 m aperture
========  =============================  =============================
2 m       0.050 degree, rho 0.044 cycle  0.14 degree, rho 0.12 cycle
5 m       0.0079 degree, rho 0.018       0.022 degree, rho 0.049
10 m      0.0020 degree, rho 0.0088      0.0055 degree, rho 0.025
20 m      0.0005 degree, rho 0.0044      0.0014 degree, rho 0.012
50 m      0.0001 degree, rho 0.0018      0.0002 degree, rho 0.0049
========  =============================  =============================

The residual grows with the carrier and with the square of the aperture. With
a 0.5 m aperture at 2 m it is close to the reset value of RESIDUAL_LIMIT
(0.125 cycle), so you should raise that limit for sources nearer than a few
metres.

Slipped integers
~~~~~~~~~~~~~~~~

A one-cycle slip on element k changes the least-squares residuals by a
root sum of squares of ``sqrt(1 - h_kk)`` cycles, where h_kk is the element's
leverage in the centred fit (counting the mean). The residual rho of the
record is taken against the normalized direction, so rho times the square root
of the element count is never smaller than that. An element that alone spans one direction has a leverage of 1, and a slip
there moves the solution with rho and ``|v| - 1`` near 0. The apex array
shows this at 32 kHz with the source 54 degrees off the axis (reference
element 0):

========  ========  ===============  ===========  =============
element   leverage  direction (deg)  rho (cycle)  ``||v| - 1|``
========  ========  ===============  ===========  =============
1         0.75      10.6             0.37         0.39
2         0.75      10.6             0.37         0.39
3         0.75      24.2             0.23         0.077
4 (apex)  1         71.8             0.0017       0.0022
========  ========  ===============  ===========  =============

A slip on the apex moves the direction to its mirror image through the
square's plane, and the residual test does not flag it at the reset limits.
Only MARGIN can show such a slip, when the time error that caused it leaves
``|e|`` above MARGIN_LIMIT. On the study 3D array, where every element has a leverage of 2/3,
a slip on any element gives rho of 0.25 to 0.33 cycle and ``||v| - 1|`` of
0.17 to 0.43, well above the reset limits.
