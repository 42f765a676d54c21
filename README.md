# Motueka-RSP

Motueka-RSP is a 4D imaging-radar processing block. It takes the raw chirps of a
cascaded 12-transmit, 16-receive TDM-MIMO or DDM-MIMO front end on an AXI4-Stream port,
builds a range cube and a Doppler cube in external memory, detects targets with
CFAR and writes a point cloud into a descriptor ring. Every detection gets a
deterministic maximum-likelihood (DML) azimuth estimate for one or two targets
over 256 calibrated steering vectors, and a frame can also ask for a DML
elevation estimate of one or two targets over 64 vectors of an elevation column
and for velocity disambiguation across interleaved frames. An injected-tone
self-test lets software check the whole chain with a synthetic target, in
frames of its own or added to live frames.
The block runs on one clock and is written in SystemVerilog for a 600 MHz
target on ASAP7.

```
  AXI4-Stream                                                      APB4     irq
  samples  ──> ingest ──> range FFT ──┐                              │        ▲
               (DC, clip,  (window,   │                         ┌────┴────────┴──┐
               interference) 256 pt)  │                         │ sequencer and  │
                 ▲                    ▼                         │ registers      │
  tone generator ┘            ┌──────────────┐   AXI4 256-bit   └───────┬────────┘
  (generated frames,          │ cube memory  │ <──────────────> LPDDR5  │ contexts,
   tone and noise)            │ engine, port │                          │ stage start
                              │ guard, cube  │                          ▼ and release
                              │ signatures   │
                              └──────────────┘
        range cube ──> Doppler ──> Doppler cube       NCI map ──> CFAR ──────> detection list
                       (2 x 128 pt, TDM phase,                   (CA/OS, local     (with wrap
                        NCI power)                                max, 4,096 cap)   counts)
                                                                   │     ▲
                                                                   ▼     │
                                                         velocity disambiguation
                                                         (kept dilated map of the
                                                          frame before, 2K + 1
                                                          hypotheses per detection)
        detection list ──> snapshot fetch ──> beamformer ───────────┐
                           and calibration ──> DML1 ──> DML2 ───────┼──> point-cloud writer ──> ring
                           (wrap      │       (64 CORDIC  (32 pair  │
                            rotation) │        rotators)   lanes)   │
                                      └──────> elevation DML ───────┘
                                              (8 rotators, 8 pair lanes)
```

## Features

- AXI4-Stream input of two samples per beat with line-order and length checks,
  frame aborts, per-line DC removal into 17-bit samples (so that the mean of a
  full-scale line never clips it), clip flags and interference zeroing with a
  raised-cosine taper.
- 256-point radix-2^2 range FFT at one sample per cycle and two 128-point
  Doppler pipelines at two samples per cycle each, with programmable windows,
  shift schedules and TDM-MIMO phase correction.
- Cube memory engine with five AXI IDs, 32 reads and 32 writes outstanding,
  corner-turn tiling, buffer ownership checks and an AXI port guard that keeps
  the bus legal through a block reset.
- NCI map in a 16-bit floating format, CA and OS CFAR at one cell per cycle,
  local-maximum grouping and a 4,096-entry list with a deterministic lowest-SNR
  drop.
- Snapshot fetch with 16 reads in flight, per-channel calibration, a 64-point
  azimuth and 8-point elevation beamformer.
- Single-target DML with 64 fixed-angle CORDIC rotators driven by a direction
  table, one steering vector per cycle, refinement and a residual test; two-target
  DML with 32 lanes over stored products and a per-pair cross-term table.
- Descriptor ring with frame and sequence numbers in every entry, interrupt
  coalescing, shadowed configuration with two table sets, and error status.
- Block-floating-point (BFP) cube format, chosen per frame by `CUBE_FORMAT`:
  16 receivers of one slot share a scale in one 32-byte block with 7-bit
  mantissas, which halves the footprint and the memory traffic of both cubes.
  Only the blocks that a frame wrote are read, a block with a bad exponent is
  handled as a read error and counted, and frames of both formats can be in
  flight together. The 16-bit format stays the default.
- Doppler-division MIMO (DDM), chosen per frame by `MIMO_MODE`: every
  transmitter is on in every chirp with its own phase code, and the frame is
  stored and detected as a TDM frame of M sub-bands. Snapshot fetch
  demultiplexes each detection with 16 complex multiply-accumulate lanes, picks
  the rotation of the transmitters from the power of the empty sub-bands, scales
  the channels by a per-detection exponent that the beamformer SNR and the DML1
  residual test take into account, and the record carries the full Doppler
  index in 128 M bins, the rotation, the exponent and a weak-rotation flag.
  Frames of both modes and both cube formats can be in flight together, and TDM
  frames are unchanged by the DDM mode.
- Elevation DML, chosen per frame by `DMLE_CTRL`: every detection gets a
  deterministic maximum-likelihood elevation of one or two targets from the 3 to
  8 populated elements of a vertical column of virtual channels, which
  separates a car under a bridge or a target and its mirror image off the road.
  A new unit sweeps 64 elevation steering vectors through 8 fixed-angle CORDIC
  rotators, refines the argmax, evaluates all 2,016 pairs from the stored
  products with 8 lanes and per-pair cross terms for the calibrated column, and
  decides between one and two targets, at one detection per 256 cycles. Records
  carry the count, the vector indices, the refinement and an edge flag, and the
  summary counts the two-target decisions. Frames with the feature off, in
  either MIMO mode and cube format, are unchanged by it.
- Velocity disambiguation across interleaved frames, chosen per frame by
  `VEL_CTRL`: software alternates the chirp-loop period between frames, and
  every detection of a TDM frame is tested for its wrap count k (up to ±15)
  against a dilated copy of the previous frame's NCI map, which a new unit keeps
  on chip. A detection is resolved only when one hypothesis stands out, so an
  aliasing choice of periods or a crowded range bin gives an unresolved or weak
  detection, never a wrong correction. Snapshot fetch rotates each slot of a
  resolved detection by the phase that the wrapped TDM correction left, so the
  beamformer and every DML unit see the snapshot of the unwrapped velocity.
  Records carry the unwrapped Doppler index and resolved and weak flags, and
  the summary counts the resolved records. The ratio of the loop periods and
  the range migration are programmed for even and odd stream frame counts, so
  one configuration serves the whole sequence. Frames with the feature off, in
  either MIMO mode and cube format, are unchanged by it.
- Injected-tone self-test: a new tone generator makes the samples of a point
  target or a pair (weights per virtual channel, exact phase, a quarter-wave
  sine with first-order correction, optional noise from a seeded generator),
  and ingest adds them after its line checks, so every stage of the chain sees
  them. Software requests a generated frame with `CTRL.SELFTEST`, which the
  block takes from the generator instead of the stream at the next frame
  boundary, or adds the tone to live frames with `TONE_CTRL.ADD`. The block
  keeps CRC-32 signatures of every frame's range-cube, Doppler-cube and record
  writes, compares them with expected values, checks the records at the tone
  cell, reports the outcomes in the summary and `STT_STATUS`, and raises an
  interrupt on a failure. Records of generated frames carry a flag, and
  velocity disambiguation counts stream frames only. Frames with the tone off,
  in sequences without generated frames, are unchanged by it.

The specification is in `doc/interface.rst` (ports, registers, memory and ring
layouts) and `doc/datapath.rst` (the arithmetic of every unit). The register
header for software is `sw/mrs_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the shipped build), `coverage`
(every unit test and the top-level CI tests, once each and in parallel, in
Verilator with assertions on and random initial state, measuring line, branch
and cover-point coverage), `elab` (the whole design read by synthesis, which
refuses latches, combinational loops and undriven or multiply driven nets),
`formal` (the proofs in `dv/formal`) and `mutants` (the deliberate test bugs of
`dv/mutants/mutants.tsv`, each applied to a copy). `make test` runs the same
tests without coverage. The coverage target fails below 90% of lines or
branches, on a cover point that is not hit and on a failing test. The test plan
with its cover points is `doc/test_plan.rst`. The team's own tools and the
targets that call them are described in `tools/README.rst`.

`.ci/run` installs the packages the checks use and runs `make ci`. Its run time
on this 8-core machine is given in the results below.

Other targets measure the figures below or run longer checks: `sqnr`,
`sqnr-bfp`, `doppler-rate`, `doppler-rate-bfp`, `dml-psnr`, `dml-single`,
`dml-single-bfp`, `dml-pair`, `dml-pair-bfp`, `dml-sweep`, `latency`,
`latency-bfp`, `latency-cap`, `latency-cap-bfp`, `top-overflow`,
`top-overflow_bfp`, `dml-single-ddm`, `dml-pair-ddm`, `ddm-rotation`,
`dml-psnr-ddm`, `latency-ddm`, `latency-ddm-bfp`, `latency-cap-ddm`,
`top-overflow_ddm`, `top-ddm_sweep`, `dmle-psnr`, `dmle-single`,
`dmle-single-bfp`, `dmle-single-ddm`, `dmle-pair`, `dmle-pair-bfp`,
`dmle-pair-ddm`, `dmle-thresholds`, `latency-dmle`, `latency-dmle-bfp`,
`latency-dmle-ddm`, `latency-cap-dmle`, `vel-wrap`, `vel-wrap-bfp`, `vel-strong`,
`vel-dml-single`, `vel-dml-pair`, `latency-vel`, `latency-vel-bfp`,
`latency-cap-vel`, `tone-sqnr`, `tone-frames`, `latency-tone`, `latency-add`,
`fault-detect`, `top-resets-all`, `top-model-full`, `synth`,
`synth-unit UNIT=<unit>`, `pnr UNIT=<unit>`, `equiv UNIT=<unit>`, `gate-test`
and `gate-xstart`.

## Layout

The block has about 1,200,000 cells, so layout takes it unit by unit, every unit
at full size, from one configuration and one SDC file (`syn/layout/config.mk`
and `syn/mrs_top.sdc`). Each unit is synthesized in its place inside `mrs_top`
and laid out alone, with the block's port budgets on its ports. The range FFT
and the writer are laid out at 25% utilization, the range FFT for the routing
channels between its register files and the writer for the pin positions of
its ports, and the other units at 30%. The whole block is synthesized and timed
by `make synth`. See `syn/layout/README.rst`.

Every unit was laid out by `make pnr UNIT=<unit>` and compared with its RTL by
`make equiv UNIT=<unit>`, for release 1.5 and, for ingest and the range FFT,
again on the 17-bit sample link between them (732a30c). Every net is routed in
every unit. Slack is in ps, at the slow (WC) and fast (BC) corners of ASAP7.
The commit column names the commit that was laid out. The RTL of each unit at
its commit is that of main, except the ID value in ctrl, which changed at
06d7ebe, because the package change of 732a30c touches only the sample link
between ingest and the range FFT.

| Unit | Layout cells | RAM macros | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Equivalence | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| dml2 | 297,954 | 144 | 0 | 126.2 | 20.6 | 491.9 | 5.9 | equivalent | f88a4c9 |
| dml1 | 216,435 | 16 | 0 | 69.6 | 31.6 | 209.9 | 13.7 | equivalent | f88a4c9 |
| doppler | 201,049 | 98 | 0 | 104.3 | 16.6 | 583.0 | 10.1 | equivalent | f88a4c9 |
| dmle | 175,472 | 8 | 0 | 148.0 | 32.9 | 557.0 | 9.7 | equivalent | f88a4c9 |
| snap | 119,600 | 17 | 0 | 134.5 | 35.0 | 216.8 | 11.2 | equivalent | 06d7ebe |
| range_fft | 88,265 | 77 | 0 | 175.3 | 42.0 | 638.5 | 13.6 | equivalent | 732a30c |
| cfar | 51,889 | 152 | 0 | 117.0 | 36.0 | 477.8 | 13.8 | equivalent | d368ec1 |
| mem | 38,434 | 0 | 0 | 178.8 | 38.2 | 233.6 | 23.2 | equivalent | d368ec1 |
| bf | 33,495 | 1 | 0 | 161.6 | 38.3 | 687.3 | 12.1 | equivalent | f88a4c9 |
| vel | 23,682 | 32 | 0 | 197.7 | 42.5 | 244.8 | 15.0 | equivalent | d368ec1 |
| ingest | 21,941 | 2 | 0 | 105.0 | 41.2 | 198.8 | 12.8 | equivalent | 732a30c |
| tone | 15,786 | 2 | 0 | 187.9 | 20.5 | 620.5 | 14.1 | equivalent | d368ec1 |
| ctrl | 14,925 | 0 | 0 | 168.4 | 47.2 | 231.5 | 28.0 | equivalent | d368ec1 |
| pcw | 7,555 | 0 | 0 | 96.2 | 48.5 | 194.0 | 25.0 | equivalent | 69909e1 |

## Measured results

The format column names the cube format and, for a DDM figure, the MIMO mode;
a figure without DDM is a TDM frame. Accuracy figures marked as model figures
come from the bit-accurate reference model, whose DML, demultiplexer and cube
arithmetic the top-level tests check bit for bit against the RTL.

| Figure | Format | Target | Measured | Make target |
| --- | --- | --- | --- | --- |
| Range-Doppler chain SQNR, off-bin full-scale tone (range bin 40.37), slot 11 near Doppler 63, from the samples at ingest's input through ingest at its reset settings (DC removal on), the range FFT and the Doppler stage, against double precision with the exact line mean removed | 16-bit | at least 70 dB | 74.15 dB (73.71 to 74.33 dB over the 12 slots) | `sqnr` |
| Range-cube SQNR of four full-scale off-bin tones (range bins 40.37, 63.48, 58.60 and 87.61) through ingest at its reset settings, in CI | 16-bit | at least 70 dB | 80.47 to 80.85 dB, worst line 79.76 dB | `test-chain` |
| Range-Doppler chain SQNR, worst channel over 60 tones (0 to -30 dB, five range and Doppler bin offsets, two phases), from the samples at ingest's input (model) | BFP | at least 38 dB | 37.18 dB, missed (see known issues); 39.13 dB over all channels together; range-cube encode alone 42.00 dB, Doppler-cube encode alone 38.99 dB; the 16-bit chain of the same run 74.15 dB on the tone of `sqnr`, equal to the RTL | `sqnr-bfp` |
| DML scalar-product PSNR over all 256 vectors | both | at least 90 dB | 99.13 dB | `dml-psnr` |
| DML scalar-product PSNR of demultiplexed rows (model), against the full scale of 2^19 | DDM, both | at least 90 dB | 119.17 dB at M = 12, 119.70 dB at M = 3 (101.6 and 105.2 dB against the rows' own peak) | `dml-psnr-ddm` |
| Single-target argmax equal to the double-precision model at 10 dB | 16-bit | at least 99%, rest within one index | 100% of 1,050 | `dml-single` |
| Single-target argmax, snapshots through the BFP encode and decode (model) | BFP | at least 99%, rest within one index | 100% of 1,050 | `dml-single-bfp` |
| Single-target argmax at 10 dB per demultiplexed channel, Doppler over the whole unambiguous range (model) | DDM, both | at least 99%, rest within one index | M = 12, N_ddm = 11: 100% of 900 in both formats; M = 3, N_ddm = 2: 100% (16-bit) and 99.81% (BFP) of 1,050; none beyond one index | `dml-single-ddm` |
| Two-target decision and indices, pairs 0.7 beamwidths apart at 20 dB | 16-bit | at least 98% of 2,000 | 99.60% (model decides two in 100%) | `dml-pair` |
| Two-target decision and indices, snapshots through the BFP encode and decode (model) | BFP | at least 98% of 2,000 | 98.65% (double precision decides two in 100%) | `dml-pair-bfp` |
| Two-target decision and indices, DDM pairs 0.7 beamwidths apart at 20 dB (model) | DDM, both | at least 98% of 2,000 | M = 12, N_ddm = 11: 99.50% (16-bit), 98.95% (BFP); M = 5, N_ddm = 4: 99.75%, 99.05%; hypothesis requested in 100%, double precision decides two in 100% | `dml-pair-ddm` |
| Rotation q0 equal to the true one, single targets at 10 dB per demultiplexed channel over the whole unambiguous range (model) | DDM, both | at least 99% | 100% of 2,000 at M = 12, N_ddm = 11 and at a small M, in both formats, full Doppler index right in every case | `ddm-rotation` |
| Elevation scalar-product PSNR, 400 full-scale columns, L = 8 (model) | all | at least 90 dB | 93.18 dB | `dmle-psnr` |
| Elevation argmax equal to the double-precision elevation DML at 10 dB per channel, targets over the grid (model) | 20-bit elements | at least 99%, rest within one index | 100.00% (8-element column) and 99.90% (6-element non-uniform column) of 1,050, none beyond one index; edge flag set for 20 of 20 targets at the grid ends | `dmle-single` |
| The same through a 16-bit snapshot, and after the BFP encode and decode (model) | 16-bit, BFP | at least 99%, rest within one index | 99.90% (16-bit) and 99.71% (BFP) on both columns | `dmle-single-bfp` |
| The same in a DDM frame, M = 12, N_ddm = 11, 6-element column (model) | DDM, both | at least 99%, rest within one index | 100.00% (16-bit), 99.56% (BFP) | `dmle-single-ddm` |
| Elevation two-target decision and both indices, equal-power coherent pairs 0.7 elevation beamwidths apart at 20 dB, uniform relative phase, 2,000 trials (model) | 20-bit elements | at least 98% | 98.55% (8-element column, double precision decides two in 99.95%), 98.15% (6-element column, 99.55%) | `dmle-pair` |
| The same through a 16-bit snapshot and after the BFP encode and decode (model) | 16-bit, BFP | at least 98% | 8-element column: 98.30% (16-bit), 95.25% (BFP), missed; 6-element column: 97.55% (16-bit), 93.45% (BFP), missed (see known issues) | `dmle-pair-bfp` |
| The same in a DDM frame, M = 12, N_ddm = 11, 6-element column (model) | DDM, both | at least 98% | 98.00% (16-bit), 88.75% (BFP), missed; double precision decides two in 93.00% (see known issues) | `dmle-pair-ddm` |
| Wrap count equal to the scene's, single targets at 10 dB per channel, K = 15, velocities over the whole span in both directions, range migration between frames, rho 0.9 / 1/0.9 and mu 0.004 / 0.0044 (even / odd frames, which keep the specification's rule) (model) | 16-bit | at least 99% of 2,000 | 100.00%, none unresolved or weak, no wrong k | `vel-wrap` |
| The same through the BFP encode and decode (model) | BFP | at least 99% of 2,000 | 100.00%, none unresolved or weak, no wrong k | `vel-wrap-bfp` |
| Wrong resolved wrap count with a second target 10 dB stronger at a random velocity in the same range bin (model) | 16-bit | at most 1% of 2,000 | 0.95% (weaker target resolved right in 83.40%, unresolved 2.80%, weak 1.90%, missed by CFAR in 257 trials; stronger target never wrong) | `vel-strong` |
| DML1 argmax of single targets beyond the unambiguous span (k not zero) at 10 dB, feature on, against double-precision DML on the exactly compensated snapshot (model) | 16-bit | at least 99%, rest within one index | 99.90% of 2,000, none beyond one index (6.00% with the feature off) | `vel-dml-single` |
| Two-target decision and both indices, coherent pairs 0.7 beamwidths apart at 20 dB beyond the span, feature on (model) | 16-bit | at least 98% of 2,000 | 99.55%, double precision decides two in 100% (5.75% with the feature off) | `vel-dml-pair` |
| Demultiplexer cycles per detection, M = 12, memory latency 80 to 120 | DDM, both | at most 256 | 159 (TDM snapshots unchanged at 72) | `test-snap` |
| Elevation DML cycles per detection, 24 computed detections back to back, no stalls | all | at most 256 | 256.0 | `test-dmle` |
| Frame latency, full-size frame, 4,096 detections with 1,024 two-target, memory latency 80 to 120, range cube preloaded and the streamed frame cut to N_s = 2 | 16-bit | at most 5,000,000 cycles | 3,197,609 cycles, 4,096 records bit-exact | `latency` |
| The same frame | BFP | at most 5,000,000 cycles | 3,197,775 cycles, 4,096 records bit-exact | `latency-bfp` |
| Frame latency at the request cap, full-size frame, 7,977 candidates with 4,096 kept, all wanting two targets and 2,048 requested, memory latency 80 to 120 | 16-bit | at most 5,000,000 cycles | 4,505,204 cycles, 4,096 records and the summary bit-exact | `latency-cap` |
| The same frame | BFP | at most 5,000,000 cycles | 4,505,449 cycles, 4,096 records and the summary bit-exact | `latency-cap-bfp` |
| Frame latency, full-size DDM frame (M = 12, N_ddm = 11, N_l = 128, 256 range bins), 4,096 detections with 1,024 two-target, memory latency 80 to 120 | DDM, 16-bit | at most 5,000,000 cycles | 3,200,094 cycles, 4,096 records bit-exact | `latency-ddm` |
| The same frame | DDM, BFP | at most 5,000,000 cycles | 3,200,310 cycles, 4,096 records bit-exact | `latency-ddm-bfp` |
| Frame latency at the request cap with list overflow, the same DDM geometry, 8,080 candidates with 4,096 kept, 2,048 requested | DDM, 16-bit | at most 5,000,000 cycles | 4,505,447 cycles, 4,096 records and the summary bit-exact | `latency-cap-ddm` |
| Frame latency with elevation DML on (8-element column), the full-size frame of `latency`, 4,096 detections with 1,024 two-target requests | 16-bit | at most 5,000,000 cycles | 3,197,717 cycles, 4,096 records bit-exact, 845 with two elevation targets | `latency-dmle` |
| The same frame | BFP | at most 5,000,000 cycles | 3,197,944 cycles, 4,096 records bit-exact, 845 with two elevation targets | `latency-dmle-bfp` |
| The same with the DDM frame of `latency-ddm` (6-element column) | DDM, 16-bit | at most 5,000,000 cycles | 3,200,087 cycles, 4,096 records bit-exact, 840 with two elevation targets | `latency-dmle-ddm` |
| Frame latency at the request cap with list overflow and elevation DML on, the frame of `latency-cap` | 16-bit | at most 5,000,000 cycles | 4,505,331 cycles, 4,096 records and the summary bit-exact, 2,048 requested, 3,351 with two elevation targets | `latency-cap-dmle` |
| Frame latency with velocity disambiguation on at K = 15, full-size frame of 4,096 detections with about 1,024 two-target, memory latency 80 to 120, measured on the third of three frames (off, on without a kept map, on with the map of the frame before) | 16-bit | at most 5,000,000 cycles | last record and summary at 3,373,184 cycles, 12,288 records bit-exact, 4,058 of 4,096 resolved with the scene's k and 38 weak; the test's check of the interrupt of the earlier frames failed on a race of the test, which is mended; the mended run was not completed, so the interrupt time of this frame was not taken (see known issues) | `latency-vel` |
| The same frame | BFP | at most 5,000,000 cycles | 3,373,409 cycles, 12,288 records bit-exact, 4,058 resolved with the scene's k | `latency-vel-bfp` |
| Frame latency at the request cap with list overflow and velocity disambiguation on, the frame of `latency-cap` | 16-bit | at most 5,000,000 cycles | 4,514,776 cycles, 12,288 records and the summaries bit-exact, 8,150 candidates with 4,096 kept, 2,048 requested; the run's own resolution check failed on a fault of the test, since mended and not run again (see known issues) | `latency-cap-vel` |
| Detection-stage cycles that the two passes add at K = 15 and 256 range bins, from `STATUS.DETECT_BUSY` in the runs above | both | (2K + 1) per detection and N_r x 128, about 0.16 M | 159,900 (31 x 4,096 + 256 x 128 = 159,744, and 156 cycles of pipeline and hand-over) | `latency-vel` |
| Injected tone against a double-precision tone of the same parameters, noise off, full-scale weights, 10 settings of alpha and beta with N_s of 256, including settings that wrap | all | at least 85 dB | 95.85 dB in the worst setting (range bin 10.3, beta 0), 95.9 to 98.5 dB in the others; the model's tone bit-exact with an independent NumPy implementation in every case | `tone-sqnr` |
| Generated frames of a single target at 10 dB per channel and of an equal-power coherent pair 0.7 beamwidths apart at 20 dB, on-grid and off-grid azimuths, 16 frames | 16-bit | records bit-exact with the model and the tone-cell check passing in every frame | 16 of 16 frames bit-exact with the model, cubes included, with every check passing; DML1 argmax equal to double-precision DML on the same samples in 8 of 8 single-target frames, and the decision and both indices in 8 of 8 pair frames (cfe4601, RTL of 732a30c) | `tone-frames` |
| Share of the datapath mutant rows (ingest, range FFT, Doppler, CFAR, snapshot fetch, beamformer, DML1, DML2, elevation DML) that make a signature or the cell check fail on a short set of generated frames | all | at least 80% | not measured: 2 of the 53 rows were run (m14 and m19), and the self-test passed on both; a row takes about ten minutes (see known issues) | `fault-detect` |
| Frame latency of a full-size generated frame, from its last generated sample to its last record and interrupt | 16-bit | at most 5,000,000 cycles | 1,616,773 cycles to the last record and summary, 1,616,795 to the interrupt, one record bit for bit with every check passing (aeccdb2, RTL of 732a30c) | `latency-tone` |
| Frame latency of the full-size frame of `latency` with add mode on | 16-bit | at most 5,000,000 cycles | 3,197,579 cycles to the last record and summary, 3,197,598 to the interrupt, 4,096 records bit for bit with the tone-cell check passing (aeccdb2, RTL of 732a30c) | `latency-add` |
| Doppler cycles per tile (16-bit) or per 4,096 samples (BFP), memory latency 80 to 120, one beat per cycle shared | both | 1,024 | 16-bit 1,025.2 over a whole frame and 1,024.0 in steady state; BFP 1,025.1 and 1,024.1 | `doppler-rate`, `doppler-rate-bfp` |
| AXI beats of a full-size frame (`latency` runs): range-cube writes, tile reads, Doppler-cube writes, snapshot reads | both | BFP half of 16-bit | 16-bit 786,432, 786,432, 786,432 and 98,304; BFP 393,216, 393,216, 393,216 and 49,152; the same in the DDM runs | `latency`, `latency-bfp`, `latency-ddm`, `latency-ddm-bfp` |
| Line and branch coverage of the RTL, CI tests | all | 90% each, every cover point hit | 98.4% of lines, 99.5% of branches, 103 of 103 cover points hit, 61 checks (4f33674) | `coverage` |
| Setup slack at 600 MHz, ASAP7 slow corner, full-size block before layout, register paths lengthened by 5%, worse of the layout estimate and the summary of synthesis | all | 0 ps or more at both efforts | high effort (default): +0.02 ps by the estimate and +3 ps by the summary, on a complex multiplier, with the reset gates of the AXI port met (the closest by 9.8 ps), 1,204,359 cells, 549 RAM macros; medium effort: -15.0 ps by the estimate and the summary, missed on the Doppler BFP encoder, 1,216,031 cells (both on 732a30c, see known issues) | `synth` |
| Setup slack of every unit, before layout, as above | all | 0 ps or more | every unit but snap meets: ingest 3.5, range_fft 11.2 ps (732a30c), tone 3.1, mem 5.5, pcw 5.9, ctrl 45.8, cfar 0.9, vel 1.5 ps (d368ec1), dml2 1.5, dml1 0.2, dmle 0.8, doppler 0.6, bf 0.1 ps (f88a4c9); snap misses by 1.8 ps on a DDM lane multiplier whose RTL did not change since release 1.4 (d368ec1, see known issues) | `synth-unit UNIT=<unit>` |
| Layout of every unit, slow and fast corners | all | all nets routed, no DRC, no negative setup or hold slack | all fourteen units at full size on the commits of the layout table: every net routed, 0 router DRC, worst setup 69.6 ps (dml1) and worst hold 5.9 ps (dml2, fast corner); the new tone generator 187.9 ps setup and 14.1 ps hold at their worst | `pnr UNIT=<unit>` |
| Routed netlist of each unit against the RTL | all | equivalent | all fourteen equivalent | `equiv UNIT=<unit>` |
| Synthesized block through a top-level test (`frames` on a short case of two frames in each format, in DDM, with elevation DML and with velocity disambiguation) | all | records and cubes equal to the model | netlist of 732a30c: 16-bit case, 4 records, 4,160 units per frame, 332,990 cycles in 19 min, equal (its second frame has mean-free samples beyond 16 bits in all 128 lines); other cases not run on this netlist. Netlist of d902ae1: velocity disambiguation, 8 records of two interleaved frames with the second resolving k of 1, -2, 0 and -1, 2,176 units per frame, 384,217 cycles in 49 min; 16-bit: 4 records, 4,160 units per frame, 332,990 cycles in 44 min; BFP: 5 records, 2,080 units per frame, 331,793 cycles in 44 min; all equal. DDM and elevation DML cases not run on that netlist (they passed on the netlist of 0843000, release 1.3). The generated-frame case (`tone_commit`) not run at all (see known issues) | `gate-test` |
| Synthesized block started from X, control outputs after reset | all | every control output known | every control output known after a 1-cycle and a 4-cycle reset (2,152 and 2,155 cycles, netlist of 732a30c) | `gate-xstart` |
| Deliberate one-line RTL faults caught by their tests | all | 30, then six for the BFP format, eight for DDM, eight for elevation DML, eight for velocity disambiguation and eight for the self-test, at most two waived | 67 killed, 1 waived as proved equivalent (m29), 68 of 68 (4f33674); m45 and m48 are killed by the row exponent proof | `mutants` |
| Formal proofs (FIFO, divider, snapshot order, port guard, ring, list selection, CFAR list bound, BFP encode and decode, DDM rotation pick, DDM row exponent, elevation pair schedule, split event counter, velocity pass control, ownership of the input in generated frames) | all | all pass | 21 of 21 pass (4f33674) | `formal` |
| `.ci/run` on a clean clone with an empty HOME, 8-core machine | all | about 30 minutes | 1,792 s on commit 4f33674 with the stages side by side (lint 20 s, elab 2 s, formal 161 s, mutants 965 s, coverage 1,789 s; 152 checks passed), with nothing else running on the machine | `.ci/run` |

Release 1.5 (tag v1.5) has the RTL of commit 06d7ebe. Since then, the sample
link from ingest to the range FFT carries 17-bit samples (732a30c), which
changes ingest, the range FFT and the package. A line whose mean-free samples
fit in 16 bits gives the same cubes and records as before. Later commits change
only tests, scripts and documents, so the RTL of main is that of 732a30c. These
figures were measured on it: `sqnr` and `test-chain` (testbench of 50a96d3),
`sqnr-bfp` (model of 04b5bc6), the unit synthesis, layout and equivalence runs
of ingest and the range FFT, `make synth`, `gate-xstart`, the 16-bit case of
`gate-test`, `latency-tone`, `latency-add`, `tone-frames`, and coverage,
formal, mutants and the CI time from the `.ci/run` named in the table.
`tone-sqnr` ran on the model and NumPy reference of a3094ec with the tone of
2c59c96, before the 17-bit link. The other rows keep the figures of earlier
releases and name them where they differ: the latency runs with the self-test
off, `latency-cap-vel`, `latency-vel-bfp`, `dml-psnr`, `dml-single`,
`dml-pair`, `dml-sweep`, `doppler-rate`, `doppler-rate-bfp`, the cycles per
detection of `test-snap` and `test-dmle`, and every model figure of the
earlier features (see known issues). The DML accuracy figures start from
snapshots, so they do not pass through DC removal. Frames with the tone off are
checked bit for bit against the model by every older top-level test.

## Known issues

See `doc/known_issues.rst`.
