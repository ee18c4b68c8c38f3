Tracker specification
=====================

The tracker moves each page's read-reference offset towards the valley between the
cell-voltage distributions, and watches each page's error level. It learns from the
strobe pages of the soft reads it is given, which show where the valley is, and from
the decode results, which show how many symbols the decoder had to correct. This
document gives the arithmetic exactly, and the tracking targets. The ports, cycles and
registers are in the Tracker interface.

Valley measurement
------------------

A soft read of n strobes (3 or 7) senses a page at n ascending offsets o_0 < o_1 <
... < o_(n-1). A cell whose voltage lies between two adjacent strobes of any reference
of the page reads differently on those two strobes. So the number of bits that differ
between strobe pages k and k+1 is the number of cells in that voltage slice, summed
over the page's references. We call it the count of gap k, for k = 0 to n-2:

    count_k = popcount(page_k XOR page_(k+1)), over all 9,216 bits

A read of seven strobes places the valley at the vertex of a parabola fitted to its
six counts by least squares, with the gap centres as abscissae. Two integer sums carry
the fit, the slope P and the curvature Q, each up to a positive factor:

    P = -5 count_0 - 3 count_1 - count_2 + count_3 + 3 count_4 + 5 count_5
    Q =  5 count_0 - count_1 - 4 count_2 - 4 count_3 - count_4 + 5 count_5

For evenly spaced strobes the vertex lies 2 (o_6 - o_0) P / (15 Q) below the centre
strobe o_3. We round that distance half away from zero, keep it within the strobes and
use the same formula for uneven strobes:

    S = o_6 - o_0
    u = floor((4 S |P| + 15 Q) / (30 Q))
    v = o_3 - min(u, o_3 - o_0)    if P > 0
    v = o_3 + min(u, o_6 - o_3)    if P <= 0

The fit is used when every count is above 0 and Q > 0. In every other case, and for
every read of three strobes, v is the run midpoint below. A gap without a cell already
shows where the valley is, and where Q <= 0 the counts do not curve upwards, so the
parabola has no minimum.

The strobes of a read ascend strictly within -128 to 127, so S is at most 255 and
the clamp never lets u above 252. The division therefore needs 8 quotient bits. The
numerator is compared with 256 times the divisor first, and when it is not below, u
is taken as 256 and the clamp decides, so u needs 9 bits before the clamp. The widths
are:

==============================  ==========================  ==========================
quantity                        range                       width
==============================  ==========================  ==========================
count_k                         0 to 9,216                  14 bits, unsigned
P                               -82,944 to 82,944           18 bits, signed
Q                               -92,160 to 92,160           18 bits, signed
S                               6 to 255                    8 bits, unsigned
4 S |P| + 15 Q, for Q > 0       up to 85,985,280            27 bits, unsigned
30 Q, for Q > 0                 30 to 2,764,800             22 bits, unsigned
u before the clamp              0 to 256                    9 bits, unsigned
u after the clamp               0 to 252                    8 bits, unsigned
==============================  ==========================  ==========================

For example, strobes at -24, -16, -8, 0, 8, 16, 24 with counts 620, 310, 180, 210,
400, 830 give P = 1,350 and Q = 4,980. Then u = floor((4 * 48 * 1,350 + 15 * 4,980) /
(30 * 4,980)) = floor(333,900 / 149,400) = 2, the unrounded distance being 1.73, and
P > 0 puts the valley below the centre at v = -2. Counts 900, 410, 230, 230, 380, 700
give P = -1,090, Q = 5,370 and u = floor(289,830 / 161,100) = 1, so v = 1. A distance
of exactly one half rounds away from the centre: counts 35, 22, 14, 8, 9, 40 give P =
-20 and Q = 256, so 2 * 48 * 20 / (15 * 256) = 0.5 and v = 1. Counts 100, 110, 120,
130, 140, 151 give P = 355 and Q = 5. The exact quotient is 454, so u is taken as
256, and the clamp cuts it to 24, so v = -24.

Run midpoint
~~~~~~~~~~~~

The gap with the smallest count wins. Among equal counts the gap whose centre index is
nearest (n-2)/2 wins, and among those the lower gap. So the order of preference at
equal counts is 0, 1 for three strobes and 2, 3, 1, 4, 0, 5 for seven. The winning gap
g then widens to the run of adjacent gaps that share its count, from gap lo up to gap
hi, and the run midpoint is the midpoint of the run's outer strobe offsets, rounded
towards minus infinity:

    v = floor((o_lo + o_(hi+1)) / 2)

A run of one gap gives the midpoint of that gap. The run matters where the valley is
wider than the strobe spacing, so that several gaps are empty. Without it the tie
rule would pick gap 2, whose midpoint sits 4 units below the centre of seven strobes
spaced 8 apart, and the offset would creep down by 2 units a read while the valley
stays empty.

For example, strobes at -24, -16, -8, 0, 8, 16, 24 with counts 900, 410, 230, 230, 380,
700 tie gaps 2 and 3 on count and on distance from the centre, so gap 2 wins. Gap 3
shares its count, so the run is gaps 2 and 3 and its midpoint is floor((-8 + 8) / 2) =
0. With counts 900, 410, 230, 231, 380, 700 gap 2 wins alone and the midpoint is
floor((-8 + 0) / 2) = -4. Both reads have no empty gap and Q > 0, so their valley is
the fit's 1. With every count 0 the run is all six gaps and v = 0, and counts 50, 20, 0,
5, 30, 80 give v = -4 from gap 2 alone.

Offset update
-------------

A valley operation with valley v on a field with offset x and confidence count C,
gain ``GAIN`` and limits ``OFS_MIN`` and ``OFS_MAX``:

    G    = max(GAIN, min(2 * GAIN, 8))   if C < 3
    G    = GAIN                          if C = 3
    d    = v - x
    q    = d * G
    m    = sign(q) * floor((|q| + 4) / 8)
    raw  = x + m
    x'   = OFS_MAX if raw > OFS_MAX, else OFS_MIN if raw < OFS_MIN, else raw

So the offset moves by G/8 of the distance to the valley, rounded to nearest with
ties away from zero. When raw is outside the limits a LIMIT alarm is raised. The
confidence count rises by one and saturates at 3. Level, armed and pending are kept,
except that pending is set when the alarm enters the queue.

The default word of a sweep or an erase has confidence 0, so a field starts cold,
and a table write sets whatever count firmware gives. The first three valley
operations of a cold field use twice ``GAIN``, at most 8 and never less than
``GAIN``. With the reset ``GAIN`` of 4 they take the valley in full, and every later
one moves half way. A ``GAIN`` of 0 gives raw = x, so the offset stays where it is
unless it lies outside the limits, which still clamp it and raise LIMIT. A ``GAIN``
of 8 or more is used as it is. Above 8 the offset overshoots the valley, and from 12
on a steady valley is never reached: the offset swings around it by 1 unit at 12 and
13, 2 units at 14 and 4 units at 15.

================  ====  ====  ====  ====  ========  =========
``GAIN``          0     1     2     3     4 to 8    9 to 15
================  ====  ====  ====  ====  ========  =========
G for C < 3       0     2     4     6     8         ``GAIN``
G for C = 3       0     1     2     3     ``GAIN``  ``GAIN``
================  ====  ====  ====  ====  ========  =========

For example, with ``GAIN`` 4 a cold field at offset 0 that sees valleys -10, -13, -20,
-30 and -30 moves to -10, -13, -20, then by -40/8 = -5 to -25 and by -20/8 rounded
away from zero to -28.

Error level
-----------

The error level L is kept with 4 fraction bits, so L = 16 means one corrected symbol.
A decoded result (failed = 0) with corrected count c and shift A (``ALPHA``, 0 to 4):

    t    = 16 * c
    d    = t - L
    s    = ceil(|d| / 2^A)
    L'   = L + sign(d) * s

The step is rounded away from zero, so L reaches t exactly under a steady count and
never overshoots it. Then, with I = floor(L' / 16):

- if armed and I >= ``ERR_HIGH``: a TRACK alarm, and armed is cleared;
- else if not armed and I < ``ERR_LOW``: armed is set.

A failed result sets L' to 65,535, clears armed and raises a FAIL alarm. A result
leaves offset and confidence unchanged. With ``ERR_LOW`` above ``ERR_HIGH`` an alarm
can re-arm and fire on every result; firmware keeps ``ERR_LOW`` at or below
``ERR_HIGH``.

For example, with A = 4, ``ERR_HIGH`` = 100 and a steady count of 114 from L = 0, L
rises by 114, 107, 101, ... and reaches 1,824 (I = 114), so TRACK fires once, when I
first reaches 100. It fires again only after I has fallen below ``ERR_LOW``.

Drifting channel
----------------

Tracking is measured on the project's Gaussian TLC channel with retention drift. A
state s (0 to 7) is written at voltage s and, after r retention steps, sits at

    s - r * D * s / 7

in level spacings, with D = 0.02, so the highest state moves down by 1.28 offset
units a step and the lowest stays put. Noise is Gaussian with deviation sigma = 10^(-SNR/20).
The three page types have the channel's references: 3.5 for the lower page, 1.5 and
5.5 for the middle page and 0.5, 2.5, 4.5 and 6.5 for the upper page, every
reference of a page moved by its offset.

One offset per page cannot sit in every valley of a page whose states drift
unevenly. So the target of a page is the offset that minimizes its bit errors at the
current drift, found by sweeping the offset in whole units through the channel's
strobe function on the same cells. We also report the errors at an offset per
reference (each reference at its own best offset), which is the floor that one offset
per page leaves above.

Tracking targets
----------------

The run starts every page at offset 0 with the reset defaults (``GAIN`` 4, step-2
strobe offsets -24 to +24 in steps of 8). At each retention step r = 1 to 24, firmware
looks up the page, reads it at step 2 around the returned offsets and passes the
seven strobe pages to the tracker, then reads the page once at the tracked offset
for the error count. Each cell keeps its noise over the retention steps, so only the
drift moves it. The error-minimizing offset is the whole offset with the fewest bit
errors on the page's cells, and where several offsets share that count, the one
nearest the tracked offset. From the fourth soft read on:

===============================================  =================================
figure                                           target
===============================================  =================================
distance of the tracked offset from the          at most 4 units (half the step-2
error-minimizing offset, every page type         strobe spacing)
excess bit errors of a read at the tracked        at most 10 % over the errors at
offset, every page type                           the error-minimizing offset, and
                                                  none where that offset has none
soft reads to reach the first two targets        at most 3 from a cold start
from offset 0
===============================================  =================================

The measurement runs at 9,216 cells a page and 8 independent pages per page type,
and gives the worst figure over pages and steps. It runs at two noise levels: SNR
13 dB, where hard reads fail often enough that the decoder needs soft reads, and
SNR 22 dB, where the valleys are wide and nearly empty. QLC page types are served
by the tracker, but the project's channel is TLC, so the targets are measured on
TLC only.
