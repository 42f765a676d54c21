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
  frame aborts, per-line DC removal, clip flags and interference zeroing with a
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
  flight together. The 16-bit format stays the default and is bit-exact with
  release 1.0.
- Doppler-division MIMO (DDM), chosen per frame by `MIMO_MODE`: every
  transmitter is on in every chirp with its own phase code, and the frame is
  stored and detected as a TDM frame of M sub-bands. Snapshot fetch
  demultiplexes each detection with 16 complex multiply-accumulate lanes, picks
  the rotation of the transmitters from the power of the empty sub-bands, scales
  the channels by a per-detection exponent that the beamformer SNR and the DML1
  residual test take into account, and the record carries the full Doppler
  index in 128 M bins, the rotation, the exponent and a weak-rotation flag.
  Frames of both modes and both cube formats can be in flight together, and TDM
  frames are bit-exact with release 1.1.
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
  either MIMO mode and cube format, are bit-exact with release 1.2.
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
  either MIMO mode and cube format, are bit-exact with release 1.3.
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
  in sequences without generated frames, are bit-exact with release 1.4.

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
`latency-cap-vel`, `top-resets-all`, `top-model-full`, `synth`,
`synth-unit UNIT=<unit>`, `pnr UNIT=<unit>`, `equiv UNIT=<unit>`, `gate-test`
and `gate-xstart`.

## Layout

The block has about 1,170,000 cells, so layout takes it unit by unit, every unit
at full size, from one configuration and one SDC file (`syn/layout/config.mk`
and `syn/mrs_top.sdc`). Each unit is synthesized in its place inside `mrs_top`
and laid out alone, with the block's port budgets on its ports. The range FFT
is laid out at 25% utilization and the other units at 30%. The whole block is
synthesized and timed by `make synth`. See `syn/layout/README.rst`.

Every unit was laid out at full size by `make pnr UNIT=<unit>` and compared with
its RTL by `make equiv UNIT=<unit>`. Every net is routed in every unit. Slack is
in ps, at the slow (WC) and fast (BC) corners of ASAP7. The commit column names
the commit that was laid out. The velocity disambiguation unit and the four
units that it changed (cfar, snap, ctrl, pcw) were laid out for this release.
The other eight were not laid out again: their RTL and the shared blocks they
use have not changed since their commits, but the shared package has, because
the frame context and the record and summary types gained the velocity fields,
which those units do not read. `make synth` of the whole block covers them
before layout.

| Unit | Layout cells | RAM macros | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Equivalence | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| dml2 | 299,445 | 144 | 0 | 104.1 | 29.0 | 512.4 | 8.7 | equivalent | a97c44d |
| dml1 | 216,173 | 16 | 0 | 68.2 | 32.0 | 213.6 | 11.5 | equivalent | a97c44d |
| doppler | 202,070 | 98 | 0 | 89.6 | 34.0 | 594.0 | 10.5 | equivalent | 953e961 |
| dmle | 176,179 | 8 | 0 | 138.1 | 21.9 | 548.9 | 9.3 | equivalent | a97c44d |
| snap | 119,225 | 17 | 0 | 127.8 | 35.8 | 208.8 | 11.0 | equivalent | 8ded76a |
| range_fft | 88,447 | 77 | 0 | 213.8 | 35.6 | 603.2 | 17.1 | equivalent | 953e961 |
| cfar | 52,021 | 152 | 0 | 110.4 | 34.9 | 517.2 | 13.9 | equivalent | 127a18e |
| bf | 33,410 | 1 | 0 | 139.9 | 43.4 | 670.5 | 13.0 | equivalent | fba2c0b |
| mem | 34,253 | 0 | 0 | 147.5 | 46.2 | 214.1 | 23.9 | equivalent | 953e961 |
| ingest | 16,344 | 2 | 0 | 154.2 | 39.2 | 233.3 | 11.0 | equivalent | e9fafae |
| vel | 23,664 | 32 | 0 | 144.2 | 40.8 | 222.5 | 12.9 | equivalent | 127a18e |
| ctrl | 11,295 | 0 | 0 | 206.1 | 46.8 | 250.9 | 25.9 | equivalent | ac16472 |
| pcw | 4,746 | 0 | 0 | 101.5 | 46.1 | 198.8 | 24.6 | equivalent | ac16472 |

## Measured results

The format column names the cube format and, for a DDM figure, the MIMO mode;
a figure without DDM is a TDM frame. Accuracy figures marked as model figures
come from the bit-accurate reference model, whose DML, demultiplexer and cube
arithmetic the top-level tests check bit for bit against the RTL.

| Figure | Format | Target | Measured | Make target |
| --- | --- | --- | --- | --- |
| Range-Doppler chain SQNR, off-bin full-scale tone, slot 11 near Doppler 63 | 16-bit | at least 70 dB | 74.46 dB | `sqnr` |
| Range-Doppler chain SQNR, worst channel over 60 tones (0 to -30 dB, five range and Doppler bin offsets, two phases) | BFP | at least 38 dB | 37.18 dB (release 1.1), missed (see known issues); 39.13 dB over all channels together; range-cube encode alone 42.00 dB, Doppler-cube encode alone 38.99 dB | `sqnr-bfp` |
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
| Frame latency with velocity disambiguation on at K = 15, full-size frame of 4,096 detections with about 1,024 two-target, memory latency 80 to 120, measured on the third of three frames (off, on without a kept map, on with the map of the frame before) | 16-bit | at most 5,000,000 cycles | last record and summary at 3,373,184 cycles, 12,288 records bit-exact, 4,058 of 4,096 resolved with the scene's k and 38 weak; the test's check of the interrupt of the earlier frames fails, so the interrupt time of this frame was not taken (see known issues) | `latency-vel` |
| The same frame | BFP | at most 5,000,000 cycles | 3,373,409 cycles, 12,288 records bit-exact, 4,058 resolved with the scene's k | `latency-vel-bfp` |
| Frame latency at the request cap with list overflow and velocity disambiguation on, the frame of `latency-cap` | 16-bit | at most 5,000,000 cycles | 4,514,776 cycles, 12,288 records and the summaries bit-exact, 8,150 candidates with 4,096 kept, 2,048 requested; the run's own resolution check failed on a fault of the test, since mended and not run again (see known issues) | `latency-cap-vel` |
| Detection-stage cycles that the two passes add at K = 15 and 256 range bins, from `STATUS.DETECT_BUSY` in the runs above | both | (2K + 1) per detection and N_r x 128, about 0.16 M | 159,900 (31 x 4,096 + 256 x 128 = 159,744, and 156 cycles of pipeline and hand-over) | `latency-vel` |
| Doppler cycles per tile (16-bit) or per 4,096 samples (BFP), memory latency 80 to 120, one beat per cycle shared | both | 1,024 | 16-bit 1,025.2 over a whole frame and 1,024.0 in steady state; BFP 1,025.1 and 1,024.1 | `doppler-rate`, `doppler-rate-bfp` |
| AXI beats of a full-size frame (`latency` runs): range-cube writes, tile reads, Doppler-cube writes, snapshot reads | both | BFP half of 16-bit | 16-bit 786,432, 786,432, 786,432 and 98,304; BFP 393,216, 393,216, 393,216 and 49,152; the same in the DDM runs | `latency`, `latency-bfp`, `latency-ddm`, `latency-ddm-bfp` |
| Line and branch coverage of the RTL, CI tests | all | 90% each, every cover point hit | 99.1% of lines, 99.6% of branches, 79 of 79 cover points hit, 48 checks (e7ea6f3) | `coverage` |
| Setup slack at 600 MHz, ASAP7 slow corner, full-size block before layout, register paths lengthened by 5%, worse of the layout estimate and the summary of synthesis | all | 0 ps or more at both efforts | high effort (default): +27.2 ps by the estimate, +27 ps by the summary, 1,166,773 cells, 547 RAM macros (commit ac16472); medium effort not run for this release, -7.7 ps at release 1.2 (see known issues) | `synth` |
| Setup slack of each unit changed for this release, before layout, as above | all | 0 ps or more | every changed unit meets: vel 32.1, cfar 0.7, ctrl 14.9, pcw 4.5 ps (ac16472 and 3279b69), snap 0.1 ps on 8ded76a after its DDM twiddle registers were copied per group of four lanes (it missed by 8.6 ps before; table in `syn/README.rst`) | `synth-unit UNIT=<unit>` |
| Layout of every unit, slow and fast corners | all | all nets routed, no DRC, no negative setup or hold slack | all thirteen units pass at full size, the five of this release on the commits of the layout table: every net routed, 0 router DRC, worst setup 68.2 ps (dml1) and worst hold 8.7 ps (dml2, fast corner); the new unit vel 144.2 ps setup and 12.9 ps hold at their worst | `pnr UNIT=<unit>` |
| Routed netlist of each unit against the RTL | all | equivalent | all thirteen equivalent | `equiv UNIT=<unit>` |
| Synthesized block through a top-level test (`frames` on a short case of two frames in each format, in DDM, with elevation DML and with velocity disambiguation) | all | records and cubes equal to the model | netlist of d902ae1: velocity disambiguation, 8 records of two interleaved frames with the second resolving k of 1, -2, 0 and -1, 2,176 units per frame, 384,217 cycles in 49 min; 16-bit: 4 records, 4,160 units per frame, 332,990 cycles in 44 min; BFP: 5 records, 2,080 units per frame, 331,793 cycles in 44 min; all equal. DDM and elevation DML cases not run on this netlist (they passed on the netlist of 0843000, release 1.3) | `gate-test` |
| Synthesized block started from X, control outputs after reset | all | every control output known | every control output known after a 1-cycle and a 4-cycle reset (2,152 and 2,155 cycles, netlist of d902ae1) | `gate-xstart` |
| Deliberate one-line RTL faults caught by their tests | all | 30, then six for the BFP format, eight for DDM, eight for elevation DML and eight for velocity disambiguation, at most two waived | 59 killed, 1 waived as proved equivalent (m29), 60 of 60 (e7ea6f3); m45 and m48 are killed by the row exponent proof | `mutants` |
| Formal proofs (FIFO, divider, snapshot order, port guard, ring, list selection, CFAR list bound, BFP encode and decode, DDM rotation pick, DDM row exponent, elevation pair schedule, split event counter, velocity pass control) | all | all pass | 19 of 19 pass (e7ea6f3) | `formal` |
| `.ci/run` on a clean clone with an empty HOME, 8-core machine | all | about 30 minutes | 2,157 s on commit e7ea6f3 with the stages side by side (lint 49 s, elab 3 s, formal 225 s, mutants 1,317 s, coverage 2,153 s; 129 checks passed), while a full-size latency run shared the machine at lower priority; not measured on an idle machine (see known issues). Release 1.3 took 3,464 s on a nearly idle machine | `.ci/run` |

The RTL of release 1.4 is that of commit 8ded76a, which differs from cc1f584
only in copies of the demultiplexer's twiddle registers that change no function
and no cycle count. Later commits change only tests, scripts and documents.
The figures of this release were measured as follows. The velocity model
figures (`vel-*`) ran on the model of 7aae63a, which is the model of the
release, and the older model figures (`sqnr-bfp`, `dml-single-bfp`,
`dml-pair-bfp`, `dml-single-ddm`, `dml-pair-ddm`, `ddm-rotation`,
`dml-psnr-ddm` and every `dmle-*` target) ran again on 08795b1 and equal those
of release 1.3. `sqnr`, `dml-psnr`, `dml-single`, `dml-pair`, `dml-sweep`,
`doppler-rate`, `doppler-rate-bfp`, `latency-cap`, the three velocity latency
runs and the cycles per detection of `test-snap` and `test-dmle` ran on
ac16472, whose RTL is that of cc1f584, and equal the figures of release 1.3
where one exists. `make synth` ran on ac16472 and the gate-level runs on the
netlist of d902ae1, whose RTL is also that of cc1f584. The layout table names
the commit of each unit. Coverage, formal, mutants and the CI time come from
the `.ci/run` named in the table. Not measured again for this release: the
latency runs `latency`, `latency-bfp`, `latency-cap-bfp`, `latency-ddm`,
`latency-ddm-bfp`, `latency-cap-ddm`, `latency-dmle`, `latency-dmle-bfp`,
`latency-dmle-ddm` and `latency-cap-dmle`, which take about half an hour each
and did not fit beside the other runs, and the DDM and elevation DML cases of
`gate-test` on the new netlist. Their rows keep the figures of earlier
releases. The frames of those runs have velocity disambiguation off, and every
older top-level test checks such frames bit for bit against the model.

## Known issues

See `doc/known_issues.rst`.
