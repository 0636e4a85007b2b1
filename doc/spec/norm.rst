Normalization and record assembly (bs_norm)
===========================================

``bs_norm`` scales the 64 descriptor sums of a point to unit length in int16 and writes
the point's record into its slot in ``bs_wr``. Unit length maps to 32767. We avoid a
divide by a reciprocal square root: the sum of squares is normalized to [1, 4), a table
gives a first estimate and one Newton step refines it. To keep the multipliers at about
16 x 16 bits, the sums are first brought to a common block exponent.

``>>>`` is an arithmetic right shift (floor), ``>>`` a logical one, and ``msb(x)`` the
index of the highest set bit of a positive x.

Block exponent
--------------

Let ``v[n]``, n = 0 to 63, be the signed 32-bit sums from ``bs_desc``. With
``m`` the bitwise OR over all n of ``(v[n] < 0 ? ~v[n] : v[n])``, let ``e = msb(m)``, or 0
when ``m`` is 0, and ``s = e - 16`` (from -16 to 14). Then

``a[n] = v[n] >>> s`` when ``s >= 0``, else ``a[n] = v[n] * 2^(-s)``

lies in [-2\ :sup:`17`, 2\ :sup:`17` - 1], and the largest ``abs(a[n])`` is at least
2\ :sup:`16` - 1, so every descriptor keeps about 17 significant bits whatever its
contrast.

Sum of squares
--------------

``b[n] = sat_16((a[n] + 2) >>> 2)`` (only +2\ :sup:`15` saturates, to 32767) and
``Q = sum of b[n]^2``, exact, below 2\ :sup:`37`. If ``Q`` is 0 every descriptor value of
the record is 0 and the steps below are skipped.

Reciprocal square root
----------------------

1. ``k = floor(msb(Q) / 2)``, 0 to 18, and ``N = Q * 2^(30 - 2k)`` when ``2k <= 30``,
   else ``N = Q >> (2k - 30)``. N is unsigned 32-bit in [2\ :sup:`30`, 2\ :sup:`32`):
   ``Q / 4^k`` with 30 fraction bits.
2. ``y0 = T[N >> 23]``, with the 384-entry table for index ``i`` = 128 to 511
   ``T[i] = floor(65536 / sqrt((i + 0.5) / 128) + 0.5)``, from 65408 (i = 128) down to
   32784 (i = 511). ``y0`` estimates ``1 / sqrt(Q / 4^k)`` with 16 fraction bits.
3. ``P2 = y0 * y0`` (32 bits), ``E = 2^42 - (N >> 10) * (P2 >> 10)`` (signed, the
   product of two 22-bit values), and ``c = E >>> 21``, which lies within +-2\ :sup:`14`.
4. ``Y = 256 * y0 + ((y0 * c) >>> 14)``. Y estimates ``2^24 / sqrt(Q / 4^k)``, below
   2\ :sup:`25`.
5. ``G = ((Y << 15) - Y) >> 20``, which is ``32767 * Y / 2^20``, below 2\ :sup:`19`.

Scaling
-------

Because ``b`` is a quarter of ``a``, ``32767 * a[n] / sqrt(sum a^2)`` is about
``a[n] * G / 2^(6 + k)``. Each value is

``d[n] = clamp((a[n] * G + 2^(5 + k)) >>> (6 + k), -32767, 32767)``

that is rounded half up and saturated to the symmetric int16 range. For example a
descriptor whose only nonzero sum is ``v[5]`` = 1000 has ``e`` = 9, ``a[5]`` = 128000,
``b[5]`` = 32000, ``Q`` = 1024000000, ``k`` = 14, ``N`` = 4096000000, ``y0`` = T[488] =
33547, ``c`` = 930, ``Y`` = 8589936 and ``G`` = 268427, and gives ``d[5]`` = 32767, every
other ``d[n]`` 0.

Record
------

The record is nine 128-bit beats on ``bs_rec_if``, beat 0 first, on consecutive cycles,
with ``slot``, ``stream``, ``frame`` and ``epoch`` of the point on every beat. Beat 0 is
the header ``bs_rec_hdr_t`` (x in bits 15:0, see the Balasore-SURF interface, Record layout):

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``x``, ``y``, ``response``, ``frame_num``, ``sigma``
     - From the point
   * - ``scale_code``
     - The point's scale index in bits 1:0, other bits 0
   * - ``flags``
     - Bit 0 the point's ``lap_sign``, bit 1 the upright flag, other bits 0
   * - ``angle``
     - The angle from ``bs_desc`` (0 for an upright point)

Beat ``1 + q``, q = 0 to 7, holds ``d[8q + p]`` in bits ``16p + 15 : 16p`` for p = 0 to 7.

Timing
------

The last beat from ``bs_desc`` arrives in cycle 0. The record's beat 0 leaves in cycle
``NORM_LAT`` = 155 and beat 8 in cycle 163, whatever the data. ``bs_norm`` takes a new
point from cycle 164 on, and ``bs_desc`` never sends one earlier because points are at
least 581 cycles apart. ``busy`` is high from the first beat in to the last beat out.

Reset
-----

Reset drops the point in progress. ``rec.valid`` comes from a flop with a synchronous
reset, so a beat can still be offered in the first cycle of a reset. ``bs_wr`` shares the
reset and takes nothing in that cycle, and no beat is offered from the second cycle on.

Accuracy
--------

The block exponent keeps at least 16 significant bits in the largest ``a``, the Newton
step leaves a relative error near 6 x 10\ :sup:`-6` in ``Y``, and ``G`` carries 18 bits,
so ``d`` stays within about one LSB of ``32767 * v / |v|``.
