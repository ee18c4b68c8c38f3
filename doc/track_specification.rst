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

The emptiest gap is the valley. The gap with the smallest count wins. Among equal
counts the gap whose centre index is nearest (n-2)/2 wins, and among those the lower
gap. So the order of preference at equal counts is 0, 1 for three strobes and 2, 3,
1, 4, 0, 5 for seven. The winning gap g then widens to the run of adjacent gaps that
share its count, from gap lo up to gap hi, and the measured valley v is the midpoint
of the run's outer strobe offsets, rounded towards minus infinity:

    v = floor((o_lo + o_(hi+1)) / 2)

A run of one gap gives the midpoint of that gap. The run matters where the valley is
wider than the strobe spacing, so that several gaps are empty. Without it the tie
rule would pick gap 2, whose midpoint sits 4 units below the centre of seven strobes
spaced 8 apart, and the offset would creep down by 2 units a read while the valley
stays empty.

For example, strobes at -24, -16, -8, 0, 8, 16, 24 with counts 900, 410, 230, 230, 380,
700 tie gaps 2 and 3 on count and on distance from the centre, so gap 2 wins. Gap 3
shares its count, so the run is gaps 2 and 3 and v = floor((-8 + 8) / 2) = 0. With
counts 900, 410, 230, 231, 380, 700 gap 2 wins alone and v = floor((-8 + 0) / 2) = -4.
With every count 0 the run is all six gaps and v = 0.

Offset update
-------------

A valley operation with valley v on a field with offset x, gain G (``GAIN``) and
limits ``OFS_MIN`` and ``OFS_MAX``:

    d    = v - x
    q    = d * G
    m    = sign(q) * floor((|q| + 4) / 8)
    raw  = x + m
    x'   = OFS_MAX if raw > OFS_MAX, else OFS_MIN if raw < OFS_MIN, else raw

So the offset moves by G/8 of the distance to the valley, rounded to nearest with
ties away from zero. When raw is outside the limits a LIMIT alarm is raised. The
confidence count rises by one and saturates at 3. Level, armed and pending are kept,
except that pending is set when the alarm enters the queue.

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
