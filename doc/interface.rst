Motueka-RSP interface specification
===================================

Motueka-RSP takes the raw chirps of a 12-transmit, 16-receive TDM-MIMO front end
on an AXI4-Stream port, builds a range cube and a Doppler cube in external memory,
detects targets with CFAR and writes one record per detection into a descriptor
ring. Every detection gets a deterministic maximum-likelihood (DML) azimuth for
one or two targets over 256 steering vectors. You program the block through a
32-bit APB4 port and it raises one level interrupt.

This document describes what you see at the ports, in the registers and in
memory. The arithmetic of each unit, which the reference model reproduces bit for
bit, is given in :doc:`datapath`.

The block has one clock, ``clk``, with a target of 600 MHz. Every input is
sampled and every output changes on its rising edge.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - block reset, synchronous, active low
   * - ``axi_rst_n``
     - in
     - 1
     - reset of the AXI port guard and the block, synchronous, active low
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - sample stream handshake
   * - ``s_axis_tdata``
     - in
     - 64
     - two samples, sample 0 in bits 31:0; each sample holds I in its low and Q in its high 16 bits, two's complement
   * - ``s_axis_tuser``
     - in
     - 16
     - bits 3:0 receiver, 7:4 transmit slot, 14:8 chirp loop, 15 frame start
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a line
   * - ``m_axi_aw*``
     - out
     - 
     - ``awvalid``, ``awready`` (in), ``awid`` 4, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2
   * - ``m_axi_w*``
     - out
     - 
     - ``wvalid``, ``wready`` (in), ``wdata`` 256, ``wstrb`` 32, ``wlast``
   * - ``m_axi_b*``
     - in
     - 
     - ``bvalid``, ``bready`` (out), ``bid`` 4, ``bresp`` 2
   * - ``m_axi_ar*``
     - out
     - 
     - ``arvalid``, ``arready`` (in), ``arid`` 4, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2
   * - ``m_axi_r*``
     - in
     - 
     - ``rvalid``, ``rready`` (out), ``rid`` 4, ``rdata`` 256, ``rresp`` 2, ``rlast``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - byte address; bits 1:0 are ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - write and read data
   * - ``pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``pprot``
     - in
     - 3
     - protection; ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - transfer done, transfer refused
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

The AXI4 master only issues INCR bursts (``awburst``/``arburst`` = 1) of 32-byte
beats (``awsize``/``arsize`` = 5), with every strobe set, and no burst crosses a
4 KB boundary. Each of its five clients has its own ID:

.. list-table::
   :header-rows: 1

   * - ID
     - Client
     - Transfer
   * - 0
     - range FFT
     - range-cube unit write, 4 beats
   * - 1
     - Doppler
     - range-cube tile read, four bursts of 128 beats (16-bit format)
   * - 2
     - Doppler
     - Doppler-cube unit write, 4 beats
   * - 3
     - snapshot fetch
     - snapshot read, 24 beats (16-bit format), split in two bursts at a 4 KB boundary
   * - 4
     - point-cloud writer
     - ring entry write, 1 beat

The BFP format changes the lengths of tile and snapshot reads, as `Cube
format`_ lists. The master keeps at most 32 reads and 32 writes outstanding. It issues a write
address only when all beats of that burst are held in the block, and W beats
follow the order of the write addresses. ``rready`` and ``bready`` are high
whenever the block is out of reset, because every read is issued only after its
client has reserved room for the data. R beats of different IDs may be
interleaved. A response of SLVERR or DECERR is an error, and OKAY or EXOKAY is a
success.

Resets
------

Both resets are synchronous and active low. Hold each low for at least one
cycle. The block registers them before use. It enters reset in the cycle after
``rst_n`` or ``axi_rst_n`` is first sampled low, and it leaves reset in the cycle
after both are sampled high. Its control state is cleared at the end of every
cycle that it spends in reset. Table and buffer contents are undefined
afterwards.

The table below counts from cycle ``n``, the first cycle in which a reset input
is low, to cycle ``m``, the first cycle in which both are high again. The block
is in reset from cycle ``n + 1`` to cycle ``m``. The AXI outputs are described
with each reset further below.

.. list-table:: Ports around a reset
   :header-rows: 1
   :widths: 16 28 28 28

   * - Cycle
     - ``pready``, ``pslverr``, ``prdata``
     - ``s_axis_tready``
     - ``irq``
   * - ``n``
     - as outside reset
     - as outside reset
     - as outside reset
   * - ``n + 1``, first in reset
     - set by cycle ``n``
     - set by cycle ``n``
     - set by cycle ``n``
   * - ``n + 2`` to ``m``
     - low, low, zero
     - low
     - low
   * - ``m + 1``, first after reset
     - low, and a transfer in its first access cycle is decided
     - low
     - low
   * - ``m + 2``
     - as outside reset
     - high
     - as outside reset

A transfer that completes in cycle ``n + 1`` was decided in cycle ``n`` and took
effect before the reset, which then clears that effect with the rest of the
state. A transfer whose first access cycle falls in cycles ``n + 1`` to ``m``
waits and is decided in cycle ``m + 1`` on the reset register state (see
`Registers`_).

Stream beats that the block has accepted and not judged by the end of cycle
``n`` are lost, and so is a beat accepted in cycle ``n + 1``. After the reset the
block discards every stream beat, frame starts included, until the first
configuration commit. The first frame start after that commit begins frame 0.

``rst_n`` alone
   Clears all control state of the block except the AXI port guard.

   AXI transfers can be in flight when the block enters reset, because the
   interconnect is shared with the CPU cluster. The port guard keeps the AR, AW
   and W outputs in registers of its own. A request whose VALID is high when the
   block enters reset is held unchanged until it is accepted. The guard counts
   the outstanding reads, the outstanding writes and the W beats still owed. It
   completes owed W beats with ``wstrb`` zero and ``wdata`` zero and the correct
   ``wlast``, and it accepts and discards R and B responses. It holds back new
   requests from the block until every count is zero, also after the block has
   left reset.

``axi_rst_n`` alone
   Resets the port guard and everything that ``rst_n`` resets. The guard takes
   ``axi_rst_n`` as it comes, not through the register. In every cycle in which
   ``axi_rst_n`` is low, every AXI VALID output (``awvalid``, ``wvalid``,
   ``arvalid``) and every AXI READY output (``rready``, ``bready``) is low, and
   the guard's counts are cleared. The VALID outputs stay low until the block
   has left reset, and ``rready`` and ``bready`` are high again from cycle
   ``m + 1``. Assert ``axi_rst_n`` together with the reset of the interconnect,
   which drops all transfers in flight, so that no response is awaited
   afterwards.

Both together
   The same as ``axi_rst_n`` alone.

Sample stream and frame geometry
--------------------------------

A frame is sent as lines. Each line holds the ``N_s`` samples of one chirp of one
receiver and arrives as ``N_s / 2`` beats, with TLAST on the last beat. Lines come
in the order chirp loop ``l`` = 0 to ``N_l - 1``, then transmit slot ``t`` = 0 to
``N_tx - 1``, then receiver 0 to 15. Every beat of a line carries that line's
receiver, slot and loop in TUSER. The first beat of a frame, and no other beat,
has the frame-start flag.

.. list-table:: Geometry limits
   :header-rows: 1

   * - Symbol
     - Register
     - Range
   * - ``N_tx``
     - ``N_TX``
     - 1 to 12
   * - ``N_l``
     - ``N_LOOP``
     - 1 to 128
   * - ``N_s``
     - ``N_SAMP``
     - even, 2 to 256
   * - ``N_r``
     - ``N_RANGE``
     - even, 2 to 256

The range FFT always has 256 points, and samples ``N_s`` to 255 are zero. Only
range bins 0 to ``N_r - 1`` are kept. The Doppler FFT always has 128 points, and
loops ``N_l`` to 127 are zero.

The block takes beats into an input buffer of two beats and judges each beat
as it leaves the buffer, at the earliest in the cycle after it was accepted.
``s_axis_tready`` is high in every cycle in which the buffer holds fewer than two
beats, except in reset, the first cycle after it and while a generated
self-test frame takes the input (see `Injected-tone self-test`_), so a source
that is not held back can send one beat per cycle. The rules of this section and of
`Configuration`_ apply to a beat in the cycle in which it is judged.

A frame starts when ingest judges a beat with the frame-start flag and the frame
is admitted (see `Sequencing`_). Until it is admitted, the frame start waits at
the head of the input buffer, and ``CNT_STALL`` counts every such cycle. The
buffer still accepts the beat that follows the frame start and is then full, so
``s_axis_tready`` stays low until the frame start leaves the buffer after its
admission. Outside a frame, beats without the frame-start flag are discarded and
counted in ``CNT_DISCARD``.

.. list-table:: Line violations
   :header-rows: 1

   * - Case
     - Outcome
   * - TUSER receiver, slot or loop differs from the expected line on any beat
     - abort
   * - TLAST before beat ``N_s / 2`` of a line (short line)
     - abort, on the beat with TLAST
   * - no TLAST on beat ``N_s / 2`` (long line)
     - abort, on that beat
   * - frame-start flag on any beat but the first of a frame
     - the current frame is aborted, and the flagged beat starts a new frame
   * - a frame's first beat without the frame-start flag
     - the frame's beats are discarded and counted, and no frame number is used

An abort ends the frame: the offending beat and every beat up to the next frame
start are discarded and counted in ``CNT_DISCARD``. ``CNT_ABORTS`` counts the
abort, ``ERR_STATUS.LINE`` and ``IRQ_STATUS.ABORT`` are set, and the frame keeps
its number and slot. It passes through the later stages without work and gets a
summary with the aborted flag and no records.

Sample conditioning
-------------------

Each line is held whole before it enters the range FFT. Ingest subtracts the
line's mean from every sample (DC removal), flags receivers that clip and, when
enabled, zeroes interference. A sample clips when its I or Q is -32768 or 32767.
Clipping sets the receiver's bit in ``CLIP_FLAGS``. The exact arithmetic is in
:doc:`datapath`.

A line leaves ingest at one sample per cycle, and the range FFT takes one
sample every cycle, so a held line never waits on the FFT while its output side
is free.

Configuration
-------------

The registers that describe a frame form the pending set at 0x100 to 0x17C
and 0x1C0 to 0x1DC.
Writing 1 to ``CTRL.COMMIT`` arms the pending set, and the next admitted frame
takes it as the active set. At every frame admission the active set is copied
into the context of the frame's slot, so a configuration that you commit once
holds for every later frame. Every stage reads the context of the frame it is
working on.

From a commit until the admission that takes the armed set, ``STATUS.ARMED`` is
1 and every write to the pending set gets PSLVERR and has no effect. Reads are
always allowed. A commit is refused with PSLVERR, and nothing is armed, when the
pending geometry breaks the limits above, or breaks a limit of the MIMO mode,
elevation DML, velocity disambiguation or self-test sections below. A commit while ``STATUS.ARMED`` is 1
is accepted and changes nothing.

A frame start that waits for its slot (see `Sequencing`_) is admitted only
when its slot is released, while it still waits at the head of the input
buffer, so a commit decided before that admission arms the set for that
frame. This is how a change of mode or format meets a frame that
is already waiting.

A commit or a pending-set write that is decided in the cycle of a frame
admission (see `Registers`_) is judged on the state before that admission. So a
write decided in that cycle gets PSLVERR if the set was armed, and a commit
decided in that cycle arms the set for the following admission.

Tables
------

Tables are written through ``TBL_SEL``, ``TBL_INDEX`` and ``TBL_DATA``. Each write
to ``TBL_DATA`` writes one word at ``TBL_INDEX`` of the selected table and then
increments ``TBL_INDEX``. Bytes whose ``PSTRB`` bit is low are written as zero.
``TBL_DATA`` reads as zero, and tables cannot be read back. A write with
``TBL_INDEX`` beyond the table's last word, or with a table ID of 9 or 11 to
15, gets PSLVERR.

.. list-table::
   :header-rows: 1

   * - ID
     - Table
     - Words
     - Sets
     - Word format
   * - 0
     - range window
     - 256
     - 2
     - bits 15:0, unsigned, window value w / 65536
   * - 1
     - Doppler window
     - 128
     - 2
     - bits 15:0, unsigned, window value w / 65536
   * - 2
     - TDM phase step
     - 12
     - 2
     - bits 23:0, unsigned, phase step of slot ``t`` in turns times 2^24
   * - 3
     - channel map
     - 72
     - 2
     - bits 7:0, channel 0 to 191; words 0 to 63 form the azimuth row, 64 to 71 the elevation subarray
   * - 4
     - calibration
     - 192
     - 2
     - coefficient of channel ``v``: I in bits 15:0, Q in bits 31:16, each signed with 14 fraction bits
   * - 5
     - CORDIC direction
     - 8,192
     - 1
     - see :doc:`datapath`
   * - 6
     - pair cross terms
     - 65,536
     - 1
     - see :doc:`datapath`
   * - 7
     - elevation CORDIC direction
     - 1,024
     - 1
     - see :doc:`datapath`
   * - 8
     - elevation pair cross terms
     - 4,096
     - 1
     - see :doc:`datapath`
   * - 10
     - tone weights
     - 192
     - 2
     - weight of channel ``v``: I in bits 15:0, Q in bits 31:16, each signed 16 bits

The small tables (IDs 0 to 4 and 10) have two sets, and ``TBL_SEL.SET`` picks the one
you write. Each frame's configuration names its set in ``TABLE_SET``. A set is in
use from the admission of a frame that names it until that frame's angle stage
is done. A ``TBL_DATA`` write to a set in use gets PSLVERR and has no effect.
To change tables, load the idle set and then commit a configuration that names
it.

The large tables (IDs 5 to 8) have one copy. Set ``CTRL.ANGLE_HOLD`` to stop new
angle stages from starting, wait for ``STATUS.ANGLE_BUSY`` to read 0, and then
write them. A ``TBL_DATA`` write to a large table while ``ANGLE_HOLD`` is 0 or an
angle stage runs gets PSLVERR and has no effect. A write to ``CTRL`` that sets
``ANGLE_HOLD`` and is decided in the cycle in which an angle stage starts does
not stop that stage.

Sequencing
----------

Frame ``n`` uses slot ``s = n mod 2`` for its range cube ``RC[s]``, its Doppler
cube ``DC[s]`` and its context. A frame passes through four stages, each of which
works on one frame at a time.

.. list-table::
   :header-rows: 1

   * - Stage
     - Starts for frame n when
     - Done when
   * - acquisition
     - a frame start is seen, a configuration has been committed since reset, and every stage of frame n - 2 is done
     - the frame's last line has been written and its write responses have returned, or the frame is aborted
   * - Doppler
     - acquisition of n and Doppler of n - 1 are done, detection of n - 1 is done (NCI map free), angle of n - 2 is done (``DC[s]`` free)
     - every Doppler-cube write of the frame has its response and the NCI map is written
   * - detection
     - Doppler of n and detection of n - 1 are done, angle of n - 1 is done (list free)
     - the detection list is final and, with velocity disambiguation on, both of its passes are done
   * - angle
     - detection of n and angle of n - 1 are done, and ``ANGLE_HOLD`` is 0
     - the summary's write response has returned

A generated self-test frame (see `Injected-tone self-test`_) is admitted by
the same rules, without a frame start from the stream. At most two frames are
in flight. A frame aborted in acquisition passes through
the other stages without reading or writing memory. The engine tracks the owner
of each cube buffer: ``RC[s]`` belongs to ingest from admission and to Doppler
from Doppler start until Doppler is done, and ``DC[s]`` belongs to Doppler from
Doppler start and to the angle stage from its start until it is done. A memory
request for a buffer that its client does not own is refused. It is not issued
on AXI, it completes with an error (read data zero), and ``ERR_STATUS.OWNER`` is
set.

Memory layouts
--------------

This section gives the 16-bit format. The BFP format is given in `Cube
format`_. A cube sample is 4 bytes, I in the lower and Q in the upper 16 bits, two's
complement, little endian. Cube bases are 4 KB aligned, and each cube takes
25,165,824 bytes whatever the geometry, because the layouts use full-size
strides. Bytes of a cube that the geometry does not reach are not written.

Range cube ``RC[s]`` at ``RC_BASE[s]``
   Range block ``b`` holds range bins ``2b`` and ``2b + 1``. The 128-byte unit of
   block ``b``, slot ``t`` and loop ``l`` sits at byte offset
   ``((b * 12 + t) * 128 + l) * 128``, and sample (receiver ``x``, bin ``r``) sits
   at byte ``(x * 2 + r mod 2) * 4`` of its unit. The 128 loops of one
   (``b``, ``t``) form a 16 KB tile. Units are written for ``b`` < ``N_r / 2``,
   ``t`` < ``N_tx`` and ``l`` < ``N_l``.

Doppler cube ``DC[s]`` at ``DC_BASE[s]``
   Sample (range ``r``, Doppler bin ``d``, channel ``v``) sits at byte offset
   ``((r * 128 + d) * 192 + v) * 4``, with ``v = 16 t + x`` for slot ``t`` and
   receiver ``x``. A snapshot, the 192 channels of one cell, is 768 contiguous
   bytes. Doppler bins are in FFT order: bin ``d`` stands for ``d`` when ``d`` <
   64 and for ``d - 128`` otherwise. The cube is written in 128-byte units of 32
   channels (group ``g`` holds slots ``2g`` and ``2g + 1``) for ``r`` < ``N_r``,
   every ``d`` and ``g`` < ``ceil(N_tx / 2)``. When ``N_tx`` is odd the last
   group's upper 16 channels are written as zero.

Descriptor ring at ``RING_BASE``
   ``2^RING_SIZE`` entries of 32 bytes. Entry ``k`` of the block's running entry
   count sits at ``RING_BASE + (k mod 2^RING_SIZE) * 32``.

Cube format
-----------

Each frame stores both of its cubes in one of two formats, chosen by
``CUBE_FORMAT.BFP`` in its configuration. The 16-bit format (``BFP`` = 0, the
reset value) is the one described above. The block-floating-point (BFP) format
(``BFP`` = 1) stores a cube in half the space and halves its memory traffic.
The format is part of the frame's context, so two frames in flight can use
different formats, and every transfer follows the format of the frame whose
buffer it addresses. The bases and the 25,165,824-byte buffers stay as they
are, and a BFP cube uses the first half of its buffer.

Block
~~~~~

A BFP block holds the 16 receivers of one transmit slot at one cell, with one
scale, in one 32-byte beat. The cell is (range bin, chirp loop) in the range
cube and (range bin, Doppler bin) in the Doppler cube.

.. list-table:: BFP block
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - e
     - exponent, 0 to 9
   * - 6:4
     - f
     - fraction of the scale, 0 to 7
   * - 31:7
     - reserved
     - written as zero, ignored on read
   * - 32 + 14x + 6 : 32 + 14x
     - m_I[x]
     - I mantissa of receiver ``x``, signed
   * - 32 + 14x + 13 : 32 + 14x + 7
     - m_Q[x]
     - Q mantissa of receiver ``x``, signed

The step of a block is ``(8 + f) * 2^(e - 3)``, from 1 (``e`` = 0, ``f`` = 0) to
960 (``e`` = 9, ``f`` = 7). A component decodes as
``sat16((m * (8 + f) * 2^e + 4) >> 3)``, which is ``m`` times the step rounded
to an integer and saturated to 16 bits. A block whose exponent is above 9 is a
format error and decodes as zeros. A zero block (all 256 bits zero) decodes as
zeros. The encoder, its rounding and the error bounds are given in
:doc:`datapath`.

Layouts
~~~~~~~

Range cube ``RC[s]`` in BFP
   A unit is range block ``b`` (bins ``2b`` and ``2b + 1``) of the slot pair
   ``p`` (slots ``2p`` and ``2p + 1``) at loop ``l``. It holds four blocks in
   128 bytes at byte offset ``((b * 6 + p) * 128 + l) * 128``, and beat ``j``
   of the unit is the block of slot ``2p + (j >> 1)`` and bin ``2b + (j & 1)``.
   The 128 loops of one (``b``, ``p``) form a 16 KB tile. Units are written for
   ``b`` < ``N_r / 2``, ``p`` < ``ceil(N_tx / 2)`` and ``l`` < ``N_l``. When
   ``N_tx`` is odd, the blocks of slot ``N_tx`` in the last pair are written as
   zero blocks.

Doppler cube ``DC[s]`` in BFP
   A group is slots ``4q`` to ``4q + 3``. At cell (range ``r``, Doppler bin
   ``d``) the four blocks of group ``q`` form one 128-byte unit at byte offset
   ``(r * 128 + d) * 384 + q * 128``, and beat ``j`` of the unit is the block
   of slot ``4q + j``. A snapshot is the 384 contiguous bytes at
   ``(r * 128 + d) * 384``, and block ``t`` of it is slot ``t``. Doppler bins
   are in FFT order as in the 16-bit format. Units are written for ``r`` <
   ``N_r``, every ``d`` and ``q`` < ``ceil(N_tx / 4)``. Blocks of slots at or
   past ``N_tx`` inside a written group are written as zero blocks.

Reads and format errors
~~~~~~~~~~~~~~~~~~~~~~~

Only blocks that the frame wrote are read. Every other block is taken as zero
without a read.

.. list-table:: BFP transfers
   :header-rows: 1

   * - Transfer
     - Beats
     - Bursts
   * - range-cube unit write
     - 4
     - 1
   * - tile read, pair ``p`` < ``ceil(N_tx / 2)``
     - ``4 N_l``
     - ``ceil(N_l / 32)``, each inside one 4 KB page
   * - Doppler-cube unit write, group ``q`` < ``ceil(N_tx / 4)``
     - 4
     - 1
   * - snapshot read
     - ``4 ceil(N_tx / 4)`` (4, 8 or 12)
     - 1, or 2 when it crosses a 4 KB boundary

The exponent of every block read is checked, except in a beat answered with an
error. A tile read with a block whose exponent is above 9 is a tile read error:
every sample of both slots of that tile is used as zero, ``ERR_STATUS.TILE_READ``
is set and the summary's tile read error flag is set, as for an error response.
A snapshot read with such a block is a snapshot read error: the record is
flagged and its angles are zero, ``ERR_STATUS.SNAP_READ`` is set and
``CNT_SNAP_ERRORS`` counts it. In both cases ``ERR_STATUS.FORMAT`` is set and
``CNT_FORMAT_ERRORS`` counts the transfer once, however many of its blocks
were bad. A snapshot format error also sets record flag 6, and any format
error of the frame sets summary flag 8.

For a full-size frame (``N_tx`` = 12, ``N_l`` = 128, ``N_r`` = 256) the BFP
format halves every cube transfer:

.. list-table:: Cube traffic of a full-size frame, in 32-byte beats
   :header-rows: 1

   * - Transfer
     - 16-bit
     - BFP
   * - range-cube writes
     - 786,432
     - 393,216
   * - tile reads
     - 786,432
     - 393,216
   * - Doppler-cube writes
     - 786,432
     - 393,216
   * - snapshot reads, per detection
     - 24
     - 12

MIMO mode
---------

Each frame is sent in one of two MIMO modes, chosen by ``MIMO_MODE.DDM`` in its
configuration. In TDM-MIMO (``DDM`` = 0, the reset value) one transmitter is on
in each chirp, as the sections above describe. In Doppler-division MIMO (DDM,
``DDM`` = 1) every transmitter is on in every chirp, and the front end gives
transmitter ``t`` the phase code ``exp(j 2 pi c t / M)`` on chirp ``c``, where
``M`` is the number of Doppler sub-bands. Transmitter ``t`` occupies sub-band
``t``, and the sub-bands ``N_ddm`` to ``M - 1`` carry no transmitter. The mode
is part of the frame's context like the cube format, so frames of both modes
and both formats can be in flight together. TDM frames are not affected by
anything in this section, and their records keep the DDM fields at zero.

Geometry and stream
~~~~~~~~~~~~~~~~~~~

A DDM frame is streamed and stored as a TDM frame of ``M`` slots. Write ``M``
to ``N_TX`` and the number of transmitters ``N_ddm`` to ``N_DDM``. Chirp ``c``
is sent as loop ``c / M`` (integer part) and slot ``c mod M``, so the line order,
both cube layouts and both cube formats are those of a TDM frame with
``N_tx = M``, and ``N_LOOP`` counts chirps in groups of ``M``.

.. list-table:: DDM geometry limits
   :header-rows: 1

   * - Symbol
     - Register
     - Range
   * - ``M``
     - ``N_TX``
     - 2 to 12
   * - ``N_ddm``
     - ``N_DDM``
     - 1 to ``M - 1``

A commit with ``MIMO_MODE.DDM`` = 1 and a geometry outside these limits is
refused like any bad geometry. ``N_DDM`` is not checked in a TDM commit.

Tables for a DDM frame
~~~~~~~~~~~~~~~~~~~~~~

Load the phase-step table (table 2) with ``round(2^24 p / (128 M))`` for slot
``p`` = 0 to ``M - 1``, which is the TDM formula with ``M`` slots. The Doppler
stage then leaves, for every receiver ``x``, range bin ``r`` and Doppler bin
``d``, the corrected outputs ``Y_p`` of the ``M`` slots, and the last radix-``M``
step of a ``128 M``-point Doppler transform over all chirps is done per
detection by the demultiplexer in snapshot fetch:

``X_x(q) = sum over p of Y_p exp(-j 2 pi p q / M)``, for sub-band ``q`` = 0 to ``M - 1``.

The NCI map sums the power of all ``16 M`` channels of a cell, which is the
power of all ``M`` sub-bands folded onto one 128-bin spectrum, so CFAR works on
the folded map, and every copy of a target lands in the same cell.

The demultiplexer picks the rotation ``q0``, the sub-band of transmitter 0, as
the one whose empty sub-bands hold the least power. It hands on the channels of
a TDM-like snapshot of ``N_ddm`` transmitters: channel ``v = 16 t + x`` for
``t`` < ``N_ddm`` is ``X_x((q0 + t) mod M)``, and channels from ``16 N_ddm`` up
are zero. Program the channel map (table 3) and the calibration table (table 4)
for this array of ``16 N_ddm`` channels, exactly as for a TDM array of
``N_ddm`` transmit slots.

The demultiplexed channels are scaled per detection by the exponent ``e``
(``X`` times ``2^-e``, see :doc:`datapath`), and the block takes ``e`` into
account wherever it compares a row with the CFAR noise estimate. Each
demultiplexed channel carries the noise of ``M`` slot channels, so the CFAR
estimate ``N`` of a DDM cell holds the per-channel noise 16 times, against
``16 N_tx`` times in TDM. Program ``DML_TAU_NOISE`` of a DDM frame with 16
channels in the formula of :doc:`datapath` (4,100 where a TDM frame of 12
slots uses 342).

Record fields
~~~~~~~~~~~~~

A DDM record carries, next to the folded Doppler bin ``d``, the full Doppler
index ``d_s + 128 q0`` in ``128 M`` bins, with ``d_s`` the signed folded bin
(``d`` for ``d`` < 64 and ``d - 128`` otherwise), wrapped to the signed range
``-64 M`` to ``64 M - 1``. It also carries ``q0``, the exponent ``e``, and
record flag 7, which marks a weak rotation: the empty-band power of the
second-best rotation is within the factor ``DDM_WEAK`` of the best. The frame
summary of a DDM frame has flag 9 set.

A DDM record whose snapshot read failed, or whose BFP snapshot had a format
error, is flagged and zeroed as in TDM. Its rotation and exponent are 0, flag 7
is 0, and its full Doppler index is ``d_s``.

Elevation DML
-------------

A frame's configuration can switch on a deterministic maximum-likelihood
estimate of the elevation of one or two targets on every detection, next to
the coarse elevation of the beamformer (``el_beam`` and ``el_frac``). It
separates what azimuth cannot: two reflectors at one range, Doppler and
azimuth, such as a car under a bridge or a target and its mirror image off the
road. ``DMLE_CTRL.ENABLE`` selects it, and it is part of the frame's context,
so frames with it on and off can be in flight together, in either MIMO mode
and either cube format. A frame with it off gives records and a summary
identical to those of a block without the feature.

The estimate works on the elevation subarray, words 64 to 71 of the channel
map (table 3). Write the number of populated elements ``L`` to
``DMLE_CTRL.LEN`` and map them to words 64 to ``63 + L``. Words past them are
not used. The subarray is meant to be a column of virtual channels at one
horizontal position, at any vertical spacing. Load table 7 with the direction
words of 64 elevation steering vectors of that column, and table 8 with the
cross terms of their pairs for the same ``L``, as :doc:`datapath` gives them. A
change of ``L`` therefore comes with a new table 8, loaded under
``ANGLE_HOLD`` like the other large tables. A commit with ``ENABLE`` set and
``LEN`` outside 3 to 8 is refused like a bad geometry. ``LEN`` is not checked
when ``ENABLE`` is 0.

Every detection of such a frame gets a single-target estimate with an
interpolated vector index, and a two-target estimate whose pair is reported
when the residual tests and the decision of :doc:`datapath` find two targets.
The record's fields el_count, el_edge, el_index, el_dml_frac and el_index2 hold
the result, and the summary counts the records with two elevation targets and
sets flag 10. The elevation estimate belongs to the detection's cell. A record
with two azimuth targets and two elevation targets does not pair them, which
is left to software. A record whose snapshot read failed, or whose BFP
snapshot had a format error, has every elevation field zero.

Velocity disambiguation
-----------------------

In a TDM frame of ``N_tx`` slots the Doppler spectrum repeats every 128 bins,
so a fast target is seen at its bin modulo 128. The number of wraps ``k`` also
shifts the phase of every transmit slot, because the Doppler stage corrects slot
``t`` with the wrapped bin ``d_s``, and the azimuth then moves. A frame's
configuration can switch on velocity disambiguation across interleaved frames.
You alternate the chirp-loop period between frames (A, B, A, B), and the block
tests every detection of a frame against the NCI map of the frame before it,
finds ``k``, reports the unwrapped Doppler index ``D = d_s + 128 k`` and corrects
the snapshot before any angle is estimated.

``VEL_CTRL.ENABLE`` selects the feature. It is part of the frame's context like
the other modes, so frames with it on and off can be in flight together, in
either cube format. A frame with it off gives records and a summary identical
to those of a block without the feature. It is a TDM feature, because a DDM
frame resolves Doppler over its ``128 M`` bins already, so a commit with both
``VEL_CTRL.ENABLE`` and ``MIMO_MODE.DDM`` set is refused.

Kept map
~~~~~~~~

The block keeps one dilated copy of an NCI map on chip: each entry is the
largest entry of the 3 x 3 cells around it, with the Doppler bins wrapping and
rows past the range edges left out, as :doc:`datapath` gives it. The copy is
tagged with the stream frame count of the frame it came from and that frame's
``N_r``. The stream frame count of a frame from the stream is the number of
frames taken from the stream since reset before it, aborted ones included,
modulo 2^16. Generated self-test frames are not counted, so without them the
count equals the frame number.

The detection stage of a frame with the feature on runs two more passes after
its list is final, after any overflow passes. The disambiguation pass tests
every list entry against the kept map. The dilation pass then writes the
frame's own map into the kept map, which from then on holds this frame. The
detection stage is done only after both passes.

A stream frame with count ``n`` can use the kept map only when the map came
from the stream frame just before it (count ``n - 1``). The map is not usable
after a reset (either reset input), after an aborted frame, after a stream frame
with the feature off (a DDM frame included), and in the first frame of a
sequence. A generated frame in between changes nothing, because it neither
reads nor writes the kept map. In such a frame every
detection is unresolved, the dilation pass still runs, so the next frame can
use its map, and the summary has flag 12 set.

Hypotheses
~~~~~~~~~~

For a detection at range bin ``r`` and signed Doppler bin ``d_s`` of frame
``n``, the block tests every wrap count ``k`` from ``-K`` to ``K``, with ``K``
from ``VEL_CTRL.K`` (1 to 15). Hypothesis ``k`` puts the target at the unwrapped
bin ``D = d_s + 128 k``, and in frame ``n - 1`` at Doppler bin
``d' = round(rho D) mod 128`` and range bin ``r' = r - round(mu D)``, with

- ``rho``, the chirp-loop period of frame ``n - 1`` over that of frame ``n``
  (0.5 up to 2, unsigned, 14 fraction bits);
- ``mu``, the range migration in range bins per unwrapped Doppler bin of frame
  ``n`` over the time from frame ``n - 1`` to frame ``n`` (signed, 16 fraction
  bits). Its sign follows the Doppler sign convention of the front end:
  choose it so that ``r - mu D`` is the target's range bin in frame ``n - 1``.

Interleaved frames swap their periods every frame, so you program one
(``rho``, ``mu``) pair for even and one for odd stream frame counts
(``VEL_RHO_EVEN``, ``VEL_MU_EVEN``, ``VEL_RHO_ODD`` and ``VEL_MU_ODD``). The pair
of a frame is the one of its count's parity. A configuration written once then
serves the whole sequence, and an aborted frame, which is counted, cannot put
the pairs out of step. Neither can a generated frame, which is not counted.

The value ``P(k)`` read for a hypothesis is the kept-map entry at
(``r'``, ``d'``), or zero when ``r'`` is outside the kept frame's range bins. A
hypothesis is a candidate when ``P(k)`` exceeds the detection's own CFAR noise
estimate by more than ``VEL_CAND``. Its score is the distance of ``P(k)`` plus
the gain ``VEL_GAIN`` from the detection's own map entry. All three are values
of the map format compared as integers, so a step of 2,048 is close to a factor
of two in power (about 3 dB). The best candidate has the smallest score, with
ties to the smallest ``|k|`` and then to the negative ``k``.

The candidate test relies on the CFAR noise estimate of the detection being
near the noise floor. With few chirp loops (``N_l`` of 16, say) a CA window whose
Doppler training cells lie in the target's own main lobe gives an estimate a few
dB under the peak, and sidelobes of the kept map then pass as candidates. Use
the OS mode or wider Doppler guard cells in such frames.

The detection is resolved when there is a candidate and no other candidate's
score is within ``VEL_WEAK`` of the best. When another candidate is that close,
which includes two hypotheses that read the same kept-map cell, the detection
is weak and unresolved. An unresolved detection has ``k = 0`` and its snapshot
is not rotated, so a poorly chosen ``rho`` or a crowded range bin costs
resolution, never a wrong correction. :doc:`datapath` gives the arithmetic bit
for bit.

Choosing rho, mu and K
~~~~~~~~~~~~~~~~~~~~~~

Two hypotheses ``n`` apart (``n`` from 1 to ``2K``) read kept-map cells about
``128 rho n`` Doppler bins and ``128 mu n`` range bins apart. They can read the
same cell, and then every target they reach comes out weak. Choose ``rho``,
``mu`` and ``K`` so that for every ``n`` from 1 to ``2K`` at least one of these
holds, for both the even and the odd pair:

- the alias distance ``a(n)``, the distance of ``128 rho n`` from the nearest
  multiple of 128, is at least 3 bins;
- the range offset ``b(n) = 128 |mu| n`` is at least 3 bins.

Three bins keep the 3 x 3 footprints of two hypotheses apart, and they also
cover the rounding of ``rho D`` and of the range migration.

.. list-table:: Examples
   :header-rows: 1

   * - ``rho``
     - ``mu``
     - ``K``
     - Result
   * - 0.9 (0x399A)
     - 0.004 (0x0106)
     - 15
     - keeps the rule: ``a(n)`` is at least 12.8 bins except at ``n`` = 10, 20 and 30, where it is 0 and ``b(n)`` is 5.1, 10.2 and 15.4 bins
   * - 1/0.9 = 1.111 (0x471C)
     - 0.004/0.9 = 0.0044 (0x0123)
     - 15
     - keeps the rule, as the odd pair of the row above (the odd frames have the shorter loop, so their bins are wider and their migration per bin larger): ``a(n)`` is at least 14.2 bins except at ``n`` = 9, 18 and 27, where it is below 0.1 and ``b(n)`` is 5.1, 10.2 and 15.3 bins
   * - 1.25 (0x5000)
     - 0
     - 1
     - keeps the rule: ``a(1)`` = 32 and ``a(2)`` = 64 bins
   * - 1.25 (0x5000)
     - 0
     - 2 or more
     - aliases: ``a(4)`` = 0 and ``b(4)`` = 0, so targets that reach hypotheses 4 apart are weak
   * - 1.5 (0x6000)
     - 0.001 (0x0042)
     - 1 or more
     - aliases at ``n`` = 2 (``a`` = 0, ``b`` = 0.26)
   * - 1.0 (0x4000)
     - any ``mu`` below 3 / 128
     - any
     - aliases at every ``n``

Snapshot rotation
~~~~~~~~~~~~~~~~~

Snapshot fetch rotates every element of slot ``t`` of a resolved detection with
``k`` not zero by ``exp(-j 2 pi frac(128 k phi_t))``, where ``phi_t`` is word
``t`` of the phase-step table (table 2) of the frame's table set, the same word
that the Doppler stage used. The rotation follows the BFP decode and comes
before calibration. With the usual table, ``frac(128 k phi_t)`` is
``k t / N_tx`` turns, the part of the slot phase that the wrapped correction
left. The beamformer, DML1, DML2 and elevation DML therefore see the snapshot
of the unwrapped velocity. A detection with ``k = 0``, an unresolved one, one of
a frame with the feature off and one of a DDM frame pass unchanged, bit for
bit.

Record and summary
~~~~~~~~~~~~~~~~~~

A record of a frame with the feature on carries ``D = d_s + 128 k`` in
doppler_full (-1,984 to 1,983), the resolved flag in bit 222 and the weak flag
in bit 223. An unresolved record has doppler_full equal to ``d_s``. A record
whose snapshot read failed keeps its ``k``, doppler_full and both flags, and its
angles are zero as in every frame. The summary of a frame with the feature on
has flag 11 set, counts the resolved records in vel_resolved, and has flag 12
set when the frame could not use a kept map, which an aborted frame with the
feature on never can.

Reset
~~~~~

Either reset clears the kept map's tag, so the next frame with the feature on
finds no usable map. The kept map's contents are undefined after a reset and
are never read before a dilation pass has written them.

Injected-tone self-test
-----------------------

The block can test its own datapath with a synthetic target, so that software
can find a latent fault of the chain at start-up and periodically while the
radar runs. A tone generator makes the samples of a point target or a pair, and
ingest adds them to the lines of a frame after the line checks and before the
line buffer, so DC removal, clipping, interference zeroing, the range FFT, both
cubes, Doppler, CFAR, the angle stage and the writer all see them. The block
then checks the frame's result. Frames with the tone off give the records and
summaries of a block without the feature, and a sequence without generated
frames behaves as before in every respect.

A frame has the tone on in two cases:

- In add mode, ``TONE_CTRL.ADD`` set in the frame's configuration, the tone is
  added to a frame from the stream. Place it at a cell that real targets keep
  clear of, and the chain is monitored while it runs. With velocity
  disambiguation on, the dilation pass keeps the frame's map with the tone in
  it, so keep the tone's 3 x 3 neighbourhood and its aliases clear of real
  targets in the next frame too.
- A generated frame, requested by ``CTRL.SELFTEST``, is taken from the tone
  generator instead of the stream, as lines of zero samples to which the tone
  is added.

Tone
~~~~

Sample ``n`` of the line of loop ``l``, slot ``t`` and receiver ``x`` receives
``V[16 t + x] exp(j 2 pi (alpha n + beta c))`` with the chirp index
``c = l N_tx + t``, rounded to 16 bits, plus an optional noise, and the sum with
the stream sample saturates at 16 bits, so clipping shows as with a real
signal. ``alpha`` (``TONE_ALPHA``, turns per sample) and ``beta``
(``TONE_BETA``, turns per chirp) are 24-bit fractions of a turn, and the phase
is exact modulo one turn. ``V`` is the weight table (table 10), one complex
16-bit weight per virtual channel in each table set. The noise is uniform over
``2^NB`` values in each component (``TONE_CTRL.NOISE`` = ``NB``, 0 for none),
from a generator that restarts from ``TONE_SEED`` at the start of every frame
with the tone on, so the frame is the same every time it runs. :doc:`datapath`
gives the arithmetic bit for bit.

The tone of a target at range bin ``b`` (fractional bins allowed), Doppler bin
``d`` and steering vector ``a`` is programmed as follows:

- ``TONE_ALPHA = round(2^24 b / 256)``. DC removal subtracts the line mean, so a
  tone near range bin 0 is removed with it. Keep ``b`` at 2 or more.
- ``TONE_BETA = round(2^24 (d + 128 k) / (128 N_tx)) mod 2^24`` in TDM, with
  ``k`` the wrap count of a target beyond the unambiguous span. With the usual
  phase-step table (``t / (128 N_tx)`` turns for slot ``t``) the Doppler stage's
  slot correction then removes the slot phase, so the angle comes from the
  weights alone. With other phase steps, fold the remaining slot phase into the
  weights.
- ``V[v] = round(G u_v / c_v)`` for the channels that the channel map uses,
  with ``u`` the calibrated steering vector that DML matches (``a`` for one
  target, ``a_1 + a_2 exp(j phi)`` for a coherent pair), ``c_v`` the calibration
  coefficient of channel ``v`` and ``G`` the amplitude. The calibrated snapshot
  is then ``G u``. Weights of unused channels can be zero. For elevation, give
  the column's channels the elevation steering vector's entries in the same way.
- In a DDM frame slot ``t`` stands for sub-band chirp ``p``, and ``V[16 p + x]``
  is the sum over the transmitters of the weight of transmitter ``m`` times its
  code ``exp(j 2 pi p m / M)``. ``beta`` is ``(d + 128 q) / (128 M)`` for a target
  whose transmitter 0 lands in sub-band ``q``.
- The noise sets the SNR. A component uniform over ``2^NB`` values has a
  variance of ``(4^NB - 1) / 12``.

Generated frames
~~~~~~~~~~~~~~~~

Writing 1 to ``CTRL.SELFTEST`` requests a generated frame. The bit reads as 1
from the cycle after the write until the generated frame is admitted, and a
request while one is pending has no effect. A ``CTRL`` write that gets PSLVERR,
because its commit is refused, makes no request either. A request is served at the next
frame boundary: in the first cycle in which it is pending, a configuration has
been committed since reset and no frame is in progress. A frame is in progress
from its admission until its last line has been judged or it is aborted. A frame
start that waits for admission is not in progress, so the generated frame is
admitted ahead of it.

The generated frame is admitted like any frame, with the rules of
`Sequencing`_: it waits for its slot, takes the armed set if one is armed, and
takes the next frame number and the next slot. Its lines are those of a
well-formed frame of the context's geometry with zero samples, at up to one beat
per cycle. They pass the same line checks as stream lines, so a generator that breaks the
line rules aborts the frame like a faulty stream, and they are counted in
``CNT_LINES``, and the frame in ``CNT_FRAMES``. From the admission of the
generated frame until its last line has been judged, ``s_axis_tready`` is low
and the input buffer keeps what it holds. A stream frame start that was waiting
then asks for admission again, for the next slot. The stream is not stopped
upstream of the block, so send the request in a gap between frames that is long
enough for the generated frame (about 6.3 million cycles at full size, at one
sample per cycle), or accept that the stream is held back for that time.

Every record of a generated frame has the generated flag (bit 224), and its
summary has flag 14, so a synthetic target is never taken for a real one, also
when records are read before the summary. A generated frame is deterministic:
for a given configuration and set of tables it gives the same cubes, records
and signatures every time it runs.

Velocity disambiguation counts stream frames only (see `Kept map`_). A
generated frame neither reads nor writes the kept map. The kept map's tag, its
adjacency and the even and odd ``rho`` and ``mu`` follow the stream frame count,
so a generated frame between two stream frames of an interleaved sequence
changes nothing for them.

Signatures and checks
~~~~~~~~~~~~~~~~~~~~~

The block computes three signatures of every frame, each a CRC-32 as in
Ethernet and zlib: the range-cube write data in the order the frame issues it,
the Doppler-cube write data in the same way, and the frame's records in ring
order with the frame and seq fields taken as zero. In a frame with the tone on
it compares each signature whose enable bit is set in ``SIG_CTRL`` with its
expected value (``SIG_RC_EXPECT``, ``SIG_DC_EXPECT``, ``SIG_REC_EXPECT``). A
generated frame is deterministic, so the expected values can come from the
reference model for the configuration and tables, or from a run on a part that
passed its production test. In add mode the signatures change with the scene,
so enable only the tone-cell check there.

The tone-cell check (``CHECK_CELL.ENABLE``) looks for a record at range bin
``CHECK_CELL.RANGE`` and Doppler bin ``CHECK_CELL.DOPPLER`` (FFT order) without
a snapshot read or format error, whose beam_snr reaches ``CHECK_ANGLE.SNR`` and
whose az_index lies within ``CHECK_ANGLE.TOL`` of ``CHECK_ANGLE.AZ``. It has
four outcomes: passed, failed, not made because the frame was aborted, and not
made because the list overflow dropped the tone cell's detection. A signature
compare is not made in an aborted frame. Only a failed check raises
``IRQ_STATUS.SELFTEST``, so a crowded or aborted live frame in add mode is never
reported as a fault of the chain. Count the frames whose check was not made
against the fault-tolerant interval of the system.

In a frame with the tone on and velocity disambiguation on, the detection at the
tone cell takes the wrap count ``CHECK_CELL.K`` as resolved, without the
hypothesis test, because the tone's Doppler does not follow the chirp-loop
period as a real target's does. Program ``beta`` for the unwrapped bin with the
same ``k``, and the snapshot rotation of a target beyond the span becomes part of
what the self-test checks. Every other detection of a generated frame is
unresolved.

When the summary of a frame with the tone on is written and its write response
returns, the outcomes go into the summary and into ``STT_STATUS`` with the frame
number, the three signatures into ``STT_SIG_RC``, ``STT_SIG_DC`` and
``STT_SIG_REC``, and a failed check sets ``IRQ_STATUS.SELFTEST`` in the same
cycle as ``FRAME_DONE``. Frames with the tone off leave these registers as they
are.

Reset
~~~~~

Either reset clears a pending request and loses a generated frame in progress
like any frame. Ingest then waits for a frame start from the stream. The self-test
registers read as zero after a reset.

Descriptor ring
---------------

For every frame the block writes one record per kept detection, in list order,
and then one frame summary. ``RING_HEAD`` is the number of entries written since
reset whose write response has returned, and it advances in order. You consume
entries and write the number consumed to ``RING_TAIL``. Both are free-running
32-bit counts. The block writes entry ``k`` only when
``k - RING_TAIL < 2^RING_SIZE`` (modulo 2^32), and while the ring is full it stops
and sets ``STATUS.RING_FULL`` and ``IRQ_STATUS.RING_FULL``. Keep ``RING_TAIL`` at
or below ``RING_HEAD``. After every reset, write ``RING_TAIL`` (0) again before
the first commit, because a ``RING_TAIL`` write that waits through the reset
lands on the cleared state. A read of ``RING_HEAD`` decided in the cycle in
which it advances returns the old value. A write of ``RING_TAIL`` decided in the
cycle in which an entry is issued is allowed, and the new tail counts from the
next cycle.

Every entry carries the frame number and a sequence number within the frame.
Records of frame ``n`` have sequence 0 to ``R - 1`` and the summary has sequence
``R``. Accept an entry only when both numbers are the ones you expect. A ring
write that fails still advances ``RING_HEAD`` and leaves that entry's memory as
it was, so a stale entry is then rejected by its sequence or frame number.

All fields are unsigned unless marked signed. Reserved bits are written as zero.

.. list-table:: Record (kind 1)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - frame
     - frame number
   * - 28:16
     - seq
     - sequence number within the frame
   * - 31:30
     - kind
     - 1
   * - 39:32
     - range
     - range bin
   * - 46:40
     - doppler
     - Doppler bin in FFT order
   * - 49:48
     - count
     - number of targets, 1 or 2
   * - 63:56
     - flags
     - bit 0 edge, 1 snapshot read error, 2 two-target hypothesis requested, 3 request not made because of the cap, 4 FFT saturation in the frame, 5 tile read error in the frame, 6 snapshot format error, 7 weak DDM rotation
   * - 71:64
     - az_index
     - steering index of the target, or of the first target of a pair
   * - 79:72
     - az_frac
     - signed, refinement of az_index in 1/256 of a step; zero for a pair or at an edge
   * - 87:80
     - az_index2
     - steering index of the second target of a pair, else zero
   * - 98:96
     - el_beam
     - elevation beam of the 8-point FFT
   * - 111:104
     - el_frac
     - signed, elevation refinement in 1/256 of a beam
   * - 120:112
     - beam_snr
     - beamformer SNR, log2 units with 4 fraction bits
   * - 136:128
     - cfar_snr
     - CFAR SNR, log2 units with 4 fraction bits
   * - 159:144
     - noise
     - CFAR noise estimate in the NCI map format
   * - 171:160
     - doppler_full
     - signed, full Doppler index of a DDM record in ``128 M`` bins, or the unwrapped index ``d_s + 128 k`` of a frame with velocity disambiguation on; zero in other TDM frames
   * - 179:176
     - rotation
     - DDM rotation ``q0``, the sub-band of transmitter 0; zero in TDM
   * - 188:184
     - ddm_exp
     - signed, demultiplexer exponent ``e`` of a DDM record; zero in TDM
   * - 193:192
     - el_count
     - elevation DML targets, 1 or 2; zero when the frame has elevation DML off or the snapshot read failed
   * - 194
     - el_edge
     - elevation DML argmax of a single target at vector 0 or 63
   * - 205:200
     - el_index
     - elevation vector of the target, or the lower vector of a pair
   * - 215:208
     - el_dml_frac
     - signed, refinement of el_index in 1/256 of a step; zero for a pair or at an edge
   * - 221:216
     - el_index2
     - higher elevation vector of a pair, else zero
   * - 222
     - vel_resolved
     - the wrap count ``k`` was resolved; zero when the frame has velocity disambiguation off
   * - 223
     - vel_weak
     - another hypothesis scored within ``VEL_WEAK`` of the best, so ``k`` is 0
   * - 224
     - generated
     - the record belongs to a generated self-test frame

For a record whose snapshot read failed, or whose BFP snapshot had a format
error, the count is 1, the read error flag is set, and az_index, az_frac, az_index2, el_beam, el_frac and beam_snr are zero.
The edge flag is set when a single target's argmax is steering index 0 or 255.
Flag bits 4 and 5 copy the frame status of the range and Doppler stages.

.. list-table:: Frame summary (kind 2)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - frame
     - frame number
   * - 28:16
     - seq
     - number of records of the frame
   * - 31:30
     - kind
     - 2
   * - 44:32
     - records
     - number of records of the frame
   * - 63:48
     - total
     - detections found by CFAR
   * - 79:64
     - drops
     - detections dropped by the list cap
   * - 95:80
     - failed_writes
     - record writes of the frame that returned an error
   * - 108:96
     - requests
     - two-target requests made
   * - 127:112
     - flags
     - bit 0 aborted, 1 tile read error, 2 cube write error, 3 range FFT saturation, 4 Doppler saturation, 5 list overflow, 6 request cap reached, 7 snapshot read error, 8 format error in a tile or snapshot read, 9 DDM frame, 10 elevation DML on, 11 velocity disambiguation on, 12 no usable kept map (with bit 11 only), 13 tone on, 14 generated frame, 15 a self-test check failed
   * - 143:128
     - range_sat
     - range FFT saturation events of the frame, saturating count
   * - 159:144
     - doppler_sat
     - Doppler saturation events of the frame, saturating count
   * - 175:160
     - read_errors
     - records with a snapshot read error
   * - 188:176
     - el_pairs
     - records with two elevation targets
   * - 204:192
     - vel_resolved
     - records with vel_resolved set, those whose ring write failed included
   * - 209:208
     - sig_rc
     - outcome of the range-cube signature compare: 0 off, 1 passed, 2 failed, 3 not made (aborted)
   * - 211:210
     - sig_dc
     - outcome of the Doppler-cube signature compare, as sig_rc
   * - 213:212
     - sig_rec
     - outcome of the records signature compare, as sig_rc
   * - 218:216
     - cell_check
     - outcome of the tone-cell check: 0 off, 1 passed, 2 failed, 3 not made (aborted), 4 not made (the list overflow dropped the tone cell)

Interrupts
----------

``irq`` is high while any bit of ``IRQ_STATUS`` is set whose ``IRQ_ENABLE`` bit is
set. Status bits are set by their events and cleared by writing 1.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - RECORDS
     - the coalescing rule below fires
   * - 1
     - FRAME_DONE
     - the write response of a frame summary returns
   * - 2
     - ABORT
     - a frame is aborted in acquisition
   * - 3
     - ERROR
     - any ``ERR_STATUS`` bit goes from 0 to 1
   * - 4
     - RING_FULL
     - the writer finds the ring full
   * - 5
     - SELFTEST
     - the summary's write response of a frame with the tone on returns and one of its checks failed

Coalescing counts records whose write response has returned and that no
RECORDS event has yet covered. RECORDS is set when that count reaches
``COAL_COUNT`` (a value of 0 acts as 1), or when ``COAL_TIMEOUT`` cycles have
passed since the oldest such record returned (a value of 0 disables the
timeout). Either event, and a summary's response, clears the count. The age of
the oldest record keeps growing while the timeout is disabled, and it saturates
rather than wrapping, so a record older than 2^24 - 1 cycles stays older than
any timeout. A write of ``COAL_TIMEOUT`` that is shorter than the age of the
oldest pending record therefore sets RECORDS in the next cycles.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - line violation
     - frame aborted as above
   * - read error on a snapshot
     - the record is flagged and its angles are zero, ``ERR_STATUS.SNAP_READ``, ``CNT_SNAP_ERRORS``, the frame completes
   * - read error on a tile
     - that tile's samples are used as zero, the frame's summary is flagged, ``ERR_STATUS.TILE_READ``
   * - BFP block with an exponent above 9 in a tile or snapshot read
     - handled as a read error of that transfer, and also ``ERR_STATUS.FORMAT``, ``CNT_FORMAT_ERRORS``, summary flag 8, and record flag 6 for a snapshot (see `Cube format`_)
   * - read or format error on a snapshot of a DDM frame
     - as in TDM, with rotation 0, exponent 0 and the full Doppler index equal to the signed folded bin
   * - read or format error on a snapshot of a frame with elevation DML on
     - as above, and the elevation DML fields of the record are zero
   * - velocity disambiguation on with no usable kept map (first frame, or a reset, an aborted frame or a stream frame with the feature off before it; generated frames do not count), and every generated frame with the feature on
     - every detection unresolved with ``k = 0`` and no rotation, summary flag 12, the frame completes and its dilation pass runs
   * - a check of a frame with the tone on fails
     - summary flag 15 and outcome, ``STT_STATUS``, ``IRQ_STATUS.SELFTEST``, the frame completes
   * - the tone-cell check of a frame with the tone on cannot be made (frame aborted, or the tone cell's detection dropped by the list overflow)
     - outcome "not made" with its reason in the summary and ``STT_STATUS``, no interrupt, the frame completes
   * - write error on a cube
     - ``ERR_STATUS.CUBE_WRITE``, the summary is flagged
   * - write error on a ring entry
     - ``RING_HEAD`` still advances, the summary counts it, ``ERR_STATUS.RING_WRITE``, ``CNT_RING_ERRORS``
   * - FFT saturation
     - the value saturates, frame counters and summary flags, ``ERR_STATUS.RANGE_SAT`` or ``DOPPLER_SAT``
   * - more than 4,096 detections
     - the lowest-SNR detections are dropped, ``ERR_STATUS.LIST_OVERFLOW``, counted in the summary
   * - memory request from a client that does not own the buffer
     - refused, ``ERR_STATUS.OWNER``
   * - APB access to an unmapped address, a refused table or pending-set write, or a commit of bad geometry (DDM geometry, the elevation element count and the velocity disambiguation limits included)
     - PSLVERR, no effect
   * - ``rst_n`` with a self-test request pending or a generated frame in progress
     - the request is cleared and the frame is lost like any frame in reset; ingest waits for a frame start from the stream

Registers
---------

Registers are 32 bits wide. Bits not listed read as zero and ignore writes.
Writes honour ``PSTRB``. Counters wrap at 2^32 and are cleared only by reset.

Every transfer has one wait state, so its access phase lasts two cycles. The
block decides the transfer in the first of them, on the state of that cycle: a
read returns the register's value in that cycle, a write takes effect at the
end of it, and PSLVERR is judged there. The second cycle presents the response.
A read decided in the cycle in which a counter updates returns the value before
the update. A transfer whose first access cycle falls in reset waits and is
decided in the first cycle after the reset (see `Resets`_).

.. list-table:: APB transfer
   :header-rows: 1
   :widths: 22 14 14 50

   * - Cycle
     - ``penable``
     - ``pready``
     - Block
   * - setup
     - 0
     - 0
     - waits
   * - first access
     - 1
     - 0
     - decides the transfer, and a write takes effect at the end of the cycle
   * - second access
     - 1
     - 1
     - presents ``prdata`` (zero for a write) and ``pslverr``

.. list-table:: Control and status
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D520105
     - bits 31:16 block identifier 0x4D52, 15:8 major version 1, 7:0 minor version 5
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 COMMIT (write 1 to commit, reads 0), bit 1 ANGLE_HOLD, bit 2 SELFTEST (write 1 to request a generated frame, reads 1 while the request is pending, a write of 0 has no effect)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - bit 0 CONFIGURED, 1 ARMED, 2 ACQ_BUSY, 3 DOPPLER_BUSY, 4 DETECT_BUSY, 5 ANGLE_BUSY, 6 RING_FULL, 7 SET0_IN_USE, 8 SET1_IN_USE, 17:16 owner of RC[0], 19:18 RC[1], 21:20 DC[0], 23:22 DC[1] (0 free, 1 ingest, 2 Doppler, 3 angle)
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bits 5:0 as in `Interrupts`_
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 5:0
   * - 0x014
     - ``ERR_STATUS``
     - W1C
     - 0
     - bit 0 LINE, 1 TILE_READ, 2 CUBE_WRITE, 3 RING_WRITE, 4 SNAP_READ, 5 OWNER, 6 RANGE_SAT, 7 DOPPLER_SAT, 8 LIST_OVERFLOW, 9 FORMAT
   * - 0x018
     - ``FRAME_NEXT``
     - RO
     - 0
     - bits 15:0, number of the next frame to be admitted
   * - 0x01C
     - ``COAL_COUNT``
     - RW
     - 0
     - bits 15:0
   * - 0x020
     - ``COAL_TIMEOUT``
     - RW
     - 0
     - bits 23:0, cycles
   * - 0x024
     - ``RING_BASE_LO``
     - RW
     - 0
     - bits 31:5 of the ring base (bits 4:0 read 0)
   * - 0x028
     - ``RING_BASE_HI``
     - RW
     - 0
     - bits 7:0, ring base bits 39:32
   * - 0x02C
     - ``RING_SIZE``
     - RW
     - 4
     - bits 4:0, log2 of the entry count, 4 to 16
   * - 0x030
     - ``RING_HEAD``
     - RO
     - 0
     - entries written and answered since reset
   * - 0x034
     - ``RING_TAIL``
     - RW
     - 0
     - entries consumed by software
   * - 0x038
     - ``TBL_SEL``
     - RW
     - 0
     - bits 3:0 table ID, bit 8 SET
   * - 0x03C
     - ``TBL_INDEX``
     - RW
     - 0
     - bits 15:0, word index, incremented by each ``TBL_DATA`` write
   * - 0x040
     - ``TBL_DATA``
     - WO
     - 
     - table word

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` accept writes only while
``STATUS.CONFIGURED`` is 0, that is before the first commit after reset, and
otherwise give PSLVERR. A ``RING_SIZE`` value outside 4 to 16 gets PSLVERR.
``RING_BASE`` must be aligned to the ring's size in bytes.

.. list-table:: Counters
   :header-rows: 1
   :widths: 10 24 8 58

   * - Offset
     - Name
     - Access
     - Counts
   * - 0x080
     - ``CNT_FRAMES``
     - RO
     - admitted frames
   * - 0x084
     - ``CNT_ABORTS``
     - RO
     - aborted frames
   * - 0x088
     - ``CNT_STALL``
     - RO
     - cycles with a frame start waiting for admission, or with a generated frame waiting from the cycle in which its request is served until its admission
   * - 0x08C
     - ``CNT_DISCARD``
     - RO
     - stream beats discarded
   * - 0x090
     - ``CNT_INTERFERENCE``
     - RO
     - samples zeroed by interference mitigation
   * - 0x094
     - ``CNT_LINES``
     - RO
     - complete lines passed to the range FFT
   * - 0x098
     - ``CNT_RANGE_SAT``
     - RO
     - range FFT saturation events
   * - 0x09C
     - ``CNT_DOPPLER_SAT``
     - RO
     - Doppler saturation events
   * - 0x0A0
     - ``CNT_RING_ERRORS``
     - RO
     - ring writes answered with an error
   * - 0x0A4
     - ``CNT_SNAP_ERRORS``
     - RO
     - snapshot reads answered with an error, and BFP snapshot reads with a format error
   * - 0x0A8
     - ``CNT_FRAMES_DONE``
     - RO
     - frames whose summary was written
   * - 0x0AC
     - ``CLIP_FLAGS``
     - W1C
     - bit ``x`` set when receiver ``x`` clipped
   * - 0x0B0
     - ``CNT_FORMAT_ERRORS``
     - RO
     - tile and snapshot reads with a BFP block whose exponent is above 9

.. list-table:: Self-test results of the last frame with the tone on, set with its summary's write response
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0C0
     - ``STT_STATUS``
     - RO
     - 0
     - bits 15:0 frame number, 17:16 range-cube signature outcome, 19:18 Doppler-cube signature outcome, 21:20 records signature outcome (each 0 off, 1 passed, 2 failed, 3 not made), 26:24 tone-cell check outcome (0 off, 1 passed, 2 failed, 3 not made because aborted, 4 not made because dropped), 27 generated frame, 28 a check failed
   * - 0x0C4
     - ``STT_SIG_RC``
     - RO
     - 0
     - range-cube signature
   * - 0x0C8
     - ``STT_SIG_DC``
     - RO
     - 0
     - Doppler-cube signature
   * - 0x0CC
     - ``STT_SIG_REC``
     - RO
     - 0
     - records signature

.. list-table:: Pending configuration (writes refused while ``STATUS.ARMED`` is 1)
   :header-rows: 1
   :widths: 10 20 12 58

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x100
     - ``N_TX``
     - 12
     - bits 3:0
   * - 0x104
     - ``N_LOOP``
     - 128
     - bits 7:0
   * - 0x108
     - ``N_SAMP``
     - 256
     - bits 8:0
   * - 0x10C
     - ``N_RANGE``
     - 256
     - bits 8:0
   * - 0x110
     - ``RECIP_NS``
     - 256
     - bits 15:0, round(65536 / ``N_s``)
   * - 0x114
     - ``RANGE_SHIFT``
     - 0xFE
     - bits 7:0, bit ``i`` halves the output of butterfly stage ``i``
   * - 0x118
     - ``DOPPLER_SHIFT``
     - 0x3F
     - bits 6:0, bit ``i`` halves the output of butterfly stage ``i``
   * - 0x11C
     - ``TABLE_SET``
     - 0
     - bit 0
   * - 0x120
     - ``CFAR_CTRL``
     - 0x1208_4110
     - bit 0 OS mode, 5:4 guard cells along range, 9:8 guard cells along Doppler, 15:12 training cells along range (1 to 8), 19:16 training cells along Doppler (1 to 8), 28:24 OS rank k. A training count of 0 is used as 1, and 9 to 15 as 8
   * - 0x124
     - ``CFAR_SCALE``
     - 0x0A00
     - bits 15:0, threshold scale, unsigned with 8 fraction bits
   * - 0x128
     - ``DML_TAU1``
     - 1311
     - bits 15:0, energy term of the residual test, 16 fraction bits
   * - 0x12C
     - ``DML_TAU_NOISE``
     - 342
     - bits 15:0, noise term of the residual test, 12 fraction bits
   * - 0x130
     - ``DML_TAU2``
     - 16384
     - bits 15:0, one-versus-two decision threshold, 12 fraction bits
   * - 0x134
     - ``DML_REQ_CAP``
     - 2048
     - bits 12:0, two-target requests allowed per frame
   * - 0x138
     - ``INTF_CTRL``
     - 0
     - bit 0 enable, 11:8 taper length in samples
   * - 0x13C
     - ``INTF_THRESHOLD``
     - 0xFFFF_FFFF
     - bits 31:0, a sample with I^2 + Q^2 above this is interference
   * - 0x140, 0x144
     - ``RC_BASE0_LO``, ``_HI``
     - 0
     - LO bits 31:12 are base bits 31:12, HI bits 7:0 are base bits 39:32
   * - 0x148, 0x14C
     - ``RC_BASE1_LO``, ``_HI``
     - 0
     - as above
   * - 0x150, 0x154
     - ``DC_BASE0_LO``, ``_HI``
     - 0
     - as above
   * - 0x158, 0x15C
     - ``DC_BASE1_LO``, ``_HI``
     - 0
     - as above
   * - 0x160
     - ``CUBE_FORMAT``
     - 0
     - bit 0 BFP, 1 for the block-floating-point format of both cubes
   * - 0x164
     - ``MIMO_MODE``
     - 0
     - bit 0 DDM, 1 for Doppler-division MIMO
   * - 0x168
     - ``N_DDM``
     - 1
     - bits 3:0, transmitters of a DDM frame
   * - 0x16C
     - ``DDM_WEAK``
     - 0x0400
     - bits 15:0, weak-rotation factor, unsigned with 8 fraction bits
   * - 0x170
     - ``DMLE_CTRL``
     - 0x0800
     - bit 0 ENABLE, 1 for elevation DML; bits 11:8 LEN, populated elements ``L`` of the elevation subarray, 3 to 8
   * - 0x174
     - ``DMLE_TAU1``
     - 1311
     - bits 15:0, energy term of the elevation residual test, 16 fraction bits
   * - 0x178
     - ``DMLE_TAU_NOISE``
     - 304
     - bits 15:0, noise term of the elevation residual test, 12 fraction bits
   * - 0x17C
     - ``DMLE_TAU2``
     - 16384
     - bits 15:0, elevation one-versus-two decision threshold, 12 fraction bits

The velocity disambiguation registers belong to the pending set as well. A
commit with ``VEL_CTRL.ENABLE`` set is refused when ``MIMO_MODE.DDM`` is set,
when ``VEL_CTRL.K`` is 0, or when ``VEL_RHO_EVEN`` or ``VEL_RHO_ODD`` is below
0x2000 or above 0x7FFF. None of them is checked when ``ENABLE`` is 0.

.. list-table:: Pending configuration, velocity disambiguation (writes refused while ``STATUS.ARMED`` is 1)
   :header-rows: 1
   :widths: 10 20 12 58

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x1C0
     - ``VEL_CTRL``
     - 0x0F00
     - bit 0 ENABLE, 1 for velocity disambiguation; bits 11:8 K, the largest wrap count tested, 1 to 15
   * - 0x1C4
     - ``VEL_RHO_EVEN``
     - 0x4000
     - bits 15:0, ``rho`` of even frame numbers, unsigned with 14 fraction bits, 0x2000 to 0x7FFF
   * - 0x1C8
     - ``VEL_RHO_ODD``
     - 0x4000
     - bits 15:0, ``rho`` of odd frame numbers, as above
   * - 0x1CC
     - ``VEL_MU_EVEN``
     - 0
     - bits 15:0, ``mu`` of even frame numbers, signed with 16 fraction bits, range bins per unwrapped Doppler bin
   * - 0x1D0
     - ``VEL_MU_ODD``
     - 0
     - bits 15:0, ``mu`` of odd frame numbers, as above
   * - 0x1D4
     - ``VEL_CAND``
     - 0x1000
     - bits 15:0, candidate margin over the CFAR noise estimate, in map-format steps
   * - 0x1D8
     - ``VEL_GAIN``
     - 0
     - bits 15:0, signed, gain from the previous frame's map to this frame's, in map-format steps
   * - 0x1DC
     - ``VEL_WEAK``
     - 0x0100
     - bits 15:0, weak margin between the best and a rival score, in map-format steps

The self-test registers belong to the pending set as well. A commit is
refused when ``CHECK_CELL.ENABLE`` is set and ``CHECK_CELL.RANGE`` is ``N_r`` or
more, and, whatever ``ENABLE`` and ``TONE_CTRL.ADD`` hold, when ``CHECK_CELL.K``
is -16 or ``TONE_CTRL.NOISE`` is above 16.

.. list-table:: Pending configuration, injected-tone self-test (writes refused while ``STATUS.ARMED`` is 1)
   :header-rows: 1
   :widths: 10 20 12 58

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x184
     - ``TONE_CTRL``
     - 0
     - bit 0 ADD, 1 to add the tone to frames from the stream; bits 12:8 NOISE, noise bits per component, 0 to 16
   * - 0x188
     - ``TONE_ALPHA``
     - 0
     - bits 23:0, turns per sample times 2^24
   * - 0x18C
     - ``TONE_BETA``
     - 0
     - bits 23:0, turns per chirp times 2^24
   * - 0x190
     - ``TONE_SEED``
     - 0
     - bits 31:0, noise generator seed
   * - 0x194
     - ``CHECK_CELL``
     - 0
     - bits 7:0 RANGE, range bin of the tone cell; 14:8 DOPPLER, Doppler bin in FFT order; 20:16 K, signed wrap count of the tone, -15 to 15; bit 31 ENABLE, 1 for the tone-cell check
   * - 0x198
     - ``CHECK_ANGLE``
     - 0
     - bits 7:0 AZ, expected az_index; 15:8 TOL, tolerance in steering steps; 24:16 SNR, smallest beam_snr in log2 units with 4 fraction bits
   * - 0x19C
     - ``SIG_CTRL``
     - 0
     - bit 0 range-cube, 1 Doppler-cube, 2 records signature compare enabled
   * - 0x1A0
     - ``SIG_RC_EXPECT``
     - 0
     - expected range-cube signature
   * - 0x1A4
     - ``SIG_DC_EXPECT``
     - 0
     - expected Doppler-cube signature
   * - 0x1A8
     - ``SIG_REC_EXPECT``
     - 0
     - expected records signature

An access to any other address gets PSLVERR. A write to a read-only register
gets PSLVERR and has no effect.

Meeting points
--------------

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - Requests
     - Outcome
   * - pending-set write or commit decided in the cycle of a frame admission
     - judged on the state before the admission (see `Configuration`_)
   * - ``TBL_DATA`` write to a small-table set in use
     - PSLVERR, no effect
   * - ``TBL_DATA`` write to a set, decided in the cycle in which a frame naming it is admitted
     - judged on the in-use state before the admission, so the write lands; do not rely on it
   * - large-table write without ``ANGLE_HOLD`` or with an angle stage running
     - PSLVERR, no effect
   * - frame start while its slot is still owned
     - the frame start waits in the input buffer, ``CNT_STALL`` counts until the slot is released, and ``s_axis_tready`` is low once the buffer is full
   * - first commit while beats wait in the input buffer
     - the beats are judged on the state after the commit, like every later beat
   * - commit while a frame start waits for its slot
     - the waiting frame takes the armed set at its admission
   * - ``RING_TAIL`` write decided while the writer checks for room
     - the writer uses the tail of the previous cycle
   * - counter read decided as it updates, W1C write decided as an event sets the bit
     - the read returns the old value; the event wins over the clear
   * - APB transfer decided in the cycle before the block enters reset
     - completes in the first cycle in reset; the reset clears its effect (see `Resets`_)
   * - ``CTRL.SELFTEST`` while a stream frame is in progress
     - the stream frame finishes or aborts first, and the generated frame is the next admission
   * - ``CTRL.SELFTEST`` while a stream frame start waits for admission
     - the generated frame is admitted first, on the slot the stream frame was waiting for; the stream frame start stays in the input buffer and asks for the next slot after the generated frame's last line
   * - ``CTRL.SELFTEST`` decided in the cycle of a stream frame's admission
     - judged on the state before the admission, so the stream frame is admitted and the generated frame follows it
   * - ``CTRL.SELFTEST`` pending when a stream frame is aborted by a beat with the frame-start flag
     - the generated frame is admitted first, and the flagged beat waits behind it in the input buffer
   * - ``CTRL.SELFTEST`` while a request is pending
     - no effect; one generated frame is made
   * - ``CTRL`` write with both COMMIT and SELFTEST
     - the commit is judged as usual; the generated frame is the next admission after any frame in progress, so it takes the set that the commit armed
   * - ``CTRL.SELFTEST`` before the first commit after reset
     - pending until a configuration is committed
   * - memory requests of several clients
     - round robin among clients with a request ready; the order between clients is free, and each client's transfers complete in its own order
