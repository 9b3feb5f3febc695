Levee-USBL interface specification
==================================

Levee-USBL finds the direction of each beacon ping across a compact array of
up to eight hydrophones. It measures the carrier phase of every element at the
correlation peak and resolves the integer cycles between elements with the
time difference of the peaks. It returns one direction record per ping. The
block reuses the Levee-TDOA front end (ingest, DDC, correlator, detector and
association) and its binary32 engine, so wherever this document says that a
behaviour is as in Levee-TDOA, the Levee-TDOA interface specification applies
word for word with hydrophones read as elements. The arithmetic that decides
every field of a record is given in the Levee-USBL datapath specification.

Parameters
----------

``lv_usbl_top`` has the parameters of ``lv_top``, with the same full-size and
proof values.

=============  =========  ======  ==========================================
parameter      full size  proofs  meaning
=============  =========  ======  ==========================================
``N_CH``       8          2       array elements
``N_CODES``    8          2       beacon codes
``MAX_TAPS``   2044       8       correlator taps, 4 per chip of the longest code
=============  =========  ======  ==========================================

Ports
-----

The ports are those of ``lv_top``. The block has one clock and one
synchronous, active-low reset, and every input is sampled and every output
changes on the rising edge of ``clk``.

=====================  =========  ================  ===========================================
port                   direction  width             description
=====================  =========  ================  ===========================================
``clk``                in         1                 clock, 450 MHz in the reference flow
``rst_n``              in         1                 synchronous reset, active low
``s_axis_tdata``       in         48 + 24 * N_CH    sample frame
``s_axis_tvalid``      in         1                 frame valid
``s_axis_tready``      out        1                 frame accepted when high with tvalid
``paddr``              in         12                APB4 byte address
``psel``               in         1                 APB4 select
``penable``            in         1                 APB4 access phase
``pwrite``             in         1                 APB4 write
``pwdata``             in         32                APB4 write data
``pstrb``              in         4                 APB4 write strobes
``pprot``              in         3                 APB4 protection, ignored
``prdata``             out        32                APB4 read data
``pready``             out        1                 APB4 ready
``pslverr``            out        1                 APB4 error
``m_axis_tdata``       out        64                direction record beat
``m_axis_tvalid``      out        1                 beat valid
``m_axis_tready``      in         1                 beat accepted when high with tvalid
``m_axis_tlast``       out        1                 high on the eighth beat of a record
``irq``                out        1                 level interrupt
=====================  =========  ================  ===========================================

Reset acts as in Levee-TDOA. While ``rst_n`` is low, ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are low, and every
register returns to its reset value. A reset that comes while a record is
leaving ends that record: the beats taken before reset stand, the rest is
lost, no beat of it carries ``tlast``, and the first record after reset has
sequence number 0. A frame or an APB access in the first cycle after
``rst_n`` rises is taken as in any later cycle.

Sample frames and time
----------------------

Frames, index checks, gaps, wraps, stale frames, RUN and time tags behave as
in the sections Sample frames and Time of the Levee-TDOA interface
specification. CABLE_DELAY removes each element's delay from its time tags,
and the block also removes the carrier rotation of that delay from its phase,
so the delay register must hold the element's whole delay, cable, preamplifier
and digitizer together.

Ping
~~~~

The block takes the ping's phase at the correlation peak, so it assumes a
band-limited ping only: the beacon shapes its chips before it mixes them to
the carrier, as the section Digitizer and ping of the Levee-TDOA interface
specification describes. A hard-switched ping is timed well enough to resolve
the integers, but its in-band mirror image turns the peak phase by up to about
0.003 turn at 18 kHz, as the section Limits of the Levee-USBL datapath
specification gives. The reference arrival tag is timed as the section
Arrival accuracy of the Levee-TDOA datapath specification gives, with its
condition on the code.

Array
-----

The element coordinates are given in the array frame, as signed Q8.24 metres,
and every element must lie within 1 m of the frame's origin. The aperture, the
largest distance between two elements that take part, must be at most 0.5 m.
The direction u is a unit vector in the array frame that points from the array
to the source.

The array works in one of two modes, chosen per bank in ARRAY:

- 3D mode needs at least four elements that take part, not all in one plane.
  The block solves all three components of u.
- Planar mode needs at least three elements that take part, not all on one
  line, and every element must lie in the plane z = 0 of the array frame. The
  z coordinates are not read. The block solves u_x and u_y and completes u_z
  on the side given by ARRAY.BELOW (u_z >= 0 when clear, u_z <= 0 when set).

An element takes part in a ping when its bit is set in the element mask of the
ping's bank and it has an arrival in the ping's window.

Registers
---------

The register file follows the rules of the Levee-TDOA interface specification
(section Registers): 32-bit registers at word addresses, PSLVERR on unlisted
addresses and on writes to read-only registers, byte strobes, bits outside the
fields read 0, and the three classes static, live and shadowed. Addresses of
elements or codes at or above N_CH or N_CODES answer PSLVERR.

=========  ======================  ======  ==========  ==========================================================
offset     name                    class   reset       fields
=========  ======================  ======  ==========  ==========================================================
0x000      ID                      RO      see         ``[31:0]`` 0x4C565553
0x004      CTRL                    live    0           ``[0]`` RUN. ``[1]`` COMMIT, write 1 to request a commit, reads 0
0x008      STATUS                  RO      0           ``[0]`` RUN. ``[1]`` GEOM_PENDING. ``[2]`` current bank. ``[12:8]`` records in the queue. ``[19:16]`` epoch
0x00C      CODE_EN                 live    0           ``[N_CODES-1:0]`` code enables
0x010      IRQ_STATUS              W1C     0           causes, as in Levee-TDOA
0x014      IRQ_ENABLE              live    0           ``[5:0]`` one enable per cause
0x018      IRQ_THRESHOLD           live    1           ``[4:0]`` released records that raise QUEUE
0x01C      VERSION                 RO      see         ``[15:8]`` major release, 0. ``[7:0]`` minor release, 1
0x020      NCO_FWORD               static  0           ``[31:0]`` carrier frequency word, f_c / 192,000 * 2**32
0x024      DDC_SHIFT               static  17          ``[4:0]`` right shift of the decimating filter output
0x028      W_DET                   static  384         ``[11:0]`` detection window beyond the code length, baseband samples, 64 or more
0x02C      HOLDOFF                 static  2428        ``[15:0]`` samples after a window closes in which no window opens
0x030      CFAR_ALPHA              live    2048        ``[15:0]`` unsigned Q4.12 multiplier of the reference sum
0x034      CFAR_FLOOR              live    0           ``[15:0]`` mantissa, ``[21:16]`` exponent of the absolute power floor
0x038      GATE_SHIFT              live    4           ``[5:0]`` energy gate
0x03C      MARGIN_LIMIT            live    0x4000      ``[15:0]`` unwrap margin limit, unsigned Q0.16 cycles
0x040+4c   CODE_LEN[c]             static  0           ``[8:0]`` chips in code c, 1 to MAX_TAPS / 4
0x060+4ch  CABLE_DELAY[ch]         static  0           ``[19:0]`` unsigned Q8.12 input samples
0x080+4ch  ELEM_X[ch]              shadow  0           ``[31:0]`` signed Q8.24 metres
0x0A0+4ch  ELEM_Y[ch]              shadow  0           ``[31:0]`` signed Q8.24 metres
0x0C0+4ch  ELEM_Z[ch]              shadow  0           ``[31:0]`` signed Q8.24 metres
0x0E0      SOUND_SPEED             shadow  0           ``[26:0]`` unsigned Q11.16 metres per second
0x0E4      APERTURE                shadow  0           ``[26:0]`` unsigned Q11.16 metres
0x0E8      ARRAY                   shadow  0           ``[N_CH-1:0]`` element mask. ``[8]`` PLANAR. ``[9]`` BELOW
0x0EC      RESIDUAL_LIMIT          live    0x3E000000  ``[31:0]`` binary32 limit of the residual rho, cycles (0.125)
0x0F0      NORM_LIMIT              live    0x3D4CCCCD  ``[31:0]`` binary32 limit of ``| |v| - 1 |`` in 3D mode (0.05)
0x100+4k   COUNTER[k]              RO      0           ``[31:0]`` wrapping event counts, as in Levee-TDOA
0x140+4ch  PHASE_TRIM[ch]          shadow  0           ``[15:0]`` signed phase calibration, turns * 2**16
0x400+64c  CODE_CHIPS[c]           static  0           16 words per code, as in Levee-TDOA
=========  ======================  ======  ==========  ==========================================================

The counters, the interrupt causes and IRQ_THRESHOLD are those of Levee-TDOA,
with records in place of fixes. Software finds the offsets, fields, reset
values and record layout as C macros in ``include/lv_usbl_regs.h``. Their
names begin with ``LVU_``, so the header can be included beside the Levee-TDOA
one.

Geometry banks
~~~~~~~~~~~~~~

The shadowed registers (ELEM_X, ELEM_Y, ELEM_Z, SOUND_SPEED, APERTURE, ARRAY
and PHASE_TRIM) are copied into one of two banks by COMMIT, under the rules of
the section Geometry banks of the Levee-TDOA interface specification. A window
keeps the bank that was current when it opened until its record has been
built, through the unwrap and the direction solve. Each commit computes the
bank's association window W from APERTURE and SOUND_SPEED as Levee-TDOA does,
and the association of this block widens it as the datapath specification
gives.

Static registers while records are pending
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unwrap and the direction solve read NCO_FWORD and CABLE_DELAY when they
take a job. A static register can be written only while RUN is low, but jobs
closed before RUN fell may still be waiting then. To have every record of a run
computed with the run's settings, write static registers only after the last
record of the run has been offered. Clearing RUN closes every open window, a
few tens of cycles after the CTRL write (the delay is given in the section
Latency of the Levee-TDOA interface specification), and each record is offered
T_UFIX cycles after its close. STATUS counts only the records that have
reached the record queue, so a STATUS record count of 0 alone does not show
that the run's records have all been offered.

Direction records
-----------------

Every ping of an enabled code gives one record of eight 64-bit beats on
``m_axis``, ``tlast`` on the eighth, under the provisos on the code set and
the ping's correlation that the Levee-TDOA interface specification gives (Fix
records). Records leave in the order of their sequence numbers.

====  ===========  ============================================================================
beat  bits         content
====  ===========  ============================================================================
0     ``[11:0]``   status
0     ``[15:12]``  count of elements that take part
0     ``[18:16]``  code
0     ``[19]``     geometry bank
0     ``[22:20]``  reference element, the one with the earliest arrival
0     ``[23]``     PLANAR of the bank
0     ``[31:24]``  element mask, bit ch set where element ch takes part
0     ``[63:32]``  sequence number, from 0 after reset
1     ``[59:0]``   reference arrival tag; ``[63:60]`` are 0
2     ``[31:0]``   u_x, binary32, array frame
2     ``[63:32]``  u_y
3     ``[31:0]``   u_z
3     ``[63:32]``  residual rho, binary32 cycles
4     ``[31:0]``   F of element 0, signed Q12.20 cycles; ``[63:32]`` element 1
5     ``[31:0]``   F of element 2; ``[63:32]`` element 3
6     ``[31:0]``   F of element 4; ``[63:32]`` element 5
7     ``[31:0]``   F of element 6; ``[63:32]`` element 7
====  ===========  ============================================================================

F of element i is its fine phase difference against the reference element, in
carrier cycles. It is 0 for the reference element and for every element that
does not take part. The reference element is the earliest arrival of the
window, even when its bit is clear in the element mask.

=====  ==================  ===================================================================
bit    name                meaning
=====  ==================  ===================================================================
0      VALID               the direction fields hold a solution
1      SINGULAR            the elements that take part are coplanar (3D) or collinear (planar), or nearly so for their spread and the reference element's distance
2      CLAMPED             planar mode: u_x**2 + u_y**2 exceeded 1 and u_z was set to 0
3      FEW                 fewer than 4 (3D) or 3 (planar) elements take part
4      RESIDUAL            rho exceeds RESIDUAL_LIMIT, or in 3D mode ``| |v| - 1 |`` exceeds NORM_LIMIT
5      GAP                 a gap in the sample index overlaps the ping
6      ABORTED             the window was closed by RUN falling or its code being disabled
7      DUPLICATE           an element gave a second arrival inside the window
8      LATE                the record queue was full when the record was finished
9      CAND_OVERFLOW       a detector had more rising peaks than it can hold
10     NONFINITE           the solve gave a direction that is not finite
11     MARGIN              some element's phase and coarse cycles disagree by more than MARGIN_LIMIT
=====  ==================  ===================================================================

VALID is set unless SINGULAR, FEW, GAP, ABORTED or NONFINITE is set. When
VALID is clear, u_x, u_y, u_z and rho hold the quiet NaN 0x7FC00000. CLAMPED
and RESIDUAL appear only beside VALID. MARGIN, DUPLICATE, CAND_OVERFLOW and
LATE can appear on any record. An ABORTED record is not solved.

Latency
-------

A window closes in the cycle in which association queues its job, as in
Levee-TDOA. The first beat of the record is offered on ``m_axis`` exactly
T_UFIX = 10,000 cycles after the close, for every status, every input
backpressure and every occupancy of the internal queues, provided the sink has
taken every earlier record by then. The rules for a record held up by the sink
and for a full record queue (LATE) are those of the section Latency of the
Levee-TDOA interface specification, with T_UFIX in place of T_FIX.

Targets
-------

The block is held to the targets below for noise-free band-limited pings of a
distant source, carriers of 18 to 32 kHz, directions within 60 degrees of the
array axis (+z) and test arrays of 10 cm aperture or more, in 3D and in planar
mode, unless a row says otherwise. A test array must also span at least half a
carrier wavelength across its thinnest direction, in the sense that the
smallest eigenvalue of its centred moment matrix N (see the section Direction
solve of the Levee-USBL datapath specification) is at least a quarter of the
wavelength squared. The truth is the plane wave that the testbench's source
sends. Each target holds at every carrier and code length that the block
supports. The limits under which they do not hold (Doppler, paths whose
sidelobe reaches the direct peak, hard-switched pings, near sources, slips on
an element of leverage near 1, and arrays flatter than a test array) are given
in the section Limits of the Levee-USBL datapath specification.

=======================  ===============================================================================
use                      acceptance
=======================  ===============================================================================
integers                 over 64 fractional delays, no element's integer cycle count is wrong, and every F is within 0.001 cycle of the truth
direction                over the same pings, u is within 0.05 degree of the true direction
noise                    at 0 dB per-sample SNR the rms direction error is at most 1.25 times that of a NumPy float64 model of the same algorithm on the same samples; at the SNR where that model slips integers on about 1 % of elements, the block slips no more often than the model
constant latency         every record, good or failed, leaves exactly T_UFIX after its window closes
several beacons          eight full-length codes with overlapping pings at 192 kS/s: no frame dropped, every ping reported
degenerate arrays        a coplanar set in 3D mode and a collinear set in planar mode are SINGULAR in every orientation
slipped integer          a one-cycle error forced on any one element of a redundant array, one that stays solvable with any single element removed, is flagged
=======================  ===============================================================================

On every array, however flat, a VALID direction is within 0.05 degree of a
float64 solve of the same F by the same algorithm. The flatness at which
SINGULAR is set, and the band in which it can go either way, are given in the
section Direction solve of the Levee-USBL datapath specification.
