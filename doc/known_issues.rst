Known issues
============

This list holds every feature not yet built, every missed or unmeasured
target and every test that fails, each with its reason. Tests listed here
stay in the suite. ``dv/known_failures.txt`` names the failing test runs
that ``make test`` reports as known failures instead of failing.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - DFT-spread detection (aly_idft, aly_white)
     - Not built. Both builds report DFTS_EN as 0 and reject DFT-spread jobs as INVALID with field code MODE. The reference model does not model DFT-spread either. The rule that the diagonal loading of Σ_w is a dimensionless constant, not NOISE_FLOOR, is recorded in ``design_review.rst`` (C3) for that work.
   * - load-driven engine count
     - Not built. ENGINE_MODE 0 behaves as 2 (all engines), and PM_THRESH has no effect.
   * - quiesce before an engine or the DFT-spread path is gated
     - Not built. PM_STATUS[20] reads 0.
   * - operand isolation controls from aly_pm
     - Not built as a separate control. Units hold the operand registers of absent layers and antennas themselves.
   * - formal proofs, line and branch coverage, netlist simulation
     - Not built. The requirements add them once every unit runs at the top level, which needs the DFT-spread units.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 2, DFT-spread half
     - Not measured, because DFT-spread is not built.
   * - 3, fixed-point loss at most 0.3 dB
     - Met for CP-OFDM (0.030 to 0.052 dB on the bit-true model). Not measured for DFT-spread, which is not built.
   * - 4, enable activity at one-third load
     - Not measured. The bound checkers do not yet count flop-weighted effective enables.
   * - make pnr on both builds
     - Not run.
   * - make synth timing at 333 MHz
     - Not obtained. The flow, its configuration and the RAM macro mapping are in place (``implementation.rst``), but neither the whole large build nor aly_qr alone finished synthesis in the time available (the large build holds about 1,055,000 bits of arrays and aly_qr alone reached 1.18 million generic gates). No slack figure exists yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - job_dfts, job_abort_dfts, perf_target2_dfts (large build)
     - DFT-spread is not built or modelled, so these tests fail at their first check.
   * - mutant M04 (aly_rd busy term)
     - Survives job_random and job_paced. A wrong busy could let the gate of aly_rd close while a paced job waits for credit, which needs a test with long credit gaps and a short PM_IDLE.
   * - mutant M09 (rounding of a Cholesky row in aly_mmse)
     - Survives job_random and job_corners. The one-LSB rounding change is absorbed by later rounding in the cases run; no test yet shows it or proves it equivalent.
   * - mutant M10 (reset value of a first-beat flag in aly_qr)
     - Survives qr_random and qr_layers. The flag is read only together with its valid, which resets low, so the mutant appears equivalent, but no eqy proof has been run.
   * - mutant M20 (busy term of an aly_kb level stage)
     - Survives kb_random. The engine's busy output has other terms that stay high while a level holds vectors in the runs made, so the fault is not seen; a test that closes the engine gate while only one level is occupied would show it.
   * - mutant M18 (reset state of the aly_pm gates)
     - Survives job_light_load. Gates that start closed differ only in PM_STATUS during the first PM_IDLE cycles after reset, which no test reads.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - item
     - detail
   * - high-SNR saturation
     - Normalized samples saturate at 256 noise standard deviations. With NOISE_FLOOR too low, 4 × 8 256-QAM at K = 8 loses detection above about 36 dB per-layer SNR (bit error rate 0.006 at 36 dB and 0.149 at 42 dB in the bit-true model, against 0 in double precision). ``interface.rst`` tells you to set NOISE_FLOOR to cap the SNR at 30 dB, which removes the loss in the same model runs.
   * - read-error flag of aborted jobs
     - An ABORTED record does not report an earlier read error in FLAGS[8], because the end-of-job marker carries a single status.
   * - rank-deficient channels in aly_mmse
     - With two nearly identical strong columns the bias and gain of those layers are coarse, limited by the reciprocal square root's error of about 2^−13. They stay bounded. The K-best path through aly_qr is not affected.
   * - large flop arrays
     - The result FIFO of aly_mmse (24,244 bits) and its column FIFO (9,240 bits) are flop FIFOs, not RAM macros.
   * - single-layer DFT-spread rate
     - aly_lin takes one item every 2 cycles, which will not carry single-layer DFT-spread samples at one per cycle.
   * - write-channel input paths
     - ``m_axi_wready`` and ``m_axi_awready`` feed aly_wr control logic directly, with no skid buffer.
   * - K-best engine area
     - Each engine holds about 400 kbit of flops (parent buffers and selection state of five interleaved vectors per level), read in parallel so they cannot move to RAM macros as they are. With aly_qr this makes synthesis very slow and the large build much bigger than its logic needs.
   * - flop arrays over 4,096 bits
     - Besides the aly_mmse FIFOs, the output FIFO of each engine (4 × 1,108 bits) and the level registers of aly_kb are flop arrays, against the rule that arrays over 4,096 bits map to macros.
   * - unit testbench coverage
     - The unit testbenches run the large build's parameters only, and aly_qr's runs hold ``gate_open`` high.
   * - CI time
     - ``make lint elab test mutants`` took 25 minutes in a fresh clone on 8 cores, against an aim of ten, mostly Verilator builds of the two top-level testbenches and of one copy per mutant.
