DML estimators
--------------

DML1 estimates the azimuth of a single target on every detection. It rotates
the 64-element azimuth row by each of 256 calibrated steering vectors with
fixed-angle CORDIC rotators, sums the rotated elements into the scalar product
``r_s``, and takes the argmax of ``|r_s|^2`` with a parabolic refinement. Every
``r_s`` is kept in a product buffer. A residual test decides whether the
two-target hypothesis is requested. DML2 then reuses the stored products to
evaluate the two-target cost of every pair of steering vectors, and decides
between one and two targets. Only the azimuth row takes part. DML1 accepts and
drops the elevation subarray (elements 64 to 71), which `Elevation DML`_
estimates.

The estimators follow the deterministic maximum-likelihood formulation for one
and two sources and the fixed-angle CORDIC with precomputed rotation directions
of the paper on a hardware DML direction-of-arrival accelerator with CORDIC
units (Sections II.B, III.B to III.D). Note that the paper writes its scalar
product as ``x^H a``, the conjugate of ``r_s = a_s^H x`` used here, so its
two-target cost is conjugated below.

Values below are integers. ``round(v, n)`` is ``(v + 2^(n-1)) >> n`` with an
arithmetic shift, ``sat(v, n)`` clamps ``v`` to -2^(n-1) to 2^(n-1) - 1, and
``floor`` is exact on the integers and rationals shown, so a formula with a
power of two of negative exponent is evaluated without loss before the floor.
Comparisons are exact.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Fraction bits
     - Notes
   * - row element ``(I_m, Q_m)``
     - 20
     - 2
     - signed, ``mrs_elem_t``, ``m`` = 0 to 63
   * - block exponent ``b``
     - 5
     - 0
     - signed, -4 to 15
   * - normalized element ``(X_m, Y_m)``
     - 16
     - 0
     - signed
   * - direction word ``d[s][m]``
     - 16
     - 
     - bits 15:14 quadrant, bit ``i`` micro-rotation ``i`` (``N`` = 14)
   * - CORDIC data ``(A, B)``
     - 20
     - 2
     - signed, two guard bits below the normalized LSB
   * - adder tree sum ``(S_I, S_Q)``
     - 26
     - 2
     - signed
   * - scalar product ``r_s``, I and Q
     - 18
     - 
     - signed, ``r_s`` is about ``K / 64`` times ``a_s^H x'``
   * - power ``P_s``
     - 32
     - 
     - unsigned, about ``|r_s|^2 / 4``
   * - row energy ``E'``
     - 32
     - 
     - unsigned, in the scale of ``P_s``
   * - pair cross term ``beta``, I and Q
     - 16
     - 15
     - signed
   * - pair gain ``g``
     - 16
     - 11
     - unsigned
   * - pair cost
     - 32
     - 
     - unsigned, in the scale of ``P_s``
   * - ``DML_TAU1``
     - 16
     - 16
     - unsigned
   * - ``DML_TAU_NOISE``
     - 16
     - 12
     - unsigned
   * - ``DML_TAU2``
     - 16
     - 12
     - unsigned

Input row
~~~~~~~~~

A detection arrives as 72 elements in index order, the last one with
``last``. Elements 0 to 63 form the row ``x_m = I_m + j Q_m``. The row's
``read_error`` is the OR of the flag over all 72 elements, and its noise entry
``w`` and DDM exponent ``e_d`` are the ``noise`` and ``ddm_exp`` fields of the
element with ``last``.

Block exponent
~~~~~~~~~~~~~~

The row is normalized by a power of two taken from its largest element, so that
the CORDIC truncation is relative to the signal. Let ``u`` be the OR over
``m`` = 0 to 63 of bits 18:0 of ``I_m XOR (I_m >> 19)`` and of
``Q_m XOR (Q_m >> 19)``, which is ``|v|`` for ``v`` >= 0 and ``|v| - 1``
otherwise. Let ``L`` be the bit length of ``u`` (0 when ``u`` = 0, else the
position of its leading one plus 1). The block exponent is ``b = 15 - L``, and
the normalized element is

``X_m = I_m << b`` and ``Y_m = Q_m << b`` when ``b`` >= 0,

``X_m = I_m >> -b`` and ``Y_m = Q_m >> -b`` when ``b`` < 0,

which always fits 16 signed bits.

Row energy
~~~~~~~~~~

``E_raw`` is the exact sum over ``m`` = 0 to 63 of ``I_m^2 + Q_m^2``
(below 2^46). It is brought to the normalized scale as

``E_n = E_raw * 2^(2b)`` when ``b`` >= 0, ``E_n = floor(E_raw / 2^(-2b))``
otherwise (below 2^38),

and to the scale of ``P_s`` as

``E' = floor(E_n * KSQ / 2^23)`` with ``KSQ`` = 88861.

``KSQ`` is ``round(K^2 * 2^15)`` with ``K`` the CORDIC gain below, so that an
on-grid noiseless target gives ``P_s`` close to ``E'``.

CORDIC rotation
~~~~~~~~~~~~~~~

Every element ``m`` is rotated by ``-phi[s][m]``, the negated phase of element
``m`` of steering vector ``s``, in a quadrant step and ``N`` = 14
micro-rotations. The direction word ``d = d[s][m]`` holds the quadrant
``q = d[15:14]`` and the micro-rotation directions ``d[i]``, ``i`` = 0 to 13.
The quadrant step gives, with two guard bits:

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``A_0``
     - ``B_0``
   * - 0
     - ``4 X_m``
     - ``4 Y_m``
   * - 1
     - ``4 Y_m``
     - ``-4 X_m``
   * - 2
     - ``-4 X_m``
     - ``-4 Y_m``
   * - 3
     - ``-4 Y_m``
     - ``4 X_m``

so ``q`` rotates by ``-q * 90`` degrees. Micro-rotation ``i`` = 0 to 13 then
gives

``A_{i+1} = A_i - (B_i >> i)`` and ``B_{i+1} = B_i + (A_i >> i)`` when
``d[i]`` = 1 (rotation by ``+atan(2^-i)``),

``A_{i+1} = A_i + (B_i >> i)`` and ``B_{i+1} = B_i - (A_i >> i)`` when
``d[i]`` = 0 (rotation by ``-atan(2^-i)``).

Every value fits 20 signed bits, so no stage saturates. The gain of the 14
micro-rotations is ``K`` = product over ``i`` of ``sqrt(1 + 2^(-2i))`` =
1.64676. It is left in the result, because it scales every ``r_s`` alike.

Software computes the direction words from the steering phases. With ``theta``
= ``-phi[s][m]`` wrapped to -pi to pi and ``n = round(-theta / (pi / 2))``
(-2 to 2), the quadrant is ``q = n mod 4`` and the residual
``rho = theta + n pi / 2`` lies in -pi/4 to pi/4. For ``i`` = 0 to 13 in turn,
``d[i]`` = 1 and ``rho = rho - atan(2^-i)`` when ``rho`` >= 0, else
``d[i]`` = 0 and ``rho = rho + atan(2^-i)``. The residual angle left is below
``atan(2^-13)``. On full-scale random rows that residual alone limits the
scalar-product PSNR to about 103 dB, against about 91 dB with 12
micro-rotations, which is too close to the 90 dB target (see `Accuracy`_). The
16-bit direction word of ``N`` = 14 also packs evenly into table words.

Direction table
~~~~~~~~~~~~~~~

Table 5 holds the 256 x 64 direction words as 16 bit planes. Word ``k`` of the
table, with ``k = 32 s + 2 p + h`` for vector ``s`` (0 to 255), bit plane ``p``
(0 to 15) and half ``h`` (0 or 1), holds in bit ``e`` (0 to 31) bit ``p`` of
``d[s][32 h + e]``. The table has 8,192 words. The two words of one vector and
plane are stored together when the odd word (``h`` = 1) is written, so write
the even word first and the odd word next, as the auto-increment of
``TBL_INDEX`` does. Bit plane ``p`` = 0 to 13 is the bank of micro-rotation
``p``, and planes 14 and 15 form the quadrant bank.

The bank of micro-rotation ``p`` is read ``p + 1`` cycles after the quadrant
bank, and every word read is registered before the rotators in two copies. One
copy steers the ``A`` values of the 64 rotators and the other the ``B`` values,
so that each register bit drives about 20 loads.

Scalar product and power
~~~~~~~~~~~~~~~~~~~~~~~~

The adder tree sums the final CORDIC values of the 64 elements exactly:
``S_I`` = sum of ``A_14`` and ``S_Q`` = sum of ``B_14``. The scalar product is

``r_s = (r_I, r_Q) = (round(S_I, 8), round(S_Q, 8))``

in 18 signed bits, and its power is

``P_s = (r_I^2 >> 2) + (r_Q^2 >> 2)``.

One ``r_s`` is produced per cycle, in the order ``s`` = 0 to 255. The power
takes six cycles: four for the squares and two for their sum. The wide sums of
the power, of the products in a DML2 lane and of ``P_a + P_c`` there add their
low half in one cycle and their high half with the registered carry in the
next.

Argmax and refinement
~~~~~~~~~~~~~~~~~~~~~

The argmax ``s*`` is the lowest ``s`` with the largest ``P_s``. Let
``Pa = P_{s*-1}``, ``Pb = P_{s*}`` and ``Pc = P_{s*+1}``.

When ``s*`` is 0 or 255, ``edge_hit`` = 1, ``frac`` = 0 and ``P1 = Pb``.
Otherwise ``edge_hit`` = 0 and the parabola through the three powers gives the
offset ``(Pc - Pa) / (2 D)`` steps, with

``D = 2 Pb - Pa - Pc`` (0 <= ``D`` < 2^32) and ``Nm = |Pc - Pa|`` (``Nm`` <= ``D``).

When ``D`` = 0, ``mag`` = 0. Otherwise both are brought to 16 bits by the same
shift, ``h = max(0, bitlen(D) - 16)``, ``D' = D >> h`` and ``N' = Nm >> h``, and
the pipelined divider gives

``q = floor(256 N' / D')`` (0 to 256) and ``mag = (q + 1) >> 1`` (0 to 128).

The refinement ``frac``, signed in 1/256 of a steering step, is
``min(mag, 127)`` when ``Pc > Pa`` and ``-mag`` otherwise. The interpolated
peak power is

``P1 = Pb + floor(Nm * mag / 1024)``,

which is ``Pb + (Pc - Pa) * delta / 4`` for the parabola's offset ``delta`` in
steps. ``P1`` uses ``mag`` before the clamp to 127.

Residual test
~~~~~~~~~~~~~

The residual of the single-target fit is ``R1 = max(E' - P1, 0)``. With the
noise entry ``w`` decoded to ``n`` in the NCI map format (``m`` when ``e`` = 0
and ``(2048 + m) << (e - 1)`` otherwise, with ``e`` in bits 15:11 and ``m`` in
bits 10:0), the noise term in the scale of ``P_s`` is

``T_n = floor(tau_n * n * 2^(2(b - e_d)) / 2^12)``

with ``tau_n`` = ``DML_TAU_NOISE``, ``b`` the block exponent and ``e_d`` the
DDM exponent of the detection (the ``ddm_exp`` field of its elements, 0 in
TDM), negative exponents included. ``e_d`` is used here only: ``E'``, ``P_s``
and the values that DML2 compares stay in the normalized scale of the
detection, so the product buffer needs no exponent. The two-target hypothesis is wanted when the row has no read error,
``edge_hit`` is 0, and both

``R1 * 2^16 > tau_1 * E'`` (``tau_1`` = ``DML_TAU1``) and ``R1 > T_n``

hold. The energy term catches pairs at low SNR. The noise term keeps single
targets near 10 dB from requesting DML2, because their residual is then mostly
noise. An argmax at the edge makes no request, because a target beyond the
grid leaves a large residual that the pairs of the grid would otherwise
explain as two targets at the edge.

Request cap
~~~~~~~~~~~

DML1 counts the requests of the frame from 0 at the start of the angle stage.
When the hypothesis is wanted and the count is below ``DML_REQ_CAP``, the
request is made (``requested`` = 1) and the count increases. When the count has
reached the cap, no request is made and ``capped`` = 1. Both flags are 0 when
the hypothesis is not wanted.

DML1 result
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``index``
     - ``s*``
   * - ``frac``
     - refinement, signed, 1/256 of a step
   * - ``edge_hit``
     - ``s*`` is 0 or 255
   * - ``requested``
     - two-target request made
   * - ``capped``
     - request wanted but refused by the cap

A row with ``read_error`` gives a result with every field zero, makes no request
and does not count towards the cap.

Pair table
~~~~~~~~~~

The two-target cost of steering vectors ``a`` and ``c`` needs the normalized
cross term ``beta = a_a^H a_c / 64`` and the gain ``g = 1 / (1 - |beta|^2)``.
The calibrated array is not Toeplitz, so every pair has its own entry. Entry
``128 a + t`` (``a`` = 0 to 255, ``t`` = 0 to 127) is the pair of row ``a`` and
offset ``t``, that is ``c = (a + 1 + t) mod 256``. Software computes

``beta_I = sat(round(Re(beta) * 2^15), 16)``, ``beta_Q = sat(round(Im(beta) * 2^15), 16)``,

``g = min(round(2^11 / (1 - |beta|^2)), 65535)``

in double precision from the steering vectors. Entries of rows 128 to 255 at
offset 127 are never read.

Table 6 holds each entry in two words: word ``2 e`` has ``beta_I`` in bits 15:0
and ``beta_Q`` in bits 31:16, and word ``2 e + 1`` has ``g`` in bits 15:0 (bits
31:16 are ignored). The table has 65,536 words. An entry is stored when its odd
word is written, together with the even word written just before, so write the
even word first.

Pair schedule
~~~~~~~~~~~~~

Row ``a`` evaluates offsets ``t`` = 0 to 126, and also ``t`` = 127 when ``a`` <
128. Offset ``t`` covers the pair at circular distance ``t + 1``, so every
unordered pair of distance 1 to 127 is evaluated once, from its row ``a``, and
each pair of distance 128 once, from the smaller index. That is 32,640 pairs.

Two-target cost
~~~~~~~~~~~~~~~

For the pair of row ``a`` and offset ``t`` with ``c = (a + 1 + t) mod 256``,
``r_a`` and ``r_c`` are the stored products and ``P_a``, ``P_c`` their powers as
defined for DML1. The lane computes

``v_I = sat(round(beta_I r_cI - beta_Q r_cQ, 15), 18)``

``v_Q = sat(round(beta_I r_cQ + beta_Q r_cI, 15), 18)``

``w = r_aI v_I + r_aQ v_Q``, which is ``Re[beta r_a* r_c]`` in the scale of ``r``

``sigma = max(P_a + P_c - (w >> 1), 0)``

``cost = min(floor(sigma * g / 2^11), 2^32 - 1)``

which is ``(|r_a|^2 + |r_c|^2 - 2 Re[beta r_a* r_c]) g`` in the scale of
``P_s``. ``C2`` is the largest cost over the evaluated pairs, and the winning
pair is the first with that cost in the order of ascending row ``a``, then
ascending offset ``t``. The result reports the pair with ``index_a`` <
``index_b``.

Decision
~~~~~~~~

With ``R2 = max(E' - C2, 0)`` and ``R1`` and ``E'`` from DML1, the decision is
two targets when

``R1 * 2^12 > tau_2 * R2`` (``tau_2`` = ``DML_TAU2``),

that is when ``E' - P1 > (tau_2 / 4096) (E' - C2)``.

.. list-table:: DML2 result, one per request, in request order
   :header-rows: 1

   * - Field
     - Value
   * - ``two``
     - decision
   * - ``index_a``, ``index_b``
     - the winning pair, ``index_a`` < ``index_b``, given also when ``two`` = 0

When ``two`` = 0, the record keeps the DML1 result.

Thresholds
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Meaning
   * - ``DML_TAU1``
     - 1311
     - 0.020 of the row energy
   * - ``DML_TAU_NOISE``
     - 342
     - 0.0835, 1.5 times the expected single-target noise residual at 12
       transmit slots
   * - ``DML_TAU2``
     - 16384
     - 4.0

The defaults were chosen with the double-precision NumPy model of the
accuracy scenes below. A strong single target midway between two grid vectors
leaves an interpolated residual below 0.6% of ``E'`` on that grid, and an
in-phase pair 0.7 beamwidths apart leaves at least 4%, so ``tau_1`` = 2% sits
between them. The expected residual of a single target is the noise in 63 of
the 64 dimensions, ``(63 / 256) K^2 sigma^2 2^(2b)`` in the scale of ``P_s``
for a per-element noise power ``sigma^2`` of the row. With the NCI noise
estimate ``n`` = ``N_ch`` times the per-channel noise power of the 16-bit cube
and a calibration gain ``|c|``, ``sigma^2 = 16 |c|^2 n / N_ch``, so for a
multiple ``k`` of the expected residual you program

``DML_TAU_NOISE = round(4096 k (63 / 256) K^2 16 |c|^2 / N_ch)``

which is 342 for ``k`` = 1.5, ``|c|`` = 1 and ``N_ch`` = 192. For fewer
transmit slots, raise it in proportion to ``192 / N_ch``. In a DDM frame each
demultiplexed channel carries ``N * 2^(-2 e_d) / 16``, so ``N_ch`` is 16 there
and the value is 4,100 for ``k`` = 1.5, whatever ``M`` and ``N_ddm``. With these values no
single target at 10 dB requested DML2 in 400 trials, and the few single targets
near 15 to 20 dB that pass both terms have a ratio ``(E' - P1) / (E' - C2)``
below 2. Pairs at 20 dB have a ratio above 7, so ``tau_2`` = 4 lies between
them.

Accuracy
~~~~~~~~

The scalar-product PSNR is ``10 log10(F^2 / MSE)``. Here ``F = K 2^19`` is the
magnitude of ``r`` for a row whose elements all have the 20-bit full-scale
magnitude 2^19, and ``MSE`` is the mean over rows and all 256 vectors of
``|r_s 2^-b - r_ref,s|^2``, with ``r_ref,s = (K / 64) a_s^H x`` computed in double
precision from the same integer row and the exact steering vectors. The target
is at least 90 dB on rows whose I and Q are uniform over the 20-bit range.

The accuracy scenes use a 64-element row with half-wavelength spacing and
per-element errors, calibrated as far as a constant phase per channel can be:

``a_m(u) = exp(j (pi (m + p_m) u + psi_m))``

with position errors ``p_m`` (standard deviation 0.04 of the spacing) and phase
errors ``psi_m`` (0.1 rad) drawn once from a fixed seed. The position errors
make the cross terms ``beta`` complex and the pair table not Toeplitz. The grid
is ``u_s = (s - 127.5) / 144`` for ``s`` = 0 to 255, which covers about
+-62 degrees in steps of 1/4.5 of the beamwidth ``2 / 64``. A scene
``x = sum_k A_k a(u_k) + noise`` gives per-channel SNR ``|A_k|^2 / sigma^2`` for
each target, and a pair "0.7 beamwidths apart" has ``|u_1 - u_2|`` = 0.7 * 2 / 64.

The unit testbench runs DML1 and DML2 together in the simulator and prints
these figures. The double-precision reference is the DML formulation in NumPy
on the same integer rows, with the parabolic refinement and the thresholds
applied in double precision.

.. list-table::
   :header-rows: 1

   * - Target
     - Make target
     - Scenes
     - Result
   * - PSNR of ``r_s`` at least 90 dB
     - ``dml-psnr``
     - 48 full-scale random rows, 256 vectors each
     - 99.1 dB
   * - argmax equal in at least 99% at 10 dB, the rest within one index
     - ``dml-single``
     - 1,050 targets at 10 dB, element levels from 3 LSB to 2^17
     - 100% equal
   * - decision and both indices equal in at least 98%
     - ``dml-pair``
     - 2,000 equal-power pairs 0.7 beamwidths apart at 20 dB, uniform phase
     - 99.6% equal, the reference decides two in 100%
   * - strong single targets decide one target
     - ``dml-sweep``
     - 99 targets at 30 dB, 40 dB and noiseless, swept over a grid step
     - 99 of 99, none requested
   * - noiseless off-grid pairs give the reference's indices
     - ``dml-sweep``
     - 24 pairs 0.7 to 1.4 beamwidths apart
     - 24 of 24
   * - a target beyond the grid edge sets the edge flag
     - ``dml-sweep``
     - 0.3 beamwidths beyond either end
     - 2 of 2

``dml-thresholds`` prints the residual and decision statistics of single
targets and pairs from which the default thresholds were chosen.

Product link
~~~~~~~~~~~~

The product buffer sits in DML2 and holds eight slots of 256 products. DML1
takes a free slot when a sweep starts, writes one product per cycle into it,
and then either passes the slot to DML2 with a request or gives it back. DML2
frees the slot when the request's result is made. The link is ``mrs_prod_if``:

.. list-table::
   :header-rows: 1

   * - Signals
     - Direction
     - Use
   * - ``alloc_valid``, ``alloc_ready``, ``alloc_slot``
     - DML2 to DML1, ready back
     - lowest free slot, taken as a sweep starts
   * - ``wr_valid``, ``wr_slot``, ``wr_index``, ``wr_data``
     - DML1 to DML2
     - product ``r_s`` of vector ``wr_index``, never stalled
   * - ``req_valid``, ``req_ready``, ``req``
     - DML1 to DML2, ready back
     - request with its slot, ``E'`` and ``R1``; the queue has a place for
       every slot, so it never refuses
   * - ``rel_valid``, ``rel_slot``
     - DML1 to DML2
     - slot given back without a request

Each slot is banked by bit 5 of the vector index. Two rounds of the pair
schedule overlap for 32 cycles, and the second then reads 96 entries behind
the first, so the two reads of a cycle always fall in different banks. The
block exponent is not stored, because every value that DML2 compares is in the
normalized scale of its own detection.

Throughput
~~~~~~~~~~

DML1 takes 256 cycles per detection when rows arrive back to back, and a
result leaves it 320 cycles after the row's last element when it is idle. DML2
takes 1,024 cycles per request when requests queue up, and 1,079 cycles from a
request to its result when it is idle. Up to seven requested detections can
wait for DML2 while DML1 sweeps the next one.
