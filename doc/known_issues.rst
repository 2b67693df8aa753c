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
     - See ``implementation.rst`` for what was run.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - job_dfts, job_abort_dfts, perf_target2_dfts (large build)
     - DFT-spread is not built or modelled, so these tests fail at their first check.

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
