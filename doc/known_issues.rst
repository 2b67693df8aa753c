Known issues
============

This list holds every feature not yet built, every missed or unmeasured
target and every test that fails, each with its reason. Tests listed here
stay in the suite. ``dv/known_failures.txt`` names the failing test runs
that ``make test`` and ``make mutants`` report as known failures instead of
failing.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - DFT-spread detection end to end
     - Not wired. ``aly_idft`` is built and passes its own testbench, and ``aly_white`` is built and passes lint and elaboration as its own top, but neither is instantiated in ``aly_top``. ``aly_mmse`` does not yet deliver the group inverse (``ginv_item_t``) or split its stream by mode, and ``aly_qr`` has no mode with one channel group per DFT-spread symbol. Both builds therefore report DFTS_EN as 0 and reject DFT-spread jobs as INVALID with field code MODE. The reference model does model DFT-spread in both precisions.
   * - verification of ``aly_white``
     - ``aly_white`` has no testbench and has not been checked against the reference model. It was only run against a local script while it was written.
   * - quiesce of the DFT-spread pair
     - Built in ``aly_pm`` for builds with DFTS_EN set, but never simulated, because neither shipped build sets DFTS_EN and the busy and wake inputs of ``aly_idft`` and ``aly_white`` are tied low in ``aly_top``.
   * - formal proofs, line and branch coverage, netlist simulation
     - The SymbiYosys proof of the quiesce bound (``dv/formal/pm_quiesce``) runs outside ``make test``. The other proofs, coverage and netlist simulation are not built. The requirements add them to CI once every unit runs at the top level, which needs the DFT-spread path.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 2, DFT-spread half
     - Not measured at the top level, because the DFT-spread path is not wired. ``aly_idft`` alone turns a 1 × 3,240 symbol around in 9,033 cycles from its last input to its last output (``idft_cycles``).
   * - 4, enable activity at one-third load
     - aly_kb 3.8% and aly_qr 8.9% (G = 2), against 40%, by ``perf_target4``. aly_idft is not in the top level, so its figure at one-third load is not measured and ``perf_target4`` fails for that reason.
   * - make pnr on both builds
     - Not run.
   * - make synth timing at 333 MHz
     - Every unit that finished synthesis meets the clock at the slow corner (``implementation.rst``), among them ``aly_qr`` of the large build (+313 ps, 136 minutes of synthesis) and ``aly_idft`` (+947 ps). ``aly_mmse`` of the large build was stopped after 58 minutes in the flow's ABC mapping of ``aly_mmse_apply``. ``aly_kb_array`` and ``aly_white``, and ``aly_mmse``, ``aly_qr`` and ``aly_kb_array`` of the small build, were not run, so no slack figure exists for them. The build is synthesized unit by unit, not as one netlist: the glue of ``aly_top`` is not synthesized, and paths between units are timed only against the SDC's port delays of 600 ps.
   * - multiplier sharing
     - Not done. 120 multipliers in ``aly_mmse`` and 28 in ``aly_qr`` take new operands one cycle in six at full rate. Sharing them lengthens the step schedules. ``implementation.rst`` lists every multiplier with its use and duty.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - job_dfts, job_abort_dfts, perf_target2_dfts, and dfts_lte_two_codewords, dfts_nr_256qam, dfts_sizes, dfts_prb_extremes, dfts_corners, dfts_scaling, dfts_abort, dfts_reset_traffic, dfts_mixed_traffic, dfts_perf_target2 (large build)
     - The DFT-spread path is not wired, so the large build reports DFTS_EN as 0 and each test fails at its first check.
   * - perf_target4 seeds 0 and 1 (large build)
     - aly_idft cannot report its activity at the top level, so target 4 is not measured for it. The aly_kb and aly_qr figures meet the target.
   * - mutant M04 (aly_rd busy term)
     - Survives. job_paced_credit shows that another busy term of aly_rd keeps its gate open while a paced job waits for credit. eqy proves 1,641 of 1,642 partitions of ``aly_rd_re`` equal, but the module's busy output differs from reset at step 2, and a proof at the scope of ``aly_rd`` did not finish because the miter could not be turned into an AIG.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - item
     - detail
   * - operand isolation in aly_qr
     - The cross sums and Gram entries of a column pair load on every active item, even when a column is beyond the job's layer count, against the isolation policy of ``units/aly_pm.rst``. The checker assertion that shows it (6,169 failures in large job_random seed 1) is compiled only with ``ALY_CHECK_QR_PAIRS`` defined, so the regular tests do not fail on it.
   * - operand isolation in aly_mmse
     - In the small build the column buffer of the Gram stage loads antenna lanes 4 to 7 on every column. The assertion is compiled only with ``ALY_CHECK_MMSE_ANTENNAS`` defined. The stages after the Gram products have no isolation checks.
   * - aly_idft sub-bank accesses
     - A sub-bank can be read and written in the same cycle at different rows. The sub-banks are one-read one-write RAMs, so this is legal for the macros, and the checker asserts distinct rows and at most one access per port. A design that never reads and writes one sub-bank in a cycle would need eight sub-banks and a new write schedule.
   * - aly_qr flop count
     - The aly_qr activity counter counts 42,630 flop bits, against 45,917 that Yosys finds outside the RAMs. The 3,287-bit difference is not traced, so aly_qr's target 4 figure may be slightly high or low.
   * - aly_white solver time
     - The solver takes up to 931 cycles per symbol (4 layers), so back-to-back small DFT-spread symbols that are not paced at air rate wait for it.
   * - high-SNR saturation
     - Normalized samples saturate at 256 noise standard deviations. With NOISE_FLOOR too low, 4 × 8 256-QAM at K = 8 loses detection above about 36 dB per-layer SNR (bit error rate 0.006 at 36 dB and 0.149 at 42 dB in the bit-true model, against 0 in double precision). ``interface.rst`` tells you to set NOISE_FLOOR to cap the SNR at 30 dB, which removes the loss in the same model runs. The whitened DFT-spread channel has a relative error of about 3e-3 at 40 dB, which the same cap covers.
   * - linear gain saturation
     - ``gain_t`` saturates at 1 + SINR = 1,024, so linear and single-layer LLR magnitudes are capped above 30 dB post-equalization SINR. NR 1 × 3,240 on 8 antennas reaches that at about 21 dB per-antenna SNR. The signs are not affected.
   * - read-error flag of aborted jobs
     - An ABORTED record does not report an earlier read error in FLAGS[8], because the end-of-job marker carries a single status.
   * - rank-deficient channels in aly_mmse
     - With two nearly identical strong columns the bias and gain of those layers are coarse, limited by the reciprocal square root's error of about 2^−13. They stay bounded. The K-best path through aly_qr is not affected.
   * - flop arrays over 4,096 bits
     - The selection state of each K-best level stays in flops (12,110 bits per level in the synthesis census), because the top-two selection reads every parent on every cycle. ``aly_white`` keeps its sample FIFOs (2 × 9 × 321 bits) in flops.
   * - small-build FIFOs of aly_mmse
     - The result and column FIFOs hold the full-size packed types, so the small build uses as many register-file macros for them as the large build (74), with the upper lanes holding zeros.
   * - write-channel input paths
     - ``m_axi_wready`` and ``m_axi_awready`` feed aly_wr control logic directly, with no skid buffer.
   * - unit testbench coverage
     - The unit testbenches run the large build's parameters only, and aly_qr's runs hold ``gate_open`` high.
   * - mutant proof time
     - The equivalence proof of mutant M10 (``dv/mutants/proofs/prove.sh``) takes about 13 minutes on one core, which ``make mutants`` runs every time.
