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
     - The synthesized block runs two short top-level cases, one in each cube
       format (``make gate-test``, two frames each, about 21 minutes side by
       side). Longer cases were not run on the netlist.
   * - Reference model admission
     - The model takes a frame as admitted when its frame start is accepted on
       the stream, while the block admits it only when its slot is free. A
       commit that lands while a frame start waits in the input buffer is
       therefore given to that frame by the block and to the next frame by the
       model. The top-level tests commit only when no frame start waits, so
       they do not exercise this case.
   * - Lines that coverage cannot count
     - Verilator places the counter of a block after its ``return``, so lines in
       functions that return from inside ``if`` or ``case`` are never counted
       (``mrs_ctrl_regs.sv``, ``mrs_snap_cal.sv``, ``mrs_dml_lane.sv``). About ten
       ``default`` arms of state decoders are not reached. These lines count as
       missed, not excluded (``make coverage``, 99.0% of lines and 99.8% of
       branches).
   * - Mutant equivalence
     - Mutant m29 (a loop bound in the Doppler tile buffer) survives and is
       waived as equivalent, proved with ``dv/mutants/prove.py``.
   * - CI run time
     - ``.ci/run`` took 1,591 s on an idle eight-core machine with an empty
       HOME (commit a5ffdc6), inside the half-hour aim. On a machine with two
       cores it will take longer.
