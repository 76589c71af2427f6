Bitstream format
================

Givors-VENC writes its own bitstream format. A slice is a run of whole coding
tree units (CTUs) in raster order, coded with a binary arithmetic coder over an
adaptive context set. This document gives every rule that an encoder and a
decoder need to be bit exact with each other, and the decision algorithm that
the hardware and the reference encoder share, so that both choose the same
syntax for the same input.

All arithmetic is on integers. ``>>`` is an arithmetic right shift, ``/`` on
integers truncates toward zero and is used only on constants and QP, and
``Clip3(a, b, x)`` limits ``x`` to ``[a, b]``.

Pictures and units
------------------

Pictures are 8-bit 4:2:0. The luma plane is ``W`` x ``H`` samples and each
chroma plane (Cb, Cr) is ``W/2`` x ``H/2``. ``W`` and ``H`` are multiples of 8
from 8 to 1920 and 1080.

The picture is divided into 32x32 CTUs, ``WC = (W + 31) >> 5`` across and
``HC = (H + 31) >> 5`` down. The CTU address is ``y_ctu * WC + x_ctu``. A CTU
is split by a quadtree into coding units (CUs) of 32x32, 16x16 and 8x8 luma
samples. A CU is one prediction unit and one transform unit. Its chroma block
is half its size in each direction (16x16, 8x8 or 4x4).

Frame types are I (every CU intra) and P (each CU intra or inter, one
reference picture). The reference picture of a P frame is the reconstruction
of the previous frame in coding order, held by the system.

Z-order and availability
~~~~~~~~~~~~~~~~~~~~~~~~

Inside a CTU the 16 luma 8x8 blocks are numbered in z-order (quadrant by
quadrant, each quadrant in z-order). A luma sample at ``(xN, yN)`` is available
to a CU at ``(x0, y0)`` when all of these hold:

- it is inside the picture;
- its CTU belongs to the current slice, that is its CTU address is at least the
  slice's first CTU address;
- its CTU address is lower than the current CTU's, or it is in the current CTU
  and its 8x8 block's z-order index is lower than that of the CU's first 8x8
  block.

A chroma sample ``(xc, yc)`` is available when the luma sample ``(2xc, 2yc)``
is. A neighbouring CU (for MPM, motion vector prediction and split contexts) is
available when its luma sample given in the rule is available.

Slice header
------------

A slice starts at an 8-byte aligned address with a 16-byte header. Multi-byte
fields are little endian.

====== ======= =================================================
Byte   Width   Field
====== ======= =================================================
0      8       magic, ``0x47``
1      8       magic, ``0x56``
2      8       format version, 1
3      8       frame type, 0 = I, 1 = P
4      8       QP, 0 to 51
5      8       job tag
6      16      ``W / 8``
8      16      ``H / 8``
10     16      first CTU address
12     16      CTU count
14     16      frame number
====== ======= =================================================

The arithmetic-coded payload follows at byte 16 and ends with the flush. A
decoder finds its end without a length field, because the last payload bit it
reads is the stop bit of the flush. The slice is then padded with zero bytes to the next multiple of 8 bytes. The
slice length reported by the hardware counts the header and payload, not the
padding.

Coding tree
-----------

The payload codes the slice's CTUs in raster order. After every CTU, the
terminating bin ``end_of_slice_flag`` is coded, 1 after the last CTU of the
slice and 0 otherwise. After the 1 the coder is flushed.

A CTU is coded by ``coding_quadtree(x0, y0, 5, 0)``:

::

   coding_quadtree(x0, y0, log2Size, depth)
     size = 1 << log2Size
     if log2Size > 3 and x0 + size <= W and y0 + size <= H
       split_cu_flag                        context bin
     else
       split = (log2Size > 3)               implicit
     if split
       for (x1, y1) in the four quadrants in z-order
         if x1 < W and y1 < H
           coding_quadtree(x1, y1, log2Size - 1, depth + 1)
     else
       coding_unit(x0, y0, log2Size)

   coding_unit(x0, y0, log2Size)
     if frame type is P
       cu_inter_flag                         context bin
     if intra
       prev_intra_luma_pred_flag             context bin
       if prev_intra_luma_pred_flag
         mpm_idx                             bypass, truncated unary, cMax 2
       else
         rem_intra_luma_pred_mode            bypass, 5 bits, MSB first
     else
       mvd_coding
     cbf_luma                                context bin
     if cbf_luma
       residual_coding(luma)
     cbf_cb                                  context bin
     cbf_cr                                  context bin
     if cbf_cb
       residual_coding(cb)
     if cbf_cr
       residual_coding(cr)

A CU that would cross the right or bottom edge is therefore always split, and
a CU wholly outside the picture is not coded. Because ``W`` and ``H`` are
multiples of 8, every 8x8 CU is wholly inside or wholly outside.

Truncated unary ``mpm_idx`` is ``0``, ``10`` or ``11`` for 0, 1 and 2.

Split flag context
~~~~~~~~~~~~~~~~~~

The context increment of ``split_cu_flag`` is ``condL + condA``. ``condL`` is
1 when the CU covering ``(x0 - 1, y0)`` is available and its depth is greater
than ``depth``. ``condA`` is the same for ``(x0, y0 - 1)``. The depth of a CU is
0, 1 or 2 for 32x32, 16x16 and 8x8.

Intra mode coding
~~~~~~~~~~~~~~~~~

Intra modes are 0 (planar), 1 (DC) and 2 to 34 (angular). Chroma always uses
the luma mode of its CU and has no syntax of its own.

The three most probable modes come from the left neighbour A at
``(x0 - 1, y0)`` and the above neighbour B at ``(x0, y0 - 1)``. ``candA`` is
A's luma mode when A is available and intra, and 1 (DC) otherwise. ``candB`` is
found the same way from B. Unlike some standards, the above neighbour may lie in
the CTU row above.

- When ``candA == candB`` and ``candA < 2``, the list is 0, 1, 26.
- When ``candA == candB`` and ``candA >= 2``, the list is ``candA``,
  ``2 + ((candA + 29) % 32)``, ``2 + ((candA - 2 + 1) % 32)``.
- Otherwise the list is ``candA``, ``candB`` and a third mode: 0 when neither
  is 0, else 1 when neither is 1, else 26.

When the mode is in the list, ``prev_intra_luma_pred_flag`` is 1 and
``mpm_idx`` is its position. Otherwise the flag is 0, and
``rem_intra_luma_pred_mode`` is the mode minus the number of list entries
below it.

Motion vectors
~~~~~~~~~~~~~~

A motion vector ``(mvx, mvy)`` is in whole luma samples, each component from
-128 to 127. The predictor is the motion vector of the CU covering
``(x0 - 1, y0)`` when that CU is available and inter, otherwise that of the
CU covering ``(x0, y0 - 1)`` when it is available and inter, otherwise
``(0, 0)``. The difference ``mvd = mv - mvp`` is coded by:

::

   mvd_coding
     abs_mvd_greater0_flag[0]                context bin
     abs_mvd_greater0_flag[1]                context bin
     if abs_mvd_greater0_flag[0]
       abs_mvd_greater1_flag[0]              context bin
     if abs_mvd_greater0_flag[1]
       abs_mvd_greater1_flag[1]              context bin
     for c in 0, 1
       if abs_mvd_greater0_flag[c]
         if abs_mvd_greater1_flag[c]
           abs_mvd_minus2[c]                 bypass, Exp-Golomb order 1
         mvd_sign_flag[c]                    bypass, 1 = negative

The order-k Exp-Golomb code of ``v`` writes a 1 and subtracts ``1 << k`` then
increments ``k`` while ``v >= (1 << k)``, then writes a 0 and ``v`` in ``k``
bits, MSB first.

Residual coding
---------------

A transform block of ``N`` x ``N`` samples is coded over a square of
``C`` x ``C`` coefficients. ``C = N`` except for 32x32 luma, where ``C = 16``
and only the 16x16 low-frequency coefficients exist.

Scans
~~~~~

The coefficients are grouped in 4x4 coefficient groups. Groups, and positions
inside a group, follow the up-right diagonal scan: diagonals ``d = x + y`` in
increasing order, and along each diagonal from the bottom-left to the top-right
(``y`` decreasing). The scan position of a coefficient is
``16 * group_index + position_in_group``. Coding runs in reverse scan order.

Syntax
~~~~~~

::

   residual_coding(cIdx)
     last_sig_coeff_x_prefix                 context bins
     last_sig_coeff_y_prefix                 context bins
     if last_sig_coeff_x_prefix > 3
       last_sig_coeff_x_suffix               bypass
     if last_sig_coeff_y_prefix > 3
       last_sig_coeff_y_suffix               bypass
     for g = lastGroup down to 0
       if 0 < g < lastGroup
         coded_sub_block_flag[g]             context bin
         inferDc = coded_sub_block_flag[g]
       else
         coded_sub_block_flag[g] = 1, inferDc = 0
       for n = (g == lastGroup ? lastPos - 1 : 15) down to 0
         if coded_sub_block_flag[g] and (n > 0 or not inferDc)
           sig_coeff_flag[n]                 context bin
           if sig_coeff_flag[n]: inferDc = 0
         else if n == 0 and inferDc
           sig_coeff_flag[0] = 1
       (the last coefficient itself is significant and not coded)
       greater-than-one flags, greater-than-two flag, signs, remainders
       of the group, as below

``(lastX, lastY)`` is the position of the last significant coefficient in scan
order, ``lastGroup`` its group and ``lastPos`` its position in the group.

Last position
~~~~~~~~~~~~~

Each coordinate ``v`` is binarized with ``groupIdx`` =
0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7 (for ``v`` = 0 to 15) and
``minInGroup`` = 0, 1, 2, 3, 4, 6, 8, 12. The prefix ``groupIdx[v]`` is
truncated unary with ``cMax = groupIdx[C - 1]``: that many 1 bins, then a 0 bin
unless the prefix equals ``cMax``. When the prefix is above 3, the suffix
``v - minInGroup[prefix]`` is written in ``(prefix >> 1) - 1`` bypass bins, MSB
first. The order is x prefix, y prefix, x suffix, y suffix.

Bin ``i`` of a prefix uses context increment ``offset + (i >> shift)``:

========== ========= ======= =======
Component  ``C``     offset  shift
========== ========= ======= =======
luma       8         0       1
luma       16        3       1
chroma     4         0       0
chroma     8         0       1
chroma     16        0       2
========== ========= ======= =======

Coded group flag
~~~~~~~~~~~~~~~~

The context increment of ``coded_sub_block_flag`` is 1 when the group to the
right or the group below (inside the block) has its flag set, else 0.

Significance
~~~~~~~~~~~~

Let ``(xP, yP)`` be the position inside the group, ``(xC, yC)`` the position in
the block, and ``prevCsbf = csbfRight + 2 * csbfBelow`` from the neighbouring
groups' flags (0 outside the block). The pattern value ``sigPat`` is:

- ``prevCsbf`` 0: 2 when ``xP + yP == 0``, 1 when ``xP + yP < 3``, else 0;
- ``prevCsbf`` 1: 2 when ``yP == 0``, 1 when ``yP == 1``, else 0;
- ``prevCsbf`` 2: 2 when ``xP == 0``, 1 when ``xP == 1``, else 0;
- ``prevCsbf`` 3: 2.

The context increment is:

- chroma 4x4: ``ctxIdxMap[(yC << 2) + xC]`` with ctxIdxMap =
  0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8;
- any other block at ``(xC, yC) == (0, 0)``: 0;
- luma ``C = 8``: ``1 + sigPat + (group > 0 ? 3 : 0)``;
- luma ``C = 16``: ``7 + sigPat + (group > 0 ? 3 : 0)``;
- chroma ``C = 8``: ``9 + sigPat``;
- chroma ``C = 16``: ``12 + sigPat``.

Levels
~~~~~~

A variable ``c1`` is set to 1 at the start of each transform block. For each
group with at least one significant coefficient, in coding order:

1. ``ctxSet = (luma and group > 0) ? 2 : 0``, plus 1 if ``c1 == 0``. Then
   ``c1 = 1``.
2. For each of the first 8 significant coefficients in reverse scan order,
   ``coeff_abs_level_greater1_flag`` is coded with context increment
   ``4 * ctxSet + c1``. After a 1, ``c1 = 0``. After a 0, ``c1`` is incremented
   when it is 1 or 2.
3. For the first coefficient whose greater-than-one flag is 1,
   ``coeff_abs_level_greater2_flag`` is coded with context increment
   ``ctxSet``.
4. ``coeff_sign_flag`` of every significant coefficient, in reverse scan order,
   bypass, 1 for negative.
5. For the significant coefficients in reverse scan order (index ``k`` from 0),
   ``baseLevel`` is 1 when ``k >= 8``, 3 for the coefficient that carried the
   greater-than-two flag, and 2 otherwise. When ``|level| >= baseLevel``,
   ``coeff_abs_level_remaining = |level| - baseLevel`` is coded with Rice
   parameter ``r`` (0 at each group start). After each coded remainder,
   ``r = min(r + 1, 4)`` when ``|level| > 3 << r``.

Chroma uses ``ctxSet`` 0 and 1 only. The remainder ``v`` with parameter ``r``
is binarized as:

::

   if v < (3 << r)
     (v >> r) ones, a zero, then v mod 2^r in r bits
   else
     v' = v - (3 << r), k = r
     while v' >= (1 << k): v' -= 1 << k, k += 1
     (3 + k - r) ones, a zero, then v' in k bits

All remainder bins are bypass bins, MSB first.

Contexts
--------

A context holds a 15-bit probability ``p`` that the bin is 1 (1 to 32767) and
a 2-bit count ``n``. At a slice start every context gets ``p = init << 7`` and
``n = 0``. After every context bin ``b``:

::

   s = (n < 3) ? 4 : 7
   if b: p = p + ((32768 - p) >> s)
   else: p = p - (p >> s)
   n = min(n + 1, 3)

The 93 contexts form a luma half (0 to 57) and a chroma half (58 to 92).
Within a row the increment selects the context in order.

===== ================================================ ===== =====================================================================
Index Syntax element                                   Count ``init`` per increment
===== ================================================ ===== =====================================================================
0-2   ``split_cu_flag``                                3     77, 141, 205
3     ``cu_inter_flag``                                1     179
4     ``prev_intra_luma_pred_flag``                    1     154
5     ``abs_mvd_greater0_flag``                        1     154
6     ``abs_mvd_greater1_flag``                        1     128
7-8   ``cbf_luma``, increment 1 for intra              2     128, 192
9-15  ``last_sig_coeff_x_prefix``, luma                7     140, 128, 110, 150, 140, 128, 115
16-22 ``last_sig_coeff_y_prefix``, luma                7     140, 128, 110, 150, 140, 128, 115
23-24 ``coded_sub_block_flag``, luma                   2     102, 205
25-37 ``sig_coeff_flag``, luma                         13    180, 90, 120, 150, 70, 100, 130, 80, 110, 140, 60, 90, 120
38-53 ``coeff_abs_level_greater1_flag``, luma          16    154, 102, 77, 64, repeated for ``ctxSet`` 0 to 3
54-57 ``coeff_abs_level_greater2_flag``, luma          4     102, 102, 90, 90
58-59 ``cbf_cb`` and ``cbf_cr``, increment 1 for intra 2     102, 77
60-62 ``last_sig_coeff_x_prefix``, chroma              3     140, 120, 100
63-65 ``last_sig_coeff_y_prefix``, chroma              3     140, 120, 100
66-67 ``coded_sub_block_flag``, chroma                 2     77, 179
68-82 ``sig_coeff_flag``, chroma                       15    170, 150, 130, 140, 110, 110, 100, 90, 80, 90, 120, 150, 80, 110, 140
83-90 ``coeff_abs_level_greater1_flag``, chroma        8     154, 102, 77, 64, repeated for ``ctxSet`` 0 and 1
91-92 ``coeff_abs_level_greater2_flag``, chroma        2     102, 90
===== ================================================ ===== =====================================================================

``cbf_cb`` and ``cbf_cr`` share contexts 58 and 59. Both components of the
motion vector difference share contexts 5 and 6.

Arithmetic coder
----------------

The coder keeps a 9-bit range ``R``. For a context bin with probability ``p``:

::

   mps  = (p >= 16384)
   q    = mps ? 32768 - p : p                  1 to 16384
   rLps = (((q >> 7) * (R >> 5)) >> 3) + 4     4 to 244

Note that the LPS range comes from a 8-bit by 4-bit multiply, so no range
table exists. After each bin the context is updated as above.

Encoder
~~~~~~~

The encoder state is ``low`` (at least 32 bits), ``R``, ``bitsLeft``,
``bufferedByte`` and ``numBufferedBytes``. At the payload start ``low = 0``,
``R = 510``, ``bitsLeft = 23``, ``bufferedByte = 0xFF`` and
``numBufferedBytes = 0``.

::

   encodeBin(bin)                 context bin
     R = R - rLps
     if bin != mps
       low = low + R, R = rLps
     while R < 256
       R = R << 1, low = low << 1, bitsLeft = bitsLeft - 1
     if bitsLeft < 12: writeOut

   encodeBypass(bin)
     low = (low << 1) + (bin ? R : 0), bitsLeft = bitsLeft - 1
     if bitsLeft < 12: writeOut

   encodeTerminate(bin)
     R = R - 2
     if bin
       low = low + R, R = 2
     while R < 256
       R = R << 1, low = low << 1, bitsLeft = bitsLeft - 1
     if bitsLeft < 12: writeOut

   writeOut
     leadByte = low >> (24 - bitsLeft)
     bitsLeft = bitsLeft + 8
     low = low & (0xFFFFFFFF >> bitsLeft)
     if leadByte == 0xFF
       numBufferedBytes = numBufferedBytes + 1
     else if numBufferedBytes > 0
       carry = leadByte >> 8
       emit byte (bufferedByte + carry) & 0xFF
       bufferedByte = leadByte & 0xFF
       emit numBufferedBytes - 1 bytes of (0xFF + carry) & 0xFF
       numBufferedBytes = 1
     else
       numBufferedBytes = 1, bufferedByte = leadByte

   flush                          after end_of_slice_flag = 1
     if (low >> (32 - bitsLeft)) != 0
       emit byte (bufferedByte + 1) & 0xFF
       emit numBufferedBytes - 1 bytes of 0x00
       low = low - (1 << (32 - bitsLeft))
     else
       if numBufferedBytes > 0: emit byte bufferedByte
       emit numBufferedBytes - 1 bytes of 0xFF
     emit the 24 - bitsLeft bits low >> 8, MSB first
     emit one 1 bit, then 0 bits up to a byte boundary

Bypass bins may be coded four at a time: ``low = (low << 4) + v * R`` for the
4-bit value ``v``, with ``bitsLeft`` reduced by 4, gives the same state as four
single bypass bins when ``writeOut`` runs while ``bitsLeft < 12``.

The first emitted byte is the one ``bufferedByte`` holds after the first
``writeOut``. A run of ``0xFF`` bytes waits in ``numBufferedBytes`` until a
byte below ``0xFF`` resolves the carry, so the count has no practical limit.

Decoder
~~~~~~~

The decoder starts each payload with ``R = 510`` and ``offset`` = the first 9
bits. For a context bin it computes ``rLps`` as above, sets ``R = R - rLps``,
and decodes ``!mps`` with ``offset = offset - R``, ``R = rLps`` when
``offset >= R``, else ``mps``. It then doubles ``R`` and shifts one bit into
``offset`` while ``R < 256``. A bypass bin shifts one bit into ``offset`` and
decodes 1 with ``offset = offset - R`` when ``offset >= R``. A terminating bin
sets ``R = R - 2`` and decodes 1 when ``offset >= R``, else 0 followed by the
renormalization. After a terminating 1 the payload ends.

Transform and quantizer
-----------------------

Matrices
~~~~~~~~

For ``N`` in 4, 8, 16 and 32 the matrix is

::

   T_N[k][n] = floor(64 * sqrt(N) * c_k * cos(pi * (2n + 1) * k / (2N)) + 0.5)
   c_0 = sqrt(1 / N), c_k = sqrt(2 / N) for k > 0

so row 0 is all 64. A constant table generated from this formula is part of
the design.

Forward transform
~~~~~~~~~~~~~~~~~

The residual ``X[y][x] = source - prediction`` is in -255 to 255. With
``L = log2(N)``:

::

   s1 = L - 1
   s2 = L + 6
   Y[y][k] = Clip3(-32768, 32767, (sum_n T[k][n] * X[y][n] + (1 << (s1 - 1))) >> s1)
   C[k][l] = Clip3(-32768, 32767, (sum_y T[k][y] * Y[y][l] + (1 << (s2 - 1))) >> s2)

The first pass runs along rows and the second along columns. ``C[k][l]`` is
the coefficient at row ``k`` (vertical frequency, ``yC``) and column ``l``
(``xC``). The intermediate ``Y`` fits 16 bits. For 32x32 luma only ``k < 16``
is computed in the first pass and only ``k, l < 16`` in the second.

For residuals in range, neither clip binds and each coefficient differs from
``(128 / N) * DCT(X)`` (the orthonormal two-dimensional DCT-II) by at most
``(1.5 / N) * ||X|| + 2``, where ``||X||`` is the Frobenius norm of the block.
This bound follows from the rounding of the matrices (at most 0.5 per entry)
and of the two shifts.

Quantizer
~~~~~~~~~

With ``Q = 26214, 23302, 20560, 18396, 16384, 14564`` for ``QP % 6`` = 0 to 5:

::

   qbits = 21 + QP / 6 - L
   f     = (intra ? 171 : 85) << (qbits - 9)
   level = sign(C) * min(2047, (|C| * Q[QP % 6] + f) >> qbits)

``L`` is 5 for 32x32 luma. Luma and chroma use the slice QP. The clip to
magnitude 2047 keeps levels in 12-bit signed form and never binds at QP 16
and above.

Trailing-ones trim
~~~~~~~~~~~~~~~~~~

Let ``l[s]`` be the levels in scan order, with ``l[s] = 0`` for ``s < 0``. A
position ``s`` is an isolated one when ``|l[s]| == 1``, ``l[s - 1] == 0`` and
``l[s - 2] == 0``. The trimmed last position is the highest ``s`` with
``l[s] != 0`` that is not an isolated one. Every level above it is set to 0.
When no such position exists, the block has no coded levels and its coded
block flag is 0. The trim never looks at a position twice, so it can be
computed in parallel with a priority encoder.

Dequantizer and inverse transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``S = 40, 45, 51, 57, 64, 72``:

::

   bd   = L + 3
   D    = Clip3(-32768, 32767, (((level * 16 * S[QP % 6]) << (QP / 6)) + (1 << (bd - 1))) >> bd)
   Z[y][l] = Clip3(-32768, 32767, (sum_k T[k][y] * D[k][l] + 64) >> 7)
   R[y][x] = Clip3(-32768, 32767, (sum_l T[l][x] * Z[y][l] + 2048) >> 12)
   rec     = Clip3(0, 255, prediction + R)

The first pass runs along columns and the second along rows. Coefficients
outside the coded square are 0, so the 32x32 inverse sums over ``k, l < 16``.
For coefficients from the forward transform of residuals in range, no clip
binds and each residual differs from ``(N / 128) * IDCT(D)`` by at most
``0.003 * ||D|| + 1``.

Intra prediction
----------------

A block of ``N`` x ``N`` samples (luma 8 to 32, chroma 4 to 16) is predicted
from ``4N + 1`` reference samples: ``p[-1][y]`` for ``y = -1 .. 2N - 1`` and
``p[x][-1]`` for ``x = 0 .. 2N - 1``, where ``p[x][y]`` is the reconstructed
sample at ``(x0 + x, y0 + y)``.

Substitution
~~~~~~~~~~~~

When no reference sample is available, all are 128. Otherwise the samples are
visited from ``p[-1][2N - 1]`` up to ``p[-1][-1]`` and then from ``p[0][-1]``
to ``p[2N - 1][-1]``. When ``p[-1][2N - 1]`` is unavailable it takes the first
available value in that order, and every later unavailable sample takes the
value of the sample visited before it.

Smoothing
~~~~~~~~~

Luma references are smoothed for modes other than DC when
``min(|mode - 26|, |mode - 10|)`` is above 7 for ``N = 8``, above 1 for
``N = 16`` and above 0 for ``N = 32``. Chroma references are never smoothed.
The filter is ``[1 2 1] / 4`` with rounding along the visiting order above,
the two end samples ``p[-1][2N - 1]`` and ``p[2N - 1][-1]`` unchanged, and the
corner filtered as
``(p[-1][0] + 2 * p[-1][-1] + p[0][-1] + 2) >> 2``.

Planar and DC
~~~~~~~~~~~~~

::

   planar[x][y] = ((N-1-x) * p[-1][y] + (x+1) * p[N][-1]
                 + (N-1-y) * p[x][-1] + (y+1) * p[-1][N] + N) >> (L + 1)
   dc           = (sum_{i<N} p[i][-1] + sum_{i<N} p[-1][i] + N) >> (L + 1)

No boundary filter is applied after any mode.

Angular
~~~~~~~

Modes 2 to 34 have the angle ``A`` = 32, 26, 21, 17, 13, 9, 5, 2, 0, -2, -5,
-9, -13, -17, -21, -26, -32, -26, -21, -17, -13, -9, -5, -2, 0, 2, 5, 9, 13,
17, 21, 26, 32. Modes 11 to 25 have the inverse angle ``B`` = -4096, -1638,
-910, -630, -482, -390, -315, -256, -315, -390, -482, -630, -910, -1638,
-4096.

For modes 18 to 34 a line ``ref`` is built from the row above:

::

   ref[i] = p[-1 + i][-1]                           for i = 0 .. N
   if A < 0 and ((N * A) >> 5) < -1
     ref[i] = p[-1][-1 + ((i * B + 128) >> 8)]      for i = (N * A) >> 5 .. -1
   else
     ref[i] = p[-1 + i][-1]                         for i = N + 1 .. 2N
   idx  = ((y + 1) * A) >> 5
   fact = ((y + 1) * A) & 31
   pred[x][y] = ((32 - fact) * ref[x + idx + 1] + fact * ref[x + idx + 2] + 16) >> 5

Modes 2 to 17 use the same rule with the roles of ``x`` and ``y`` exchanged:
``ref`` is built from the left column, ``ref[i] = p[-1][-1 + i]`` and, for
negative angles, ``ref[i] = p[-1 + ((i * B + 128) >> 8)][-1]``, and
``pred[x][y]`` uses ``(x + 1) * A`` and ``ref[y + idx + 1]``.

Inter prediction
----------------

The luma prediction of an inter CU is
``ref[Clip3(0, H - 1, y0 + y + mvy)][Clip3(0, W - 1, x0 + x + mvx)]``. For
chroma, with ``cx = (x0 >> 1) + x + (mvx >> 1)``, ``cy`` likewise, ``fx = mvx & 1``
and ``fy = mvy & 1``:

::

   pred = ((2-fx)*(2-fy)*a + fx*(2-fy)*b + (2-fx)*fy*c + fx*fy*d + 2) >> 2

where ``a``, ``b``, ``c`` and ``d`` are the chroma reference samples at
``(cx, cy)``, ``(cx + 1, cy)``, ``(cx, cy + 1)`` and ``(cx + 1, cy + 1)``, each
coordinate clipped to the chroma plane. The motion-estimation engine delivers
predictions made by exactly these rules.

Decision algorithm
------------------

The hardware and the reference encoder choose the syntax with the algorithm
below. Any encoder that follows the format can decode the result, but only
this algorithm gives the bitstream that verification expects.

Cost
~~~~

A candidate's cost is ``J = (D << 13) + Lambda[QP] * R``. ``D`` is the sum of
squared differences between source and reconstruction. ``R`` is the rate in
1/32 bit:

- A context bin of value ``b`` costs ``CostTab[P >> 8]`` with
  ``P = b ? p : 32768 - p`` from the frozen bank below, and
  ``CostTab[i] = round(-32 * log2((2i + 1) / 256))`` for ``i`` = 0 to 127.
- A bypass bin costs 32.
- Terminating bins are not counted.

``Lambda[QP] = round(256 * 0.57 * 2^((QP - 12) / 3))`` with real-valued
exponent. Both tables are generated constants. Probabilities are frozen while
one candidate is costed, so the adaptation rule does not apply inside a cost.

The luma cost of a candidate counts ``cu_inter_flag`` (in P frames), the
intra mode or motion vector syntax, ``cbf_luma`` and the luma residual with its
luma distortion. The chroma cost of a CU counts ``cbf_cb``, ``cbf_cr`` and the
chroma residuals with the Cb and Cr distortion. The cost of a CU is its
luma winner's cost plus its chroma cost. Split flags are costed at their
nodes.

Context banks
~~~~~~~~~~~~~

Costs use one of three banks, each a copy of the 93 contexts:

- The working bank is the coder's state after every CU already decided along
  the split path of the CTU, in coding order. Each CU's syntax, from its
  preceding split flags through its chroma residual, updates it as the coder
  would.
- The quadrant bank of quadrant ``q`` is the working bank once the syntax of
  every CU of the quadrants before ``q`` has updated it, with those quadrants
  final. For quadrant 0 it therefore equals the CTU bank, before the CTU's own
  ``split_cu_flag``.
- The CTU bank is the working bank at the CTU start.

An 8x8 candidate and its chroma use the working bank, a 16x16 candidate and
its chroma use the quadrant bank, and a 32x32 candidate and its chroma use the
CTU bank. When a 16x16 or 32x32 CU wins, the working bank becomes its node's
bank updated with the winner's syntax. At a slice start every bank holds the
initial values.

Pre-selection
~~~~~~~~~~~~~

Intra candidates are chosen by a cheap pre-selection that uses source samples
as references inside the CTU and in the column to its left (the rightmost
source column of the previous CTU, including its samples below the current
CU), and the reconstruction of the CTU row above (including the above-left and
above-right samples). Availability, substitution, smoothing and prediction are
as in intra prediction. Note that the above-left sample of a CTU and the
previous CTU's right column are those present when pre-selection of the
previous CTU ended, so the result never depends on memory timing.

The pre-selection cost of a mode is ``16 * SATD + LambdaS[QP] * bits``, with
``bits`` 2 for planar and DC and 6 for angular modes and
``LambdaS[QP] = round(16 * sqrt(0.57 * 2^((QP - 12) / 3)))``. ``SATD`` of an
8x8 block is ``(sum |H8 * E * H8| + 2) >> 2`` for the source-minus-prediction
block ``E`` and the 8x8 Hadamard matrix ``H8`` in natural (Sylvester) order. The
SATD of a larger block is the sum of its 8x8 blocks. Modes are ranked by cost,
then by mode number.

- 8x8: planar, DC and modes 2, 6, ..., 34 are evaluated. With ``a`` the best
  angular mode so far, ``a - 2`` and ``a + 2`` are evaluated, then with the new
  best angular mode ``a'``, ``a' - 1`` and ``a' + 1``. Modes outside 2 to 34 or
  already evaluated are skipped. The three best modes are kept.
- 16x16: planar, DC, modes 10 and 26, and the first two kept modes of each of
  the four 8x8 CUs' pre-selection (not their decided modes), without repeats,
  at most 12 modes. The two best are kept.
- 32x32: planar, DC, modes 10 and 26, and the two kept modes of each of the
  four 16x16 CUs' pre-selection, without repeats, at most 12 modes. Only the
  prediction and source samples at even ``x`` and even ``y`` enter the SATD (a
  16x16 SATD multiplied by 4). The two best are kept.

Pre-selection is the same in I and P slices, and the kept modes are listed in
rank order. Because planar, DC and modes 10 and 26 are always evaluated, a
16x16 or 32x32 CU always has two kept modes, also on flat content. A CTU needs at most 16 x 15 + 4 x 12 x 4 + 12 x 4 = 480 8x8
SATD blocks.

Pre-selection runs only for CUs that are coded as candidates: a 16x16 or
32x32 node that is split implicitly has no candidates of its own.

Candidates and decision
~~~~~~~~~~~~~~~~~~~~~~~

A CU's intra candidates are its kept modes in rank order, and in P slices
its inter candidates follow in stream order:

.. list-table::
   :header-rows: 1

   * - CU
     - I slice
     - P slice
   * - 8x8
     - 3 kept modes, ranked by luma cost
     - 3 kept modes and the inter candidates, ranked by luma cost
   * - 16x16, 32x32
     - 2 kept modes, ranked by luma cost
     - 2 kept modes and the inter candidates, ranked by luma cost

The candidate of lowest luma cost wins, and on equal cost the earlier one.
Only the winner's chroma is then costed, against the same bank as its luma,
so a CU of either slice type has exactly one chroma cost. A 16x16 or 32x32
CU of an I slice therefore has two luma costs and one chroma cost before any
regeneration of its winner.

The chosen-cost invariant is stated on luma cost for every CU. A CU's
winner has the lowest luma cost of its candidates. Every split comparison
below uses full costs, which are the winner's luma cost plus its chroma
cost.

Within a quadrant the four 8x8 CUs are decided in z-order, each against the
reconstruction of the CUs before it. At the end of a quadrant that lies wholly
inside the picture, the split alternative costs the sum of its four CU costs
plus the cost of ``split_cu_flag = 1``, and the unsplit alternative the best
16x16 CU cost plus the cost of ``split_cu_flag = 0``. Both flag costs use the
quadrant bank and the flag's context at that node. The split wins only when it
is strictly cheaper. At the end of the CTU the same comparison is made at
32x32 with the CTU bank, over the four quadrant costs. A node that is split
implicitly takes the split without a comparison.

A quadrant's cost is the cost of its chosen alternative including its flag
cost. Every quantity in the decision is exact, so the hardware's early stop of
a split path cannot change the result and the reference encoder does not model
it.

Restricted decision
~~~~~~~~~~~~~~~~~~~

The reference encoder also has a restricted mode, in which every node is split
(coded or implicit) and every 8x8 CU is intra with mode 1 (DC). Its stream is
valid in the format above. The hardware runs the full decision only.

Pre-selection variants
~~~~~~~~~~~~~~~~~~~~~~

The reference encoder can also run the full decision with the pre-selection
variants below, which ``make rd-check`` measures against the default decision
above and against the rate-distortion target. They are off by default, and
the hardware and the default decision do not use them. Every variant is named
per CU size (for example ``search32=1``). A variant sets both slice types,
or one of them with the prefix ``I:`` or ``P:`` (for example
``I:keep16=3``). In this syntax the default decision is
``keep8=3,keep16=2,keep32=2,children16=2,children32=2,axes16=1,axes32=1``
in both slice types. ``keep`` is the number of kept modes, ``children`` the
kept modes taken from each child, ``axes`` adds modes 10 and 26, and
``rank`` costs every candidate with its chroma and ranks by full cost.

- ``search``: at 16x16 or 32x32 the list starts with the 8x8 search above
  (planar, DC, modes 2, 6, ..., 34 and the two refinement rounds), on the
  2:1 grid at 32x32. Planar, DC and the children's modes follow without
  repeats. With ``children32=1`` a 32x32 CU therefore has at most 19 modes.
- ``chroma=N``: after the modes are ranked by luma cost, each of the first
  ``N`` modes gets the chroma SATD cost ``C`` below added to its cost, and
  these ``N`` modes are ranked again by the sum, then by mode number. The kept
  modes are taken from the new order.
- ``estimate``: each kept mode also gets ``C`` (when ``chroma`` is off, the
  kept modes only, in luma order). The decision ranks the CU's intra
  candidates by ``Jluma + E`` with ``E = C * LambdaS[QP] * 32``, the earlier
  on equal values. The best of them is then compared with the inter
  candidates by luma cost alone, as in Candidates and decision, and the
  winner's chroma is costed as there.

``C`` is ``16 * (SATD(Cb) + SATD(Cr))``, where each component is predicted
with the CU's mode from chroma references gathered as for luma pre-selection
(source samples inside the CTU and in the column to its left, the
reconstruction of the CTU row above), with chroma availability and
substitution and without smoothing. At 16x16 each component is one 8x8
block. At 32x32 only the samples at even ``x`` and even ``y`` of each 16x16
component enter one 8x8 SATD, which is multiplied by 4. At 8x8 the two 4x4
components share one 8x8 SATD, with Cb in columns 0 to 3 and Cr in columns
4 to 7 of rows 0 to 3 and zeros in rows 4 to 7.

The weight of ``E`` follows from lambda. ``LambdaS[QP]`` is 16 times the
square root of lambda, which is the factor between a cost on the SATD scale
and a cost on the scale of squared differences. ``C * LambdaS[QP] / 256`` is
therefore the chroma cost that the SATD predicts in units of ``D``, and the
factor ``2^13 / 256 = 32`` puts it on the scale of ``J``.

The chosen-cost invariant for ``estimate`` is stated on this rule: no intra
candidate has a lower ``Jluma + E`` than the best intra candidate, and the
winner's luma cost is not above the best intra candidate's or any inter
candidate's luma cost.

With ``energy`` at a CU size, every luma and chroma pre-selection cost of
that size is a clipped Hadamard energy instead of a SATD. For each 8x8 block
it sums ``min(c * c, Lambda[QP])`` over the 64 coefficients ``c`` of
``H8 * E * H8``, and the luma cost adds ``Lambda[QP] * bits / 4``. Because
``H8`` is not normalized, ``c * c`` is 64 times the squared error that the
coefficient carries, so the sum estimates 64 times the distortion when a
coefficient is left uncoded and counts a coded coefficient as 4 bits of rate
at lambda. The 2:1 grid at 32x32 and the factor of 4 stay as above. Chroma
energies are added to luma energies unchanged, and the estimate of
``estimate`` becomes ``E = 128 * C``, which is ``C / 64`` on the scale of
``D`` shifted by 13.

The remaining variants change only which modes are kept:

- ``angular=1`` (16x16 and 32x32): each child's best angular mode, the
  evaluated angular mode of lowest pre-selection cost, is added to the list
  after that child's kept modes, without repeats.
- ``fine=N`` (32x32 only): the first ``N`` modes by cost are costed again
  on every sample (16 blocks each) and ranked again among themselves.
- ``above``: for a CU on the top edge of its CTU whose neighbor above is an
  intra CU of the CTU row above, that neighbor's mode costs 2 bits instead
  of 6.
- ``distinct=N``: the kept modes are taken in rank order, skipping a mode
  that lies less than ``N`` mode numbers from a mode kept before it.
  Planar and DC count as close to each other and to no angular mode. The
  skipped modes follow in rank order, so the list is still filled.

Three further variants exist only to locate the loss against the
exhaustive search. They cannot be built, because they need the
reconstruction or real costs of modes that the decision never evaluates.

- ``oracle=1`` keeps the modes of lowest real luma cost among all 35 modes,
  ``oracle=3`` among the modes that pre-selection evaluated, and
  ``oracle=2`` tries every mode and ranks by luma plus chroma cost, as the
  exhaustive search does at that size.
- ``refs`` runs pre-selection at decision time with the reconstruction as
  reference wherever it is available.
- ``late`` computes ``C`` for every kept mode at decision time from the
  reconstruction and ranks the intra candidates as ``estimate`` does.
