Back-end rules
==============

The back end turns the dedispersed rows of every block into candidates,
triggers and cut-outs. The trial unit normalizes each reported DM row to S/N
units, keeps the DM-time plane in HBM, runs the boxcar bank and picks at most
one detection per row block. The cluster unit groups the detections of a beam
in time, DM and width, across the passes, and releases each cluster as one
candidate in time order. The candidate queue limits the record rate and raises
triggers, and the cut-out DMA copies the filterbank around each admitted
trigger. The pulse injector sits in the front end, but it uses the DM tracks
defined here.

Every rule below is integer arithmetic. Each plane byte and each record follows
from the FDMT rows, the configuration sets and the order in which blocks reach
the back end, whatever the memory timing. The record formats and registers are
in *Interface specification*, and the row format, the companded code and the DM
tracks in *FDMT formulation*. The trial unit processes at least 8 samples a
cycle, so a 32-period frame of the full configuration takes about 360,000
cycles.

Units
-----

=============================  ================================================
Unit                           Job
=============================  ================================================
trial (``mfrb_trial``)         row statistics, normalization to S/N, DM-time
                               plane, boxcar bank, peak finding
cluster (``mfrb_cluster``)     per-beam cluster tables, watermarks, triggers,
                               time-ordered release
candidate queue (``mfrb_cq``)  rate limiter, candidate and trigger queues
cut-out DMA (``mfrb_cutout``)  admission, slot ring, copy from the history
                               ring, completion records
injector (``mfrb_inj``)        programmed dispersed pulses between
                               normalization and the decimators
=============================  ================================================

Time, blocks and banks
----------------------

Sample ``s`` of pass ``p`` covers full-rate samples ``s * 2^p`` to ``s * 2^p +
2^p - 1``, and its time is ``s * 2^p`` modulo 2^48. Every time in this document
and in the records is a full-rate sequence number, compared modulo 2^48 by the
signed difference.

The sample index ``s`` of pass ``p`` is the sequence number shifted right by
``p``, so it lies below 2^(48-p) and wraps there. Every sum on sample indices
of pass ``p`` (the next sample, the end of a gap, a fill position, the start
of a read window) is reduced modulo 2^(48-p), and two of them are compared by
their difference modulo 2^(48-p), of which bit ``47-p`` is the sign. Block
numbers of pass ``p`` wrap at 2^(43-p) and are compared in the same way. A
ring slot is the sample index or block number modulo the ring depth. The
input rings, the history ring and the DM-time plane have power-of-two depths,
so their addresses run on across the wrap without a jump. The FDMT rings are
the exception given in *FDMT formulation*, section HBM rings.

The DM trial index ``u`` is the unified row index of the FDMT rows
(0 to ``R - 1``, with ``R = 2 * NUM_DELAYS``). Its pass and its delay ``d`` in
samples of that pass follow from ``D = NUM_DELAYS``:

======================  ====  ===========  =========================
Range of ``u``          Pass  Delay ``d``  Full-rate delay ``F(u)``
======================  ====  ===========  =========================
``0 <= u < D``          0     ``u``        ``u``
``D <= u < 3D/2``       1     ``u - D/2``  ``2u - D``
``3D/2 <= u < 2D``      2     ``u - D``    ``4u - 4D``
======================  ====  ===========  =========================

Block ``n`` of pass ``p`` holds pass samples ``32n`` to ``32n + 31``. Its end
``E`` is the last full-rate sample it covers, ``(32n + 32) * 2^p - 1``, and its
key is the pair ``(E, p)``. Keys are ordered by ``E`` first and then by pass.

A rule that depends on a sample uses the bank chosen for that sample's time. A
rule that depends on a block uses the block's bank (``fdmt_blk_t.bank``, the
bank of its first full-rate sample). The trial unit resolves both when the
first row of a block arrives, while the FDMT subsystem still holds the block,
and it passes the values on with the block's detections. No later step looks up
a bank, so the retirement of a bank cannot change a result.

.. list-table:: Bank fields and the sample that chooses the bank
   :header-rows: 1

   * - Field
     - Chosen by
   * - ``SH_TRIAL_THRESH``, ``SH_TRIG_THRESH``
     - the time of the evaluated sample
   * - ``SH_CLUS_LINK``, ``SH_CLUS_WINDOW``, ``SH_RATE``, ``SH_RATE_WINDOW``
     - the block being clustered when the rule is applied
   * - ``SH_INJ_*``
     - the time of the spectrum

Constants
---------

======================  ======  ================================================
Name                    Value   Meaning
======================  ======  ================================================
``TRIAL_MEAN_SHIFT``    4       mean update weight, 1/16 a block
``TRIAL_MEAN_LIMIT``    4       largest mean step of a valid block, ``S / 16``
``TRIAL_QUANT_SHIFT``   9       scale step of a valid block, ``S / 512`` a count
``TRIAL_QUANT_TARGET``  27      twice the count above ``S`` that holds ``S``
``TRIAL_OUTLIERS``      2       samples beyond the clip limit that disturb a block
``TRIAL_WIDE_SHIFT``    4       clipped sum beyond ``16 * S`` disturbs a block
``TRIAL_HOLD_MAX``      15      disturbed blocks in a row before ``S`` follows
``TRIAL_WARM_BLOCKS``   4       warm blocks of a group before it reports
``TRIAL_CLIP``          4       clip limit in units of the scale
``SCALE_FLOOR``         16      smallest scale, 1.0 word
``SNR_GAIN``            817     ``4 / sqrt(pi / 2)`` in u2.8
``CLUSTER_ENTRIES``     16      cluster table entries per beam
``CAND_DEPTH``          256     candidate queue entries of 256 bits
``TRIG_DEPTH``          16      trigger queue entries of 192 bits
``CUT_MARGIN``          64      samples added on each side of a cut-out span
``CUT_LAG``             2,048   samples that the ring writer may be ahead of the
                                back end
``CUT_BYTES``           65,536  bytes a period that cut-out admission counts on,
                                shared by all beams
``CUT_QUEUE_DEPTH``     256     admitted cut-outs waiting or being copied
======================  ======  ================================================

Per-trial normalization
-----------------------

Row statistics
~~~~~~~~~~~~~~

For every beam ``b`` and DM trial ``u`` the trial unit keeps a running mean
``M``, a running scale ``S`` and a hold count ``r`` (0 to ``TRIAL_HOLD_MAX``)
in one 39-bit word of the row statistics SRAM, which also carries the state of
the row's group (below). ``M`` is a signed and ``S`` an unsigned 16-bit value, both with 4 fraction bits
in units of the row word, so ``16 * y`` is a row word ``y`` in the same format.
``S`` estimates the mean absolute deviation, which is ``sqrt(2 / pi)`` times
sigma for Gaussian noise. A seed and every warm block set ``r`` to 0.

The trials are taken in row groups of 32 (``g = u >> 5``). The pass boundaries
fall on group boundaries, so every group belongs to one pass. Each beam and
group has one of three states, and a warm group also has a warm count ``k`` (0
to 3):

=========  ==============================================================
State      Meaning
=========  ==============================================================
``EMPTY``  the statistics hold nothing of the current epoch
``WARM``   the rows are seeded and settle over ``TRIAL_WARM_BLOCKS``
           blocks without reporting
``VALID``  the rows are updated and report detections
=========  ==============================================================

A hard reset and a search reset set every group to ``EMPTY``, and a block with
``first = 1`` does the same for the groups of its beam and pass. For each beam
and pass the trial unit also records the block index ``E`` of the last block
with ``first = 1``. The count ``n - E`` of blocks since then is taken modulo
2^(43-p), the range of pass-p block numbers, so the seed wait and the warm
blocks run across the wrap of the block number like anywhere else.

Just after an epoch the rows are not yet representative. A row of delay ``d``
sums the input along a track that starts ``d`` samples before the row sample,
and the rings give zeros for every sample before the epoch. A group therefore
waits until the tracks of all its rows start inside the epoch before it seeds.
The wait of group ``g`` is::

    SEED_WAIT[g] = ceil(Dg / 32) blocks

where ``Dg`` is the largest delay, in samples of the pass, of any row of the
group. The generator of the boxcar table package writes ``SEED_WAIT`` next to
``BOX_SCALE`` in ``mfrb_box_tab_pkg``.

.. table:: Seed wait per group

   ======  ====  ==========  =================  ==========
   Config  Pass  Groups      ``SEED_WAIT[g]``   Range
   ======  ====  ==========  =================  ==========
   small   0     0 to 3      ``g + 1``          1 to 4
   small   1     4 and 5     ``g - 1``          3 and 4
   small   2     6 and 7     ``g - 3``          3 and 4
   full    0     0 to 63     ``g + 1``          1 to 64
   full    1     64 to 95    ``g - 31``         33 to 64
   full    2     96 to 127   ``g - 63``         33 to 64
   ======  ====  ==========  =================  ==========

Update on a row block
~~~~~~~~~~~~~~~~~~~~~

A row block is the 32 words ``y_j`` (``j = 0 .. 31``) of one row ``u`` of block
``n``. Its span is the interval of full-rate samples ``(32n - Dg) * 2^p`` to
``E``, which holds every input sample that a row of its group sums for this
block (``Dg`` as in the seed wait). The block is *gapped* when its span holds a
missing sample of its beam, from a gap, a lag fill or an upstream flag
(*Interface specification*, section Missing samples). What a row block does
depends on the state of its group when the block starts:

.. list-table:: Row block by group state
   :header-rows: 1

   * - State and condition
     - Statistics
     - Plane slot
     - Reports
     - Next state
   * - ``EMPTY``, gapped or ``n - E < SEED_WAIT[g]``
     - unchanged
     - ``Z = 0``
     - nothing
     - ``EMPTY``
   * - ``EMPTY``, otherwise
     - seed
     - normalized with the seed
     - nothing
     - ``WARM``, ``k = 0``
   * - ``WARM``, gapped
     - unchanged
     - normalized with the stored ``M`` and ``S``
     - nothing
     - ``WARM``, ``k``
   * - ``WARM``, ``k < 3``
     - warm update, ``h = 5 + k``
     - normalized with the stored ``M`` and ``S``
     - nothing
     - ``WARM``, ``k + 1``
   * - ``WARM``, ``k = 3``
     - warm update, ``h = 8``
     - normalized with the stored ``M`` and ``S``
     - nothing
     - ``VALID``
   * - ``VALID``, gapped
     - unchanged
     - normalized with the stored ``M`` and ``S``
     - peak finding
     - ``VALID``
   * - ``VALID``
     - valid update
     - normalized with the stored ``M`` and ``S``
     - peak finding
     - ``VALID``

Unchanged means that ``M``, ``S``, ``r`` and the group state keep their stored
values. The seed is ``M = clamp((sum of 16 * y_j + 16) >>> 5, -32768, 32767)``,
``S = clamp((sum of |16 * y_j|) >> 5, SCALE_FLOOR, 65535)`` and ``r = 0``, and
the stored state after the block is this seed.

Both updates start from the stored ``M`` and ``S``. Form the deviations ``Dev_j
= 16 * y_j - M``, the limit ``Lim = TRIAL_CLIP * S`` and the clipped deviations
``Dc_j = min(max(Dev_j, -Lim), Lim)``. A warm update then works as follows:

#. Form ``dM = (sum of Dc_j + 2^(h-1)) >>> h`` and ``dS = (sum of |Dc_j| - 32 *
   S + 2^(h-1)) >>> h``.
#. Store ``M' = clamp(M + dM, -32768, 32767)``, ``S' = clamp(S + dS,
   SCALE_FLOOR, 65535)`` and ``r' = 0``.

A valid update works as follows:

#. Form ``dM = (sum of Dc_j + 256) >>> 9`` and clamp it to ``-(S >>
   TRIAL_MEAN_LIMIT)`` to ``S >> TRIAL_MEAN_LIMIT``.
#. Count ``c``, the samples with ``|Dev_j| > S``, and ``x``, the samples with
   ``|Dev_j| > Lim``. Both compare the unclipped deviation.
#. The block is disturbed when ``x >= TRIAL_OUTLIERS`` or ``|sum of Dc_j| > (S
   << TRIAL_WIDE_SHIFT)``.
#. Form ``dS = (S * (2c - TRIAL_QUANT_TARGET) + 256) >>> 9``. When the block
   is disturbed and ``r < TRIAL_HOLD_MAX``, ``dS`` is 0 instead.
#. Store ``M' = clamp(M + dM, -32768, 32767)``, ``S' = clamp(S + dS,
   SCALE_FLOOR, 65535)``, and ``r' = min(r + 1, TRIAL_HOLD_MAX)`` for a
   disturbed block or ``r' = 0`` for any other.

The shift of 9 is 5 for the 32 samples plus ``TRIAL_MEAN_SHIFT`` in ``dM`` and
is ``TRIAL_QUANT_SHIFT`` in ``dS``. The warm blocks weigh 1, 1/2, 1/4 and 1/8,
so the first one replaces the seed scale with the clipped mean absolute
deviation around the seed mean, and the next three average in three more
blocks. ``>>>`` is an arithmetic right shift, rounding toward minus infinity,
so the added half makes each step round to nearest. A block is always
normalized with ``M`` and ``S`` as they were before its own update.

Group ``g`` can report from block ``E + SEED_WAIT[g] + TRIAL_WARM_BLOCKS + 1``
on, later by one block for each gapped block on the way. In the full
configuration the last groups of a pass report 69 blocks of that pass after the
epoch, which is 2,208 full-rate samples in pass 0 and 8,832 in pass 2.

Scale in operation
~~~~~~~~~~~~~~~~~~

A valid row tracks a quantile of ``|Dev|``, not its mean. The step is zero on
average when 27 of 64 samples lie beyond one scale, which in Gaussian noise
puts ``S`` at 0.803 sigma, 0.7 % above the mean absolute deviation that
``SNR_GAIN`` assumes. Every sample moves ``S`` by at most ``S / 512``, however
far it lies from ``M``, so ``S`` moves by at most 7.2 % in one block.

A pulse reaches every row of its pass along a streak of the rows' own tracks,
and with the longer blocks of passes 1 and 2 such streaks cover a large share
of the blocks. A bright streak puts two or more samples beyond the clip limit,
and a long faint one shifts the clipped sum of the block, so either block is
disturbed and leaves ``S`` as it is. In Gaussian noise a block has two samples
beyond ``Lim`` (3.2 sigma) with a probability of about 0.1 %, and a clipped sum
beyond ``16 * S`` with about 2.4 % where neighbouring samples of the row are
independent. Rows of long delay, whose samples iteration 0 correlates, have more
disturbed blocks, which slows their scale but does not move it.

A real change of the noise also disturbs most blocks. The hold count lets
``S`` follow it: after ``TRIAL_HOLD_MAX`` disturbed blocks in a row, every
block updates ``S`` until a block that is not disturbed clears ``r``. A
simulation of this rule over Gaussian noise gives the following figures, and
the rule must meet the bounds of the last column:

.. list-table:: Scale after a step of the noise
   :header-rows: 1

   * - Step of sigma
     - Blocks until ``S`` is within 10 % of its settled value
     - Bound
   * - to twice
     - 70
     - 96
   * - to half
     - 32
     - 48
   * - from a row at ``SCALE_FLOOR`` to a scale of 587
     - 126
     - 160

The floor keeps ``S`` at 1.0 word or more. A beam whose channels are all masked
delivers rows of zeros, which give ``S = SCALE_FLOOR``, ``M = 0`` and S/N 0, so
it raises no detection and the reciprocal below is always defined.

A gap fills its samples with zeros, which would count as data and lower ``S``
for as long as the rows' tracks cross it. A gapped block therefore leaves the
statistics as they are. A gap of ``GAP_MAX`` samples keeps the rows of a group
out of the update for ``ceil((GAP_MAX + Dg * 2^p) / (32 * 2^p))`` blocks or
one more, and it changes no ``M`` or ``S``.

Normalization to S/N
~~~~~~~~~~~~~~~~~~~~

Each word becomes ``Z``, the S/N of the sample in quarter units (noise sigma 4
LSB), computed without a divide as the front end does:

#. Let ``k`` be the position of the leading one of ``S`` (4 to 15).
#. Take the 8-bit mantissa ``m = S >> (k - 7)`` when ``k >= 7``, otherwise
   ``m = S << (7 - k)``.
#. Look up ``Rc = floor((65536 + floor(m / 2)) / m)`` in the reciprocal table
   of *Front-end processing*, section Normalization.
#. Form ``P = (16 * y_j - M) * Rc * SNR_GAIN`` in full (41 bits).
#. ``Z = clamp((P + 2^(16+k)) >>> (17 + k), -32768, 32767)``.

A row block that waits for its seed skips these steps and takes ``Z = 0`` for
every sample. ``Z`` is then stored as one byte of the companded code of *FDMT
formulation*, section Companded ring code, with code scale ``G = 0``, so a
tie is rounded to the even level as in the rings. The code is linear up
to a magnitude of 31 (S/N 7.75) and saturates at 1,984 (S/N 496). Every later
step uses the decoded value ``v = decode(encode(Z, 0), 0)``, for the samples of
the current block as much as for the earlier samples read back from the plane,
so a result does not depend on where block boundaries fall.

DM-time plane
~~~~~~~~~~~~~

The plane holds four slots of 32 bytes for every beam and DM trial. Slot ``q``
of trial ``u`` of beam ``b`` lies at byte offset ``((b * 4 + q) * R + u) * 32``
from the plane base, and byte ``j`` holds the code of pass sample ``32n + j``
of the block ``n`` that wrote it. Block ``n`` writes slot ``n mod 4``.

A block of pass ``p`` writes its slot for every trial of the pass. A row group
is 1 KiB aligned on 1 KiB. The trial unit offers at most one plane beat every 8
cycles, so the idle rule of the memory manager closes its write bursts, which
hold 1 to 16 beats. The block also reads slots ``(n - 1) mod 4`` and
``(n - 2) mod 4`` of the same trials, two 16-beat read bursts per row group,
which give the 64 samples before the block. In the full configuration a pass-0
block writes 1,024 beats and reads 2,048.

The slot of block ``n - 1`` is used only when that block was processed since
the last block of the beam and pass with ``first = 1``, and likewise for block
``n - 2``. Both are taken modulo 2^(43-p), so block 0 after the wrap of the
block number uses the two blocks before the wrap. A slot that is not used reads as zero and is not fetched. So a block
with ``first = 1`` reads nothing, and the block after it reads only slot ``n -
1``. The last write beat of every block is marked, and a read of slot ``n - 1``
is not issued before that block's write completion has returned.

Boxcar bank
~~~~~~~~~~~

The bank has 12 widths:

=============  =  =  =  =  =  =  ==  ==  ==  ==  ==  ==
Width index w  0  1  2  3  4  5  6   7   8   9   10  11
Width W(w)     1  2  3  4  6  8  12  16  24  32  48  64
=============  =  =  =  =  =  =  ==  ==  ==  ==  ==  ==

For every pass sample ``s`` of the block and every width, the boxcar sum is
``B(s, w) = v(s) + v(s-1) + ... + v(s - W(w) + 1)``, which reaches back at most
63 samples into the two earlier slots. The sum is exact in 18 bits. Prefix sums
over the 96 samples give every width with one subtraction.

Boxcar scaling
~~~~~~~~~~~~~~

Iteration 0 of the FDMT sums ``n_c`` consecutive samples of channel ``c``, so
neighbouring samples of a row are correlated. The row statistics measure the
noise of single samples. A boxcar of width ``W`` over the row adds, in channel
``c``, the convolution of a run of ``W`` with a run of ``n_c``, whose noise
variance is ``Q(W, n_c)`` single-sample units, where, with ``a = min(W, n)``
and ``b = max(W, n)``::

    Q(W, n) = a^2 * (b - a + 1) + a * (a - 1) * (2a - 1) / 3

The row and the boxcar then have the variances ``V(1) = sum over c of n_c`` and
``V(W) = sum over c of Q(W, n_c)``. ``V(1)`` equals ``NUM_CHANNELS + d`` in
both configurations. The S/N of the boxcar is the sum scaled by ``C[q][w] =
sqrt(V(1) / V(W(w)))`` in place of ``1 / sqrt(W)``. For a row whose channels
all have ``n_c = 1``, ``C[q][w]`` is ``1 / sqrt(W)``.

There is one constant per scale group ``q = u / BOX_ROWS`` and width, computed
for the middle trial ``u = BOX_ROWS * q + BOX_ROWS / 2`` of the scale group.
``BOX_ROWS`` is 4 in the small configuration and 32 in the full one. With 64
channels, ``V(1)`` grows by half across a 32-row group, and one constant per
row group would be up to 15 % off at the group edges. With 4 rows, every trial
is within 3 % of its own constant, and within 1.5 % in the full configuration
with 32 rows. The generator finds the middle trial's pass and delay ``d`` from
the table above, applies the delay split of *FDMT formulation*
recursively down to the channels to get each ``n_c`` (the last row of the
channel in iteration 0, plus one), and stores ``C`` as u1.15. ``C`` is the
largest integer ``x`` with ``(2x - 1)^2 * V(W) <= 2^32 * V(1)``, which is
``sqrt(V(1) / V(W)) * 2^15`` rounded to the nearest integer, a tie up, without
floating point. Width 0 always gives 32,768. The table is ``BOX_SCALE`` in
``mfrb_box_tab_pkg``, ``R / BOX_ROWS * 12`` entries ordered by scale group and
then width, with ``BOX_ROWS`` and the scale group count ``BOX_GROUPS`` beside
it.

.. table:: Range of the scaling constants

   ======  ============  ===========  ==========  ===========  ==========
   Config  Scale groups  Index 1      Index 1     Index 11     Index 11
                         first group  last group  first group  last group
   ======  ============  ===========  ==========  ===========  ==========
   small   64            22,827       17,967      3,979        2,342
   full    128           22,994       17,957      4,035        2,334
   ======  ============  ===========  ==========  ===========  ==========

The S/N of a boxcar, unsigned 8.8, is::

    T(s, w) = clamp((B(s, w) * C[q][w] + 2^8) >>> 9, 0, 65535)

``B`` is in quarter units, so the shift of 9 is the 15 fraction bits of ``C``
and the factor 1/4, less the 8 fraction bits of the result.

Peak finding
~~~~~~~~~~~~

A boxcar of width ``W`` evaluated at pass sample ``s`` covers pass samples
``s - W + 1`` to ``s``, and its time is the time of ``s``, its last sample at
the bottom of the band. The pair ``(s, w)`` qualifies when ``T(s, w)`` is at or
above ``SH_TRIAL_THRESH`` of the bank of that time. Each row block yields at
most one detection, the qualifying pair with the largest ``T``. A tie goes to
the smaller ``s`` and then to the smaller ``w``.

.. table:: Detection passed from trial to cluster

   ========================================  ==================================
   Field                                     Value
   ========================================  ==================================
   beam, pass, block key, block bank fields  from the block
   time ``t``                                ``s * 2^p``
   DM trial ``u``                            row index of the row block
   width index ``w``                         0 to 11, in the pass's own samples
   S/N                                       ``T(s, w)``, u8.8
   trigger bit                               ``T(s, w)`` at or above
                                             ``SH_TRIG_THRESH`` of the bank of
                                             ``t``
   ========================================  ==================================

Clustering
----------

Coordinates and links
~~~~~~~~~~~~~~~~~~~~~

Clustering compares detections of all passes in one set of coordinates: the
time ``t``, the DM trial ``u`` and the width code ``x``, which is the position
of the full-rate width ``W(w) * 2^p`` in the list 1, 2, 3, 4, 6, 8, 12, 16, 24,
32, 48, 64, 96, 128, 192, 256:

======  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
w       0   1   2   3   4   5   6   7   8   9   10  11
pass 0  0   1   2   3   4   5   6   7   8   9   10  11
pass 1  1   3   4   5   6   7   8   9   10  11  12  13
pass 2  3   5   6   7   8   9   10  11  12  13  14  15
======  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

A cluster keeps the box of its members: first and last time, lowest and highest
DM trial, lowest and highest width code. With the time link ``Lt``, the DM link
``Ld`` and the width link ``Lx`` of ``SH_CLUS_LINK``, a detection is a friend
of an open cluster when all three hold::

    first - Lt <= t <= last + Lt
    dm_min - Ld <= u <= dm_max + Ld
    x_min - Lx <= x <= x_max + Lx

A pulse that straddles the boundary between passes 0 and 1 gives detections at
neighbouring trials (2,047 and 2,048 in the full configuration) with times and
width codes that differ by little, so they join one cluster and the pulse is
reported once. A closed cluster takes no further detection.

Cluster table
~~~~~~~~~~~~~

Each beam has a table of ``CLUSTER_ENTRIES`` (16) entries, and a detection is
compared with the 16 entries of its beam in parallel. The valid bits are flops
and the other 231 bits of an entry are kept in SRAM, one word of 16 entries per
beam, which the cluster unit loads when a block of that beam begins.

.. table:: Cluster entry

   =========================================  ====  ===========================
   Field                                      Bits  Contents
   =========================================  ====  ===========================
   valid, closed, window, triggered           4     entry in use, closed,
                                                    closed by the window limit,
                                                    trigger raised
   first, last                                96    smallest and largest member
                                                    time
   peak time, trial, width, S/N, trigger bit  81    fields of the peak
                                                    detection
   dm_min, dm_max                             24    smallest and largest member
                                                    trial
   x_min, x_max                               8     smallest and largest member
                                                    width code
   members                                    16    detections merged,
                                                    saturating at 65,535
   passes                                     3     bit ``p`` set when a
                                                    pass-``p`` detection joined
   =========================================  ====  ===========================

One peak is better than another when its S/N is larger, on equal S/N when its
time is smaller, and on equal time when its trial is smaller. Time and trial
together identify a detection, so the order is total.

A detection is handled as follows:

#. Drop it when the beam has a floor and ``t`` is below the floor. It is counted
   in ``CNT_LATE_DROP`` and sets ``LATE_DROP``.
#. Find the open clusters of which it is a friend. If there are some, merge
   the detection and all of them into the lowest of their entries and free the
   others. The box, member count and passes combine, the peak is the best of
   the peaks and the detection, and the triggered bit is set when any part had
   it.
#. If there are none and no entry is free, evict the entry with the smallest
   peak time (the lower entry index on a tie). Its trigger is raised first if
   its trigger bit is set and its triggered bit clear. It then leaves as a
   candidate with flag bit 0 and is counted in ``CNT_CLUSTER_EVICT`` with
   ``CLUSTER_EVICT``. The release step of the
   closing rules follows, and then step 1 is applied again, because the floor
   may have risen above ``t``.
#. Start a new cluster from the detection in the lowest free entry.

Clusters merge only through a detection. Two boxes that come to overlap stay
apart until a detection befriends both. The floor of a beam is the peak time of
the last cluster released. It does not exist after a reset, and every release
sets it. Released peaks never decrease, because every cluster in the table has
a peak at or above the floor.

Block order into clustering
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks of one beam enter clustering in increasing key order, by the end
sample and then by pass (0 first). The scheduler issues the blocks of a beam,
and skips those of a disabled pass, in that order, and the FDMT engines and the
trial unit keep their order. The cluster unit therefore takes blocks as they
arrive, and memory timing cannot change which clusters form. Blocks of
different beams arrive interleaved in any order, which changes nothing, because
beams share no cluster state. Only a block with ``first = 1`` that starts a new
epoch can have a smaller key than the block before it.

The watermark of a beam is the earliest time at which a later block can still
place a detection. After block ``K = (E, p0)``, the next block of pass ``p`` in
key order has the first full-rate sample::

    f(p) = ceil((E + 2) / B) * B - B     for p <= p0
    f(p) = ceil((E + 1) / B) * B - B     for p >  p0

where ``B = 32 * 2^p``, and the watermark is ``Wm = min(f(0), f(1), f(2))``. It
depends only on ``K``. It counts every pass, enabled or not, because a pass can
be enabled again at a later block, and it lies between ``E - 127`` and ``E +
1``.

Cluster closing and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of every block the cluster unit applies the steps below to the
beam's table, with ``Lt`` and the window ``Wc`` of ``SH_CLUS_WINDOW`` from the
block's bank:

#. Set the watermark ``Wm`` of the block's key.
#. Close every open cluster with ``Wm > last + Lt``. Close every other open
   cluster with ``Wm > first + Wc`` and set its window bit, which becomes
   candidate flag bit 2, so a repeating interferer cannot hold a cluster open
   without limit.
#. Raise the trigger of every cluster whose trigger bit is set and whose
   triggered bit is clear, if ``Wm > peak time + Lt`` or the cluster is closed,
   in the order of peak time and entry index. Set its triggered bit.
#. Release clusters: while the entry with the smallest peak time (the lower
   entry index on a tie) is closed, it leaves as a candidate.

A closed cluster waits only for open clusters with earlier peaks, and the
candidates of one beam leave in order of peak time. A trigger is raised once
per cluster, as soon as no later detection can fall within the time link of its
peak, and a cluster that leaves by eviction or flush raises a trigger it still
owes as it leaves. A merged cluster that holds a triggered part raises no
further trigger. Release does not wait for the output stream, because the
candidate queue drops what it cannot take.

Candidate record
~~~~~~~~~~~~~~~~

=================================  ============================================
Field                              Source
=================================  ============================================
kind, beam                         1, the cluster's beam
sequence number                    peak time
DM trial index, width index, S/N   ``u``, ``w`` and S/N of the peak detection
number of detections               members
flags                              bit 0 left by eviction, bit 1 triggered bit,
                                   bit 2 window bit
passes                             passes
lowest and highest DM trial index  dm_min, dm_max
first and last sample              first, last
=================================  ============================================

Candidate queue and triggers
----------------------------

Every released candidate and every raised trigger goes through the rate limiter
of its beam. A candidate that passes goes to the candidate queue
(``CAND_DEPTH`` entries). A trigger that passes is offered to the cut-out DMA
for admission and then goes to the trigger queue (``TRIG_DEPTH`` entries). The
output framing takes a trigger ahead of any candidate. A record that finds its
queue full is dropped.

.. table:: Drops

   =========  ==========  =====================================
   Record     Cause       Counter and event
   =========  ==========  =====================================
   candidate  rate limit  ``CNT_CAND_DROP_RATE``, ``CAND_DROP``
   candidate  queue full  ``CNT_CAND_DROP_FULL``, ``CAND_DROP``
   trigger    rate limit  ``CNT_TRIG_DROP_RATE``, ``TRIG_DROP``
   trigger    queue full  ``CNT_TRIG_DROP_FULL``, ``TRIG_DROP``
   =========  ==========  =====================================

A trigger dropped by the rate limit asks for no cut-out. A trigger dropped on a
full queue has already been decided by the DMA, so its cut-out goes ahead and
its completion record still comes. Whether a queue is full depends on the
output stream, so a model cannot predict these two drops. It can check them
against the counters, as it does for resync records.

Rate limiter
~~~~~~~~~~~~

Each beam has one window for candidates and one for triggers, each an open bit,
a start time ``Rs`` and a count. The limit ``N`` (``SH_RATE`` bits 15:0 for
candidates, 31:16 for triggers) and the length ``Rw`` (``SH_RATE_WINDOW``) come
from the bank of the block being clustered. For a record with peak time ``t``:

#. If no window is open, or ``t - Rs >= Rw`` (signed), open a window with ``Rs =
   t`` and a count of 0.
#. If the count is below ``N``, the record passes and the count grows by 1.
   Otherwise it is dropped.

The count includes records that pass and are then dropped on a full queue, so
the limiter follows from the records alone. The limit is per beam because the
beams progress independently, and only a per-beam count is reproducible.

Trigger record
~~~~~~~~~~~~~~

=================================================  ============================
Field                                              Source
=================================================  ============================
kind, beam                                         2, the cluster's beam
sequence number, DM trial index, width index, S/N  the peak when the trigger is
                                                   raised
flags                                              bit 0 admitted, bit 1
                                                   refused by the time rule,
                                                   bit 2 refused for lack of a
                                                   slot
cut-out slot index                                 slot taken when admitted,
                                                   otherwise 0
span first sample and length                       the span below, also when
                                                   refused
=================================================  ============================

Cut-out DMA
-----------

Span
~~~~

A trigger with peak time ``t``, trial ``u`` and width index ``w`` of pass ``p``
asks for the pass-0 spectra of the span::

    first = t - F(u) - (W(w) << p) - CUT_MARGIN
    len   = F(u) + (W(w) << p) + (1 << p) + 2 * CUT_MARGIN

The span covers the boxcar at the bottom of the band, the sweep of ``F(u)``
samples across the band and a margin of 64 samples before and after. The
longest span is 8,576 samples (8,781,824 bytes) in the full configuration and
896 samples in the small one.

Admission
~~~~~~~~~

Admission is counted in sample periods, one period per sequence number. The DMA
keeps for each beam a finish time ``Fb``, which has no value after a reset. A
span costs ``c = ceil(len * NUM_CHANNELS * NUM_BEAMS / CUT_BYTES)`` periods,
which is ``ceil(len / 2)`` in the full configuration and ``ceil(len / 256)`` in
the small one. Let ``E`` be the end of the block during which the trigger was
raised. Then::

    start  = max(Fb, E + 1)         (E + 1 when Fb has no value)
    finish = start + c

The trigger is refused with flag bit 1 when ``finish + CUT_LAG > first +
HIST_DEPTH`` (signed). Otherwise it is refused with flag bit 2 when
``CUTOUT_FILL - CUTOUT_RELEASE`` (modulo 256) is not below ``CUTOUT_SLOTS``.
Otherwise it is admitted. ``Fb`` becomes ``finish``, the cut-out takes the slot
under the slot pointer of *Interface specification*, section DM-time plane and
cut-out slots, and ``CUTOUT_FILL`` grows by 1. A refusal
changes nothing and counts in ``CNT_CUTOUT_REFUSED`` with ``CUTOUT_REFUSED``.

Each beam is credited ``CUT_BYTES / NUM_BEAMS`` bytes a period, 2,048 in the
full configuration. While the ring writer is no more than ``CUT_LAG`` samples
ahead of the block that raised the trigger, the copy of an admitted span
finishes at that rate before the ring writer reaches the first sample of the
span again. All beams together count on 1.02 GB/s of reads and the same of
writes, half of the 2.0 GB/s that the memory manager guarantees to the DMA on
each. The factor of two is the margin for serving cut-outs in admission order
and for waiting behind one long span, and a copy that falls behind all the same
is marked incomplete. The time rule uses only sequence numbers and the beam's
own triggers, so a model reproduces it. The slot rule depends on when software
releases slots, so a test that needs a given outcome keeps enough slots
released.

Copy and completion
~~~~~~~~~~~~~~~~~~~

Admitted cut-outs wait in a queue of ``CUT_QUEUE_DEPTH`` entries, which never
overflows because every entry holds a slot. The DMA copies them one at a time,
in admission order. Sample ``first + k`` of the span is read from the history
ring of the beam and written to byte ``k * NUM_CHANNELS`` of the slot, at
``CUTOUT_BASE`` plus ``slot * CUTOUT_SLOT_SIZE`` pages, so the slot holds the
pass-0 spectra of the span sample after sample, as they are in the ring. The
memory manager combines the reads and the writes into bursts of up to 16 beats.

The DMA reads a sample only once it is below the ring's durable position, and
it waits until then. A missing sample is already zero in the ring. A sample
before the beam's epoch is written as zeros. A sample that is below
``valid_from`` when its read data returns has been overwritten. It is written
as zeros and the cut-out is incomplete. When the beam's epoch changes after
admission, every sample not yet read is written as zeros and the cut-out is
incomplete. A trigger whose cluster belongs to an earlier epoch than the
beam's epoch at admission is admitted by the same rules, but none of its span
is read. Every sample of its slot is written as zeros, and the cut-out is
incomplete. A span longer than the slot is cut to the first
``floor(CUTOUT_SLOT_SIZE * 4096 / NUM_CHANNELS)`` samples.

The wait for a durable sample is bounded, so a beam whose input stops cannot
hold up the cut-outs behind it. The DMA keeps a wait count, which restarts at 0
when a cut-out starts and whenever the durable position of the beam's pass-0
ring changes. It grows by 1 in each cycle in which that position stays the same,
the DMA waits for a sample of the span to become durable and ``ctrl_all_halt``
is low. When it reaches ``CUT_WAIT_CYCLES``, the DMA reads nothing more of the
span, every sample not yet read is written as zeros, and the cut-out has timed
out. ``CUT_WAIT_CYCLES`` is 2^20 cycles (about 27 sample periods) in the full
configuration and 2^14 in the small one. A timed-out cut-out has status 2 even
when it was also overtaken or its epoch changed later, and it counts in
``CNT_CUTOUT_TIMEOUT`` with ``CUTOUT_TIMEOUT`` instead of
``CNT_CUTOUT_INCOMPLETE``.

When the last write of the slot has its completion, the DMA sends the
completion record and then starts the next cut-out.

.. table:: Cut-out completion record

   ========================================  ==================================
   Field                                     Source
   ========================================  ==================================
   kind, beam                                4, the trigger's beam
   sequence number                           the trigger's peak time
   status                                    0 complete, 1 incomplete,
                                             2 timed out
   slot index, span first sample and length  as in the trigger record
   bytes written                             samples written times
                                             ``NUM_CHANNELS``
   ========================================  ==================================

Cut-out slots
~~~~~~~~~~~~~

The cut-out DMA writes only slots that software has released, as *Interface
specification*, section DM-time plane and cut-out slots, gives. An admission in
the cycle of a ``CUTOUT_RELEASE`` write sees the count before the write.

Pulse injector
--------------

The injector adds the enabled programs of ``SH_INJ_*`` to the normalized
spectra, before the decimators, so an injected pulse reaches all three passes
as a real one would. Program ``i`` has an enable, a beam, a start ``T``, a DM
trial ``u``, a width ``Wi`` in samples and an unsigned amplitude ``A``. Every
spectrum uses the programs of its own bank. A program adds to the spectra of
its beam a boxcar of ``Wi`` samples that reaches the bottom of the band at
``T`` and each channel ``c`` earlier by its share of the sweep ``F(u)``::

    off(c) = (F(u) * K[c] + 2^19) >> 20

``K[c]`` is the fraction of the sweep between the bottom of the band and the
lower edge ``f_c`` of channel ``c``, ``(f_lo^-2 - f_c^-2) / (f_lo^-2 -
f_hi^-2)``, rounded to 20 fraction bits with a tie up. The generator computes
it exactly from the band edges as a rational number and stores it as
``INJ_CHAN_FRAC`` in ``mfrb_fdmt_tab_pkg``. Channel 0 has ``K = 0``.

A real pulse sweeps across each channel from its upper edge to its lower edge,
so it is smeared over the channel's own share of the sweep. The injector does
the same. In channel ``c`` a program covers the samples from its arrival at the
upper edge, the lower edge of channel ``c + 1``, to its arrival at the lower
edge plus the width. For a spectrum with time ``s`` and each channel ``c``, the
injector adds the amplitudes ``A`` of every enabled program of the spectrum's
beam with::

    T - off(c + 1) <= s < T - off(c) + Wi

where ``off(C) = F(u)`` for the top channel ``C - 1``, which is ``K = 2^20``
at the upper edge of the band. Call this sum ``t_c``. A width of 0, or a trial
``u`` at or above ``R``, adds nothing.

When zero-DM subtraction is enabled in the spectrum's bank (``SH_RFI_CLIP``
bit 18), the injector also removes the channel mean of its own addition. The
RFI unit has already removed the mean of every real spectrum, so a real pulse
leaves almost nothing in the lowest trials, and their rows carry little noise.
An injected pulse that kept its mean would stand out in those rows ahead of
its arrival. With ``P`` the sum of ``t_c`` over all ``C`` channels of the
spectrum and ``L = log2(C)``, channel ``c`` gives up the share::

    d_c = ((P * (c + 1)) >> L) - ((P * c) >> L)

The shares add up to ``P`` exactly, and each is ``P >> L`` or one more. With
zero-DM disabled, ``d_c = 0``. The result is added to the normalized sample
once, ``q' = clamp(q + t_c - d_c, -128, 127)``. A missing sample stays zero,
because a gap travels as one item and carries no data.

Special cases
-------------

Epochs and re-enabled passes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block with ``first = 1`` starts the beam's first epoch, a new epoch after a
resync, or a pass that was enabled again. Before its detections, the cluster
unit flushes the beam: every open cluster closes, triggers are raised as in the
closing steps, and every cluster is released in peak order. If the key of the
block is not greater than the key of the beam's last block, time has gone back.
The floor, the two rate windows and the cut-out finish time ``Fb`` of the beam
are then cleared after the flush, as after a reset. The trial unit has already
treated the block's statistics and earlier plane slots as empty.

Flushing at every ``first = 1`` block splits a cluster that spans the start of
a pass after a reconfiguration. Such a case is rare, and the rule keeps the
order of candidates intact without any state that depends on timing.

Concurrent events
~~~~~~~~~~~~~~~~~

==========================================  ===================================
Meeting                                     Outcome
==========================================  ===================================
records of different beams                  The order on the output stream is
                                            free.
a trigger and the candidate of its cluster  The trigger leaves first.
two records of one kind and one beam        They leave in the order of raising
                                            or release.
completion records of different cut-outs    They leave in admission order.
==========================================  ===================================

Halt and clear
~~~~~~~~~~~~~~

While ``ctrl_all_halt`` is high, the trial unit and the DMA finish the bursts
they have started and start no new memory work. ``ctrl_all_clear`` empties the
back end. The trial unit marks the statistics words of every beam and pass as
stale, so every group reads as ``EMPTY``. The epoch block indices of the trial
unit, the plane slot counts, the cluster tables, floors, rate windows, finish
times and both queues are cleared. Cut-outs that
are queued or being copied are dropped without a completion record, and their
slots stay taken until software releases them. ``CUTOUT_FILL`` keeps its value.

Trigger latency
---------------

A trigger must leave within 512 sample periods of the pulse tail reaching the
bottom of the band. The peak time is at or before the tail. The trigger is
raised at the end of the first block with ``Wm > peak time + Lt``, and ``Wm >=
E - 127``, so a block with ``E >= t + Lt + 128`` is enough, and the next block
end of pass 0 comes at most 31 samples later. The worst case with the default
time link of 64 samples is below.

.. list-table::
   :header-rows: 1

   * - Step
     - Periods
   * - tail to the end of the block that moves the watermark past the peak
       plus the time link
     - up to 223
   * - wait for the engines
     - up to 32
   * - FDMT, trial, peak finding and clustering of that block
     - up to 32
   * - trigger queue and output stream
     - under 1
   * - total
     - about 288

The total grows one for one with the time link and stays within 512 periods for
links up to 288 samples.

Memory and SRAM
---------------

The plane takes ``NUM_BEAMS * 4 * R * 32`` bytes, 16 MiB in the full
configuration and 128 KiB in the small one. Per beam-period it moves 2,816
row-samples, one byte written and two read, about 4.2 GB/s for 32 beams.

.. table:: SRAM of the back end, full configuration

   =====================  ====================  ====================
   Memory                 Organization          Bits
   =====================  ====================  ====================
   row statistics         32 x 4,096 x 35 bits  4,587,520
   cluster tables         32 x 3,952 bits       126,464
   candidate queue        256 x 256 bits        65,536
   cut-out request queue  256 x 128 bits        32,768
   =====================  ====================  ====================

*FDMT formulation*, section SRAM budget, lists every RAM of the block, which
come to 33,638,756 bits (4.01 MiB). The flags that mark statistics words as
current (96 bits), the epoch block indices (4,128 bits), the cluster valid bits
(512), the trigger queue (3,072 bits) and the per-beam floors, windows and
finish times are flops. ``BOX_SCALE``, ``SEED_WAIT`` and ``INJ_CHAN_FRAC``
are constant tables.

Counters and events
-------------------

The drop, eviction, late-drop and refusal counters are given with their rules
above. The others count when the record is handed to the output framing.

=========================  =====================  ===========================
Counter                    Event                  Record
=========================  =====================  ===========================
``CNT_CANDIDATES``         ``CANDIDATE``          candidate
``CNT_TRIGGERS``           ``TRIGGER``            trigger
``CNT_CUTOUT_DONE``        ``CUTOUT_DONE``        completion with status 0
``CNT_CUTOUT_INCOMPLETE``  ``CUTOUT_INCOMPLETE``  completion with status 1
``CNT_CUTOUT_TIMEOUT``     ``CUTOUT_TIMEOUT``     completion with status 2
=========================  =====================  ===========================
