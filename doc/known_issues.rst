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
     - ``make pnr`` places and routes each unit on its own, because both builds are far past 40,000 cells, and it fails. Only ``aly_pm`` of the large build passes, on a commit that was not recorded, and two attempts to repeat it on ``d30ff0d`` did not finish. Two attempts at the small build's ``aly_pm`` were stopped in placement and CTS, because the free memory of the shared machine fell under 4 GB. ``aly_cfg`` of the large build has not been routed in two attempts. The first stopped at the 6 GB limit in detailed route, and the second was stopped after 81 minutes, in the first iteration of detailed route, when the shared machine's free memory fell under 4 GB. The router had reached 3.4 GB at a fifth of that iteration with no violation and no global-route congestion, and the cause of that growth has not been found (``implementation.rst``). ``aly_wr`` of both builds and ``aly_cfg`` of the small build were not run for lack of time. Placement-stage timing was not run for any unit that was not routed. Every larger unit, from ``aly_llr`` up, is expected to need more router memory than the 8 GB one flow run may take here (about 60,000 cells take 18 GB), so it was not run and only its synthesis slack is known. The glue of ``aly_top`` is not routed.
   * - netlist checks
     - The synthesized netlists of every unit of commit ``d30ff0d`` that finished synthesis leave reset from X in Icarus with every control output known (``dv/netlist/run.sh``, ``implementation.rst``). The large build's ``aly_qr``, ``aly_mmse`` and ``aly_kb`` were not checked, because their synthesis had not finished and the check would need an estimated 11 to 14 GB, more than one run may take here. The large build's ``aly_white`` and the small build's ``aly_mmse`` had not finished synthesis when the results were taken. No top-level test has run on a netlist, because the whole design is not synthesized as one netlist.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 2, two carriers on air at the same time
     - Reads and input credit are in job order (design-review finding R19). A CP-OFDM job overtakes a DFT-spread job at the merges once the DFT-spread job's input is complete, but when the symbols of an NR and an LTE-A carrier overlap in time, the records of the symbol that ends later cannot be credited before those of the job ahead of it, so both modes can miss target 2. A fix needs a credit register and an RE cursor per mode in ``aly_rd``. ``dfts_mixed_traffic`` seeds 0 to 3 run this case and fail: CP-OFDM worst 10,138 and 3,497 cycles beside LTE-A 4 × 1,200 (G = 2 and 12), 42,030 and 32,936 beside NR 1 × 3,240, with DFT-spread worst 16,913, 11,937, 54,947 and 45,874.
   * - 2, DFT-spread symbol beside a CP-OFDM carrier
     - A ready DFT-spread symbol waits for at most one CP-OFDM symbol at the merges, which at air rate can be the whole air time of that symbol (R20). An LTE-A 4 × 1,200 symbol can then take about 8,800 + 11,893 cycles, past the 20,000 cycles of target 2 for the DFT-spread mode. Ending a CP-OFDM segment at a channel group would need a result queue per job in ``aly_qr``.
   * - 2, NR 1 × 3,240 DFT-spread beside a full-band CP-OFDM carrier at G = 2
     - Needs 110% of the rate of ``aly_qr`` and about 1.12 beats per cycle of the read port (R21), so the CP-OFDM backlog grows every symbol and target 2 is missed (``dfts_mixed_traffic`` seed 2).
   * - make synth timing at 333 MHz
     - Not shown to be met by the K-best engine of the large build. ``aly_kb`` synthesized alone had a worst slack of −1,639 ps at the slow corner, with 1,164 failing endpoints in levels 0 to 4 (``implementation.rst``). They lay on one combinational chain through all eight levels, because a level's free-store report (``up_slot_free``) counted a store freed early by a list launched in the same cycle, and a launch waited for the next level's report. The RTL has since been changed so that the report uses registered state only and each level runs one phase ahead of the level above (``units/aly_kb.rst``). A Yosys cone check shows that no level's launch depends combinationally on another level's, but the engine has not been synthesized again to the end, so its slack is not known. The small build's engine (four levels) met the clock with +1,249 ps before the change. The build is synthesized unit by unit, not as one netlist. Unit outputs are now budgeted as registered, with budget pairs where a port cannot be, and ``scripts/boundary.py`` adds up both sides of every unit boundary through the synthesized glue (``implementation.rst``, Unit boundaries). Earlier the SDC gave every unit 600 ps of output delay, which let a path between two units take about 4.6 ns (design-review finding R18). On the netlists of commit d30ff0d every timed boundary fits its 2,800 ps, but the check fails, because ``aly_qr``, ``aly_mmse``, ``aly_white`` and ``aly_kb`` of the large build and ``aly_mmse`` and ``aly_kb`` of the small build had no netlist yet. Their boundaries are unchecked, and their outputs have not been timed against the new 2,400 ps output delay. Every other unit that finished meets the clock with the new SDC. The large build's ``aly_mmse`` met it with the earlier 600 ps output delay (+240 ps, measured before its Cholesky hold, FIFO packing and step split, as ``implementation.rst`` states).
   * - multiplier sharing
     - The multipliers of the ``aly_mmse`` Cholesky steps are shared over the group interval (80 to 26 in the large build) and the ``aly_white`` apply stage shares one set between the factor halves. Still at a duty of 1/6 are the 20 multipliers of the ``aly_rsqrt`` and ``aly_recip`` instances of ``aly_mmse``, its 20 squarers for the diagonal of G^−1, and 28 in ``aly_qr``. One ``aly_rsqrt`` cannot serve two steps, because at full rate every step asks for a root in the same cycle, and the ``aly_qr`` steps read their pivot and Gram row on the cycle the root returns and start on no fixed grid. ``implementation.rst`` lists every multiplier with its use and duty.

   * - power report of the small build (``make power``)
     - Printed for ``aly_rd``, ``aly_cfg``, ``aly_pm``, ``aly_llr``, ``aly_lin`` and ``aly_wr`` only (``implementation.rst``), so ``make power`` fails. ``aly_qr`` and ``aly_mmse`` were still in synthesis when the report was run, and ``aly_kb_array`` is synthesized only after its level chain is cut. ``aly_rd`` and ``aly_cfg`` were measured before the script gave OpenSTA a virtual clock, with the SDC clock, from which OpenSTA takes the clock-pin activity. That is exact for the ungated ``aly_cfg`` and overstates ``aly_rd`` by at most 0.4%. The run replayed the first 24,000 of the 166,775 cycles of ``power_one_third``, because Icarus simulated these netlists at 10 to 100 cycles per second on the shared machine (aly_rd took 28 minutes for the 24,000 cycles). That window holds reset, register setup and data symbols 0 and 1, and it leaves out symbols 2 to 11 and the two symbol periods without data, so it is busier than the slot on average. The figures hold no clock tree, no wire capacitance and no glitches, and the macro figures come from the platform's placeholder Liberty files.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``dfts_mixed_traffic``, seeds 0 to 3
     - Target 2 is missed with two carriers on air together. With the segment merges the CP-OFDM symbols take up to 10,144 cycles beside LTE-A 4 × 1,200 and the CP-OFDM and NR 1 × 3,240 DFT-spread symbols fall further behind every symbol (up to 42,030 and 54,947 cycles), because reads and credit are in job order (R18) and, for seed 2, ``aly_qr`` and the read port lack the rate (R20). ``verification.rst`` tabulates the figures.
   * - ``dfts_mixed_traffic``, seed 6
     - An NR 1 × 3,240 DFT-spread symbol followed by four full-band CP-OFDM symbols at G = 2. The CP-OFDM symbol right after it takes 3,019 cycles against 3,000 (``.ci/run`` of commit d906dc0). It met the bound by 24 cycles on the branch that built the segment merges, before the K-best levels were given their own phases. At G = 2 ``aly_qr`` needs 3 cycles per RE, so the CP-OFDM symbol has little slack left after the DFT-spread symbol's 3,240 items pass the merges at one per cycle.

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
   * - power activity window
     - The power figures come from the first 24,000 cycles of ``power_one_third`` (``implementation.rst``). ``aly_rd`` holds the paced job until its last symbol, and its gate was open on 99.6% of those cycles, against 79.6% over the whole test. The units fed per symbol were open on 14% to 15% of them, against about 12% over the whole test. The test itself was run only in the testbench built with ``ALY_TRACE=1``.
   * - aly_rd clocked while waiting for credit
     - ``aly_rd`` keeps its gate open while it holds a paced job, so its flops and its eight register-file macros are clocked on 79.6% of the cycles of ``power_one_third``, and it draws the most power of the units measured (``implementation.rst``).
   * - power simulation models
     - The netlists are simulated with cell models that Yosys builds from the Liberty functions and with a hand-written model of ``ICGx1``, not with the platform's Verilog models, which simulate about four times slower in Icarus. The simulation has no delays, so glitch power is missing.
   * - write-channel input paths
     - ``m_axi_wready`` and ``m_axi_awready`` feed aly_wr control logic directly, with no skid buffer.
   * - unit testbench coverage
     - The unit testbenches of ``aly_qr``, ``aly_kb`` and ``aly_mmse`` run both builds' parameters, and ``aly_idft`` and ``aly_white`` the large build's only, because the small build has neither unit. Only ``qr_gate`` runs ``aly_qr`` with ``gate_open`` low, and no ``qr_`` test drives INVALID markers.
   * - bounded write-order proof
     - ``dv/formal/wr_order``, the write order proof in CI, is bounded: depth 11 for each write and depth 19 for completion, because step 12 of the per-write checks did not finish in 5 minutes. Within depth 19 the completion task checks the done pulse but not the idle unit. An unbounded proof is written in ``dv/formal/wr_stream``. It is meant to prove the checker's own ``a_stream_order``, ``a_stream_entered`` and ``a_stream_complete`` for two contexts by k-induction, strengthened by the state lemmas ``a_input_state`` to ``a_stream_state`` of ``aly_wr_checker``. It is not closed. Its base case passes at depth 2. Induction at depth 2 failed once, on ``a_ring_state``, because the lemma's beat total was 7 bits wide and wrapped in an unreachable state. After the total was widened, the second run failed after 40 minutes on ``a_response_state``. The same lemma then failed in ``dv/tb/wr/run.sh`` on every seed, which traced the fault to the lemma itself: it took the distance of a write from the end of the checker's queue at 8 bits instead of 5, so a queue that had wrapped gave a wrong issue number. With that fixed (commit eb70727) the lemmas hold in simulation. The third run ended after 360 s, with the load lower, on ``a_stream_order`` itself, because no lemma tied the low address bits of an issued LLR write to zero. That lemma, and one that excludes the unused write kind 3 from the checker's queue, were added in commit 7874bc7. The run on that commit passed its base case at depth 2, and its induction step had not ended after 11 minutes, when it was stopped for lack of time. Building the model takes Yosys about 40 s of CPU time, and each run took 6 to 40 minutes of wall-clock time, depending on the load, so even a closed proof would not meet the 600 s limit of ``make formal`` on a loaded host. The folder therefore holds an ``OUTSIDE_CI`` file. The lemmas hold in the three seeds of ``dv/tb/wr/run.sh``. The top-level tests that bind the checker (``job_random``, ``job_two_codewords``, ``job_mixed_random`` and ``job_abort*`` on the large build) have not been run with the lemmas, because the large testbench had compiled 15 of its 82 files after 80 minutes at ``ALY_BUILD_JOBS=2`` on the loaded machine and the build was stopped. Longer streams and a full beat buffer are otherwise left to simulation.
   * - record-after-response proof outside CI
     - ``dv/formal/wr_record`` proves by k-induction on ``aly_wr_issue`` that a record is issued only when none of its job's LLR writes waits for a response and that no LLR write of the job follows it (``a_record_after_b`` and ``a_record_last`` in ``aly_wr_checker``). The proof passes with bitwuzla in 1,440 s of wall-clock time on the loaded machine, over the 600 s limit, so it runs outside CI. It covers the issue stage alone, with the burst FIFOs and the job-end FIFO replaced by an environment that offers a job end only with its own job-end entry, and it follows two contexts.
   * - K-best level proof not closed
     - ``dv/formal/kb_level`` is meant to prove that every vector on level 1 keeps exactly its K smallest children, with 2 parents, K = 4 and 2 or 4 points. Its base case holds to depth 4, but k-induction still fails on its own strengthening lemmas, and its cover task did not reach the vector's last turn within 10 minutes, so it runs outside CI. It also leaves out the early reservation, because a free upstream can send parents sooner than the real upstream level, and it assumes that each parent's children come in non-decreasing distance. That a level keeps the K smallest therefore rests on ``a_merge_top_two``, ``a_merge_leaves``, ``a_vector_order`` and ``a_vector_count`` in simulation and on the model comparison. ``dv/formal/kb_merge`` proves the tree alone for 4 parents with the tree loaded every cycle, because held results and 8 or more parents did not finish in 5 minutes.
   * - seed rule proof
     - The seed rule is proved by k-induction at ``NUM_LAYERS`` 2 and K = 4 in ``dv/formal/kb_seed_prep``, ``kb_seed_level`` (levels 0 and 1), ``kb_seed_list`` and ``kb_seed_head``, which shows that no list head is overwritten before it is read. The step that joins the levels, that a forward between levels always finds a free store, is checked in simulation only, because it depends on the launch timing of two levels and on the early reservation, which no single-level proof can see. Larger K and layer counts were not run.
   * - line coverage and its exclusions
     - ``make coverage`` counts 17 functions of ``dv/coverage/exclusions.tsv`` as excluded, each with its reason (functions that Verilator evaluates only at elaboration). The four functions called from continuous assignments or folded per loop index are counted again, because the coverage builds reach them at run time.
   * - line counts of combinational blocks
     - An ``always_comb`` block without branches counts as run whenever one of its inputs changes after the first reset, including the reset cycles, so its line count says little about the stimulus. Branch counts are not affected. The coverage builds keep these blocks whole with ``-fno-split``, which the builds without coverage do not, and the large build then reports one false combinational loop (UNOPTFLAT, ``fail`` of ``aly_cfg_check``), which Verilator settles by evaluating it again.
   * - interface rules without a top-level check
     - ``verification.rst`` (Specification coverage) maps 99 rules of ``interface.rst`` to tests, and 9 have none: ``test_en`` forcing the gates open, outputs driven from flops (structural), the JOB_SEQ wrap at 2^32, an INPUT_CREDIT write in the cycle an abort completes, a COMP_RD write in the cycle a job start is checked, a ring write between head and tail (undefined outcome), channel reads taking priority over RE reads, the LOAD_HIGH edge counts, and operand isolation, which ``perf_target4`` reports without a limit. PM_IDLE 0, the set-wins rule of IRQ_STATUS (DONE only) and the first AXI4-Lite handshake after reset are checked in part.
   * - formal proof times under load
     - With the load average near 26, ``kb_seed_list`` timed out at the 600 s limit of ``scripts/formal.py`` and then passed alone in 530 s, and ``kb_merge`` took 346 s, against 57 s and 109 s on a less loaded machine. ``make formal`` on a busy or 2-core host can therefore fail on time alone.
   * - CI time
     - The last ``.ci/run`` (commit d906dc0, before the known-failure list named ``dfts_mixed_traffic`` seed 6) took 55 minutes 46 seconds on 8 cores, over the 30-minute aim, with a second ``.ci/run`` beside it for its first 29 minutes. Its test step took 1,704 s and its mutants 1,277 s. It exited 1 only because seed 6 was not yet listed. Neither the time on 8 cores alone nor the time on 2 cores has been measured since coverage and formal were added (51 minutes 56 seconds on 2 cores before).
   * - unit boundary check before placement
     - The boundary check adds up slow-corner figures of synthesized netlists with ideal clocks. Wires are covered only by the 100 ps allowance, the skew of the gated clocks of ``aly_pm`` against the ungated clock is not included, and hold is checked only against each unit's own 50 ps and −50 ps minimum delays, not added up. Reset release is not timed, because recovery and removal checks are off before placement. One ``aly_kb`` netlist stands for every engine. The ``unit_gate_open`` outputs of ``aly_pm`` leave 35 ps of their 300 ps budget, before the long wires to every unit are placed.
   * - netlists older than the RTL
     - Every synthesis, boundary, netlist and power figure comes from netlists of commit d30ff0d. Since then the K-best levels have their own phases, the stream merges of the glue in front of ``aly_qr`` and ``aly_lin`` were replaced by the segment merges (``aly_mix_lead``, ``aly_mix_follow``), ``aly_wr`` keeps per-job write state and ``aly_white`` has a deeper channel FIFO. None of these has been synthesized, so their timing and the boundaries they touch are not known for the current RTL.
   * - synthesis runs stopped
     - The runs of ``aly_mmse`` and ``aly_qr`` of the large build, ``aly_mmse`` of the small build, and one ``aly_kb`` engine of the large build (on the RTL with the cut level chain) were stopped unfinished after 1.5 to 2.5 hours, while they were still mapping submodules with ABC on a machine shared with seven other builds. They have no netlist, so their timing with the new SDC, their boundaries, their reset check and their power are not known. The small build's ``aly_kb_array`` was not started.
   * - control outputs of the netlist check
     - The reset check judges an output as control by its name (``valid``, ``ready``, ``busy``, ``irq_`` and the other patterns of ``implementation.rst``). An output outside the patterns, such as ``cfg_pm_engine_mode``, is only listed if it stays unknown. None of the checked units left such an output unknown.
   * - place-and-route verdict script
     - ``scripts/pnr_table.py`` has been run only on missing and malformed reports, because no unit finished detailed route after it was added. Its reading of a routed unit's reports has not been seen.
   * - port delays of the place-and-route runs
     - Every run used ``syn/constraint.sdc`` with 600 ps of maximum output delay. The SDC now gives outputs 2,400 ps of maximum delay, for registered outputs, and the runs must be repeated with it.
   * - place-and-route figures of aly_pm, large build
     - The large build's ``aly_pm`` row was measured on a commit that was not recorded, before ``fbdee06``, and its route memory was not kept.
   * - aly_qr pass-through of jobs without QR
     - For a CP-OFDM job that aly_qr only forwards (linear or single-layer), the first RE of each group waits for the group's last channel column, because aly_qr must know whether an abort cut the group. The pass-through is one RE per cycle only while the channel stream keeps up. The block rate is set by aly_mmse, which waits for the same columns.
