Block floating point
--------------------

In the BFP format each cube block holds 16 complex samples with one scale
(see the cube format section of :doc:`interface` for the bit positions and
layouts). This section gives the encoder and the decoder exactly. The range
FFT encodes the range cube, the Doppler stage decodes it and encodes the
Doppler cube, and snapshot fetch decodes the Doppler cube.

Scale
~~~~~

A block has 32 components ``c`` (I and Q of receivers 0 to 15), each a 16-bit
signed cube sample. With ``d = 8 + f`` the step is
``s(e, f) = d * 2^(e - 3)``. Ordered by ``e`` and then ``f``, the 80 scales
are ordered by step, because ``s(e, 7) < s(e + 1, 0)``.

The rounded mantissa of a component is

.. code-block:: text

   m(c; e, f) = floor(c / s(e, f) + 1/2)
              = floor((16 c + d * 2^e) / (d * 2^(e + 1)))

so ties go towards plus infinity. The encoder takes the smallest ``(e, f)`` at
which every rounded component of the block lies in -64 to 63. In integers,
with ``U`` the largest ``16 c`` and ``L`` the largest ``-16 c`` over the
block's components, that is the smallest ``(e, f)`` with

.. code-block:: text

   U < 127 * d * 2^e      and      L <= 129 * d * 2^e

Scale (9, 7) always qualifies, because ``16 * 32767 < 127 * 15 * 512``, so the
mantissas never need a clamp. The scale is found from ``U`` and ``L`` by
comparing them with the 80 constant bounds, not by trying scales one after
another. An all-zero block gets (0, 0) and zero mantissas, and so becomes an
all-zero beat. The largest component of a block lands between about 56 and
63.5 steps, unless the block is small enough for the step of 1.

Mantissas
~~~~~~~~~

The divide by ``d`` is a multiply by one of eight constant reciprocals
``R_d = ceil(2^24 / d)``:

.. list-table::
   :header-rows: 1

   * - ``d``
     - ``R_d``
     - ``d``
     - ``R_d``
   * - 8
     - 2,097,152
     - 12
     - 1,398,102
   * - 9
     - 1,864,136
     - 13
     - 1,290,556
   * - 10
     - 1,677,722
     - 14
     - 1,198,373
   * - 11
     - 1,525,202
     - 15
     - 1,118,482

.. code-block:: text

   T = (16 c + (d << e)) >> (e + 1)          (19 bits signed)
   m = (T * R_d + 2^19) >> 24                (arithmetic shifts)

``T * R_d`` is exact in 41 bits. For every 16-bit ``c`` and every ``(e, f)``
this equals ``m(c; e, f)`` above, and the model checks that for all 5,242,880
cases. The bias of 2^19 makes the result exact for negative ``T`` that are
multiples of ``d``, where the rounded-up reciprocal alone would give one less.

Decoding
~~~~~~~~

.. code-block:: text

   x = sat16((m * d * 2^e + 4) >> 3)

For ``e`` of 3 and above the shift is exact, and ``x`` is ``m`` times the
step. For smaller exponents the step has a fraction and ``x`` is the nearest
integer, ties upwards. ``m * d`` is a shift and an add (``8 m + f m``), and the
power of two is a shift. A block with ``e`` above 9 decodes as zeros and is
reported as a format error. The reserved bits are ignored.

Error
~~~~~

For a component ``c`` and its decoded value ``x``, ``|x - c| <= s / 2`` when
``e`` is 3 or more, and ``|x - c| <= (s + 1) / 2`` when ``e`` is below 3, where
the decoded value is also rounded to an integer. Saturation only moves ``x``
towards ``c``. No 7-bit mantissa can reach the 70 dB chain SQNR of the 16-bit
format, so for the BFP format the specification's limit is 38 dB, the worst
case over tone amplitude, phase and bin offset under the shipped windows. The
SQNR is defined as for the 16-bit format, per channel over its whole
256 x 128 map, and the worst channel counts.

Encoder and decoder blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The units share two blocks, ``mrs_bfp_enc`` and ``mrs_bfp_dec``, with
valid-ready handshakes on both sides and a tag that travels with each block.

The encoder takes a block as ``16 / LANES`` beats of ``LANES`` receivers, and
beat ``k`` carries receivers ``k * LANES`` to ``k * LANES + LANES - 1``. The
beats are counted from reset, so you must send whole blocks. The tag is taken
with the first beat. The encoder holds the block's samples while it picks the
scale, and it takes one beat in every cycle in which ``out_ready`` is high or
no result is waiting. Every stage stalls while a result waits, so ``in_ready``
follows ``out_ready`` in the same cycle through one gate.

.. list-table:: Encoder timing without stalls
   :header-rows: 1

   * - ``LANES``
     - Beats per block
     - Cycles from the last beat to ``out_valid``
   * - 1
     - 16
     - 23
   * - 2
     - 8
     - 15
   * - 4
     - 4
     - 11
   * - 8
     - 2
     - 9
   * - 16
     - 1
     - 8

The decoder takes one block per cycle and presents the 16 receivers two
cycles later. It raises ``out_format_error`` with zero samples for an exponent
above 9. Its ``in_ready`` also follows ``out_ready`` in the same cycle.

Where the blocks sit
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Step
   * - range FFT
     - encodes each kept bin of the 16 receivers of one chirp into a block,
       after the conversion to 16 bits, and writes a unit once both slots of
       its pair have passed
   * - Doppler
     - decodes tile blocks at the pipeline input into the 16-bit samples
       ``x[l]``, runs the 16-bit arithmetic unchanged, sums NCI power from the
       16-bit outputs ``y``, and encodes the 16 receivers of each slot at each
       cell into a block
   * - snapshot fetch
     - decodes the read groups into the 16-bit channels of the snapshot
       before calibration; channels of groups that were not read are zero

Because the NCI power is summed before encoding, and the Doppler arithmetic
after decoding is the 16-bit one, the two formats differ only by the
quantization of the two cubes.
