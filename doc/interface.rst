Levee-TDOA interface specification
==================================

Levee-TDOA takes sample frames from eight synchronized hydrophone digitizers,
finds the first arrival of up to eight BPSK beacon codes on every channel,
associates the arrivals of each ping, solves for the beacon position and
returns one fix record per ping. This document gives everything that can be
seen at the ports and registers. The arithmetic that decides the values in a
fix record is given exactly in the Levee-TDOA datapath specification, so that
you can build a bit-exact model of the block from the two documents.

Parameters
----------

``lv_top`` has three parameters. The full-size values are the product. The
proof values are used by the formal proofs only.

=============  =========  ======  ==========================================
parameter      full size  proofs  meaning
=============  =========  ======  ==========================================
``N_CH``       8          2       hydrophone channels
``N_CODES``    8          2       beacon codes
``MAX_TAPS``   2044       8       correlator taps, 4 per chip of the longest code
=============  =========  ======  ==========================================

Ports
-----

The block has one clock and one synchronous, active-low reset. Every input is
sampled and every output changes on the rising edge of ``clk``.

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
``m_axis_tdata``       out        64                fix record beat
``m_axis_tvalid``      out        1                 beat valid
``m_axis_tready``      in         1                 beat accepted when high with tvalid
``m_axis_tlast``       out        1                 high on the eighth beat of a record
``irq``                out        1                 level interrupt
=====================  =========  ================  ===========================================

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``,
``pslverr`` and ``irq`` are low, so no port accepts or offers a transfer. All
registers return to their reset values. Reset clears control state only. The
contents of the delay lines, the detector history and the fix queue are not
cleared, and the block never uses them before it has written them again after
reset.

A reset that comes while a record is leaving on ``m_axis`` ends that record.
The beats that the sink took before reset stand, the rest of the record is
lost, and no beat of it carries ``tlast``. The queue is empty after reset, and
the first record after it has sequence number 0.

Sample frames
-------------

A frame is one beat of ``s_axis``. Bits ``[47:0]`` hold the 48-bit sample
index stamped by the digitizers, and bits ``[48 + 24*ch +: 24]`` hold the
signed two's-complement sample of channel ``ch``. The digitizers deliver
192,000 frames a second. The block accepts at most one frame in eight cycles
and holds ``s_axis_tready`` low while the data path behind it is full. You can
therefore send frames faster than real time in a test, and the block paces
them.

The block compares each frame's index with the last accepted index, as a
48-bit signed difference ``d``. Frames dropped while RUN is low and stale
frames do not change the last accepted index.

==========  ==============================================================
``d``       outcome
==========  ==============================================================
1           contiguous. An index that wraps from 2**48 - 1 to 0 is contiguous and counted as a wrap.
greater     gap. The frame is accepted, counted as a gap and starts a new contiguous run.
0 or less   stale. The frame is consumed and dropped, counted and flagged in IRQ_STATUS.STALE.
==========  ==============================================================

While RUN is low, frames are consumed and dropped and counted as stopped. A
frame is judged by the value of RUN in the cycle in which it is accepted. The
first frame accepted after any cycle with RUN low starts a new contiguous run,
even when its index follows the last accepted one, because samples from
before the pause remain in the filters. The first frame
after reset is compared with nothing and also starts a run.

A ping that overlaps a gap is reported with the GAP status bit and VALID
clear. A gap never shifts the time of a later ping.

Time
----

The block reports times as 60-bit tags in units of 2**-12 of an input sample
period. A tag is the sample index times 4096, and tag arithmetic is modulo
2**60. The cable delay of each channel (CABLE_DELAY) is subtracted from every
tag of that channel, so tags refer to the arrival of sound at the hydrophone.
The reported arrival time of a code is the time at which its first chip
arrived.

Digitizer and ping
~~~~~~~~~~~~~~~~~~

The block meets its timing accuracy only when the digitizers and the beacons
behave as follows.

- Each digitizer, with its hydrophone and preamplifier, has linear phase and a
  flat response across the carrier plus or minus 12 kHz, and it band-limits
  its output below 96 kHz. Its group delay is a constant number of input
  samples, which you add to the cable delay in CABLE_DELAY.
- The beacon shapes its chips before it mixes them up to the carrier. The
  complex envelope of the ping is the chip sequence through a real,
  linear-phase low-pass pulse, times a constant phase, and its spectrum is at
  least 60 dB below its peak at offsets of 18 kHz or more from the carrier.
  The arrival time is that of the centre of the pulse on the first chip edge.

These are properties of the transmitted ping that you can ask of a beacon
supplier. No band limit at the receiver can stand in for the second one. A
beacon that switches the carrier phase instantaneously puts part of its
spectrum through 0 Hz and back onto the carrier, inside the band, where it
distorts the correlation peak. On a carrier that is a multiple of 3 kHz (and
within about 1/(code duration) of one), every chip edge falls at the same
carrier phase, so the distortion adds up over the code. The error then goes
as ``|sin(2*psi)|``, where psi is the carrier phase at the chip edges. A
hard-switched beacon is timed within the specification only if its chips
change sign within the tolerance on psi, from a carrier peak or zero
crossing, that the Levee-TDOA datapath specification gives with the measured
figures.

Registers
---------

The registers are 32 bits wide at word addresses. Reads and writes of any
address not listed answer PSLVERR, as does a write to a read-only register.
``pready`` is high in the access phase of every transfer, so every access
takes two cycles. Write strobes select the bytes that are written. A rejected
write changes nothing. Bits outside the listed fields read 0 and ignore
writes.

Registers fall into three classes:

- Static registers can be written only while RUN is low. A write while RUN is
  high answers PSLVERR and changes nothing.
- Live registers take effect on the cycle after the write.
- Shadowed registers (the geometry) are copied into an active bank by COMMIT.

=========  ======================  ====== ======  =============================================================
offset     name                    class  reset   fields
=========  ======================  ====== ======  =============================================================
0x000      ID                      RO     see     ``[31:0]`` 0x4C565444
0x004      CTRL                    live   0       ``[0]`` RUN. ``[1]`` COMMIT, write 1 to request a commit, reads 0
0x008      STATUS                  RO     0       ``[0]`` RUN. ``[1]`` GEOM_PENDING. ``[2]`` current bank. ``[12:8]`` records in the queue. ``[19:16]`` epoch, 0 after reset and advanced when RUN rises
0x00C      CODE_EN                 live   0       ``[N_CODES-1:0]`` code enables
0x010      IRQ_STATUS              W1C    0       causes, see below
0x014      IRQ_ENABLE              live   0       ``[5:0]`` one enable per cause
0x018      IRQ_THRESHOLD           live   1       ``[4:0]`` released records that raise QUEUE
0x01C      VERSION                 RO     see     ``[15:8]`` major release, 1. ``[7:0]`` minor release, 0
0x020      NCO_FWORD               static 0       ``[31:0]`` carrier frequency word, f_c / 192,000 * 2**32
0x024      DDC_SHIFT               static 17      ``[4:0]`` right shift of the decimating filter output
0x028      W_DET                   static 384     ``[11:0]`` detection window beyond the code length, baseband samples
0x02C      HOLDOFF                 static 2428    ``[15:0]`` samples after a window closes in which no window opens
0x030      CFAR_ALPHA              live   2048    ``[15:0]`` unsigned Q4.12 multiplier of the reference sum
0x034      CFAR_FLOOR              live   0       ``[15:0]`` mantissa, ``[21:16]`` exponent of the absolute power floor
0x038      GATE_SHIFT              live   4       ``[5:0]`` energy gate, see the datapath specification
0x040+4c   CODE_LEN[c]             static 0       ``[8:0]`` chips in code c, 1 to 511
0x060+4ch  CABLE_DELAY[ch]         static 0       ``[19:0]`` unsigned Q8.12 input samples
0x080+4ch  GEOM_X[ch]              shadow 0       ``[31:0]`` signed Q20.12 metres
0x0A0+4ch  GEOM_Y[ch]              shadow 0       ``[31:0]`` signed Q20.12 metres
0x0C0+4ch  GEOM_Z[ch]              shadow 0       ``[31:0]`` signed Q20.12 metres
0x0E0      SOUND_SPEED             shadow 0       ``[26:0]`` unsigned Q11.16 metres per second
0x0E4      APERTURE                shadow 0       ``[26:0]`` unsigned Q11.16 metres
0x100+4k   COUNTER[k]              RO     0       ``[31:0]`` wrapping event counts, see below
0x400+64c  CODE_CHIPS[c]           static 0       16 words per code, chip j in bit ``j % 32`` of word ``j / 32``
=========  ======================  ====== ======  =============================================================

A chip bit of 0 is transmitted as +1 and a chip bit of 1 as -1. Chip 0 is
transmitted first. Bit 31 of word 15 is stored and not used. CODE_LEN must
not exceed MAX_TAPS / 4, the chips that the correlator holds (511 at full
size, 2 at the proof size), although the field accepts up to 511. W_DET must
be 64 or more for the timing accuracy of the Levee-TDOA datapath
specification (Arrival accuracy), because a smaller window can close before
the correlation peak of a short code. Addresses of channels or codes at or
above N_CH or N_CODES answer PSLVERR.

Counters
~~~~~~~~

=====  ===========  ===============================================================
k      name         counts
=====  ===========  ===============================================================
0      FRAMES       frames accepted
1      STOPPED      frames dropped while RUN is low
2      GAPS         accepted frames that follow a gap
3      STALE        stale frames dropped
4      WRAPS        contiguous frames whose index wrapped to 0
5      ARR_DROPPED  arrivals dropped by association (RUN low, code disabled now or since the arrival left its detector, old epoch, outside the window)
6      DUPLICATES   arrivals dropped because their channel already has one in the window
7      RECORDS      fix records written to the queue
8      LATE         records marked LATE
=====  ===========  ===============================================================

The frame counters (FRAMES, STOPPED, GAPS, STALE and WRAPS) count a frame
when ingest classifies it, which happens once the DDC has taken every sample
of the previous frame. A read sees a frame whose ``s_axis`` handshake was in
cycle a when the read's setup phase is in cycle a + 4 or later and the DDC
was idle. The DDC can hold a frame back for up to one frame's processing, so
the count can lag its handshake by a few hundred cycles. It never lags past
the next handshake, because ``s_axis_tready`` stays low until the previous
frame has been counted. A read whose setup phase is one cycle or more after
the handshake of frame n + 1 therefore includes frame n.

Geometry banks
~~~~~~~~~~~~~~

The block holds two active copies (banks) of the geometry registers. Bank 0
is current after reset. Writing COMMIT copies the shadow registers into the
bank that is not current, once no open window, queued job or solve still uses
it, and then makes that bank current. The first commit after reset therefore
fills bank 1. A window uses the bank that
was current when it opened, until its record has been built. While both banks
are in use, the commit waits and STATUS.GEOM_PENDING is high. A COMMIT
written while one is pending is merged into it. A window takes the bank that
is current in the cycle in which its opening arrival enters association, so
when a commit makes the other bank current in that same cycle, the window
keeps the old bank and the commit applies to windows opened later. A commit
never writes the bank of such a window, because that bank is still current. Each commit
also computes the bank's association window (see the datapath specification),
which takes at most 64 cycles. STATUS.GEOM_PENDING stays high until the bank
is current. You must commit once before the first ping.

Interrupt
~~~~~~~~~

``irq`` is the OR of the causes in IRQ_STATUS masked by IRQ_ENABLE. It is
driven from a register, so it follows a change of IRQ_STATUS, IRQ_ENABLE or
IRQ_THRESHOLD one cycle later.

=====  ========  ======  ============================================================================
bit    name      kind    raised by
=====  ========  ======  ============================================================================
0      QUEUE     level   at least IRQ_THRESHOLD released records are waiting in the queue; not cleared by a write
1      STALE     sticky  a stale frame
2      GAP       sticky  an accepted frame after a gap
3      LATE      sticky  a record marked LATE
4      DROP      sticky  an arrival dropped by association, a duplicate included
5      SLVERR    sticky  an APB access that answered PSLVERR
=====  ========  ======  ============================================================================

Writing 1 to a sticky bit clears it. When a write clears a bit in the same
cycle as a new event sets it, the bit stays set.

Fix records
-----------

Every ping of an enabled code gives one fix record of eight 64-bit beats on
``m_axis``, ``tlast`` on the eighth, provided the energy gate rejects every
cross-correlation between enabled codes, and provided the ping's correlation
rises sharply enough to cross the detection rule (datapath specification,
Power and cells). A code of 96 or more equal chips never does at the reset
GATE_SHIFT and CFAR_ALPHA. For the gate to reject them, for every two enabled
codes, with L the length of the first and m the chips of the second inside its
span at a given lag, the aperiodic cross-correlation C of their chip sequences
at that lag must satisfy ``C**2 * 2**GATE_SHIFT < L * m`` with a margin for
the chip shape (see the datapath specification, Power and cells). Short codes
at a small GATE_SHIFT can break it. A ping can then open windows of other
codes, a record can hold arrivals of no single ping, and a ping can be left
without a record of its own. Records leave in the order of their sequence
numbers.

====  ===========  ============================================================================
beat  bits         content
====  ===========  ============================================================================
0     ``[11:0]``   status
0     ``[15:12]``  arrival count
0     ``[18:16]``  code
0     ``[19]``     geometry bank
0     ``[22:20]``  reference channel
0     ``[31:24]``  channel mask, bit ch set where channel ch has an arrival
0     ``[63:32]``  sequence number, from 0 after reset
1     ``[59:0]``   reference arrival tag; ``[63:60]`` are 0
2     ``[31:0]``   x, binary32 metres, hydrophone frame
2     ``[63:32]``  y
3     ``[31:0]``   z
3     ``[63:32]``  range from the fix to the reference hydrophone, binary32 metres
4     ``[31:0]``   dt of channel 0, signed Q20.12 input samples; ``[63:32]`` channel 1
5     ``[31:0]``   dt of channel 2; ``[63:32]`` channel 3
6     ``[31:0]``   dt of channel 4; ``[63:32]`` channel 5
7     ``[31:0]``   dt of channel 6; ``[63:32]`` channel 7
====  ===========  ============================================================================

The arrival time of channel ch is the reference tag plus dt of channel ch. The
dt field is 0 for the reference channel and for every channel without an
arrival.

=====  ==================  ===================================================================
bit    name                meaning
=====  ==================  ===================================================================
0      VALID               the position fields hold a fix
1      SINGULAR            the hydrophones that take part are coplanar, collinear or nearly so
2      NEG_RADICAND        the constraint step met a negative radicand, clamped to 0
3      FEW                 fewer than five arrivals
4      DIVERGED            a Taylor iteration grew the cost; the Chan fix is reported
5      GAP                 a gap in the sample index overlaps the ping
6      ABORTED             the window was closed by RUN falling or its code being disabled
7      DUPLICATE           a channel gave a second arrival inside the window
8      LATE                the fix queue was full when the record was finished
9      CAND_OVERFLOW       a detector had more rising peaks than it can hold
10     NONFINITE           the solve gave a position that is not finite
11     AMBIGUOUS           another position may fit the range differences as well as the fix
=====  ==================  ===================================================================

VALID is set unless SINGULAR, FEW, GAP, ABORTED or NONFINITE is set. When
VALID is clear, x, y, z and range hold the quiet NaN 0x7FC00000. An ABORTED
record is not solved. AMBIGUOUS appears only beside VALID, because the
reported fix still solves the equations. The solver specification gives the
rules for SINGULAR and AMBIGUOUS.

Latency
-------

A window closes in the cycle in which association queues its job, under the
close rule given in the Association section of the datapath specification.
The first beat of the record is offered on ``m_axis`` exactly T_FIX = 20,000
cycles after the close. This holds for every status, ABORTED included, every
input backpressure and every occupancy of the internal queues, provided the
sink has taken every earlier record by then. A record held up by the sink in
this way is offered in the cycle after the sink takes the last beat of the
record before it.

When the fix queue is full at the moment a record is finished, the record
waits, the stall moves back to ``s_axis_tready`` and the record is marked
LATE. That record, and the records that follow it while the block catches up,
can leave later than T_FIX after their closes, never earlier, and in order. No
record is lost or duplicated under any backpressure.

Seen from the ports, a close is made due by one of these events:

===================  ==========================================================================
window closed by     event
===================  ==========================================================================
the close rule       the ``s_axis`` handshake of the frame whose progress marker passes the close bound
RUN falling          the access phase of the CTRL write that clears RUN
a code disabled      the access phase of the CODE_EN write that clears the code's enable
===================  ==========================================================================

A RUN fall or a disable that comes after the handshake of a window's closing
frame, but before association has judged that frame's marker (some 550
cycles at the digitizers' rate with codes of up to 64 chips, more with longer
codes by the same amount as the record latency below, and more under input
backpressure), finds the window either closing under the close rule or still
open. Its record is then either solved or ABORTED, and a model must accept
both.

Measured from this event, the delay to the first beat is T_FIX plus the front
end's delay from the event to the close. That delay is not constant. The
detector takes a correlator beat only at the end of its 16-cycle update slot,
which runs freely, so the delay takes one of 16 consecutive values by where
the closing frame falls in that slot, even when the input is never held off.
At the digitizers' rate and with codes of up to 64 chips the record is
offered 20,548 to 20,563 cycles after its closing frame. When the longest
CODE_LEN is L > 64 chips, the correlator reads T = 4L taps instead of 256
(datapath specification, Correlator) and the range moves up by 4L - 256
cycles. Runs outside the make targets at 2,343 to 2,344 cycles a frame gave
that range with a 7-chip code, 20,801 to 20,810 cycles with 127 chips and
21,321 to 21,324 with 255 chips, and ``top_latency_real`` (``make test-long``)
gives 20,556 with 63 chips. With input backpressure, the regular cases of
``make test``
give 22,241 to 22,310 cycles from the closing frame with 63-chip codes (from
``top_stale_wrap`` to ``top_close_burst``), more with longer codes (24,274 at
127 chips in ``top_sweep_127``, 28,366 at 255 chips in ``top_multipath_255``
and 36,548 at 511 chips in ``top_ping_511``), and 20,017 to 20,073 cycles from the CTRL or CODE_EN
write (``top_code_disable``, ``top_run_toggle``, ``top_abort_burst``). The
upper ends include the spacing of at least 8 cycles between closes that fall
due together. The figures leave out records that the sink or a LATE record
held up. While the sink stalls and the job queue is full, a close waits for
room, so its delay from the closing frame has no bound (up to 1,142,557
cycles in ``top_backpressure_stall``).
