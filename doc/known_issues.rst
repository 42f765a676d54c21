Known issues
============

Each line names the issue, the best figure where there is one, and the make
target that measured it. Targets are those of the requirements and are not
changed by these results.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Detail
   * - Block timing margin
     - Full-size synthesis at the slow corner (``make synth``) meets 600 MHz by
       9.0 ps, an estimate before layout. The DML2 power sum misses by 10 to
       18 ps when DML2 is timed alone (``make synth-unit UNIT=dml2``), and the
       registered direction-table words of DML1 drive about 40 loads each,
       which layout must buffer.
   * - Layout not complete
     - ``make pnr`` passes for pcw, ctrl, ingest, mem and bf. snap stops with
       1,585 router violations at register-file macro pins. cfar, range_fft,
       doppler, dml1 and dml2 have not been taken through layout. Gate-level
       simulation of a synthesized netlist and the start from X in the
       simulator have not been run.
   * - Doppler tile rate over a whole frame
     - 1,025.2 cycles per tile against 1,024 (``make doppler-rate``), after two
       attempts. The steady state is 1,024.0; the first tile load and the last
       drain add about 1,900 cycles per frame.
   * - Frame latency at the request cap
     - The latency run (``make latency``) covers the target mix (1,024
       two-target requests, 3,195,898 cycles). A full-size run at the default
       cap of 2,048 requests with list overflow has not been run.
   * - Doppler buffer size
     - The Doppler unit holds about 1.03 Mbit of RAM against 768 kbit in the
       plan, because a cell is complete only at the end of its pass and the
       output needs two halves.
   * - Macro fit
     - Some arrays fit the ASAP7 macros poorly, the range FFT corner turn takes
       64 register files at half use (see ``syn/README.rst``).
   * - Testbench gaps
     - The point-cloud writer's own testbench has no reset during traffic; the
       top-level reset test covers a reset with ring writes in flight.
   * - Coverage below target and not in CI
     - ``make coverage`` takes about an hour here, so CI leaves it out. It
       measured 80.0% of RTL lines and 99.5% of branches against the 90% line
       target. About 667 of the 696 missed lines are constant-table entries
       that no test reads (range FFT and Doppler twiddles, ingest taper), not
       yet shown to be unreachable. ``test-pcw`` fails in the coverage build
       (a required case is not reached), although it passes in the normal
       build; its cause was not found.
   * - Mutant equivalence
     - Mutant m29 (a loop bound in the Doppler tile buffer) survives and is
       waived as equivalent, proved with ``dv/mutants/prove.py``.
