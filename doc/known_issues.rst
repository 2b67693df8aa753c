Known issues
============

This list holds every feature not yet built, every missed or unmeasured
target and every test that fails, each with its reason. Tests listed here
stay in the suite. ``dv/known_failures.txt`` names the failing test runs
that ``make test``, ``make coverage`` and ``make mutants`` report as known failures instead
of failing.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - place and route
     - ``make pnr`` places and routes each unit on its own, because both builds are far past 40,000 cells, and it fails. After CTS every unit's port delays are referred to the clock at its own median register (``implementation.rst``, Clock reference). On commit ``b686570`` (RTL of ``e8ae259``) the large build's ``aly_pm`` routes with no DRC violation and meets setup and hold at both corners (+89.2 ps setup and +8.9 ps hold worst, ``implementation.rst``, Results), where on ``e8ae259`` it missed setup by 16.6 ps. The small build's ``aly_pm`` routes with no DRC violation and meets setup and hold at both corners on commit ``db9bba7`` (+91.2 ps setup and +7.4 ps hold worst), after an earlier run on ``b686570`` had been stopped in the second iteration of detailed route for lack of time. On commit ``db9bba7`` the small build's ``aly_cfg`` routes with no DRC violation and meets setup and hold at both corners, by +3.5 ps of setup at the slow corner (``rst_n`` to ``s_axil_arready``) and +0.1 ps of hold at the fast corner (a register-file macro of the job ring), in 170 minutes of flow time with a router peak of 6,176,072 kB resident and 6,415,732 kB virtual. The large build's ``aly_cfg`` was not run on this or any earlier commit with logs, because the ``aly_pm`` runs, the placement runs and the small ``aly_cfg`` took the time available on the shared machine, one flow run at a time. The detailed router's first-iteration peak grows with the cells of the unit, by 0.32 to 0.36 MB per synthesized cell in ``aly_pm`` and 0.45 MB in the small ``aly_cfg``, whose router grew again in its second iteration (``implementation.rst``, Router memory). ``aly_wr`` (about 9 to 10 GB at 0.35 MB per cell, more at the rate of ``aly_cfg``) and every larger unit are expected to pass the 7,000,000 kB that one run may take here, and from the small build's ``aly_llr`` up they come near or past the 24 GB of the machine, so they are listed with their synthesis slack only. The small ``aly_wr``, ``aly_llr`` and ``aly_lin`` were taken to detailed placement only (see placement timing of the small units, under Targets). The glue of ``aly_top`` is not routed.
   * - netlist checks
     - The synthesized netlists of this RTL leave reset from X in Icarus with every control output known, for all 11 units of the small build and 12 of the 13 units of the large build, the large engine of 1.13 million cells and the large ``aly_qr`` of 1.10 million cells (netlist of db9bba7, 10.88 GB) included (``scripts/netlist.sh``, ``implementation.rst``). The large ``aly_mmse`` has no netlist, so it was not checked. No top-level test has run on a netlist, because the whole design is not synthesized as one netlist.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 2, two carriers on air at the same time
     - Reads and input credit are in job order (design-review finding R19). A CP-OFDM job overtakes a DFT-spread job at the merges once the DFT-spread job's input is complete, but when the symbols of an NR and an LTE-A carrier overlap in time, the records of the symbol that ends later cannot be credited before those of the job ahead of it, so both modes can miss target 2. ``dfts_mixed_traffic`` seeds 0 to 3 run this case and fail: CP-OFDM worst 10,144 and 3,490 cycles beside LTE-A 4 × 1,200 (G = 2 and 12), 42,030 and 32,889 beside NR 1 × 3,240, with DFT-spread worst 16,917, 11,920, 54,959 and 45,823 (``.ci/run`` of commit 7030a4d). A second design gave each mode its own credit register and read the two modes in two lanes of ``aly_rd`` that take turns by burst and by channel group. It was built and measured but is not in this RTL, because it broke aborts with both modes in ``aly_mmse`` (``dfts_abort`` and ``dfts_abort_busy`` failed, and one random mixed run never completed its abort). Its best figures, with each carrier credited in its own register, were CP-OFDM worst 5,824, 2,585, 37,233 and 4,038 cycles and DFT-spread worst 20,758, 20,785, 46,420 and 49,522 for seeds 0 to 3, so it also missed target 2 in all four. Seeds 4 to 7 passed with it (seed 6 at 2,959). The remaining misses follow from R20 and R24, and seeds 0, 2 and 3 ask for more than the block's rate (R24). Target 2 with two carriers on air is therefore not met after two attempts.
   * - 2, DFT-spread symbol beside a CP-OFDM carrier
     - A ready DFT-spread symbol waits for at most one CP-OFDM symbol at the merges, which at air rate can be the whole air time of that symbol (R20). An LTE-A 4 × 1,200 symbol can then take about 8,800 + 11,893 cycles, past the 20,000 cycles of target 2 for the DFT-spread mode. Ending a CP-OFDM segment at a channel group would need a result queue per job in ``aly_qr``.
   * - 2, NR 1 × 3,240 DFT-spread beside a full-band CP-OFDM carrier at G = 2
     - Needs 110% of the rate of ``aly_qr`` and about 1.12 beats per cycle of the read port (R21), so the CP-OFDM backlog grows every symbol and target 2 is missed (``dfts_mixed_traffic`` seed 2). The pair also needs 110% of ``aly_mmse``, which takes one RE item every two cycles, at any G (R24).
   * - 2, LTE-A 4 × 1,200 DFT-spread beside a full-band CP-OFDM carrier at G = 2
     - Needs 0.894 beats per cycle of the read port, 99% of the 0.9 it gives at 10% wait states (R24), so the backlog that a DFT-spread segment leaves is never worked off (``dfts_mixed_traffic`` seed 0).
   * - make synth timing at 333 MHz
     - Not shown for the large build's ``aly_mmse``. Every other unit of both builds meets 3.0 ns at the slow corner with the current SDC, the worst being the large ``aly_pm`` at +35.3 ps (``implementation.rst``, Results, from commits 7316cf3 and d1f54d0, and db9bba7 for the large ``aly_qr``). The large engine, which missed by 1,639 ps before its level chain was cut, meets with +72.1 ps at its ports and +675.0 ps inside. The large ``aly_mmse`` has had three syntheses on the current RTL without a result (see synthesis runs stopped). Its best figure is +240 ps with the earlier SDC on older RTL. The boundary check passes in the small build (98 connections, worst 2,127.8 ps) and fails in the large build for want of the ``aly_mmse`` netlist, although its 136 connections among the other units, ``aly_qr`` of db9bba7 included, fit (worst 1,780.0 ps, the ``aly_qr`` RE ready to ``aly_rd``). The build is synthesized unit by unit, not as one netlist.
   * - placement timing of the small units
     - Taken to detailed placement on commit ``db9bba7`` (``ALY_PNR_STAGE=place``, ideal clocks, wires estimated from the placement), the small build's ``aly_wr`` misses setup at the slow corner by 78.3 ps, ``aly_llr`` by 51.2 ps and ``aly_lin`` (RTL of ``db9bba7``, run on ``d75a6ff``) by 97.2 ps, where their synthesized netlists met it (``implementation.rst``, Placement results). Every failing path ends at an output port, and the buffers that the flow places on the ports take 31 to 100 ps of its budget. The failing paths are ``gate_open`` to ``m_axi_bready`` (400 ps in and the default 2,400 ps out, which leave 100 ps) and the ``busy`` decode in ``aly_wr``, ``llr_wr_ready`` to ``array_llr_ready`` in ``aly_llr``, and the output FIFO read pointer to every bit of ``lin_disp_item`` in ``aly_lin``. ``syn/constraint.sdc`` was not changed, so the budgets of these ports still count no port buffer. ``aly_rd`` was not started, for lack of time. No unit was taken past placement, so these figures carry neither the clock tree nor routed wires.
   * - multiplier sharing
     - The multipliers of the ``aly_mmse`` Cholesky steps are shared over the group interval (80 to 26 in the large build) and the ``aly_white`` apply stage shares one set between the factor halves. Still at a duty of 1/6 are the 20 multipliers of the ``aly_rsqrt`` and ``aly_recip`` instances of ``aly_mmse``, its 20 squarers for the diagonal of G^−1, and 28 in ``aly_qr``. One ``aly_rsqrt`` cannot serve two steps, because at full rate every step asks for a root in the same cycle, and the ``aly_qr`` steps read their pivot and Gram row on the cycle the root returns and start on no fixed grid. ``implementation.rst`` lists every multiplier with its use and duty.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``dfts_mixed_traffic``, seeds 0 to 3
     - Target 2 is missed with two carriers on air together. With the segment merges the CP-OFDM symbols take up to 10,144 cycles beside LTE-A 4 × 1,200 and the CP-OFDM and NR 1 × 3,240 DFT-spread symbols fall further behind every symbol (up to 42,030 and 54,947 cycles), because reads and credit are in job order (R19) and, for seeds 0, 2 and 3, ``aly_qr``, ``aly_mmse`` or the read port lack the rate (R21, R24). ``verification.rst`` tabulates the figures.
   * - ``dfts_mixed_traffic``, seed 6
     - An NR 1 × 3,240 DFT-spread symbol followed by four full-band CP-OFDM symbols at G = 2. The CP-OFDM symbol right after it takes 3,019 cycles against 3,000 (``.ci/run`` of commit d906dc0). It met the bound by 24 cycles on the branch that built the segment merges, before the K-best levels were given their own phases. At G = 2 ``aly_qr`` needs 3 cycles per RE, so the CP-OFDM symbol has little slack left after the DFT-spread symbol's 3,240 items pass the merges at one per cycle.
   * - ``rule_abort_outcome``, seeds 1 and 2 of both builds
     - An ABORTED record is written, acknowledged and counted by COMP_WR while read bursts of its job are still outstanding, where ``interface.rst`` (Abort) lets a job complete ABORTED only once its outstanding reads and writes have finished. In each of the three rounds per run in which the memory held back the read data of a CP-OFDM job or, in the large build, a DFT-spread job for 2,000 to 4,000 cycles, and the abort came within 300 cycles of the job's first read, COMP_WR counted the record with 3 to 16 of the job's read bursts outstanding (first in small seed 1 at cycle 2,807, COMP_WR 6 with 5 bursts outstanding, where 5 was expected until the last read beat). ABORT_DONE came after the last read beat in every round, so no later job could start on the late data. Software that frees a job's input buffers on its ABORTED record can still have them read. The other checks of the test pass (``verification.rst``, Outcome tests).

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
     - The power figures come from one test, ``power_one_third``, on the netlists of 7316cf3 and the ``aly_kb`` engine netlist of d1f54d0, each seed replayed over its whole test. Seed 0 (G = 2, 166,775 cycles) was traced in the testbench of 7316cf3. Seed 1 (G = 12, 166,765 cycles) was traced in the testbench of db9bba7 and measured with ``ALY_POWER_SEED=1 scripts/power.sh`` on all 11 units (``implementation.rst``, Results at G = 12). Seed 2 (G = 2, 166,763 cycles), traced with the testbench binary of the seed 1 run, was measured on the eight smaller units only. ``aly_qr``, ``aly_mmse`` and the ``aly_kb`` engine were not run for it, for lack of time, so their spread between seeds at one grouping is not known. No other seed, no DFT-spread job and no other load has been measured. The test itself was run only in the testbench built with ``ALY_TRACE=1``.
   * - aly_rd clocked while waiting for credit
     - ``aly_rd`` keeps its gate open while it holds a paced job, so its flops and its eight register-file macros are clocked on 79.6% of the cycles of ``power_one_third``, and it draws 14,596.6 µW of the 69,664.3 µW of the 11 units, the most of any unit after ``aly_qr`` (``implementation.rst``).
   * - power simulation models
     - The netlists are replayed by the project's own two-state, zero-delay gate simulator (``dv/power/netsim.cpp``), whose cells are truth tables from the Liberty functions, with the clock gate from its state table and the macros from the behavioural models of ``dv/netlist/aly_macro_models.v``. It has no delays, so glitch power is missing, and it starts every flop and macro word at 0 where a four-state simulator holds X. It was checked against the earlier Icarus path on ``aly_pm`` and ``aly_cfg`` over 3,000 cycles only. Verilator was not used, because its compile of the large netlists would not have finished in the time available. The output check against the RTL run allows a 10% difference in the toggles of a unit's outputs, because the RTL run starts its storage from random values. Because a unit's inputs change 100 ps after its clock edge, an output that depends on an input through logic can pulse for 100 ps where the RTL run shows no change. ``qr_disp_ready`` of ``aly_kb_dispatch`` and ``array_llr_ready`` of ``aly_llr`` have one such pulse each over the test, counted as two toggles. The ``aly_kb`` engine netlist of commit ``d1f54d0`` is replayed from the trace of commit ``7316cf3``, whose engine ports agree with those of a ``d1f54d0`` run after cycle 528.
   * - write-channel input paths
     - ``m_axi_wready`` and ``m_axi_awready`` feed aly_wr control logic directly, with no skid buffer.
   * - unit testbench coverage
     - The unit testbenches of ``aly_qr``, ``aly_kb`` and ``aly_mmse`` run both builds' parameters, and ``aly_idft`` and ``aly_white`` the large build's only, because the small build has neither unit. Only ``qr_gate`` runs ``aly_qr`` with ``gate_open`` low, and no ``qr_`` test drives INVALID markers.
   * - bounded write-order proof
     - ``dv/formal/wr_order``, the write order proof in CI, is bounded: depth 11 for each write and depth 19 for completion, because step 12 of the per-write checks did not finish in 5 minutes. Within depth 19 the completion task checks the done pulse but not the idle unit. An unbounded proof is written in ``dv/formal/wr_stream``. It is meant to prove the checker's own ``a_stream_order``, ``a_stream_entered`` and ``a_stream_complete`` for two contexts by k-induction, strengthened by the state lemmas ``a_input_state`` to ``a_stream_state`` of ``aly_wr_checker``. It is not closed. Its base case passes at depth 2. Induction at depth 2 failed once, on ``a_ring_state``, because the lemma's beat total was 7 bits wide and wrapped in an unreachable state. After the total was widened, the second run failed after 40 minutes on ``a_response_state``. The same lemma then failed in ``dv/tb/wr/run.sh`` on every seed, which traced the fault to the lemma itself: it took the distance of a write from the end of the checker's queue at 8 bits instead of 5, so a queue that had wrapped gave a wrong issue number. With that fixed (commit eb70727) the lemmas hold in simulation. The third run ended after 360 s, with the load lower, on ``a_stream_order`` itself, because no lemma tied the low address bits of an issued LLR write to zero. That lemma, and one that excludes the unused write kind 3 from the checker's queue, were added in commit 7874bc7. The run on that commit passed its base case at depth 2, and its induction step had not ended after 11 minutes, when it was stopped for lack of time. The lemmas had failed in most top-level tests, because ``a_job_state`` compared the packer with LLR bases that the interface allows to be unaligned (LLR_BASE1 of a one-codeword job). With that lemma fixed they hold in the top-level tests listed in ``verification.rst``, but the first ``.ci/run`` with them in every test (commit a147374) stopped on ``a_job_state`` in the large build's ``perf_target1_k8`` seeds 0 to 3, ``perf_target1_k16``, ``perf_target1_k16_auto`` and ``perf_target2`` seed 0, between cycles 131,951 and 143,462 of a full slot. The lemma was wrong. One of its terms required bit 20 of every byte count to be clear, a bound from the proof's environment, while a legal stream holds up to 1,467,648 bytes and the full-slot job's count passes 2^20 at its 32,768th RE. Since commit 42978bf the term bounds each count by 1,467,648 bytes, every simulation checks the lemmas, and the seven runs pass with them (``verification.rst``). The proof has not been run with the changed term. A second attempt asserts the lemmas in the harness as immediate assertions, so that induction runs at depth 1, and widens the environment to what the block sends: a context reloaded once it is free, INVALID jobs that send only a marker, and an unaligned LLR_BASE1 of a one-codeword job. With the earlier environment the induction step had not ended after 2,400 s. With the wider one it failed twice, each time in a state that no lemma excluded, and each gap was closed by a new term: an aligned base for every stream that has received bytes (``a_job_state``), and no unwritten byte or open burst in the job-end step of a marker (``a_packer_state``). With both terms the base case passes at depth 1, and the induction step was still undecided when the run was stopped at its limit of 2,400 s. Building the model takes Yosys 1 to 8 minutes of wall-clock time on the loaded machine, and each run took 9 to 40 minutes, so even a closed proof would not meet the 600 s limit of ``make formal``, and the folder keeps its ``OUTSIDE_CI`` file. ``verification.rst`` lists the runs. Longer streams and a full beat buffer are otherwise left to simulation.
   * - record-after-response proof outside CI
     - ``dv/formal/wr_record`` proves by k-induction on ``aly_wr_issue`` that a record is issued only when none of its job's LLR writes waits for a response and that no LLR write of the job follows it (``a_record_after_b`` and ``a_record_last`` in ``aly_wr_checker``). The proof passes with bitwuzla in 1,440 s of wall-clock time on the loaded machine, over the 600 s limit, so it runs outside CI. It covers the issue stage alone, with the burst FIFOs and the job-end FIFO replaced by an environment that offers a job end only with its own job-end entry, and it follows two contexts.
   * - K-best level proof at one small size
     - ``dv/formal/kb_level`` proves by k-induction that a vector on level 1 keeps exactly its K smallest children, with the early reservation, for 2 parents per store, K = 4 and 2 or 4 points, and task ``level3`` proves the same for level 3. Larger stores, K of 8 and 16, 8 or more points and level 2 were not run. The expansion and the next-child arithmetic are cut loose, so the proof takes each parent's children as non-decreasing in distance and as many as its points, which ``a_merge_leaves`` and the model comparison check in simulation only, and it leaves the survivors' symbols to the model comparison. The CI task takes the followed vector's distances as 3-bit values, which give every order of its children. Task ``wide`` proves the same with 24-bit distances and task ``cover`` reaches the vector's last turn. Both are run by hand only, because ``wide`` took 247 s to 483 s on the loaded machine and ``cover`` took 899 s, most of it writing its witness files. ``level3`` (175 s) is run by hand as well, to keep ``make formal`` short. ``dv/formal/kb_merge`` proves the tree alone for 4 parents with the tree loaded every cycle, because held results and 8 or more parents did not finish in 5 minutes.
   * - seed rule proof
     - The seed rule is proved by k-induction at ``NUM_LAYERS`` 2 and K = 4 in ``dv/formal/kb_seed_prep``, ``kb_seed_level`` (levels 0 and 1), ``kb_seed_list`` and ``kb_seed_head``, which shows that no list head is overwritten before it is read. The step that joins the levels, that a forward between levels always finds a free store, is checked in simulation only, because it depends on the launch timing of two levels and on the early reservation, which no single-level proof can see. Larger K and layer counts were not run.
   * - line coverage and its exclusions
     - ``make coverage`` counts 17 functions of ``dv/coverage/exclusions.tsv`` as excluded, each with its reason (functions that Verilator evaluates only at elaboration). The four functions called from continuous assignments or folded per loop index are counted again, because the coverage builds reach them at run time.
   * - line counts of combinational blocks
     - An ``always_comb`` block without branches counts as run whenever one of its inputs changes after the first reset, including the reset cycles, so its line count says little about the stimulus. Branch counts are not affected. The coverage builds keep these blocks whole with ``-fno-split``, which the builds without coverage do not, and the large build then reports one false combinational loop (UNOPTFLAT, ``fail`` of ``aly_cfg_check``), which Verilator settles by evaluating it again.
   * - interface rules without a top-level check
     - ``verification.rst`` (Specification coverage) maps the rules of ``interface.rst`` to tests. ``rule_re_read_order`` checks at every AR beat that RE reads and credit keep job order behind a paced job that waits for credit. It does not check the header and channel reads of later jobs, because ``interface.rst`` allows them to run ahead without requiring it. The test counts them instead. In the runs of both builds they ran ahead during a hold only while the held job was inside its last symbol, and never came after a later job's. Three have no top-level check, because the ports do not show them: the JOB_SEQ wrap at 2^32 (at least 2^35 cycles of jobs), LOAD_HIGH following an RE on the 5th edge after the K-best array takes it (an internal handshake), and operand isolation, which the bound isolation checkers assert and ``perf_target4`` reports without a limit. Three more are checked in part. ``rule_outputs_registered`` shows that no input reaches an output without a clock edge, but logic between flops and an output needs a netlist check. ``rule_test_en`` runs jobs and the gate rules with ``test_en`` high, but the forced clocks do not show at the ports. ``rule_channel_priority`` checks the first channel burst of a job with empty staging only, because the free staging space is not visible later in a job. ``rule_quiesce_waits`` checks a reopen asked for during a quiesce, but not a quiesce asked for during a reopen, because a reopen lasts at most 2 cycles, less than one register access.
   * - timing of the rule tests
     - ``rule_comp_rd_start`` cannot see the start check itself. It takes the start after an ENABLE write as the reference and fails only if a COMP_RD write starts the job sooner, or within 1 cycle of the write. ``rule_channel_priority`` allows a channel request 16 cycles after the header beat arrives, a figure chosen by the test, not the specification. In ``rule_irq_set_wins`` a W1C cannot reach the cycle in which a refused register write sets RING_ERROR or COMP_ERROR, because the register port answers one write before it takes the next. The closest W1C comes 3 cycles after the set, so the set-wins rule of these two bits is not exercised.
   * - ports with ``test_en`` high
     - The ports do not follow the same cycles as with ``test_en`` low. In ``rule_test_en`` the two runs of one seed first differ 586 and 1,875 cycles after reset on the large build and 457 and 589 on the small build (seeds 1 and 2), each time at the AW of a write burst, which comes two cycles earlier with ``test_en`` high in both large runs, two cycles later in small seed 1 and one cycle earlier in small seed 2. With ``test_en`` high an idle ``m_axi_bready`` can also differ. ``units/aly_pm.rst`` states that every handshake still waits for an open gate. ``interface.rst`` promises no cycle timing for ``test_en``, so the test reports the difference and does not fail on it.
   * - formal proof times under load
     - With the load average near 26, ``kb_seed_list`` timed out at the 600 s limit of ``scripts/formal.py`` and then passed alone in 530 s, and ``kb_merge`` took 346 s, against 57 s and 109 s on a less loaded machine. With a load average near 19, ``kb_level`` also reached the limit, against 69 s in the ``.ci/run`` of a147374. ``make formal`` on a busy or 2-core host can therefore fail on time alone.
   * - CI time
     - ``.ci/run`` of commit 7030a4d passed in 85 minutes 23 seconds pinned to 2 cores, inside the 120 minutes of CI there, and that of commit bad7e20 in 33 minutes 53 seconds pinned to 4 cores (``verification.rst``, Run times). It has not been measured on 8 cores since the build cuts of eb74c04, so the 30-minute aim there is not shown. The last 8-core figure, 51 minutes 12 seconds for a147374 on a machine shared with other work, came before those cuts. The top-level builds still compile at ``-O2`` and take the largest part of ``make test`` (about 1,900 and 900 processor seconds), and ``-O1`` was not tried on them, because the run time of the large build's tests at ``-O1`` and the verdicts of the top-level mutants from such seeds were not measured.
   * - run order before a full run
     - ``dv/run_times.tsv`` holds the processor times of the small build's top-level runs, the ``aly_idft`` runs, the builds of both top levels and of five unit benches, the longest large-build run and 12 mutants only. Every other job starts in the default order of its suite, so a long run of the large build can start late and lengthen the end of ``make test`` until the file is refreshed from a full run.
   * - unit cycle budget above the time-out
     - The cycle budget of the ``aly_idft`` bench, 40 million cycles, would take about 1,300 s at the measured 30,000 cycles per processor second, past the 600 s time-out of ``run_unit_tests.sh``, while ``idft_cycles``, its longest run, needs 2.3 million. A fault that keeps the ports moving without finishing would therefore end on the time-out, which counts as not decided, not on the watchdog. The no-transfer limit of 200,000 cycles still catches a unit that stops. The ``aly_white`` budget of 60 million cycles has not been timed.
   * - unit boundary check before placement
     - The boundary check adds up slow-corner figures of synthesized netlists with ideal clocks. Wires are covered only by the 100 ps allowance, the skew of the gated clocks of ``aly_pm`` against the ungated clock is not included, and hold is checked only against each unit's own 50 ps and −50 ps minimum delays, not added up. Reset release is not timed, because recovery and removal checks are off before placement. One ``aly_kb`` netlist stands for every engine. The ``unit_gate_open`` outputs of ``aly_pm`` leave 35 ps of their 300 ps budget, before the long wires to every unit are placed.
   * - netlists older than the RTL
     - The row of the large ``aly_qr`` in the synthesis results comes from commit db9bba7, whose run gave the figures of its e8ae259 run. Every other synthesis, boundary, reset-check and power figure comes from netlists of commit 7316cf3 or, for the ``aly_kb`` engine, d1f54d0, and no file of the synthesis file lists has changed since. The timing of the large build's ``aly_mmse`` on this RTL is not known (see make synth timing).
   * - synthesis runs stopped
     - The large build's ``aly_mmse`` has no netlist of the current RTL. Its run on commit e8ae259 started with the others and was still mapping its seventh kept submodule in ABC after 3.5 hours on two cores, and its run on commit d30ff0d was stopped unfinished after 2.5 hours. A third run tried the flow's area script (ABC_AREA), whose single mapping pass is much shorter than the five rounds of the speed script. ABC had grown to 9.4 GB on the apply stage, one module of about 441,000 generic cells, after 42 minutes, and the machine had no memory left with six other synthesis runs beside it, so the run was stopped unfinished. Splitting ``aly_mmse_apply`` into kept submodules, so that ABC maps it in parts, would be the next step. Its boundaries in the large build, its reset check and its power are therefore not known.
   * - control outputs of the netlist check
     - The reset check judges an output as control by its name (``valid``, ``ready``, ``busy``, ``irq_`` and the other patterns of ``implementation.rst``). An output outside the patterns, such as ``cfg_pm_engine_mode``, is only listed if it stays unknown. None of the checked units left such an output unknown.
   * - place-and-route verdict script
     - ``scripts/pnr_table.py`` has read the reports of routed units with no violation left only (the large ``aly_pm`` of ``e8ae259`` and of ``b686570``, and the small ``aly_pm`` of ``db9bba7``). A unit with violations left was checked on a made-up set of reports only, with three entries in ``5_route_drc.rpt``, the same count as the router's last line and a negative setup slack, on which it failed the unit and still wrote its row. On the same reports it also stopped with an error when the two counts differed, when a report or a step log was missing and when a figure line did not parse. Its placement stage has read the reports of two whole ``ALY_PNR_STAGE=place`` runs of ``scripts/pnr.sh``, the small ``aly_wr`` and ``aly_llr`` of ``db9bba7``, and failed both on their slow-corner setup slack. Their area, flow time and peak memory agree with the flow's step logs. On a copy of the ``aly_wr`` reports it stopped with an error when the figures file, a step log or the reset check log was missing, when a figure line did not parse or was left out, and when a step log had no elapsed time. With the slow-corner setup slack made positive it passed the unit although the fast-corner hold slack was still negative, as intended for a placed unit.
   * - clock reference of the unit runs
     - After CTS each unit is timed with its port delays referred to the clock at its median register, which assumes that the tree of ``aly_top`` gives the registers of every unit the same insertion delay. That tree has not been built, so the assumption is not checked, and the skew of the gated clocks of ``aly_pm`` (``unit_clk``) against the ungated clock is not part of any unit run. Skew inside a unit is timed (161.4 to 176.9 ps of insertion delay at the slow corner in the large ``aly_pm``). Because output hold is also counted from the unit's own edge, short output paths take hold buffers, such as the 43 ps (slow corner) on each ``unit_gate_open`` output of the large ``aly_pm``.
   * - router memory of aly_cfg
     - The small ``aly_cfg`` of ``db9bba7`` routed under the 7,000,000 kB limit of a run with 0.58 GB to spare (6,415,732 kB of virtual memory at its peak, in the second iteration of detailed route). Its first iteration peaked at 5.58 GB, against the 4.0 GB extrapolated from the stopped ``d30ff0d`` run of the large ``aly_cfg``, so the router estimates of the units not run (``implementation.rst``, Not run) are low by at least a quarter. The large ``aly_cfg`` has about as many cells (12,482 against 12,479) and is expected near the same peak, but it has not been run, for lack of time. Pin access runs twice in the stock flow, once in global route and again in detailed route, and took 23 and 19 minutes of the 170 minutes of the small ``aly_cfg``.
   * - area waste not removed in aly_qr and aly_mmse
     - The area account (``implementation.rst``, Area account) found waste in the K-best level stages, and three changes in the RTL, in place since commit d1f54d0, take 16.4% of the cells from the large engine (1,354,657 to 1,132,327) and 13.7% from the small one, with bit-exact lists and unchanged rate. The account also lists squarers for 40 norms in ``aly_qr`` and 20 squared magnitudes in ``aly_mmse``, and the ``qr_meta_t`` FIFO of every QR step, which carries every row of R for four layers even in the small build (14,238 cells per step), none of them changed. The large build's mapped figures per submodule of ``aly_qr`` and ``aly_mmse`` are missing, because the large ``aly_mmse`` has never finished synthesis and the large ``aly_qr`` netlist of e8ae259 was not kept.
   * - aly_qr pass-through of jobs without QR
     - For a CP-OFDM job that aly_qr only forwards (linear or single-layer), the first RE of each group waits for the group's last channel column, because aly_qr must know whether an abort cut the group. The pass-through is one RE per cycle only while the channel stream keeps up. The block rate is set by aly_mmse, which waits for the same columns.
   * - abort outcome of each job
     - A job whose input the reader had passed on when the abort was taken must complete normally, and every other job in flight ABORTED. The ports do not show when the reader passes a job's input on. ``rule_abort_outcome`` checks the cases whose outcome is certain: a job that has written every LLR byte must complete OK, and a paced job short of credit, a job queued behind it and a job whose read data is held back must complete ABORTED. For any other job in flight, such as one whose reads have all returned but whose LLRs are not all written, the abort tests accept either outcome and check only the record fields and that the streams hold a prefix of the model's. They do require at least one ABORTED record, so an abort that never cuts a job fails.
   * - reads accepted before their write
     - ``reg_same_cycle`` and ``reg_same_cycle_effects`` require a read accepted before its write is taken to return the old value. With no idle cycles in the register master every read was accepted in the cycle of its write (100 of 100 reads in ``reg_same_cycle`` seed 1 and 120 of 120 in ``reg_same_cycle_effects`` seeds 1 and 2, on both builds), so that case was not exercised.
