Velocity disambiguation
-----------------------

Velocity disambiguation works in the detection stage of a frame with
``VEL_CTRL.ENABLE`` set, after the list is final. It tests every list entry
against the kept map and then replaces the kept map with the dilated map of the
frame. Snapshot fetch applies the resulting rotation. Values are integers, and
``round(v, n)`` is ``(v + 2^(n-1)) >> n`` with an arithmetic shift, as in the
other sections. Map entries ``w`` are the 16-bit NCI map values, compared and
subtracted as unsigned integers.

Settings
~~~~~~~~

The unit takes the frame's context at the start of its detection stage.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Source
     - Format
   * - ``K``
     - ``VEL_CTRL.K``
     - 1 to 15
   * - ``rho``
     - ``VEL_RHO_EVEN`` for an even stream frame count, ``VEL_RHO_ODD`` for an odd one
     - 16 bits unsigned, 14 fraction bits, 0x2000 to 0x7FFF
   * - ``mu``
     - ``VEL_MU_EVEN`` or ``VEL_MU_ODD``, by the same parity
     - 16 bits signed, 16 fraction bits
   * - ``C``
     - ``VEL_CAND``
     - 16 bits unsigned
   * - ``G``
     - ``VEL_GAIN``
     - 16 bits signed
   * - ``W``
     - ``VEL_WEAK``
     - 16 bits unsigned

Kept map and tag
~~~~~~~~~~~~~~~~

The kept map holds 256 x 128 entries, ``kept[r][d]``, and a tag of three
fields: ``valid``, ``frame`` (16 bits) and ``rows`` (the kept frame's ``N_r``).
Either reset clears ``valid``.

A stream frame has a stream frame count ``n``, the number of frames taken from
the stream since reset before it, aborted ones included, modulo 2^16. Without
generated frames it equals the frame number. At the start of the detection
stage of a stream frame with count ``n`` the map is usable when ``valid`` is 1
and ``frame = (n - 1) mod 2^16``. The tag then changes as follows:

- A stream frame that is aborted or has the feature off clears ``valid`` at its
  start. It runs neither pass.
- A stream frame with the feature on clears ``valid`` when its dilation pass
  starts, and at the end of the pass sets ``valid`` to 1, ``frame`` to ``n`` and
  ``rows`` to its ``N_r``.
- A generated frame leaves the kept map and its tag as they are. With the
  feature on it runs no dilation pass, its disambiguation pass reads no kept-map
  entry, and its summary has flag 12 set.

Dilation pass
~~~~~~~~~~~~~

The pass reads the frame's NCI map ``m[r][d]`` row by row, ``r`` = 0 to
``N_r - 1`` and ``d`` = 0 to 127 within a row, one cell per cycle, and writes::

   kept[r][d] = max of m[r2][(d + e) mod 128]
                over e in {-1, 0, 1} and r2 in {r - 1, r, r + 1} with 0 <= r2 < N_r

Rows ``N_r`` and above of the kept map are left as they were and are never
read, because the hypothesis test stops at ``rows``. The pass takes one cycle
per cell, and the kept map holds the frame at most 144 cycles after the last
cell, because the last row is written once the row after it has been seen.

Disambiguation pass
~~~~~~~~~~~~~~~~~~~

The pass takes the list in order. A detection has range bin ``r``, Doppler bin
``d`` (FFT order), CFAR noise estimate ``N`` and its own map entry
``P0 = m[r][d]``, and ``d_s`` is ``d`` for ``d`` < 64 and ``d - 128``
otherwise.

When the map is not usable, every result is ``k = 0``, resolved 0, weak 0. In a
frame with the tone on, the entry at the tone cell and, in a generated frame,
every entry get the results of `Wrap count of the tone`_
instead, in the same order. Such an entry takes one cycle, as an entry of a
frame without a usable map does.

Otherwise each hypothesis ``k`` from ``-K`` to ``K`` is formed as follows, with
exact products::

   D   = d_s + 128 k                          (-1,984 to 1,983)
   dp  = round(rho * D, 14) mod 128           (low 7 bits, 0 to 127)
   rp  = r - round(mu * D, 16)                (signed)
   P   = kept[rp][dp]  when 0 <= rp < rows, else 0
   cand  = P > N + C                          (17-bit compare, no saturation)
   score = abs(P + G - P0)                    (0 to 2^17)

The best candidate ``b`` has the smallest score. Among equal scores the one with
the smaller ``abs(k)`` wins, and among equal ``abs(k)`` the negative one. The
rival score ``s2`` is the smallest score among the other candidates, and there
is no rival when ``b`` is the only candidate. The result is:

.. list-table::
   :header-rows: 1

   * - Case
     - ``k``
     - resolved
     - weak
   * - no candidate
     - 0
     - 0
     - 0
   * - a rival with ``s2 - score(b) <= W``
     - 0
     - 0
     - 1
   * - otherwise
     - ``k`` of ``b``
     - 1
     - 0

An exact tie always makes the detection weak, because then
``s2 - score(b)`` is 0, so the tie rule never reaches the record.

The pass tests one hypothesis per cycle, ``2K + 1`` cycles per detection
back to back, and a detection's result comes at most 16 cycles after its last
hypothesis. Every list entry gets
exactly one result, in list order, and the pass ends after the last one.

Pass order
~~~~~~~~~~

For a frame with the feature on, the detection stage runs the CFAR passes (the
first pass and any overflow passes), then the disambiguation pass over the
final list, then the dilation pass, and is done after the dilation pass has
written its last entry. The disambiguation pass never reads the kept map while
the dilation pass writes it, and the dilation pass starts only after the last
result of the disambiguation pass. A frame with an empty list goes from the
CFAR passes to the dilation pass.

Snapshot rotation
~~~~~~~~~~~~~~~~~

Snapshot fetch rotates the elements of a detection when the frame is a TDM
frame with the feature on, the detection is resolved with ``k`` not zero, and
its snapshot read and decode had no error. Every other detection passes its
elements unchanged. For an element of channel ``v``, after the BFP decode and
before calibration, with ``t = v >> 4`` and ``phi_t`` word ``t`` of table 2 of
the frame's table set::

   theta = (128 * k * phi_t) mod 2^24        (low 24 bits of the two's complement product)

``cos(2 pi theta)`` and ``sin(2 pi theta)`` come from the quarter-wave table and
its first-order correction as in the TDM phase correction of the Doppler stage,
and the rotation is ``e = (er, ei) = (cos, -sin)``, 18 bits with 16 fraction
bits. The element ``x`` (16-bit I and Q) becomes::

   yr = sat(round(xr * er - xi * ei, 16), 16)
   yi = sat(round(xr * ei + xi * er, 16), 16)

When ``theta`` is zero, as for slot 0 with the usual table, ``e`` is
(65536, 0) and ``y`` equals ``x``. A rotated sample of full scale can saturate.
