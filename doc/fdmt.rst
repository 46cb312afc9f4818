FDMT formulation
================

Dedispersion is a streaming, integer fast dispersion measure transform (FDMT).
It runs three times over the same band: pass 0 at the full sample rate, pass 1
on 2x and pass 2 on 4x decimated spectra. Each pass computes the same number of
delays, so pass 1 and pass 2 reach two and four times further in time. The
transform is split between two engines. The on-chip engine forms the
per-channel running sums and the first few iterations, keeping its history
exact in SRAM. The off-chip engine runs the late iterations, whose lags reach
hundreds of samples, and keeps their history as companded bytes in HBM rings.

Every constant that an engine or a model needs is generated into the package
``mfrb_fdmt_tab_pkg`` from the band, the channel count and the delay count.
This document defines those constants, so you can build the tables yourself and
compare them with the package.

Band, delays and passes
-----------------------

Both configurations cover 1,200 to 1,600 MHz with ``NCH`` channels. Channel 0
is the lowest frequency, and channel ``c`` covers ``[f_lo + c*df, f_lo +
(c+1)*df)`` with ``df = (f_hi - f_lo) / NCH``. The delay ``d`` of a row is the
dispersion sweep across the whole band in samples of the pass, and its time
``t`` is the arrival time at the bottom of the band.

=====================  =====  =====
Figure                 small  full
=====================  =====  =====
Beams                  4      32
Channels ``NCH``       64     1,024
Delays per pass ``D``  128    2,048
Iterations ``L``       6      10
=====================  =====  =====

The input of every pass is one signed 8-bit sample per channel and sample, in
two's complement. At the default gain the normalized noise sigma is about 3.75
LSB (*Front-end processing*, section Normalization), and the code scales below
are set for that level. Pass 1 and pass 2 receive samples that the front end
has already decimated and requantized at the same noise level. A
missing sample is 0, and so is every sample before the first one of a pass.
Pass 0 reports delays 0 to ``D-1``. Pass 1 and pass 2 report delays ``D/2`` to
``D-1`` of their own sample rate.

Sub-band recursion
------------------

Iteration ``i`` (``i = 0 .. L``) holds ``NCH >> i`` sub-bands of ``2^i``
channels. Sub-band ``(i, s)`` covers channels ``s*2^i`` to ``(s+1)*2^i - 1``,
that is frequencies ``f_a = f_lo + s*2^i*df`` to ``f_b = f_a + 2^i*df``. Its
row ``d`` at time ``t`` is the sum along the track that crosses the sub-band
with delay ``d`` and reaches ``f_a`` at ``t``.

Iteration 0 forms running sums of each channel::

    Y(0, c, m, t) = x(c, t) + x(c, t-1) + ... + x(c, t-m)

Every later iteration combines the low half ``(i-1, 2s)`` and the high half
``(i-1, 2s+1)``. The high half is read ``d_lo`` samples earlier, because the
track leaves it at the split frequency ``d_lo`` samples before it reaches the
bottom::

    Y(i, s, d, t) = Y(i-1, 2s, d_lo, t) + Y(i-1, 2s+1, d_hi, t - d_lo)

The rows of the pass are ``Y(L, 0, d, t)``. Without the off-chip rounding,
each row is the integer sum of the input along a discretized track. You find
the track of row ``d`` by applying the split below recursively down to the
channels, which gives every channel a time offset and a run of ``m + 1``
samples.

Delay split
^^^^^^^^^^^

Each sub-band with ``i >= 1`` has a split ratio, the low half's share of the
delay. It is computed in IEEE double precision, with frequencies in MHz, and
rounded to a 20-bit fixed-point number::

    f_m   = f_a + 2^(i-1)*df
    ratio = (f_a^-2 - f_m^-2) / (f_a^-2 - f_b^-2)
    P     = floor(ratio * 2^20 + 0.5)

    d_lo  = (d*P + 2^19) >> 20
    d_hi  = d - d_lo

No ratio lies within 0.001 LSB of a rounding tie in either configuration, so
any double-precision computation of ``P`` gives the same integer.

The engines step through the rows of a sub-band with an accumulator instead of
a multiply. It starts at ``A = d_first*P + 2^19`` for the first row, adds ``P``
for each following row and gives ``d_lo = A >> 20``. ``A`` stays below 2^31.
As ``d`` steps by one, ``d_lo`` and ``d_hi`` each step by 0 or 1.

Needed rows
^^^^^^^^^^^

Only rows that a reported row depends on are computed. The last iteration
holds rows 0 to ``D-1`` in pass 0 and ``D/2`` to ``D-1`` in passes 1 and 2.
Going down from iteration ``L`` to 1, a sub-band with rows ``a`` to ``b``
needs rows ``d_lo(a)`` to ``d_lo(b)`` of its low half and ``d_hi(a)`` to
``d_hi(b)`` of its high half. Every row in these ranges is used, because the
split steps by at most one. In iteration 0 a channel with last row ``m``
costs ``m`` adds, because its sums are built as a chain. Every later output
row costs one add.

The largest last row in iteration 0 is 3 in both configurations, so the input
block reader supplies 3 samples before each block (``INPUT_OVERLAP``).

Lag windows and block processing
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A high row ``r`` is read by every output row ``d`` of the parent sub-band with
``d_hi = r``, at lag ``d_lo``. Its lag window ``Lmin(r)`` to ``Lmax(r)`` is
the smallest and the largest of those lags.

An engine processes a block of 32 samples of one beam and pass, starting at
``t0 = 32*b``. An output at ``t`` reads the high row at ``t - d_lo``. Samples
at or after ``t0`` come from the block buffer of the previous iteration. Older
samples come from the history (on chip) or the ring (off chip), so a row needs
the ``Lmax(r)`` samples ``t0 - Lmax(r)`` to ``t0 - 1``.

Word formats and rounding
-------------------------

The on-chip iterations are exact. A row that sums ``n`` input samples lies in
``[-128n, 127n]`` and is held in ``8 + ceil(log2 n)`` bits. The datapath width
of an iteration is that of its widest row.

An off-chip iteration works on 16-bit words ``y`` at a scale ``2^S``, so that
``y`` approximates the exact sum divided by ``2^S``. Iteration ``i`` computes::

    h = decode(encode(y_hi, G), G)
    v = y_lo + h
    y = v              if K = 0
    y = (v + 1) >> 1   if K = 1     (arithmetic shift)

``y_lo`` is the low-half word, ``y_hi`` the high-half word at ``t - d_lo``,
``G`` the code scale of the iteration and ``K`` its shift. The high half always
passes through the code, also for the part of the lag window that lies inside
the block, so a result does not depend on where the block boundaries fall. The
sum ``v`` needs 18 bits. The scale grows by the shift, ``S(i) = S(i-1) +
K(i)``, and the scale of the last on-chip iteration is 0.

The shift ``K`` is the smaller of 0 and 1 for which the largest possible word
stays below 32,768::

    U(i) = 2*U(i-1) + 2^S(i-1) * up(i) + K * 2^(S(i-1)+K-1)
    (128*n_max + U(i)) >> (S(i-1) + K)  <  32768

``n_max`` is the largest term count of the iteration's rows. ``U`` is the most
that rounding can add to a magnitude, 0 up to the last on-chip iteration, and
``up(i)`` is the code's half step at the largest high-half word ``A(i) =
(128*n_hi + U(i-1)) >> S(i-1)``, where ``n_hi`` is the largest term count of
the high rows. A saturated code only lowers a magnitude, so ``up(i)`` is 0 when
``A(i)`` saturates. One shift per iteration is always enough, so the words
never overflow.

The code scale is chosen so that the noise of the stored rows lands near 3 code
LSB. With ``n_mean`` the mean term count of the high rows that iteration ``i``
reads::

    G = max(0, floor(log2(3.75*sqrt(n_mean) / (3 * 2^S(i-1))) + 0.5))

Because a row's noise grows with the square root of its term count, the noise
of single rows spreads around 3 LSB, as listed in the code sigma column below.
In neither configuration does an iteration lie within 0.001 of a rounding tie
of the logarithm.

In the tables below, rows are the computed rows of the iteration, adds are per
beam-sample, width is the datapath width in bits, and ``Lmax`` is the largest
lag of the high rows that the iteration reads. Code sigma is the noise of
those rows in code LSB.

.. table:: Small configuration

   =======  =========  =========  ====  ====  =====  ========  =====  =====  ==========  ====  ==========
   Pass     Iteration  Sub-bands  Rows  Adds  Width  Engine    Shift  Scale  Code scale  Lmax  Code sigma
   =======  =========  =========  ====  ====  =====  ========  =====  =====  ==========  ====  ==========
   0        0          64         191   127   10     on chip
   0        1          32         159   159   11     on chip                             3
   0        2          16         143   143   12     on chip                             6
   0        3          8          135   135   13     on chip                             12
   0        4          4          131   131   14     on chip                             23
   0        5          2          129   129   16     off chip  0      0      3           43    1.9 to 3.3
   0        6          1          128   128   16     off chip  0      0      3           77    2.7 to 4.2
   1 and 2  0          64         127   127   10     on chip
   1 and 2  1          32         95    95    11     on chip                             3
   1 and 2  2          16         79    79    12     on chip                             6
   1 and 2  3          8          71    71    13     on chip                             12
   1 and 2  4          4          67    67    16     off chip  0      0      2           23    3.4 to 5.0
   1 and 2  5          2          65    65    16     off chip  0      0      3           43    2.4 to 3.3
   1 and 2  6          1          64    64    16     off chip  0      0      3           77    3.5 to 4.2
   =======  =========  =========  ====  ====  =====  ========  =====  =====  ==========  ====  ==========

.. table:: Full configuration

   =======  =========  =========  =====  =====  =====  ========  =====  =====  ==========  =====  ==========
   Pass     Iteration  Sub-bands  Rows   Adds   Width  Engine    Shift  Scale  Code scale  Lmax   Code sigma
   =======  =========  =========  =====  =====  =====  ========  =====  =====  ==========  =====  ==========
   0        0          1,024      3,071  2,047  10     on chip
   0        1          512        2,559  2,559  11     on chip                             3
   0        2          256        2,303  2,303  12     on chip                             6
   0        3          128        2,175  2,175  13     on chip                             12
   0        4          64         2,111  2,111  14     on chip                             24
   0        5          32         2,079  2,079  16     off chip  0      0      3           48     1.9 to 3.8
   0        6          16         2,063  2,063  16     off chip  1      1      3           96     2.7 to 5.2
   0        7          8          2,055  2,055  16     off chip  0      1      3           189    1.9 to 3.6
   0        8          4          2,051  2,051  16     off chip  1      2      3           367    2.7 to 5.0
   0        9          2          2,049  2,049  16     off chip  1      3      3           692    1.9 to 3.3
   0        10         1          2,048  2,048  16     off chip  1      4      2           1,241  2.7 to 4.3
   1 and 2  0          1,024      2,047  2,047  10     on chip
   1 and 2  1          512        1,535  1,535  11     on chip                             3
   1 and 2  2          256        1,279  1,279  12     on chip                             6
   1 and 2  3          128        1,151  1,151  13     on chip                             12
   1 and 2  4          64         1,087  1,087  16     off chip  0      0      2           24     3.4 to 5.3
   1 and 2  5          32         1,055  1,055  16     off chip  0      0      3           48     2.4 to 3.8
   1 and 2  6          16         1,039  1,039  16     off chip  1      1      4           96     1.7 to 2.6
   1 and 2  7          8          1,031  1,031  16     off chip  1      2      3           189    2.4 to 3.6
   1 and 2  8          4          1,027  1,027  16     off chip  0      2      2           367    3.4 to 5.0
   1 and 2  9          2          1,025  1,025  16     off chip  1      3      3           692    2.4 to 3.3
   1 and 2  10         1          1,024  1,024  16     off chip  1      4      2           1,241  3.5 to 4.3
   =======  =========  =========  =====  =====  =====  ========  =====  =====  ==========  =====  ==========

Companded ring code
^^^^^^^^^^^^^^^^^^^

A stored sample is one byte: a sign in bit 7, an exponent ``e`` in bits 6:4
and a mantissa ``m`` in bits 3:0. Decoding gives a word in the scale of the
iteration that produced it::

    mag = m                      if e = 0
    mag = (16 + m) << (e - 1)    if e >= 1
    h   = (sign ? -mag : mag) << G

Codes 0 to 31 are linear with a step of ``2^G``. Above that, each exponent
doubles the step, so the relative step is at most 2/34, about 5.9%. The largest
magnitude is 1,984 code LSB, or about 660 times the noise at 3 code LSB.

Encoding rounds the magnitude ``a = |y|`` to the nearest level, and a tie to
the even level. For ``e = 1 .. 7`` in turn it forms, with ``k = G+e-1``::

    q(e) = (a + 2^(k-1) - 1 + ((a >> k) & 1)) >> k    if k >= 1
    q(e) = a                                           if k = 0

and stops at the first ``e`` with ``q(e) < 32``. If that is ``e = 1`` and
``q(1) < 16``, the code is ``e = 0, m = q(1)``. Otherwise it is ``e, m = q(e) - 16``. When no ``e`` up to 7
qualifies, that is for ``a >= 2016 * 2^G``, the code saturates at ``e = 7,
m = 15``. The sign bit is set when ``y`` is negative and the magnitude code is
not zero.

Ties must not be rounded up. A word is an integer, so with ``k >= 1`` one
magnitude in ``2^k`` is a tie, and rounding each of them up moves the stored
word away from zero by half a word on average, whatever the code scale. Every
coded node then adds a term that follows the sign of its noise but hardly
grows with a bright pulse, so it costs S/N several times over what the
rounding itself costs. Rounded to even, the code error has no bias and is
close to uniform over one step, with a variance of ``2^(2G)/12`` in the
iteration's word. Iteration ``i`` codes half of the terms of a row, so it
raises the noise variance of the row by a share of about ``1/(24*c(i)^2)``,
where ``c(i)`` is its code sigma. With the code sigma near 3, the six
off-chip iterations of pass 0 (full configuration) add about 2.7 % to the
variance, or 1.3 % of S/N. The loss budget in *Verification*, section Loss
budget, gives the figures that the survey measures.

Noise and pulses up to several hundred sigma stay below saturation. Only a
track that is full scale over much of its length, such as saturated broadband
RFI, reaches it in the late iterations of the full configuration.

Rounding bound
^^^^^^^^^^^^^^

Each off-chip node of a row's recursion tree adds two errors: the code error of
its high half and the rounding of its shift. For a row of the last iteration
with word ``y`` and exact track sum ``T``::

    |y * 2^S(L) - T|  <=  sum over off-chip nodes of
                          ( 2^S(i-1) * err(a) + K(i) * 2^(S(i)-1) )

    err(a) = floor(2^G / 2)       for a code with e <= 1
    err(a) = 2^(G+e-2)            for a code with 2 <= e <= 7
    err(a) = a - 1984 * 2^G       for a saturated code

``a`` is the magnitude of the stored high-half word. Below saturation
``err(a)`` is at most ``max(floor(2^G / 2), a / 31.5)``, and it never falls as
``a`` grows. You can therefore evaluate the bound from exact sums alone, as the
pass-0 NumPy check does. For every node, replace ``a`` by ``floor((|Y_hi| +
E_hi) / 2^S(i-1))``, where ``Y_hi`` is the exact sum of the high half and
``E_hi`` the bound already found for it. The result can only be larger than
the bound from the stored words.

An iteration ``i`` contributes ``2^(L-i)`` nodes to a row. Two numbers follow
from the formula.

* The linear bound holds when every stored code has ``e <= 1``, which is the
  case for noise at the normalized level. It is ``E_lin(L)`` with ``E_lin(i) =
  2*E_lin(i-1) + 2^S(i-1)*floor(2^G/2) + K*2^(S(i)-1)``.
* The full bound holds for any input. It is ``E(L)`` with the same recurrence,
  but with ``err(A(i))`` at the largest high-half word ``A(i)`` of the
  iteration. In the full configuration it includes saturation, so it only
  shows that the error is finite.

Both are zero up to the last on-chip iteration.

.. table:: Small configuration

   =======  ============  ==========
   Pass     Linear bound  Full bound
   =======  ============  ==========
   0        12            512
   1 and 2  20            768
   =======  ============  ==========

.. table:: Full configuration

   =======  ============  ==========
   Pass     Linear bound  Full bound
   =======  ============  ==========
   0        376           326,216
   1 and 2  576           356,960
   =======  ============  ==========

The reference FDMT confirms the bounds. With noise at the normalized level it
keeps every code in the linear range, and its largest error stays within the
linear bound. In the runs of ``python3 -m pytest dv/ref`` (the ``fdmt_ref``
group of ``make test``) the largest error was 12 (small, pass 0, every
row), so that bound is tight, and 159 (full, pass 0, 43 sampled rows). A pulse
of S/N about 200 at delay 1,500 (full, pass 0) gave a largest error of 428,
against 2,752 from the stored codes and 2,912 from exact sums. With full-scale
random input in the small configuration, the error stays within the formula,
which in turn stays within the full bound.

On-chip and off-chip split
--------------------------

The split is by iteration count and is the same in both configurations. Pass 0
runs iterations 1 to 4 on chip and passes 1 and 2 run iterations 1 to 3 on
chip. Iteration 0 is always on chip. Every on-chip high row has a lag window
of at most 32 samples, so its history is the tail of the previous block. The
first off-chip iteration of pass 0 has lags up to 48 (full) and 43 (small).
Passes 1 and 2 hand over one iteration earlier. Keeping their iteration 4 on
chip would add about 803 KiB of history to save about 0.43 GB/s of ring
traffic, because those passes run at a half and a quarter of the rate.

The figures below count, per beam-sample of the pass, the adds of the
recursion and the bytes moved. History bytes are the SRAM words read and
written once per block. Ring bytes are the 64-byte beats read and written once
per block.

.. table:: Small configuration

   =======  ==================  ============  =============  =============  ==========
   Pass     On-chip iterations  Adds on chip  Adds off chip  History bytes  Ring bytes
   =======  ==================  ============  =============  =============  ==========
   0        1 to 4              695           257            138.375        266
   1 and 2  1 to 3              372           196            59.125         222
   =======  ==================  ============  =============  =============  ==========

.. table:: Full configuration

   =======  ==================  ============  =============  =============  ==========
   Pass     On-chip iterations  Adds on chip  Adds off chip  History bytes  Ring bytes
   =======  ==================  ============  =============  =============  ==========
   0        1 to 4              11,195        12,345         2,270.875      15,650
   1 and 2  1 to 3              6,012         7,288          959.25         9,582
   =======  ==================  ============  =============  =============  ==========

Per beam-period, pass 1 counts a half and pass 2 a quarter.

.. table:: Totals of both configurations

   =================================  =========  ===========
   Figure                             small      full
   =================================  =========  ===========
   Adds on chip per beam-period       974        15,704
   Adds off chip per beam-period      404        17,811
   History bytes per beam-period      182.71875  2,990.3125
   Ring bytes per beam-period         432.5      22,836.5
   Ring traffic of all beams (GB/s)   0.03       11.42
   History SRAM per instance (bytes)  16,424     2,144,960
   Ring region per instance (bytes)   212,992    181,534,720
   =================================  =========  ===========

On-chip history
---------------

The history SRAM holds, for every beam, the last ``Lmax(r)`` samples of each
on-chip high row, exact and at the row's own width. It is built of 16-bit
words. A row occupies ``ceil(Lmax*w / 16)`` words starting at its offset, and
no word is shared between rows.
Sample ``t0 - Lmax + j`` sits in bits ``j*w`` to ``j*w + w - 1`` of the row's
field, and bit ``k`` of the field is bit ``k mod 16`` of word ``HIST_OFFSET +
floor(k / 16)``. Bits above the last sample are written as zero. Rows with ``Lmax = 0`` take no words.

Rows are laid out by pass, then iteration, then sub-band, then row, and a beam
takes ``HIST_BEAM_WORDS`` words, at word address ``beam * HIST_BEAM_WORDS +
HIST_OFFSET``. Each block reads a row's field before it writes the new one.

.. table:: Small configuration

   =======  =====================  ==============  =================
   Pass     Payload bits per beam  Words per beam  Bits per instance
   =======  =====================  ==============  =================
   0        15,364                 1,107           70,848
   1 and 2  6,326                  473             30,272
   =======  =====================  ==============  =================

.. table:: Full configuration

   =======  =====================  ==============  =================
   Pass     Payload bits per beam  Words per beam  Bits per instance
   =======  =====================  ==============  =================
   0        252,505                18,167          9,301,504
   1 and 2  102,877                7,674           3,929,088
   =======  =====================  ==============  =================

HBM rings
---------

Each off-chip iteration of each beam and pass has a ring of 32-sample tiles of
its high rows, one byte per sample. The ring is laid out tile-slot major. Slot
``q`` holds the tiles of all high rows in table order, one tile of 32 bytes per
row, and the row count is padded to an even number. Byte ``j`` of a tile is the
code of sample ``32*b + j``, where ``b`` is the block that wrote it.

========================  =========================================================
Quantity                  Definition
========================  =========================================================
Slot size                 ``RING_SLOT_BYTES = 32 * rows``, rows padded to even
Depth                     ``RING_DEPTH = ceil(LAG_MAX / 32) + 2`` slots
Slot of block ``b``       ``b mod RING_DEPTH``
Tile address              ``RING_OFFSET(r) + q * RING_SLOT_BYTES``
First tile lag            ``max(1, ceil((Lmin - 31) / 32))``
Last tile lag             ``ceil(Lmax / 32)``, or 0 (no tile) when ``Lmax = 0``
========================  =========================================================

Most ring depths are not powers of two, so the block number ``b`` that selects
the slot is counted on past the sequence wrap. A block of pass ``p`` whose
number lies below that of the last block of its beam and pass with ``first``
set (the block numbers of pass ``p`` wrap at 2^(43-p)) uses ``b + 2^(43-p)``
for its slot. Slots therefore follow each other across the wrap, and a block
reads the tiles that the blocks before the wrap wrote. A second wrap without a
``first`` block in between would take more than 500 years of input and is not
covered.

Tile addresses are byte offsets in the beam's part of the FDMT ring region, so
a tile of beam ``b`` lies at byte ``FDMT_BASE * 4096 + b * RING_BEAM_BYTES`` plus
its tile address (*Interface specification*, section Memory registers). Every
ring starts on a 4 KiB boundary.

Block ``b`` writes slot ``b mod RING_DEPTH`` for all rows, in whole beats. A
64-byte beat holds the tiles of rows ``2k`` (bytes 0 to 31) and ``2k+1`` (bytes
32 to 63) of one slot, and the padding row of an odd count is written as zero.
For reads, a row with tile lags ``j1`` to ``j2`` needs slots ``b - j2`` to
``b - j1``. A block reads beat ``k`` of slot ``b - j`` when either of its rows
needs tile lag ``j``, and reads it once. Rows with equal tile lag are next to
each other, so the reads form runs of consecutive beats. Two extra slots of
depth keep a write clear of every slot that the previous block still reads.

Each ring of one beam is listed below with its depth, slot size and size in
bytes, and the beats that one block writes and reads in it.

.. table:: Small configuration, rings per beam

   =======  =========  =========  =====  ==========  ==========  ===========  ==========
   Pass     Iteration  High rows  Depth  Slot bytes  Ring bytes  Write beats  Read beats
   =======  =========  =========  =====  ==========  ==========  ===========  ==========
   0        5          59         4      1,920       7,680       30           35
   0        6          51         5      1,664       8,320       26           42
   1 and 2  4          34         3      1,088       3,264       17           17
   1 and 2  5          31         4      1,024       4,096       16           21
   1 and 2  6          26         5      832         4,160       13           27
   =======  =========  =========  =====  ==========  ==========  ===========  ==========

.. table:: Full configuration, rings per beam

   =======  =========  =========  =====  ==========  ==========  ===========  ==========
   Pass     Iteration  High rows  Depth  Slot bytes  Ring bytes  Write beats  Read beats
   =======  =========  =========  =====  ==========  ==========  ===========  ==========
   0        5          1,049      4      33,600      134,400     525          594
   0        6          1,026      5      32,832      164,160     513          786
   0        7          1,003      8      32,128      257,024     502          899
   0        8          971        14     31,104      435,456     486          929
   0        9          914        24     29,248      701,952     457          907
   0        10         807        41     25,856      1,060,096   404          823
   1 and 2  4          576        3      18,432      55,296      288          288
   1 and 2  5          546        4      17,472      69,888      273          339
   1 and 2  6          520        5      16,640      83,200      260          503
   1 and 2  7          506        8      16,192      129,536     253          519
   1 and 2  8          487        14     15,616      218,624     244          505
   1 and 2  9          458        24     14,656      351,744     229          470
   1 and 2  10         404        41     12,928      530,048     202          418
   =======  =========  =========  =====  ==========  ==========  ===========  ==========

Summed over the off-chip iterations of a pass, a block moves the beats below.
The ring bytes per beam include the padding of every ring to 4 KiB.

.. table:: Small configuration

   =======  =====================  ====================  ===================
   Pass     Write beats per block  Read beats per block  Ring bytes per beam
   =======  =====================  ====================  ===================
   0        56                     77                    20,480
   1 and 2  46                     65                    16,384
   =======  =====================  ====================  ===================

.. table:: Full configuration

   =======  =====================  ====================  ===================
   Pass     Write beats per block  Read beats per block  Ring bytes per beam
   =======  =====================  ====================  ===================
   0        2,887                  4,938                 2,764,800
   1 and 2  1,749                  3,042                 1,454,080
   =======  =====================  ====================  ===================

SRAM budget
-----------

The table lists every RAM of one instance in the full configuration, that is
every instance of the wrappers ``mfrb_ram_1r1w`` and ``mfrb_ram_sp``. Rows with
the basis "tables" follow from the constant tables and are exact. Rows with the
basis "RTL" are sized by parameters of their units, and the figures are those
of the full build. Organization is instances x words x bits. The RAM wrapper
builds an array of at most 4,096 bits from flops, and such arrays are listed
as well.

.. table:: Full configuration

   ===============  =======================  ===============  ==========  =======  ======
   Unit             Memory                   Organization     Bits        KiB      Basis
   ===============  =======================  ===============  ==========  =======  ======
   fdmt on-chip     history                  288 x 256 x 256  18,874,368  2,304.0  tables
   fdmt on-chip     input block buffer       35 x 32 x 512    573,440     70.0     tables
   fdmt on-chip     block buffers            8 x 840 x 448    3,010,560   367.5    tables
   fdmt off-chip    iteration buffers        4 x 1,056 x 512  2,162,688   264.0    tables
   fdmt off-chip    prefetch tiles           6 x 256 x 256    393,216     48.0     RTL
   fdmt off-chip    prefetch pair tables     2 x 256 x 25     12,800      1.6      RTL
   fdmt off-chip    lag-0 queue              1 x 1,024 x 512  524,288     64.0     RTL
   fdmt off-chip    write queue              1 x 64 x 541     34,624      4.2      RTL
   fdmt off-chip    output queue             1 x 16 x 1,053   16,848      2.1      RTL
   fdmt off-chip    ring walk queue          1 x 4 x 99       396         0.0      RTL
   fdmt off-chip    ring request queue       1 x 8 x 57       456         0.1      RTL
   fdmt off-chip    ring run queue           1 x 64 x 21      1,344       0.2      RTL
   fdmt reader      read buffer              1 x 256 x 512    131,072     16.0     RTL
   ingest           input FIFO               2 x 2,048 x 130  532,480     65.0     RTL
   ingest           resync queue             1 x 16 x 128     2,048       0.2      RTL
   rfi              channel statistics       2 x 4,096 x 128  1,048,576   128.0    RTL
   rfi              spectrum buffer          1 x 512 x 140    71,680      8.8      RTL
   norm             decimator partials       2 x 4,096 x 64   524,288     64.0     RTL
   injector         spectrum buffers         1 x 512 x 48     24,576      3.0      RTL
   ring writer      packer FIFOs             3 x 32 x 570     54,720      6.7      RTL
   ring writer      completion queue         1 x 64 x 57      3,648       0.4      RTL
   memory manager   reorder buffer           1 x 1,024 x 513  525,312     64.1     RTL
   memory manager   write combining buffers  5 x 64 x 576     184,320     22.5     RTL
   trial            row statistics           32 x 4,096 x 35  4,587,520   560.0    RTL
   trial            row FIFO                 1 x 64 x 527     33,728      4.1      RTL
   trial            plane read buffers       2 x 64 x 512     65,536      8.0      RTL
   cluster          cluster table            1 x 512 x 247    126,464     15.4     RTL
   candidate queue  candidate FIFO           1 x 256 x 256    65,536      8.0      RTL
   candidate queue  trigger FIFO             1 x 16 x 192     3,072       0.4      RTL
   cut-out          request queue            1 x 256 x 127    32,512      4.0      RTL
   cut-out          copy buffer              1 x 32 x 512     16,384      2.0      RTL
   total                                                      33,638,500  4,106.3
   ===============  =======================  ===============  ==========  =======  ======

The FDMT history holds 2.05 MiB of words in 2.25 MiB of macros, inside the
4 MiB that the specification allows for it. All RAMs of the instance together
take 4.01 MiB. The history is built of ``fakeram7_256x256`` macros, 32 columns
of nine, and each macro line holds 16 history words. The words of the beams
fill 17,159,680 of the 18,874,368 macro bits (90.9 %), and the 288 macros take
804,384 um2 (33.25 by 84 um each). The on-chip block buffers have
``ONCHIP_BANK_WORDS`` words, enough for the larger sub-band parity of the
largest on-chip iteration (``ONCHIP_GROUP_ROWS`` rows, iteration 0 of pass 0).

Constant tables
---------------

Each configuration has its own ``mfrb_fdmt_tab_pkg``, under ``rtl/cfg/small``
and ``rtl/cfg/full``, and the file list selects one. The package holds only
``int unsigned`` localparams. It is generated by ``rtl/gen/mfrb_fdmt_gen.py``,
which you run as::

    python3 rtl/gen/mfrb_fdmt_gen.py --config small --out rtl/cfg/small/mfrb_fdmt_tab_pkg.sv

Add ``--figures`` to print the tables of this document. Indices ``p`` and
``i`` are the pass and the iteration. A sub-band entry is at ``SUB_BASE[p][i] +
s``. A high row ``r`` of the pair ``s`` of iteration ``i`` is at
``HIGH_BASE[p][i] + SUB_HIGH_BASE[SUB_BASE[p][i] + s] + r``, in the history
arrays for an on-chip iteration and in the ring arrays for an off-chip one.
Flat arrays are ordered by pass, iteration, sub-band and row. ``TAB_BEAMS``,
``TAB_CHANNELS`` and ``TAB_DELAYS`` repeat the figures of the configuration
package, so that a build can check that the two packages agree.

=========================  ========  ======================================================
Name                       Index     Contents
=========================  ========  ======================================================
``TAB_BEAMS``                        beams of the configuration
``TAB_CHANNELS``                     channels ``NCH``
``TAB_DELAYS``                       delays per pass ``D``
``NUM_ITERATIONS``                   ``L``
``INPUT_OVERLAP``                    samples before a block that iteration 0 reads
``SPLIT_FRAC_W``                     20, fraction bits of ``P``
``WORD_W``                           16, off-chip word width
``CODE_MANT_W``                      4
``CODE_EXP_MAX``                     7
``HIST_WORD_W``                      16, history word width
``HIST_BEAM_WORDS``                  history words per beam
``NUM_HIST_ROWS``                    entries of the history arrays
``HIST_PAIR_WORDS``                  most history words of two consecutive rows
``TILE_BYTES``                       32
``RING_BEAM_BYTES``                  ring bytes per beam, a multiple of 4,096
``NUM_RING_ROWS``                    entries of the ring arrays
``NUM_SUB_BANDS``                    entries of the sub-band arrays
``ONCHIP_GROUP_ROWS``                most rows of one sub-band parity, on-chip iterations
``ONCHIP_BANK_WORDS``                words of an on-chip block buffer RAM
``ONCHIP_LAST``            p         last on-chip iteration
``REPORTED_FIRST``         p         first reported delay
``ADDS_ONCHIP``            p         adds per beam-sample, iterations 0 to ``ONCHIP_LAST``
``ADDS_OFFCHIP``           p         adds per beam-sample, later iterations
``HIST_BLOCK_BYTES``       p         history bytes read and written per block
``RING_BLOCK_BYTES``       p         ring bytes read and written per block
``RING_READ_BEATS``        p         ring beats read per block
``RING_WRITE_BEATS``       p         ring beats written per block
``HIST_BEAM_BITS``         p         history payload bits per beam
``BOUND_LINEAR``           p         linear rounding bound
``BOUND_FULL``             p         full rounding bound
``SUB_BASE``               p, i      first sub-band entry
``HIGH_BASE``              p, i      first history or ring entry
``ROW_TOTAL``              p, i      output rows of the iteration
``HIGH_TOTAL``             p, i      high rows read by the iteration
``ITER_ADDS``              p, i      adds per beam-sample
``LAG_MAX``                p, i      largest ``Lmax`` of the iteration
``ITER_WIDTH``             p, i      datapath width in bits
``WORD_SHIFT``             p, i      ``K``
``WORD_SCALE``             p, i      ``S``
``CODE_SCALE``             p, i      ``G``, 0 on chip
``HIST_WORDS``             p, i      history words per beam
``RING_BASE``              p, i      ring offset in the beam's region
``RING_DEPTH``             p, i      ring depth in slots
``RING_SLOT_BYTES``        p, i      slot size in bytes
``RING_READ_BEATS_ITER``   p, i      ring beats read per block
``RING_WRITE_BEATS_ITER``  p, i      ring beats written per block
``SUB_ROW_FIRST``          sub-band  first row
``SUB_ROW_COUNT``          sub-band  row count
``SUB_ROW_BASE``           sub-band  first row's index among the iteration's rows
``SUB_HIGH_BASE``          sub-band  first high row's index among the iteration's high rows
``SUB_SPLIT_RATIO``        sub-band  ``P``, 0 in iteration 0
``SUB_SPLIT_START``        sub-band  ``A`` of the first row, 0 in iteration 0
``HIST_LAG_MIN``           row       ``Lmin``
``HIST_LAG_MAX``           row       ``Lmax``
``HIST_OFFSET``            row       first history word in the beam
``HIST_WIDTH``             row       sample width in bits
``HIST_ROW_WORDS``         row       history words
``RING_LAG_MIN``           row       ``Lmin``
``RING_LAG_MAX``           row       ``Lmax``
``RING_SLOT_FIRST``        row       first tile lag
``RING_SLOT_LAST``         row       last tile lag
``RING_OFFSET``            row       tile address in slot 0
=========================  ========  ======================================================

Reference model and checks
--------------------------

``dv/ref/fdmt_ref.py`` is a NumPy reference written from this document. It
computes the geometry and the number formats independently of the generator,
sums each row along its discretized track by brute force, and runs the integer
recursion both exactly and with the off-chip rounding. ``dv/ref/test_fdmt_ref.py``
checks that:

* the packages match a fresh run of the generator and pass Verilator and slang
  lint,
* rows, split constants, lag windows, formats and bounds in the packages equal
  the reference,
* the history layout and the ring slots, depths and beat counts follow the
  rules above, and every lag of every ring row lies in its listed tile slots,
* the exact recursion equals the track sum on every row of each pass of the
  small configuration and on sampled pass-0 rows of the full configuration,
* the rounded recursion stays within the bounds, with noise at the normalized
  level and with full-scale random input and bright pulses,
* the tables of this document equal the generator's output.
