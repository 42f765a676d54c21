Known issues
============

Each line names the issue, the best figure where there is one, and the make
target that measured it. Targets are those of the requirements and are not
changed by these results. None of these issues corrupts data or hangs the block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Detail
   * - Doppler tile rate over a whole frame
     - 1,025.2 cycles per tile against 1,024 (``make doppler-rate``), after two
       attempts. The steady state is 1,024.0; the first tile load and the last
       drain add about 1,900 cycles per frame. The BFP format gives 1,025.1
       cycles per 4,096 samples over a whole frame and 1,024.1 in steady state
       (``make doppler-rate-bfp``), for the same reason.
   * - Doppler buffer size
     - The Doppler unit holds about 1.03 Mbit of RAM against 768 kbit in the
       plan, because a cell is complete only at the end of its pass and the
       output needs two halves.
   * - Macro fit
     - Some arrays fit the ASAP7 macros poorly. The range FFT chirp buffer takes
       64 register files at half use, so with the 64 kbit BFP pair store the
       corner turn holds 320 kbit of data in 72 register files of 576 kbit
       (see ``syn/README.rst``).
   * - BFP chain SQNR
     - The range-Doppler chain in the BFP format reaches 37.18 dB on its worst
       channel over 60 tones (0 to -30 dB, five range and Doppler bin offsets,
       two phases, Hann windows, ``RANGE_SHIFT`` 0xFE and ``DOPPLER_SHIFT``
       0x3F) against the specification's 38 dB (``make sqnr-bfp``). The
       encoder and decoder match the specification bit for bit, so the miss
       belongs to the format. Each block averages about 43 dB, and at on-bin
       tones a few receivers round the same way at every strong cell, which
       costs up to 4 dB on their channels. Pooled over all 192 channels the
       chain reaches 39.13 dB. The 16-bit format, the default, is not affected.
   * - Unit layout port budgets
     - A unit is laid out alone with the block's port budgets (660 ps in and out)
       on every port, so a path from an input of a unit straight to one of its
       outputs has 296 ps, less than it has inside the block. The port delays
       are set from the clock pin of one register of the unit, and in cfar the
       clock tree spreads 283 ps between registers (see
       ``syn/layout/README.rst``).
   * - Macro placement script
     - ``syn/layout/macro_place.tcl`` holds the platform's M5 strap pitch and
       offset and expects every macro's pins on its left edge. It stops with an
       error for a macro of another shape.
   * - Gate-level test length
     - The synthesized block runs four short top-level cases, one in each
       cube format, one in DDM and one with elevation DML (``make gate-test``,
       two frames each, side by side). Longer cases were not run on the
       netlist, and the elevation case has one pair in each frame.
   * - Whole-block synthesis
     - ``make synth`` on 732a30c (the 17-bit sample link) meets 600 MHz at high
       effort, the default, by only 0.02 ps by the layout estimate and 3 ps by
       the summary, on a complex multiplier. At medium effort
       (``make synth SYNTH_EFFORT=medium``) it misses by 15.0 ps on four paths
       from ``load_exp[0]`` of the Doppler BFP encoder into its scaling
       (``prep_scaled``), a register that drives the shifters of all 64
       components. That RTL is unchanged since release 1.4, and the same
       encoder met at medium effort on d368ec1 (+0.6 ps). One run of each
       effort was made, and the encoder was not changed. The high-effort run
       made no second build at medium effort (its note says that it leaves
       further builds out for a block with repeated modules). ``make synth``
       prints a missed clock but exits 0.
   * - Published synthesis figure of release 1.1
     - Release 1.1 gave the whole block as met by +0.02 ps. That figure was
       the layout estimate alone, and the summary of synthesis for the same
       RTL said that the clock was missed by 34 ps on the APB write path. The
       synthesis script now reports the worse of the two (see
       ``syn/README.rst``).
   * - Reset gate of the AXI outputs
     - The specified gate from ``axi_rst_n`` to the AXI VALID and READY outputs
       is a port-to-port path with 296 ps under the SDC's port budgets. Its
       slack moves between +65 and -86 ps from one synthesis run to the next
       without any change of the guard, because the RTL is already one gate. At
       release 1.5 it was -6.2 ps at high effort and +49 ps at medium effort,
       and on 732a30c it is +9.8 ps and +58.5 ps.
   * - Adds wider than 32 bits
     - The NCI accumulator of the Doppler unit has adds of 33 to 39 bits in
       one stage, and the final carry chains of three multipliers in the DDM
       lanes are 34 and 35 bits wide. They meet timing in synthesis and
       layout, but break the rule of one 32-bit add per stage.
   * - Snapshot unit area
     - The demultiplexer's 16 lanes, each with a three-multiply complex
       product, take the snapshot unit from 27,934 to 93,850 cells after
       synthesis (``make synth-unit UNIT=snap``).
   * - DDM request rate and noise exponent
     - ``make dml-single-ddm`` prints how many 10 dB single targets request
       the two-target hypothesis (2 of 900 at M = 12, as many as double
       precision), but no target bounds it. The single- and two-target
       figures barely change when the exponent is left out of the noise term
       (then 750 of 900 single targets request it), so only that count shows
       such a fault, and the top-level tests catch it through the bit-exact
       records.
   * - Demultiplexer proofs
     - The formal proof of the rotation pick covers M of 2 to 4, with some
       bits of the band powers free, and assumes that a frame starts only
       while the pick is idle. The rotated channel order, the hand-over of the
       result buffer, the band-power unit and the full Doppler index are
       checked by simulation and assertions only.
   * - Stage overlap in the DDM switch test
     - ``top-ddm_switch`` checks that the angle stage of one mode overlaps the
       acquisition of the other. Whether it does depends on the stage times of
       its short frames, so a change of unit latencies can make the check fail
       without a fault, and the case must then be retuned.
   * - Elevation pair figure in the BFP format and in DDM
     - The elevation two-target decision and both indices match double
       precision on the 16-bit snapshot in 95.25% (8-element column) and
       93.45% (6-element column) of 2,000 pairs after the BFP encode and
       decode, and in 88.75% in a DDM frame with the BFP format (M = 12,
       N_ddm = 11), against 98% (``make dmle-pair-bfp``, ``make
       dmle-pair-ddm``). The 6-element column also gives 97.55% through the
       16-bit snapshot path of ``dmle-pair-bfp``. Two attempts were made: the
       datapath as specified, and a NumPy copy with 17 fraction bits of beta
       and with two more bits of the products, which moved the figures by at
       most 0.55 points. Double precision itself, run on the BFP-decoded
       snapshot, agrees with double precision on the 16-bit snapshot in only
       95.60%, 94.05% and 89.40% (a one-off run, not a make target), and the
       model matches double precision on the snapshot it was given in 98.55%,
       97.65% and 98.00% (the diagnostic lines of the same targets). The grid has 8
       to 9 vectors per elevation beamwidth, so the best pairs are near-ties
       (median gap 1.5e-4 of the cost) that the format's quantization flips.
       Nearly all mismatches are within one index. In DDM, pairs in antiphase
       can empty the band of a transmitter, and the demultiplexer then picks a
       wrong rotation, in double precision as well (145 of 2,000 pairs). The
       16-bit DDM figure is 98.00%, with no margin.
   * - Elevation pair table writes during a detection
     - The pair engine gives a table 8 write priority over a lane's read of
       the same bank. The register block refuses such writes while the angle
       stage runs, and the unit's checker asserts it, but the engine itself
       would use the written entry in place of the one it read.
   * - Elevation DML unit area
     - The unit synthesizes to 166,870 cells (``make synth-unit UNIT=dmle``),
       of which the eight pair lanes and their schedule take about 91,000,
       and the direction table of 8,192 bits is held in flip-flops.
   * - Lines that coverage cannot count
     - Verilator places the counter of a block after its ``return``, so lines in
       functions that return from inside ``if`` or ``case`` are never counted
       (``mrs_ctrl_regs.sv``, ``mrs_snap_cal.sv``, ``mrs_dml_lane.sv``). About ten
       ``default`` arms of state decoders are not reached. These lines count as
       missed, not excluded (``make coverage``, 99.1% of lines and 99.5% of
       branches).
   * - Mutant equivalence
     - Mutant m29 (a loop bound in the Doppler tile buffer) survives and is
       waived as equivalent, proved with ``dv/mutants/prove.py``.
   * - One-stage threshold multiplies
     - DML1 forms its energy limit with two 16 x 16 partial products of
       ``DML_TAU1`` in one stage, where the timing notes ask for two. The path
       meets in synthesis and layout (dml1's latest path at the slow corner,
       68.2 ps of slack). The elevation unit uses the pipelined multiplier of
       the DML units for the same step.
   * - Hold margin of two angle units
     - In the layouts of release 1.5, dml2 ends with 5.9 ps and dmle with 9.7
       ps of hold slack at the fast corner, below the 10 ps that hold repair
       aims for: dml2 on the gain shift register of a pair lane, dmle on the
       path from a lane's dot-product sum to its pair-fit register.
   * - Velocity candidate test and a low CFAR noise estimate
     - A hypothesis is a candidate when its kept-map entry exceeds the
       detection's CFAR noise estimate by ``VEL_CAND``. With few chirp loops
       (``N_l`` of 16) and a CA window whose Doppler training cells lie in the
       target's main lobe, the estimate sits about 6 dB under the peak, and in
       a first top-level scene with the default ``VEL_CAND`` 12 of 63 targets
       were resolved with a wrong k. The committed scenes use the OS mode, and
       the interface specification tells you to. The figures of ``vel-wrap``
       and ``vel-strong`` use full-size frames, where the estimate is near the
       floor.
   * - Wrong wrap counts next to a stronger target
     - A target 10 dB stronger in the same range bin has a range main lobe of
       about two bins, and its edge can match the weaker target's level at a
       wrong hypothesis's cell by more than ``VEL_WEAK``. ``make vel-strong``
       gives 0.95% of 2,000 weaker targets resolved with a wrong k, against at
       most 1%, so there is little margin. A larger ``VEL_WEAK`` was not tried.
   * - Kept-map tag clearing seen at the ports
     - An aborted frame or a frame with the feature off clears the tag, but
       because a map is used only by the frame numbered one after it, the
       clearing changes a record only after a 16-bit frame-number wrap. The
       top-level tests therefore cannot show it, and ``test-vel`` checks it
       through the unit's own link, as does the unit's proof.
   * - Scope of the velocity proofs
     - ``make formal`` proves the velocity unit's control (one result per
       request at its due cycle, no kept-map read during the dilation pass,
       the tag) with its RAMs and multipliers left free, at K of 1 to 15 and
       maps of 2 or 4 rows. The arithmetic is checked by ``test-vel`` and
       ``vel-model-check``. The CFAR proof runs with the feature off, so the
       CFAR passes of the feature are checked by simulation and assertions
       only.
   * - Element buffer credit in rotation frames
     - With the velocity rotation on, snapshot fetch uses 15 of the 16 credits
       of its element buffers in steady state to keep one element per cycle,
       so a further pipeline stage in that path would lower the rate.
   * - Phase-step rounding in the rotation
     - The rotation multiplies the 24-bit phase step by 128 k, so its rounding
       grows to about 3.6e-4 rad at k of 15 against the ideal k t / N_tx
       turns (about 8 LSB at full scale). The DML figures of ``vel-dml-single``
       and ``vel-dml-pair`` include it.
   * - Dilation pass bank enables
     - During the dilation pass CFAR enables every map bank within the
       window's reach (up to 23 of 32) each cycle, though only the centre row
       is used, which costs power for N_r x 128 cycles per frame.
   * - Velocity latency runs with a faulty check
     - ``make latency-vel`` and ``make latency-cap-vel`` ran to the end at
       release 1.4 with every record bit-exact (3,373,184 cycles to the last
       record and summary, and 4,514,776 cycles to the interrupt), but each
       failed a check of its own test. The cause in ``latency-vel`` is traced:
       the frame-done bit of frame 0 kept ``irq`` high, so the test's wait for
       ``irq`` returned at once and its clear could come in the few cycles
       between the harness counting frame 1's summary response and the block
       setting the bit again. The test now clears the bit once
       ``CNT_FRAMES_DONE`` counts frame 1, which the same event sets. The count
       of ``latency-cap-vel`` was mended at release 1.4. Neither run was
       completed again: both were started for release 1.5 and stopped for
       machine time. ``latency-vel-bfp`` passed at release 1.4 with the
       interrupt at 3,373,409 cycles.
   * - Wrong wrap counts in the dense latency scene at the request cap
     - ``make latency-cap-vel`` has 8,150 candidate cells in one frame, and
       158 of its 4,096 records come out with a wrong k and 156 weak, as the
       model gives them. The scene packs targets far closer than the
       specification's rule for hypotheses assumes. The test reports the count
       and does not check it.
   * - Latency at the request cap with velocity disambiguation
     - ``latency-cap-vel`` ends 9,572 cycles after ``latency-cap``, although the
       two passes add 159,900 cycles to the detection stage. The scenes differ
       (each cell has its own power and slot phases), and the difference was
       not explained further.
   * - Figures not measured again for release 1.5
     - The ten full-size latency runs with the self-test off (``latency``,
       ``latency-bfp``, ``latency-cap-bfp``, ``latency-ddm``,
       ``latency-ddm-bfp``, ``latency-cap-ddm``, ``latency-dmle``,
       ``latency-dmle-bfp``, ``latency-dmle-ddm``, ``latency-cap-dmle``),
       ``latency-cap-vel``, ``latency-vel-bfp``, the RTL figures
       ``dml-psnr``, ``dml-single``, ``dml-pair``, ``dml-sweep``,
       ``doppler-rate`` and ``doppler-rate-bfp``, the cycles per detection of
       ``test-snap`` and ``test-dmle``, and the model figures
       (``dml-*-bfp``, ``dml-*-ddm``, ``ddm-rotation``, ``dmle-*`` and
       ``vel-*``) were not run again, for release 1.5 or on the 17-bit sample
       link. The layouts, the whole-block and unit synthesis runs and CI
       filled the machine, and each latency run takes half an hour or more.
       Their rows keep the figures of earlier releases. Every older top-level
       test passes against the model, whose arithmetic outside the self-test
       changed only in the 17-bit mean-free samples of DC removal.
   * - Self-test fault detection not measured
     - ``make fault-detect`` ran 2 of its 53 rows (m14 in the CFAR selection
       pass and m19 in the Doppler saturation flag), and the block's own
       checks passed on both, because the short generated frames reach
       neither list overflow nor saturation. A row takes about ten minutes, so
       the whole run (about nine hours of one core) was not made, and the 80%
       target is open. Frames that saturate or overflow the list would likely
       raise the share.
   * - Gate-level runs
     - On the netlist of 732a30c ``make gate-xstart`` and the 16-bit case of
       ``make gate-test`` (``GATE_SCENES=gate``) passed. Its BFP, DDM,
       elevation and velocity cases were not run on that netlist, and the
       generated-frame case (``GATE_TEST=tone_commit GATE_SCENES=tone_commit
       GATE_ARGS=``), about 25 minutes of one core on the RTL's 316,134 cycles,
       was not run on any netlist.
   * - Snapshot unit synthesis
     - ``make synth-unit UNIT=snap`` misses 600 MHz by 1.8 ps on d368ec1, on
       the high partial product of a DDM lane's k1 multiply (``sum_ab_q`` to
       ``k1_high_q``, an 18 by 9 multiply in one stage whose operand drives 18
       loads). The lane's RTL is that of release 1.4, where the unit met by 0.1
       ps after the twiddle registers were copied per group of four lanes, so
       the miss comes from the rest of the unit moving. One run was made, and
       the RTL was not changed again for the release. The synthesis run inside
       ``make pnr`` estimated +12 ps for the unit kept whole.
   * - CI run time
     - ``.ci/run`` took 1,792 s on commit 4f33674 with an empty HOME and nothing
       else running, just under the half-hour aim of 1,800 s, with its stages
       side by side: coverage 1,789 s, mutants 965 s, formal 161 s. The coverage
       stage sets the end, with its longest top-level tests and the top-level
       build before them, so a few more top-level tests would take it past
       half an hour.
   * - Tone unit testbench after a reset
     - Two cases of ``test-tone`` request tone samples in the first cycle after
       a reset with the weights written before it. The specification leaves
       table contents undefined after a reset, and the cases pass because the
       simulation model of the RAM keeps them.
   * - Velocity proof in the simulator
     - ``make formal-sim`` of the velocity proof harness (``vel``) ends with
       425,502 failed concurrent assertions in the simulator, with the harness
       of release 1.4 as with the current one, while Verilator runs the same
       files and properties with no failure and ``make formal`` proves them.
       This was not traced. ``formal-sim`` is not part of CI.
   * - Order of a request and a frame start in the model
     - The model serves a self-test request when the APB write completes, and
       the block a few cycles later. A stream frame start accepted within those
       cycles can be admitted in a different order by the two, so the
       top-level tests keep a request and a frame start apart.
   * - Port signatures in the harness and refused writes
     - The harness checks the range-cube, Doppler-cube and record signatures
       of every frame with the tone on against the write data it sees at the
       AXI port. A write that the memory engine refuses never reaches the port
       but is part of the signature, so that check would disagree in a frame
       with an ownership error. No test makes such a frame, and the block's
       own signature registers are checked against the model in every case.
   * - Tone path in ingest
     - In a frame with the tone on, a beat reaches the line buffer 19 cycles
       after it is judged instead of 1, so a frame of short lines can run a
       little slower than the same frame with the tone off. Frames with the
       tone off keep the timing of release 1.4.
