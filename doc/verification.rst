Verification
============

The block is verified against ``interface.rst`` and ``numerics.rst`` by a
bit-true C++ reference model, a top-level testbench for each build, unit
testbenches for the arithmetic blocks, ``aly_qr``, the K-best engine,
``aly_idft`` and ``aly_white``, SystemVerilog checkers bound into every
simulation, SymbiYosys proofs of the properties that simulation reaches
least easily, and deliberate test bugs (mutants) that show the tests can
fail. Every top-level test compares every LLR byte and every completion
record word with the model.

Running the checks
------------------

You run the whole suite from the repository root:

.. code-block:: sh

   make lint elab test coverage formal mutants

.. csv-table::
   :header: "target", "what it runs", "fails when"

   "``make lint``", "Verible format check of every listed source, Verilator ``-Wall`` and slang on both builds with the checkers", "Verilator or slang fails, or a file is not in Verible format or does not converge under it"
   "``make elab``", "Yosys ``read_slang`` elaboration of both builds (``scripts/elab.sh``)", "a latch, a combinational loop or a multiple driver"
   "``make test``", "model self-checks, unit testbenches, the quick fixed-point loss run and the top-level tests of both builds, with coverage counting on", "any run fails that is not a listed known failure"
   "``make coverage``", "merges the counts of ``make test`` (``scripts/coverage.sh``)", "lines or branches below 90%, or a cover point not hit"
   "``make formal``", "the SymbiYosys proofs of ``dv/formal`` (``scripts/formal.py``)", "a proof fails, is undecided, times out at 600 s or crashes"
   "``make mutants``", "the mutants of ``dv/mutants/table.tsv`` (``scripts/mutants.sh``)", "a mutant survives that is neither proved equivalent nor waived, or does not build, or is not decided, or a row's line is gone or names no test"

``make test`` and ``make mutants`` share ``ALY_BUILD_JOBS`` job slots among
all their builds and runs (``scripts/pool.py``), longest job first by the
processor times in ``dv/run_times.tsv``. Set it to the number of cores you
can spare. ``dv/known_failures.txt`` names the runs that are reported as
known failures instead of failing the target, and every one of them is in
``known_issues.rst``.

Top-level testbench
-------------------

The top-level testbench is a C++ program built by Verilator around
``aly_top`` (``dv/tb/top``). It drives the register port as software would,
serves the memory port from a sparse byte memory, and compares every LLR
byte and record word with the model (``aly_model::run_job``) or, for
INVALID jobs, with the validation rules of ``interface.rst``. You build and
run it per build:

.. code-block:: sh

   dv/tb/top/build.sh large            # build/top/large/Valy_top
   dv/tb/top/run_tests.sh large        # every test and seed of tests.txt
   dv/tb/top/run_tests.sh small job_   # tests whose name starts with job_
   build/top/large/Valy_top +test=job_random +seed=3 \
     +verilator+rand+reset+2 +verilator+seed+3

The small build is built through its own top, ``aly_top_small``.
``dv/tb/top/tests.txt`` lists every test with its fixed seeds and builds.
Every flop starts from a random value and ``rst_n`` is held low for a
random number of cycles. A run fails on a design assertion, on its cycle
budget (``+budget=``, two million cycles by default) or on any failed
check. A wrong LLR byte does not stop the run, which prints the first
mismatching bytes and fails at its end with the count of mismatching jobs.
``test_en`` is low in every test except ``rule_test_en``.

The register master inserts zero to three idle cycles before each request,
between AW and W and before BREADY and RREADY. The memory model takes a
wait percentage, read and write-response latencies, W stalls, error
responses on chosen beats or bursts, and an option that raises AWREADY only
while WVALID is high. Read data is the memory's content when the beat is
presented, so a read issued before its data is written returns stale bytes.
It fails a run on any of the following:

* an ID other than 0, a burst other than INCR, a size other than 32 bytes,
  more than 16 beats, an unaligned address or a burst that crosses 4 KB;
* AxLOCK, AxPROT or AxQOS other than zero, or AxCACHE other than 0b0011;
* more than 16 read bursts or 16 write bursts outstanding;
* WVALID before the AW of its burst, or WLAST on the wrong beat;
* a VALID dropped or a payload changed before it is taken;
* RREADY low while a read burst is outstanding, or BREADY low while a
  write response is outstanding;
* a strobe outside the LLR streams and the completion ring, or an LLR byte
  strobed twice;
* an RE beat of a paced job read before all its records have credit;
* a read, at its AR or any R beat, of a job's header, RE or channel bytes
  in a cycle after the W beat of that job's completion record, unless a job
  still in flight names the same bytes. The first such read of each job is
  printed, and the run goes on and fails at its end.

The job generator draws every descriptor field within the build's limits,
random Gaussian channels and noise at 0 to 20 dB SNR, and one job in ten
as a corner case (zero noise mantissa, two identical channel columns,
saturated samples or very high noise). The driver writes descriptors and
RING_TAIL, polls COMP_WR, checks each record and its streams, writes
COMP_RD and clears DONE and ERROR. It also checks that COMP_WR never counts
a record before its B response and that every rise of ``irq_done`` follows
a record's B response. Paced jobs have their RE records written and
credited at air time: 11,893 cycles per NR symbol and 23,786 per LTE-A
symbol, 14 symbols per slot, with the DMRS symbols left empty. A paced run
fails if an RE beat is accepted more than 128 beats (the RE staging of
``aly_rd``) after its own arrival.

A write-order watcher and a read-order watcher run in the tests of
``tb_spec_tests.cpp`` and in ``job_mixed_random``. They fail a run on an
LLR stream strobed out of order, an LLR burst of a job issued after one of
a later job of the same mode, a symbol's writes split by another job's, a
record issued before its job's LLR B responses, or reads out of symbol
order.

Measurement tests
~~~~~~~~~~~~~~~~~

The ``perf_`` tests print a ``RESULT`` line and fail if the figure misses
its requirement, after every LLR byte and record has been checked. A
missed target is listed as a known failure, and its limit is never
changed to suit a result.

.. csv-table::
   :header: "test", "job and conditions", "figure"

   "``perf_target1_k8``", "273 PRB, 12 symbols, 4 layers, 256-QAM, K = 8, ENGINE_MODE one engine, 20% wait states, G from the seed (0 to 3 give G = 2, 4, 6, 12)", "cycles from the ENABLE write to the record's B response, against 166,500"
   "``perf_target1_k16``", "as above with K = 16 and ENGINE_MODE all engines", "as above"
   "``perf_target2``", "two paced slots back to back, both engines, K = 8, 10% wait states; an even seed runs 4 layers of 256-QAM at G = 2, an odd seed 3 layers of 64-QAM at G = 12, whose symbols end mid-beat", "per symbol, cycles from the air arrival of its last RE to the B response of its last LLR byte, against 3,000"
   "``perf_target2_dfts``", "as ``perf_target2`` in DFT-spread mode; an even seed runs LTE-A 4 x 1,200 at 64-QAM, an odd seed NR 1 x 3,240 at 256-QAM", "as above, against 20,000"
   "``perf_target1_k16_auto``", "as ``perf_target1_k16`` with ENGINE_MODE 0 (load-driven) and the reset thresholds", "as ``perf_target1_k8``"
   "``perf_target4``", "four paced slots of the one-third load of ``units/aly_pm.rst``: 12 data symbols, 4 layers, 256-QAM, K = 8, ENGINE_MODE 0, GATE_EN set, PM_IDLE 16, 10% wait states. Seeds 0 and 1 run CP-OFDM at 91 PRB, seeds 2 and 3 DFT-spread at 90 PRB; an even seed runs G = 2, an odd seed G = 12", "per counted unit, enable_bits / (FLOP_BITS · cycles), against 40%"
   "``perf_rate_linear``", "one unpaced CP-OFDM symbol of 60 PRB, every layer of the build, 16-QAM, LINEAR set, no wait states; seeds 2, 4, 6 and 12 run at that G", "cycles per RE between the AW handshakes of two LLR bursts, the first that ends after the first tenth of the REs and the last that ends before the last tenth, against max(2, 6/G), the rate of ``aly_mmse``, within 2%"
   "``perf_rate_kbest``", "as ``perf_rate_linear`` with LINEAR clear, K = 4, no seed and ENGINE_MODE one engine", "as above, against the slowest of ``aly_qr`` (max(2G + 1, 6)/G), ``aly_mmse`` (2) and the engine (K/2)"
   "``power_one_third`` (small build)", "one paced CP-OFDM slot at one third of the build's PRB limit (35 PRB in the small build), every layer, 256-QAM, K = 8, 12 data symbols, ENGINE_MODE 0, GATE_EN set, PM_IDLE 16, 10% wait states; an even seed runs G = 2, an odd seed G = 12", "the LLRs against the model. It measures no target and gives the activity of ``make power`` (``implementation.rst``)"

In ``perf_target4`` the activity counters of the engines, ``aly_qr`` and
``aly_idft`` checkers report through ``aly_activity_report`` (DPI-C) at
the end of the test. A unit that never reports, reports no flop bits, or
reports no enable bits although it was given work counts as not measured,
and the test fails. ``+wait=PERCENT`` replaces a measurement's wait
states. At G = 2 the read port needs 0.826 beats per cycle, so
``perf_target2`` with an even seed and ``+wait=45`` falls behind air rate
and fails on the staging check.

The ``perf_rate_`` tests leave out the first and last tenth of the REs,
because the pipeline fills and drains there. A burst is issued only when
all its beats are held, so timing from burst end to burst end cancels the
grouping of the writes. These tests also fail on a rate more than 2%
faster than the required one, which no unit can give.
``+rate_scale=PERCENT`` scales the required figure, and a passing run with
``+rate_scale=97`` fails.

A seed fixes one pattern of wait states and latencies, and a latency
target must hold on every pattern. ``+pattern=N`` draws the memory model's
wait states and read and B latencies from a stream of their own, seeded by
N, so that one seed's jobs and content can be run on many patterns.
Without it they come from the seed's stream, as in ``make test``.

Required events
~~~~~~~~~~~~~~~

A check that only acts on an event passes when the event never comes, so
these tests count their event and fail if it did not happen. A copy of
the testbench with each of these expectations changed was run and failed
at the changed check.

.. csv-table::
   :header: "test", "event required"

   "``reg_same_cycle``, ``reg_same_cycle_effects``", "a read accepted in the cycle its write is taken"
   "``job_read_error``, ``job_write_error``", "a READ_ERROR or WRITE_ERROR record"
   "``job_abort``, ``job_abort_dfts``, ``job_abort_busy``, ``dfts_abort``, ``dfts_abort_busy``", "an ABORTED record"
   "``job_abort_errors``", "ABORTED records after a read error and after a write error"
   "``job_start_rate``", "RING_HEAD seen moving between reads"
   "``job_mixed_random``", "the write beats that an abort round waits for, within 400,000 cycles"
   "``pm_quiesce``", "QUIESCE read high during each quiesce of a busy engine"
   "``pm_load``", "a checked record of a K = 8, a linear, a one-layer and a paced job"
   "``perf_target4``", "flop bits from every counted unit, and enable bits from every unit that was given work"

Unit testbenches
----------------

The arithmetic blocks, ``aly_qr``, ``aly_mmse``, the K-best engine,
``aly_idft`` and ``aly_white`` have unit testbenches. Each is a C++ program
built by Verilator around a small
SystemVerilog top that turns the unit's packed stream items into plain
ports, with the unit's checkers bound. ``dv/tb/run_unit_tests.sh`` builds
them and runs every test on its fixed seeds. The tops of ``aly_qr``, the
engine and ``aly_mmse`` also build with the small build's parameters
(``qr_small``, ``kb_small``, ``mmse_small``). ``aly_idft`` and ``aly_white``
run the large build's parameters only, because the small build has neither
unit. Each output is compared bit for bit with the model function of the
unit, and independent checks (NumPy for ``aly_qr``, a brute-force
enumeration for ``aly_kb``, ``numpy.fft.ifft`` for ``aly_idft`` and a
Python-integer form of the whitening for ``aly_white``) check the model's
own rules.

.. csv-table::
   :header: "test", "stimulus", "seeds", "seeds, small build"

   "``arith_table``", "every table index of both blocks at every shift that reaches it, at both bucket edges and one value inside, one input per cycle", "1 2", ""
   "``arith_random``", "20,000 random inputs per block, uniform and log-uniform, powers of two and four and their neighbours, zero and full scale, with 30% gaps", "1 2 3", ""
   "``arith_reset``", "20 resets with both pipelines full; nothing from before a reset may come out after it", "1 2", ""
   "``qr_random``", "14 jobs of 2 to 4 layers, every G, 1 or 2 symbols, 1 to 3 PRBs, SNR of 0 to 40 dB, 30% input gaps and output backpressure, contexts reused", "1 2 3", "1 2"
   "``qr_identical``", "two identical channel columns in every group", "1 2", "1"
   "``qr_saturated``", "every channel and RE component at ±(2^17 − 1), as zero noise variance gives after normalization", "1 2", "1"
   "``qr_linear``", "linear and single-layer jobs between K-best jobs, then a linear job with no gaps whose pass-through rate must be one item per cycle", "1 2", "1"
   "``qr_layers``", "jobs of 2 and 3 layers only", "1 2", ""
   "``qr_abort``", "every other job aborted: its chan stream stops after a random number of groups, possibly part-way through a group, and its re stream after a random number of REs, each followed by an ABORTED marker", "1 2 3 4 5", "1 2"
   "``qr_dfts``", "DFT-spread jobs with one channel group per symbol, of 12, 324 and 3,240 samples and of random sizes among the 53, with a random ``gran`` field, linear, single-layer and CP-OFDM jobs between them, 30% input gaps and 40% backpressure, then a 4-layer job of 1,200 samples with no gaps whose rate must be one sample per 2 cycles", "1 2 3", ""
   "``qr_dfts_abort``", "every other DFT-spread job aborted in the middle of a symbol whose group has arrived, with later groups and part of a group left for the marker to drop", "1 2 3 4", ""
   "``qr_throughput``", "one job of the largest layer count at G = 2 with 300 groups, both inputs always valid, the output always ready", "1", "1"
   "``qr_reset``", "three resets in mid-traffic with every ready and ``qr_disp_valid`` checked low during reset and until the first edge after it, then new jobs on the same contexts", "1 2", "1"
   "``qr_abort_cut``", "jobs whose chan stream stops within a group while their REs run on into that group and past it, with K-best, linear and single-layer jobs, so cut REs are dropped with and without a decomposition", "1 2 3 4", "1 2"
   "``qr_gate``", "three rounds of 10 jobs of 1 to 4 layers (1 or 2 in the small build), linear and aborted jobs among them, behind a clock gate that the testbench keeps by the rules of ``units/aly_pm.rst``, with PM_IDLE 1 in the first round and 2 to 16 after. Both streams pause at the end of 80% of the jobs and at 20% of the group boundaries of whole CP-OFDM jobs, and half of the latter stop after the first 1 to L − 1 columns of the next group. Two pauses in five close the gate on the first idle cycle, keep it closed for 1 to 30 cycles and reopen it, feeding only after a cycle with the registered open state high, as for a unit that is not fed. The others leave it to the idle rule, and a valid offered while the gate is closed opens it", "1 2", "1 2"
   "``kb_random``", "240 vectors from random channels through the model's QR, 2 to 4 layers, random K, mixed modulations per position, SNR of 0 to 40 dB, half seeded, 30% gaps and backpressure", "1 2 3", "1 2"
   "``kb_modulation``", "16 vectors of the build's largest layer count for every modulation at every K, seeded and unseeded in turn; every case must occur", "1 2", "1 2"
   "``kb_corner``", "QPSK at the largest K (levels with fewer children than K), 40 dB vectors whose survivors all share a bit, 256-QAM at 30 dB where one parent gives both survivors of a pair, and full-scale inputs; each case must occur at least once", "1 2", "1"
   "``kb_tie``", "rotated components exactly on a midpoint between two points, with R_ii = 64 and no or integer interference, so residual and distance ties are everywhere", "1 2", "1"
   "``kb_mixed``", "240 vectors of different K, 1 to 4 layers and modulations back to back, with no or few gaps, and ``gate_open`` low on 10% of cycles", "1 2 3", "1"
   "``kb_throughput``", "400 vectors of the largest layer count per K with no gaps and no backpressure", "1", "1"
   "``kb_reset``", "three resets in mid-traffic with ``kb_coll_valid`` and ``busy`` checked low during reset, then a clean run", "1 2", "1"
   "``kb_gated``", "80 vectors of 1 to 4 layers, one at a time with gaps of 20 to 200 cycles, behind a clock gate that the testbench runs by the gate rule of ``units/aly_pm.rst`` with PM_IDLE of 1 to 4: the engine sees no clock edge while the gate is closed, so a ``busy`` that drops while one level holds the only vector closes the gate under it. Checks ``busy`` and an open gate while a vector is held, and that the gate closed between the vectors", "1 2", "1"

.. csv-table::
   :header: "test", "stimulus", "seeds"

   "``idft_sizes``", "every one of the 53 sizes once, in random order, with random layers and uniform, gauss or qam data, 20% input gaps and 20% output backpressure", "1 2 3"
   "``idft_corners``", "12 sizes from 12 to 3,240 at the largest layer count, with all layers saturated, uniform beside saturated, and impulse, tone, saturated and zero layers mixed; each kind must be checked at least once", "1 2"
   "``idft_mixed``", "a 1-PRB symbol pair beside a 270-PRB pair in both orders with no gaps and no backpressure, then 16 jobs of random sizes and 1 to 3 symbols back to back", "1 2"
   "``idft_abort``", "24 jobs, every other one aborted: after its last whole symbol, part way through a symbol (mid-fill) or right after a whole symbol (mid-transform); every third aborted job holds its marker until its last whole symbol has started to drain, which must then drain to its end; the other jobs end with OK or READ_ERROR markers, or are INVALID jobs with a field code and no symbols; at least one symbol must be dropped and one must drain past an abort; then 16 aborted two-symbol jobs of the 16 smallest sizes under 80% backpressure, each marker held until the first symbol has 0 to 8 items left, so the abort meets the drain as it moves to the second symbol", "1 2 3 4 81 88"
   "``idft_gate``", "``gate_open`` low for 1 to 30 cycles after every last item of a symbol, then low on 10% of all cycles", "1 2"
   "``idft_reset``", "three resets, the first and third 1 to 40 cycles after a symbol's last item is accepted (in the transform), the second 1 to 12 cycles after a symbol starts to drain, with one job of 3,240 in each round; each is followed by new jobs without a further reset, and six jobs that must run clean come last", "1 2"
   "``idft_cycles``", "every size at the largest layer count, first one symbol alone and then ten back to back, with no gaps and no backpressure", "1"

.. csv-table::
   :header: "test", "stimulus", "seeds"

   "``white_layers``", "96 samples at 1 to 4 layers, each as K-best without SEED, K-best with SEED and linear, 10% gaps and backpressure", "1 2"
   "``white_sizes``", "12 samples at 1 to 4 layers, K-best and linear, 1,200 at 4 layers K-best with and without SEED and linear, 3,240 at 1 layer K-best and linear, then every one of the 53 sizes once at random layers and detector", "1 2"
   "``white_random``", "three rounds of 12 jobs of random size, layers and detector, some with READ_ERROR markers, 30% time gaps, no or 70% ginv gaps, backpressure of 10%, 50% and 80% with one output at 95%, and ``gate_open`` low on 5% of cycles, then 8 jobs of 4 to 14 symbols of at most 108 samples, whose solves set the pace", "1 2 3"
   "``white_stall``", "10 random jobs with each output ready and not ready in runs of 1 to 1,500 cycles, then three 12-sample whitening jobs of 4 symbols with ``white_qr_chan`` not ready for their first 6,000 cycles, so the solver must wait for room in the channel FIFO", "1 2 3"
   "``white_corners``", "identical columns, quiet, saturated and largest-exponent symbols at 1 to 4 layers, 3,240 at 1 layer and 1,200 at 4 layers, K-best and linear; every output must carry an item with a saturated lane", "1 2"
   "``white_abort``", "24 jobs, every other one aborted after 0 to all of its whole symbols with 0 to N − 1 groups of the next and 0 to all whole symbols drained, the others with OK or READ_ERROR markers or INVALID with no data, and ``gate_open`` low on 5% of cycles; then aborted three-symbol jobs with none or one symbol drained, so both slots are freed at the marker while a third sum waits; a partial sum and an undrained symbol must both occur", "1 2 3"
   "``white_reset``", "three rounds of four jobs, reset after a random number of samples or 5 to 600 cycles into the run, then eight jobs that must run clean", "1 2"
   "``white_rate``", "three symbols per job with no gaps and no backpressure, at 3,240 × 1, 1,200 × 4 K-best and linear, 1,536 × 3, 2,400 × 2, 96, 60 and 12 samples", "1"

.. csv-table:: ``aly_mmse`` tests, ``dv/tb/run_unit_tests.sh mmse_``
   :header: "test", "stimulus"

   "``mmse_random``", "CP-OFDM jobs of every detector, DFT-spread jobs and INVALID jobs, 1 to 4 layers, every granularity, random gaps and backpressure on all three outputs"
   "``mmse_dfts``", "DFT-spread jobs with a ginv output that is ready 15% of the time"
   "``mmse_corners``", "zero, saturated and identical-column channels"
   "``mmse_abort``", "jobs cut at any RE and any channel column, partial groups included, with ABORTED markers"
   "``mmse_reset``", "reset at a random cycle under traffic, three times, then a full run"
   "``mmse_rate``", "a 4-layer DFT-spread job and the same CP-OFDM job at granularity 2 and 12, which must take the same number of cycles"

``mmse_small`` runs ``mmse_random``, ``mmse_corners``, ``mmse_abort`` and
``mmse_reset`` with CP-OFDM jobs of 1 or 2 layers. Each test also checks
that the unit is idle after its last item.

Measured unit figures:

.. csv-table::
   :header: "figure", "test", "limit", "measured"

   "``aly_qr`` decomposition interval at G = 2, 4 layers", "``qr_throughput``", "6 cycles", "6.000 cycles, with one rot item every 3.000 cycles"
   "``aly_qr`` decomposition interval at G = 2, 2 layers, small build", "``qr_throughput``", "6 cycles", "6.000 cycles, with one rot item every 3.000 cycles"
   "``aly_qr`` pass-through items of a linear job, both builds", "``qr_linear``", "1 cycle", "1.000 cycle"
   "``aly_kb`` 4-layer vectors at K = 4, 8, 16", "``kb_throughput``", "2, 4 and 8 cycles", "2.000, 4.000 and 8.000 cycles"
   "``aly_kb`` 2-layer vectors at K = 4, 8, small build", "``kb_throughput``", "2 and 4 cycles", "2.000 and 4.000 cycles"
   "largest relative error of ``aly_rsqrt`` and ``aly_recip``", "``arith_table``, ``arith_random``", "2^−13", "2^−13.42 and 2^−13.89"
   "``aly_idft`` symbols back to back at 4 × 1,200 and 1 × 3,240", "``idft_cycles``", "6,040 and 6,136 cycles (``units/aly_idft.rst``)", "6,040 and 6,136 cycles, every size as stated"
   "``aly_white`` samples of a whitening job and of a linear job", "``white_rate``", "2 and 1 cycles", "2.00 and 1.00 cycles"
   "largest error of the ``aly_idft`` output against the exact transform", "every ``idft_`` test", "2^−9", "2^−9.72 (2,400 points)"

``idft_cycles`` checks every size against the counts that
``units/aly_idft.rst`` states, and fails a size if any measured count is
above its stated one. The first two counts run from the edge that takes
subcarrier 0, or subcarrier M − 1, to the edge that takes sample M − 1 of a
symbol sent alone, with no input gaps and the output always ready. The
interval is the mean spacing of the last outputs of ten symbols sent back
to back. The error is the largest normalized error of z · 2^(E − 14) at
the port against the exact transform. Every size measured exactly its
stated counts.

.. csv-table:: ``aly_idft`` per size, ``dv/tb/run_unit_tests.sh idft_`` (cycles from ``idft_cycles`` seed 1, errors over every ``idft_`` test)
   :header: "M", "layers L", "passes P", "first input to last output", "last input to last output", "interval back to back", "P · L · M / 4", "largest error at the port"

   "12", "4", "2", "85", "74", "58", "24", "2^−11.33"
   "24", "4", "3", "162", "139", "111", "72", "2^−10.83"
   "36", "4", "3", "225", "190", "150", "108", "2^−10.77"
   "48", "4", "3", "273", "226", "174", "144", "2^−10.84"
   "60", "4", "3", "339", "280", "216", "180", "2^−10.61"
   "72", "4", "4", "478", "407", "331", "288", "2^−10.48"
   "96", "4", "4", "614", "519", "419", "384", "2^−10.54"
   "108", "4", "4", "689", "582", "470", "432", "2^−10.70"
   "120", "4", "4", "768", "649", "525", "480", "2^−10.68"
   "144", "4", "4", "901", "758", "610", "576", "2^−10.62"
   "180", "4", "4", "1,131", "952", "768", "720", "2^−10.24"
   "192", "4", "4", "1,189", "998", "802", "768", "2^−10.58"
   "216", "4", "5", "1,562", "1,347", "1,127", "1,080", "2^−10.49"
   "240", "4", "4", "1,479", "1,240", "996", "960", "2^−10.64"
   "288", "4", "5", "2,058", "1,771", "1,479", "1,440", "2^−10.41"
   "300", "4", "4", "1,843", "1,544", "1,240", "1,200", "2^−10.32"
   "324", "4", "5", "2,321", "1,998", "1,670", "1,620", "2^−10.48"
   "360", "4", "5", "2,572", "2,213", "1,849", "1,800", "2^−10.46"
   "384", "4", "5", "2,730", "2,347", "1,959", "1,920", "2^−10.60"
   "432", "4", "5", "3,065", "2,634", "2,198", "2,160", "2^−10.38"
   "480", "4", "5", "3,404", "2,925", "2,441", "2,400", "2^−10.59"
   "540", "4", "5", "3,827", "3,288", "2,744", "2,700", "2^−10.28"
   "576", "4", "5", "4,073", "3,498", "2,918", "2,880", "2^−10.42"
   "600", "4", "5", "4,252", "3,653", "3,049", "3,000", "2^−10.38"
   "648", "4", "6", "5,238", "4,591", "3,939", "3,888", "2^−10.38"
   "720", "4", "5", "5,083", "4,364", "3,640", "3,600", "2^−10.43"
   "768", "4", "5", "5,417", "4,650", "3,878", "3,840", "2^−10.62"
   "864", "4", "6", "6,958", "6,095", "5,227", "5,184", "2^−10.33"
   "900", "4", "5", "6,355", "5,456", "4,552", "4,500", "2^−10.29"
   "960", "4", "5", "6,763", "5,804", "4,840", "4,800", "2^−10.45"
   "972", "4", "6", "7,825", "6,854", "5,878", "5,832", "2^−10.29"
   "1,080", "4", "6", "8,696", "7,617", "6,533", "6,480", "2^−10.28"
   "1,152", "4", "6", "9,262", "8,111", "6,955", "6,912", "2^−10.13"
   "1,200", "4", "5", "8,443", "7,244", "6,040", "6,000", "2^−10.02"
   "1,296", "3", "6", "8,463", "7,168", "5,868", "5,832", "2^−10.33"
   "1,440", "3", "6", "9,402", "7,963", "6,519", "6,480", "2^−10.31"
   "1,500", "3", "5", "8,666", "7,167", "5,663", "5,625", "2^−10.29"
   "1,536", "3", "6", "10,024", "8,489", "6,949", "6,912", "2^−10.25"
   "1,620", "2", "6", "8,141", "6,522", "4,898", "4,860", "2^−10.24"
   "1,728", "2", "6", "8,673", "6,946", "5,214", "5,184", "2^−10.34"
   "1,800", "2", "6", "9,040", "7,241", "5,437", "5,400", "2^−10.25"
   "1,920", "2", "6", "9,636", "7,717", "5,793", "5,760", "2^−10.38"
   "1,944", "2", "7", "10,732", "8,789", "6,841", "6,804", "2^−10.24"
   "2,160", "2", "6", "10,835", "8,676", "6,512", "6,480", "2^−10.27"
   "2,304", "2", "6", "11,553", "9,250", "6,942", "6,912", "2^−10.20"
   "2,400", "2", "6", "12,036", "9,637", "7,233", "7,200", "2^−9.72"
   "2,592", "1", "7", "9,839", "7,248", "4,919.5", "4,536", "2^−10.21"
   "2,700", "1", "6", "9,558", "6,859", "4,779", "4,050", "2^−10.18"
   "2,880", "1", "6", "10,187", "7,308", "5,093.5", "4,320", "2^−10.29"
   "2,916", "1", "7", "11,057", "8,142", "5,528.5", "5,103", "2^−10.19"
   "3,000", "1", "6", "10,610", "7,611", "5,305", "4,500", "2^−10.24"
   "3,072", "1", "6", "10,859", "7,788", "5,429.5", "4,608", "2^−10.47"
   "3,240", "1", "7", "12,272", "9,033", "6,136", "5,670", "2^−9.93"

Reference model and fixed-point loss
------------------------------------

The reference model in ``dv/model`` is bit-true to ``numerics.rst``. It
runs a job from its descriptor and memory image and returns the LLR streams
and the record. ``aly_model_real.h`` gives the same job in double precision.
``dv/tests/model/run.sh`` runs its self-checks, which are part of
``make test``:

.. csv-table::
   :header: "program", "checks"

   "``check_qam.py``", "every bit pattern of every modulation against py3gpp's ``nrSymbolModulate``, C_m against its formula, the symbol energy table, and the bit lookup that the LLR rule uses"
   "``test_arith``", "``rnd_s`` and ``sat_w`` on both signs, ``lzc_n``, both tables, ``aly_rsqrt`` over every table index and exponent parity plus random and exhaustive inputs up to 2^20 and over the retained mantissa bits, its relative error below 2^−13, ``aly_recip`` likewise with its error below 2^−13.85, mantissa ranges, noise-floor selection, and normalized samples against v · 2^x / σ"
   "``test_kbest``", "at every level, the survivors equal the K smallest children under the key (distance, parent rank, child rank), found by enumerating and sorting every child of every parent apart from the model's merge, for K = 4, 8, 16, every modulation, mixed modulations, random triangles, tied keys, residuals midway between two points and lists in which every survivor shares a bit; the zigzag from the nearest point of ``units/aly_kb.rst`` against the ranking by residual; every LLR sign against the best entry; the seed path in entry 16"
   "``test_maxlog``", "double-precision LLRs against max-log LLRs by exhaustive enumeration of every symbol vector, where K covers every vector: the list LLRs from a QR of the test's own, the model's whole chain (sorted QR, rotation, search, LLRs), and for one layer the linear demapper; 16-QAM cases also show that the uncorrected augmented metric gives different LLRs"
   "``test_units``", "the sorted QR against a Gram-Schmidt in double precision, with every bound and the ordering rule of ``units/aly_qr.rst``, over random, identical, weak and saturated channels; the MMSE estimate, bias and gain against a direct solve of G x = H̃^H ỹ (within 2 · 10^−3, because the MMSE section states no bound); the linear decision against the nearest point, the pair form of ``units/aly_lin.rst`` against its step 5, and linear LLRs against SINR times the metric difference"
   "``test_job``", "every descriptor field code and the lowest-code rule, the INVALID record, sent bits against LLR signs at high SNR for every modulation, K, granularity, one and two codewords, seed, linear jobs, a shared channel block and the small build, zero noise, saturated samples and identical columns, READ_ERROR with zeroed beats, the linear decision in every seeded list, every LLR sign against the best entry, the best entry against the linear decision on orthogonal channels, and bit-true against double precision"
   "``test_dfts``", "a known answer in both modes: with layer l alone on antenna l at gain g_l, no noise on the samples and a noise variance of one in the header, every QPSK LLR is ±2 g_l², checked within 1% in double precision and within 2 in the bit-true model for 1 to 4 layers, K-best (K = 16, with and without seed) and linear, M = 12, 60 and 300; bit-true against double precision on 24 random DFT-spread jobs of 1 to 270 PRB; y, H and σ² scaled together by 2^−4, 2^−1, 2^3 and 2^6 give identical bit-true LLRs, and double LLRs within 10^−9, in both modes (C3); READ_ERROR with zeroed beats; the double-precision whitening against a direct computation with the test's own matrix inverse (D, Hw^H Hw against Φ Σ_w^−1 Φ, Hw^H w against Φ Σ_w^−1 xs, the scaled samples against a direct inverse DFT, bias and gain), within 10^−9; the seed rule (below)"
   "``check_cli.py``", "job files written from Python through ``aly_model_cli``: record fields, stream lengths, LLR signs, a beat error and an INVALID job"
   "``test_idft``", "the 53 sizes and their radix plans (1,200 and 3,240 as listed in ``numerics.rst``), the output positions as a permutation, the kernel constants against their table, QW and STEP_M against their formulas, W(0) exact; the impulse at subcarrier 0, the constant input and single tones at M/4, M/2 and 3M/4 exactly; a tone at a random subcarrier, and uniform, Gaussian, saturated and QAM data at every size within 2^−9 of a direct sum in long double, bit-true against double within 2^−9, and double within 10^−12; no output saturation; zero input, inputs of ±1 and a layer 24 dB weaker, and a doubled input that adds exactly one to E with the same mantissas"
   "``check_idft.py``", "inputs drawn by NumPy through ``idft_cli`` against ``numpy.fft.ifft`` times M, at every size"

Target 3 is measured by ``dv/tests/target3/run.py``. It draws 4 × 8
channels of three delay-spread profiles (Pedestrian A, Vehicular A,
Pedestrian B), runs every job file through the bit-true model and its
double-precision form, and interpolates the SNR at an uncoded bit error
rate of 1e-2 for each. The loss is the difference. ``make test`` runs a
quick version of both modes. The full run is:

.. code-block:: sh

   python3 dv/tests/target3/run.py --mode full --waveform cp
   python3 dv/tests/target3/run.py --mode full --waveform dfts

.. csv-table::
   :header: "modulation", "delay spread", "SNR double (dB)", "SNR fixed (dB)", "loss (dB)", "result"

   "64-QAM", "low", "19.76", "19.81", "0.049", "pass"
   "64-QAM", "medium", "20.00", "20.05", "0.052", "pass"
   "64-QAM", "high", "20.46", "20.51", "0.051", "pass"
   "256-QAM", "low", "25.64", "25.69", "0.050", "pass"
   "256-QAM", "medium", "26.61", "26.66", "0.045", "pass"
   "256-QAM", "high", "29.69", "29.72", "0.030", "pass"

.. csv-table::
   :header: "modulation", "delay spread", "SNR double (dB)", "SNR fixed (dB)", "loss (dB)", "result"

   "64-QAM", "low", "20.16", "20.20", "0.045", "pass"
   "64-QAM", "medium", "20.90", "20.96", "0.052", "pass"
   "64-QAM", "high", "21.51", "21.55", "0.041", "pass"
   "256-QAM", "low", "26.00", "26.04", "0.046", "pass"
   "256-QAM", "medium", "27.43", "27.48", "0.049", "pass"
   "256-QAM", "high", "29.96", "29.99", "0.027", "pass"

The top-level tests check that the RTL matches the bit-true model byte for
byte in both modes, so these figures carry over to the RTL.

Test plan
---------

The top-level tests are listed below. ``dv/tb/top/tests.txt`` gives the
seeds that the regression runs. The review column names the finding of
``design_review.rst`` that the test covers.

.. csv-table::
   :header: "test", "checks", "review"

   "``reg_id``", "ID, BUILD (against the build parameters, also through the header macros), VERSION; writes to read-only registers change nothing", ""
   "``reg_reset_values``", "every register's reset value, after the first reset and after a reset that follows writes; interrupts low", "R10"
   "``reg_rw_fields``", "random writes and reads of every read-write field, unlisted bits read zero; CTRL.ABORT reads zero and an idle abort sets ABORT_DONE; INPUT_CREDIT adds and saturates", ""
   "``reg_bad_access``", "SLVERR and zero data for unmapped offsets; SLVERR and no change for every partial strobe, also on the ring window", ""
   "``reg_ring_window``", "all 512 ring words written and read back in random order", ""
   "``reg_ring_tail``", "the RING_TAIL acceptance rule, RING_ERROR, RING_EMPTY and RING_FULL, and ``irq_error``", ""
   "``reg_comp_rd``", "COMP_RD writes past COMP_WR refused with COMP_ERROR; W1C clears it", ""
   "``reg_irq``", "W1C per bit, a zero write clears nothing, interrupt outputs follow status and enable, enabling a set bit raises its interrupt", ""
   "``reg_reset_mid_access``", "reset during a read, a write or both, then a request from the first edge after ``rst_n`` rises, accepted no earlier than the third edge", "R10"
   "``reg_same_cycle``", "a read and a write of one register accepted together return the old value, as does a read accepted before the write is taken; at least one of the 100 reads must be accepted in the cycle its write is taken", ""
   "``reg_write_rules``", "full-strobe writes of read-only registers answered OKAY and ignored; partial strobes on read-only and unmapped offsets, IRQ_STATUS, CTRL, COMP_RD and RING_TAIL answered SLVERR, clearing, starting and flagging nothing", ""
   "``job_invalid``", "every field code of the build, single and combined faults (lowest code wins), INVALID records, ERROR_INFO, ring and completion wrap, no LLR write, the tail rule with the head away from zero", ""
   "``job_comp_lag``", "63 records left unconsumed and 8 jobs queued: exactly one starts, then one more per consumed record", "R11, C2"
   "``job_w1c_race``", "the latencies from a record's B response to ``irq_done`` rising and from a W1C to it falling are measured, then record B responses are released around W1C writes of DONE; where the two meet in one cycle DONE must stay set, earlier it must clear, later it must be set", ""
   "``job_random``", "random jobs of every detector, K, modulation, granularity and size, with and without seed, changing LLR_CLIP, NOISE_FLOOR and ENGINE_MODE between rounds", "R9, R13, R14"
   "``job_two_codewords``", "two codewords with unequal modulations", "R15"
   "``job_back_to_back``", "16 multi-layer jobs behind one doorbell, K and modulation changing from job to job, ENGINE_MODE all engines", ""
   "``job_corners``", "every job a corner case: zero noise mantissa, two identical channel columns, saturated samples or very high noise", "R13"
   "``job_dfts``", "DFT-spread jobs, one PRB beside a large single-layer allocation (large build)", "R4"
   "``job_read_error``", "SLVERR and DECERR on header, RE and channel beats: READ_ERROR with every LLR written as the model gives with those beats zeroed; at least one READ_ERROR record must be seen", ""
   "``job_write_error``", "SLVERR and DECERR on LLR bursts: WRITE_ERROR on exactly those jobs, at least one of them", ""
   "``job_abort``", "abort at random points: ABORTED records whose byte counts give a matching prefix, dropped jobs without records or writes, credit cleared, ABORT_DONE; a job queued during the abort is kept and runs once ENABLE is set again; then a job checked against the model. At least one job of the four rounds must end ABORTED", "R8"
   "``job_abort_dfts``", "as ``job_abort`` with DFT-spread jobs among those aborted (large build)", "R8"
   "``job_reset_traffic``", "reset with bursts outstanding, a read from the first edge allowed, registers back at reset, no write to old buffers from the cycle ``rst_n`` falls, then clean jobs", "R10"
   "``job_paced``", "paced and unpaced jobs mixed, REs written at air time, no RE read before credit", "C1"
   "``job_light_load``", "single small jobs with idle gaps so clock gates close and reopen, every gate read closed in each gap, PM_STATUS bits of absent units zero", "R12"
   "``reg_same_cycle_effects``", "a read and a write of IRQ_STATUS (W1C), INPUT_CREDIT (adds), RING_TAIL (doorbell) and PM_IDLE accepted in one cycle; the read returns the value before the write", ""
   "``job_comp_rd``", "more than 128 INVALID jobs in batches, so both completion indices wrap; COMP_RD writes of its own value accepted without COMP_ERROR, backward and past COMP_WR refused with it; DONE, ERROR, ERROR_INFO and both interrupt outputs after each batch", ""
   "``job_field_corners``", "valid descriptors at field edges (PRB_LIMIT, 14 symbols, all layers with two codewords at the largest K, LLR_SCALE 0 and 0xFF, one channel group, KBEST 3 or above KBEST_MAX on linear jobs, an unaligned LLR_BASE1 with one codeword) with INVALID jobs between them, one right behind the PRB_LIMIT job, behind one doorbell; STATUS BUSY against its context bits; write order as below", ""
   "``job_error_mix``", "read and write errors in one job (WRITE_ERROR with both flags), an INVALID job among them, error responses to completion records; ERROR and ERROR_INFO from the last record that is not OK, kept through a later clean batch whose record error must not set ERROR", ""
   "``job_aw_waits_w``", "random jobs against a memory that raises AWREADY only while WVALID is high", ""
   "``job_credit_race``", "paced jobs whose symbols arrive after gaps of 300 to 600 cycles, with a zero INPUT_CREDIT write between most credit writes; INPUT_CREDIT must read zero once every record is read, and keep its value through unpaced jobs; no header or channel beat of a paced symbol returned before its first record has credit", "C1"
   "``job_abort_edge``", "ABORT written while the last job's record B response is released on a swept cycle, ABORT written twice in one abort, ABORT written with ENABLE kept and a job queued during the abort; the held record keeps its INVALID status, no job starts during the abort, ABORT_DONE alone raises ``irq_done``", "R8"
   "``job_start_rate``", "12 INVALID jobs with every record B response held: RING_HEAD, polled from the ENABLE write, never moves faster than one job per 8 cycles and must be seen moving, exactly 8 jobs start, and the STATUS context bits count them", ""
   "``job_abort_errors``", "aborts taken just after the first read error or LLR write error of multi-symbol jobs; ABORTED records never carry the read-error flag and carry the write-error flag exactly when one of the job's LLR bursts was answered with an error", "R8"
   "``job_abort_invalid``", "an abort taken while an INVALID job is in flight behind a long K-best job; the INVALID job's record must be INVALID with its field code and no flag, and ERROR_INFO must hold that field code", "R8"
   "``job_ring_reuse``", "every ring entry overwritten with random words as soon as RING_HEAD has passed it, while its job runs; the job must follow the descriptor it was copied with", ""
   "``job_linear_fine``", "linear and seeded jobs of 20 to 40 PRB at LLR_SCALE 4.0 to 15.9, so that few LLRs saturate and a one-LSB change in the MMSE weights shows", ""
   "``job_layers``", "K-best and linear jobs of every layer count of the build, shuffled", ""
   "``job_mod_k_change``", "a long K-best job and five short ones behind one doorbell, each with a K and modulation other than the job before; engine 1 is switched off while it drains the long job and back on while engine 0 works", ""
   "``job_reconfig``", "30 jobs with ENGINE_MODE, GATE_EN and PM_IDLE changed at random while they run, PM_CTRL read back, every gate open with GATE_EN clear", "R12"
   "``job_mixed_random``", "six rounds of 5 to 10 random jobs, in the large build each round led by a DFT-spread job of 2 or 3 symbols with CP-OFDM and further DFT-spread jobs behind it, and in both builds INVALID jobs (15%) between them, K, modulation and ENGINE_MODE changing from job to job and round to round, and an abort in every third round once LLRs are being written (the round fails if the write beats it waits for do not come within 400,000 cycles). W stalls of 20% to 40%, B latencies up to 100 cycles and, on some seeds, AWREADY only with WVALID hold the write port back. Every record and LLR byte is checked against the model and the write channels with the write-order watcher. In the large build at least one CP-OFDM LLR burst must be issued while an older DFT-spread job still has LLR bytes to write", "R16"
   "``job_abort_busy``", "abort once long K-best jobs write LLRs, half of the aborts just after ENGINE_MODE 1 is written, then the checks of ``job_abort``, including at least one ABORTED record", "R8"
   "``job_reset_quiesce``", "reset just after a PM_CTRL write under traffic, PM_STATUS read from the first edge after reset, then jobs with an engine change", "R10"
   "``job_paced_credit``", "paced jobs whose credit comes in four chunks 3,000 cycles apart with PM_IDLE of 1 to 4; aly_rd's gate must stay open in every gap", "C1"
   "``pm_gates``", "every gate open in the first cycles after reset, all closed after PM_IDLE, open with GATE_EN clear, then jobs and a reset in mid-traffic", "R12"
   "``pm_load``", "LOAD_HIGH and the engine count of ENGINE_MODE 0 against the load rule", ""
   "``pm_quiesce``", "engine quiesce and reopen, idle and under traffic, timed from the register port", ""
   "``perf_target1_k8``, ``perf_target1_k16``", "target 1, and the full slot against the model", "R1, R7, R14"
   "``perf_target2``", "target 2 for CP-OFDM and the staging lag, and both slots against the model", "R2, R3, R9"
   "``perf_target2_dfts``", "target 2 for DFT-spread, and both slots against the model", "R2, R4, R9"
   "``perf_target1_k16_auto``", "target 1 at K = 16 with the load-driven engine count", "R1, R14"
   "``perf_target4``", "target 4 at one-third load, and the four slots against the model", "R6"
   "``rule_first_handshake``, ``rule_pm_idle_zero``, ``rule_load_high_edges``, ``rule_abort_credit``, ``rule_comp_rd_start``, ``rule_write_effect``, ``rule_ring_overwrite``, ``rule_channel_priority``, ``rule_irq_set_wins``, ``rule_outputs_registered``, ``rule_test_en``, ``rule_re_read_order``", "interface rules that hold in one exact cycle or at the ports only, described under `Interface rule tests`_", ""

Power management tests
~~~~~~~~~~~~~~~~~~~~~~

These tests check the gates, the load rule and the quiesce from the
register port, and every job they run against the model. ``present`` is
the set of PM_STATUS[9:0] bits of the build's units (0x3FF large, 0xDF
small).

.. csv-table::
   :header: "test", "what it checks", "seeds"

   "``pm_gates``", "PM_STATUS read with its request presented from the first edge after reset, before the reset PM_IDLE of 16 runs out: gates equal ``present``, ENGINES the build's engines, QUIESCE, DFTS_ON and LOAD_HIGH clear. 40 cycles after PM_IDLE with no traffic every gate reads closed. GATE_EN clear opens every gate. Three rounds, the later two after a reset in mid-traffic", "1 2 3"
   "``job_paced_credit``", "three paced jobs alone, PM_IDLE of 1 to 4, the records credited in four chunks, the first 3,000 cycles after the job is queued. In the middle of every gap the job is held by aly_rd waiting for credit, so PM_STATUS[0] must read open", "1 2"
   "``job_reconfig``", "every 200 to 3,000 cycles one of: a new ENGINE_MODE (0 to 3) and GATE_EN, two mode writes back to back, a PM_IDLE from 0 to 200, or GATE_EN toggled. PM_CTRL must read back with a mode of 3 stored as 2. After a mode change ENGINES must reach the mode's count (1 to 2 in mode 0) within 20,000 cycles", "1 2 3"
   "``job_mod_k_change``", "the corner case of modulation and K changing between back-to-back jobs while the other engine drains", "1 2"
   "``job_abort_busy``", "aborts while both engines hold vectors of long jobs, some of them during an engine quiesce. After ABORT_DONE, ENGINES must match the mode and QUIESCE must be clear", "1 2 3"
   "``job_reset_quiesce``", "three resets, each a few cycles after a PM_CTRL write that starts a quiesce of engine 1 (GATE_EN clear on the small build), with bursts outstanding; the first read after reset is PM_STATUS, then PM_CTRL, the ring and the contexts are checked at reset and clean jobs run", "1 2"
   "``job_layers``", "jobs of 1, 2, 3 and 4 layers (1 and 2 on the small build), one in four linear, so the lanes of absent layers are idle in every unit", "1 2"
   "``pm_load``", "with ENABLE clear, INPUT_CREDIT alone sets the load (4 per credit). Four rounds of thresholds (reset values, LOW below HIGH, LOW above HIGH, LOW of 0 in ENGINE_MODE 1), each starting from zero credit after an idle abort and with LOAD_HIGH carried over from the round before, step the load to just below LOW, to exactly HIGH · 256 (no change), to 4 above it (set), and then move the thresholds around the load: LOW equal to the load (no change), LOW above it (clear), HIGH below it with LOW above (set). Each step is checked 12 cycles after the write against the rule, with ENGINES 2 when LOAD_HIGH is set in mode 0. Then five jobs of 60 PRB and 3 symbols with LOW 4 and HIGH 16: a K-best job must set LOAD_HIGH once started but not while in the ring, and add the second engine; linear, single-layer and paced jobs must not count until credit is given; LOAD_HIGH must be clear and one engine fed after each record", "1 2"
   "``pm_quiesce``", "with PM_STATUS read back to back, a quiesce or reopen of an idle engine must be over (QUIESCE low, ENGINES at the new count) in every read accepted 6 or more cycles after the PM_CTRL write: QUIESCE rises within 2 cycles, the bound allows 2 idle cycles, QUIESCE falls the cycle after and the read takes one more. A quiesce must drop ENGINES in every read from the fourth cycle after the write, and after it engine 1's gate must read closed with GATE_EN set and open with it clear. Four quiesces of a busy engine under traffic, in each of which QUIESCE must be read high at least once, and four reopens under traffic, which must meet the same 6 cycles. The test prints the longest busy quiesce from the write to QUIESCE low, which includes the engine's drain and is not bounded by the specification", "1 2"

DFT-spread tests
~~~~~~~~~~~~~~~~

These run on the large build only.

.. csv-table::
   :header: "test", "checks", "seeds", "review"

   "``dfts_lte_two_codewords``", "LTE-A 4 layers × 1,200 subcarriers, two codewords at 16/64-QAM, 64/256-QAM and 256-QAM/QPSK, K = 4, 8 and 16, 2 symbols each, both engines", "1 2", "R15"
   "``dfts_nr_256qam``", "NR 1 layer × 3,240 subcarriers at 256-QAM, 2 symbols, with and without LINEAR, at 18 to 32 dB", "1 2", "R4"
   "``dfts_sizes``", "every third of the 53 DFT-spread sizes per seed, so seeds 1 to 3 cover them all; layers 1 to 4 within LAYERS · M ≤ 4,800, every modulation, K = 4, 8 and 16, seed on and off, linear jobs, two codewords, shared channel blocks; each seed's jobs must hold every layer count, modulation, K and seed setting before they are run", "1 2 3", ""
   "``dfts_prb_extremes``", "one-PRB jobs of 1 to 4 layers beside 1 × 270 and 4 × 100 PRB jobs, all behind one doorbell", "1 2", "R4"
   "``dfts_corners``", "two identical channel columns (2 and 4 layers); a flat channel at 40 dB with K = 4 and 256-QAM, where at least a quarter of the model's LLRs must be ±LLR_CLIP (set to 77), so that all survivors share those bits; zero noise mantissa with 30% of the samples at full scale, K-best and linear", "1 2", "R13"
   "``dfts_scaling``", "one job per mode and layer count (1 and 4) written at 2^0, 2^−3, 2^2 and 2^5 (RE_EXP and CH_EXP shifted by the power, NOISE_EXP by twice it, NOISE_FLOOR far below every noise variance); every scaled job's LLR bytes must equal those of its unscaled twin, in both modes", "1", "C3"
   "``dfts_abort``", "three rounds of a 4 × 600 or 1 × 3,240 DFT-spread job with jobs of both modes behind it, aborted once 10% to 90% of a symbol's records have been read: ABORTED records and prefixes, dropped jobs without writes, ABORT_DONE; then a DFT-spread and a CP-OFDM job checked against the model. At least one job of the three rounds must end ABORTED", "1 2", "R8"
   "``dfts_reset_traffic``", "reset while 10% to 90% of the first symbol of a 4 × 1,200 or 1 × 3,240 job has been read, registers back at reset, no write to old buffers from the cycle ``rst_n`` falls, then DFT-spread and CP-OFDM jobs checked", "1 2", "R10"
   "``dfts_mixed_traffic``", "target 2 in mixed traffic: a full-band NR CP-OFDM carrier (4 × 3,276, 256-QAM, G = 2 on even seeds, G = 12 on odd seeds) beside an LTE-A DFT-spread carrier (4 × 1,200, 64-QAM, seeds 0, 1, 4, 5) or an NR one (1 × 3,240, 256-QAM, seeds 2, 3, 6, 7) at G = 12 on every seed, both engines at K = 8, 10% wait states. Seeds 0 to 3 put both carriers on air together for six NR symbol periods, the DFT-spread one starting half an NR symbol later. Seeds 4 to 7 send one DFT-spread symbol and then four CP-OFDM symbols at air rate, so the DFT-spread input is complete before the CP-OFDM symbols arrive. Every symbol is one paced job, the ring holds the jobs in the order in which their last RE arrives, and records are credited in ring order once they have arrived, so that no RE beat is read before its record is on air. Fails if any CP-OFDM symbol's last LLR byte is acknowledged more than 3,000 cycles, or any DFT-spread symbol's more than 20,000 cycles, after the air arrival of its last RE", "0 to 7", "R16, R19, R20, R21"
   "``dfts_nr_then_cp_target2``", "target 2 for CP-OFDM symbols after an NR DFT-spread symbol, with the memory timing of a base station: one DFT-spread job (1 × 3,240, 64-QAM) and then three CP-OFDM jobs (4 × 3,276, 64-QAM), each one paced symbol at K = 8 and G = 2 (both carriers), all queued before the first record arrives. ENGINE_MODE is 2, and the memory has 10% wait states, read latencies of 4 to 12 cycles and B latencies of 2 to 8. The records of each symbol arrive evenly over one NR symbol period, the DFT-spread symbol first, and are credited in pieces of 32. Every record and LLR byte is checked against the model. Fails if any CP-OFDM symbol's last LLR byte is acknowledged more than 3,000 cycles, or the DFT-spread symbol's more than 20,000 cycles, after the air arrival of its last RE. The worst figure of a symbol is the largest over ``+pattern=0`` to ``+pattern=49`` on each of seeds 0 to 3, 200 runs", "0 to 3", "R2, R21"
   "``dfts_perf_target2``", "target 2 in DFT-spread mode: one paced LTE-A subframe of 4 × 1,200 at 64-QAM (even seed) or one NR slot of 1 × 3,240 at 256-QAM (odd seed), 12 data symbols, both engines at K = 8, 10% wait states, RE beats accepted within 128 beats of their arrival; fails if the B response of any symbol's last LLR byte comes more than 20,000 cycles after the air arrival of its last RE", "0 1", "R2, R4, R9"
   "``dfts_abort_busy``", "four rounds of a long K = 16 DFT-spread job (4 × 600 or 4 × 1,200) and a long CP-OFDM job in either order, with short jobs of both modes behind them. PM_IDLE is 1, and the abort waits until both long jobs have started and one PM_STATUS read shows DFTS_ON and the gates of both engines, aly_idft and aly_white open. Half the aborts follow a write of ENGINE_MODE 1. Then the checks of ``job_abort``, PM_STATUS settled (DFTS_ON and QUIESCE clear, the pair's gates closed, the engine count of the mode) and a job of each mode checked. At least one job of the four rounds must end ABORTED", "1 2", "R8"
   "``dfts_reset_quiesce``", "a short DFT-spread job ahead of a long CP-OFDM job. The first round reads PM_STATUS back to back after the B response of the DFT-spread record and finds where DFTS_ON falls. The later rounds reset from 4 cycles before to 3 after that point, while the pair quiesces and the CP-OFDM job still runs. PM_STATUS is read from the first edge after reset, then the pair must read off with its gates closed, the ring and contexts at reset, and jobs of both modes are checked", "1 2", "R10"

Interface rule tests
~~~~~~~~~~~~~~~~~~~~

These tests place a meeting of two requests on an exact cycle, or check a
rule that shows only at the ports, and count the meetings they placed.

.. csv-table::
   :header: "test", "rule", "how the meeting is placed and confirmed"

   "``rule_first_handshake``", "the first AXI4-Lite handshake after reset", "A write, a read or both are presented from the first edge after ``rst_n`` rises, 30 times, after resets from idle and with a request in flight. AR, AW and W must each be accepted on exactly the third edge, and the read must return the reset value of NOISE_FLOOR."
   "``rule_pm_idle_zero``", "a PM_IDLE of 0 behaves as 1", "With every gate opened by GATE_EN clear, GATE_EN is set and PM_STATUS read 0 to 12 cycles later, twice per offset, for PM_IDLE 0 to 3. The gates of the fed idle units must close on one edge. The first read with them closed must come at the same offset for PM_IDLE 0 and 1, and one cycle later for each further idle cycle. The DFT-spread pair is left out, because it is not fed and closes on its first idle cycle."
   "``rule_load_high_edges``", "LOAD_HIGH follows an INPUT_CREDIT change on the 2nd edge and a job start on the 7th edge after RING_HEAD advances", "With LOW and HIGH at 1, a credit of 65 records (a load of 260) or a started K-best job of 768 engine cycles sets LOAD_HIGH. INPUT_CREDIT and PM_STATUS are read at swept offsets from the credit write, and RING_HEAD and PM_STATUS at swept offsets from the ENABLE write that starts the job. The first read with LOAD_HIGH set must come exactly 2 cycles after the first read with the new credit, and 7 after the first read with RING_HEAD advanced."
   "``rule_abort_credit``", "an INPUT_CREDIT write in the cycle an abort completes sets the credit", "The abort waits for an INVALID job whose record B response is held. The credit clear, the fall of ABORTING and ABORT_DONE must first show in the same cycle, 3 cycles after the record's B response. Credit writes are then taken from 3 cycles before that cycle to 3 after it, each timed by the edge on which it takes effect, with 1,000 to 9,000 records of credit loaded. A write before it must leave zero, a write in it or after it the written value."
   "``rule_comp_rd_start``", "a COMP_RD write in the cycle a job start is checked does not count for that check", "With 64 records unconsumed, a queued INVALID job waits for a slot. A COMP_RD write frees one with ENABLE set, or, as the reference, ENABLE is written after the slot is freed. JOB_SEQ is read 0 to 18 cycles after the edge on which the write's BVALID rises, the edge on which it takes effect, twice per offset and kind. A read of the state at offset 0 must show the old JOB_SEQ, and the job must not start sooner after the COMP_RD write than after the ENABLE write. Both start the job 12 cycles after the write takes effect. The meetings are the COMP_RD rounds read one cycle before the start that the ENABLE write gives."
   "``rule_write_effect``", "a register write takes effect on the edge on which its BVALID rises", "Five read-write registers, INPUT_CREDIT among them from zero after an idle abort, are written and read at every offset around the write. A read whose RVALID rises on the edge of the write's BVALID must return the old value, and one whose RVALID rises on the next edge the new value, because RDATA comes from a flop."
   "``rule_ring_overwrite``", "a ring write to an entry between head and tail", "Words 0 and 1 (LLR_SCALE and TAG) of a queued entry are rewritten with ENABLE clear, and the job must follow the new words. Then, in 32 rounds, three jobs are queued, ENABLE is written, and the third job's two words are rewritten 0 to 38 cycles later while RING_HEAD is read without pause. A word in effect by the cycle the head reaches the entry must be used, and one that takes effect after the head has passed it must be ignored. Words in effect in between may be either, and the record and LLRs must match the model for one of the four mixes of old and new words. Both old and new words must be seen. Where both LLR_SCALE values give the same LLRs, word 0 is counted as unknown."
   "``rule_channel_priority``", "channel reads take priority over RE reads when both have staging space", "Six jobs of one symbol (20 PRB in the large build, 40 in the small one, 12 subcarriers per channel matrix) each start with both staging buffers empty, and then two paced jobs of 3 symbols are credited one symbol at a time, each symbol in one write once the one before is written, so every symbol starts with both buffers empty. The memory withholds ARREADY, and its other handshakes, on 85% of cycles. No RE burst may be presented ahead of the symbol's first channel burst once 16 cycles have passed since the header beat arrived. The 16 cycles allow for a channel request that waits for the header's data. A meeting is an RE burst presented within 3 cycles of a channel burst being taken, and at least 16 cycles after the header arrived."
   "``rule_irq_set_wins``", "a set in the cycle of a W1C wins, for ERROR and ABORT_DONE", "As in ``job_w1c_race``, the interrupt output gives the set latency from a record's B response and the clear latency from a W1C. The B response of an INVALID job's record (ERROR), or of the job that an abort waits for (ABORT_DONE), is then released from 2 cycles before the W1C to 2 after it, 40 times. The bit must end set where the set comes in the cycle of the W1C or later. For RING_ERROR and COMP_ERROR the test measures how close a W1C can follow the refused write and checks the outcome of each of 12 pairs."
   "``rule_outputs_registered``", "every output is driven from a flop or a constant", "After every rising edge of a run of random jobs, an abort and register traffic, every input except ``clk``, ``rst_n`` and ``test_en`` is twice replaced by random values and the model is evaluated with ``clk`` held high. No output may change."
   "``rule_test_en``", "``test_en`` forces every clock gate open", "The same seeded run, four rounds of random jobs and an INVALID job with PM_IDLE 1 to 4 and GATE_EN set, is made from reset with ``test_en`` low and then high. Both runs are checked against the model, and in both PM_STATUS must show every fed gate closed after each idle gap. The test prints the first cycle in which the ports of the two runs differ."
   "``rule_re_read_order``", "RE reads and input credit keep job order behind a paced job that waits for credit, while header and channel reads can run ahead", "A paced job of 2 or 3 symbols is queued with 2 to 4 later jobs, one of which is paced in half of the seeds and one DFT-spread in the large build, and the memory withholds ARREADY and its other handshakes on 10% to 30% of cycles. Credit is given in stops: a symbol end of the first job (0 for the end before its first symbol), a record inside one of its symbols and a record inside the second paced job, with each record written to memory before it is credited. At each stop the test waits until INPUT_CREDIT holds only the records that cannot be requested (the lone record of a two-record beat in the small build) and the held job has issued exactly the RE beats its credit allows, then keeps the credit for 1,000 to 4,000 cycles. It waits at most 200,000 cycles, a limit chosen by the test, because ``interface.rst`` gives no time from a credit write to the reads it allows. Every AR beat is checked as it is taken. An RE beat must come after every RE beat of every older job, a paced RE beat after all its records have credit, and a paced symbol's header and channel beats after its first record has credit, a credit write counting from the cycle after the block took it. Header and channel beats of later jobs are counted, not checked (see Specification coverage)."

Outcome tests
~~~~~~~~~~~~~

.. csv-table::
   :header: "test", "rule", "how the cases are set up and checked"

   "``rule_abort_outcome``", "at an abort, a job whose input has all been passed on completes normally, and every other valid job in flight completes ABORTED once its outstanding reads and writes have finished", "Each of six rounds first runs a small job until every byte of its LLR streams has been strobed, with every B response held, so its input has all been passed on. Even rounds then queue a paced job of 2 or 3 symbols, credited for 0 to 2 whole symbols and waited on until those symbols are written, and an unpaced job behind it, whose RE records cannot be requested before the paced job's. Odd rounds queue an unpaced job whose read data the memory holds back for 2,000 to 4,000 cycles, and abort within 300 cycles of its first read. In the large build the jobs that are cut are DFT-spread from round 2 on, and so is the first job in rounds 2 and 3. The first job must complete OK with the model's record and LLRs, the paced job ABORTED with exactly the bytes of its credited symbols, the job behind it ABORTED with none, and the held job ABORTED. COMP_WR is polled while the held job's reads are outstanding and must not count its record. Once the records are acknowledged, IRQ_STATUS must hold DONE, ERROR and ABORT_DONE, both interrupt outputs must be high, and ERROR_INFO must give ABORTED and the slot of the youngest job. No read burst may be accepted after ABORT_DONE, and a job queued after each abort must match the model."
   "``rule_invalid_no_reads``", "an INVALID job reads no input and writes no LLR", "Six rounds of 4 to 9 jobs, about 40% of them INVALID with every field code of the build and some with two faults, the others random valid jobs, about 30% of them paced and credited in steps of 1 to 100 records, and in the large build some DFT-spread. Every address of an INVALID job (RE_BASE, CH_BASE and both LLR bases, with strides up to 32 KB) lies in a window that no valid job uses. A read burst that touches the window fails the run, and so does a strobe there."
   "``rule_ring_tail_wrap``", "the RING_TAIL acceptance rule, RING_ERROR, RING_EMPTY and RING_FULL with the head away from zero and past the wrap at 128", "INVALID jobs move RING_HEAD by 1 to 80 entries per stage, over at least 300 jobs. With ENABLE clear, every ring entry is given an INVALID descriptor and RING_TAIL is written 40 times in even stages, ending with the ring full, and 3 to 12 times in odd stages. The values are head + 64, head + 65, one behind the tail, head + 127, small steps and random values. Each write must be accepted or refused by the rule taken modulo 128, and RING_TAIL, RING_ERROR, ``irq_error``, RING_EMPTY and RING_FULL are read after it. ENABLE is then set, and exactly the jobs from head to tail must run, in ring order."
   "``rule_quiesce_waits``", "a change of the engine count asked for during a quiesce waits for it to end", "Large build only. Two K-best jobs of 12 to 24 PRB at K = 16 run on both engines. Once they write LLRs, the memory withholds WREADY, so engine 1 keeps vectors that it cannot pass on. After 3,000 to 5,000 cycles ENGINE_MODE 1 is written, and ENGINES must read 1 at once. If QUIESCE stays set for the next 2,000 cycles, ENGINE_MODE 2 is written, and every PM_STATUS read of the 2,000 cycles after it must show ENGINES 1 and QUIESCE set. The write port is then released, both engines must return, and the jobs must match the model. Of six rounds, at least one must hold the quiesce."
   "``rule_record_follows_llr``", "a job's record AW rises within 64 cycles of the later of its last LLR B response and the AW of the previous job's record", "Large build only, with AW and W taken without wait states. Seed 1 queues a DFT-spread job (10 PRB, 2 layers, K = 8, one symbol) and a CP-OFDM job (60 PRB, 4 layers, K = 16, G = 2, two symbols), both 16-QAM, behind one doorbell. Seed 2 paces the CP-OFDM job and credits the second half of its second symbol 20,000 cycles after the doorbell. Seed 3 runs 4 to 7 random jobs of both modes, about a third of them paced near air rate, behind one or two doorbells. Seed 4 runs eight rounds of a CP-OFDM job at K = 16 on one engine with a DFT-spread job of 1 to 5 PRB behind it, to bring a ready DFT-spread symbol behind the CP-OFDM job's last symbol, and reports the rounds in which a DFT-spread LLR burst came before the CP-OFDM record. The wait of every record is printed. Records, COMP_WR and DONE must come in job order, and every record and LLR byte must match the model."

Specification coverage
~~~~~~~~~~~~~~~~~~~~~~

The table maps the rules of ``interface.rst`` to the top-level tests that
check them at the ports. "none" means that no top-level test checks the
rule, although a unit testbench, a checker or a proof may. A rule whose
outcome the testbench cannot observe is listed with the reason.

.. csv-table::
   :header: "rule", "section", "test"

   "BUILD fields equal the build parameters, DFTS_EN and K = 16 bits", "Builds, Register map", "``reg_id``"
   "the small build rejects a DFT-spread job as INVALID with code MODE", "Builds", "``job_invalid`` (small build)"
   "``irq_done`` follows enabled DONE", "Ports, Completion and interrupts", "``job_w1c_race``, ``job_comp_rd``, ``job_error_mix``"
   "``irq_done`` follows enabled ABORT_DONE", "Ports, Completion and interrupts", "``job_abort_edge``"
   "``irq_error`` follows enabled RING_ERROR and COMP_ERROR", "Ports, Completion and interrupts", "``reg_irq``, ``reg_ring_tail``, ``reg_write_rules``"
   "``irq_error`` follows enabled ERROR", "Ports, Completion and interrupts", "``job_comp_rd``, ``job_error_mix``"
   "``test_en`` forces every clock gate open", "Ports", "``rule_test_en`` (jobs, protocol and the gate rules with ``test_en`` high, but the forced clocks themselves are not visible)"
   "every output is driven from a flop or a constant", "Ports", "``rule_outputs_registered`` (no input reaches an output between edges, but logic between flops and an output is not visible)"
   "VALID, READY and interrupt outputs low during reset and until the first edge after the synchronizer releases", "Reset", "every test (checked on every cycle), ``reg_reset_mid_access``"
   "the first AXI4-Lite handshake completes no earlier than the third edge after ``rst_n`` rises, and a request presented earlier is served", "Reset", "``rule_first_handshake`` (AR, AW and W on exactly the third edge), ``reg_reset_mid_access`` (third to eighth edge), ``job_reset_traffic``, ``job_reset_quiesce``, ``pm_gates``"
   "reset returns registers, ring, contexts, completion indices, credit and interrupts to their reset state", "Reset", "``reg_reset_values``, ``reg_reset_mid_access``, ``job_reset_traffic``, ``job_reset_quiesce``"
   "no write of traffic in flight at reset reaches memory after it", "Reset", "``job_reset_traffic``, ``dfts_reset_traffic``, ``job_reset_quiesce``, ``dfts_reset_quiesce``, ``pm_gates`` (every write region closed from the cycle ``rst_n`` falls)"
   "reset value of every register", "Register map", "``reg_reset_values``"
   "partial-strobe writes of read-write registers and ring words answer SLVERR and change nothing", "Register map", "``reg_bad_access``"
   "partial-strobe writes of read-only and unmapped offsets, IRQ_STATUS, CTRL and COMP_RD answer SLVERR and change nothing", "Register map", "``reg_write_rules``"
   "unmapped offsets answer SLVERR and read zero", "Register map", "``reg_bad_access``"
   "full-strobe writes of read-only registers answer OKAY and change nothing", "Register map", "``reg_write_rules`` (``reg_id`` checks the value only)"
   "unlisted bits read zero and ignore writes", "Register map", "``reg_rw_fields`` (read-write registers), ``reg_reset_values``, ``job_comp_rd`` (ERROR_INFO)"
   "CTRL.ABORT reads zero", "Register map", "``reg_rw_fields``, ``job_abort_edge``"
   "STATUS.BUSY is set exactly while a context bit is set", "Register map", "``job_field_corners``"
   "STATUS RING_EMPTY and RING_FULL", "Register map, Job ring", "``reg_ring_tail``, ``job_invalid``, ``rule_ring_tail_wrap`` (head anywhere from 0 to 127)"
   "COMP_BASE[4:0] read zero", "Register map", "``reg_rw_fields``"
   "INPUT_CREDIT adds the written value and saturates at 2^20 − 1", "Register map, Input pacing", "``reg_rw_fields``"
   "an ENGINE_MODE write of 3 is stored as 2", "Register map", "``job_reconfig``"
   "PM_STATUS gate bits of absent units read zero", "Register map", "``job_light_load``, ``pm_gates``"
   "ring word w of entry e at 0x800 + 32 e + 4 w", "Register map", "``reg_ring_window``"
   "the RING_TAIL acceptance rule and RING_ERROR", "Job ring", "``reg_ring_tail`` (head at zero), ``job_invalid`` (head elsewhere, two writes), ``rule_ring_tail_wrap`` (head past 64 and past the wrap at 128, then exactly the jobs from head to tail run)"
   "a job starts only while ENABLE is set", "Job ring", "``reg_ring_tail``, ``job_field_corners``"
   "no job starts while an abort is in progress, even with ENABLE set", "Job ring, Abort", "``job_abort_edge``"
   "a job starts only while fewer than 64 completion slots are taken", "Job ring, Completion records", "``job_comp_lag``"
   "at most one job starts every 8 cycles and at most 8 are in flight", "Job ring", "``job_start_rate`` (polled, with one cycle of slack per read)"
   "an entry belongs to software once RING_HEAD has passed it", "Job ring", "``job_ring_reuse``"
   "sequence numbers from zero, one per job taken", "Job ring", "``job_invalid``, ``job_comp_rd``, every job test (record word 1)"
   "sequence numbers wrap at 2^32", "Job ring", "none (needs 2^32 jobs, at least 2^35 cycles)"
   "descriptor fields, memory layouts, LLR order and the codeword split, against the model", "Descriptor, Memory formats", "``job_random``, ``job_layers``, ``job_two_codewords``, ``job_corners``, ``dfts_sizes`` and the other job tests"
   "header reserved bytes are ignored, CH_STRIDE 0 reuses one block", "Memory formats", "``job_random`` and the other job tests"
   "on a linear or one-layer job KBEST (also 3 or above KBEST_MAX) and SEED are ignored", "Descriptor, Descriptor validation", "``job_field_corners``"
   "MOD1 and LLR_BASE1 (also unaligned) are ignored with TWO_CW clear", "Descriptor, Descriptor validation", "``job_random`` (aligned), ``job_field_corners`` (unaligned)"
   "PRB at PRB_LIMIT, SYMBOLS 14, LLR_SCALE 0 and 0xFF accepted and run", "Descriptor", "``job_field_corners``"
   "every field code, the lowest failing code reported", "Descriptor validation", "``job_invalid``"
   "DFTS_LOAD accepts LAYERS · M = 4,800 and DFTS_SIZE accepts M = 3,240", "Descriptor validation", "``dfts_lte_two_codewords``, ``dfts_nr_256qam``"
   "an INVALID job takes a context and a slot, writes no LLR and completes in job order", "Descriptor validation", "``job_invalid``, ``job_comp_lag``, ``job_field_corners`` (behind valid jobs)"
   "an INVALID job reads no input", "Descriptor validation, Abort", "``rule_invalid_no_reads`` (among valid and paced jobs, every address of the INVALID job in a window that no valid job uses)"
   "every LLR byte written once, no strobe outside the streams and records", "LLR streams", "every job test (memory model)"
   "LLR bytes written in stream order", "LLR streams", "``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``, ``job_credit_race``"
   "one record per job at COMP_BASE + 32 · (n mod 64), in job order", "Completion records", "every job test (driver), ``job_comp_rd`` (wrap)"
   "record fields against the model", "Completion records", "every job test"
   "WRITE_ERROR over READ_ERROR, with both flags", "Completion records", "``job_error_mix``"
   "ABORTED over READ_ERROR and WRITE_ERROR, with the write-error flag and without the read-error flag", "Completion records", "``job_abort_errors``, ``job_abort``"
   "an INVALID job in flight at an abort completes as INVALID with its field code", "Abort", "``job_abort_invalid``"
   "a record is issued only after the B responses of its job's LLR writes", "Completion records, AXI4 memory port", "``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``, ``job_credit_race``"
   "COMP_WR advances only after the record's B response", "Completion records", "every job test (driver)"
   "DONE is set only after the record's B response", "Completion records", "``job_w1c_race`` and the tests that watch ``irq_done`` (``job_random``, ``job_invalid``, ``job_comp_lag``, ``job_field_corners`` and others)"
   "COMP_RD writes past COMP_WR are refused with COMP_ERROR", "Completion records", "``reg_comp_rd``, ``job_comp_lag``, ``job_comp_rd``"
   "backward COMP_RD writes are refused, and a write of the current value is accepted without COMP_ERROR", "Completion records", "``job_comp_rd``"
   "a paced job reads no RE beat before all its records have credit", "Input pacing", "``job_paced``, ``job_paced_credit``, ``job_credit_race`` (at the read data), ``rule_re_read_order`` (at the AR)"
   "one credit taken per paced record, none by unpaced jobs", "Input pacing", "``job_credit_race``, ``rule_re_read_order`` (credit left while a paced job is held, also a lone record of a two-record beat)"
   "a paced symbol's header and channel block are read only once its first record has credit", "Input pacing", "``job_credit_race`` (at the read data), ``rule_re_read_order`` (at the AR)"
   "credit cleared when an abort completes", "Input pacing, Abort", "``job_abort``, ``pm_load``"
   "an INPUT_CREDIT write in the cycle an abort completes sets the credit", "Input pacing", "``rule_abort_credit``"
   "a register write takes effect on the edge on which its BVALID rises", "Register map", "``rule_write_effect``"
   "a zero or tiny noise variance is replaced by NOISE_FLOOR", "Noise floor", "``job_corners``, ``job_random``"
   "W1C per bit, and a set in the cycle of a clear wins", "Completion and interrupts, Requests that meet", "``reg_irq``, ``job_w1c_race`` (DONE), ``rule_irq_set_wins`` (ERROR and ABORT_DONE, as a W1C cannot reach the cycle that sets RING_ERROR or COMP_ERROR)"
   "enabling a bit already set raises its interrupt", "Completion and interrupts", "``reg_irq``"
   "DONE on every acknowledged record whatever its status", "Completion and interrupts", "``job_w1c_race``, ``job_comp_rd``, ``job_error_mix``, ``rule_abort_outcome`` (ABORTED)"
   "ERROR and ERROR_INFO from the last record that is not OK", "Completion and interrupts, Register map", "``job_invalid``, ``job_comp_rd`` (INVALID), ``job_error_mix`` (every status but ABORTED), ``rule_abort_outcome`` (ABORTED after OK records)"
   "ERROR_INFO holds the field code of an INVALID job, also after an abort", "Register map, Abort", "``job_abort_invalid``"
   "RING_ERROR and COMP_ERROR set by refused writes", "Completion and interrupts", "``reg_ring_tail``, ``reg_comp_rd``, ``reg_irq``, ``job_comp_rd``"
   "a read error zeroes the beat, the job runs to its end, READ_ERROR", "Errors", "``job_read_error``, ``job_error_mix``"
   "a write error gives WRITE_ERROR without a retry", "Errors", "``job_write_error``, ``job_error_mix``"
   "an error response to a record write is not reported", "Errors", "``job_error_mix``"
   "queued jobs dropped without a sequence number, record or write", "Abort", "``job_abort``, ``job_abort_dfts``, ``dfts_abort``"
   "jobs in flight end ABORTED with a prefix given by the byte counts", "Abort", "``job_abort``, ``job_abort_busy``, ``dfts_abort_busy``, ``rule_abort_outcome`` (exact counts of a paced job cut at a symbol end)"
   "a job whose input has all been passed on at the abort completes normally, every other valid job in flight ABORTED", "Abort", "``rule_abort_outcome`` for the cases whose outcome is certain: a job with every LLR byte written must complete OK, a paced job short of credit, a job queued behind it and a job whose read data is held back must complete ABORTED. Other jobs are accepted with either outcome (``known_issues.rst``)"
   "an ABORTED job completes only once its outstanding reads and writes have finished", "Abort", "``rule_abort_outcome`` (COMP_WR polled while the reads are held); ``a_chan_aborted_drained`` and ``a_re_aborted_drained`` in ``aly_rd_checker``"
   "the block stops fetching at an abort", "Abort", "``rule_abort_outcome`` (no read burst accepted after ABORT_DONE; the bursts between the ABORT write and ABORT_DONE are counted, not bounded, because ``interface.rst`` gives no latency)"
   "ABORTING clears and ABORT_DONE is set once every context is free", "Abort", "``job_abort``, ``reg_rw_fields``, ``job_abort_edge``"
   "jobs queued during an abort start after it if ENABLE is set", "Abort", "``job_abort_edge`` (ENABLE kept), ``job_abort`` (ENABLE written again)"
   "an ABORT write during an abort is ignored", "Abort", "``job_abort_edge``"
   "a read and a write of one register in one cycle, read gives the old value", "Requests that meet", "``reg_same_cycle`` (NOISE_FLOOR), ``reg_same_cycle_effects`` (IRQ_STATUS, INPUT_CREDIT, RING_TAIL, PM_IDLE)"
   "a RING_TAIL write before the ABORT write is dropped, one after it kept", "Requests that meet", "``job_abort``"
   "a ring write to an entry between head and tail", "Requests that meet", "``rule_ring_overwrite`` (each copied word old or new)"
   "an INPUT_CREDIT write in the cycle credit is taken, both count", "Requests that meet", "``job_credit_race`` (the meeting cycle is not observed, a lost update shows in the final credit)"
   "a COMP_RD write in the cycle a start is checked", "Requests that meet", "``rule_comp_rd_start`` (against the start after an ENABLE write)"
   "the last job completes in the cycle ABORT is written, no ABORTED record", "Requests that meet", "``job_abort_edge`` (release swept over nine cycles, the meeting cycle is not observed)"
   "burst ID, type, size, length, 4 KB rule, AxLOCK, AxPROT, AxQOS, AxCACHE and alignment", "AXI4 memory port", "every job test (memory model)"
   "at most 16 read and 16 write bursts outstanding", "AXI4 memory port", "every job test (memory model)"
   "RREADY and BREADY high while a burst is outstanding", "AXI4 memory port", "every job test (memory model)"
   "W beats presented without waiting for AWREADY", "AXI4 memory port", "``job_aw_waits_w``"
   "no WVALID before its AW, WLAST on the last beat", "AXI4 memory port", "every job test (memory model)"
   "within a job, RE reads and header and channel reads each in symbol order, a symbol's header before its channel block", "AXI4 memory port", "``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``, ``job_credit_race``"
   "channel reads take priority over RE reads when both have staging space", "AXI4 memory port", "``rule_channel_priority`` (the first channel burst of a job, with both staging buffers empty)"
   "LLR writes of jobs of one mode issued in job order, and the writes of one symbol of one job contiguous among the writes of its codeword index", "AXI4 memory port, Jobs in flight together", "``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``, ``job_credit_race``, ``job_mixed_random``"
   "records, COMP_WR and DONE in job order while CP-OFDM jobs overtake DFT-spread jobs, also across INVALID jobs and aborts", "Jobs in flight together", "``job_mixed_random``, ``dfts_mixed_traffic``"
   "a job's record follows its last LLR B response within 64 cycles once every older record has been issued", "Jobs in flight together", "``rule_record_follows_llr`` (DFT-spread records behind CP-OFDM symbols; the other direction was tried, not placed)"
   "RE reads and input credit in job order, also behind a paced job that waits for credit, and a held paced job reads exactly the RE beats its credit allows", "Jobs in flight together, Input pacing", "``rule_re_read_order`` (every AR beat, the large build also with DFT-spread jobs)"
   "header and channel reads can run ahead of the RE reads into later jobs, and are in job order", "Jobs in flight together", "not checked. ``interface.rst`` allows the read-ahead without requiring it, and its table gives job order for these reads while its text lets the header of an unpaced job pass a paced job that waits at a symbol end. ``rule_re_read_order`` counts the header and channel beats read ahead of an older job's RE beats and those that come after a later job's"
   "gates open on work and close after PM_IDLE with GATE_EN set", "Power management", "``pm_gates``, ``job_light_load``, ``job_paced_credit``"
   "a PM_IDLE of 0 behaves as 1", "Power management", "``pm_gates``, ``rule_pm_idle_zero`` (close edge for PM_IDLE 0 to 3)"
   "with GATE_EN clear every gate of a unit that may be fed stays open", "Power management", "``pm_gates``, ``job_reconfig``, ``pm_quiesce``"
   "engine count per ENGINE_MODE", "Engine count", "``job_reconfig``, ``pm_quiesce``, ``pm_load``"
   "the load sum and the LOAD_HIGH thresholds, also LOW above HIGH", "Engine count", "``pm_load``"
   "LOAD_HIGH on the 7th, 5th and 2nd edge after a start, an RE and a credit change", "Engine count", "``rule_load_high_edges`` (start and credit; the RE term is not visible at the ports), ``pm_load`` (12 cycles after a change)"
   "quiesce and reopen steps, QUIESCE and the 2-cycle bound", "Quiesce", "``pm_quiesce``"
   "a change requested during a quiesce or reopen waits for it", "Quiesce", "``job_reconfig`` (final engine count only), ``rule_quiesce_waits`` (a reopen asked for during a quiesce held by the write port; a quiesce asked for during a reopen is not placed, because a reopen lasts at most 2 cycles)"
   "DFTS_ON while a context holds a valid DFT-spread job", "Quiesce", "``dfts_abort_busy``, ``dfts_reset_quiesce``"
   "DFTS_ON reads zero in a build without the DFT-spread path", "Quiesce", "``pm_gates`` (small build, after reset only)"
   "operand registers of absent layers, antennas and levels do not load", "Operand isolation", "none at the ports (the isolation checkers of ``units/aly_pm.rst`` are bound in every top-level run, and ``perf_target4`` reports the enable activity)"

Cover points
------------

The cover points of ``dv/coverage/cover_points.tsv`` are SystemVerilog
``cover property`` statements of the checkers, each aimed at by the test
named beside it. ``make coverage`` fails if any is not hit. INVALID jobs
are left out of every condition on started or busy jobs. ``job_corners``
and the ``perf_`` tests have no cover point, because their data values and
figures are the check.

.. csv-table::
   :header: "cover point", "condition", "test"

   "``c_reg_id_write``", "a write to ID is executed", "``reg_id``"
   "``c_reg_reset_after_write``", "reset asserted while LLR_CLIP, ENGINE_MODE or PM_IDLE differs from its reset value", "``reg_reset_values``"
   "``c_reg_credit_saturated``", "INPUT_CREDIT at its maximum", "``reg_rw_fields``"
   "``c_reg_read_slverr``, ``c_reg_write_slverr``", "an SLVERR read or write response", "``reg_bad_access``"
   "``c_ring_window_write``, ``c_ring_window_read``", "a ring RAM write or read from the register port", "``reg_ring_window``"
   "``c_ring_full``, ``c_ring_error``", "64 jobs between head and tail; a refused RING_TAIL write", "``reg_ring_tail``"
   "``c_comp_error``", "a refused COMP_RD write", "``reg_comp_rd``"
   "``c_irq_done``, ``c_irq_error``", "each interrupt output high", "``reg_irq``"
   "``c_reg_reset_mid_access``", "reset asserted with a read or write open on the register port", "``reg_reset_mid_access``"
   "``c_reg_read_before_write``", "a read and a write of one register executed in one cycle, the read returning the value before the write", "``reg_same_cycle``"
   "``c_job_invalid``", "an INVALID record written", "``job_invalid``"
   "``c_job_comp_full``", "a job waits in the ring because 64 records are unconsumed", "``job_comp_lag``"
   "``c_job_done_w1c_race``", "DONE set and cleared by a W1C in the same cycle", "``job_w1c_race``"
   "``c_job_kbest_seed``, ``c_job_linear``", "a seeded K-best job and a linear job started", "``job_random``"
   "``c_job_two_codewords``", "a job with two codewords of unequal modulation started", "``job_two_codewords``"
   "``c_job_back_to_back``", "four or more valid jobs in flight", "``job_back_to_back``"
   "``c_job_dfts``", "a DFT-spread job started", "``job_dfts``"
   "``c_job_read_error``, ``c_job_write_error``", "a READ_ERROR and a WRITE_ERROR record written", "``job_read_error``, ``job_write_error``"
   "``c_job_aborted``, ``c_job_abort_done``", "an ABORTED record written; ABORT_DONE set", "``job_abort``"
   "``c_job_abort_dfts``", "an abort with a DFT-spread job in flight", "``job_abort_dfts``"
   "``c_job_reset_traffic``", "reset asserted with a memory port channel valid", "``job_reset_traffic``"
   "``c_job_paced_wait``", "a paced job in flight with INPUT_CREDIT at zero", "``job_paced``, ``job_paced_credit``"
   "``c_job_gate_reopen``", "aly_rd's gate opens again after it closed", "``job_light_load``"
   "``c_job_linear_fine``", "a linear job with LLR_SCALE of 4.0 or more started", "``job_linear_fine``"
   "``c_job_one_layer``", "a single-layer job started", "``job_layers``"
   "``c_job_mod_k_change``", "a job started with a K and modulation other than the job before", "``job_mod_k_change``"
   "``c_job_mode_change_busy``", "ENGINE_MODE changed with a job in flight", "``job_reconfig``"
   "``c_job_abort_quiesce``", "an abort during an engine quiesce", "``job_abort_busy``"
   "``c_job_reset_quiesce``", "reset asserted during a quiesce", "``job_reset_quiesce``"
   "``c_pm_all_gates_closed``", "every gate closed", "``pm_gates``"
   "``c_pm_load_high``", "LOAD_HIGH set", "``pm_load``"
   "``c_pm_quiesce_busy``", "a quiesce with a job in flight", "``pm_quiesce``"
   "``c_dfts_beside_cp_ofdm``", "a DFT-spread and a CP-OFDM job in flight together", "``dfts_mixed_traffic``"
   "``c_dfts_reset_quiesce``", "reset asserted while the DFT-spread pair is on", "``dfts_reset_quiesce``"

Line and branch coverage is counted by Verilator in the coverage builds of
``make test``, which keep ``always_comb`` blocks whole with ``-fno-split``.
``make coverage`` writes ``build/coverage/merged.dat``, the annotated
sources and ``build/coverage/missed.txt``. ``dv/coverage/exclusions.tsv``
leaves out 17 functions that Verilator evaluates only at elaboration, each
with its reason. A branch-free ``always_comb`` block counts as run whenever
one of its inputs changes, so its line count says little about the
stimulus.

Formal proofs
-------------

Each harness lives in its own folder under ``dv/formal`` with one ``.sby``
file. Every property is written once as a clocked ``assert property`` for
Yosys and again as concurrent SVA in the unit's bound checker, which every
simulation runs. ``make formal`` starts every folder with its default
tasks, one proof per job slot, each under ``ulimit -v`` of 4 GB and a
600 s limit. To run some folders only, name them:

.. code-block:: sh

   make formal PROOFS="wr_order kb_merge"

A folder that holds an ``OUTSIDE_CI`` file is skipped, and the runner
prints the reason in the file.

.. csv-table:: Proofs of ``make formal``, all passed in the ``.ci/run`` of commits bad7e20, bf3308f and 9caa482, run time of a single run of each on bad7e20
   :header: "property", "harness and task", "sizes", "engine", "depth", "run time"

   "every LLR byte is written once, after it entered, with its own value, never after the byte that follows it (``a_stream_order``, ``a_stream_entered``)", "``wr_order``, ``writes``", "``aly_wr``, 2 layers, real widths", "smtbmc yices", "bounded, depth 11", "128 s"
   "the done pulse and the idle unit after its marker find every byte written (``a_stream_complete``)", "``wr_order``, ``complete``", "as above", "smtbmc yices", "bounded, depth 21", "100 s at depth 19"
   "the checks above are reached within the depth", "``wr_order``, ``cover``", "as above", "smtbmc yices", "cover, depth 23", "381 s at depth 20"
   "the tree result is the two smallest keys (distance, parent rank, child rank) of its leaves (``a_merge_top_two``)", "``kb_merge``", "``aly_kb_merge``, 4 parents, loaded every cycle", "smtbmc yices", "k-induction, depth 3", "109 s"
   "a vector on a K-best level keeps exactly its K smallest children in key order and ends at its target", "``kb_level``, ``prove``", "level 1, 2 parents per store, K = 4, 2 or 4 points, 3-bit distances", "smtbmc bitwuzla", "k-induction, depth 2", "106 s"
   "a quiesce or reopen lasts at most 2 idle cycles", "``pm_quiesce``", "``aly_pm_quiesce`` with two gates", "smtbmc yices", "k-induction, depth 8", "2 s"
   "each vector leaves the preparation once, ten running edges after acceptance, with its list head written", "``kb_seed_prep``", "``NUM_LAYERS`` 2", "smtbmc", "k-induction, depth 3", "8 s"
   "vector ids leave a level in arrival order", "``kb_seed_level``, ``level0`` and ``level1``", "``NUM_LAYERS`` 2, K = 4", "smtbmc", "k-induction, depth 2", "65 s and 14 s"
   "list heads are read in slot rotation and every list carries its own head's seed", "``kb_seed_list``", "``NUM_LAYERS`` 2, K = 4, 8 lists queued", "smtbmc", "k-induction, depth 2", "57 s"
   "no list head is overwritten before it is read (``a_head_kept``)", "``kb_seed_head``", "``aly_kb``, ``NUM_LAYERS`` 2, K = 4, stages as event counts", "smtbmc", "k-induction, depth 2", "65 s"

The ``wr_order`` harness includes the input skid buffer of ``aly_wr``, so
every item takes one more input cycle, and the depths above allow for it.
Its run times were taken at the depths given beside them. The seed-rule
proofs are described in ``units/aly_kb.rst``. The proofs below are run by
hand only:

.. csv-table:: Proofs outside ``make formal``
   :header: "property", "harness and task", "depth", "result", "reason outside CI"

   "a record is issued only when none of its job's LLR writes waits for a response, and no LLR write of the job follows it", "``wr_record``, ``prove``", "k-induction, depth 1", "pass, 1,440 s", "over the 600 s limit"
   "the write order of ``aly_wr`` without bound, two contexts", "``wr_stream``", "k-induction, depth 1", "base case passes, induction undecided at 2,400 s", "not closed"
   "the ``kb_level`` property with 24-bit distances", "``kb_level``, ``wide``", "k-induction, depth 2", "pass, 247 s", "time"
   "the ``kb_level`` property on level 3", "``kb_level``, ``level3``", "k-induction, depth 2", "pass, 175 s", "time"
   "the last turn of a vector is reached", "``kb_level``, ``cover``", "cover, step 23", "reached, 899 s", "time"

Every proof in the tables was shown to fail on a copy with one fault:

.. csv-table::
   :header: "proof", "fault in the copy", "result"

   "``wr_order``, ``writes``", "``aly_wr_packer`` strobes every beat from byte 0 instead of from the mark", "``a_byte_once`` fails at step 10"
   "``wr_order``, ``complete``", "``aly_wr_packer`` never writes a partial beat at a flush", "``a_done_written`` fails at step 13"
   "``kb_merge``", "``cand_better`` in ``aly_kb_pkg`` lets the right candidate win ties", "the induction fails (``a_final_top_two``), and in bounded mode the same assertion fails at step 3"
   "``pm_quiesce``", "``aly_pm_gate`` ignores the open request", "``a_wake_open`` fails at step 4"
   "``kb_seed_head``", "``aly_kb`` accepts a vector with 128 in flight (``<=`` for ``<`` in ``id_free``)", "the induction fails on ``a_flight_limit``"
   "``wr_record``, ``prove``", "``aly_wr_issue`` issues a record without waiting for ``slot_acked_q``", "the induction fails on ``a_record_after_b`` (yices), and in bounded mode the same assertion fails at step 4"
   "``kb_level``, ``prove``", "``cand_better`` in ``aly_kb_pkg`` lets the right candidate win ties", "the induction fails on ``a_track_state``, and a bounded run from reset with ``ONE_VECTOR`` and ``TIED`` set, whose two parents have the same distances, fails the same assertion at step 17, while the same bounded run to depth 24 passes on the unchanged RTL"

Sizes not proved are left to simulation: K of 8 and 16, 8 or more points,
level 2, ``NUM_LAYERS`` above 2 for the seed rule, and the step that joins
the levels, that a forward between levels always finds a free store.

Mutants
-------

The mutants are deliberate test bugs. Each is a one-line fault applied to
a copy of the repository, never to the product, and run against the test
named in its row of ``dv/mutants/table.tsv``, which must fail.
``dv/mutants/README.rst`` gives the rules of the draw. ``make mutants``
runs the rows of the units listed in ``dv/mutants/active.txt``. A mutant is
killed only when the testbench prints its own FAIL line, for a failed
check, a design assertion or the cycle watchdog. A mutant that does not
build, or a run that reaches its time-out (1,200 s at the top level, 600 s
in the unit benches) or ends without a FAIL line, fails ``make mutants``. A
row whose test is ``proof`` is proved equivalent by
``dv/mutants/proofs/prove.sh`` on every run. A waived survivor is listed
with its reason in ``dv/mutants/waived.tsv``.

.. csv-table:: Mutants of ``dv/mutants/table.tsv``, ``make mutants``, ``.ci/run`` of commits bad7e20, bf3308f and 9caa482, with the same verdicts (26 killed, 3 proved equivalent, 1 waived)
   :header: "id", "unit", "kind", "file", "test", "result"

   "M01", "``aly_cfg``", "control", "``rtl/cfg/aly_cfg_port.sv``", "``top small job_invalid 1``", "killed"
   "M02", "``aly_cfg``", "control", "``rtl/cfg/aly_cfg_port.sv``", "``top small job_invalid 1``", "killed"
   "M03", "``aly_cfg``", "data", "``rtl/cfg/aly_cfg_check.sv``", "``top large dfts_lte_two_codewords 1``", "killed"
   "M04", "``aly_rd``", "control", "``rtl/rd/aly_rd_re.sv``", "``top small job_paced 1``", "waived"
   "M05", "``aly_rd``", "control", "``rtl/rd/aly_rd_fetch.sv``", "``top small job_random 1``", "killed"
   "M06", "``aly_rd``", "data", "``rtl/rd/aly_rd_re_cursor.sv``", "``top small job_random 1``", "killed"
   "M07", "``aly_mmse``", "control", "``rtl/mmse/aly_mmse.sv``", "``top small job_random 1``", "killed"
   "M08", "``aly_mmse``", "data", "``rtl/mmse/aly_mmse.sv``", "``top small job_random 1``", "killed"
   "M09", "``aly_mmse``", "data", "``rtl/mmse/aly_mmse_step_scale.sv``", "``top small job_linear_fine 1``", "killed"
   "M10", "``aly_qr``", "control", "``rtl/qr/aly_qr_update.sv``", "``proof M10``", "proved equivalent"
   "M11", "``aly_qr``", "data", "``rtl/qr/aly_qr_update.sv``", "``unit qr_random 1``", "killed"
   "M12", "``aly_qr``", "data", "``rtl/qr/aly_qr_result.sv``", "``unit qr_random 1``", "killed"
   "M13", "``aly_llr``", "data", "``rtl/llr/aly_llr.sv``", "``top small job_random 1``", "killed"
   "M14", "``aly_lin``", "control", "``rtl/lin/aly_lin.sv``", "``top small job_random 1``", "killed"
   "M15", "``aly_lin``", "data", "``rtl/lin/aly_lin.sv``", "``proof M15``", "proved equivalent"
   "M16", "``aly_wr``", "control", "``rtl/wr/aly_wr_issue.sv``", "``top small job_two_codewords 1``", "killed"
   "M17", "``aly_wr``", "data", "``rtl/wr/aly_wr_wdata.sv``", "``top small job_two_codewords 1``", "killed"
   "M18", "``aly_pm``", "control", "``rtl/pm/aly_pm_gate.sv``", "``top small pm_gates 1``", "killed"
   "M20", "``aly_kb``", "control", "``rtl/kb/aly_kb_level.sv``", "``unit kb_gated 1``", "killed"
   "M21", "``aly_kb``", "control", "``rtl/kb/aly_kb_pkg.sv``", "``unit kb_random 1``", "killed"
   "M22", "``aly_kb``", "data", "``rtl/kb/aly_kb_dispatch.sv``", "``top small job_random 1``", "killed"
   "M24", "``aly_idft``", "control", "``rtl/idft/aly_idft_engine.sv``", "``unit idft_sizes 1``", "killed"
   "M25", "``aly_idft``", "control", "``rtl/idft/aly_idft.sv``", "``unit idft_abort 1``", "killed"
   "M26", "``aly_idft``", "data", "``rtl/idft/aly_idft_writeback.sv``", "``unit idft_sizes 1``", "killed"
   "M27", "``aly_idft``", "data", "``rtl/idft/aly_idft_lane.sv``", "``unit idft_sizes 1``", "killed"
   "M28", "``aly_kb``", "control", "``rtl/kb/aly_kb_expand.sv``", "``unit kb_random 1``", "killed"
   "M29", "``aly_kb``", "data", "``rtl/kb/aly_kb_expand.sv``", "``unit kb_random 1``", "killed"
   "M30", "``aly_white``", "control", "``rtl/white/aly_white.sv``", "``unit white_random 1``", "killed"
   "M31", "``aly_white``", "data", "``rtl/white/aly_white_solve.sv``", "``unit white_random 1``", "killed"
   "M32", "``aly_white``", "data", "``rtl/white/aly_white.sv``", "``proof M32``", "proved equivalent"

M10, M15 and M32 are proved equivalent with eqy, the flop under change
left unmatched and its partitions proved from reset. M04 is waived: it
lowers the busy of ``aly_rd_re`` only while the RE side walks a job with
nothing in flight, and ``aly_rd`` then stays busy because the job's context
is active. The two checker assertions that this rests on,
``a_start_inactive`` and ``a_re_walk_active``, hold in every top-level run.
M19 and M23 left the table when their lines were removed, and are kept
with that reason in ``dv/mutants/left.tsv``.

``scripts/mutants.sh --lines`` lists every row whose line is no longer in
its file (LINE GONE) or that names no test (NO TEST), and ``make mutants``
fails on such a row. The lines of M09 and M12 stand twice in their files,
and the first occurrence is mutated. New draws leave out lines that stand
more than once in their file and lines already in ``left.tsv``.

Results
-------

The target, ``dfts_mixed_traffic``, coverage, proof and mutant figures
below are from the ``.ci/run`` of commit 9caa482, whose RTL is that of the
release. The figures of the rule and outcome tests are from the runs of
commits 7030a4d and bad7e20 unless a row names another run. Every run
passed except the listed known failures (``dfts_mixed_traffic`` seeds 0, 2,
3 and 6, ``dfts_nr_then_cp_target2`` seeds 0 to 3), and the LLRs and
records of those runs matched the model as well.

.. csv-table:: Target figures, ``make test``
   :header: "figure", "test", "requirement", "measured"

   "target 1, K = 8, one engine, 20% wait states, G = 2 to 12", "``perf_target1_k8`` seeds 0 to 3", "166,500 cycles", "157,967 to 158,012 cycles"
   "target 1, K = 16, both engines, G = 2", "``perf_target1_k16``", "166,500 cycles", "158,035 cycles"
   "target 1, K = 16, load-driven engine count, G = 2", "``perf_target1_k16_auto``", "166,500 cycles", "160,083 cycles"
   "target 2, CP-OFDM, 10% wait states", "``perf_target2`` seeds 0 and 1", "3,000 cycles", "365 (G = 2) and 343 (G = 12) cycles worst"
   "target 2, DFT-spread, air rate", "``dfts_perf_target2``, ``perf_target2_dfts``", "20,000 cycles", "8,921 (LTE-A 4 × 1,200) and 9,977 (NR 1 × 3,240) cycles worst"
   "target 4, enable activity at one-third load", "``perf_target4`` seeds 0 to 3", "40% per unit", "table below"

.. csv-table:: Target 4, ``make test`` (``perf_target4``), flop-weighted enable activity
   :header: "unit", "flop bits counted", "seed 0 (CP-OFDM, G = 2)", "seed 1 (CP-OFDM, G = 12)", "seed 2 (DFT-spread, G = 2)", "seed 3 (DFT-spread, G = 12)", "limit"

   "K-best engines together", "267,288", "3.8%", "3.8%", "3.8%", "3.8%", "40%"
   "``aly_qr``", "32,734", "11.0%", "2.7%", "1.0%", "1.0%", "40%"
   "``aly_idft``", "12,072", "0.0%", "0.0%", "27.0%", "27.0%", "40%"

At one-third load the credited load stays below the reset HIGH threshold,
so ENGINE_MODE 0 feeds one engine and the other stays gated.

.. csv-table:: ``dfts_mixed_traffic``, worst latency in cycles, ``make test`` (``.ci/run`` of commit 9caa482)
   :header: "seed", "traffic", "CP-OFDM worst (limit 3,000)", "DFT-spread worst (limit 20,000)", "result"

   0, "together, CP-OFDM at G = 2, LTE-A 4 × 1,200 at G = 12", "10,180", "17,023", "fails, known issue"
   1, "together, CP-OFDM and LTE-A 4 × 1,200 both at G = 12", "1,401", "9,925", "pass"
   2, "together, CP-OFDM at G = 2, NR 1 × 3,240 at G = 12", "28,052", "38,282", "fails, known issue"
   3, "together, CP-OFDM and NR 1 × 3,240 both at G = 12", "8,429", "18,656", "fails, known issue"
   4, "CP-OFDM at G = 2 after LTE-A 4 × 1,200 at G = 12", "2,049", "14,826", "pass"
   5, "CP-OFDM at G = 12 after LTE-A 4 × 1,200 at G = 12", 366, "14,829", "pass"
   6, "CP-OFDM at G = 2 after NR 1 × 3,240 at G = 12", "3,677", "16,298", "fails, known issue"
   7, "CP-OFDM at G = 12 after NR 1 × 3,240 at G = 12", 364, "16,298", "pass"

Seeds 0 to 3 run a full-band NR CP-OFDM carrier beside a DFT-spread carrier
whose symbols overlap, one job per symbol in the order the symbols end.
Seeds 0, 2 and 3 fail because reads and input credit are in job order
(R19) and the load exceeds the rate of ``aly_mmse``, ``aly_qr`` or the read
port (R21, R24). Seed 6 misses by 677 cycles, the CP-OFDM symbol at G = 2
right after an NR 1 × 3,240 DFT-spread symbol at G = 12.

.. csv-table:: Worst latency over memory wait-state patterns, the same tests with ``+pattern=N``, RTL of 9caa482
   :header: "test", "patterns", "CP-OFDM worst (limit 3,000)", "DFT-spread worst (limit 20,000)"

   "``dfts_mixed_traffic`` seed 0", "0 to 49", "10,351 (sixth NR symbol period; 5,525, 7,217 and 8,662 in the third to fifth)", "17,184"
   "``dfts_mixed_traffic`` seed 6", "0 to 49", "3,713", "16,315"
   "``dfts_nr_then_cp_target2`` seeds 0 to 3", "0 to 149 of each seed", "3,748", "16,362"

.. csv-table::
   :header: "figure", "measured"

   "quiesce or reopen of an idle engine, PM_CTRL write to the first read with QUIESCE low and ENGINES at the new count", "4 to 6 cycles, against the 6 that the bound allows from the port"
   "reopen of engine 1 under traffic, the same", "4 to 6 cycles"
   "quiesce of a busy engine at K = 16 under traffic, the same", "436 to 563 cycles, most of it the drain of the engine's last vectors"
   "target 1 at K = 16 with ENGINE_MODE 0 (``perf_target1_k16_auto``, G = 2)", "160,070 cycles against 166,500, against 158,036 with both engines forced (``.ci/run`` of commit 7030a4d)"

.. csv-table::
   :header: "test", "figure", "large, seeds 1 and 2", "small, seeds 1 and 2"

   "``rule_first_handshake``", "first writes and reads accepted on the third edge", "20 and 20 each, 10 of them together", "20 and 20 each, 10 of them together"
   "``rule_pm_idle_zero``", "first read with the gates closed after the GATE_EN write, for PM_IDLE 0, 1, 2 and 3", "2, 2, 3 and 4 cycles", "2, 2, 3 and 4 cycles"
   "``rule_load_high_edges``", "first read with the new credit and with LOAD_HIGH after the credit write, then with RING_HEAD advanced and with LOAD_HIGH after the ENABLE write", "1 and 3, 13 and 20 cycles", "1 and 3, 13 and 20 cycles"
   "``rule_abort_credit``", "cycle of the credit clear after the record's B response, then the credit writes in that cycle, before it and after it", "1, then 6, 19, 11 and 4, 19, 13", "1, then 2, 17, 17 and 5, 17, 14"
   "``rule_comp_rd_start``", "first read with the job started after the ENABLE write and after the COMP_RD write, and the COMP_RD rounds read one cycle earlier", "13 and 13 cycles, 2 and 2 rounds", "13 and 13 cycles, 2 and 2 rounds"
   "``rule_ring_overwrite``", "second job's word 0 seen old and new, word 1 seen old and new, copies that mixed them", "9, 11, 11, 13, 2 and 10, 9, 11, 13, 6", "11, 10, 10, 14, 5 and 12, 11, 11, 13, 5"
   "``rule_channel_priority``", "AR order at the start of each job (H header, C channel, R RE), and the jobs with an RE burst waiting behind a channel burst", "HCCCCCCR..., 6 and 6 of 6", "HCCCR... or HCCCCR..., 3 and 5 of 6"
   "``rule_irq_set_wins``", "set latency, clear latency and events set in the cycle of their W1C, of 40", "ERROR 2, 2, 5 and 9, ABORT_DONE 3, 2, 6 and 10", "ERROR 2, 2, 9 and 8, ABORT_DONE 3, 2, 7 and 6"
   "``rule_irq_set_wins``", "closest W1C after a refused RING_TAIL or COMP_RD write", "3 cycles after the set", "3 cycles after the set"
   "``rule_outputs_registered``", "input changes between edges, none of which moved an output", "9,188 and 10,850", "8,234 and 6,298"
   "``rule_test_en``", "cycles after reset with the ports of both runs identical", "586 and 1,875", "457 and 589"

.. csv-table::
   :header: "test", "figure", "large, seeds 1 and 2", "small, seeds 1 and 2"

   "``rule_abort_outcome``", "first jobs completed OK, jobs completed ABORTED as expected", "6 and 9, 6 and 9", "6 and 9, 6 and 9"
   "``rule_abort_outcome``", "held jobs whose ABORTED record COMP_WR counted while their reads were outstanding (d878d55)", "none, none", "none, none"
   "``rule_abort_outcome``", "ABORT_DONE read as set with reads outstanding, read bursts accepted from the answer to an ABORT write to ABORT_DONE", "0 and 0, 0 and 0", "0 and 0, 0 and 0"
   "``rule_invalid_no_reads``", "INVALID jobs of all jobs, paced jobs, read bursts checked", "18 of 34, 4, 165 and 17 of 38, 6, 251", "22 of 38, 7, 101 and 14 of 33, 5, 121"
   "``rule_ring_tail_wrap``", "heads of the sweeps", "0, 120, 114 and 0, 60, 15, 90, 47", "0, 95, 90, 59 and 0, 120, 80, 18"
   "``rule_ring_tail_wrap``", "tail writes accepted, refused and leaving the ring full, jobs run", "13, 42, 41, 306 and 32, 65, 31, 359", "38, 66, 24, 379 and 26, 65, 42, 338"
   "``rule_quiesce_waits``", "rounds with the quiesce held when the reopen was asked for, PM_STATUS reads while it was held", "6 of 6, 1,599 and 6 of 6, 1,607", "not run"

.. csv-table:: Code coverage, ``make coverage``, ``.ci/run`` of commit 9caa482 (196 large, 143 small and 147 unit runs)
   :header: "folder", "lines", "branches"

   "``cfg``", "357 of 357, 100.0%", "170 of 170, 100.0%"
   "``common``", "137 of 137, 100.0%", "106 of 106, 100.0%"
   "``idft``", "707 of 711, 99.4%", "283 of 285, 99.3%"
   "``kb``", "807 of 838, 96.3%", "282 of 295, 95.6%"
   "``lin``", "193 of 201, 96.0%", "73 of 79, 92.4%"
   "``llr``", "245 of 269, 91.1%", "112 of 132, 84.8%"
   "``mmse``", "998 of 1,035, 96.4%", "319 of 342, 93.3%"
   "``pm``", "151 of 151, 100.0%", "88 of 88, 100.0%"
   "``qr``", "831 of 837, 99.3%", "347 of 356, 97.5%"
   "``rd``", "557 of 569, 97.9%", "265 of 274, 96.7%"
   "``white``", "835 of 871, 95.9%", "323 of 349, 92.6%"
   "``wr``", "338 of 338, 100.0%", "163 of 163, 100.0%"
   "total", "6,156 of 6,314, 97.5%", "2,531 of 2,639, 95.9%"

All 41 cover points were hit.
Failing runs write no coverage, so the known failures are not counted.

Run times
---------

``.ci/run`` runs the regular checks in a fresh clone. The times below are
wall-clock times. The 8-core runs used the whole machine, with layout runs
of other units beside them, and the 2-core and 4-core runs had the cores
pinned by ``taskset``.

.. csv-table:: ``.ci/run``
   :header: "commit", "cores", "total", "make test", "lint and elab (beside test)", "coverage", "formal", "mutants", "result"

   "9caa482", 8, "13 min 26 s", "491 s", "150 s", "1 s", "170 s", "135 s", "pass"
   "bf3308f", 8, "12 min 15 s", "400 s", "112 s", "1 s", "179 s", "151 s", "pass"
   "7032aec", 8, "11 min 3 s", "384 s", "109 s", "1 s", "150 s", "125 s", "one test failed on a testbench fault, fixed in 51b053d"
   "7030a4d", 2, "85 min 23 s", "3,796 s (465 jobs, 7,200 processor s)", "272 s", "3 s", "269 s", "1,045 s (2,042 processor s)", "pass"
   "bad7e20", 4, "33 min 53 s", "1,433 s (479 jobs, 5,304 processor s)", "203 s", "2 s", "122 s", "467 s (1,816 processor s)", "pass"

The requirement is under 30 minutes on 8 cores and within 120 minutes on 2.
Both are met on the commits measured. The 2-core run is of older RTL,
whose testbenches were still built at ``-O2``.

The coverage builds of the top-level testbench and of the ``qr`` and
``mmse`` unit benches compile their hot code at ``-O1``, because that
halves their build time and leaves their run times unchanged. A top-level build takes about 294
processor seconds in the large build and 180 in the small build (5507dad).
The ``idft``, ``white`` and arithmetic benches are built at ``-O2``.

Both ``make test`` and ``make mutants`` run as jobs of one pool:

.. csv-table::
   :header: "job", "command", "waits for"

   "``build.top_<build>``", "``dv/tb/top/build.sh <build>``", ""
   "``build.unit_<bench>``", "``dv/tb/run_unit_tests.sh --build <bench>``", ""
   "``top_<build>.<test>.<seed>``", "``dv/tb/top/run_tests.sh <build> --run <test> <seed>``", "its build"
   "``unit_<bench>.<test>.<seed>``", "``dv/tb/run_unit_tests.sh --run <bench> <test> <seed>``", "its bench"
   "``model``", "``dv/tests/model/run.sh``", ""
   "``target3``", "``python3 dv/tests/target3/run.py --processes 3``, holding three slots (fewer on fewer cores)", ""

A top-level run waits for its build and a unit run for its bench. A
mutant starts from a copy of the testbench build that ``make test`` left,
so ``make mutants`` after ``make test`` recompiles only the files that the
fault changes.
