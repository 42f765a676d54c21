Memory engine
-------------

The memory engine is the block's only AXI4 master. Each of its five clients
asks for logical transfers (a range-cube unit, a tile, a Doppler-cube unit, a
snapshot, a ring entry), and the engine makes the addresses from the bases of
the request's slot, cuts the transfer into bursts at 4 KB boundaries, and issues
the bursts through the AXI port guard. Read data and write responses come back
to the client that asked, by AXI ID. This section gives the rules that a client
sees at its port. The layouts and the AXI port itself are specified in
:doc:`interface`.

.. list-table:: Clients
   :header-rows: 1

   * - Client port
     - Request fields
     - Beats
     - Bursts
   * - ``rc_wr``
     - ``slot``, ``block``, ``tx``, ``loop``
     - 4
     - 1
   * - ``tile_rd``
     - ``slot``, ``block``, ``tx``
     - 512
     - 4 of 128 beats
   * - ``dc_wr``
     - ``slot``, ``range``, ``doppler``, ``group``
     - 4
     - 1
   * - ``snap_rd``
     - ``slot``, ``range``, ``doppler``
     - 24
     - 1, or 2 when the snapshot crosses a 4 KB boundary
   * - ``ring_wr``
     - ``entry``
     - 1
     - 1

In the BFP format the engine takes the layout, the tile length and the
snapshot length from the context of the request's ``slot`` (``CUBE_FORMAT``,
``N_LOOP`` and ``N_TX``), and the fields mean:

.. list-table:: Clients in the BFP format
   :header-rows: 1

   * - Client port
     - Request fields
     - Beats
     - Bursts
   * - ``rc_wr``
     - ``slot``, ``block``, ``tx`` (the slot pair ``p``), ``loop``
     - 4
     - 1
   * - ``tile_rd``
     - ``slot``, ``block``, ``tx`` (the slot pair ``p``)
     - ``4 N_l``
     - ``ceil(N_l / 32)``, of up to 128 beats, each inside one 4 KB page
   * - ``dc_wr``
     - ``slot``, ``range``, ``doppler``, ``group`` (the group ``q`` of four slots)
     - 4
     - 1
   * - ``snap_rd``
     - ``slot``, ``range``, ``doppler``
     - ``4 ceil(N_tx / 4)``
     - 1, or 2 when the snapshot crosses a 4 KB boundary

Every request also carries ``tag``, which comes back unchanged with each read
beat (``data_tag``) or with the write response (``rsp_tag``). The ring entry
address uses ``entry`` modulo ``2^RING_SIZE``.

Requests
~~~~~~~~

You present ``req_valid`` with ``req`` and hold both unchanged until
``req_ready`` is high. The engine takes one request per cycle from each client,
and ``req_ready`` is low while the engine is in reset. Ownership is checked
against the owners of the cycle in which the request is taken, and the format,
``N_LOOP`` and ``N_TX`` are read from the slot's context in that cycle too. A
context that changes later does not affect a transfer that was already taken,
so transfers of both formats can be in flight together, also within one
client.

A read client must present a request only when it has room for every beat of
the transfer, because read beats are never stalled.

A write client sends the beats of its transfers on the data channel, in request
order, with ``data_last`` on the last beat of each transfer. The request and
data channels are independent, so beats may be taken before or after their
request. Neither channel may wait for the other, to avoid a deadlock. The engine
holds up to 8 beats for ``rc_wr`` and ``dc_wr`` and 4 for ``ring_wr``, and it
issues a write address only when the whole burst is held.

Completions
~~~~~~~~~~~

Every transfer of a client completes in the order that its requests were taken.
Transfers of different clients are not ordered.

A read completes as ``data_valid`` beats, in address order, with
``data_last`` on the last beat of the transfer. In the 16-bit format that is
beat 512 of a tile and beat 24 of a snapshot, and in the BFP format beat
``4 N_l`` of a tile and beat ``4 ceil(N_tx / 4)`` of a snapshot. Beats can have
gaps between them, and the beats of different read clients can arrive in the
same cycle. ``data_error`` is set on each beat whose RRESP was SLVERR or DECERR.
Because a burst never leaves its 4 KB page, an error page marks every beat of
that burst, and for a split snapshot only the beats of the failing burst.

A write completes as one cycle of ``rsp_valid``, with ``rsp_error`` set when
BRESP was SLVERR or DECERR. There is no ready on either completion.

Timing
~~~~~~

The latencies below hold when no other client competes and the AXI port is
ready. A cycle count of n means n cycles after the cycle of the handshake named.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - read request taken
     - ARVALID of its first burst
     - 4
   * - write request taken
     - AWVALID, if the burst is held by then
     - 4
   * - last beat of a write burst taken
     - AWVALID, if the request was taken 2 cycles or more earlier
     - 2
   * - AWVALID
     - WVALID of the first beat
     - 1
   * - R beat accepted at the port
     - ``data_valid`` of that beat
     - 2
   * - B response accepted at the port
     - ``rsp_valid``
     - 2

Read and write bursts are arbitrated round robin, separately, among the clients
with a burst ready, and at most 32 read and 32 write bursts are in flight. The
engine takes one R beat and issues one W beat in every cycle, and back-to-back
write bursts follow each other on W without a gap.

Refused requests
~~~~~~~~~~~~~~~~

A request for a buffer that its client does not own is refused. It is not issued
on AXI, and ``evt.owner_refused`` is high in the cycle after the request is taken
(one cycle, also when several clients are refused together). The refused transfer still completes in its client's order,
once every earlier transfer of that client has completed:

* a refused read gives all its beats, as many as its format and geometry give
  an issued read, with data zero and ``data_error`` set, one per cycle;
* a refused write takes its beats from the data channel as usual, drops them,
  and gives a response with ``rsp_error`` set.

Later requests of the same client wait until the refused transfer has
completed.

Resets
~~~~~~

A reset of the engine drops every request and every beat that it holds, and no
completion of a transfer taken before the reset is delivered afterwards.
Requests are taken again from the first cycle after reset, and their bursts
wait in the engine while the port guard drains the transfers that were in flight
at the reset. WLAST on the port is formed by the guard from the burst lengths
that it keeps.
