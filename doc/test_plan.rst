Test plan
=========

Every unit of Motueka-RSP has a testbench of its own that compares the unit
with a model written from the specification, and the top-level testbench runs
the whole block against the bit-accurate reference model in ``dv/model``. The
tests of each feature are listed below with the cover points that show that the
feature was exercised. No expected value is taken from the design.

Running the tests
-----------------

``make test`` runs the unit tests and the top-level CI tests. ``make coverage``
runs the same tests once more on builds with line, branch and cover point
coverage, in parallel, and CI uses it as its test run. Its report lists the
line and branch figures of each unit and every cover point with its hit count.
It fails when a test fails, when lines or branches of the RTL are below 90%,
when a cover point is not hit, or when a figure cannot be produced (see
``dv/coverage/README.rst``).

Cover points are ``cover property`` statements in the checker modules of
``dv/coverage``, which are bound to the design in the coverage builds only. A
point is counted in every build that contains its module, so a unit test and a
top-level test can both hit it.

Tests
-----

The unit tests are named ``test-<unit>`` and the top-level tests ``top-<name>``
after their make targets. Tests marked (not CI) run only through their own
target.

.. list-table::
   :header-rows: 1
   :widths: 30 18 26 26

   * - Feature or corner case
     - Specification
     - Tests
     - Cover points
   * - Register reset values, unmapped addresses, writes to read-only registers
     - interface, Registers
     - ``test-ctrl``, ``top-geometry``
     -
   * - APB wait state, byte strobes, read of a counter as it updates, W1C against
       an event in the same cycle
     - interface, Registers, Meeting points
     - ``test-ctrl``, ``top-geometry``
     -
   * - ``rst_n`` alone with transfers in flight, the port guard drains them
     - interface, Resets
     - ``top-resets``, ``test-mem`` (reset runs), ``test-ctrl``, ``formal``
       (guard)
     - ``mrs_top_cover.reset_rst_n_alone``
   * - ``axi_rst_n`` alone with transfers in flight
     - interface, Resets
     - ``top-resets``, ``test-ctrl``
     - ``mrs_top_cover.reset_axi_rst_n_alone``
   * - Both resets together with transfers in flight
     - interface, Resets
     - ``top-resets``, ``test-ctrl``
     - ``mrs_top_cover.reset_both``
   * - APB transfer and stream beat around a reset, port table of the reset
     - interface, Resets
     - ``top-resets``, ``test-ctrl``
     -
   * - Stream discarded until the first commit, late configuration
     - interface, Resets and Configuration
     - ``top-late_config``, ``test-ingest``
     -
   * - Short line abort
     - interface, Sample stream
     - ``top-aborts``, ``test-ingest``
     - ``mrs_ingest_cover.abort_short_line``
   * - Long line abort
     - interface, Sample stream
     - ``top-aborts``, ``test-ingest``
     - ``mrs_ingest_cover.abort_long_line``
   * - Bad line marker (TUSER receiver, slot or loop) abort
     - interface, Sample stream
     - ``top-aborts``, ``test-ingest``
     - ``mrs_ingest_cover.abort_bad_marker``
   * - Truncated frame, ended by the next frame start
     - interface, Sample stream
     - ``top-aborts``, ``test-ingest``
     - ``mrs_ingest_cover.abort_truncated_frame``
   * - Frame without its frame start, beats discarded and counted
     - interface, Sample stream
     - ``top-aborts``, ``test-ingest``
     - ``mrs_ingest_cover.missing_frame_start``
   * - Aborted frame passes the later stages and gets a summary with the aborted
       flag
     - interface, Sample stream and Sequencing
     - ``top-aborts``, ``test-ctrl``, ``test-cfar``, ``test-pcw``
     -
   * - Frame start waiting for admission, ``CNT_STALL``, ``s_axis_tready`` low
     - interface, Sample stream and Meeting points
     - ``top-stall``, ``test-ingest``
     -
   * - A frame arriving while the previous angle stage drains
     - interface, Sequencing
     - ``top-stall``, ``test-ctrl``
     - ``mrs_ctrl_cover.frame_while_angle_drains``
   * - DC removal, clip flags, interference zeroing with its taper
     - datapath, Ingest
     - ``test-ingest``, ``top-frames``, ``top-geometry``
     -
   * - Mean-free samples beyond 16 bits kept exact, the 17-bit saturation of a
       reciprocal too large for the line, the taper on 17-bit samples
     - datapath, Ingest
     - ``test-ingest``, ``test-chain``, ``top-model``, ``top-bfp_geometry``,
       ``top-ddm_geometry``
     - ``mrs_ingest_cond_cover.cond_beyond_16_bits``,
       ``mrs_ingest_cond_cover.cond_saturated_high``,
       ``mrs_ingest_cond_cover.cond_saturated_low``
   * - Range-cube SQNR of full-scale off-bin tones through ingest at its reset
       settings, at least 70 dB
     - requirements, Targets
     - ``test-chain``, ``top-model``, ``sqnr`` (not CI, through the Doppler
       stage)
     -
   * - Pending set, commit, armed set, writes refused while armed, commit of bad
       geometry
     - interface, Configuration
     - ``test-ctrl``, ``top-geometry``
     -
   * - Pending-set write, commit or table write decided in the admission cycle
     - interface, Configuration and Meeting points
     - ``test-ctrl``
     -
   * - Table writes with auto-increment, strobes, index past the end
     - interface, Tables
     - ``test-ctrl``, ``top-geometry``
     -
   * - Table-set switch between frames, write to a set in use refused
     - interface, Tables
     - ``top-geometry``, ``test-ctrl``
     - ``mrs_ctrl_cover.table_set_switch``
   * - Large tables written under ``ANGLE_HOLD``, refused without it
     - interface, Tables
     - ``test-ctrl``, ``top-geometry``
     -
   * - Stage order, two frames in flight, buffer owners, ``ANGLE_HOLD``
     - interface, Sequencing
     - ``test-ctrl``, ``top-stall``, ``top-frames``
     -
   * - Request for a buffer that its client does not own
     - interface, Sequencing
     - ``test-mem`` (refusal runs)
     -
   * - Range cube, Doppler cube and ring layouts in memory
     - interface, Memory layouts
     - ``top-frames``, ``top-geometry`` (both cubes compared every frame)
     -
   * - AXI bursts (INCR, 32-byte beats, no 4 KB crossing), 32 reads and 32
       writes outstanding, round robin between clients
     - interface, Ports; datapath, Memory engine
     - ``test-mem``, every top-level test (harness checks)
     -
   * - Records and summaries, frame and sequence numbers
     - interface, Descriptor ring
     - ``test-pcw``, ``top-frames``
     -
   * - Ring full: the writer stops, ``STATUS.RING_FULL`` and its interrupt
     - interface, Descriptor ring
     - ``top-ring_full``, ``test-pcw``
     - ``mrs_pcw_cover.ring_full``
   * - Ring write error: the head still advances, the summary counts it
     - interface, Errors
     - ``top-errors``, ``test-pcw``
     -
   * - Interrupt coalescing by count and by timeout
     - interface, Interrupts
     - ``test-pcw``, ``top-geometry``
     -
   * - SLVERR on a snapshot read: flagged record, angles zero
     - interface, Errors
     - ``top-errors``, ``test-snap``
     - ``mrs_top_cover.slverr_on_snapshot_read``
   * - DECERR on a snapshot read, tile read error, cube write error
     - interface, Errors
     - ``top-errors``, ``test-doppler``
     -
   * - Range FFT window, shift schedule, rounding and saturation, 17-bit
       inputs at both rails with no internal saturation at 0xFE and 0xFC
     - datapath, Range FFT
     - ``test-range_fft``, ``top-frames``, ``sqnr`` (not CI)
     -
   * - Doppler FFT, TDM phase step, NCI power and saturation
     - datapath, Doppler
     - ``test-doppler``, ``top-frames``
     -
   * - CFAR CA and OS modes, guard and training cells, plateaus and ties
     - datapath, CFAR
     - ``test-cfar``, ``top-frames``
     -
   * - Doppler wrap in the CFAR window
     - datapath, CFAR
     - ``test-cfar``, ``top-frames``
     - ``mrs_cfar_cover.doppler_wrap_in_window``
   * - Detection at range bin 0
     - datapath, CFAR
     - ``test-cfar``, ``top-frames``
     - ``mrs_cfar_cover.range_bin_0``
   * - List overflow: more than 4,096 detections, lowest SNR dropped
     - datapath, CFAR; interface, Errors
     - ``test-cfar``, ``top-overflow`` (not CI)
     - ``mrs_cfar_cover.list_overflow``
   * - Snapshot fetch and calibration
     - datapath, Snapshot fetch
     - ``test-snap``
     -
   * - Azimuth and elevation beamformer and its SNR
     - datapath, Beamformer
     - ``test-bf``
     -
   * - DML1 argmax, refinement and residual test
     - datapath, DML
     - ``test-dml``, ``top-frames``
     -
   * - Target beyond the steering-grid edge
     - datapath, DML
     - ``test-dml``, ``top-frames``
     - ``mrs_dml_cover.target_beyond_grid_edge``
   * - DML2 two-target decision
     - datapath, DML
     - ``test-dml``, ``top-stall``
     - ``mrs_dml_cover.two_target_request``
   * - DML2 request cap reached
     - datapath, DML; interface, Frame summary
     - ``test-dml``, ``top-stall``
     - ``mrs_dml_cover.dml2_request_cap_reached``
   * - Elevation DML against the model: single targets on vectors 0 to 63 and
       past both edges, pairs at every offset from rows below and above 32,
       every ``L`` from 3 to 8 with full-scale elements past ``L``, tied powers
       and costs, the largest shipped ``g`` and ``g`` = 0 beside and on the best
       pair, full-scale, few-LSB and zero elements, DDM exponents -16 and 5
     - datapath, Elevation DML
     - ``test-dmle``
     - ``mrs_dmle_pairs_cover.dmle_degenerate_pair_read``
   * - Elevation DML skipped detections (feature off, read error on any
       element) between computed ones, slot switch at each start, output
       stalls, ``rst_n`` in mid-traffic and a frame in the first cycle after
       it, and one computed detection per 256 cycles at full rate
     - datapath, Elevation DML; interface, Elevation DML
     - ``test-dmle``, ``formal`` (``esched``: every pair slot once per detection, banks and halves)
     -
   * - BFP encoder and decoder: every scale boundary, rounding ties, -32,768,
       zero blocks, peaks just above 32 and just below 64 steps, exponents above
       9 and reserved bits on read, one to 16 lanes, stalls and reset
     - datapath, Block floating point
     - ``test-bfp``, ``formal`` (bfp: no clamp, decode within half a step)
     - ``mrs_top_cover.bfp_exponent_0`` to ``bfp_exponent_9``
   * - BFP range-cube units: slot pairs, zero blocks for an odd slot count,
       format switch between frames, aborts
     - interface, Cube format; datapath, Range FFT
     - ``test-range_fft``, ``top-bfp_geometry``
     - ``mrs_top_cover.admitted_bfp``
   * - BFP layouts and transfer lengths: tiles to loop ``N_l``, snapshots of
       4, 8 or 12 beats across 4 KB, both formats in flight
     - interface, Cube format; datapath, Memory engine
     - ``test-mem`` (``bfp_*`` runs), ``top-bfp_geometry``, ``top-bfp_switch``
     - ``mrs_top_cover.format_change_in_flight`` (hit by ``top-bfp_switch``)
   * - BFP Doppler passes of four slots, zero blocks past ``N_tx``, NCI before
       encoding, tile read and format errors
     - datapath, Doppler FFT and NCI
     - ``test-doppler``, ``test-chain``, ``top-bfp_errors``
     - ``mrs_top_cover.format_error_on_tile``
   * - BFP snapshots decoded before calibration, error beats and format errors
     - datapath, Snapshot fetch and calibration
     - ``test-snap``, ``top-bfp_errors``
     - ``mrs_top_cover.format_error_on_snapshot``
   * - ``CUBE_FORMAT``, ``CNT_FORMAT_ERRORS``, ``ERR_STATUS.FORMAT``, record
       flag 6 and summary flag 8
     - interface, Registers, Descriptor ring
     - ``test-ctrl``, ``test-pcw``, ``top-bfp_errors``
     -
   * - Only written blocks read: BFP frames over cube buffers filled with random
       data, ``N_tx`` of 1, 3, 5, 7, 8 and 12 with ``N_l`` below 128
     - interface, Cube format
     - ``top-bfp_geometry``
     - ``mrs_top_cover.admitted_bfp``
   * - 16-bit and BFP frames in flight together, on the same slots
     - interface, Cube format
     - ``top-bfp_switch``, ``test-ctrl``
     - ``mrs_top_cover.admitted_16bit``, ``mrs_top_cover.format_change_in_flight``
   * - ``rst_n`` alone in a BFP frame, list overflow in BFP
     - interface, Resets
     - ``top-resets_bfp``, ``top-overflow_bfp`` (not CI)
     -
   * - BFP figures: chain SQNR, DML accuracy through the BFP Doppler cube,
       frame latency
     - datapath, Block floating point
     - ``sqnr-bfp``, ``dml-single-bfp``, ``dml-pair-bfp``, ``latency-bfp``,
       ``latency-cap-bfp`` (not CI)
     -
   * - ``MIMO_MODE``, ``N_DDM`` and ``DDM_WEAK``: reset values, fields, byte
       strobes, commits of DDM geometry outside ``M`` of 2 to 12 and ``N_ddm``
       of 1 to ``M - 1`` refused, ``N_DDM`` not checked in a TDM commit
     - interface, MIMO mode and Registers
     - ``test-ctrl``, ``top-ddm_geometry``
     -
   * - ``DMLE_CTRL`` and the three elevation thresholds in the register block:
       reset values, fields, byte strobes, writes refused while armed, a commit
       of every ``LEN`` with ``ENABLE`` set and clear, the set of each frame at
       its admission with two frames of different settings in flight, a commit
       in an admission cycle
     - interface, Elevation DML, Configuration and Registers
     - ``test-ctrl``
     -
   * - ``TBL_SEL`` table ID in bits 3:0, tables 7 and 8 refused without
       ``ANGLE_HOLD``, while an angle stage runs and past their last word,
       accepted under the hold with the stage idle and with frames waiting for
       it, the word on the table port
     - interface, Tables
     - ``test-ctrl``
     -
   * - ``el_elem`` carries the 72 elements of ``dml_elem`` in TDM, DDM, 16-bit
       and BFP frames, with read and format errors, with ``el_elem`` stalled
       alone down to 1% readiness, across a reset and in the frame after it
     - datapath, Snapshot fetch and calibration
     - ``test-snap``
     -
   * - Elevation result taken with its meta entry in list order, record fields
       ``el_count`` to ``el_index2`` for one target, both grid edges and pairs,
       zero for a failed snapshot or a frame with the feature off, ``el_pairs``
       and summary flag 10, stalls on the elevation results alone, reset in
       traffic
     - interface, Descriptor ring; datapath, Point-cloud writer
     - ``test-pcw``
     -
   * - Mode of each frame at its admission, DDM frames of every ``M`` from 2 to
       12, ``N_ddm`` of 1 and ``M - 1``, ``N_l`` below 128, both formats over
       random cube buffers, both cubes compared
     - interface, MIMO mode
     - ``top-ddm_geometry`` (``M`` of 2, 3, 7 and 12), ``top-ddm_switch`` (4),
       ``top-ddm_errors`` (5, 6, 8 and 9), ``top-resets_ddm`` (10),
       ``top-ddm_late_commit`` (11), ``top-ddm_sweep`` (every ``M``, not CI)
     - ``mrs_ddm_cover.admitted_tdm``, ``admitted_ddm``, ``ddm_sub_bands_2`` to
       ``ddm_sub_bands_12``
   * - Demultiplexer sums, exponent and rounding, band power, rotation and its
       wrap past ``M - 1``, weak flag, channel order, full Doppler index
     - datapath, DDM demultiplexer
     - ``test-snap``, ``top-model`` (model against the DFT across slots),
       ``top-ddm_geometry``
     - ``mrs_ddm_cover.ddm_rotation_wraps``, ``ddm_weak_rotation``,
       ``ddm_exponent_high``
   * - Snapshot of zeros in a DDM frame: exponent -16, weak rotation, rotation 0
     - datapath, DDM demultiplexer
     - ``top-ddm_errors``
     - ``mrs_ddm_cover.ddm_exponent_low``
   * - DDM exponent in the beam SNR and in the noise term of the DML1 residual
       test
     - datapath, Beamformer and DML
     - ``test-bf``, ``test-dml``, ``top-ddm_geometry`` (records with a nonzero
       exponent bit for bit), ``dml-single-ddm``, ``dml-pair-ddm`` (not CI)
     -
   * - Record fields ``doppler_full``, ``rotation`` and ``ddm_exp``, record flag
       7, summary flag 9, all zero in TDM
     - interface, MIMO mode and Descriptor ring
     - ``test-pcw``, every ``top-ddm_*`` test and ``top-resets_ddm`` (each
       record against the model and against the rules of its mode)
     -
   * - Snapshot read error, BFP snapshot format error and tile read error in a
       DDM frame: flags, counters, rotation and exponent 0, full Doppler index
       equal to the signed folded bin
     - interface, MIMO mode and Errors
     - ``top-ddm_errors``
     -
   * - TDM and DDM frames in flight together in both orders and both formats,
       with an angle stage overlapping the acquisition and the Doppler stage of
       a frame in the other mode
     - interface, MIMO mode and Sequencing
     - ``top-ddm_switch``
     - ``mrs_ddm_cover.mode_change_in_flight``
   * - Commit decided while a frame start waits for its slot, which the waiting
       frame takes
     - interface, Configuration and Meeting points
     - ``top-ddm_late_commit``
     -
   * - ``rst_n`` alone in a DDM frame, list overflow in a DDM frame
     - interface, Resets
     - ``top-resets_ddm``, ``top-overflow_ddm`` (not CI)
     -
   * - ``DMLE_CTRL``, ``DMLE_TAU1``, ``DMLE_TAU_NOISE`` and ``DMLE_TAU2``:
       reset values, fields, byte strobes, writes refused while armed, commits
       with ``ENABLE`` set and ``LEN`` of 0, 2, 9 and 15 refused, ``LEN`` of 3
       to 8 accepted, ``LEN`` not checked with ``ENABLE`` clear
     - interface, Elevation DML and Registers
     - ``top-dmle_lengths``
     -
   * - Setting of each frame at its admission, records and summary of frames
       with the feature off equal to those of a block without it
     - interface, Elevation DML
     - ``top-dmle_switch``, ``top-dmle_lengths``, every older top-level test
     - ``mrs_dmle_cover.dmle_admitted_on``, ``dmle_admitted_off``
   * - Elevation DML of every detection in 16-bit TDM, BFP and DDM frames:
       single targets with their refinement, targets beyond the grid edge,
       pairs of a bridge over a car and of a target and its mirror image,
       record fields, ``el_pairs`` and summary flag 10
     - datapath, Elevation DML; interface, Descriptor ring
     - ``top-dmle_frames`` (each record against the model and against the
       rules of the fields), ``test-dmle``
     - ``mrs_dmle_cover.el_count_1``, ``el_count_2``, ``el_edge``
   * - Every element count ``L`` from 3 to 8, each with its table 8 loaded under
       ``ANGLE_HOLD`` while the block is idle
     - interface, Elevation DML and Tables
     - ``top-dmle_lengths``
     - ``mrs_dmle_cover.dmle_len_3`` to ``dmle_len_8``
   * - Writes to tables 7 and 8 refused while an angle stage holds detections,
       with and without ``ANGLE_HOLD``, leaving ``TBL_INDEX`` as it was
     - interface, Tables and Meeting points
     - ``top-dmle_lengths``
     -
   * - Frames with the feature on and off in flight together in both orders and
       both formats, with an angle stage overlapping the acquisition and the
       Doppler stage of a frame in the other setting
     - interface, Elevation DML and Sequencing
     - ``top-dmle_switch``
     - ``mrs_dmle_cover.dmle_change_in_flight``
   * - Snapshot read error and BFP snapshot format error in a frame with the
       feature on: record flagged, elevation fields zero, the detection skipped
       between computed ones and the records after it right
     - interface, Errors; datapath, Elevation DML
     - ``top-dmle_errors``
     - ``mrs_dmle_cover.skipped_between_computed``
   * - ``rst_n`` alone during the angle stage of a frame with the feature on
     - interface, Resets
     - ``top-resets_dmle``
     -
   * - Frame latency with the feature on, in the 16-bit and BFP formats, in
       DDM and at the request cap
     - interface, Elevation DML
     - ``latency-dmle``, ``latency-dmle-bfp``, ``latency-dmle-ddm``,
       ``latency-cap-dmle`` (not CI)
     -

Velocity disambiguation
~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests of velocity disambiguation check every record and summary
against the model, the velocity fields against the rules of the feature, and
the wrap counts and azimuths of the scene's targets against the scene (see
``dv/top/README.rst``). The cover points are those of ``mrs_vel_cover``.

.. list-table::
   :header-rows: 1
   :widths: 30 18 26 26

   * - Feature or corner case
     - Specification
     - Tests
     - Cover points
   * - ``VEL_CTRL`` to ``VEL_WEAK``: reset values, fields, byte strobes, the
       unmapped words around them, writes refused while armed
     - interface, Registers
     - ``top-vel_commit``
     -
   * - Commits with ``ENABLE`` set refused with ``MIMO_MODE.DDM``, ``K`` of 0
       and each ``rho`` below 0x2000 or above 0x7FFF, nothing armed; ``K`` of 1
       and 15 and ``rho`` of 0x2000 and 0x7FFF accepted; the limits not checked
       with ``ENABLE`` clear; the committed fields in the frame's context
     - interface, Velocity disambiguation and Registers
     - ``top-vel_commit``
     -
   * - Setting of each frame at the start of its detection stage, frames with
       the feature off equal to those of a block without it
     - interface, Velocity disambiguation
     - ``top-vel_switch``, ``top-vel_commit``, every older top-level test
     - ``mrs_vel_cover.vel_stage_on``, ``vel_stage_off``
   * - Kept map usable after a frame with the feature on, and not after a
       reset, an aborted frame, a frame with the feature off or a DDM frame;
       summary flags 11 and 12
     - interface, Velocity disambiguation; datapath, Kept map and tag
     - ``top-vel_frames``, ``top-resets_vel`` and the first frame of every
       test (reset), ``top-vel_abort`` (aborted), ``top-vel_switch`` (off and
       DDM), ``top-vel_commit`` (off)
     - ``mrs_vel_cover.vel_map_usable``, ``vel_no_map_reset``,
       ``vel_no_map_aborted``, ``vel_no_map_off``, ``vel_no_map_ddm``
   * - Hypothesis test: resolved, weak, unresolved without a candidate, ``k``
       of -15 and 15, a previous range bin outside the kept frame
     - datapath, Disambiguation pass
     - ``top-vel_frames`` (``k`` of -15 and 15, targets near the range edges),
       ``top-vel_alias`` (weak), ``top-vel_overflow`` (without a candidate)
     - ``mrs_vel_cover.vel_resolved``, ``vel_weak``, ``vel_no_candidate``,
       ``vel_k_min``, ``vel_k_max``, ``vel_row_outside``
   * - Wrap counts of the scene: targets beyond the unambiguous span in both
       directions, interleaved periods and both parities, range migration
       between and within frames
     - interface, Velocity disambiguation (Hypotheses, Choosing rho, mu and K)
     - ``top-vel_frames``, ``top-vel_abort``, ``top-vel_switch``,
       ``top-vel_strong`` (each target against the scene), ``test-vel``
     -
   * - Two targets in one range bin, one 10 dB stronger, with a hypothesis of
       the weaker one on the stronger one's peak (design review R27)
     - interface, Hypotheses
     - ``top-vel_strong``, ``test-vel``
     -
   * - Exact alias of ``rho`` of 1.25 with ``mu`` of 0 and ``K`` of 2: the
       aliased targets weak and unrotated (design review R26)
     - interface, Choosing rho, mu and K
     - ``top-vel_alias``, ``test-vel``
     -
   * - Snapshot rotation of resolved TDM detections after the BFP decode, with
       the usual table 2 and with slots 0.4 loop periods apart; no rotation of
       an unresolved detection; a failed snapshot keeps its ``k``
     - interface, Snapshot rotation and Record and summary; datapath,
       Snapshot rotation
     - ``top-vel_frames`` (both formats), ``top-vel_alias``,
       ``top-vel_strong`` (failed snapshots), ``test-snap``
     - ``mrs_vel_cover.vel_rotated``
   * - Record fields doppler_full, vel_resolved and vel_weak, the summary's
       vel_resolved, ``d_s`` of -64 with ``k`` of -15 (design review R30)
     - interface, Descriptor ring
     - every ``top-vel_*`` test and ``top-resets_vel``, ``test-pcw``,
       ``vel-model-check``
     -
   * - List overflow with the feature on: overflow passes first, then the
       disambiguation of the final list
     - interface, Velocity disambiguation; datapath, Pass order
     - ``top-vel_overflow``
     -
   * - Frames with the feature on and off in flight together, the detection
       stage of each setting overlapping the acquisition of the other
     - interface, Velocity disambiguation and Sequencing
     - ``top-vel_switch``
     -
   * - ``rst_n`` alone in the middle of the disambiguation pass and of the
       dilation pass, an access in the first cycle after the reset, then a
       new sequence
     - interface, Resets and Velocity disambiguation
     - ``top-resets_vel``, ``test-vel`` (resets in both passes)
     -
   * - One result per request in order, no kept-map read during the dilation
       pass, the dilation pass only after the last result, and the tag
     - datapath, Disambiguation pass and Pass order
     - ``formal`` (``vel:prove``, also as SVA in the simulator), ``test-vel``,
       the bound checkers of ``mrs_vel`` and ``mrs_cfar_vel``
     -
   * - Deliberate faults in the velocity lines of vel, cfar, snap and ctrl
     - mutant rows m58 to m65
     - ``mutants``
     -

Injected-tone self-test
~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests of the self-test check every record, summary and
signature against the model, the self-test registers and the interrupt against
the model and the summary, and the generated flag of every record (see
``dv/top/README.rst``). The tone generator has a testbench of its own against an
independent NumPy implementation. The cover points are those of
``mrs_tone_cover`` and ``mrs_tone_sum_cover``.

.. list-table::
   :header-rows: 1
   :widths: 30 18 26 26

   * - Feature or corner case
     - Specification
     - Tests
     - Cover points
   * - Tone samples bit for bit: phase at alpha and beta of 0, the largest
       values and values that wrap, full-scale weights of every sign, both
       samples of a beat, every noise width and the seed restart, ``N_s`` of 2
       and 256, ``N_tx`` of 1 and 12, both table sets
     - datapath, Tone and Noise
     - ``test-tone``, ``tone-model-check``, ``top-model``
     - ``mrs_tone_cover.tone_noise_on``
   * - Tone accuracy, noise off, full-scale weight (design review R35)
     - datapath, Tone
     - ``tone-sqnr``
     -
   * - Generated frame: beats of a well-formed frame for the context's
       geometry, back-pressure, the stream held while the generator owns the
       input, a waiting stream frame start overtaken
     - interface, Generated frames
     - ``test-tone``, ``test-ingest``, ``formal`` (``own:small``,
       ``own:full``, also as SVA in the simulator), ``top-tone_command``
     - ``mrs_tone_cover.tone_overtake``
   * - Injection after the line checks: the saturating sum, clip flags, DC
       removal and interference of injected lines, an aborted line
     - datapath, Sum
     - ``test-ingest``, ``top-tone_add``
     - ``mrs_tone_sum_cover.tone_sum_high``, ``tone_sum_low``
   * - Generated frames of a single target and a pair in 16-bit and BFP, in a
       DDM frame and with elevation DML on, records bit-exact and every check
       passing
     - interface, Injected-tone self-test
     - ``top-tone_gen``, ``top-tone_ddm``, ``top-tone_dmle``, ``tone-frames``
     - ``mrs_tone_cover.tone_generated_16bit``, ``tone_generated_bfp``,
       ``tone_generated_ddm``
   * - Add mode on live frames in each format and mode, an interleaved velocity
       sequence at rho 0.512 and 1/0.512 with mu 0.002, a generated frame
       between two stream frames and the next stream frame's parity (design
       review R31, R34)
     - interface, Injected-tone self-test and Velocity disambiguation
     - ``top-tone_add``, ``test-vel``
     - ``mrs_tone_cover.tone_add_16bit``, ``tone_add_bfp``, ``tone_add_ddm``
   * - The tone's wrap count of 0, a positive and a negative value, taken
       without the hypothesis test, other detections of a generated frame
       unresolved, no kept-map use in a generated frame (design review R31)
     - datapath, Wrap count of the tone; Kept map and tag
     - ``top-tone_vel``, ``top-tone_add``, ``test-vel``, ``formal``
       (``vel:prove``)
     - ``mrs_tone_cover.tone_k_nonzero``
   * - Request at each meeting point: during a stream frame, against a waiting
       frame start, with two frames in flight, twice, with a commit, before
       the first commit
     - interface, Meeting points
     - ``top-tone_command``, ``test-ctrl``, ``test-ingest``
     - ``mrs_tone_cover.tone_request_idle``, ``tone_request_in_frame``,
       ``tone_request_pending``, ``tone_overtake``, ``tone_wait_two_frames``
   * - Signatures of the range-cube, Doppler-cube and record writes, each
       compare passing and failing, ``STT_STATUS`` and the signature
       registers, ``IRQ_STATUS.SELFTEST``
     - datapath, Signatures
     - ``top-tone_gen``, ``top-tone_fail``, ``test-mem``, ``test-pcw``,
       ``top-model``
     - ``mrs_tone_cover.g_sig[*].passed``, ``g_sig[*].failed``
   * - Tone-cell check: passed, failed (wrong cell, azimuth, SNR), not made
       because aborted and because the overflow dropped the tone (design
       review R33)
     - datapath, Tone-cell check
     - ``top-tone_fail``, ``top-tone_notmade``, ``test-pcw``, ``test-cfar``
     - ``mrs_tone_cover.tone_cell_passed``, ``tone_cell_failed``,
       ``tone_cell_aborted``, ``tone_cell_dropped``
   * - The generated flag on every record of a generated frame and on no
       record of a stream frame (design review R32)
     - interface, Descriptor ring
     - every ``top-tone_*`` test, ``test-pcw``
     -
   * - Commit checks: the tone cell at or past ``N_r`` with the check enabled,
       ``K`` of -16, ``NOISE`` above 16, and the accepted limits
     - interface, Registers
     - ``top-tone_commit``, ``test-ctrl``
     -
   * - Either reset with a request pending and during a generated frame, an
       access in the first cycle after it
     - interface, Injected-tone self-test (Reset)
     - ``top-tone_resets``, ``test-ingest``, ``test-tone``, ``test-ctrl``
     -
   * - How much of the chain the self-test sees: the mutant rows of the
       datapath units against a short set of generated frames
     - interface, Signatures and checks
     - ``fault-detect``
     -
   * - Deliberate faults in the lines that the self-test changed
     - mutant rows m66 to m73
     - ``mutants``
     -
