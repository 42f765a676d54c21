Snapshot fetch and calibration
------------------------------

Snapshot fetch reads the detection list of the frame in order, fetches the
768-byte snapshot of each detection from the Doppler cube ``DC[s]`` of the
frame's slot, and hands 72 calibrated elements per detection to the beamformer,
to DML1 and to elevation DML. The channel map (table 3) and the calibration
table (table 4) are read from the set that the frame's ``TABLE_SET`` names.

Values below are integers. ``round(v, n)`` is ``(v + 2^(n-1)) >> n`` with an
arithmetic shift, and ``sat(v, n)`` clamps ``v`` to -2^(n-1) to 2^(n-1) - 1.

Snapshot
~~~~~~~~

The snapshot of detection (``r``, ``d``) holds the 192 channels of that cell.
Channel ``v`` is the 32-bit word at bytes ``4v`` to ``4v + 3``, with ``x_I`` in
bits 15:0 and ``x_Q`` in bits 31:16, each signed.

In the BFP format the snapshot is the 384 bytes at the cell, of which the
first ``ceil(N_tx / 4)`` groups of 128 bytes are read. Block ``t`` is decoded
into channels ``16 t`` to ``16 t + 15`` as the block floating point section
gives, and the channels of groups that were not read are zero.

In a DDM frame the snapshot passes through the demultiplexer of the next
section, and calibration takes its demultiplexed channels in place of the
snapshot's own.

In a TDM frame with velocity disambiguation on, the channel of each element
passes through the rotation of `Velocity disambiguation`_ between the landed
(decoded) snapshot and calibration. It rotates only the channels of a resolved
detection with ``k`` not zero and no read or format error. Every other channel
passes unchanged.

Calibrated element
~~~~~~~~~~~~~~~~~~

Element ``m`` (0 to 71) takes the channel ``v = map[m]`` named by word ``m`` of
the channel map. The calibration word of that channel, ``cal[v]``, holds ``c_I``
in bits 15:0 and ``c_Q`` in bits 31:16, each signed with 14 fraction bits. The
exact products are

``p_I = x_I * c_I - x_Q * c_Q``

``p_Q = x_I * c_Q + x_Q * c_I``

and the element is

``y_I = sat(round(p_I, 12), 20)``

``y_Q = sat(round(p_Q, 12), 20)``

so it carries 2 fraction bits (``mrs_pkg::CAL_FRAC``) in 20 bits
(``mrs_pkg::CAL_W``). Saturation is reached only when both the sample and the
coefficient are close to full scale, for example ``x`` = (-32768, -32768) with
``c`` = (-32768, 32767).

A channel map word above 191 names no channel, and its element is (0, 0).
Elements 0 to 63 form the azimuth row in array order and elements 64 to 71 the
elevation subarray, as table 3 lists them.

Read errors
~~~~~~~~~~~

When any beat of a snapshot read returns an error, or, in the BFP format, a
beat without an error holds a block whose exponent is above 9, every one of the 72 elements
of that detection is (0, 0) and carries ``read_error`` = 1. The detection still
produces its elements, its meta entry and a beamformer result, so the stage
completes as usual. One ``snap_read_error`` event is raised per failed
snapshot, whatever the number of failed beats. A snapshot with a format
error also raises one ``snap_format_error`` event and sets ``format_error`` in
its meta entry.

Streams
~~~~~~~

For every detection in list order the unit sends:

- the 72 elements (``mrs_elem_t``) in index order 0 to 71 on each of
  ``bf_elem``, ``dml_elem`` and ``el_elem``, with ``last`` on element 71 and
  the detection's ``read_error``, CFAR ``noise`` and DDM exponent ``ddm_exp``
  (0 in TDM) on every element,
- one ``mrs_meta_t`` with ``is_end`` = 0, the list entry (``mrs_det_t``), the
  ``read_error`` and ``format_error`` flags, the demultiplexer result ``ddm``
  (rotation, exponent, weak flag and full Doppler index, all zero in TDM), the
  list entry's velocity result ``vel`` as the list stream gave it, and
  ``total`` and ``drops`` zero.

The three element streams carry identical data. Each has its own 16-entry
buffer and its own ``ready``, and an element is issued only when every buffer
has room for it, counting the elements still in calibration. A consumer can
therefore run ahead of a stalled one by the depth of the buffer, and the
stalled stream loses nothing. Elevation DML gets all 72 elements, although it
uses only the elevation subarray, so that its stream stays in step with the
other two. After the last detection's elements have been taken by all three
consumers, the unit sends one ``mrs_meta_t`` end marker with ``is_end`` = 1,
``det`` zero, ``read_error`` and ``format_error`` = 0 and the ``total`` and
``drops`` and ``vel_no_map`` of the list's end marker. An aborted frame's list holds only the end
marker, so its meta stream is only that end marker.

Throughput
~~~~~~~~~~

The unit keeps up to 16 snapshot reads in flight and issues a read only when it
has reserved a landing slot for every beat of the snapshot. A slot holds the 24
beats of a 16-bit snapshot or the decoded channels of 12 BFP blocks. The format
and ``N_TX`` are taken from the context of the frame's slot when the angle stage
starts. BFP blocks are decoded as they arrive, so a BFP snapshot has landed two
cycles after its last beat. Calibration produces one element per cycle, so with
every consumer ready a detection takes 72 cycles once its snapshot has landed.
This sustains one detection every 256 cycles with memory latencies of 80 to 120
cycles in both formats. In a DDM frame the demultiplexer sits between the
landed snapshot and calibration and keeps the same rate. In a frame with
velocity disambiguation on, the rotation adds 9 cycles between the landed
snapshot and calibration at the same rate of one element per cycle. Frames with
the feature off keep the timing of a block without it.
