Levee-TDOA datapath specification
=================================

This document defines the arithmetic of every stage from the sample frame to
the fix record, exactly enough that a model written from it gives the same
bits as the block. Ports, registers and the record layout are in the
Levee-TDOA interface specification. Integer division in this document is
floor division, ``>>>`` is an arithmetic right shift, and ``sat(x, n)``
clamps x to the range of an n-bit signed integer.

The stages work on a stream of channel-samples in frame-index order, and each
stage removes its own fixed delay from the time tags it passes on.

Ingest
------

For every accepted frame with index ``n`` the block emits one sample per
channel with:

- ``tag = n * 4096 - CABLE_DELAY[ch]`` modulo 2**60,
- ``run_len``, 0 on a frame that starts a contiguous run (the first frame
  after reset, the first frame after RUN rises, and a frame after a gap) and
  otherwise the previous frame's run_len plus 1, saturating at 65,535,
- ``gap_lo``, the index of the previously accepted frame (``n - 1`` for the
  first frame after reset),
- the run epoch, a 4-bit counter that advances when RUN rises.

DDC
---

Mixing
~~~~~~

The oscillator phase of frame ``n`` is ``phi = (n mod 2**32) * NCO_FWORD mod
2**32``, which is the same for all channels and needs no correction at an
index wrap. Its top ten bits ``p = phi >> 22`` address a sine table of 1,024
points held as a quarter wave:

- ``Q[k] = round(32767 * sin(2*pi*(k + 0.5) / 1024))`` for k = 0 to 255,
- ``sin(p)`` is ``Q[k]``, ``Q[255-k]``, ``-Q[k]``, ``-Q[255-k]`` for
  quadrant ``p >> 8`` = 0, 1, 2, 3, with ``k = p mod 256``,
- ``cos(p) = sin((p + 256) mod 1024)``.

A sample ``x`` of the frame is mixed to ``mi = (x * cos(p) + 2**14) >>> 15``
and ``mq = (-x * sin(p) + 2**14) >>> 15``, each a 24-bit signed value.

Decimating filter
~~~~~~~~~~~~~~~~~

Each channel keeps its last 63 mixed samples, oldest dropped first. Samples
are added only by accepted frames, so after a gap the history holds samples
from both sides of it. After reset every history holds zeros. The filter has
63 symmetric 18-bit coefficients ``h[0..62]``, with ``h[62-k] = h[k]``, that
sum to exactly 2**17. They are a sinc low-pass cut off at 5.6 kHz under a
Kaiser window (beta 6.4), rounded to integers. ``scripts/gen_ddc_tables.py``
writes them, with the sine table, into ``rtl/lv_ddc_tables.svh``. The 32
distinct values are these.

========  ========  ========  ========  ========  ========  ========  ========
``k``     ``h[k]``  ``k``     ``h[k]``  ``k``     ``h[k]``  ``k``     ``h[k]``
========  ========  ========  ========  ========  ========  ========  ========
0         -8        8         -242      16        519       24        4963
1         -18       9         -271      17        874       25        5604
2         -34       10        -282      18        1302      26        6195
3         -57       11        -268      19        1801      27        6715
4         -86       12        -219      20        2363      28        7144
5         -122      13        -124      21        2977      29        7463
6         -162      14        25        22        3628      30        7660
7         -204      15        237       23        4297      31        7732
========  ========  ========  ========  ========  ========  ========  ========

The gain is -1.3 dB at 3 kHz, -7.1 dB at 6 kHz and -21.6 dB at 9 kHz, and at
most -66 dB from 12 to 96 kHz, so nothing aliases into the 24 kS/s band. The
filter is deliberately narrower than the chip spectrum. It sets the shape of
the correlation peak, so one bias table serves pings of different spectral
shape (see Arrival accuracy).

Channel ``ch`` produces an output on frames with ``n mod 8 == ch``. At full
size exactly one channel-sample leaves per frame. With fewer than eight
channels, frames with ``n mod 8`` at or above N_CH give none. With ``m[k]`` the k-th newest mixed sample
(``m[0]`` from frame n):

- ``yi = sum(h[k] * mi[k])``, ``yq`` likewise, exact,
- ``i = sat((yi + 2**(s-1)) >>> s, 24)`` for ``s = DDC_SHIFT`` of 1 or more,
  and ``sat(yi, 24)`` for s = 0, and ``q`` likewise,
- ``tag`` is the tag of channel ch in frame n minus ``31 * 4096``,
- ``index``, ``run_len``, ``gap_lo`` and epoch are those of frame n.

A run can start on a frame that gives no channel-sample. The next
channel-sample then carries run_len 0 and the gap_lo of the earliest frame
that started a run since the channel-sample before it, so that the detector
sees every run start (see Messages). This happens only with fewer than eight
channels (the proof size), and two limits follow from it there. The gap
interval of the marker ends at the frame of that channel-sample, up to 8 -
N_CH frames after the frame that started the run, so a ping whose extent
begins in those frames also carries GAP. Run starts between two channel-samples
that together span 2**47 samples or more can wrap the index under an open
window, which association cannot tell from a marker before it.

Correlator
----------

Each channel keeps its last 2,048 baseband samples. A new channel-sample is
written first, then tap ``k`` (k = 0 newest) is read for k = 0 to T - 1, with
``T = max(4 * max(CODE_LEN), 256)``. For code ``c`` of ``L = CODE_LEN[c]``
chips, with chip value ``v(j) = +1`` for chip bit 0 and -1 for chip bit 1:

- ``ci = sum over k < 4L of v(L - 1 - k // 4) * i[k]``, ``cq`` likewise,
  35-bit signed and exact,
- ``energy = sum over k < 4L of i[k]**2 + q[k]**2``, 58-bit unsigned,
- ``tag = bb_tag - (32*L - 4) * 4096``.

A tap that has not been written since reset reads as zero. A code of length
0 gives ci = cq = energy = 0. The correlator emits one beat
per code, code 0 first, for every channel-sample, whether or not the code is
enabled.

Detector
--------

The detector of code c and channel ch is updated once per channel-sample of
that channel. Its state is reset when the block leaves reset, when RUN rises,
when its code is disabled, and when an update carries an epoch other than the
one stored with the state. A disabled code's detectors do nothing but stay
reset. A fresh detector has no history, an update count of 0, and is idle.

Power and cells
~~~~~~~~~~~~~~~

The power ``P = ci**2 + cq**2`` (70 bits) is stored as a cell with a 6-bit
exponent and a 33-bit mantissa: ``e = max(0, bitlen(P) - 33)``,
``m = P >> e``. Every later step uses the cell value ``V = m * 2**e``, not P.

With ``H(j)`` the cell value of the j-th previous update of this detector:

- the reference sum is ``S = H(9) + H(10) + ... + H(32)`` (24 cells behind
  8 guard cells),
- ``cross`` is true when ``V * 4096 > CFAR_ALPHA * S`` and
  ``V > FLOOR_M * 2**FLOOR_E`` and, unless GATE_SHIFT is 32 or more,
  ``V * 2**GATE_SHIFT >= 4 * L * energy``.

The energy gate rejects the ramp-in of a ping and the cross-correlation of
another beacon, whose power is far below what the signal energy in the code
span could give at a match. For a ping of another code whose chips overlap
the span of code c at some lag, with rectangular chips of four baseband
samples, the gate passes where ``C**2 * 2**GATE_SHIFT`` reaches L times the
number of overlapping chips, C being the aperiodic cross-correlation of the
two chip sequences at that lag. The interface specification (Fix records)
gives the limit that this sets on the code set.

Run conditions
~~~~~~~~~~~~~~

- ``clean``: ``run_len >= 32*L + 54``. The correlation span, with the filter
  span, lies in one contiguous run.
- ``armed``: ``run_len >= 32*L + 310`` and at least 32 earlier updates since
  the detector was reset, so all 32 history cells are clean too.

Update
~~~~~~

The steps of one update are these, in order.

1. If the update is not clean: a detector with an open window closes it, and
   emits its arrival with the CUT flag if it holds a candidate. The detector
   becomes idle (any holdoff ends). Go to step 5.
2. If a window is open, it has ``w`` samples so far. The previous sample
   ``n-1`` is tested as a local peak, ``V[n-2] < V[n-1] >= V[n]``. A peak is
   interpolated and offered to the candidate list. Then, if ``w`` equals
   ``N_w = 4L + W_DET``, the window closes: the detector emits its arrival if
   it holds a candidate and enters holdoff with a count of HOLDOFF. Otherwise
   ``w`` grows by one.
3. A detector that was already in holdoff before this update becomes idle if
   its count is 0, and otherwise its count falls by one.
4. An idle, armed detector with ``cross`` opens a window with ``w = 1``, an
   empty candidate list and the overflow flag clear.
5. The cell value becomes the newest history cell.

So a window spans the N_w samples from the one that opened it, a peak on its
last sample is confirmed by the next one, and HOLDOFF updates after the close
cannot open a window.

Interpolation
~~~~~~~~~~~~~

For a peak at sample ``n-1`` with ``a = V[n-2]``, ``b = V[n-1]``,
``c = V[n]``, let ``N = c - a`` and ``D = 2b - a - c``, which is positive. The
fraction of a baseband sample, in units of 2**-12, is
``delta = sign(N) * ((4096 * |N| + D) // (2 * D))``, in -2048 to 2048.

The parabola is biased on the correlation peak of the filtered chips, by up to
about 1.4 us over a baseband sample period. The bias is removed with a fixed
table ``B`` of 129 entries: ``corrected = delta - sign(delta) * B[|delta| >> 4]``.
The table is generated by ``scripts/gen_bias_table.py`` and written into
``rtl/lv_detect_bias.svh``. The generator times a single band-limited chip at 25 kHz in the bit-exact model at
512 delays over the decimation period, without the table. A single chip has no
code sidelobes, and the peak of a band-limited ping does not depend on the
carrier, so the table belongs to neither a code nor a carrier. The peak tag is ``tag[n] - 32768 + 8 * corrected``,
where ``tag[n]`` is the correlator tag of the current update. The entries
are these.

========  ========  ========  ========  ========  ========  ========  ========  ========  ========  ========  ========
``k``     ``B[k]``  ``k``     ``B[k]``  ``k``     ``B[k]``  ``k``     ``B[k]``  ``k``     ``B[k]``  ``k``     ``B[k]``
========  ========  ========  ========  ========  ========  ========  ========  ========  ========  ========  ========
0         -1        22        -62       44        -106      66        -125      88        -111      110       -62
1         -4        23        -64       45        -107      67        -125      89        -109      111       -59
2         -7        24        -67       46        -109      68        -125      90        -108      112       -56
3         -9        25        -70       47        -111      69        -125      91        -106      113       -53
4         -13       26        -72       48        -112      70        -125      92        -104      114       -50
5         -16       27        -73       49        -113      71        -125      93        -102      115       -46
6         -19       28        -75       50        -114      72        -124      94        -100      116       -43
7         -22       29        -78       51        -115      73        -124      95        -99       117       -40
8         -24       30        -80       52        -117      74        -123      96        -97       118       -36
9         -27       31        -82       53        -118      75        -123      97        -95       119       -33
10        -30       32        -85       54        -119      76        -122      98        -93       120       -30
11        -33       33        -87       55        -120      77        -122      99        -91       121       -26
12        -35       34        -89       56        -120      78        -121      100       -89       122       -22
13        -38       35        -91       57        -121      79        -120      101       -86       123       -18
14        -40       36        -93       58        -121      80        -120      102       -84       124       -14
15        -43       37        -95       59        -122      81        -119      103       -82       125       -10
16        -46       38        -97       60        -122      82        -118      104       -79       126       -7
17        -48       39        -98       61        -123      83        -117      105       -76       127       -2
18        -51       40        -101      62        -123      84        -116      106       -74       128       -1
19        -54       41        -102      63        -125      85        -115      107       -71
20        -56       42        -103      64        -125      86        -114      108       -68
21        -59       43        -105      65        -125      87        -112      109       -65
========  ========  ========  ========  ========  ========  ========  ========  ========  ========  ========  ========

Candidates
~~~~~~~~~~

The list holds at most four peaks with strictly rising cell values, oldest
first. A new peak is handled as follows:

- With an empty list it is appended.
- If it is higher than the newest entry, it is appended, or, with a full
  list, replaces the newest entry and sets the overflow flag. Then every entry
  from the front with ``value * 65536 < new * 4135`` is removed.
- Otherwise it is ignored.

The arrival is the first entry, which is the earliest peak within 12 dB of
the highest.

Messages
~~~~~~~~

An arrival carries code, channel, tag, epoch, enable count and the CUT and
overflow flags. Each code has a 4-bit enable count, 0 after reset, which
advances by one, modulo 16, in the cycle after the first cycle in which the
code's enable reads clear. A write that leaves the enable as it was does not
advance it. An arrival carries its code's count of the cycle in which it
leaves the detector, so an arrival that leaves while the enable reads clear,
or before, carries the count from before the clear.
After the updates of all codes for one channel-sample, the detector emits a
progress marker, after any arrivals of that channel-sample. The marker
carries:

- ``disc``, set when run_len is 0,
- ``gap_lo = gap_lo * 4096`` and ``gap_hi = index * 4096``,
- ``time = index * 4096``, except that while run_len is below 8 it holds the
  value ``gap_lo * 4096`` of the channel-sample with run_len 0 that began
  the run. This holds
  progress back until every channel has been updated after a gap, so each
  window cut by the gap has sent its arrival before association closes.

Arrival accuracy
----------------

A noise-free ping that meets the assumptions of the Levee-TDOA interface
specification (section Digitizer and ping), and whose envelope is shaped by a
low-pass that is flat to 12 kHz, is timed within 0.25 us at every carrier from
18 to 32 kHz, with W_DET of 64 or more, for every code of up to 511 chips
whose correlation, through the chip shape, stays more than 12 dB below its
main peak one chip or more from it. No code of 2, 3, 4, 6 or 8 chips meets
this. A code whose correlation has a peak ahead of the main peak within 12 dB
of it can be timed whole chips early, because first-path selection
(Candidates) takes that peak. The bias table was measured on pings of that
envelope, and every band-limited ping of the cases below has it. The bias
budget is 1 us of the 2 us. Sidelobes beside the main peak bias the
interpolation, which the table does not remove: up to 0.12 us for the 63-chip
Kasami codes and 0.02 us for the longer codes (``make bias-study``), and, in a
probe outside the make targets, 0.38 us for 0x00000001 of 8 chips, which does
not meet the condition.

A ping whose spectrum rolls off inside the band of the DDC filter, below
about 12 kHz from the carrier, is timed with a bias of its own shape, which
the table does not remove. The study in Filter choice gives up to 0.24 us for
pings shaped by low-passes flat to 6 and to 3 kHz (``make bias-study``).
Other shapes that the interface specification admits, such as chips through
a Gaussian, roll off more gradually across the band and are not covered by
the 0.25 us or by the 1 us budget.

A W_DET below 64 can close a window before the correlation peak of a short
code, which then gives an early arrival. The block gives the figures above
in the cases below, in which every channel of every record is checked.

.. list-table::
   :header-rows: 1

   * - test
     - ping
     - carrier (kHz)
     - chips
     - worst error (us)
   * - ``top_sweep_18k``
     - band-limited
     - 18
     - 63
     - 0.122
   * - ``top_sweep_21k``
     - band-limited
     - 21
     - 63
     - 0.122
   * - ``top_sweep_22k7``
     - band-limited
     - 22.7
     - 63
     - 0.122
   * - ``top_sweep_24k``
     - band-limited
     - 24
     - 63
     - 0.122
   * - ``top_sweep_27k``
     - band-limited
     - 27
     - 63
     - 0.122
   * - ``top_sweep_30k``
     - band-limited
     - 30
     - 63
     - 0.122
   * - ``top_sweep_32k``
     - band-limited
     - 32
     - 63
     - 0.122
   * - ``top_sweep_127``
     - band-limited
     - 19.5
     - 127
     - 0.092
   * - ``top_sweep_255`` (long)
     - band-limited
     - 28.5
     - 255
     - 0.020
   * - ``top_ping_511_18k`` (long)
     - band-limited
     - 18
     - 511
     - 0.012
   * - ``top_sweep_switched_24k``
     - hard-switched, edges at carrier peaks
     - 24
     - 63
     - 0.214
   * - ``top_sweep_63``
     - hard-switched, edges at random phase
     - 21.5
     - 63
     - 0.671
   * - ``top_carrier_32k``
     - hard-switched, edges at random phase
     - 32
     - 63
     - 0.112
   * - ``top_carrier_18k``
     - hard-switched, edges at random phase
     - 18
     - 63
     - 3.550 (known issue)

Long runs are marked (long) and are part of ``make test-long``. Float64
figures in this section come from ``make bias-study``, which sweeps 64 delays
over the decimation period for each entry.

Causes of the bias
~~~~~~~~~~~~~~~~~~

Without the bias table, a hard-switched ping (instantaneous phase steps,
box-car digitizer samples) was timed far worse on carriers that are a
multiple of 3 kHz. The study changed one thing at a time.

.. list-table:: Peak error without the table, 63-chip Kasami code, us
   :header-rows: 1

   * - carrier (kHz)
     - hard-switched, box-car
     - hard-switched, 80 kHz linear-phase digitizer
     - hard-switched, analytic mixing
     - band-limited ping
   * - 18
     - 4.51
     - 4.65
     - 1.36
     - 1.36
   * - 21
     - 3.95
     - 4.12
     - 1.36
     - 1.36
   * - 21.5
     - 2.10
     - 2.08
     - 1.36
     - 1.36
   * - 22.7
     - 1.63
     - 1.62
     - 1.36
     - 1.36
   * - 24
     - 3.53
     - 3.72
     - 1.36
     - 1.36
   * - 25
     - 1.41
     - 1.43
     - 1.36
     - 1.36
   * - 27
     - 3.21
     - 3.41
     - 1.37
     - 1.36
   * - 30
     - 3.03
     - 3.16
     - 1.38
     - 1.36
   * - 32
     - 1.42
     - 1.42
     - 1.38
     - 1.36

A band-limited digitizer changes nothing, so the box-car model is not the
cause. Mixing the analytic signal, which has no negative-frequency half,
removes the carrier dependence, so the cause is the mixer image. It cannot be
filtered out. The envelope of a hard-switched ping has sidelobes at twice the
carrier frequency from the carrier, which fall onto the carrier itself. When
twice the carrier is a multiple of the 6 kHz chip rate, that content
correlates with the code as the signal does, and it skews the peak by an
amount that goes as ``sin(2*psi)``, psi being the carrier phase at the chip
edges. A band-limited ping has no such content and its peak is the same at
every carrier.

For a hard-switched beacon on the 3 kHz grid, the error over the carriers
18, 21, 24, 27 and 30 kHz is 0.25 us with chip edges at a carrier peak or zero
crossing, 0.76 us at 4 degrees from one, 1.08 us at 6 degrees and 4.8 us at 45
degrees. Chip edges within 4 degrees of a peak or zero crossing keep the
error within the 1 us bias budget. ``top_sweep_switched_24k`` times such a
beacon with its edges at the carrier peaks.

Filter choice
~~~~~~~~~~~~~

The filter trades the bias over ping shapes against the peak's sharpness,
which decides the error under an echo and in noise. The study compares the
filter with two others of 63 taps, each with a table measured the same way.
The ping shapes are flat to 12, 6 and 3 kHz. The multipath case adds an echo
10 dB stronger and 8 ms later, at four echo phases. With the 127-chip Gold
code every filter reports the echo instead of the direct path. The noise case
times a 63-chip ping at 0 dB per-sample SNR over 600 runs and gives the
standard deviation about the noise-free time.

.. list-table::
   :header-rows: 1

   * - filter
     - worst over the three ping shapes (us)
     - echo, 255 chips (us)
     - echo, 511 chips (us)
     - 0 dB (us)
   * - Kaiser-windowed sinc, 5.6 kHz (chosen)
     - 0.24
     - 0.04
     - 4.98
     - 1.75
   * - Gaussian, 2.8 kHz
     - 0.09
     - 0.05
     - 6.66
     - 1.88
   * - least squares, flat to 6 kHz (previous)
     - 1.71
     - 0.05
     - 3.42
     - 1.42

The previous filter is flat to 6 kHz and leaves its transition band unweighted
up to 18 kHz, so a ping rolled off inside that band is timed with the shape of
its own spectrum, and it lets 12 to 18 kHz alias into the band. The Gaussian
of 2.8 kHz standard deviation is the least sensitive to the ping's shape but
has the broadest peak, which costs the most under an echo and in noise. The
chosen filter keeps the bias of the three ping shapes within budget and
loses less under an echo and in noise.

Multipath and overlapping codes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With an echo 10 dB stronger and 8 ms (48 chips) behind the direct path, the
echo's own correlation sidelobes at 47 to 49 chips of lag sit on the direct
peak. Relative to the direct peak they are ``sqrt(10) * |C(k)| / L``, with
``C(k)`` the code's aperiodic autocorrelation. The first path is reported only
while this keeps the direct peak within 12 dB of the echo, and the slope of
``C(k)`` across the peak moves the interpolated time.

.. list-table::
   :header-rows: 1

   * - test
     - chips
     - sidelobe level
     - outcome
   * - ``top_multipath``
     - 63
     - 0.35
     - echo reported (known issue)
   * - ``top_multipath_direct``
     - 63
     - 0.35
     - direct path, 0.25 us (echo carrier turned by 90 degrees)
   * - ``top_multipath_127``
     - 127
     - 0.32
     - echo reported (known issue)
   * - ``top_multipath_255``
     - 255
     - 0.06
     - direct path, 0.03 us
   * - ``top_multipath_511`` (long)
     - 511
     - 0.20
     - direct path, 4.98 us late, in the block as in the model (known issue)

For random-like codes the expected level is ``sqrt(10 * (L - 48)) / L``, which
is 0.22 at 127 chips, 0.18 at 255 and 0.13 at 511. Overlapping pings of other
codes act in the same way through their cross-correlation.

The sidelobe adds to the direct peak with the carrier phase between the two
paths, which the reflection sets, and its value depends on the echo's lag to a
fraction of a chip. A sidelobe of level s leaves the direct peak between ``1 -
s`` and ``1 + s`` of its own height, and the direct path is reported while
that is at least about ``sqrt(10) * 10**-0.6 = 0.79``. The cases above keep
the echo's carrier in phase with a delayed copy of the ping and its lag at
exactly 48 chips. ``top_multipath_direct`` turns the echo's carrier by 90
degrees, a phase picked from the study below as one at which the direct peak
of the 63-chip code stays 9.4 dB below the echo, so you see first-path
selection take the weaker, earlier peak. It is not a random draw.

``make multipath-study`` times each multipath case in the float64 front end
with the echo moved over 8 ms plus or minus half a chip (nine lags 4 input
samples apart) and its carrier turned over 16 phases, which is 144 pings of
eight channels for each code length. Each channel's first arrival counts as
the direct path when it lies nearer the direct path than the echo.

.. list-table::
   :header-rows: 1

   * - chips
     - pings
     - direct path reported (of 1,152 arrivals)
     - pings with the direct path on every channel
     - worst error of a direct arrival (us)
     - direct arrivals within 2 us
   * - 63
     - 144
     - 78.0 %
     - 110
     - 8.91
     - 29.1 %
   * - 127
     - 144
     - 66.0 %
     - 84
     - 29.73
     - 14.3 %
   * - 255
     - 144
     - 100 %
     - 144
     - 5.54
     - 46.7 %
   * - 511
     - 144
     - 100 %
     - 144
     - 18.41
     - 21.1 %

No code length meets the 2 us bound over this interval. The 255- and 511-chip
codes always report the direct path, with its peak down to 10.7 and 11.6 dB
below the echo, but off the whole-chip lag the slope of the echo's sidelobe
moves the interpolated peak by up to 5.5 us at 255 chips and 18.4 us at 511.
The 255-chip code holds within 2 us (0.045 us worst over the 16 phases) only
at exactly 48 chips of lag, which is the lag of ``top_multipath_255``. With 63
and 127 chips the echo is reported in 22 % and 34 % of the arrivals. These
misses are those of the float64 model of the same algorithm, so the algorithm
is at fault, not the target. The echo's sidelobe skews the three-point
parabola on the direct peak, and it can push that peak past the 12 dB limit.

At 0 dB per-sample SNR the block's rms arrival error in ``top_snr_0db`` is
1.76 us, against 1.76 us for the float64 model of the same chain (ratio 1.00,
limit 1.25). The 0 dB column of the filter trade gives the cost of the
narrower filter on a band-limited ping.

Two overlapping 63-chip beacons (``top_two_beacons``) are timed within 7.1 us,
and eight overlapping 511-chip beacons (``top_realrate_8x511``, long) within
11.8 us. With the previous filter these were 5.5 and 8.4 us. Both
miss 2 us through the other codes' cross-correlation, which the broader peak
turns into a larger time error, and both are known issues.

Association
-----------

Each geometry bank holds two values computed at COMMIT from the integer
register values A = APERTURE and c = SOUND_SPEED:

- the window ``W = ceil(A * 192000 / c)`` samples, at most 2**20 - 1 (also
  when c is 0),
- the scale ``K = (c * 2**25 + 192000) // 384000``.

There is one window per code. For code c with ``L = CODE_LEN[c]``:

- ``G = (4L + W_DET + 2) * 8 + 256`` samples,
- the window accepts tags ``t`` with ``-G*4096 <= t - t_a <= W*4096``,
- the ping extent is ``[t_a - G*4096, t_a + (W + 32L + 256)*4096]``,
- the window closes when a marker's time exceeds
  ``t_a + (W + 64L + 8*W_DET + 320) * 4096``.

Tags are compared by their difference modulo 2**60, read in one of three
ways:

- The window test reads ``t - t_a`` as a signed 60-bit value.
- The close rule reads the marker's time minus ``t_a`` as a value from
  -2**34 to 2**60 - 2**34 - 1. A marker never lies 2**22 samples before the
  window, but after a gap of up to 2**47 - 1 samples it can lie nearly 2**48
  samples after it.
- The gap test below reads ``t_a - gap_lo``, ``gap_lo - t_a`` and ``gap_hi -
  gap_lo`` as unsigned 60-bit values. A window's extent overlaps ``[gap_lo,
  gap_hi]`` when ``t_a - gap_lo`` is at most ``G*4096 + (gap_hi - gap_lo)``,
  where the extent starts inside the gap or the gap starts before ``t_a``,
  or when ``gap_lo - t_a`` is at most ``(W + 32L + 256)*4096``, where the gap
  starts inside the extent after ``t_a``. This holds for every gap that
  ingest accepts, and for a last discontinuity whose gap_lo lies less than
  2**47 samples before ``t_a``.

An arrival is handled as follows:

- While RUN is low, for a disabled code, another epoch or another enable
  count of its code, it is dropped and counted in ARR_DROPPED. An arrival
  that left its detector before its code was disabled is therefore dropped,
  also when the code is enabled again before the arrival reaches its window.
  Both counts are 4 bits, so an arrival that waits through 16 disables of
  its code or 16 rises of RUN is taken as current. A wait that long needs
  the sink to stall with the job queue full.
- With no open window for its code, it opens one with ``t_a`` its tag and the
  current bank.
- Inside the window, on a channel that has no arrival yet, it is added. On a
  channel that has one, it is dropped, counted in DUPLICATES and sets
  DUPLICATE.
- Outside the window it is dropped and counted in ARR_DROPPED.

No arrival from the detectors reaches the lower edge of the window, which is
a guard. An arrival leaves its detector at the latest with the update that
closes its window, N_w updates after the one that opened it, and its tag
lies within half a baseband sample of a sample inside that window. Arrivals of
one code reach association in the order of the frames that produced them.
When the arrival that opened the window left, a later arrival of the same code
therefore either had its own window open already, opened at most N_w
updates earlier, or had not yet opened one. Its tag lies at most
``8 * N_w + 8 + 7`` samples before ``t_a``, which counts the two
half-sample interpolations and the seven samples between the decimation
phases of two channels, plus the difference of the two cable delays, which is
below 256 samples. That is ``8 * N_w + 271`` samples at most, 1 less than G.
The association unit testbench drives arrivals onto the lower edge and one
tag unit beyond it directly.

An arrival that opens or joins a window sets GAP when it carries CUT, and
CAND_OVERFLOW when it carries the overflow flag. A marker with ``disc`` sets
GAP in every open window whose extent overlaps ``[gap_lo, gap_hi]`` and that
the same marker does not close, and becomes the last discontinuity. A gap
that a closing marker reports starts after the close bound, beyond the
extent, so the exception loses no overlap. A window that opens checks the last
discontinuity the same way. An arrival whose code or channel is at or above
N_CODES or N_CH is dropped and counted in ARR_DROPPED.

RUN, CODE_EN, the epoch and the enable count are judged when an arrival
reaches its window, after every earlier message. A close under the close
rule becomes due in the cycle in which association judges the marker that
passes the bound, three cycles after it takes the marker from its input. When RUN falls or a code is disabled, its open window
closes as ABORTED, unless its close is already due, and a marker neither
closes nor sets GAP in a window that is due to abort.
The abort stays due until its close has left, also when RUN or the enable is
set again before that. Closes leave at least 8 cycles apart, in the order in
which association queues them. A close under the close rule is queued in the
cycle in which it becomes due. Aborts that are due are queued one a cycle,
lowest code first, so an abort that falls due while others wait takes its
place among them by code. While an abort is due and not yet queued,
association takes no marker, and it queues no abort while a marker that it
has taken is still to be judged. A close under the close rule of another
window therefore leaves ahead of the aborts when association took its marker
before the first cycle in which RUN reads low or the enable reads clear, and
otherwise after all of them. An arrival for a
code whose close is due waits until that close has left, and every later
message waits behind it. A waiting arrival enters association, and a window
that it opens takes the current bank, when its wait ends. The close cycle is
the cycle in which the job is queued.

At the close, the reference channel is the one with the earliest tag, the
lowest channel on a tie. For every channel ``ch`` with an arrival:

- ``dt = t[ch] - t_ref``, 32-bit signed Q20.12 input samples,
- ``d = (dt * K + 2**31) >>> 32``, 32-bit signed Q11.20 metres.

Both are 0 for channels without an arrival. FEW is set when fewer than five
channels have arrivals. The job queue holds 16 jobs.

Floating-point engine
---------------------

The engine computes binary32 with round-to-nearest-even and gives the bits
that the softfloatpy package (Berkeley SoftFloat 3) gives. It has 128
registers and 8 predicates. A microword issues one main operation and one
long operation per cycle. A main operation issued in cycle t can be used by
any operation issued in cycle t + 6 or later, and a long operation by one
issued in cycle t + 16 or later. ``neg(x)`` flips the sign bit.

=========== ===============================================================================
operation   result
=========== ===============================================================================
FMA         ``f32_mul_add(A', B, C')``
ADD         ``f32_add(A', B')``
MUL         ``f32_mul(A', B)``
CVT         ``i32_to_f32(ext)`` times ``2**-scale``, an exact exponent change, +0 stays +0
LDX         the 32 bits of ``ext``
CMP         predicate ``pred`` set to ``f32_lt_quiet``, ``f32_le_quiet``, ``f32_eq`` of A and B, or A not finite; ORed with the predicate's value at issue when ``sticky``
SEL         A when predicate ``pred`` is set at issue, otherwise B
ABS         A with the sign bit clear
NEG         ``neg(A)``
CPYS        A with the sign bit of B
MOV         A
DIV (long)  ``f32_div(A, B)``
SQRT (long) ``f32_sqrt(A)``
=========== ===============================================================================

``A'`` is ``neg(A)`` when ``neg_a`` is set. ``neg_c`` negates the addend,
``C`` for FMA and ``B`` for ADD. Both flags are ignored by the other
operations. Every NaN result of FMA, ADD, MUL, DIV and SQRT is the quiet NaN
0x7FC00000, as softfloatpy gives it, while the sign operations work on the
bits of a NaN like those of any other value. The schedule places a sticky
CMP at least six cycles after the previous CMP of the same predicate, so the
value it is ORed with is the same at issue and at write. A long operation
issued to a busy unit is dropped, and the schedule never does this. A CMP or SEL reads predicates with the same
latency rule as registers. A divide or square root keeps its unit busy for 16
cycles, and the two units run beside each other and beside the main pipeline.

Solver
------

The solver program, its operation list and its constant latency are described
in the Levee-TDOA solver specification.
