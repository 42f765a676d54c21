Coarse beamformer
-----------------

The beamformer transforms the calibrated elements of each detection into 64
azimuth beams and 8 elevation beams. It reports the strongest azimuth beam, the
strongest elevation beam with a fractional refinement, and the SNR of the
azimuth peak against the CFAR noise estimate. Both transforms run in block
floating point, so a weak snapshot keeps the same relative precision as a
strong one.

Values below are integers and shifts of signed values are arithmetic. ``x.I``
and ``x.Q`` are the parts of a complex value ``x``, and ``rev_n(k)`` reverses
the ``n`` low bits of ``k``.

Block exponent
~~~~~~~~~~~~~~

The azimuth row is elements 0 to 63 and the elevation subarray elements 64 to
71, each as 20-bit signed I and Q with 2 fraction bits. Each of the two groups
is scaled on its own. Over the I and Q parts ``v`` of the group's elements, let
``B`` be the bit length of the OR of ``v`` (for ``v`` >= 0) and ``-v - 1`` (for
``v`` < 0). The bit length of 0 is 0. The block exponent is ``e = B - 15``,
between -15 and 4. Every part is then scaled to 16 bits:

- ``v << -e`` when ``e`` <= 0,
- ``v >> e`` when ``e`` > 0 (arithmetic shift, rounding towards minus infinity).

A group of zeros gets ``e`` = -15 and stays zero.

FFT
~~~

Both transforms are radix-2 decimation in frequency with the output halved at
every stage. An ``N``-point transform (``N`` = 64 or 8) has stages ``s`` = 0 to
``log2(N) - 1``, and stage ``s`` has the span ``L = N / 2^(s+1)``. The scaled
group is the input array ``a[0..N-1]``. Stage ``s`` replaces, for every block
base ``b`` (a multiple of ``2L``) and every ``j`` from 0 to ``L - 1``, the pair
``a[b + j]``, ``a[b + j + L]`` by

``a[b + j] = half(a[b + j] + a[b + j + L])``

``a[b + j + L] = tw(half(a[b + j] - a[b + j + L]), t)`` with
``t = j * 2^s * 64 / N``

where both right-hand sides use the values before the stage, ``half(z)`` is
``(z + 1) >> 1`` on each part, and ``tw(z, t)`` multiplies by the twiddle
``W[t]``:

``tw(z, t).I = (z.I * W[t].I - z.Q * W[t].Q + 8192) >> 14``

``tw(z, t).Q = (z.I * W[t].Q + z.Q * W[t].I + 8192) >> 14``

The twiddles are the constant table, for ``t`` = 0 to 31,

``W[t].I = round(16384 * cos(2 pi t / 64))``

``W[t].Q = round(-16384 * sin(2 pi t / 64))``

rounded to the nearest integer (no entry falls on a tie). ``W[0]`` = (16384, 0)
and ``W[16]`` = (0, -16384) leave the value exact, so the hardware can skip the
multiply at those entries without changing the result.

After the last stage, beam ``k`` is ``Y[k] = a[rev_n(k)]`` with ``n = log2(N)``,
so ``Y[k]`` is the forward DFT (kernel ``exp(-2 pi i n k / N)``) of the group
divided by ``N`` and scaled by ``2^-e``, up to rounding. Every value stays within
17-bit signed parts, and no stage saturates. The beam power is
``P[k] = Y[k].I^2 + Y[k].Q^2``, which is below 2^32.

Azimuth beam
~~~~~~~~~~~~

``az_beam`` is the lowest ``k`` with the largest azimuth power ``P[k]``. Its
power is ``P_az``.

Elevation beam and refinement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``el_beam`` is the lowest ``k0`` with the largest elevation power. Its
neighbours wrap around the 8 beams: ``km = (k0 + 7) mod 8`` and
``kp = (k0 + 1) mod 8``, so beam 0 sits between beams 7 and 1. The three powers
are cut to 15 bits by one shift. With ``r = max(0, bitlen(P[k0]) - 15)``:

``p0 = P[k0] >> r``, ``pm = P[km] >> r``, ``pp = P[kp] >> r``

``D = 2 * p0 - pm - pp`` and ``d = pp - pm``

Because ``p0`` is the largest of the three, 0 <= ``|d|`` <= ``D`` < 2^16. The
refinement is the vertex of the parabola through the three powers, in 1/256 of
a beam and rounded to the nearest value with ties away from zero:

``q = floor((256 * |d| + D) / (2 * D))``, between 0 and 128

``el_frac = q`` when ``d`` >= 0 and ``-q`` otherwise, and then clamped to -128
to 127, so only ``q`` = 128 with ``d`` > 0 changes (to 127). When ``D`` = 0,
``el_frac`` is 0. A positive ``el_frac`` points towards ``kp``. The division runs
on the pipelined divider with an 8-bit quotient.

Beam SNR
~~~~~~~~

The beam SNR compares the azimuth peak with the noise estimate ``y`` of the
detection (the ``noise`` field of its elements, an entry in the NCI map format).
The power of the unscaled 64-point sum of the row, in the units of the NCI map
(squared cube samples, without the 2 fraction bits of the elements), is
``P_az * 2^(2e + 8)`` with ``e`` the azimuth block exponent. For one target in
white noise the beam SNR is therefore about ``log2(64 * 64 / N_ch)`` above the
CFAR SNR, where ``N_ch`` is the number of channels that the map sums.

With ``L`` the log of the CFAR section (leading one and the table of
``log2(1 + f / 32)``, 4 fraction bits), applied to the integer ``P_az`` and to
the decoded noise entry,

``beam_snr = clamp(L(P_az) + 32 * (e + e_d) + 128 - L(y), 0, 511)``

in log2 units with 4 fraction bits. ``e_d`` is the DDM exponent of the
detection (the ``ddm_exp`` field of its element with ``last``, where the
noise entry is taken too), which brings the noise
estimate to the scale of a demultiplexed row, and is 0 in TDM. When ``P_az`` is 0 (a row of zeros, for
example after a read error), ``beam_snr`` is 0.

Results
~~~~~~~

The unit sends one ``mrs_bf_res_t`` per detection, in the order of the
detections. A detection whose elements carry ``read_error`` is processed like
any other. Its elements are zero, so the result is ``az_beam`` = 0,
``el_beam`` = 0, ``el_frac`` = 0 and ``beam_snr`` = 0, and the writer zeroes
these fields anyway. The unit accepts one detection per 128 cycles or better and
is fully pipelined, so it sustains one detection every 256 cycles.
