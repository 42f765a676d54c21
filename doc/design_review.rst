Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
worked concrete cases through it. A second review of the plan added cases R13 to
R18. Every row below is a fault of the plan as first written, shown by a worked
case. The last column names the test or run that covers the row, and each name
is a make target.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The two-target cost was copied from a paper that defines the scalar product as x^H a, the conjugate of r = a^H x used here. For a 64-element array and pairs 0.7 beamwidths apart at 20 dB it found the true pair in none of 2,000 trials.
     - high
     - The cost is (abs(r_a)^2 + abs(r_b)^2 - 2 Re[beta_ab conj(r_a) r_b]) x g_ab, stated in the datapath specification.
     - ``dml-pair`` (1,992 of 2,000 match), ``dml-sweep`` (24 of 24 noiseless off-grid pairs match NumPy), ``top-model``
   * - R2
     - One commit loaded only the next frame's slot context, so every second frame ran on reset values.
     - high
     - An armed commit becomes the active set at the next admission, and the active set is copied into the slot context at every admission.
     - ``test-ctrl`` (four frames on one commit), ``top-frames``, ``top-geometry`` (geometry change at frame 3)
   * - R3
     - With short frames, frame n+2 overwrote context s while frame n's angle stage still read it.
     - high
     - Frame n+2 is admitted only when every stage has released slot s. Ingest holds TREADY low and counts the stall.
     - ``top-stall`` (back-to-back short frames, stall counter moves), ``test-ctrl``
   * - R4
     - Small tables changed under a running frame gave TDM phase errors up to 52 degrees, and large tables could be half reloaded at an angle-stage start.
     - high
     - Two table sets chosen per frame, writes to a set in use refused, large tables written only under ANGLE_HOLD with the angle stage idle.
     - ``top-geometry`` (set in use, large table without the hold, set switch), ``test-ctrl``
   * - R5
     - A block reset in the middle of a Doppler write burst left the interconnect owed W beats, and a late B response advanced the ring head early.
     - high
     - The AXI port guard on its own reset finishes owed bursts with zero strobes, absorbs stale responses and holds new requests until drained.
     - ``test-mem`` reset cases, ``top-resets``
   * - R6
     - A failed ring write on the ring's second lap let software read the previous lap's entry as a new record.
     - medium
     - Every entry carries its frame number, and the summary counts failed writes (see also R17).
     - ``top-errors`` (failed ring entries rejected by their numbers), ``test-pcw``
   * - R7
     - An aborted frame could leave later stages waiting for it.
     - low
     - An aborted frame keeps its number and slot, passes through every stage without work and gets an aborted summary.
     - ``top-aborts`` (four kinds of abort between good frames), ``test-ctrl``
   * - R8
     - CA-CFAR averaged log2 values, a geometric mean, so a weak cell beside a strong target in the training window was detected.
     - medium
     - The map holds a 16-bit floating format that orders as an integer, and CA sums linear power against a scaled mean.
     - ``test-cfar`` (strong target beside a weak cell), ``top-model``
   * - R9
     - A 3 x 3 local-maximum rule cannot give exactly one detection per plateau (an L-shaped plateau gives two).
     - low
     - The exact rule is specified and no single-detection claim is made.
     - ``test-cfar`` (square, L-shaped and wrapping plateaus)
   * - R10
     - A residual test against the row energy alone let single targets at 10 dB request DML2, so the frame took 5.95 M cycles.
     - high
     - The request needs the residual above an energy term and a noise term, and a per-frame cap (default 2,048) bounds the angle stage.
     - ``latency`` (1,024 requests, 3,195,898 cycles); a full-size run at the request cap was not run
   * - R11
     - DML1 truncated in absolute LSBs, so the argmax matched a bit-true model in only 74.5% of cases at 10 dB for rows of 3 LSB.
     - medium
     - The row is normalized by a power-of-two block exponent before the CORDIC array.
     - ``dml-single`` (levels from 3 LSB up), ``test-dml`` (rows of 1 to 4 LSB)
   * - R12
     - SQNR as peak bin over mean error per bin proved nothing, and the stated target needed guard bits and a 21-bit phase step.
     - medium
     - SQNR is total energy over a channel's whole map, the FFTs carry four guard bits and the phase steps 24 fraction bits.
     - ``sqnr`` (74.15 dB on slot 11 near Doppler 63, from the samples at ingest's input with DC removal on), ``test-chain`` (range cube of four full-scale off-bin tones through ingest, 70 dB or more each)
   * - R13
     - A strong single target midway between two steering vectors leaves a 5% residual on the grid, more than an in-phase pair, so it was reported as two targets.
     - high
     - P1 is the interpolated peak power in both the residual test and the decision.
     - ``dml-sweep`` (99 of 99 strong single targets between grid points decide one target)
   * - R14
     - After a reset with the stream running, the next frame start began a frame on reset bases and wrote from address 0 before software had configured the block.
     - high
     - After reset all input is discarded until the first commit, and frame 0 starts at the first frame start after it.
     - ``top-late_config``
   * - R15
     - axi_rst_n alone dropped outstanding reads while the rest of the block waited for them forever.
     - high
     - axi_rst_n also resets the whole block, and every AXI VALID and READY output is low while it is asserted.
     - ``top-resets`` (``axi_rst_n`` alone), ``test-mem``
   * - R16
     - rst_n withdrew or changed AXI requests that were waiting for READY, which AXI forbids.
     - high
     - The guard registers AR, AW and W on axi_rst_n, holds an offered transfer unchanged until accepted, counts it and then drains.
     - ``test-mem`` reset cases (requests waiting for READY held), ``top-resets``
   * - R17
     - With a ring smaller than a frame, a failed write left an older record of the same frame in the entry, and software took it as new.
     - medium
     - Every entry carries a 13-bit sequence number within its frame.
     - ``top-errors``, ``test-pcw``
   * - R18
     - Pending-set writes after a commit and before the next frame start gave that frame a mix of two configurations.
     - medium
     - Pending-set writes get PSLVERR while the set is armed, STATUS.ARMED shows it, and a write in the admission cycle is judged on the state before it.
     - ``test-ctrl`` (writes while armed, write in the decision cycle of an admission), ``top-geometry``

Block-floating-point cube format
--------------------------------

The change that adds the BFP cube format was reviewed in the same way before
its RTL was written, by a reviewer who had no part in it. Both rows were fixed
in the plan before design work.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R19
     - The encoder chose its exponent from the components before rounding. A Doppler-cube cell at I = 32,760 took e = 9, rounded 63.98 up to 64 and clamped it to 63, an error of a whole step on the only cell with energy (36.3 dB for that step, 35.5 dB for the chain). With power-of-two scales alone, a peak just above 32 steps gave 34.9 dB for the chain.
     - medium
     - The scale is the smallest (e, f) at which every rounded component fits, so no clamp ever acts, and a 3-bit fraction gives the step (8 + f) x 2^(e - 3). The chain limit for the BFP format is 38 dB at the worst tone amplitude, phase and bin offset.
     - ``test-bfp`` (every scale boundary, rounding ties, -32,768, peaks just above 32 and just below 64 steps), ``formal`` (no clamp, decode within half a step), ``sqnr-bfp``
   * - R20
     - Blocks that the frame never wrote were read and checked. With N_l = 64 after a 16-bit frame or a reset, stale loops 64 to 127 of every tile had exponents above 9 with probability 6/16, every tile became a read error and the frame had no detections. With N_tx of 8 or less, a snapshot held unwritten blocks, and 85% to 98% of records came out flagged.
     - high
     - Only blocks that the frame wrote are read and checked: loops below N_l, pairs below ceil(N_tx / 2) and groups below ceil(N_tx / 4). Every other block is zero without a read.
     - ``top-bfp_geometry`` (N_tx of 1, 3, 5, 7, 8 and 12 with N_l below 128 over cube buffers filled with random data), ``top-bfp_switch`` (16-bit and BFP frames on the same slots), ``test-mem``

Doppler-division MIMO
---------------------

The change that adds DDM demultiplexing was reviewed in the same way, and both
rows were fixed in the specification before design work.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R21
     - The demultiplexer rounded its sums to 16 bits at one fixed scale. With that scale set for weak targets, a target that fills every slot (M = 12, one transmitter) clipped component by component and no flag showed it. With a scale that never clips, a 10 dB target was buried in its own rounding noise.
     - high
     - Each detection has its own exponent, taken from the leading one of the largest sum part, and every sum is rounded at that shift. The exponent goes with the row into the noise term of the DML1 residual test and into the beam SNR.
     - ``test-snap`` (full-scale single transmitter at M = 12, rows of a few LSB), ``dml-single-ddm``, ``dml-pair-ddm``, ``top-ddm_geometry`` (beam SNR and the rest of every DDM record against the model, exponents up to 5)
   * - R22
     - The CFAR noise estimate of a DDM cell sums 16 M slot channels, but each demultiplexed channel carries the noise of M of them. With the TDM conversion the noise term was 10.8 to 13.3 dB off at M = 12, and only 74% to 87% of pairs at 20 dB requested the two-target hypothesis.
     - high
     - The noise per channel of a DDM row is N x 2^(-2e) / 16. The factor 2^(-2e) is applied in the residual test and the beam SNR, the channel count stays in ``DML_TAU_NOISE`` (4,100 for a DDM frame), and the model does the same.
     - ``dml-pair-ddm``, ``test-dml``, ``top-ddm_geometry``

Elevation DML
-------------

The change that adds elevation DML was reviewed in the same way, with a
double-precision DML of an 8-element column, and the three rows were fixed in
the specification before design work.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R23
     - A detection whose snapshot read failed, or the first detection of a frame with the feature off, got its zero result at once. A computed detection's result is ready about 350 cycles after it arrives, so a skipped detection 256 cycles behind it left first, and the writer gave record i a zero elevation and record i + 1 the pair of i, with no flag. The unit was also left out of the angle stage's done and idle conditions.
     - high
     - A skipped detection's zero result leaves the unit behind the results of every detection before it. The angle stage is done, and idle for table writes, only after the writer has taken the unit's last result.
     - ``test-dmle`` (read errors right after computed detections, frames with the feature off and on in both orders, output stalls), ``top-dmle_errors`` (snapshot SLVERR on the detection after a computed one), ``top-dmle_switch`` (feature on, off and on with the angle stage overlapping the next acquisition), ``test-ctrl`` (table 7 and 8 writes refused while the angle stage runs)
   * - R24
     - A column of 6 real elements, with two words of the subarray mapped to zero-calibrated channels, kept the 8-element scale of the energy. Every single target then left a residual of about a quarter of the energy, and the ratio of the single to the pair residual was 1.01 to 1.29 for singles and 1.09 to 1.98 for pairs at 20 dB, so no threshold separated them.
     - medium
     - The frame context holds the populated element count L (3 to 8, others refused at commit). Only L elements are used, and the energy, the noise term and the pair table's cross terms are scaled by L.
     - ``dmle-single`` and ``dmle-pair`` (8 elements and a 6-element non-uniform column), ``dmle-thresholds``, ``test-dmle`` (every L from 3 to 8, elements past L ignored), ``top-dmle_lengths``, ``test-ctrl`` (LEN 0, 2, 9 and 15 refused)
   * - R25
     - The pair table formats of DML2 put the cross term a^H b / 64 on an 8-element subarray, 8 times too small, so E' - C2 was negative in 84% of pairs at 20 dB. Neighbouring vectors of a 64-vector grid have abs(beta) = 0.975 and g = 20.2, beyond the range of DML2's gain, and 11 fraction bits of g put 2.8% to 3.1% of pair indices off.
     - medium
     - The elevation cross term is a^H b / L, the gain has 5 integer and 13 fraction bits (18 bits), beta keeps 16 bits with 15 fraction bits, a degenerate pair has g = 0 and never wins, and an entry is 64 bits.
     - ``test-dmle`` (largest gain of the shipped grid, degenerate entries next to the best pair), ``dmle-model-check``, ``dmle-pair`` (98.55% and 98.15% of 2,000 pairs against double precision)

Velocity disambiguation
-----------------------

The change that adds velocity disambiguation was reviewed in the same way, with
a NumPy model of the kept map (Hann responses, NCI over 192 channels at 10 dB
per channel, 3 x 3 dilation), and the five rows were fixed in the specification
before design work.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R26
     - Hypotheses k and k + n read one kept-map cell when 128 rho n falls within a bin of a multiple of 128 and 128 mu n is under about 3 rows. The common ratios alias exactly (rho of 1 and 2 at every n, 0.5 and 1.5 at n = 2, 1.25 and 0.75 at n = 4). The tie went to the smaller wrap count, and that wrong k still rotated the snapshot: 91% of k right at rho = 1.25, K = 15 and mu = 0.004, and 22% at rho = 1.5.
     - high
     - The specification gives the rule for rho, mu and K (an alias distance of at least 3 bins or a range offset of at least 3 rows for every offset up to 2K) with good and aliasing examples. A detection with a rival candidate within ``VEL_WEAK`` of the best, an exact tie included, is weak and unresolved, with k = 0 and no rotation.
     - ``vel-wrap`` (rho and mu that keep the rule, stated in its output), ``test-vel`` and ``top-vel_alias`` (rho = 1.25 with mu = 0: the aliased detections weak and unrotated, against the model)
   * - R27
     - The largest P(k) won. A 10 dB car at range bin 100 and D = 20 (k = 0) beside a 20 dB truck at D = 34 in the same range bin, with rho = 0.9: the car's k = -1 hypothesis read the truck's previous peak, 10 dB above its own, so the car was resolved to D = -108 with no flag and its snapshot rotated off a correct azimuth. 15% to 23% of k = 0 targets with a 10 dB stronger neighbour in the bin got a wrong k.
     - high
     - A hypothesis must be a candidate, above the CFAR noise estimate by ``VEL_CAND``. The score is the distance of P(k) plus ``VEL_GAIN`` from the detection's own map entry, in map-format integers, and the smallest score wins. A rival within ``VEL_WEAK`` makes the result weak and unresolved.
     - ``vel-strong`` (at most 1% of 2,000 resolved with a wrong k), ``test-vel`` (a 10 dB stronger target in the same range bin), ``top-vel_strong``
   * - R28
     - Interleaved frames swap rho and mu every frame. A commit applies at the next frame start, and the frame-done interrupt can come about 8 ms after the frame, so a commit meant for frame n + 1 could land on n + 2 and run it with 1/rho: 8% of k right and 16% of detections resolved with a wrong k, with nothing to show it.
     - medium
     - The configuration holds one (rho, mu) pair for even and one for odd frame numbers, so one configuration serves the whole sequence. An aborted frame keeps its number, so the parity stays in step.
     - ``top-vel_frames`` (four or more interleaved frames on one configuration), ``top-vel_abort`` (an aborted frame in the sequence), ``test-vel`` (both parities)
   * - R29
     - The budget understated the latency at the request cap: Doppler 1,572,864 + ten CFAR passes 368,640 + disambiguation 126,976 + dilation 32,768 + the angle stage at the cap 2,695,168 = 4,796,416 cycles, where the plan said about 4.7 M.
     - low
     - The budget says 4.8 M at K = 15, which still meets 5,000,000.
     - ``latency-cap-vel`` (request cap and list overflow with the feature on at K = 15)
   * - R30
     - d_s = -64 with k = -15 gives -1,984, outside the stated range of at most 1,983 in magnitude.
     - low
     - The range is -1,984 to 1,983, which fits the 12-bit signed field, and the model's range checks allow -1,984.
     - ``test-vel``, ``vel-model-check`` and ``test-pcw`` (d_s = -64 with k = -15)

Checked and found consistent: the residual rotation frac(128 k phi_t) equals k t / N_tx turns for the usual phase-step table and cancels the slot error, a 3 x 3 dilation covers the rounding of rho D and of the migration for rho up to 2, 14 fraction bits of rho, the detection-stage additions of about 0.16 M cycles, the rotation in snapshot fetch under DML1's 256 cycles per detection, the kept map of 512 kbit, the stale-map rule after a reset, an abort, a frame with the feature off or a DDM frame, the kept map touched only by the detection stage, the NCI map released after the dilation pass, overflow passes before disambiguation, the rotation after the BFP decode, and the single-target figure at a good ratio.

Injected-tone self-test
-----------------------

The change that adds the injected-tone self-test was reviewed in the same way,
with a NumPy check of the hypothesis rule and of the tone's accuracy against the
size of its sine table, and the five rows were fixed in the specification before
design work.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R31
     - The snapshot rotation of velocity disambiguation was never exercised by a self-test: generated frames ran with the feature off, and an added tone was resolved to k = 0, so a stuck bit in its sine table or multiplier went unseen. In add mode with rho = 0.512 and mu = 0.002 (which keep the specification's rule) and K = 15, a tone at Doppler bin -15 was resolved by its own previous peak to k = -4 (D = -527), rotated by t / 3 turns per slot, and failed the cell check in every other frame on a healthy block.
     - high
     - In a frame with the tone on and the feature on, the detection at the tone cell takes the programmed wrap count ``CHECK_CELL.K`` as resolved, without the hypothesis test, and software programs beta for the unwrapped bin, so the rotation is covered by the records signature and the cell check. Other detections of a generated frame are unresolved, and generated frames never touch the kept map.
     - ``top-tone_vel`` (generated frames with a wrap count of 0, a positive and a negative value, records and signatures against the model), ``top-tone_add`` (add mode on an interleaved sequence at rho 0.512 and 1/0.512 with mu 0.002, every tone record resolved with its wrap count and its check passing), the fault-detection run of the mutant rows in snapshot fetch
   * - R32
     - Records of a generated frame carried no flag, only the frame context and the summary did. Software that consumes records on the coalesced record interrupt passed a synthetic pair to tracking before the summary arrived.
     - medium
     - Every record of a generated frame has the generated flag in bit 224.
     - ``top-tone_gen`` and ``top-tone_add`` (the flag on every record of a generated frame and on no record of a stream frame), ``test-pcw``
   * - R33
     - In add mode, a dense live frame whose overflow selection dropped the tone's detection, or a live frame aborted by a stream glitch, was reported as a failed self-test with an interrupt, like a datapath fault.
     - medium
     - The cell check has four outcomes (passed, failed, not made because the frame was aborted, not made because the overflow dropped the tone), and CFAR notes whether the tone cell was detected and kept. Only a failure sets ``IRQ_STATUS.SELFTEST``.
     - ``top-tone_notmade`` (list overflow that drops the tone and an aborted frame in add mode, both not made with their reason and no interrupt, against the model), ``test-cfar``, ``test-pcw``
   * - R34
     - The velocity section still tagged the kept map with the frame number and called it unusable after a frame with the feature off in between, while the self-test section let a stream frame use the map across a generated frame. RTL and model written from different sections would disagree on frame n + 2 after stream frame n and generated frame n + 1.
     - low
     - The kept map is tagged with the stream frame count, and its adjacency and the rho and mu parity follow that count. The velocity section and the errors table say that generated frames do not count.
     - ``top-tone_add`` (a generated frame between two interleaved stream frames, the next stream frame resolved with the right parity, against the model), ``test-vel``
   * - R35
     - A single sine lookup that reaches the tone's 85 dB target needs 2^16 points per turn (83.5 dB at 2^15 and 86.7 dB at 2^16 with 16-bit entries), a table of at least 256 kbit that the budget left out.
     - low
     - The tone uses the Doppler stage's quarter-wave table of 257 entries with its first-order correction, and the budget counts its multiplies.
     - ``tone-sqnr`` (at least 85 dB with the noise off and a full-scale weight)

Checked and found consistent: the generated frame's duration (6,291,456 samples, 10.5 ms at one sample per cycle), the rates of the generator, ingest and range FFT, CRC-32 over 256 bits at one beat per cycle, the frame latency of a generated frame and with add mode on, one signature accumulator per stage with the result kept with the slot until the summary, deterministic signatures in the 16-bit and BFP formats, in DDM and with an odd ``N_tx``, the request waiting behind a live frame in progress or a frame start waiting for admission, two frames in flight, the reset of a pending request, DDM transmit codes through the weights, a snapshot read error on the tone's record failing the check, outstanding writes, and the rho and mu parity over stream frames.
