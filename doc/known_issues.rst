Known issues
============

This list holds every failing test, every target that is missed or not
shown, every feature not built and every known weakness, one row each with
its reason. Failing tests stay in the suite. ``dv/known_failures.txt``
names the failing runs, which ``make test``, ``make coverage`` and
``make mutants`` report as known failures instead of failing. Figures are
those of ``make test`` in the ``.ci/run`` of commit 9caa482 unless a row
names another source. "Over patterns" means the worst of the test's runs
on many memory wait-state patterns (``+pattern=N``).

.. csv-table::
   :header: "item", "reason", "best figure"
   :widths: 25, 50, 25

   "``dfts_mixed_traffic`` seed 0 fails: LTE-A 4 × 1,200 DFT-spread at G = 12 and full-band CP-OFDM at G = 2 on air together", "Reads and input credit are in job order (design review R19), and the pair needs 0.894 beats per cycle, 99% of the read port at 10% wait states (R24).", "CP-OFDM up to 10,351 cycles against 3,000 over 50 patterns, in the sixth of the run's six NR symbol periods; the worst grows by about 1,600 cycles a period from the third on. DFT-spread up to 17,184"
   "``dfts_mixed_traffic`` seed 2 fails: NR 1 × 3,240 DFT-spread at G = 12 and full-band CP-OFDM at G = 2 on air together", "Job order (R19), and the pair needs 110% of ``aly_qr``, 1.12 read beats per cycle (R21) and 110% of ``aly_mmse`` (R24), so both modes fall behind every symbol.", "CP-OFDM 28,052 cycles, DFT-spread 38,282"
   "``dfts_mixed_traffic`` seed 3 fails: NR 1 × 3,240 DFT-spread and full-band CP-OFDM on air together, both at G = 12", "Job order (R19), and the pair needs 110% of ``aly_mmse``, which takes one RE item every two cycles at any G (R24).", "CP-OFDM 8,429 cycles, DFT-spread 18,656"
   "``dfts_mixed_traffic`` seed 6 fails: four full-band CP-OFDM symbols at G = 2 right after an NR 1 × 3,240 DFT-spread symbol at G = 12", "``aly_qr`` needs 3 cycles per RE at G = 2, which leaves little slack once the 3,240 DFT-spread items have passed the merges at one per cycle, and the skid buffers of the K-best path add 3 cycles per item.", "CP-OFDM up to 3,713 cycles against 3,000 over 50 patterns"
   "``dfts_nr_then_cp_target2`` seeds 0 to 3 fail: three full-band CP-OFDM symbols at G = 2 after an NR 1 × 3,240 DFT-spread symbol at G = 2, records credited in pieces of 32", "The cause of ``dfts_mixed_traffic`` seed 6 (above). The second CP-OFDM symbol misses on every pattern.", "CP-OFDM up to 3,748 cycles against 3,000 over patterns 0 to 149 of each seed, DFT-spread up to 16,362"
   "target 2 for a DFT-spread symbol beside a CP-OFDM carrier", "A ready DFT-spread symbol can wait for one whole CP-OFDM segment at the merges (R20). Ending a segment at a channel group needs a second group-result FIFO in ``aly_qr``.", "LTE-A 4 × 1,200 can take about 20,690 cycles against 20,000 (computed, R20)"
   "place and route (``make pnr``) fails", "The detailed router keeps every worker of a batch, with its rule checker, until the batch ends, about 0.45 MB per synthesized cell on ASAP7 (``implementation.rst``, Router memory). Every unit from ``aly_wr`` up needs more than the 7 GB of one run and, from the small ``aly_llr`` up, more than a 24 GB machine. The dispatchers were not routed for lack of time, and no unit was routed at reduced size.", "``aly_pm`` and ``aly_cfg`` of both builds and the K-best collector of both builds pass at both corners"
   "small ``aly_rd`` misses setup after placement", "The worst path runs from the read pointer of the RE output FIFO through its read mux to ``rd_re_item``. Registering the item after the FIFO, as ``aly_lin`` does, would remove it.", "−24.7 ps at the slow corner (bf3308f)"
   "large build boundary check not run", "The OpenSTA check needs a netlist and timing model of every unit, and six large units were not synthesized again from the current RTL (see synthesis figures of older RTL).", "small build passes with +725.7 ps (unit netlists of 94657bb)"
   "output check of the large build not run", "``make outputs`` passes on the small build (unit netlists of 94657bb). Six large units have no netlist of the current RTL.", "small build: 36 of 36 outputs from flops"
   "no top-level test on a netlist", "The design is synthesized unit by unit, never as one netlist. Each unit netlist passes the reset check instead.", "every unit netlist passes the reset check"
   "glue of ``aly_top`` not placed, clock tree of ``aly_top`` not built", "Units are routed on their own. Each is timed with its port delays referred to its own median register, which assumes equal insertion delay in every unit, and the skew of the gated clocks (``unit_clk``) is in no run.", "insertion delay 161.4 to 176.9 ps in the large ``aly_pm``"
   "boundary check before placement", "OpenSTA times the glue with slow-corner unit models and ideal clocks, every unit clocked from the root clock. Wires are covered only by the 100 ps allowance, gated-clock skew is not timed, paths through the units' ``rst_n`` pins are left out and hold is not checked.", "small build worst slack +725.7 ps (94657bb)"
   "CI time on 2 cores not measured on this RTL", "``.ci/run`` of 9caa482 took 13 min 26 s on 8 cores. The last 2-core run (7030a4d, 85 min 23 s) came before the -O1 testbench builds, which halve the build time.", "85 min 23 s on 2 cores (7030a4d)"
   "``make formal`` near its time limit", "Proof times vary with the host. ``kb_seed_list`` and ``kb_level`` have reached the 600 s limit of ``scripts/formal.py``, and a time-out fails the target.", "57 s and 106 s"
   "unbounded write-order proof not closed", "``dv/formal/wr_stream`` passes its base case, but its induction step is undecided after 2,400 s, so it stays outside CI. ``wr_order`` proves the write order to depth 11 and completion to depth 21.", "base case at depth 1"
   "record-after-response proof outside CI", "``dv/formal/wr_record`` passes by k-induction but takes longer than the 600 s limit. It covers the issue stage of ``aly_wr`` with two contexts.", "pass in 1,440 s"
   "K-best level and seed-rule proofs at small sizes only", "``kb_level`` is proved for 2 parents per store, K = 4 and 2 or 4 points, the seed rule at ``NUM_LAYERS`` 2 and K = 4. Larger sizes and the joining step between levels are left to simulation.", 
   "mutant M04 waived", "It lowers the busy of ``aly_rd_re`` only while ``aly_rd`` stays busy through the job's active context, which ``a_start_inactive`` and ``a_re_walk_active`` assert. A proof at the scope of ``aly_rd`` did not finish in 50 minutes.", 
   "power measured on one test of the small build only", "``power_one_third`` at seeds 0 and 1 on all 11 units, seed 2 on eight. No DFT-spread job, no other load and no large-build power has been measured.", "69.7 mW (seed 0), 68.7 mW (seed 1)"
   "power figures without clock tree, wires or glitches", "The netlists are taken before CTS and placement, and the replay has no delays. Macro power comes from placeholder Liberty models.", "55.6 mW of the 69.7 mW in the macro models"
   "``aly_rd`` clocked while waiting for credit", "It keeps its gate open while it holds a paced job, so its flops and eight macros are clocked on 79.6% of the cycles of ``power_one_third``.", "14.6 mW of 69.7 mW"
   "power replay models", "The gate-level replay is a two-state zero-delay simulator that starts every flop at 0, checked against Icarus on ``aly_pm`` and ``aly_cfg`` over 3,000 cycles only.", "totals agree to 0.01%"
   "multipliers at a duty of 1/6", "The 12 multipliers of the four ``aly_rsqrt`` instances of ``aly_mmse`` and 28 in ``aly_qr`` are not shared, because groups may enter at any spacing of 6 cycles or more, so two steps can ask for a root in one cycle.", 
   "synthesis figures of older RTL", "The large ``aly_rd``, ``aly_wr``, ``aly_llr``, ``aly_lin``, ``aly_kb_collect`` and ``aly_kb_dispatch`` rows are of the older RTL that ``implementation.rst`` names, because a large-build synthesis takes one to three hours per unit. Each meets 333 MHz on its own RTL.", 
   "flop arrays over 4,096 bits", "The selection state of each K-best level stays in flops, because the top-two selection reads every parent on every cycle.", "12,110 bits per level"
   "``aly_mmse`` FIFOs in the large build", "The column, result and ginv FIFOs use 10 to 13 of each 32-word register file's rows, and their words already hold every lane, so packing cannot help.", "84 macros"
   "write-channel input paths", "``m_axi_wready`` and ``m_axi_awready`` feed ``aly_wr`` control logic directly, with no skid buffer.", 
   "``aly_idft`` sub-bank accesses", "A one-read one-write sub-bank can be read and written in one cycle at different rows. The checker asserts distinct rows and one access per port.", 
   "``aly_white`` solver time", "The solver takes 495, 251 and 111 cycles per whitening symbol at 4, 3 and 2 layers. It never limits at air rate. At 2 layers the next symbol's whitened group reaches ``aly_qr`` only after the current symbol's last sample has passed the merges, then waits the 92-cycle group latency of ``aly_qr`` and 2M + 1 rotation cycles, so an unpaced symbol takes about 92 + 2M + 1 cycles.", "unpaced symbols of at most 108 and 60 subcarriers go at one per solve at 4 and 3 layers; at 2 layers 120, 142 and 189 cycles per symbol at 12, 24 and 48 subcarriers"
   "high-SNR saturation", "Normalized samples saturate at 256 noise standard deviations, so 4 × 8 256-QAM at K = 8 loses detection above about 36 dB per-layer SNR if NOISE_FLOOR is set too low. ``interface.rst`` gives the setting that caps the SNR at 30 dB.", "no loss with the cap, in the bit-true model"
   "linear gain saturation", "``gain_t`` saturates at 1 + SINR = 1,024, so linear and single-layer LLR magnitudes are capped above 30 dB post-equalization SINR. Signs are not affected.", "NR 1 × 3,240 on 8 antennas reaches it at about 21 dB per-antenna SNR"
   "rank-deficient channels in ``aly_mmse``", "With two nearly identical strong columns the bias and gain of those layers are limited by the reciprocal square root's error of about 2^−13. They stay bounded, and the K-best path is not affected.", 
   "read-error flag of aborted jobs", "An ABORTED record does not report an earlier read error in FLAGS[8], because the end-of-job marker carries one status. ``interface.rst`` states this.", 
   "``aly_qr`` pass-through of jobs without QR", "The first RE of each group of a linear or single-layer job waits for the group's last channel column, because ``aly_qr`` must know whether an abort cut the group. The block rate is set by ``aly_mmse``, which waits for the same columns.", 
   "isolation checks by value", "The ``aly_mmse`` finish, apply and group inverse checkers compare register values of absent layers and antennas, so a load of an unchanged value passes them.", 
   "JOB_SEQ wrap not checked at the ports", "The wrap at 2^32 needs 2^35 cycles of traffic.", 
   "LOAD_HIGH after an RE not checked at the ports", "The 5th edge after an RE is timed from an internal event that the ports do not show.", 
   "operand isolation not checked at the ports", "``interface.rst`` gives no limit for it, so only the bound checkers see it.", 
   "forced clocks of ``test_en`` not checked", "The ports do not show whether a gate is forced open. ``rule_test_en`` checks jobs, protocol and the gate rules with ``test_en`` high.", 
   "channel priority inside a symbol of an unpaced job", "The ports do not show the staging space, so ``rule_channel_priority`` checks only symbols that start with both buffers empty. Its 16-cycle allowance after the header is the test's own figure.", 
   "quiesce asked for during a reopen", "A reopen lasts at most 2 cycles, which is shorter than one register write, so the register master cannot reach it.", 
   "set wins for RING_ERROR and COMP_ERROR", "Both are set by refused register writes, and the closest W1C the register master can place comes 3 cycles after the set.", "closest W1C 3 cycles after the set"
   "start check of ``rule_comp_rd_start``", "The cycle in which a job start is checked shows at the ports only through JOB_SEQ.", 
   "read accepted before its write is taken", "The register master does not reach this meeting.", 
   "abort outcome checked for certain cases only", "The ports do not show when the reader passes a job's input on, so a job in flight between the certain cases may complete either way. The tests check its record fields and stream prefix.", 
   "ports with ``test_en`` high", "The ports do not follow the same cycles as with ``test_en`` low, and ``interface.rst`` promises no cycle timing for ``test_en``, so ``rule_test_en`` reports the difference.", "first difference 457 to 1,875 cycles after reset"
   "unit stimulus of ``aly_qr``", "Only ``qr_gate`` runs ``aly_qr`` with ``gate_open`` low, and no ``qr_`` test drives INVALID markers.", 
   "unit bench cycle budget above the time-out", "The ``aly_idft`` bench budget of 40 million cycles exceeds the 600 s time-out, so a fault that keeps the ports moving ends as undecided, which still fails. The ``aly_white`` budget has not been timed.", 
   "line counts of combinational blocks", "A branch-free ``always_comb`` block counts as run whenever an input changes, so its line count says little about the stimulus. Branch counts are not affected.", 
   "control outputs of the netlist reset check", "An output is judged as control by its name. An output outside the patterns, such as ``cfg_pm_engine_mode``, is only listed if it stays unknown.", "none left unknown"
   "place-and-route verdict script", "``scripts/pnr_table.py`` has read real reports of passing routed units and failing placed units only. A routed unit with violations left was checked on made-up reports.", 
