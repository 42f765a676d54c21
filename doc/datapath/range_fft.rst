Range FFT
---------

The range FFT turns each conditioned line ``y[n]`` from ingest into 256 range
bins with a window, a 256-point radix-2^2 decimation-in-frequency transform and
a conversion back to 16 bits. It keeps bins 0 to ``N_r - 1`` as the range cube
samples of that line. The transform follows the single-path delay feedback
structure described in the literature on pipelined radix-2^2 FFT processors,
and the arithmetic below is exactly what that pipeline computes.

Internal format
~~~~~~~~~~~~~~~

Between the window and the final conversion every value is a complex number
with 24-bit two's complement components and 4 fraction bits, so one internal
LSB is 1/16 of a sample LSB. The format has 3 guard bits above the 17-bit
input range and 4 above the 16-bit range of the cube.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - input sample ``y[n]``
     - 17 bits signed, integer
   * - window word ``w[n]``
     - 16 bits unsigned, value ``w / 65536``
   * - internal value
     - 24 bits signed, 4 fraction bits
   * - twiddle ``(C, S)``
     - 16 bits signed each, 14 fraction bits
   * - cube sample
     - 16 bits signed, integer

Window
~~~~~~

The line is padded with zeros to 256 samples (``y[n] = 0`` for ``N_s <= n <
256``), and word ``n`` of the frame's range-window set multiplies sample ``n``:

.. code-block:: text

   v0[n] = (y[n] * w[n] + 2^11) >> 12              (exact product, 21 bits)

The result fits in 21 bits, so it never saturates. It is sign-extended to the
internal width.

Butterfly stages
~~~~~~~~~~~~~~~~

The transform has eight butterfly stages, numbered ``i = 0`` to 7, arranged in
four radix-2^2 pairs ``p = 0`` to 3. Stage ``2p`` is the first butterfly of pair
``p`` and stage ``2p + 1`` the second. Pair ``p`` works on blocks of
``M = 256 / 4^p`` consecutive values, held in an array ``v[0..255]`` that starts
as ``v0``. For every block with base ``B`` (a multiple of ``M``):

.. code-block:: text

   stage 2p:      for n = 0 .. M/2 - 1
                    a = v[B + n],  b = v[B + n + M/2]
                    v[B + n]       = R_2p(a + b)
                    v[B + n + M/2] = R_2p(a - b)

   stage 2p + 1:  for h = 0, 1 and n = 0 .. M/4 - 1, with A = B + h * M/2
                    a = v[A + n],  b = v[A + n + M/4]
                    if h = 1, b = -j * b = (Im b, -Re b)
                    v[A + n]       = R_2p+1(a + b)
                    v[A + n + M/4] = R_2p+1(a - b)

The sums and differences are formed exactly, at 25 bits. The rotation by
``-j`` is part of the sum, so it never overflows on its own. ``R_i`` scales and
saturates each component:

.. code-block:: text

   R_i(s) = saturate to 24 bits ((s + 1) >> 1)    when RANGE_SHIFT bit i is 1
   R_i(s) = saturate to 24 bits (s)                when RANGE_SHIFT bit i is 0

With the shift, the rounded value always fits, so a stage can only saturate
when its ``RANGE_SHIFT`` bit is 0.

Twiddle multiplies
~~~~~~~~~~~~~~~~~~

After stage ``2p + 1`` of pairs 0, 1 and 2 (not pair 3), every value of the
block is rotated. For position ``q = 0`` to ``M - 1`` inside the block, take
``k1 = bit log2(M) - 1`` of ``q``, ``k2 = bit log2(M) - 2`` of ``q`` and
``n3 = q mod M/4``. The twiddle index is

.. code-block:: text

   e = 4^p * n3 * (k1 + 2 * k2)                    (always below 256)

and the twiddle is ``W[e] = (C[e], S[e])``, the rounded value of
``exp(-j * 2 * pi * e / 256)``:

.. code-block:: text

   C[e] = round(16384 * cos(2 * pi * e / 256))
   S[e] = round(-16384 * sin(2 * pi * e / 256))

None of these is a tie, so the rounding direction never matters. The hardware
holds the values in a constant table. ``W[0]`` is exactly 1 and ``W[64]``
exactly ``-j``. For ``v = (a, b)`` the rotated value is

.. code-block:: text

   re = saturate to 24 bits ((a * C[e] - b * S[e] + 2^13) >> 14)
   im = saturate to 24 bits ((a * S[e] + b * C[e] + 2^13) >> 14)

with the products and sums exact. A rotation by ``W[0]`` returns ``v``
unchanged.

Output
~~~~~~

After stage 7, bin ``k`` of the transform is ``v[bitrev8(k)]``, where
``bitrev8`` reverses the eight bits of its argument. Each kept bin is
converted to a cube sample:

.. code-block:: text

   X[k] = saturate to 16 bits ((v[bitrev8(k)] + 8) >> 4),   k = 0 .. N_r - 1

The range cube holds ``X[k]`` of receiver ``x``, slot ``t`` and loop ``l`` at the
place that the memory layout section of the interface specification gives for
bin ``k``. Bins ``N_r`` to 255 are dropped.

In the BFP format the 16 receivers of kept bin ``k`` of one chirp (slot ``t``,
loop ``l``) are encoded into one block, as the block floating point section
gives, from the same cube samples ``X[k]``. The unit of block ``k >> 1`` and
pair ``t >> 1`` at loop ``l`` is written once both slots of the pair have
passed, or, for the last slot when ``N_tx`` is odd, with zero blocks for slot
``N_tx``.

Corner turn
~~~~~~~~~~~

The kept bins of a chirp (the 16 lines of one slot at one loop) are collected
in a chirp buffer of two halves, so that one chirp can be written out while the
next one arrives. A chirp is written once its last line has left the transform,
range block by range block, and every range block becomes one write of four
beats on ``rc_wr``.

In the 16-bit format the unit of range block ``b`` holds the chirp's own 32
samples. In the BFP format the 16 receivers of bins ``2b`` and ``2b + 1`` pass
through two block encoders, one per bin. The blocks of slot ``2p`` are kept in
a pair store until the chirp of slot ``2p + 1`` at the same loop has been
encoded, and the unit is then written from the stored blocks (beats 0 and 1)
and the new ones (beats 2 and 3). When ``N_tx`` is odd, the chirp of the last
slot is written at once with zero blocks in beats 2 and 3.

.. list-table:: Range-cube write requests
   :header-rows: 1

   * - Format
     - ``block``
     - ``tx``
     - ``loop``
     - Beats
   * - 16-bit
     - ``b``
     - slot ``t``
     - ``l``
     - 4
   * - BFP
     - ``b``
     - pair ``p``
     - ``l``
     - 4

The format is taken from the context of each line's slot as the line enters
the transform, so frames of the two formats can follow each other directly.
A 16-bit chirp and a frame end wait until the encoders have sent every unit of
the chirps before them, which keeps the writes in chirp order and reports a
frame done only after its last unit is answered. The drain of a chirp takes
about ``8 N_r`` cycles against the 4,096 cycles of its 16 lines, so in both
formats the transform takes one sample per cycle while the memory engine keeps
up with the writes.

A pair is completed only by the chirp that follows its even slot in the same
frame. If a frame is aborted after the even slot of a pair, nothing is written
for that pair, and the next frame overwrites the stored blocks before it reads
them.

.. list-table:: Corner-turn storage
   :header-rows: 1

   * - Store
     - Organization
     - Bits
   * - chirp buffer
     - 2 halves, 16 receivers, 256 bins, 32 bits
     - 262,144
   * - pair store
     - 128 range blocks, 2 blocks of 256 bits
     - 65,536
   * - total
     -
     - 327,680 (320 kbit)

In ASAP7 the chirp buffer takes 64 register files of 128 x 64 bits, of which
only 32 bits per word are used, and the pair store takes eight more.

Saturation events
~~~~~~~~~~~~~~~~~

A line has a saturation event when any component of any of its values is
clamped anywhere above: in a butterfly stage, in a twiddle multiply or in the
conversion of a kept bin. Conversions of dropped bins are not checked. Each
line counts at most one event, however many values were clamped. An event adds
one to ``CNT_RANGE_SAT`` and to the frame's ``range_sat`` count, sets the
frame's range saturation flag and sets ``ERR_STATUS.RANGE_SAT``.

Choosing RANGE_SHIFT
~~~~~~~~~~~~~~~~~~~~

Each set bit halves the gain of its stage, and the full transform has a gain of
256. For a full-scale complex tone under a Hann window the peak bin before any
shift is about ``0.5 * 256 * 32767``, so seven shifts bring it back to full
scale. Use ``RANGE_SHIFT = 0xFE``, which leaves stage 0 unshifted and halves
stages 1 to 7. With this setting no internal value can saturate for any
17-bit input, an on-bin full-scale tone peaks just below 32767 and an off-bin
tone between about 27,700 and 32,700. The same holds with stages 0 and 1
unshifted (0xFC). The reset value 0xFF halves every stage, so the peak lands at
half scale and the range cube loses 6 dB of SQNR. When fewer than six bits are
set, the guard bits give headroom for a concentrated tone, but wideband inputs
can saturate.
