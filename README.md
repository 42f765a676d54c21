# Motueka-RSP

Motueka-RSP is a 4D imaging-radar processing block. It takes the raw chirps of a
cascaded 12-transmit, 16-receive TDM-MIMO front end on an AXI4-Stream port,
builds a range cube and a Doppler cube in external memory, detects targets with
CFAR and writes a point cloud into a descriptor ring. Every detection gets a
deterministic maximum-likelihood (DML) azimuth estimate for one or two targets
over 256 calibrated steering vectors. The block runs on one clock and is written
in SystemVerilog for a 600 MHz target on ASAP7.

```
  AXI4-Stream                                                      APB4     irq
  samples  ──> ingest ──> range FFT ──┐                              │        ▲
               (DC, clip,  (window,   │                         ┌────┴────────┴──┐
               interference) 256 pt)  │                         │ sequencer and  │
                                      ▼                         │ registers      │
                              ┌──────────────┐   AXI4 256-bit   └───────┬────────┘
                              │ cube memory  │ <──────────────> LPDDR5  │ contexts,
                              │ engine and   │                          │ stage start
                              │ port guard   │                          ▼ and release
                              └──────────────┘
        range cube ──> Doppler ──> Doppler cube       NCI map ──> CFAR ──> detection list
                       (2 x 128 pt, TDM phase,                   (CA/OS, local max,
                        NCI power)                                 4,096 cap)
        detection list ──> snapshot fetch ──> beamformer ───────────┐
                           and calibration ──> DML1 ──> DML2 ───────┴──> point-cloud writer ──> ring
                                              (64 CORDIC  (32 pair
                                               rotators)   lanes)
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

`.ci/run` installs the packages the checks use and runs `make ci`. On this
8-core machine it took 3,097 s (about 52 minutes) on commit bf35af4, measured while layout and the gate-level test ran beside it on the same cores.

Other targets measure the figures below or run longer checks: `sqnr`,
`doppler-rate`, `dml-psnr`, `dml-single`, `dml-pair`, `dml-sweep`, `latency`,
`latency-cap`, `top-overflow`, `top-resets-all`, `top-model-full`, `synth`,
`synth-unit UNIT=<unit>`, `pnr UNIT=<unit>`, `equiv UNIT=<unit>`, `gate-test`
and `gate-xstart`.

## Layout

The block has about 805,000 cells, so layout takes it unit by unit, every unit
at full size, from one configuration and one SDC file (`syn/layout/config.mk`
and `syn/mrs_top.sdc`). Each unit is synthesized in its place inside `mrs_top`
and laid out alone, with the block's port budgets on its ports. The whole block
is synthesized and timed by `make synth`. See `syn/layout/README.rst`.

Every unit was laid out at full size by `make pnr UNIT=<unit>` and compared with
its RTL by `make equiv UNIT=<unit>`. Every net is routed in every unit. Slack is
in ps, at the slow (WC) and fast (BC) corners of ASAP7. The commit column names
the RTL that was laid out. Between those commits and the release, the RTL of a
unit changed only in dml1 (the request cap is registered) and dml2 (tau2 and
the pair-table write are registered), and those two units were laid out again.

| Unit | Layout cells | RAM macros | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Equivalence | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| dml2 | 297,843 | 144 | 0 | 130.1 | 22.7 | 466.0 | 9.1 | equivalent | bf35af4 |
| dml1 | 216,176 | 16 | 0 | 74.8 | 29.3 | 215.9 | 13.2 | equivalent | e7c41cb |
| doppler | 144,643 | 98 | 0 | 102.2 | 23.7 | 600.2 | 11.1 | equivalent | d945722 |
| range_fft | 65,872 | 69 | 0 | 203.7 | 48.4 | 616.3 | 19.9 | equivalent | d945722 |
| cfar | 48,559 | 144 | 0 | 95.9 | 36.0 | 497.5 | 11.9 | equivalent | d945722 |
| bf | 33,464 | 1 | 0 | 169.7 | 37.1 | 690.9 | 12.0 | equivalent | d945722 |
| mem | 33,817 | 0 | 0 | 177.3 | 41.3 | 233.7 | 21.9 | equivalent | d945722 |
| snap | 23,063 | 15 | 0 | 220.1 | 43.8 | 606.9 | 15.4 | equivalent | d945722 |
| ingest | 16,333 | 2 | 0 | 165.6 | 42.0 | 235.3 | 11.5 | equivalent | d945722 |
| ctrl | 8,191 | 0 | 0 | 109.2 | 44.9 | 226.0 | 25.9 | equivalent | d945722 |
| pcw | 3,922 | 0 | 0 | 113.0 | 49.6 | 204.6 | 26.7 | equivalent | d945722 |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Range-Doppler chain SQNR, off-bin full-scale tone, slot 11 near Doppler 63 | at least 70 dB | 74.46 dB (all 12 slots 73.94 to 74.65 dB) | `sqnr` |
| DML scalar-product PSNR over all 256 vectors | at least 90 dB | 99.13 dB | `dml-psnr` |
| Single-target argmax equal to the double-precision model at 10 dB | at least 99%, rest within one index | 100% of 1,050 | `dml-single` |
| Two-target decision and indices, pairs 0.7 beamwidths apart at 20 dB | at least 98% of 2,000 | 99.60% (model decides two in 100%) | `dml-pair` |
| Frame latency, full-size frame, 4,096 detections with 1,024 two-target, memory latency 80 to 120, range cube preloaded and the streamed frame cut to N_s = 2 | at most 5,000,000 cycles | 3,197,548 cycles, 4,096 records bit-exact | `latency` |
| Frame latency at the request cap, full-size frame, 7,977 candidates with 4,096 kept, all wanting two targets and 2,048 requested, memory latency 80 to 120 | at most 5,000,000 cycles | 4,505,236 cycles, 4,096 records and the summary bit-exact | `latency-cap` |
| Doppler cycles per tile, memory latency 80 to 120 | 1,024 | 1,025.2 over a whole frame, 1,024.0 in steady state | `doppler-rate` |
| Line and branch coverage of the RTL, CI tests | 90% each, every cover point hit | 99.0% of lines, 99.8% of branches, 18 of 18 cover points hit | `coverage` |
| Setup slack at 600 MHz, ASAP7 slow corner, full-size block before layout, register paths lengthened by 5% | 0 ps or more | +0.5 ps, 806,340 cells, 489 RAM macros | `synth` |
| Setup slack of each unit before layout, as above | 0 ps or more | every unit, 0.1 to 33.2 ps (table in `syn/README.rst`) | `synth-unit UNIT=<unit>` |
| Layout of every unit, slow and fast corners | all nets routed, no DRC, no negative setup or hold slack | all eleven units pass at full size: every net routed, 0 router DRC, worst setup 74.8 ps (dml1) and worst hold 9.1 ps (dml2, fast corner) | `pnr UNIT=<unit>` |
| Routed netlist of each unit against the RTL | equivalent | all eleven equivalent | `equiv UNIT=<unit>` |
| Synthesized block through a top-level test (`frames` on two short frames) | records and cubes equal to the model | 4 records bit-exact, both cubes equal (4,160 units per frame), 333,187 cycles in 2,207 s | `gate-test` |
| Synthesized block started from X, control outputs after reset | every control output known | every control output known in all 2,152 checked cycles, after a 1-cycle and a 4-cycle reset | `gate-xstart` |
| Deliberate one-line RTL faults caught by their tests | 30, at most two waived | 29 killed, 1 waived as proved equivalent | `mutants` |
| Formal proofs (FIFO, divider, snapshot order, port guard, ring, list selection, CFAR list bound) | all pass | 12 of 12 pass, 11 unbounded by k-induction, 1 bounded at depth 24 | `formal` |

The accuracy, rate, latency and model figures were measured on commit 856c5f1,
whose RTL differs from the release only by the two registers of dml2 named
above. `synth`, `gate-test`, `gate-xstart` and the CI figures (coverage,
mutants, formal) were measured on the release RTL of commit bf35af4, and the
layout figures on the commits of the layout table. `top-overflow` (4,096 of
8,192 detections kept, every record bit-exact) and `top-model-full` (23 of 23
model checks) passed on commit 856c5f1, and `top-resets-all` (all six reset
cases, every record bit-exact) on commit bf35af4.

## Known issues

See `doc/known_issues.rst`.
