CFAR and detection list
-----------------------

The detection stage reads the NCI map that Doppler wrote, runs a cross-shaped
CFAR window and a 3 x 3 local-maximum test over every cell of rows 0 to
``N_r - 1``, and writes the detections into a list of at most 4,096 entries. The
angle stage then reads that list in order. All comparisons and sums below are on
unsigned integers.

NCI map format
~~~~~~~~~~~~~~

A map entry holds a power ``P`` as a 5-bit exponent ``e`` (bits 15:11) and an
11-bit mantissa ``m`` (bits 10:0).

Encoding ``E(P)``
   If ``P`` < 2048, then ``e`` = 0 and ``m`` = ``P``. Otherwise, with ``k`` the
   position of the leading one of ``P`` (``k`` >= 11), ``e`` = ``k - 10`` and
   ``m`` is bits ``k - 1`` down to ``k - 11`` of ``P``. The lower bits are
   truncated.

Decoding ``D(x)``
   The decoded value is ``m`` when ``e`` = 0 and ``(2048 + m) << (e - 1)``
   otherwise. It is below 2^42.

Entries order as integers, so two entries compare exactly as their decoded
values do. The entry of range bin ``r`` and Doppler bin ``d`` sits at map address
``r * 128 + d``.

Configuration fields
~~~~~~~~~~~~~~~~~~~~

The stage uses the context of the frame's slot. Fields of ``CFAR_CTRL``:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Field
     - Use
   * - ``os``
     - bit 0
     - 1 selects OS mode, 0 CA mode
   * - ``g_r``
     - bits 5:4
     - guard cells on each side along range, 0 to 3
   * - ``g_d``
     - bits 9:8
     - guard cells on each side along Doppler, 0 to 3
   * - ``t_r``
     - bits 15:12
     - training cells on each side along range
   * - ``t_d``
     - bits 19:16
     - training cells on each side along Doppler
   * - ``k``
     - bits 28:24
     - OS rank

A training count of 0 is used as 1, and a count of 9 to 15 is used as 8.
``CFAR_SCALE`` is the threshold scale ``a`` with 8 fraction bits. A setting of
``CFAR_CTRL`` = 0x1208_4110 and ``CFAR_SCALE`` = 0x0A00 is a good start: one
guard cell each way, 4 training cells along range and 8 along Doppler on each
side (24 in all), rank 18 in OS mode, and a threshold 10 times the noise
estimate.

Training window
~~~~~~~~~~~~~~~

The window of the cell under test (``r``, ``d``) is a cross. Its training cells
are:

- along Doppler, (``r``, ``(d + j) mod 128``) and (``r``, ``(d - j) mod 128``)
  for ``j`` = ``g_d + 1`` to ``g_d + t_d``,
- along range, (``r + j``, ``d``) and (``r - j``, ``d``) for ``j`` = ``g_r + 1``
  to ``g_r + t_r``, each only where its row lies in 0 to ``N_r - 1``.

The Doppler arm wraps, so bin 127 neighbours bin 0. Near the range edges the
range cells outside the map are left out, and the estimate uses the cells that
exist. The number of training cells used, ``n``, is therefore between 2 and 32,
and it is at least ``2 * t_d``.

CA mode
~~~~~~~

The sum ``S`` is the sum of ``D`` over the ``n`` training cells. It is exact and
below 2^47. The cell ``x`` passes the threshold when

``D(x) * n * 256 > S * a``

The noise estimate is ``E(floor(S * R(n) / 65536))`` with the reciprocal
``R(n) = round(65536 / n)`` (no ties occur). For example ``R(24)`` = 2731 and
``R(32)`` = 2048. The mean never reaches 2^42, so the exponent never exceeds 31.

OS mode
~~~~~~~

The training entries are ranked as integers. With ``k'`` = ``min(max(k, 1), n)``,
the noise estimate ``y`` is the ``k'``-th smallest of the ``n`` entries (1 is the
smallest). Equal entries each take a rank of their own, so ``y`` is well defined.
The cell passes the threshold when

``D(x) * 256 > D(y) * a``

Local maximum
~~~~~~~~~~~~~

The neighbours of (``r``, ``d``) are the cells (``r + i``, ``(d + j) mod 128``)
for ``i`` and ``j`` in -1, 0, 1, not both zero, whose row lies in 0 to
``N_r - 1``. A neighbour comes before the cell in scan order when its map address
is lower. So within the same row the wrap decides: at ``d`` = 0 the neighbour in
bin 127 comes after the cell, and at ``d`` = 127 the neighbour in bin 0 comes
before it. Every neighbour in row ``r - 1`` comes before and every neighbour in
row ``r + 1`` after.

The cell is a local maximum when its entry is strictly greater than the entry of
every neighbour before it and at least equal to the entry of every neighbour
after it. A cell is a detection when it passes the threshold and is a local
maximum. A plateau of equal cells can give more than one detection. For
example, the L-shaped plateau of cells (5, 12), (6, 10), (6, 11) and (6, 12)
can give detections at (5, 12) and (6, 10), because neither has an equal
neighbour before it.

SNR
~~~

The log of an entry ``x`` is ``L(x)`` = 0 when ``D(x)`` = 0. Otherwise, with ``p``
the position of the leading one of ``D(x)`` and ``f`` the five bits below it
(bits ``p - 1`` to ``p - 5``, with zeros below bit 0), ``L(x) = 16 * p + T(f)``.
The table holds ``T(f) = round(16 * log2(1 + f / 32))``:

.. list-table::
   :header-rows: 1

   * - ``f``
     - ``T(f)``
   * - 0 to 7
     - 0, 1, 1, 2, 3, 3, 4, 5
   * - 8 to 15
     - 5, 6, 6, 7, 7, 8, 8, 9
   * - 16 to 23
     - 9, 10, 10, 11, 11, 12, 12, 13
   * - 24 to 31
     - 13, 13, 14, 14, 15, 15, 15, 16

The detection's SNR is ``L(x) - L(y)`` with ``y`` the noise estimate entry,
clamped to 0 to 511. It is in log2 units with 4 fraction bits.

The unit takes ``L`` of the 12-bit significand (``m``, with 2048 added when
``e`` > 0) and adds ``16 * (e - 1)`` when ``e`` > 0, which gives the same value.
The log block and its table are shared with the beamformer.

Detection list
~~~~~~~~~~~~~~

Detections are numbered ``i`` = 0, 1, ... in scan order (range-major,
Doppler-minor). ``total`` is their number. Each list entry (``mrs_det_t``) holds
the range bin, the Doppler bin, the SNR and the noise estimate entry.

When ``total`` <= 4,096, the list holds every detection in scan order and
``drops`` is 0. Otherwise each detection gets the 24-bit key
``SNR * 32768 + (32767 - i)``. The keys are distinct, and a higher SNR wins, with
the earlier detection winning among equal SNRs. The list holds, in scan order,
the 4,096 detections with the largest keys, and ``drops`` is ``total - 4096``.
``ERR_STATUS.LIST_OVERFLOW`` is set once for such a frame.

An aborted frame reads nothing and gives an empty list with ``total`` and
``drops`` zero.

List stream
~~~~~~~~~~~

When the angle stage of the frame starts, the list is sent to snapshot fetch as
one ``mrs_det_msg_t`` per entry in list order with ``is_end`` 0 and ``total`` and
``drops`` zero, and then one end marker with ``is_end`` 1, ``det`` zero and the
frame's ``total`` and ``drops``. The list stays valid until that angle stage is
done.

Each entry also carries its velocity disambiguation result (``vel``), and the end
marker carries ``vel_no_map``. Both are zero for a frame with the feature off
and for an aborted frame with the feature off. For an aborted frame with the
feature on, ``vel_no_map`` is 1 and there are no entries. Every list entry also
keeps the detection's own map entry ``m[r][d]``, which the disambiguation pass
sends with the entry and the stream leaves out.

Passes and timing
~~~~~~~~~~~~~~~~~

The unit reads the map one row at a time. A row takes ``139 + g_d + t_d``
cycles, so a pass over a full map with the setting above takes 256 x 148
cycles. The first pass writes detections 0 to 4,095 into the list and counts all
of them. When there are more, the unit runs the same CFAR again to find the
4,096th-largest key. Each of six selection passes fixes four more bits of it,
from the top, with 16 counters indexed by the next four key bits of the
detections that match the bits fixed so far. A final pass then writes the
detections whose key is at or above it. An overflowing frame therefore takes
eight passes. With velocity disambiguation off, the stage is done when the list
is final. With it on, the disambiguation and dilation passes of
`Velocity disambiguation`_ follow, and the stage is done after the dilation
pass.

The map must not be written while a pass reads it. The sequencer makes sure of
this, because Doppler of the next frame starts only after the detection stage is
done.
