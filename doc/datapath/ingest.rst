Ingest
------

Ingest conditions each line on its own, after the whole line has arrived. The
input of a line is the ``N_s`` samples ``x[n] = (I[n], Q[n])``, ``n = 0`` to
``N_s - 1``, as they came on the stream. The output is ``N_s`` samples
``y[n]``, each 17 bits per component, which go to the range FFT in index order.
The extra bit holds a mean-free sample of a full-scale input, which can reach
nearly twice the rail.
Every step below works on I and Q separately with the same rule, unless it says
otherwise. All arithmetic before a saturation is exact.

The line settings come from the frame's context:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Register
     - Format
   * - ``R``
     - ``RECIP_NS``
     - unsigned, 16 bits
   * - ``E``
     - ``INTF_CTRL`` bit 0
     - interference mitigation enable
   * - ``T``
     - ``INTF_CTRL`` bits 11:8
     - taper length, 0 to 15 samples
   * - ``H``
     - ``INTF_THRESHOLD``
     - unsigned, 32 bits

Clip detection
~~~~~~~~~~~~~~

A line clips when any of its input samples has I or Q equal to -32768 or 32767.
The test uses the input samples, before DC removal. Every complete line that
clips sets the bit of its receiver in ``CLIP_FLAGS``. A line that is cut short
by an abort is never passed on and sets no flag.

DC removal
~~~~~~~~~~

The line sum and the mean are

.. code-block:: text

   S = sum of x[n] over n = 0 .. N_s - 1          (exact, 24 bits signed)
   m = (S * R + 2^15) >> 16                        (exact product, arithmetic shift)
   u[n] = saturate to 17 bits (x[n] - m)

The mean ``m`` is formed at full width and is not clamped. With ``R`` set to
``round(65536 / N_s)`` it lies within one of the true mean, and ``|x[n] - m|``
stays below 65,536 for every input, so ``u[n]`` is exact. Only a larger ``R``
can reach the saturation. You can turn DC removal off by writing 0 to
``RECIP_NS``, which gives ``m = 0``.

Interference mitigation
~~~~~~~~~~~~~~~~~~~~~~~

When ``E`` is 0, ``y[n] = u[n]``.

When ``E`` is 1, a sample is interference when its input power is above the
threshold:

.. code-block:: text

   P[n] = I[n]^2 + Q[n]^2                          (input sample, unsigned, 32 bits)
   n is in Z  when  P[n] > H

The test uses the input samples, like clip detection, so it does not depend on
the mean. Samples in ``Z`` are zeroed. A sample that is not in ``Z`` but lies
within ``T`` samples of one that is, inside the same line, is tapered. Its
distance is ``d[n] = min |n - z|`` over every ``z`` in ``Z``, so where two
zeroed runs are close, the nearer one sets the weight. The output is

.. code-block:: text

   y[n] = 0                                        n in Z
   y[n] = (u[n] * C[T][d[n]] + 2^15) >> 16         n not in Z, 1 <= d[n] <= T
   y[n] = u[n]                                     otherwise

The product is exact and the shift arithmetic. The result always fits in 17
bits, so there is no saturation. The taper constants are a raised cosine,

.. code-block:: text

   C[T][d] = round(65536 * (1 - cos(pi * d / (T + 1))) / 2),   1 <= d <= T

which rises from the zeroed run outwards and never reaches 65536. ``T = 0``
zeroes without a taper. The table below holds every value, ``d = 1`` first.

.. list-table:: Taper constants C[T][d]
   :header-rows: 1
   :widths: 6 94

   * - T
     - d = 1 .. T
   * - 1
     - 32768
   * - 2
     - 16384, 49152
   * - 3
     - 9598, 32768, 55938
   * - 4
     - 6258, 22642, 42894, 59278
   * - 5
     - 4390, 16384, 32768, 49152, 61146
   * - 6
     - 3245, 12337, 25476, 40060, 53199, 62291
   * - 7
     - 2494, 9598, 20228, 32768, 45308, 55938, 63042
   * - 8
     - 1976, 7666, 16384, 27078, 38458, 49152, 57870, 63560
   * - 9
     - 1604, 6258, 13507, 22642, 32768, 42894, 52029, 59278, 63932
   * - 10
     - 1327, 5202, 11310, 19156, 28105, 37431, 46380, 54226, 60334, 64209
   * - 11
     - 1117, 4390, 9598, 16384, 24287, 32768, 41249, 49152, 55938, 61146, 64419
   * - 12
     - 952, 3753, 8241, 14154, 21148, 28818, 36718, 44388, 51382, 57295, 61783, 64584
   * - 13
     - 822, 3245, 7149, 12337, 18550, 25476, 32768, 40060, 46986, 53199, 58387, 62291, 64714
   * - 14
     - 716, 2833, 6258, 10842, 16384, 22642, 29343, 36193, 42894, 49152, 54694, 59278, 62703, 64820
   * - 15
     - 630, 2494, 5522, 9598, 14563, 20228, 26375, 32768, 39161, 45308, 50973, 55938, 60014, 63042, 64906

The line mean still includes the zeroed samples, because it is taken before
interference is known.

Counters
~~~~~~~~

``CNT_INTERFERENCE`` grows by the size of ``Z`` for every line passed to the
range FFT, and only while ``E`` is 1. Tapered samples are not counted.
``CNT_LINES`` grows by one for every line passed to the range FFT, including
the complete lines of a frame that is aborted later.
