Point-cloud writer
------------------

The writer turns the results of each detection into one ring entry, in list
order, and closes the frame with its summary. It works on one frame at a time,
from the start of the frame's angle stage until the write response of its
summary returns. The entry layouts are given in :doc:`interface`. This
section fixes what that document leaves to the design.

Records
~~~~~~~

For each detection the writer takes one meta entry from snapshot fetch, one
beamformer result, one DML1 result and one elevation DML result
(``mrs_dmle_res_t``), and also the next DML2 result when DML1 has
``requested`` set. All of them are taken in the same cycle. DML2 answers its
requests in order and elevation DML answers every detection in order, so no
tag is needed. The record is built as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - frame
     - frame number of the angle stage
   * - seq
     - 0 for the first record of the frame, then counting up
   * - range, doppler, cfar_snr, noise
     - from the meta entry
   * - count
     - 2 when ``requested`` and DML2 ``two`` are set and there is no read error, else 1
   * - az_index
     - ``index_a`` for a pair, else the DML1 ``index``
   * - az_frac
     - the DML1 ``frac`` for a single target whose argmax is not at the edge, else 0
   * - az_index2
     - ``index_b`` for a pair, else 0
   * - el_beam, el_frac, beam_snr
     - from the beamformer result
   * - flag 0, edge
     - the DML1 ``edge_hit`` of a record with count 1 and no read error
   * - flag 1, read error
     - ``read_error`` of the meta entry
   * - flag 2, requested
     - the DML1 ``requested``
   * - flag 3, capped
     - the DML1 ``capped``
   * - flag 4
     - range or Doppler overflow in the frame status of the frame's slot
   * - flag 5
     - tile read error in the frame status of the frame's slot
   * - flag 6, format error
     - ``format_error`` of the meta entry
   * - el_count, el_edge, el_index, el_dml_frac, el_index2
     - ``count``, ``edge_hit``, ``index``, ``frac`` and ``index2`` of the elevation DML result
   * - doppler_full
     - in a frame with ``vel`` in the context of the frame's slot, ``d_s + 128 k`` with ``d_s`` the signed Doppler bin and ``k`` the ``vel.k`` of the meta entry; otherwise the DDM result's ``doppler_full``
   * - vel_resolved, vel_weak
     - ``vel.resolved`` and ``vel.weak_rival`` of the meta entry in a frame with ``vel``, else 0

A record with a read error has az_index, az_frac, az_index2, el_beam, el_frac,
beam_snr and every elevation DML field set to zero, whatever the results hold.
Elevation DML already gives a zero result for such a detection, and for every
detection of a frame with ``DMLE_CTRL.ENABLE`` off, so those records carry the
same bits as in a block without the feature. A read error leaves doppler_full,
vel_resolved and vel_weak as they are, because they come from the detection
stage.

Summary
~~~~~~~

The end marker of the meta stream carries ``total`` and ``drops``. Every frame
ends with a marker, an aborted frame included, whose list is empty. Once the
marker has been taken, the writer waits until every record write of the frame
has its response, so that ``failed_writes`` is complete, and then writes the
summary. Its fields are counted over the frame's records.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - seq, records
     - number of records written for the frame
   * - total, drops
     - from the end marker
   * - failed_writes
     - record writes of the frame answered with an error; the summary's own error is not counted
   * - requests
     - records with ``requested`` set
   * - flag 0, aborted
     - the angle stage was started with ``aborted``, or the frame status shows an abort
   * - flags 1 to 4
     - tile read error, cube write error, range and Doppler overflow from the frame status
   * - flag 5, list overflow
     - ``drops`` is not zero
   * - flag 6, cap reached
     - a record of the frame has ``capped`` set
   * - flag 7, snapshot read error
     - ``read_errors`` is not zero
   * - flag 8, format error
     - the frame status of the frame's slot shows a tile format error, or a record of the frame has flag 6 set
   * - range_sat, doppler_sat
     - the saturating overflow counts of the frame status
   * - read_errors
     - records with a read error
   * - el_pairs
     - records with el_count 2
   * - flag 10, elevation DML
     - ``dmle`` of the context of the frame's slot
   * - flag 11, velocity disambiguation
     - ``vel`` of the context of the frame's slot
   * - flag 12, no kept map
     - ``vel_no_map`` of the end marker, in a frame with flag 11
   * - vel_resolved
     - records with vel_resolved set

Ring writes
~~~~~~~~~~~

Entries are issued in order at up to one per cycle, and the writer does not
wait for a response before the next write. Entry ``k`` of the running count is
issued only while ``k - RING_TAIL`` is below ``2^RING_SIZE``, with the tail
register as it reads in the cycle of the check. Its request carries the index
``k mod 2^RING_SIZE``, and bits 255:225 of its data beat are zero.

The writer takes each write response two cycles after its B handshake at the
AXI port, and the cycles in this section count from that cycle. ``RING_HEAD``
advances by one in the cycle of each write response, error or not. A response
with an error also raises ``ring_write_error`` in the next cycle. The ring-full
event (``STATUS.RING_FULL`` and ``IRQ_STATUS.RING_FULL``) is high in every cycle
after one in which an entry was ready and the ring had no room. With no entry
waiting the event is low, even when the ring is full.

The frame-done event and the angle stage's done pulse come in the cycle after
the summary's response, and ``IRQ_STATUS.FRAME_DONE`` reads 1 from the cycle
after that. The summary is written only after every record of the frame has
been composed, and so after every elevation DML result of the frame has been
taken. The done pulse therefore also marks the end of the frame in elevation
DML, which has no done output of its own.

Coalescing
~~~~~~~~~~

The writer counts record responses not yet covered by a RECORDS event, and
notes the cycle ``r`` of the oldest of them. Summary responses are not counted.
In each cycle ``c``, with the response of that cycle included, a RECORDS event
fires when

* the count is at least ``COAL_COUNT`` (0 is taken as 1), or
* the count before cycle ``c`` is not zero, ``COAL_TIMEOUT`` is not zero and
  ``c - r`` is at least ``COAL_TIMEOUT``.

The event clears the count, and so does a summary's response. The pulse on
``records_irq`` comes in cycle ``c + 1``, and ``IRQ_STATUS.RECORDS`` reads 1 from
cycle ``c + 2``, when ``RING_HEAD`` already counts every response the event
covers. Both settings are compared in every cycle, so a lower
``COAL_COUNT`` written while records are counted fires in the next cycle. An
event due in the cycle of a summary response is still raised.
