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

It runs `lint` (Verilator `-Wall` and slang on the shipped build), `test` (the
unit and top-level tests in Verilator with assertions on and random initial
state), `elab` (the whole design read by synthesis, which refuses latches,
combinational loops and undriven or multiply driven nets), `formal` (the
proofs in `dv/formal`) and `mutants` (the deliberate test bugs of
`dv/mutants/mutants.tsv`, each applied to a copy). Line and branch coverage
(`make coverage`) is not yet part of CI, see `doc/known_issues.rst`. The team's own tools
and the targets that call them are described in `tools/README.rst`.

Other targets measure the figures below or run longer checks: `sqnr`,
`doppler-rate`, `dml-psnr`, `dml-single`, `dml-pair`, `dml-sweep`, `latency`,
`synth`, `synth-unit UNIT=<unit>`, `formal`, `coverage` and `mutants`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Range-Doppler chain SQNR, off-bin full-scale tone, slot 11 near Doppler 63 | at least 70 dB | 74.46 dB (all 12 slots 73.94 to 74.65 dB) | `sqnr` |
| DML scalar-product PSNR over all 256 vectors | at least 90 dB | 99.13 dB | `dml-psnr` |
| Single-target argmax equal to the double-precision model at 10 dB | at least 99%, rest within one index | 100% of 1,050 | `dml-single` |
| Two-target decision and indices, pairs 0.7 beamwidths apart at 20 dB | at least 98% of 2,000 | 99.60% (model decides two in 100%) | `dml-pair` |
| Frame latency, full-size frame, 4,096 detections with 1,024 two-target, memory latency 80 to 120, range cube preloaded and the streamed frame cut to N_s = 2 | at most 5,000,000 cycles | 3,195,898 cycles, 4,096 records bit-exact | `latency` |
| Doppler cycles per tile, memory latency 80 to 120 | 1,024 | 1,025.2 over a whole frame, 1,024.0 in steady state | `doppler-rate` |
| Setup slack at 600 MHz, ASAP7 slow corner, full-size block before layout | 0 ps or more | +9.0 ps, 790,187 cells | `synth` |
| Deliberate one-line RTL faults caught by their tests | 30, at most two waived | 29 killed, 1 waived as proved equivalent | `mutants` |
| Formal proofs (FIFO, divider, snapshot order, port guard, ring, list selection, CFAR list bound) | all pass | 11 unbounded by k-induction, 1 bounded at depth 24 | `formal` |
| Layout of units at the slow and fast corners | routed, no DRC, no negative slack | pcw, ctrl, ingest, mem and bf pass; snap has router violations; five units not run | `pnr UNIT=<unit>` |

## Known issues

See `doc/known_issues.rst`.
