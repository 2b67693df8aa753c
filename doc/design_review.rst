Design review
=============

Each finding below is a concrete case worked through the design against
the requirements. It gives the failing case, its severity, the fix in the
design or the reason for none, and the test or run that covers it. A
finding without a fix is also listed in ``known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Target 1 at K = 8 on one engine. A level stage with one K-way minimum gives one survivor per cycle, so a vector takes K cycles a level and the slot takes 314,496 cycles against 166,500.
     - high
     - Every level stage delivers two survivors per cycle and interleaves as many vectors as its selection loop has cycles.
     - kb_throughput (2, 4 and 8 cycles per vector at K = 4, 8, 16), kb_corner (two picks from one parent); perf_target1_k8 and perf_target1_k16
   * - R2
     - Target 2 timed from the cycle the block accepts the last RE. A block that falls behind air rate accepts late, so the figure stays small while the real latency grows each symbol.
     - high
     - Latency is measured from the air arrival of a symbol's last RE, slots run back to back, and every RE beat must be accepted within the staging depth of its arrival.
     - perf_target2, with a staging-lag check that fails when the wait states are raised to 45%
   * - R3
     - Target 2 at G = 2 with 20% wait states needs 3.75 read cycles per RE against 3.63 of air time.
     - high
     - The read port's limit is stated (0.826 beats per cycle at G = 2, about 17% wait states) and target 2 runs at 10% wait states.
     - perf_target2 seeds 0 (G = 2) and 1 (G = 12)
   * - R4
     - DFT-spread 1 × 3,240. Draining an IDFT bank at one vector per 2 cycles makes a bank's cycle 24,043 cycles against 23,786 for two symbols.
     - high
     - Banks drain one vector per cycle, and single-layer samples pass aly_white and aly_lin at one per cycle.
     - idft_cycles (aly_idft drains one vector per cycle, transform of 1 × 3,240 in 5,789 cycles); white_rate (single-layer samples at one per cycle through aly_white); dfts_perf_target2 and perf_target2_dfts, full-slot DFT-spread runs at air rate with every LLR checked (worst 9,159 cycles for 1 × 3,240 and 8,918 for 4 × 1,200)
   * - R5
     - A one-port staging RAM needs 235,896 accesses in 166,500 cycles, one-port IDFT sub-banks halve the transform rate, and a 256-bit ring entry without a write mask needs a read-modify-write on every register write.
     - high
     - Staging on a one-read one-write RAM, IDFT sub-banks with disjoint read and write sets, and the ring held as 512 × 32 words.
     - RAM wrapper checkers in every simulation; make synth maps the arrays to macros
   * - R6
     - At one-third load, enables driven by a stage's valid stay high nearly all the time when a stage holds several interleaved vectors.
     - high
     - Registers load per vector slot, only when that vector's result returns, and target 4 counts flop-weighted effective enables.
     - perf_target4 at the one-third load of ``units/aly_pm.rst``, from the activity counters in the aly_kb, aly_qr and aly_idft checkers (CP-OFDM: aly_kb 3.8%, aly_qr 8.9% at G = 2; DFT-spread: aly_idft 27.0%, aly_qr 0.9%)
   * - R7
     - aly_qr sized for an 8 × 4 matrix takes 8 to 9 cycles for the augmented 12 × 4, so G = 2 needs 4.0 to 4.5 cycles per RE.
     - high
     - aly_qr decomposes the augmented 12 × 4 matrix every 6 cycles.
     - qr_throughput (6.000 cycles per decomposition)
   * - R8
     - An abort after 700 of 1,200 subcarriers leaves a partial symbol in a unit, so ABORT_DONE never rises or the next job is misaligned.
     - high
     - aly_rd sends an end-of-job marker for every in-flight job, every unit with per-group or per-symbol state drops it on the marker, and records are written after the marker and every B response.
     - job_abort on both builds, each abort followed by jobs checked against the model; qr_abort
   * - R9
     - A symbol whose LLRs end part-way through a beat waits for the next symbol's LLRs, about 30,000 cycles for LTE-A 4 × 1,200 64-QAM.
     - high
     - aly_wr writes what it holds at every symbol end with that symbol's strobes, and the rest of the beat follows with the complementary strobes on the same ID.
     - job_random, job_two_codewords and perf_target2 seed 1, with byte-exact strobe checks in the memory model
   * - R10
     - A block reset while the fabric still owes beats on the fixed IDs lets old beats be taken as new data.
     - high
     - rst_n is the AXI reset of both interfaces, so the interconnect resets its side with the block.
     - job_reset_traffic and reg_reset_mid_access, with memory models that drop their port state on reset
   * - R11
     - 72 one-PRB jobs with slow software overwrite unread completion records, and DONE set before the record's B response lets software read a stale record.
     - high
     - COMP_RD register, completion slots reserved at job start, and DONE after the record's own B response.
     - job_comp_lag, and the record-before-DONE check in every job test
   * - R12
     - A gated engine whose held ready reads high accepts a vector on an edge it never sees.
     - high
     - Every input ready is ANDed with the registered open state of the unit's gate, and a gate never closes while its unit is busy or woken.
     - aly_pm checker in every simulation; job_light_load, pm_gates, job_reconfig and pm_quiesce at the top level; kb_gated (engine behind a modelled gate with single vectors), idft_gate and qr_gate (aly_qr behind a modelled gate, with pauses inside channel groups); all tests run with test_en low
   * - R13
     - The augmented metric adds ‖x‖², so a 16-QAM bit can get the wrong sign and the list's best entry can differ from the linear decision.
     - high
     - aly_llr subtracts each entry's symbol energy before the bit minima.
     - test_maxlog of the reference model self-tests
   * - R14
     - At G = 2 with no storage for the decomposition latency, REs wait for their group's results, and a collector that reserves a slot per vector stalls the engine.
     - high
     - The channel stream reads ahead, group-result and join FIFOs are sized by Little's law, and engines freeze on registered output backpressure.
     - perf_target1_k8 seeds 0 to 3 (G = 2, 4, 6, 12); write backpressure in every top-level job test
   * - R15
     - An LTE-A job with codeword 0 at 64-QAM and codeword 1 at 16-QAM cannot be described with one modulation per job.
     - high
     - One modulation per codeword in the descriptor and per-position modulation in the engine.
     - job_two_codewords and job_random
   * - R16
     - In mixed traffic an NR CP-OFDM symbol behind an LTE-A DFT-spread symbol waits about 8,700 cycles at aly_qr and misses 3,000.
     - medium
     - The merges in front of aly_qr and aly_lin choose by readiness, one symbol or marker at a time, led by the re merge, with a CP-OFDM job held only while an older DFT-spread job is still in aly_mmse. aly_wr keeps each job's write state and issues records in job order (``microarchitecture.rst``, Mixed traffic).
     - dfts_mixed_traffic, which fails when a CP-OFDM symbol's last LLR comes more than 3,000 cycles after its last RE or a DFT-spread symbol's more than 20,000 (seeds 4 to 7: CP-OFDM symbols right after a DFT-spread symbol; seeds 0 to 3: two carriers on air together, R19); job_mixed_random on both builds (mixed modes with INVALID jobs, aborts, K and modulation changes, checked against the model); the checkers of aly_mix_lead, aly_mix_follow and aly_wr in every simulation
   * - C1
     - Nothing tells aly_rd which REs the estimator has written. A real SRAM answers at once, so a job started at the slot's start reads the previous slot's data and completes without error.
     - high
     - Paced jobs read RE records only as far as INPUT_CREDIT allows, and a symbol's header and channel are read once its first record has credit.
     - job_paced and perf_target2, whose memory returns its current contents and whose REs are credited at air time
   * - C2
     - With 63 records unconsumed and 8 jobs queued, every job passes a check that counts only written records, and 71 records go into 64 slots.
     - high
     - A job starts only while (JOB_SEQ − COMP_RD) mod 128 is below 64, which counts started jobs whose records are not yet written.
     - job_comp_lag (63 records unconsumed, 8 jobs queued, exactly one starts)
   * - C3
     - NOISE_FLOOR is a received power but would also be loaded into the dimensionless covariance Σ_w, so scaling y, H and σ together changes DFT-spread LLRs.
     - medium
     - NOISE_FLOOR only clamps σ². The diagonal of Σ_w is loaded with one least significant bit of its format (2^−24), as the Whitening section of ``numerics.rst`` states.
     - test_dfts of the model self-tests (scaling by 2^−4 to 2^6 gives identical LLRs in both modes and both precisions); dfts_scaling at the top level (the RTL gives identical LLRs in both modes); white_corners (zero noise)
   * - R17
     - A K-best engine that holds three copies of every parent record per slot and a full work record per slot at every level needs 412,840 flop bits, too many to synthesize, and puts most of the block's clocked area in two engines.
     - high
     - Per-vector rows, parent paths and lists are kept in RAM wrappers, and parents are selected in place. An engine holds 132,770 flop bits and 440,192 RAM bits, counted by the Yosys command in ``units/aly_kb.rst``.
     - kb unit tests (bit-exact lists, kb_throughput 2, 4 and 8 cycles per vector), perf_target1_k8 and perf_target1_k16
   * - R18
     - With 600 ps of input delay and 600 ps of output delay on every unit port, a unit can spend 2.3 ns after its last flop and the unit it drives another 2.3 ns before its first flop, so a path such as aly_llr to the K-best collector over ``array_llr_ready`` is allowed about 4.6 ns against a 2.9 ns cycle while both units meet their own timing.
     - high
     - Unit outputs are registered. The SDC gives every output 2,400 ps of output delay and every input 600 ps of input delay, which leaves 500 ps to the driving unit, 2,300 ps to the receiving unit and 100 ps for the wire. A ready that passes a unit without a flop, a gate open signal and a decoded busy take a budget pair whose two delays add up to the period.
     - ``scripts/boundary.py``, run by ``make synth``, times the glue of ``aly_top`` and ``aly_top_small`` in OpenSTA with a timing model of every unit linked in, and fails on any path with less slack than the 100 ps wire allowance. ``make outputs`` lists every top output that passes logic after its last flop. Each unit's own timing checks its share of every pair
   * - R19
     - Two carriers on air at once. Reads and input credit are in job order, so with one job per symbol in the order the symbols end, a symbol that ends later cannot be credited before every record of the job ahead of it. An NR 1 × 3,240 DFT-spread symbol queued behind a CP-OFDM symbol is then read in one burst of about 3,500 beats after its end, and a CP-OFDM symbol that ends after a DFT-spread symbol waits at the reader for that job's records.
     - high
     - None. Reads and credit stay in job order. A reader that serves the modes side by side needs a credit register per mode and two lanes in aly_rd, and it must also limit the DFT-spread symbols between itself and the merges and issue a paced group only after its records are requested, because with the modes interleaved in aly_mmse the clear rule of R22 deadlocks. ``interface.rst`` (Input pacing, Sustained load) states the limit, and ``known_issues.rst`` lists it.
     - dfts_mixed_traffic seeds 0 to 3, which run an NR CP-OFDM carrier and a DFT-spread carrier whose symbols overlap, one job per symbol in the order the symbols end, and fail when a symbol misses its bound
   * - R20
     - A ready LTE-A DFT-spread symbol that arrives just after a full-band CP-OFDM symbol's first RE passed the leader waits for that whole CP-OFDM segment, about 11,893 cycles at air rate, which gives 8,797 + 11,893 = 20,690 cycles against 20,000.
     - high
     - None. The wait is bounded by one CP-OFDM segment, stated in ``microarchitecture.rst`` and asserted by ``a_b_wait_bound``. Ending a segment at a channel group needs a change in aly_qr, which takes channel groups ahead of their REs into one group-result FIFO: a second group-result FIFO, so that the groups from aly_rd and those from aly_white fill one FIFO each in the order of their own source, and an RE takes its result from the FIFO of its source. The chan merge in front of aly_qr would then go, and the leader could end a CP-OFDM segment after any channel group with its REs. The abort rules of aly_qr (a group counts as present once its last column is in) would apply per FIFO. ``known_issues.rst`` lists the miss.
     - ``a_b_wait_bound`` in every large-build simulation; dfts_mixed_traffic fails when a DFT-spread symbol's last LLR comes more than 20,000 cycles after its last RE
   * - R21
     - A budget for NR 1 × 3,240 beside a full-band CP-OFDM carrier that counts engine cycles only misses ``aly_qr``. With the CP-OFDM carrier at G = 2, aly_qr needs 9,828 + 3,240 = 13,068 cycles per 11,893-cycle symbol, and with the NR carrier at G = 12 the read port needs 1.12 beats per cycle.
     - high
     - The budget in ``microarchitecture.rst`` uses aly_qr's rate per G and gives the load of each combination. NR 1 × 3,240 beside a full-band CP-OFDM carrier at G = 2 is beyond the block and is listed in ``known_issues.rst``.
     - dfts_mixed_traffic seed 2 (NR 1 × 3,240 beside a full-band CP-OFDM carrier at G = 2); the load figures are computed from the measured qr_throughput and idft_cycles rates
   * - R22
     - A clear rule worded as "DFT-spread contexts whose eq marker is still in aly_mmse" omits a DFT-spread job that has started but is still being read. A CP-OFDM job started then is clear at once, and its lin items wait in aly_mmse behind the DFT-spread job while the merges sit in its segment: deadlock.
     - medium
     - The rule counts every DFT-spread job started before, reading or not, until its eq marker leaves aly_mmse, which is what aly_mix_lead records from the job start. Its checker asserts the rule against its own record of start order (``a_a_clear``).
     - ``a_a_clear`` in every large-build simulation; dfts_mixed_traffic and the random mixed-traffic tests
   * - R23
     - One job per symbol does not give a symbol's record early: a one-symbol CP-OFDM job behind a one-symbol DFT-spread job still holds its record until the DFT-spread record is issued.
     - low
     - ``interface.rst`` gives no such advice and states that a record waits at most until every older job's record has been issued.
     - ``a_record_order`` in every simulation, and the record order checks of the top-level tests
   * - R24
     - A load budget that counts ``aly_qr`` and the read port at G = 2 only misses two limits. ``aly_mmse`` takes one RE item every two cycles for either mode, and a full-band NR CP-OFDM carrier with NR 1 × 3,240 DFT-spread needs 0.275 + 0.272 = 0.548 items per cycle, 110% of it at any G. LTE-A 4 × 1,200 at G = 12 beside the full-band carrier at G = 2 needs 0.826 + 0.067 = 0.894 beats per cycle of the read port, 99% of the 0.9 it gives at 10% wait states, so the backlog of a DFT-spread segment is never worked off.
     - high
     - None. Both cases are beyond the block. ``microarchitecture.rst`` (Mixed traffic) gives both loads, and ``known_issues.rst`` lists them.
     - dfts_mixed_traffic seeds 0, 2 and 3
   * - R25
     - An abort that meets a job whose read data the memory holds back. The ABORTED marker leaves ``aly_rd`` at once, so the record is written and counted by COMP_WR with up to 16 read bursts of the job outstanding. Software that frees the job's input buffers on its record can then have them read again.
     - high
     - An ABORTED marker leaves only once no read burst of its job is outstanding in either stream, 5 cycles after the last R beat when it waits for it.
     - rule_abort_outcome seeds 1 and 2 on both builds; the freed-buffer check of the memory model in every job test; ``a_chan_aborted_drained`` and ``a_re_aborted_drained`` in every simulation
   * - R26
     - Synthesis of the large ``aly_mmse``. Its apply stage is one module of about 441,000 generic cells, and ABC does not finish it within 9.4 GB.
     - medium
     - Every product array of the apply, finish, Gram and group inverse stages is a module of its own (``aly_mmse_products``), so no module that ABC maps is above 78,000 generic cells. The diagonal squares use the idle weight multipliers and one ``aly_recip`` serves every layer.
     - ``make synth`` of the large ``aly_mmse`` (03cb1a3, 2 hours, 3.58 GB peak); the ``aly_mmse`` unit bench and the top-level tests, which compare every LLR with the bit-true model
   * - R27
     - Unit outputs with logic after the last flop (``gate_open`` to ``m_axi_bready`` and ``m_axi_rready``, the ``busy`` decodes, ``llr_wr_ready`` to ``array_llr_ready``, the FIFO read pointer to ``lin_disp_item``) and a ready that crosses ``aly_wr``, ``aly_llr`` and the collector to the engines without a flop. Port buffers at placement take the last 31 to 100 ps, and the small ``aly_wr``, ``aly_llr`` and ``aly_lin`` miss setup.
     - medium
     - The outputs are registered. Two-entry skid buffers with a registered ready cut the ready chain at ``aly_wr``, ``aly_llr``, the collector and the dispatcher, so no ready crosses more than one unit boundary without a flop, at full rate. RREADY, BREADY and ARLEN come straight from flops.
     - placement of the small ``aly_wr``, ``aly_llr`` and ``aly_lin`` (4354a8d, setup met); ``make outputs`` on the small build; kb_throughput, perf_target1_k8 and perf_target2
   * - R28
     - Routing a unit of 12,479 synthesized cells (the small ``aly_cfg``) takes 6.2 GB and 170 minutes, so every larger unit looks out of reach. The detailed router keeps every worker of a batch with its rule checker until the batch ends, about 0.45 MB per synthesized cell on ASAP7, and on glibc it never returns the memory between batches.
     - medium
     - The flow runs on jemalloc, which returns a finished batch's memory and cuts detailed route from 131 to 35.5 minutes. The peak itself is the router's, so units from ``aly_wr`` up are listed with their synthesis and placement figures.
     - ``make pnr`` of ``aly_pm`` and ``aly_cfg`` in both builds (0d1b60a, d8dd71c, eb34009); a heap profile of the large ``aly_cfg`` router
   * - R29
     - A linear job of 4 layers at G = 12 with no wait states. ``aly_qr`` reserves an output entry per accepted RE until the dispatcher pops it together with the RE's ``aly_lin`` item, 16 to 19 cycles later. Six entries cover 12 cycles at one RE every 2 cycles, so the RE fork stalls both branches for 3 to 4 cycles every 9 or 10 REs and the job runs at 2.33 cycles per RE against 2.0.
     - high
     - The rotation output holds 12 entries, 10 for the round trip and 2 of margin, with the triangles in the RAM wrapper. On the DFT-spread side the ``aly_white`` output FIFOs of 32 entries already cover the join.
     - perf_rate_linear and perf_rate_kbest on both builds; ``a_reserve_depth``, ``a_reserve_tri`` and ``a_reserve_head`` in every simulation
   * - R30
     - A DFT-spread job of one symbol followed by a CP-OFDM job of two symbols. After the DFT-spread job's last symbol the leader sees that job's marker and the CP-OFDM job's next symbol, alternates to the CP-OFDM symbol, and the DFT-spread record waits 2,985 cycles, or until a paced later job is credited.
     - high
     - Once a job's last symbol or a cut symbol has ended, the leader decides only that job's marker from the same source, as soon as it reaches the head. A marker already at the head behind its own symbol is taken first. A job that an abort stops exactly at a symbol end can still see one segment of the other mode before its marker, but that segment belongs to an older job, whose record comes first, or to an aborted job that carries no data.
     - rule_record_follows_llr seeds 1 to 4; ``a_marker_next`` and ``a_marker_prompt`` in every simulation
