Doppler FFT and NCI
-------------------

The Doppler stage transforms every channel of every kept range bin along the
chirp loops, corrects the TDM-MIMO phase of each transmit slot and writes the
result into the Doppler cube. While the cube is written it sums the power of
every cell over the active channels into the NCI map. The frame's context gives
``N_tx``, ``N_l``, ``N_r``, ``DOPPLER_SHIFT`` and ``TABLE_SET``, and the window
(table 1) and phase steps (table 2) are read from the set that ``TABLE_SET``
names.

Values below are integers. A value with ``f`` fraction bits stands for the
integer divided by 2^f. ``round(v, n)`` is ``(v + 2^(n-1)) >> n`` with an
arithmetic shift, and ``sat(v, n)`` clamps ``v`` to -2^(n-1) to 2^(n-1) - 1.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Fraction bits
     - Notes
   * - cube sample ``x``, I and Q
     - 16
     - 0
     - signed
   * - window ``w``
     - 16
     - 16
     - unsigned
   * - FFT data, I and Q
     - 20
     - 4
     - signed, four guard bits below the cube LSB
   * - twiddle ``C``, real and imaginary
     - 18
     - 16
     - signed
   * - phase step ``phi``
     - 24
     - 24
     - unsigned, turns
   * - phase ``theta``
     - 24
     - 24
     - unsigned, turns
   * - quarter-wave table ``S``
     - 17
     - 16
     - unsigned, 257 entries
   * - rotation ``e``, real and imaginary
     - 18
     - 16
     - signed
   * - NCI power ``P``
     - 39
     - 0
     - unsigned, exact

Input and window
~~~~~~~~~~~~~~~~

The transform of range bin ``r``, slot ``t`` and receiver ``x`` takes the samples
``x[l]`` of loops ``l`` = 0 to 127 from the tile of block ``r >> 1`` and slot
``t``. Loops ``N_l`` to 127 are zero. When any beat of the tile read returned an
error, every sample of that tile is zero.

Each sample is multiplied by the window and kept with 4 fraction bits. The result
fits 20 bits without saturation::

   a[l] = round(x[l] * w[l], 12)        (I and Q alike)

FFT
~~~

The 128-point transform is a radix-2^2 decimation-in-frequency flow graph of
seven butterfly stages ``s`` = 0 to 6, computed in place on ``a[0..127]``. Stage
``s`` has span ``h = 64 >> s``. For every block base ``B`` (a multiple of
``2h``) and every ``i`` from 0 to ``h - 1`` it forms, from ``p = a[B + i]`` and
``q = a[B + i + h]``::

   u = p + q
   v = p - q

When bit ``s`` of ``DOPPLER_SHIFT`` is set, ``u`` and ``v`` are replaced by
``round(u, 1)`` and ``round(v, 1)``. After stages 0, 2 and 4, ``v`` is
multiplied by ``-j`` (``(re, im)`` becomes ``(im, -re)``) when ``i >= h / 2``.
Then ``u`` and ``v`` are saturated to 20 bits and written to ``a[B + i]`` and
``a[B + i + h]``.

After stages 1, 3 and 5 (the second stage of each radix-2^2 pair) every element
is rotated by a twiddle factor. With ``g = 128 >> (s - 1)`` (128, 32 and 8) and
the position ``n`` of the element, let ``c = n mod g``, ``b = c div (g/2)``,
``r1 = (c mod (g/2)) div (g/4)`` and ``r2 = c mod (g/4)``. The twiddle index is::

   k = (r2 * (b + 2 * r1) * (128 / g)) mod 128

and the element becomes, for ``a = (ar, ai)`` and ``C[k] = (cr, ci)``::

   ar' = sat(round(ar * cr - ai * ci, 16), 20)
   ai' = sat(round(ar * ci + ai * cr, 16), 20)

The twiddle table holds ``cr = floor(cos(2 pi k / 128) * 65536 + 0.5)`` and
``ci = floor(-sin(2 pi k / 128) * 65536 + 0.5)``, so ``C[0]`` is (65536, 0) and
leaves the element unchanged. After stage 6 the element at position ``n`` is
Doppler bin ``d = bitrev7(n)``, and this value is called ``z[d]``.

With every bit of ``DOPPLER_SHIFT`` set, ``z`` is the DFT of the windowed input
divided by 128. Each clear bit doubles the gain. Choose the schedule so that
your strongest tone stays below full scale. With Hann windows in both
dimensions, ``RANGE_SHIFT`` = 0xFE and ``DOPPLER_SHIFT`` = 0x3F bring a
full-scale tone to between about 23,500 and 32,700 in the cube. Leave the last
stage unshifted rather than the first, because the 20-bit format has no
headroom above the 16-bit range.

TDM phase correction
~~~~~~~~~~~~~~~~~~~~

Slot ``t`` transmits ``t`` chirp periods after slot 0 in each loop, so its
samples carry an extra Doppler phase. Every output is rotated by
``exp(-j 2 pi d_s phi_t)``, where ``d_s`` is ``d`` for ``d`` < 64 and ``d - 128``
otherwise, and ``phi_t`` is word ``t`` of table 2 in turns. For the usual
correction, load word ``t`` with ``floor(2^24 * t / (N_tx * 128) + 0.5)``.

The phase is the low 24 bits of the two's complement product::

   theta = (d_s * phi_t) mod 2^24

The sine and cosine come from a quarter-wave table and a first-order correction.
The table holds ``S[k] = floor(sin(pi k / 512) * 65536 + 0.5)`` for ``k`` = 0 to
256. With ``quad = theta[23:22]`` and ``alpha = theta[21:0]``::

   k     = (alpha + 2^13) >> 14                 (0 to 256)
   f     = alpha - (k << 14)                    (-2^13 to 2^13 - 1)
   beta  = round(f * 51472, 19)                 (51472 = floor(2 pi 2^13 + 0.5))
   sn    = S[k] + round(beta * S[256 - k], 18)
   cs    = S[256 - k] - round(beta * S[k], 18)

``beta`` is the residual angle in radians with 18 fraction bits, and ``sn`` and
``cs`` are the sine and cosine of ``alpha`` with 16 fraction bits. The quadrant
then gives ``cos(2 pi theta)`` and ``sin(2 pi theta)``:

.. list-table::
   :header-rows: 1

   * - ``quad``
     - cos
     - sin
   * - 0
     - ``cs``
     - ``sn``
   * - 1
     - ``-sn``
     - ``cs``
   * - 2
     - ``-cs``
     - ``-sn``
   * - 3
     - ``sn``
     - ``-cs``

The rotation is ``e = (er, ei) = (cos, -sin)``. Both parts lie between -65536 and
65536. The cube sample is::

   yr = sat(round(zr * er - zi * ei, 20), 16)
   yi = sat(round(zr * ei + zi * er, 20), 16)

The shift of 20 removes the 16 fraction bits of ``e`` and the 4 guard bits. When
``theta`` is zero, ``e`` is (65536, 0) and ``y`` is ``z`` rounded to 16 bits.

The same multiply, round and clamp block (``mrs_doppler_round``) forms this
product and the twiddle rotation of the FFT. Only the shift and the clamp width
differ, and both take five cycles.

Events
~~~~~~

A transform is one channel of one range bin. It has a saturation event when any
value of it is clamped, in any butterfly stage, twiddle rotation or the final
rounding to 16 bits. Each such transform is one ``doppler_overflow`` event for
the frame, however many values were clamped. A transform of the missing slot
(see below) never has one.

A tile read with at least one beat answered with an error is one
``tile_read_error`` event, and a Doppler-cube unit whose write is answered with
an error is one ``dc_write_error`` event. The BFP format adds format errors,
which are described with that format below.

Odd slot counts
~~~~~~~~~~~~~~~

Channels are processed in groups of two slots. When ``N_tx`` is odd, the last
group has no slot ``N_tx``, and its 16 channels are written to the cube as zero.
No tile is read for it.

NCI power
~~~~~~~~~

The power of cell (``r``, ``d``) is the exact sum over the active channels
``v`` = 0 to ``16 N_tx - 1`` of ``yr^2 + yi^2``, taken from the 16-bit cube
samples. It is below 2^39, so the 0xFFFF code below never occurs. The map entry
at address ``r * 128 + d`` is ``E(P)``:

Encoding ``E(P)``
   If ``P`` < 2048, then ``e`` = 0 and ``m`` = ``P``. Otherwise, with ``k`` the
   position of the leading one of ``P`` (``k`` >= 11), ``e`` = ``k - 10`` and
   ``m`` is bits ``k - 1`` down to ``k - 11`` of ``P``. The lower bits are
   truncated. A power of 2^42 or more is encoded as 0xFFFF.

Decoding ``D(x)``
   The decoded value is ``m`` when ``e`` = 0 and ``(2048 + m) << (e - 1)``
   otherwise.

The entry holds ``e`` in bits 15:11 and ``m`` in bits 10:0. Map entries of range
bins ``N_r`` and above are not written.

Throughput
~~~~~~~~~~

The stage transforms one channel of both range bins of a block every 64 cycles,
so a pass over a block and two slots takes 2,048 cycles, or 1,024 cycles per
tile. Each tile takes 512 read beats and gives 512 cube write beats. A memory
that carries reads and writes in one shared beat per cycle is therefore fully
busy at this rate, and one that takes a read beat and a write beat in the same
cycle is half busy.

The stage holds four tiles and two output halves. A half is busy from the first
transform of its pass until its last cell has been read for the cube writes,
so the writes of one pass must be done while the next pass is fed. To avoid
losing that race on a shared memory, tile requests are deferred while a fed pass
still waits for its cube writes, as long as both tiles of the next pass have
already been requested. The writes then have the memory to themselves and the
reads follow them.

The figures below are for a full-size frame (``N_tx`` = 12, ``N_l`` = 128,
``N_r`` = 256) with a read latency of 80 to 120 cycles. The steady-state rate
is the difference between this frame and one with ``N_r`` = 128, divided by
the difference in tiles. It leaves out the first tile load and the drain of the
last pass, about 1,900 cycles per frame.

.. list-table::
   :header-rows: 1

   * - Memory
     - Cycles per tile, whole frame
     - Cycles per tile, steady state
   * - one beat per cycle, shared by reads and writes
     - 1,025.2
     - 1,024.0
   * - one read beat and one write beat per cycle
     - 1,025.2
     - 1,024.0

You can measure both with ``make doppler-rate``.

BFP format
~~~~~~~~~~

The format is taken from ``CUBE_FORMAT.BFP`` in the context of the frame when
the stage starts, so frames of the two formats can follow each other.

In the BFP format a pass takes range block ``b`` and the slot group ``q``,
that is the tiles of pairs ``2q`` and ``2q + 1``. Each block of a tile is
decoded as given in the block floating point section into the 16-bit samples
``x[l]``, and everything from the window to the NCI power is the 16-bit
arithmetic above. Loops ``N_l`` and above are zero, a tile of a pair at or
past ``ceil(N_tx / 2)`` is not read and is zero, and transforms of slots at or
past ``N_tx`` are not run. A pass of four slots makes 128 transforms in 4,096
cycles, so the rate of 1,024 cycles per 4,096 samples is that of the 16-bit
format. The outputs ``y`` of the 16 receivers of slot ``t`` at cell
(``r``, ``d``) are encoded into one block, and the four blocks of group ``q``
are written as one unit, with zero blocks for slots at or past ``N_tx``. A
tile read error or a format error in a tile makes every sample of that tile
zero (both of its slots).

The tile buffer holds the blocks as they arrive. A BFP tile of 4 ``N_l`` beats
fills a tile slot as a 16-bit tile of 512 beats does, and a pass takes two
slots in both formats.

A pass runs its transforms slot by slot, and within a slot bin by bin. The two
lanes of the FFT carry receivers ``2m`` and ``2m + 1`` of one bin, so the
eight transforms of a slot and bin take 512 cycles and give all 16 receivers
of its 128 cells. These 16-bit outputs wait in a staging buffer of 16 receivers
by 128 Doppler bins until the encoder has taken them. The encoder takes eight
receivers per cycle and empties a staging buffer in 256 cycles, and two
staging buffers alternate. The NCI power is summed from the samples as the
encoder takes them.

The encoded blocks wait in one of 12 regions of 128 blocks (a slot and bin of
a pass each) until the last slot of the group has been encoded for that bin.
The stage then writes the 128 units of the bin, Doppler bin by Doppler bin, and
frees the regions. With 12 regions the writes of a pass can lag its transforms
by about two slots before the encoder has to wait, which lets the writes share
one beat per cycle with the tile reads. The staging buffers and the regions
use the macros that hold the output halves in the 16-bit format:

.. list-table:: Storage
   :header-rows: 1

   * - Buffer
     - 16-bit format
     - BFP format
     - Bits
   * - tile buffer
     - 4 tiles of 512 beats
     - 4 tiles of up to 512 beats
     - 524,288
   * - output buffer
     - 2 halves of 32 channels by 256 cells
     - 2 staging buffers and 12 regions
     - 524,288
   * - NCI accumulator
     - 256 cells
     - 256 cells
     - 9,984

A beat of a BFP tile read that is answered without an error and holds a block
with an exponent above 9 is a format error. A beat answered with an error is
not checked. A tile with a format error in any beat is one
``tile_read_error`` event and one ``tile_format_error`` event, and a tile with
both kinds of error is one event of each kind.

The figures below are measured as for the 16-bit format, in cycles per 4,096
samples, which is half a BFP tile. You can measure both with
``make doppler-rate-bfp``.

.. list-table::
   :header-rows: 1

   * - Memory
     - Cycles per 4,096 samples, whole frame
     - Cycles per 4,096 samples, steady state
   * - one beat per cycle, shared by reads and writes
     - 1,025.1
     - 1,024.0
   * - one read beat and one write beat per cycle
     - 1,025.0
     - 1,023.9
