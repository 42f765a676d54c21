Injected-tone self-test
-----------------------

The tone generator makes the samples of an injected target, and ingest adds
them to the lines of every frame with the tone on, a generated frame or a
stream frame with ``TONE_CTRL.ADD`` set. The block then computes three
signatures of every frame and checks the frame's records at the tone cell.
Values are integers, and ``round(v, n)`` and saturation are as in the other
sections.

Settings
~~~~~~~~

The generator reads the frame's context, and the weights of the frame's table
set.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Source
     - Format
   * - ``A``
     - ``TONE_ALPHA``
     - 24 bits unsigned, turns per sample times 2^24
   * - ``B``
     - ``TONE_BETA``
     - 24 bits unsigned, turns per chirp times 2^24
   * - ``NB``
     - ``TONE_CTRL.NOISE``
     - noise bits per component, 0 to 16
   * - ``S0``
     - ``TONE_SEED``
     - 32 bits
   * - ``V[v]``
     - word ``v`` of table 10, ``v = 16 t + x`` for slot ``t`` and receiver ``x``
     - I in bits 15:0, Q in bits 31:16, signed 16 bits

Tone
~~~~

Sample ``n`` (0 to ``N_s - 1``) of the line of loop ``l``, slot ``t`` and
receiver ``x`` has the chirp index ``c = l N_tx + t`` and the phase::

   theta = (A * n + B * c) mod 2^24

The products are exact, so the phase never drifts over a frame. ``cos(2 pi
theta)`` and ``sin(2 pi theta)``, 18 bits with 16 fraction bits, come from the
quarter-wave table ``S`` and its first-order correction exactly as in the TDM
phase correction of the Doppler stage (``k``, ``f``, ``beta``, ``sn``, ``cs`` and
the quadrant table there). The tone is ``V[v] exp(j 2 pi theta)``::

   tr = sat(round(Vr * cos - Vi * sin, 16), 16)
   ti = sat(round(Vr * sin + Vi * cos, 16), 16)

With ``theta`` zero the tone equals ``V[v]``. A weight of magnitude above 32,767
can saturate at some phases.

Noise
~~~~~

The noise comes from a 32-bit shift register ``s``. One step is::

   b = s[31] ^ s[21] ^ s[1] ^ s[0]
   s = ((s << 1) | b) mod 2^32

which is the maximal-length polynomial x^32 + x^22 + x^2 + x + 1. The register
is loaded with ``S0`` before the first beat of every frame with the tone on.
Every beat of the frame then takes 64 steps whose output bits ``b_0`` to
``b_63`` are used in order: component ``j`` of the beat (0 for the I of its
first sample, 1 for that sample's Q, 2 and 3 for I and Q of its second sample)
takes ``w_j = sum of b_(16 j + i) 2^i`` for ``i`` = 0 to 15, and its noise is
the low ``NB`` bits of ``w_j`` as a signed ``NB``-bit value, from
``-2^(NB - 1)`` to ``2^(NB - 1) - 1``. With ``NB`` of 0 the noise is zero, and
the register still steps. A seed of 0 keeps the register at 0, so it gives no
noise.

Sum
~~~

Each component of a sample of a frame with the tone on becomes::

   y = sat(x + t + noise, 16)

where ``x`` is the stream sample (zero in a generated frame) and ``t`` the tone
component. ``y`` then enters the line buffer, so DC removal, the clip flags and
interference detection see it as a stream sample. Frames with the tone off
take ``y = x``.

Generated frame
~~~~~~~~~~~~~~~

A generated frame is the frame that a well-formed stream would send for the
frame's geometry: lines in the order loop, slot, receiver, each of ``N_s / 2``
beats with TLAST on the last, TUSER with the line's receiver, slot and loop and
the frame-start flag on the first beat only, and zero samples. The generator
gives at most one beat per cycle and is stalled by ingest like the stream.

Signatures
~~~~~~~~~~

A signature is the CRC-32 of Ethernet and zlib over a byte sequence: reflected
polynomial 0xEDB88320, register preset to 0xFFFFFFFF, bytes taken least
significant bit first, result complemented. A 256-bit beat gives bytes 0 to 31
in order, byte ``i`` being bits ``8 i + 7`` to ``8 i``, as AXI lays it out, so
the signature equals ``zlib.crc32`` over the beats written as little-endian
bytes. A signature over no beats is 0.

.. list-table::
   :header-rows: 1

   * - Signature
     - Beats, in order
   * - range cube
     - the data of every range-cube write of the frame, in the order of the frame's write requests, in either cube format
   * - Doppler cube
     - the data of every Doppler-cube write of the frame, in the order of its write requests, zero channels and zero blocks of an odd ``N_tx`` included
   * - records
     - every record of the frame as it is written to the ring, in ring order, with bits 28:0 (frame and seq) taken as zero; the summary is not included

The range-cube writes come chirp by chirp (loop, then slot, or slot pair in the
BFP format, whose unit is written after the odd slot's chirp), and within a
chirp range block by range block. The Doppler-cube writes come pass by pass
(range block, then slot group), and within a pass range bin ``2b`` and then
``2b + 1``, each with Doppler bins 0 to 127 in order.

A write is covered whether or not its response is an error, and whether or not
the memory engine refused it, and a record whether or not its ring write
fails. An aborted frame's signatures cover what it wrote before the abort. A
frame is aborted for these checks when its summary has flag 0 set.

Tone-cell check
~~~~~~~~~~~~~~~

With ``CHECK_CELL.ENABLE`` set, a record of the frame passes the check when all
of these hold:

- its range is ``CHECK_CELL.RANGE`` and its Doppler bin (FFT order) is
  ``CHECK_CELL.DOPPLER``;
- its flags have neither the snapshot read error (bit 1) nor the snapshot
  format error (bit 6);
- beam_snr is at least ``CHECK_ANGLE.SNR`` (unsigned, log2 units with 4 fraction
  bits);
- ``abs(az_index - CHECK_ANGLE.AZ)`` is at most ``CHECK_ANGLE.TOL``, taken as
  integers from 0 to 255 without wrapping.

The outcome of the frame is, in this order of precedence:

.. list-table::
   :header-rows: 1

   * - Code
     - Outcome
     - When
   * - 0
     - off
     - ``CHECK_CELL.ENABLE`` clear, or the tone off
   * - 3
     - not made, aborted
     - the frame was aborted
   * - 1
     - passed
     - a record passes
   * - 4
     - not made, dropped
     - CFAR detected the tone cell in its first pass and the overflow selection dropped it
   * - 2
     - failed
     - otherwise

Each enabled signature compare has the outcome 1 (passed) when the signature
equals its expected value, 2 (failed) otherwise, and 3 (not made) in an aborted
frame. A signature that is not enabled has outcome 0.

Wrap count of the tone
~~~~~~~~~~~~~~~~~~~~~~

In a frame with the tone on and velocity disambiguation on, the list entry at
range ``CHECK_CELL.RANGE`` and Doppler bin ``CHECK_CELL.DOPPLER`` gets the
result ``k = CHECK_CELL.K``, resolved 1, weak 0, without reading the kept map,
also when the map is not usable and when the check is not enabled. Every other
entry of a generated frame gets ``k = 0``, resolved 0, weak 0. Every other entry
of a stream frame is tested as the velocity section gives.
