Elevation DML
-------------

Elevation DML estimates the elevation of one or two targets on every detection
of a frame with ``DMLE_CTRL.ENABLE`` set. It is the DML1 and DML2 pair of the
azimuth row applied to the elevation subarray: a block exponent, a sweep of 64
steering vectors through 8 fixed-angle CORDIC rotators, the argmax with its
refinement, and then the two-target cost of every pair of vectors from the
stored products. Unlike DML2 there is no request and no cap, because the pair
search runs for every computed detection at the rate of DML1.

Values, ``round``, ``sat`` and ``floor`` are as in `DML estimators`_. ``L`` is
``DMLE_CTRL.LEN`` of the frame's context (3 to 8), and the thresholds
``tau_1e``, ``tau_ne`` and ``tau_2e`` are ``DMLE_TAU1``, ``DMLE_TAU_NOISE`` and
``DMLE_TAU2`` of the context. Every step that is not described here is the step
of the same name in `DML estimators`_, with 64 steering vectors in place of 256
and the subarray in place of the row.

Input and skipped detections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit receives the calibrated elements of every detection in index order,
the last one (index 71) with ``last``. Element ``k`` of the subarray is
element ``64 + k``, ``y_k = I_k + j Q_k``. Only ``k < L`` is used, and elements
``k >= L`` are taken as zero in every step below. The detection's
``read_error`` is the OR of the flag over the elements received, and its noise
entry ``w`` and DDM exponent ``e_d`` are the fields of the element with
``last``.

The unit takes the frame's context at the start of the angle stage, and the
first element of the frame comes after that cycle. The next frame's angle stage
starts only after the writer has taken every result of the frame, so the unit
works on one frame at a time.

A detection is computed when the frame has ``DMLE_CTRL.ENABLE`` set and its
``read_error`` is 0. Any other detection is skipped: its result is zero. Every
detection, computed or skipped, gives exactly one result, and results leave in
the order in which the detections arrived. A skipped detection's result leaves
only after the results of all detections before it.

Block exponent and energy
~~~~~~~~~~~~~~~~~~~~~~~~~

The block exponent ``b`` (-4 to 15) and the normalized elements ``X_k``,
``Y_k`` (16 bits) are formed as for DML1, with the OR ``u`` taken over
``k < L`` only. The energy is

``E_raw`` = exact sum over ``k < L`` of ``I_k^2 + Q_k^2`` (below 2^43),

``E_n = E_raw * 2^(2b)`` when ``b`` >= 0, ``E_n = floor(E_raw / 2^(-2b))``
otherwise (below 2^35),

``E' = floor(E_n * L * KSQ / 2^23)`` with ``KSQ`` = 88861 (below 2^31).

The factor ``L`` brings ``E'`` to the scale of ``P_s`` below, in which a
noiseless on-grid target gives ``P_s`` close to ``E'`` whatever ``L``.

Sweep
~~~~~

Direction words ``d[s][k]`` for vector ``s`` = 0 to 63 and element ``k`` = 0 to
7 have the format of DML1 (quadrant in bits 15:14, micro-rotation ``i`` in bit
``i``, ``N`` = 14), and every element is rotated exactly as in DML1. The adder
tree sums the 8 final CORDIC values exactly (23 bits), and

``r_s = (r_I, r_Q) = (round(S_I, 5), round(S_Q, 5))``

in 18 signed bits, which is about ``(K / 8) a_s^H x'``.
``P_s = (r_I^2 >> 2) + (r_Q^2 >> 2)`` in 32 bits. One ``r_s`` is produced per
cycle, ``s`` = 0 to 63.

Argmax, refinement and residual
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The argmax ``s*`` is the lowest ``s`` with the largest ``P_s``. ``edge_hit`` is
1 when ``s*`` is 0 or 63, and then ``frac`` = 0 and ``P1 = P_{s*}``. Otherwise
``frac`` and ``P1`` follow the refinement of DML1 exactly.

``R1 = max(E' - P1, 0)``, and with ``n`` the decoded noise entry,

``T_n = floor(tau_ne * n * 2^(2(b - e_d)) / 2^12)``.

The single-target fit is rejected when ``edge_hit`` is 0 and both

``R1 * 2^16 > tau_1e * E'`` and ``R1 > T_n``

hold. An argmax at an edge keeps the single target for the reason given for
DML1: a target beyond the grid leaves a residual that a pair at the edge would
explain.

Pair table
~~~~~~~~~~

The cross term of vectors ``a`` and ``c`` is ``beta = a_a^H a_c / L``, with the
steering vectors restricted to the ``L`` populated elements, and the gain is
``g = 1 / (1 - |beta|^2)``. Entry ``32 a + t`` (``a`` = 0 to 63, ``t`` = 0 to
31) is the pair of row ``a`` and offset ``t``, that is
``c = (a + 1 + t) mod 64``. Software computes in double precision

``beta_I = sat(round(Re(beta) * 2^15), 16)``, ``beta_Q = sat(round(Im(beta) * 2^15), 16)``,

``g = round(2^13 / (1 - |beta|^2))`` when ``|beta|`` < 1 and that value is at
most 2^18 - 1, and ``g`` = 0 otherwise.

A pair with ``g`` = 0 is degenerate: its two vectors cannot be told apart on
this subarray, its cost is 0, and it never wins against a pair with a positive
cost. The 18-bit gain with 13 fraction bits covers ``|beta|`` up to 0.984.
Neighbouring vectors of a 64-vector grid over an 8-element column reach
``|beta|`` of about 0.975 (``g`` near 20), which the 11 fraction bits and the
range of the DML2 gain could not hold to the accuracy target. Entries of rows
32 to 63 at offset 31 are never read.

Table 8 holds entry ``e`` in words ``2 e`` (``beta_I`` in bits 15:0,
``beta_Q`` in bits 31:16) and ``2 e + 1`` (``g`` in bits 17:0, bits 31:18
ignored), 4,096 words. An entry is stored when its odd word is written,
together with the even word written just before, so write the even word first.

Table 7 holds the direction words as bit planes. Word ``16 s + p`` (``s`` = 0
to 63, ``p`` = 0 to 15) holds in bit ``k`` (0 to 7) bit ``p`` of ``d[s][k]``,
and bits 31:8 are ignored. The table has 1,024 words.

Pair schedule and cost
~~~~~~~~~~~~~~~~~~~~~~

Row ``a`` evaluates offsets ``t`` = 0 to 30, and also ``t`` = 31 when ``a`` <
32, so each of the 2,016 unordered pairs is evaluated once. For the pair of
row ``a`` and offset ``t``, with ``r_a``, ``r_c`` the stored products and
``P_a``, ``P_c`` their powers, the cost is formed as in DML2 up to ``sigma``:

``v_I = sat(round(beta_I r_cI - beta_Q r_cQ, 15), 18)``

``v_Q = sat(round(beta_I r_cQ + beta_Q r_cI, 15), 18)``

``w = r_aI v_I + r_aQ v_Q``

``sigma = max(P_a + P_c - (w >> 1), 0)``

and then

``cost = min(floor(sigma * g / 2^13), 2^32 - 1)``.

``C2`` is the largest cost, and the winning pair is the first with that cost
in the order of ascending row ``a``, then ascending offset ``t``.

Decision and result
~~~~~~~~~~~~~~~~~~~

With ``R2 = max(E' - C2, 0)``, the decision is two targets when the
single-target fit is rejected (above) and

``R1 * 2^12 > tau_2e * R2``.

.. list-table:: Elevation DML result (``mrs_dmle_res_t``)
   :header-rows: 1

   * - Field
     - Two targets
     - One target
     - Skipped
   * - ``count``
     - 2
     - 1
     - 0
   * - ``index``
     - lower index of the winning pair
     - ``s*``
     - 0
   * - ``frac``
     - 0
     - refinement of ``s*``, signed, 1/256 of a step
     - 0
   * - ``index2``
     - higher index of the winning pair
     - 0
     - 0
   * - ``edge_hit``
     - 0
     - ``s*`` is 0 or 63
     - 0

The estimate belongs to the detection's cell. A record with two azimuth and
two elevation targets does not say which elevation goes with which azimuth.

Thresholds
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Meaning
   * - ``DMLE_TAU1``
     - 1311
     - 0.020 of ``E'``
   * - ``DMLE_TAU_NOISE``
     - 304
     - 0.0742, 1.5 times the expected single-target noise residual of an
       8-element column at 12 transmit slots
   * - ``DMLE_TAU2``
     - 16384
     - 4.0

The expected noise residual of a single target is the noise in ``L - 1`` of the
``L`` dimensions, ``L (L - 1) K^2 sigma^2 2^(2b) / 256`` in the scale of
``P_s``. With ``sigma^2 = 16 |c|^2 n / N_ch`` as for DML1, program

``DMLE_TAU_NOISE = round(4096 k L (L - 1) K^2 16 |c|^2 / (256 N_ch))``

for a multiple ``k`` of the expected residual, which is 304 for ``k`` = 1.5,
``L`` = 8, ``|c|`` = 1 and ``N_ch`` = 192. In a DDM frame ``N_ch`` is 16, as
for DML1. The residual of a shorter column spreads over fewer dimensions and
varies more, so program ``k`` = 3 for ``L`` of 6 or less. With ``k`` = 1.5 on
the 6-element column of the accuracy scenes, 23 of 1,050 single targets at
10 dB decided two targets, and with ``k`` = 3 none did (``dmle-thresholds``).

Throughput
~~~~~~~~~~

Eight pair lanes take rows ``k``, ``k + 8``, ..., ``k + 56`` in eight rounds of
32 cycles. Lane ``k`` starts its row one cycle after lane ``k - 1``, so every
lane of a round reads the same ``r_c`` in a cycle, and bank ``a mod 8`` of
table 8 feeds the lane of row ``a``. A detection takes 256 lane cycles, and the
rounds of consecutive detections overlap in the skew, so the product store
holds two detections and gives two reads per cycle. The sweep of the next
detection (64 cycles) runs while the pairs of the current one are evaluated.
The unit sustains one detection per 256 cycles, the rate of DML1, and a skipped
detection takes no lane cycles.

When the unit is idle, the result of a computed detection leaves it 394 cycles
after the detection's last element, and that of a skipped detection 19 cycles
after it. Up to four computed detections can be between the start of their
sweep and the output, and up to eight detections can hold a place in the
result order. A stalled output stops the element link only when these places
are taken, and no result is lost or reordered.

Accuracy
~~~~~~~~

The scalar-product PSNR is defined as for DML1 with ``F = K 2^19`` and
``r_ref,s = (K / 8) a_s^H x`` at ``L`` = 8. The accuracy scenes place the
subarray's elements at heights ``h_k`` (in half wavelengths) of a column, with
per-element phase errors as for the azimuth row, and the grid is
``u_s = (s - 31.5) / 32`` for ``s`` = 0 to 63. The steering vector of ``u`` is
``a_k(u) = exp(j (pi h_k u + psi_k))``. A pair "0.7 beamwidths apart" has
``|u_1 - u_2| = 0.7 * 2 / (h_{L-1} - h_0 + 1)``. The double-precision
reference is the DML formulation in NumPy on the same integer elements, with
the refinement and the thresholds in double precision.

With heights in whole half wavelengths the steering vectors repeat every 2 in
``u``, so this grid spans one period. Vectors 0 and 63 are then neighbours on
the circle, and a target past ``u`` = +-1 appears at the other end of the
grid. The edge flag marks targets within about one step of ``u`` = +-1. On a
uniform column of 6 or fewer elements at unit spacing, neighbouring vectors
have ``|beta|`` above 0.984, so their pairs are degenerate (``g`` = 0) and a
pair is reported only when its vectors are at least two steps apart.
