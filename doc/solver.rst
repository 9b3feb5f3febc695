Levee-TDOA solver specification
===============================

``lv_solve`` turns each association job into one fix record. It is a
microcode sequencer that drives the floating-point engine ``lv_fpe`` through
one fixed program: Chan's two-step weighted least squares, then exactly four
Gauss-Newton (Taylor) iterations. When Chan's first step is close to singular,
which happens on a surface of target positions when a job has exactly five
arrivals, the iterations start instead from Chan's closed form for as many
equations as unknowns (the range start). The program has no data-dependent
control flow. Both starts are computed for every job and one is chosen by
select operations, and the only branch is the counted loop that repeats the
first three Taylor iterations. Every solved job therefore takes the same
number of cycles.

The program, its static schedule, its register allocation and the microcode
ROM all come from ``scripts/lv_asm.py``. The assembler also writes the
scheduled operation list that a reference model steps through softfloatpy, so
the model and the block run the same binary32 operations in the same order.
The arithmetic of each operation is given in the Floating-point engine section
of the Levee-TDOA datapath specification.

Ports
-----

=========  =============================  =====================================================
port       type                           use
=========  =============================  =====================================================
``clk``    input                          clock
``rst_n``  input                          synchronous reset, active low
``geom``   ``lv_geom_if.solver``          coordinates of both banks in, ``solve_busy`` out
``jobs``   ``lv_stream_if.sink``          ``job_t`` from association
``fixes``  ``lv_stream_if.source``        ``fix_t`` to the fix queue
``fpe``    ``lv_fpe_if.solver``           issue and read-out port of the engine
=========  =============================  =====================================================

The module has one parameter, ``N_CH``, from 2 to 8.

The sequencer itself (job handshake, ROM fetch, nop runs, decode, issue,
read-out of the four results and the LATE rule) is the module ``lv_fpe_seq``,
which the Levee-USBL direction solve uses too. It also selects and converts
the ext sources that both programs read (``CONST``, ``COUNT`` and ``REL_X``
to ``REL_Z``). ``lv_solve`` adds the ROM, the other ext sources of the table
below, the bank hold and the record builder.

Operation
---------

The solver takes one job at a time. ``jobs.ready`` is high only while it is
idle. When a job is accepted in cycle t, its record is offered on ``fixes`` in
cycle t + T_SOLVE, or in cycle t + T_ABORT when the job carries ABORTED. The
record is then held until the fix queue takes it, and the solver is idle again
in the following cycle.

==========  ======  ===========================================================
constant    cycles  span
==========  ======  ===========================================================
T_SOLVE     2396    job accepted to record offered, every job without ABORTED
T_ABORT     16      job accepted to record offered, ABORTED jobs
==========  ======  ===========================================================

T_SOLVE is made of 3 cycles of fetch, decode and ext select, 2387 program
cycles, and 6 cycles that read the four results, sample the predicates and
build the record. An ABORTED job is never sent to the engine. Its record is
built from the job alone. T_ABORT leaves the fix queue time to finish writing
the eight beats of the previous record, so an aborted record that follows
another one closely is not marked LATE.

``geom.solve_busy[b]`` is high while the job in progress or the job offered on
``jobs`` uses bank b. The bank is therefore held from the time the job leaves
the job queue until its record has been taken.

When the fix queue refuses a record in the cycle that it is first offered,
the record carries LATE, and it keeps LATE until it is taken. The LATE bit in
that first cycle follows ``fixes.ready`` combinationally, so the offered data
never changes while it waits.

Slots and the solver frame
--------------------------

The solver works relative to the reference hydrophone, which it places at the
origin. The channels of a job are loaded into eight slots. Slot j holds
channel ``(ref_ch + j) mod N_CH`` for j below N_CH, so slot 0 is always the
reference. A slot is absent when j is N_CH or more or when the job's mask has
no arrival on its channel. An absent slot loads as a copy of the reference
(coordinates 0 and d = 0), so every sum over slots 1 to 7 gives it a zero row
without a mask. The arrival count m used in the weights is ``job.count``.

Solved geometry
---------------

The geometry of a job is judged from the centred moment matrix
``N = S^T W S`` of the hydrophones that take part (the reference and every
slot with an arrival). Its trace ``t`` is m times their mean squared distance
from their centroid, and its smallest eigenvalue ``lambda3`` is m times their
mean squared distance from the plane that fits them best. The flatness of the
set is ``f = lambda3 / t``, so ``sqrt(f)`` is the out-of-plane spread relative
to the extent. A collinear set has two vanishing eigenvalues, so the same
figure bounds its off-line spread. f does not change when the set is
translated or rotated, or when another channel is the reference, because N is
centred.

=======================  ===================  ===================================================
range of f               SINGULAR             fix
=======================  ===================  ===================================================
``f >= 2**-17``          never set            within 5 mm of the float64 solve, unless AMBIGUOUS
``0 < f < 2**-17``       either outcome       no target (the band)
``f = 0``                always set           none, VALID is clear
=======================  ===================  ===================================================

The solved geometry is therefore an rms spread of at least ``2**-8.5`` (about
1/362) of the extent off the best-fit plane, and off the best-fit line. A
square field 1 km across needs 1.1 m rms off its plane, about 3.9 m of uniform
height spread. The 5 mm target covers every target in such a set except those
near the surface on which a five-arrival step 1 is singular, which carry
AMBIGUOUS (see Range start). A coplanar set that is rotated and rounded to
Q20.12 coordinates counts as exactly coplanar when its rms extent is at least
1 m, because the rounding then leaves f below ``2**-24``.

The bound comes from binary32 conditioning. The normal equations square the
conditioning of the field, ``cond(N) <= 1/f``, so at ``f = 2**-17`` the
product ``cond(N) u`` with ``u = 2**-24`` is ``2**-7``. Every solve with N, or
with the Gauss-Newton matrices that share its out-of-plane weakness, then keeps
at least 7 correct bits in the out-of-plane direction, and each refinement or
iteration shrinks the error by at least that factor. When f approaches u no
bit of that direction survives. Step 1 solves with A, which can be much worse
conditioned than N along the line of the range start. The same bound of
``2**-7`` decides there whether the range start is used (see Range start).

The geometry test itself rounds. Its computed flatness can differ from f by at
most about ``(9m + 7) u``, 79u for eight hydrophones, when every rounding takes
its largest value with the same sign: ``7m u`` from the FMA chains of the
uncentred products (whose sums reach ``m t`` when the reference is at the edge
of the set), ``2(m - 1) u`` from scaling the column sums by ``1/m``, 3u from the
centring and 6u from the minors. SINGULAR is set at ``FLAT = 2**-19`` (32u), so
a set of the solved geometry (128u or more) is never SINGULAR in any frame,
with 49u to spare. That every exactly coplanar or collinear set is SINGULAR
rests on the roundings that occur rather than on that bound. An adversarial
search over coplanar lattice sets with the reference at the far edge reached
14u, and random sets stay within about 4u, both well below FLAT.

Fields must also fit the number formats. Relative coordinates are exact up to
2,048 m (see Ext sources), so a set wider than that can read as SINGULAR. The
record carries absolute binary32 coordinates. The reference hydrophone's
coordinates are rounded to binary32 before the relative fix is added to them,
and the sum is rounded again, so each coordinate of a fix below ``2**14`` m
(16,384 m) in magnitude can move by up to one spacing of 1.95 mm, and the fix
by up to 3.4 mm. Below ``2**15`` m that doubles to 6.8 mm. The 5 mm target
therefore applies to fixes and hydrophones inside ``2**14`` m.

Ext sources
-----------

CVT and LDX take a 32-bit value from the ext mux in ``lv_solve``. The mux forms
relative coordinates in integer arithmetic, so a coordinate difference is
exact in binary32 for fields up to 2 km across.

=========  =====  ==========================================================================
kind       scale  integer value on ``ext_data``
=========  =====  ==========================================================================
NONE       0      0
CONST      n/a    bits of constant ``index`` (LDX only)
COUNT      0      ``job.count``
REL_X      12     ``geom.x[bank][ch] - geom.x[bank][ref_ch]`` for the channel of slot ``index``
REL_Y      12     the same for y
REL_Z      12     the same for z
REF_X      12     ``geom.x[bank][ref_ch]``
REF_Y      12     ``geom.y[bank][ref_ch]``
REF_Z      12     ``geom.z[bank][ref_ch]``
D          20     ``job.range_diff[ch]``
D_HI       20     ``job.range_diff[ch]`` with bits 7:0 cleared
D_LO       20     bits 7:0 of ``job.range_diff[ch]``, zero extended
=========  =====  ==========================================================================

The slot kinds (REL, D, D_HI, D_LO) give 0 for an absent slot. D_HI and D_LO
are both exact in binary32 and add up to d exactly.

=====  ============  ==========  =========================================================
index  name          value       use
=====  ============  ==========  =========================================================
0      ONE           1.0         reciprocals
1      HALF          0.5         halving, 0.5 / x reciprocals
2      EPS           2**-18      pivot floor, radicand slack, line slope, range-start test
3      THETA_MIN     2**-6       smallest step-1 coordinate used as a weight (m), and TAU
4      MAGIC         6144.0      rounding to the 2**-11 m grid
5      INF           +inf        cost before the first Taylor iteration
6      MARGIN_REL    2.0         DIVERGED test
7      MARGIN_ABS    2**-10 m2   DIVERGED test
8      FLAT          2**-19      geometry test
9      ULP           2**-24      ambiguity floor
=====  ============  ==========  =========================================================

Algorithm
---------

The steps below are what the program computes. Slot j has coordinates
``s_j``, range difference ``d_j`` and, where used, ``d_j = dhi_j + dlo_j``.
Sums run over slots 1 to 7. The weight is ``W = I - 11^T/m``, applied as
``X^T W Y = sum(x y) - sum(x) sum(y) / m`` with ``1/m`` from one divide.

Chan step 1
~~~~~~~~~~~

Each row is ``g_j = (x_j, y_j, z_j, d_j)`` with
``h_j = (|s_j|^2 - d_j^2) / 2``, so that ``g_j . theta = h_j`` for
``theta = (x, y, z, r0)``. The normal equations ``A theta = b`` with
``A = G^T W G`` and ``b = G^T W h`` are factored by LDL^T without pivoting, in
the order x, y, z, r0. The leading 3x3 block of A is ``N = S^T W S``, m times
the covariance of the present hydrophones, which the geometry test below uses.

The fourth pivot ``D4`` does not set a status bit. It is near zero when the
target lies near the surface on which a five-arrival step 1 is singular. The
job is then called near singular when ``D4 <= TAU A_33`` (TAU = 2**-6), or
when ``D4 <= 2**-17 (A_33 + |p_b|^2 t)`` (see Range start).
``D4`` is replaced by ``EPS A_33 + EPS**2`` when it is no larger than that
value. Below it, the binary32 ``D4`` is rounding noise, and the floor keeps
theta finite and on the line that the range start follows, at a distance
from the solution that binary32 still resolves.

SINGULAR is set unless ``N' = N - FLAT t I`` is positive definite, which in
exact arithmetic means ``f <= FLAT``. The test uses the leading minors of N'
and no divide, so a vanishing first entry cannot turn into a NaN that a
compare would let through:

- ``n_k = N_kk - FLAT t`` for k = 0, 1, 2, with ``t = N_00 + N_11 + N_22``,
- ``M = n_0 n_1 - N_01^2`` and ``M' = n_0 n_2 - N_02^2``, each by one FMA,
- ``X = n_0 N_12 - N_01 N_02``,
- ``n_0 det(N') = M M' - X^2`` (Sylvester's identity), by one FMA.

SINGULAR is set when ``n_0``, ``M`` or ``M M' - X^2`` is at most 0. Every
product is finite for a set up to 2,048 m across, and for larger sets an
overflow gives -inf, which reads as SINGULAR. The factorization of A runs for
every job, and when SINGULAR is set its results are discarded with the fix.

Binary32 normal equations lose most of the height information of a field with
little height spread, which can put the fix on the mirror side of the
hydrophone plane. One step of iterative refinement restores it. theta is
rounded to the 2**-11 m grid, ``t = (theta + MAGIC) - MAGIC``, and twice the
row residual is formed exactly as

``2 rho_j = sum_k s_jk (s_jk - 2 t_k) - dhi_j (dhi_j + 2 t_r) - dlo_j (2 dhi_j + 2 t_r)``

with every factor exact, products split by FMA and the large terms added by
TwoSum. The correction solves ``A delta = G^T W (2 rho)`` with the same
factors, and ``theta = t + delta / 2``.

Range start
~~~~~~~~~~~

For a fixed reference range r, the first three normal equations give the
position ``p(r) = N^-1 S^T W (h - d r)``, which is a line. The refined theta
lies on it whatever the quality of its r0 component, because the fourth pivot
enters only the last equation. The line is therefore written as
``p = theta_xyz - u p_b`` with ``r = theta_r + u``, where
``p_b = N^-1 S^T W d = L^-T l_3`` comes from the fourth row of L by three FMAs.
The line is centred on theta rather than on r = 0 because in a flat field
``p_b`` is steep (its z component reaches several hundred), and the r = 0 form
would need about 10 digits.

``|p|^2 = r^2`` on the line gives ``a u^2 - 2 b u - e = 0`` with
``a = |p_b|^2 - 1``, ``b = theta_xyz . p_b + theta_r`` and the step-2 mismatch
``e = theta_r^2 - |theta_xyz|^2``. With ``disc = b^2 + a e``, clamped at 0, the
roots are ``u1 = q / a`` and ``u2 = -e / q``, ``q = b + sign(b) sqrt(disc)``.

The root is chosen by the linear residual of all TDOA equations. On the line
that residual is ``rho(u) = rho_t - u rho_B`` with
``2 rho_t = 2 rho(t) - S delta_xyz - d delta_r`` (the exact residual of the
refinement, moved by its correction) and ``rho_B = d - S p_b``. Its weighted
square is smallest at ``u* = C / B`` with ``B = rho_B^T W rho_B`` and
``C = rho_t^T W rho_B``, so the root with the smaller ``|B u - C|`` wins. A root
whose range ``theta_r + u`` is negative or NaN is never chosen.

The range start is used when the job is near singular or when a step-2
radicand below is negative, and the Chan fix otherwise.

The second test of near singular, ``D4 <= 2**-17 (A_33 + |p_b|^2 t)``, comes
from binary32 conditioning. D4 is the weight of A along the line
(``A_33 - p_b^T N p_b``, which in exact arithmetic equals B below). Rounding N
by u moves ``p_b^T N p_b`` by up to about ``u |p_b|^2 t``, and rounding A_33
moves it by ``u A_33``, so ``A_33 + |p_b|^2 t`` is the scale of the rounding of
D4. When D4 is below ``2**-17`` of that scale, the conditioning of A along the
line times u exceeds ``2**-7``, the bound of the solved geometry, and the
refined theta keeps fewer than 7 correct bits of its place along the line. In
a flat field the line is steep, so that place is metres of height. Step 2
would start the iterations from there, and they can converge to another
minimum of the cost metres from the target with no status bit. The range
start then chooses its root with the linear residual along the line, which
does not need the place of theta on it. Note that the bound is on u, and a
position moves ``|p_b|`` times as far as u along the line, so the test does not
promise 7 bits of position. The test is made with ``D4 / 2`` against
``EPS (A_33 + |p_b|^2 t)``, which is exact in scaling. It can hold inside the
solved geometry as well as in the band. The float64 reference solve takes its
own decision by the same test, so near the threshold the two solves can take
different starts, and the 5 mm check then compares two paths of the algorithm.

Two roots can fit equally well. Near the surface on which step 1 is singular
(with exactly five arrivals) the linear equations leave the range free along
the line, so both roots satisfy every equation to within rounding, and
neither the residual nor the sign of a range formed with that much
cancellation can choose between them. AMBIGUOUS is set when

- the range start is used,
- ``min(D4, B) <= ULP (A_33 + |p_b|^2 t)``, with D4 taken before its floor and
  t the trace of N. Both D4 and B are differences of terms as large as
  ``A_33 + |p_b|^2 t``, so below one unit of their rounding neither says
  anything, and
- the line moves the position, ``a + 1 = |p_b|^2 >= EPS``. With every d = 0
  (a target at the centre of a ring) p_b is 0, and both roots give the same
  position.

The reported fix is then one solution of the equations, and another one, or a
double root that binary32 places metres off, may be the target. The rule does
not test the distance between the roots, because roots several kilometres
along the line are too coarse in binary32 to tell whether they lie closer than
5 mm. AMBIGUOUS is reported only on a VALID record, and it neither sets
SINGULAR nor clears VALID.

Chan step 2
~~~~~~~~~~~

Each step-1 coordinate whose magnitude is below THETA_MIN is replaced by
THETA_MIN with its sign before it is used as a weight, so a zero coordinate
cannot give a NaN. With these values ``c_k``, the weights are
``w_kl = A_kl / (4 c_k c_l)`` (that is ``D N D / 4`` with ``D = diag(1/c)``),
the 3x3 matrix is ``P_kl = w_kl + w_k3 + w_l3 + w_33`` and
``g_k = w_k3 + w_33``. The step is computed around ``theta_k^2``:

- ``eps = theta_3^2 - theta_0^2 - theta_1^2 - theta_2^2``,
- ``Delta = P^-1 g eps``, by the adjugate and one divide,
- ``q_k = theta_k^2 + Delta_k``.

This equals Chan's step-2 solution ``(G'^T W' G')^-1 G'^T W' h'`` and keeps its
rounding error proportional to the constraint mismatch. A negative ``q_k`` is
clamped to 0 and steers the start to the range start. The step-2 fix is
``sign(theta_k) sqrt(q_k)``.

The Chan fix is the start that the iterations use: the step-2 fix, or the
range start (Chan's closed form for as many equations as unknowns) when the
job is near singular by either test or step 2 met a negative radicand. NEG_RADICAND is set
when the start used had a negative radicand, that is a step-2 radicand for
the step-2 fix, or ``disc + EPS a theta_r^2 < 0`` for the range start. The
slack covers the rounding of e, so a double root is not reported.

Taylor iterations
~~~~~~~~~~~~~~~~~

Iterations 1 to 3 run the loop body. At the fix p they form
``r_j = |p - s_j|``, ``r_0 = |p|`` (with ``EPS**2`` added to ``|p|^2`` so that a
target on the reference hydrophone gives no NaN), the residuals ``e_j = d_j - (r_j - r_0)``,
the Jacobian rows ``(p - s_j)/r_j - p/r_0``, ``H = J^T W J`` and
``g = J^T W e``, solve ``H dp = g`` by the adjugate and set ``p = p + dp``.
The cost is ``J = e^T W e``.

Iteration 4 forms its residuals in compensated binary32 arithmetic. p is
first rounded to the 2**-11 m grid, which makes every ``p - s_j`` exact. Each
range is then held as ``r + c``, where ``r`` is the binary32 square root and
``c = (q - r^2) / (2r)``, with ``q - r^2`` computed from exact squares (FMA)
and two Fast2Sum steps. The residual uses ``dhi_j`` and ``dlo_j`` and a
Fast2Sum of ``r_j - r_0``, which is exact because the reference is the
nearest hydrophone. The residual error is below a micrometre in a 1 km field.
The Jacobian and the solve are the same as in the loop, and the result is the
Taylor fix.

The cost after iteration 4 is taken from a second-order expansion of every
range about the grid point, ``r(p + dp) = r + u.dp + (|dp|^2 - (u.dp)^2)/(2r)``,
applied to the compensated residuals. The same expanded residuals
``e_next`` then give a second solve with the adjugate and determinant of
iteration 4, ``dp2 = H^-1 J^T W e_next``, and the Taylor fix is
``p + dp + dp2``. The plain iterations leave the fix a few centimetres off in
a flat field with five arrivals, and one step from there keeps an error
quadratic in the step that the second solve removes. Because the rows of J
are ``u_j - u_0``, the right-hand side is formed from the unit vectors as
``sum(u_j e_next_j) - (u_0 + sum(J)/m) sum(e_next)``.

DIVERGED is set when any iteration grows the cost, that is when the cost after
an iteration exceeds ``MARGIN_REL`` times the cost before it plus
``MARGIN_ABS``. The first comparison is against +inf and never fires.

Record values
~~~~~~~~~~~~~

The reported fix is the Taylor fix, or the Chan fix (the start used) when
DIVERGED is set,
plus the reference hydrophone's coordinates (REF_X, REF_Y, REF_Z). The range
is ``|p|`` of the reported fix, from one square root. NONFINITE is set when
any of x, y, z or range is not finite.

Status rules
------------

==============  ============================================================
status bit      set by the solver when
==============  ============================================================
VALID           none of SINGULAR, FEW, GAP, ABORTED and NONFINITE is set
SINGULAR        ``N - FLAT t I`` is not positive definite (geometry test)
NEG_RADICAND    the start used had a negative radicand
FEW             copied from the job
DIVERGED        an iteration grows the cost beyond the margins
GAP             copied from the job
ABORTED         copied from the job
DUPLICATE       copied from the job
LATE            the fix queue refuses the record when it is first offered
CAND_OVERFLOW   copied from the job's overflow flag
NONFINITE       a reported coordinate or the range is not finite
AMBIGUOUS       the range start is used along a line whose range is not determined, and VALID is set
==============  ============================================================

An ABORTED record has SINGULAR, NEG_RADICAND, DIVERGED, NONFINITE and
AMBIGUOUS clear.
When VALID is clear, x, y, z and range hold 0x7FC00000. The record copies
code, bank, reference channel, mask, count, t_ref and dt from the job, and its
release cycle is ``close_cycle + T_FIX``.

Microcode
---------

The ROM holds one 44-bit word per program cycle that issues an operation. A
word's ``nop_run`` field counts the idle cycles that follow it, so idle cycles
take no ROM. Long operations are rare and sit in a separate table of 23-bit
entries that a word selects by ``long_index``.

=======  ==============  ===================================================================
bits     field           meaning
=======  ==============  ===================================================================
43:40    ``nop_run``     idle cycles after this word, 0 to 15
39:34    ``long_index``  entry of the long table issued with this word, 0 for none
33:30    ``op``          main operation, ``fpe_op_e``
29       ``neg_a``       negate A
28       ``neg_c``       negate C (FMA) or B (ADD)
27:21    ``dst``         destination register
20:14    ``src_a``       register A, or the ext kind for CVT and LDX
13:7     ``src_b``       register B, or the ext index (slot or constant) for CVT and LDX
6:0      ``src_c``       register C for FMA, or ``{cmp[1:0], sticky, pred[2:0]}`` for CMP and SEL
=======  ==============  ===================================================================

A long-table entry is an ``fpe_long_t``. The decode stage rebuilds
``fpe_main_t`` from the word. It clears the source fields that an operation
does not read and sets ``scale`` from the ext kind (12 for coordinates, 20 for
range differences, 0 otherwise).

=========  =============  ===============================================
block      cycles         content
=========  =============  ===============================================
chan       877            load, geometry test, Chan step 1 with refinement, range start, Chan step 2
taylor     273, 3 times   Taylor iterations 1 to 3 (the counted loop)
final      691            iteration 4 with its second solve, final cost, ambiguity, record values
=========  =============  ===============================================

Every block ends when all of its results are written, so the loop and the
block boundaries need no interlock. The fetch jumps from the last word of the
loop body back to its first word twice. The ROM has 1752 words (77,088 bits)
and the long table 50 entries (1,150 bits).

The schedule is static: a main operation issued in cycle t is read from cycle
t + 6, a divide or square root from cycle t + 16, and each long unit takes one
operation in 16 cycles. A register is reused only after the last read of its
previous value, counted from the issue of the new writer. Predicates 0 to 4
hold SINGULAR, NEG_RADICAND, DIVERGED, NONFINITE and AMBIGUOUS. Each of them is
cleared by the first, non-sticky compare of a solve. Predicates 5 to 7 are
temporaries. Predicate 4 is a temporary in the chan and taylor blocks too,
because the chan block needs four. The ambiguity is therefore carried to the
final block in a register, as the difference between ``min(D4, B)`` and its
floor (+inf when the range start is not used or the line does not move the
position), and compared with zero there. The results sit in registers 123
(x), 122 (y), 121 (z) and 120 (range) at the end of the program.

Operation list
--------------

``scripts/lv_asm.py --ops FILE.json`` writes the scheduled program as a JSON
object. ``lv_asm.ops()`` returns the same object to Python code. The loop is
unrolled in the list. Cycle numbers count program cycles from 0 to 2386, and a
cycle without an entry issues nothing. The keys are these:

- ``t_solve``, ``t_abort``, ``issue_offset`` (3, the cycles from job accept to
  program cycle 0), ``program_cycles``, ``main_latency`` and ``long_latency``,
- ``constants``, a list of ``{index, name, bits}``,
- ``ext_kinds``, the scale and integer form of every ext kind,
- ``result_regs`` and ``preds``, the registers and predicates read for the
  record,
- ``cycles``, one entry per program cycle that issues, in order, with
  ``cycle``, and ``main`` or ``long`` or both.

A ``main`` entry has the ``fpe_main_t`` fields as the engine sees them (``op``
and ``cmp`` by name, ``neg_a``, ``neg_c``, ``dst``, ``src_a``, ``src_b``,
``src_c``, ``sticky``, ``pred``, ``scale``), ``ext`` (``{kind, index}`` for
CVT and LDX, otherwise null) and ``value``, a name for readers. A ``long``
entry has ``op``, ``dst``, ``src_a``, ``src_b`` and ``value``.

To step the list, you keep 128 registers and 8 predicates. In each cycle you
first apply the writes that fall due in that cycle, then read the operands of
that cycle's operations and queue their results 6 (main) or 16 (long) cycles
later. A sticky CMP ORs its result with the predicate's value at issue. After
cycle ``program_cycles`` you read the result registers and predicates.
``lv_asm.run_ops`` does exactly this with softfloatpy.

Observation points
------------------

The engine can be followed cycle by cycle from these signals. Cycle 0 is the
cycle in which ``lv_solve`` accepts the job (``jobs.valid`` and ``jobs.ready``
both high), and program cycle c is on the issue port in cycle c + 3.

=====================================  ============================================================
signal                                 meaning
=====================================  ============================================================
``lv_fpe_if.main_op``, ``long_op``     operation issued in this cycle, with ``ext_data`` beside it
``lv_fpe.main_we``                     a main result is written in this cycle, 5 cycles after issue
``lv_fpe.main_waddr``, ``main_wdata``  its register and value
``lv_fpe.long_we``                     a divide or square root is written, 15 cycles after issue
``lv_fpe.long_waddr``, ``long_wdata``  its register and value
=====================================  ============================================================

A result written in cycle w can be read by an operation issued in cycle w + 1.
A CMP writes its predicate in the same cycle as a main write would be made,
and does not raise ``main_we``.

``lvmodel.solver.solve_trace(job, bank)`` returns the expected issues of one
solve in order. Each entry holds the issue cycle (``cycle``, and
``program_cycle``), the unit, the operation name, ``neg_a`` and ``neg_c``, the
destination and source indices, the source values and the result as 32-bit
integers, and ``write_cycle``, the cycle in which the write enable is high.
The solver unit testbench compares every ``main_we`` and ``long_we`` write of
``lv_fpe`` with this trace.

Timing budget
-------------

The plan gave T_SOLVE at most 2,400 cycles, and T_SOLVE is 2,396. Every record
must leave at its close plus T_FIX = 20,000 cycles even when eight windows
close together and eight aborted windows follow them. The solver then works
through eight solves and eight aborted records in turn, so
``8 x 2,396 + 8 x 16 = 19,296`` cycles plus the delay from the first close to
the first job must fit in 20,000, which leaves 704 cycles for that delay.

Association hands the first job of a burst to the solver 12 cycles after its
close, and each later job one cycle after the previous record is taken, so
the solves run back to back at T_SOLVE + 1 cycles each. Windows of a burst
close 8 cycles apart, so the eighth solved record is ready 869 cycles before
its release. In ``top_close_burst`` and ``top_abort_burst`` every record
leaves exactly at its close plus T_FIX. The aborted records of
``top_abort_burst`` follow the solves and leave the same way.

Accuracy
--------

``scripts/lv_asm.py --check`` steps the operation list through softfloatpy
for random targets and compares every fix with the float64 solve of the same
algorithm (``solve_float64``) on the same quantized inputs (Q20.12
coordinates, Q11.20 range differences from Q20.12 TDOAs at 1500 m/s), and
with the true target. Fields are 100 m to 1 km across with a height spread of
2 to 200 m (log uniform), and targets lie inside the field and within 5 m of
its height range. The float64 solve applies the same geometry and ambiguity
rules in float64. A fix fails when

- it is more than 5 mm from the float64 fix and carries no status bit,
- its field lies inside the solved geometry and it carries SINGULAR,
- its field lies inside the solved geometry and it is more than 5 mm from the
  float64 fix without AMBIGUOUS, or
- it is VALID, carries no status bit and is more than 5 mm from the target.

The check reports the fixes within 5 mm over all fields and over the fields
inside the solved geometry, with the count of every status bit. It also
solves a mirror-symmetric field.

``make unit-solver-program`` runs 200 fixes (50 with five arrivals) in every
test run. ``make solver-check`` runs 20,000 (5,000 with five arrivals), and
the same fields translated, rotated and with another reference, and takes
about 4 minutes on five processes, so it is outside the regular run.

============================  =====  ======  ==============  ===============  ========  =========  ==========  ======
run                           fixes  inside  within 5 mm     inside, 5 mm     SINGULAR  AMBIGUOUS  worst (mm)  failed
============================  =====  ======  ==============  ===============  ========  =========  ==========  ======
``make solver-check``         20000  17947   19429           17947            571       105        0.093       0 (0)
``make unit-solver-program``  200    181     196             181              4         0          0.052       0
============================  =====  ======  ==============  ===============  ========  =========  ==========  ======

"inside" counts the fields of the solved geometry, and "worst" is the largest
distance from float64 of a fix without a status bit. The figure in
parentheses counts the failures among the moved copies of the fields. Every
unmoved fix beyond 5 mm in these runs carries SINGULAR, and every SINGULAR
field lies outside the solved geometry. The two fixes that missed 5 mm before the geometry test (6.9 and
5.8 mm, five arrivals in fields about 900 m across with 2 m of height spread)
have flatness ``2**-22.1`` and ``2**-21.6`` and are now SINGULAR.

Regenerating the ROM
--------------------

``rtl/lv_solve_rom.svh`` is generated and committed. After you change the
program, you regenerate it with

``python3 scripts/lv_asm.py --rom rtl/lv_solve_rom.svh``

The assembler prints T_SOLVE and the ROM size, and it stops with an error when
T_SOLVE exceeds 2400 cycles or the registers run out. ``lv_solve`` checks at
elaboration that the ROM layout and T_SOLVE agree with its own pipeline.
