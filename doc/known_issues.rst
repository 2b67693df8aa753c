Known issues
============

This list holds every feature not yet built, every missed or unmeasured
target and every test that fails, each with its reason. Tests listed here
stay in the suite. ``dv/known_failures.txt`` names the failing test runs
that ``make test`` ``make coverage`` and ``make mutants`` report as known failures instead
of failing.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - place and route
     - ``make pnr`` (``scripts/pnr.sh``) places and routes each unit on its own, because both builds are far past 40,000 cells. Only ``aly_pm`` of the large build has been run to the end, and it passes (every net routed, no DRC violation, no negative setup or hold slack at the slow and fast corners). ``aly_cfg`` ran out of memory in detailed route at the 6 GB limit. The other units and the small build have not been run, and ``aly_mmse``, ``aly_qr`` and ``aly_kb_array`` will need splitting or a larger machine. The glue of ``aly_top`` is not routed. ``make pnr`` therefore fails.
   * - netlist checks
     - The synthesized netlists of ``aly_pm``, ``aly_cfg`` and ``aly_wr`` leave reset from X in Icarus with every control output known (``dv/netlist/run.sh``). The other units' netlists have not been checked, and no top-level test has run on a netlist, because the whole design is not synthesized as one netlist.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 2, two carriers on air at the same time
     - Reads and input credit are in job order (design-review finding R18). A CP-OFDM job overtakes a DFT-spread job at the merges once the DFT-spread job's input is complete, but when the symbols of an NR and an LTE-A carrier overlap in time, the records of the symbol that ends later cannot be credited before those of the job ahead of it, so both modes can miss target 2. A fix needs a credit register and an RE cursor per mode in ``aly_rd``. ``dfts_mixed_traffic`` seeds 0 to 3 run this case and fail.
   * - 2, DFT-spread symbol beside a CP-OFDM carrier
     - A ready DFT-spread symbol waits for at most one CP-OFDM symbol at the merges, which at air rate can be the whole air time of that symbol (R19). An LTE-A 4 × 1,200 symbol can then take about 8,800 + 11,893 cycles, past the 20,000 cycles of target 2 for the DFT-spread mode. Ending a CP-OFDM segment at a channel group would need a result queue per job in ``aly_qr``.
   * - 2, NR 1 × 3,240 DFT-spread beside a full-band CP-OFDM carrier at G = 2
     - Needs 110% of the rate of ``aly_qr`` and about 1.12 beats per cycle of the read port (R20), so the CP-OFDM backlog grows every symbol and target 2 is missed (``dfts_mixed_traffic`` seed 2).
   * - make synth timing at 333 MHz
     - Missed by one K-best engine of the large build: ``aly_kb`` synthesized alone has a worst slack of −1,639 ps at the slow corner, with 1,164 failing endpoints in levels 0 to 4 (``implementation.rst``). They lie on one combinational chain through all eight levels, because a level's free-store report (``up_slot_free``) counts a store freed early by a list launched in the same cycle, and a launch waits for the next level's report. The chain has not been cut yet. The small build's engine (four levels) meets the clock with +1,249 ps. The build is synthesized unit by unit, not as one netlist, so the glue of ``aly_top`` and the dispatcher and collector of ``aly_kb_array`` are not synthesized, and paths between units are timed only against the SDC's port delays of 600 ps. Every other unit that finished meets the clock, among them the large build's ``aly_mmse`` (+240 ps, measured before its Cholesky hold, FIFO packing and step split, as ``implementation.rst`` states).
   * - multiplier sharing
     - The multipliers of the ``aly_mmse`` Cholesky steps are shared over the group interval (80 to 26 in the large build) and the ``aly_white`` apply stage shares one set between the factor halves. Still at a duty of 1/6 are the 20 multipliers of the ``aly_rsqrt`` and ``aly_recip`` instances of ``aly_mmse``, its 20 squarers for the diagonal of G^−1, and 28 in ``aly_qr``. One ``aly_rsqrt`` cannot serve two steps, because at full rate every step asks for a root in the same cycle, and the ``aly_qr`` steps read their pivot and Gram row on the cycle the root returns and start on no fixed grid. ``implementation.rst`` lists every multiplier with its use and duty.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``dfts_mixed_traffic``, seeds 0 to 3
     - Target 2 is missed with two carriers on air together. With the segment merges the CP-OFDM symbols take up to 10,138 cycles beside LTE-A 4 × 1,200 and the CP-OFDM and NR 1 × 3,240 DFT-spread symbols fall further behind every symbol (up to 42,030 and 54,947 cycles), because reads and credit are in job order (R18) and, for seed 2, ``aly_qr`` and the read port lack the rate (R20). ``verification.rst`` tabulates the figures.
   * - ``dfts_mixed_traffic``, seeds 4 to 7, and ``job_mixed_random``, large build, seeds 1 to 3
     - Fail only with the job-ordered merges, where a CP-OFDM symbol right after a DFT-spread symbol takes 5,827 to 8,263 cycles and no CP-OFDM job writes LLRs while an older DFT-spread job is unfinished. They pass with the segment merges, seed 6 by 24 cycles.
   * - ``make coverage``, lines
     - 89.6% of lines against 90% (94.8% of branches and 41 of 41 cover points are met). The shortfall is mostly in ``aly_mmse`` (77.9%) and ``aly_white`` (88.6%), whose new submodules hold combinational blocks that loop over constant operation tables. Verilator 5.052 unrolls such a block and counts its lines once, at time 0, before the testbench clears the counts at reset, so a block that runs on every cycle reads as never run. A one-module example built with ``--coverage-line`` showed the same: its looping ``always_comb`` block read 0 after seven clocked updates, while a block without the loop read 7. The blocks are not excluded, because each would need its own reason checked line by line.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - item
     - detail
   * - mutant M04 waived
     - The mutant lowers the busy term of ``aly_rd_re`` only while the RE side walks a job with nothing in flight, and ``aly_rd`` stays busy then because the job's context is active. The waiver rests on two simulation assertions of the ``aly_rd`` checker (``a_start_inactive``, ``a_re_walk_active``), which hold in every top-level run. A proof at the scope of ``aly_rd`` did not finish in 50 minutes.
   * - isolation checks by value
     - The ``aly_mmse`` finish, apply and group inverse checkers compare the register values of absent layers and antennas, so a load that writes an unchanged value passes them. The Cholesky input and the Cholesky steps check the load enables themselves.
   * - aly_idft sub-bank accesses
     - A sub-bank can be read and written in the same cycle at different rows. The sub-banks are one-read one-write RAMs, so this is legal for the macros, and the checker asserts distinct rows and at most one access per port. A design that never reads and writes one sub-bank in a cycle would need eight sub-banks and a new write schedule.
   * - aly_white solver time
     - The solver takes 495, 251 and 111 cycles per whitening symbol at 4, 3 and 2 layers. At air rate it never limits. Back-to-back unpaced whitening symbols of at most 108 (4 layers), 60 (3 layers) or 48 (2 layers) subcarriers go at one symbol per solve.
   * - high-SNR saturation
     - Normalized samples saturate at 256 noise standard deviations. With NOISE_FLOOR too low, 4 × 8 256-QAM at K = 8 loses detection above about 36 dB per-layer SNR (bit error rate 0.006 at 36 dB and 0.149 at 42 dB in the bit-true model, against 0 in double precision). ``interface.rst`` tells you to set NOISE_FLOOR to cap the SNR at 30 dB, which removes the loss in the same model runs. The whitened DFT-spread channel has a relative error of about 3e-3 at 40 dB, which the same cap covers.
   * - linear gain saturation
     - ``gain_t`` saturates at 1 + SINR = 1,024, so linear and single-layer LLR magnitudes are capped above 30 dB post-equalization SINR. NR 1 × 3,240 on 8 antennas reaches that at about 21 dB per-antenna SNR. The signs are not affected.
   * - read-error flag of aborted jobs
     - An ABORTED record does not report an earlier read error in FLAGS[8], because the end-of-job marker carries a single status.
   * - rank-deficient channels in aly_mmse
     - With two nearly identical strong columns the bias and gain of those layers are coarse, limited by the reciprocal square root's error of about 2^−13. They stay bounded. The K-best path through aly_qr is not affected.
   * - flop arrays over 4,096 bits
     - The selection state of each K-best level stays in flops (12,110 bits per level in the synthesis census), because the top-two selection reads every parent on every cycle.
   * - FIFOs of aly_mmse
     - The large build's column, result and ginv FIFOs use 10 to 13 of each 32-word register file's rows (84 macros). Packing the words by the build's lanes took the small build from 74 macros to 14, but it cannot help the large build, whose words already hold every lane.
   * - write-channel input paths
     - ``m_axi_wready`` and ``m_axi_awready`` feed aly_wr control logic directly, with no skid buffer.
   * - unit testbench coverage
     - The unit testbenches of ``aly_qr``, ``aly_kb`` and ``aly_mmse`` run both builds' parameters, and ``aly_idft`` and ``aly_white`` the large build's only, because the small build has neither unit. Only ``qr_gate`` runs ``aly_qr`` with ``gate_open`` low, and no ``qr_`` test drives INVALID markers.
   * - bounded write-order proof
     - ``dv/formal/wr_order`` proves the write order of ``aly_wr`` to depth 11 for each write and depth 18 for completion, not without bound, because step 12 of the per-write checks did not finish in 5 minutes. Longer streams and a full beat buffer are left to simulation. The new write-order assertions of ``aly_wr_checker`` have not been seen to fire, because on the strobe fault tried the testbench's duplicate-write check stopped the run first.
   * - top-two tree proof size
     - ``dv/formal/kb_merge`` proves the tree result for 4 parents with the tree loaded every cycle. Held results and 8 or more parents did not finish in 5 minutes. That a level keeps the K smallest over its turns is argued in ``verification.rst``, not proved.
   * - seed rule proof
     - The seed rule is proved by k-induction at ``NUM_LAYERS`` 2 and K = 4 in ``dv/formal/kb_seed_prep``, ``kb_seed_level`` (levels 0 and 1) and ``kb_seed_list``. Two steps that join them, that nothing overwrites a list head between its write and its read and that a forward between levels always finds a free store, are checked in simulation only. Larger K and layer counts were not run.
   * - line coverage and its exclusions
     - ``make coverage`` counts 21 functions of ``dv/coverage/exclusions.tsv`` as excluded, each with its reason (functions evaluated only at elaboration, or called only from continuous assignments, which Verilator counts once before reset). Without them the line figure would be about 2.5 points lower.
   * - interface rules without a top-level check
     - ``verification.rst`` (Specification coverage) maps 99 rules of ``interface.rst`` to tests, and 9 have none: ``test_en`` forcing the gates open, outputs driven from flops (structural), the JOB_SEQ wrap at 2^32, an INPUT_CREDIT write in the cycle an abort completes, a COMP_RD write in the cycle a job start is checked, a ring write between head and tail (undefined outcome), channel reads taking priority over RE reads, the LOAD_HIGH edge counts, and operand isolation, which ``perf_target4`` reports without a limit. PM_IDLE 0, the set-wins rule of IRQ_STATUS (DONE only) and the first AXI4-Lite handshake after reset are checked in part.
   * - CI time on 2 cores
     - ``.ci/run`` took 22 minutes 27 seconds on 8 cores with coverage and formal (``verification.rst``). On 2 cores it was last measured before they were added (51 minutes 56 seconds), so the 2-core margin under 120 minutes is not measured.
   * - aly_qr pass-through of jobs without QR
     - For a CP-OFDM job that aly_qr only forwards (linear or single-layer), the first RE of each group waits for the group's last channel column, because aly_qr must know whether an abort cut the group. The pass-through is one RE per cycle only while the channel stream keeps up. The block rate is set by aly_mmse, which waits for the same columns.
