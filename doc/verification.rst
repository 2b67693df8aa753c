Verification
============

Top-level testbench
-------------------

The top-level testbench is a C++ program built by Verilator around
``aly_top``. It drives the register port as software would, serves the
memory port from a sparse byte memory, and compares every LLR byte and
every completion record word with the reference model (``aly_model::run_job``)
or, for INVALID jobs, with the validation rules of ``interface.rst``. The
sources are in ``dv/tb/top``.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``tb_env.h``, ``tb_env.cpp``
     - clock, reset, cycle watchdog, AXI4-Lite master, AXI4 memory model
   * - ``tb_jobs.h``, ``tb_jobs.cpp``
     - job generator, memory image writer, software driver, input pacing
   * - ``tb_reg_tests.cpp``, ``tb_job_tests.cpp``, ``tb_power_tests.cpp``,
       ``tb_perf_tests.cpp``, ``tb_dfts_tests.cpp``, ``tb_spec_tests.cpp``,
       ``tb_mixed_tests.cpp``, ``tb_rule_tests.cpp``, ``tb_outcome_tests.cpp``
     - the tests
   * - ``tb_main.cpp``
     - argument parsing and the result line
   * - ``tests.txt``
     - every test with its fixed seeds and the builds it runs on
   * - ``build.sh``, ``run_tests.sh``
     - build and regression scripts

Building
~~~~~~~~

You build one binary per build. The script passes the build's parameters to
``aly_top`` and the same values to the C++ code, so the testbench knows the
BUILD register value it must read.

.. code-block:: sh

   dv/tb/top/build.sh large    # build/top/large/Valy_top
   dv/tb/top/build.sh small    # build/top/small/Valy_top

For the large build the script runs

.. code-block:: sh

   verilator --cc --exe --build -j 2 --assert -DALY_ASSERT -DALY_ACTIVITY \
     --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
     -f rtl/large.f -f rtl/checkers.f --top-module aly_top --prefix Valy_top \
     -GNUM_LAYERS=4 -GNUM_ANTENNAS=8 -GNUM_ENGINES=2 -GKBEST_MAX=16 \
     -GPRB_LIMIT=273 -GDFTS_EN=1 \
     -CFLAGS "-O2 -std=c++17 -DTB_NUM_LAYERS=4 -DTB_NUM_ANTENNAS=8 \
       -DTB_NUM_ENGINES=2 -DTB_KBEST_MAX=16 -DTB_PRB_LIMIT=273 -DTB_DFTS_EN=1 \
       -I$PWD/sw -I$PWD/dv/model -I$PWD/dv/tb/top" \
     --Mdir build/top/large -o Valy_top \
     dv/tb/top/tb_main.cpp dv/tb/top/tb_env.cpp dv/tb/top/tb_jobs.cpp \
     dv/tb/top/tb_reg_tests.cpp dv/tb/top/tb_job_tests.cpp \
     dv/tb/top/tb_perf_tests.cpp dv/tb/top/tb_power_tests.cpp \
     dv/tb/top/tb_dfts_tests.cpp dv/tb/top/tb_spec_tests.cpp \
     dv/tb/top/tb_mixed_tests.cpp dv/tb/top/tb_rule_tests.cpp \
     dv/tb/top/tb_outcome_tests.cpp dv/model/aly_model.cpp

The small build uses ``rtl/small.f`` and its own top, ``aly_top_small``,
which sets the parameters 2, 4, 1, 8, 106 and 0 itself, so the script passes
no ``-G`` options there and hands the same values to the C++ code. Setting
``ALY_TOP=aly_top`` builds the small configuration through ``aly_top`` and
``-G`` instead. ``--prefix Valy_top`` gives both tops the same C++ class. The
model sources are every file in ``dv/model`` without a ``main``. While the
model has no ``run_job``, the script links ``tb_model_missing.cpp`` instead,
whose ``run_job`` throws, so every job test that needs the model fails.

Running
~~~~~~~

``run_tests.sh`` runs every test of ``tests.txt`` that applies to the build,
once per listed seed, writes one log per run to ``build/top/<build>/logs``,
prints a line per run and ends with ``N passed, M failed``. It exits non-zero
if any run failed or the binary is missing. An optional second argument
selects tests by name.

.. code-block:: sh

   dv/tb/top/run_tests.sh large
   dv/tb/top/run_tests.sh small job_
   build/top/large/Valy_top +test=job_random +seed=3 \
     +verilator+rand+reset+2 +verilator+seed+3

``make test`` calls the script one step at a time instead: ``--list``
prints every run, ``--run TEST SEED`` runs one and leaves its result line
beside its log, and ``--summary`` prints the result lines that the runs left
and the count, without running anything. ``run_unit_tests.sh`` takes
``--list``, ``--build BENCH``, ``--run BENCH TEST SEED`` and ``--summary``
in the same way.

Every flop starts from a random value (``+verilator+rand+reset+2``), and
``rst_n`` is held low for a random number of cycles. Before that first reset
the testbench clocks the random state for four cycles with ``rst_n`` high and
ignores design assertions, because a flop whose synchronized reset starts
low, or whose clock gate starts closed, would otherwise see no reset edge in
simulation. The seed sets both the testbench's random stream and
Verilator's. A run that passes its cycle budget (``+budget=``, two million
cycles by default) fails. A design assertion that fires also fails the run.
``test_en`` is low in every test except ``rule_test_en``.

A wrong LLR byte does not stop a run. The run goes on checking records and
protocol, prints the first mismatching bytes and the whole RE around the
first one, and fails at its end with the count of mismatching jobs. Any other
failure stops the run at once.

Register port
~~~~~~~~~~~~~

The AXI4-Lite master takes its offsets and fields from ``sw/aly_regs.h``.
It inserts zero to three random idle cycles before each request, between
its AW and W, and before BREADY and RREADY. It fails a run if BVALID or
RVALID appear without a request, or if a response changes before it is
taken.

Memory model
~~~~~~~~~~~~

The memory model answers the AXI4 master with these settings, which the
tests choose per run.

.. list-table::
   :header-rows: 1

   * - setting
     - effect
   * - wait percentage
     - ARREADY, AWREADY, WREADY, RVALID and BVALID are each withheld on that
       share of cycles
   * - read latency
     - random, between a minimum and a maximum, from AR to the first beat
   * - write-response latency
     - random, from the last W beat to BVALID
   * - W stall percentage
     - extra WREADY backpressure
   * - read response
     - SLVERR or DECERR on chosen beat addresses
   * - write response
     - SLVERR or DECERR on bursts that start in chosen ranges
   * - AWREADY after WVALID
     - AWREADY is raised only in cycles in which WVALID is high, as some
       slaves do

Read data is the memory's content when the beat is presented, so a read
issued before its data is written returns stale bytes. On ``rst_n`` low
the model drops every outstanding burst and response, and keeps the memory.

The model fails a run on any of the following:

* an ID other than 0, a burst other than INCR, a size other than 32 bytes,
  more than 16 beats, an address not on a 32-byte boundary or a burst that
  crosses 4 KB;
* AxLOCK, AxPROT or AxQOS other than zero, or AxCACHE other than 0b0011;
* more than 16 read bursts or 16 write bursts outstanding;
* WVALID before the AW of its burst, or WLAST on the wrong beat;
* a VALID dropped or a payload changed before it is taken;
* RREADY low while a read burst is outstanding, or BREADY low while a
  write response is outstanding;
* a strobe outside the LLR streams and the completion ring, or an LLR byte
  strobed twice.

Jobs and the software driver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job generator draws every field of a descriptor within the build's
limits, and writes the symbol headers, RE records and channel blocks as
``interface.rst`` lays them out. Channels are random Gaussian matrices,
REs carry random constellation points plus noise at an SNR of 0 to 20 dB.
LLR_SCALE is mostly below 2.0, so that few LLRs saturate and a wrong value
shows. One job in ten is a corner case: a zero noise mantissa, two identical channel
columns, saturated samples or very high noise. Buffers start at random
32-byte offsets, some just below a 4 KB line. LLR streams are filled with
0xA5 before the job, and an unused LLR_BASE1 points at memory that must
never be written.

The driver writes descriptors through the ring window and then RING_TAIL,
polls COMP_WR, reads each record from memory, checks it and its LLR
streams, refills the slot with 0xEE, writes COMP_RD and clears DONE and
ERROR. It also checks that COMP_WR never counts a record whose B response
the memory model has not given, and that every rise of ``irq_done`` follows
a new record B response. In the abort tests a record may be ABORTED, and its
byte counts then give the prefix of each stream that is compared. Its FIELD,
reserved bits, words 5 to 7 and read-error flag must be zero, and its
write-error flag may be set only on a job whose LLR bursts the memory answers
with errors.

Two watchers are used by the tests of ``tb_spec_tests.cpp`` that run valid
jobs, and the write-order watcher also by ``job_mixed_random``. The
write-order watcher fails a run if an LLR stream is strobed out of stream
order, if an LLR burst of a job is issued after one of a later job of the
same mode, if a W beat of one symbol of a job follows a beat of another job
or symbol of the same codeword index that came after the symbol's earlier
beats, if a record is written anywhere but the next slot, or if a record's
AW is issued before every one of its job's LLR bursts has had its B
response and, outside an abort, before every byte of its job's streams has
been strobed. The symbol of a beat is that of its first strobed byte, so
the second write of a beat that a symbol ends in part-way belongs to the
next symbol. The read-order watcher fails
a run if a job reads its RE records, or its headers and channel blocks, out
of symbol order, or reads a symbol's channel block before its header. A
channel block reused through CH_STRIDE 0 must only follow the first header.
The RE records and the header of one symbol may be read in either order,
and a later symbol's header and channel block may be read while RE records
of an earlier one are still being read, because channel reads take
priority.

Paced jobs have their headers and channel blocks written at once and their
RE records written at air time. The driver adds the records that have
arrived to INPUT_CREDIT, and the memory model fails a run that reads an RE
beat before all its records have credit.

Measurements
~~~~~~~~~~~~

The ``perf_`` tests print a ``RESULT`` line and then fail if the figure
misses its requirement, after every LLR byte and record has been checked, so
a run that is both slow and wrong reports its mismatches too. A missed
target is listed as a known failure, and its limit is never changed to suit
a result.

.. list-table::
   :header-rows: 1

   * - test
     - job and conditions
     - figure
   * - ``perf_target1_k8``
     - 273 PRB, 12 symbols, 4 layers, 256-QAM, K = 8, ENGINE_MODE one engine,
       20% wait states, G from the seed (0 to 3 give G = 2, 4, 6, 12)
     - cycles from the ENABLE write to the record's B response, against
       166,500
   * - ``perf_target1_k16``
     - as above with K = 16 and ENGINE_MODE all engines
     - as above
   * - ``perf_target2``
     - two paced slots back to back, both engines, K = 8, 10% wait states;
       an even seed runs 4 layers of 256-QAM at G = 2, an odd seed 3 layers
       of 64-QAM at G = 12, whose symbols end mid-beat
     - per symbol, cycles from the air arrival of its last RE to the B
       response of its last LLR byte, against 3,000
   * - ``perf_target2_dfts``
     - as ``perf_target2`` in DFT-spread mode; an even seed runs LTE-A 4 x
       1,200 at 64-QAM, an odd seed NR 1 x 3,240 at 256-QAM
     - as above, against 20,000
   * - ``perf_target1_k16_auto``
     - as ``perf_target1_k16`` with ENGINE_MODE 0 (load-driven) and the reset
       thresholds
     - as ``perf_target1_k8``
   * - ``perf_target4``
     - four paced slots of the one-third load of ``units/aly_pm.rst``: 12
       data symbols, 4 layers, 256-QAM, K = 8, ENGINE_MODE 0, GATE_EN set,
       PM_IDLE 16, 10% wait states. Seeds 0 and 1 run CP-OFDM at 91 PRB,
       seeds 2 and 3 DFT-spread at 90 PRB; an even seed runs G = 2, an odd
       seed G = 12
     - per counted unit, enable_bits / (FLOP_BITS · cycles), against 40%
   * - ``power_one_third`` (small build)
     - one paced CP-OFDM slot at one third of the build's PRB limit (35 PRB
       in the small build), every layer, 256-QAM, K = 8, 12 data symbols,
       ENGINE_MODE 0, GATE_EN set, PM_IDLE 16, 10% wait states; an even
       seed runs G = 2, an odd seed G = 12
     - the LLRs against the model. It measures no target and gives the
       activity of ``make power`` (``implementation.rst``)

Air time is 11,893 cycles per NR symbol and 23,786 per LTE-A symbol, with 14
symbols per slot or subframe. Symbols 2 and 11 (NR) or 3 and 10 (LTE-A) are
left empty for DMRS, and the REs of a symbol arrive evenly over it. A paced
run fails if any RE beat is accepted more than 128 beats (the RE staging
buffer of ``aly_rd``) after its own arrival.

In ``perf_target4`` every record of data symbol s of a slot arrives and is
credited at cycle 11,893 · s after the slot starts, and the slots follow
each other every 14 symbol periods. The cycle count runs from the release of
reset to the end of the fourth slot, so it includes about 300 cycles of
register setup before the first slot. The bound checkers of the engines,
``aly_qr`` and ``aly_idft`` report their counts through
``aly_activity_report`` (DPI-C) from their ``final`` blocks, which the
testbench runs once at the end of the test. ``build.sh`` defines
``ALY_ACTIVITY`` for this. The engines count as one unit, their enable bits
and flop bits summed. A unit that never reports counts as not measured, and
the test then fails with that reason, as it does when any unit is above
40%. A report of no flop bits also counts as not measured, and so does a
report of no enable bits from a unit that was given work (the engines and
``aly_qr`` on every seed, ``aly_idft`` on the DFT-spread seeds), because a
counter that never counts would meet any limit. ``aly_idft`` is not held to
this on the CP-OFDM seeds, where it reported 22 enable bits in seed 0. The CP-OFDM seeds leave ``aly_idft`` idle, so its figure there is
near zero. The DFT-spread seeds load it with four slots of 4 × 1,080.

The target 4 figures below were measured with ``dv/tb/top/run_tests.sh
large perf_target4``. Each run counts about 666,250 cycles and checks every
LLR byte of its four slots against the model (1,677,312 bytes in CP-OFDM,
1,658,880 in DFT-spread). At one-third load the credited load (4 · 1,092 or
4 · 1,080 per symbol) stays below the reset HIGH threshold, so ENGINE_MODE 0
feeds one engine and the other stays gated. All four runs pass.

.. list-table::
   :header-rows: 1

   * - unit
     - FLOP_BITS
     - seed 0 (CP-OFDM, G = 2)
     - seed 1 (CP-OFDM, G = 12)
     - seed 2 (DFT-spread, G = 2)
     - seed 3 (DFT-spread, G = 12)
     - limit
   * - K-best engines together
     - 267,288
     - 3.8%
     - 3.8%
     - 3.8%
     - 3.8%
     - 40%
   * - ``aly_qr``
     - 42,164
     - 8.9%
     - 2.2%
     - 0.9%
     - 0.9%
     - 40%
   * - ``aly_idft``
     - 12,072
     - 0.0%
     - 0.0%
     - 27.0%
     - 27.0%
     - 40%

``+wait=PERCENT`` replaces a measurement's wait states. It shows that the
staging check can fail: at G = 2 the read port needs 0.826 beats per cycle,
so ``perf_target2`` with an even seed and ``+wait=45`` falls behind air rate
and stops once an RE beat lags its arrival by more than 128 beats.

Required events
~~~~~~~~~~~~~~~

A check that only acts on an event passes when the event never comes, so
the tests below count their event and fail if it did not happen at least
once.

.. list-table::
   :header-rows: 1

   * - test
     - event required
   * - ``reg_same_cycle``, ``reg_same_cycle_effects``
     - a read accepted in the cycle its write is taken
   * - ``job_read_error``, ``job_write_error``
     - a READ_ERROR or WRITE_ERROR record
   * - ``job_abort``, ``job_abort_dfts``, ``job_abort_busy``, ``dfts_abort``,
       ``dfts_abort_busy``
     - an ABORTED record
   * - ``job_abort_errors``
     - ABORTED records after a read error and after a write error
   * - ``job_start_rate``
     - RING_HEAD seen moving between reads
   * - ``job_mixed_random``
     - the write beats that an abort round waits for, within 400,000 cycles
   * - ``pm_quiesce``
     - QUIESCE read high during each quiesce of a busy engine
   * - ``pm_load``
     - a checked record of a K = 8, a linear, a one-layer and a paced job
   * - ``perf_target4``
     - flop bits from every counted unit, and enable bits from every unit
       that was given work

A copy of the testbench with one expectation changed per check was built
and run with seed 1 (seed 0 for ``perf_target4``), on the small build
except where the table names the large one, to show that the new checks
can fail. Each run failed at the changed check.

.. list-table::
   :header-rows: 1

   * - test
     - expectation changed in the copy
     - failure
   * - ``reg_same_cycle``
     - meetings counted one cycle late
     - no read was accepted in the cycle its write was taken
   * - ``job_abort_busy``
     - the ABORTED flag not allowed in an ABORTED record
     - the first ABORTED record (word 4 0x400)
   * - ``job_read_error``
     - the memory answers every beat OKAY
     - no READ_ERROR record among 8 jobs with 7 error beats
   * - ``job_write_error``
     - no LLR stream given error responses
     - no WRITE_ERROR record
   * - ``job_light_load``
     - every gate expected open in the idle gap
     - PM_STATUS 0x00010000 (every gate closed) 339 cycles after job 0
   * - ``job_start_rate``
     - 7 jobs expected to start
     - 8 jobs started
   * - ``rule_test_en``
     - 3 idle reads with every gate closed expected with ``test_en`` low
     - a gate did not close with ``test_en`` low (all 4 reads had them
       closed)
   * - ``job_random``
     - a held W beat expected with bit 0 of WDATA flipped
     - WDATA changed before WREADY, at cycle 644
   * - ``job_mixed_random``
     - 1,000,000 more write beats awaited
     - round 2 ended its wait after 400,000 cycles with 658 write beats
   * - ``job_reset_traffic``
     - write regions closed as soon as the traffic is queued, before the
       reset
     - a write strobe of the old traffic outside the open regions
   * - ``job_abort``
     - every job left to finish before each abort
     - no job ended ABORTED
   * - ``pm_load``
     - a K = 16 job required as well
     - no job of that kind was checked
   * - ``pm_quiesce`` (large build)
     - QUIESCE expected never to be read high in a busy quiesce
     - the first busy quiesce, which took 522 cycles
   * - ``perf_target4`` (large build)
     - the enable count of ``aly_qr`` replaced by zero, as from a counter
       that never counts
     - target 4 not measured, ``aly_qr`` reported 0 enable bits over 42,164
       flop bits, where the unchanged test passes at 8.9%

Unit testbenches
----------------

The reciprocal square root and reciprocal blocks, ``aly_qr``, the
``aly_kb`` engine, ``aly_idft`` and ``aly_white`` have testbenches of their own. Each is a C++ program built
by Verilator around a small SystemVerilog top that instantiates the unit and
turns its packed stream items into plain ports. The tops default to the large
build's parameters. The tops of ``aly_qr``, the ``aly_kb`` engine and
``aly_mmse`` also take the small build's values, which the script passes as
``-G`` options, with the same values given to the C++ code as ``TB_``
macros:

.. list-table::
   :header-rows: 1

   * - build directory
     - parameters
   * - ``build/unit/qr_small``
     - ``NUM_LAYERS`` 2, ``NUM_ANTENNAS`` 4
   * - ``build/unit/kb_small``
     - ``NUM_LAYERS`` 2, ``KBEST_MAX`` 8
   * - ``build/unit/mmse_small``
     - ``NUM_LAYERS`` 2, ``NUM_ANTENNAS`` 4, ``DFTS_EN`` 0

``aly_idft`` and ``aly_white`` are not part of the small build, so they run
the large build's parameters only. Assertions are on (``--assert
-DALY_ASSERT``), with the unit's checker and bind files,
``aly_common_bind.sv`` and the common checkers compiled in.
The RTL of a unit is every file of its directory in ``rtl/large.f``, with
``rtl/pkg/aly_pkg.sv``, the common wrappers and any other file that the
unit's own list (``rtl/<unit>.f``) adds, such as the arithmetic blocks that
``aly_white`` takes from ``rtl/qr``.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/arith/tb_unit.h``
     - clock, reset, seed, cycle watchdog and check counting, shared by the
       unit testbenches
   * - ``dv/tb/arith/tb_arith_top.sv``, ``tb_arith.cpp``
     - ``aly_rsqrt`` and ``aly_recip`` side by side
   * - ``dv/tb/qr/tb_qr_top.sv``, ``tb_qr.cpp``
     - ``aly_qr`` with chan and re drivers, a context table and the rot
       checker
   * - ``dv/tb/qr/check_qr.py``
     - accuracy and ordering checks of the dumped decompositions against
       NumPy
   * - ``dv/tb/kb/tb_kb_top.sv``, ``tb_kb.cpp``
     - one ``aly_kb`` engine with a vector driver and the list checker
   * - ``dv/tb/idft/tb_idft_top.sv``, ``tb_idft.cpp``
     - ``aly_idft`` with an eq driver, a context table and the time-sample
       checker, described under `aly_idft`_
   * - ``dv/tb/white/tb_white_top.sv``, ``tb_white.cpp``
     - ``aly_white`` with ginv and time drivers, a context table and checkers
       of its three outputs, described under `aly_white`_
   * - ``dv/tb/white/check_white.py``
     - the whitening arithmetic of ``numerics.rst`` in Python integers,
       checked against the dumped port values
   * - ``dv/tb/run_unit_tests.sh``
     - builds the testbenches, runs every test on its fixed seeds

Running
~~~~~~~

You run the whole suite, or the tests whose name matches a pattern, with

.. code-block:: sh

   dv/tb/run_unit_tests.sh
   dv/tb/run_unit_tests.sh qr_abort
   build/unit/qr/Vtb_qr +test=qr_random +seed=2 +dump=groups.json \
     +verilator+rand+reset+2 +verilator+seed+2

The script builds each testbench into ``build/unit/<unit>`` with
``ALY_BUILD_JOBS`` compile jobs (2 by default), runs every test once per
seed of the list at its top, writes a log
per run to ``build/unit/logs`` (``small_<test>_<seed>.log`` for a small
build), prints the ``RESULT`` lines of each run and ends with ``N passed, M failed``. It exits non-zero on any failure, and a
build that fails, a missing binary, a crash or a time-out counts as a
failure of every run it affects. After each ``aly_qr`` run it checks the
dump with ``check_qr.py``, and after each ``aly_white`` run with
``check_white.py``, whose failure fails the run. A clean build takes
about five minutes, most of it for the engine, and the runs less than a
minute. The two small builds of ``aly_qr`` and ``aly_kb`` add about two
minutes: their clean builds and runs took 132 s with ``-j 2`` on 8 cores
shared with other jobs (load average about 17), of which 13 s were runs.

Every flop starts from a random value, and the seed sets both the
testbench's random stream (mixed with the test name) and Verilator's. A run
fails when an assertion fires, when it passes its cycle budget (``+budget=``),
when no transfer happens on any port for 20,000 cycles, when an output item
changes or drops its valid before it is taken, or when it made no check.

Expected values
~~~~~~~~~~~~~~~

Expected values come from the reference model in ``dv/model``, from NumPy
or from rules of the specification written into the testbench, never from
the design.

.. list-table::
   :header-rows: 1

   * - unit
     - compared bit for bit with
     - independent checks
   * - ``aly_rsqrt``, ``aly_recip``
     - ``rsqrt_bits`` and ``recip_bits``
     - the latency of 5 and 4 cycles, one input per cycle, the mantissa
       ranges of ``units/aly_qr.rst`` and a relative error below 2^−13
   * - ``aly_qr``
     - ``qr_decompose`` and ``qr_rotate`` for every rot item, with header
       and subcarrier passed through, zero payload for pass-through items
       and markers, zero lanes beyond the layer count
     - NumPy: R's diagonal at least 1, the column-norm ordering rule, and the
       bounds of the accuracy table in ``units/aly_qr.rst`` for R,
       R^H R − A^H A, the rotated REs and 1/R_kk
   * - ``aly_kb``
     - ``kbest_search`` on ``KbLevels``: validity, distance and symbols of
       all 17 entries, and ctx
     - a brute-force enumeration in the testbench gives the K smallest
       children at every level, which are compared with the model's survivors
       at every level and with the engine's final list, seed entry and zero
       fields included; key order of the list; the seed entry of every
       list against its vector's seed (``a_seed_entry``); ``busy`` while a
       vector is held; ready low while ``gate_open`` is low; acceptance on
       the first edge after reset

The enumeration expands every child of every parent, ranks the children of
a parent by the magnitude of e with ties to the smaller point, and sorts
all of them by distance, parent rank and child rank. It computes residuals
and distances from the arithmetic section of ``units/aly_kb.rst`` itself,
so it does not depend on the model's level code. The engine shows only its
final list, so the level-by-level comparison runs between the enumeration
and the model, and only the last level is compared with the RTL.

The NumPy check builds A = [H̃; I] from the dumped channel, puts its
columns in the order ``perm`` that the port gave, and compares R and Q1^H ỹ
with ``numpy.linalg.qr`` after turning R's diagonal real and positive.
Entry errors are complex magnitudes. The largest error of each kind is
printed as a fraction of its bound.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - seeds
     - seeds, small build
   * - ``arith_table``
     - every table index of both blocks at every shift that reaches it, at
       both bucket edges and one value inside, one input per cycle
     - 1 2
     -
   * - ``arith_random``
     - 20,000 random inputs per block, uniform and log-uniform, powers of two
       and four and their neighbours, zero and full scale, with 30% gaps
     - 1 2 3
     -
   * - ``arith_reset``
     - 20 resets with both pipelines full; nothing from before a reset may
       come out after it
     - 1 2
     -
   * - ``qr_random``
     - 14 jobs of 2 to 4 layers, every G, 1 or 2 symbols, 1 to 3 PRBs, SNR of
       0 to 40 dB, 30% input gaps and output backpressure, contexts reused
     - 1 2 3
     - 1 2
   * - ``qr_identical``
     - two identical channel columns in every group
     - 1 2
     - 1
   * - ``qr_saturated``
     - every channel and RE component at ±(2^17 − 1), as zero noise variance
       gives after normalization
     - 1 2
     - 1
   * - ``qr_linear``
     - linear and single-layer jobs between K-best jobs, then a linear job
       with no gaps whose pass-through rate must be one item per cycle
     - 1 2
     - 1
   * - ``qr_layers``
     - jobs of 2 and 3 layers only
     - 1 2
     -
   * - ``qr_abort``
     - every other job aborted: its chan stream stops after a random number
       of groups, possibly part-way through a group, and its re stream after a
       random number of REs, each followed by an ABORTED marker
     - 1 2 3 4 5
     - 1 2
   * - ``qr_dfts``
     - DFT-spread jobs with one channel group per symbol, of 12, 324 and
       3,240 samples and of random sizes among the 53, with a random
       ``gran`` field, linear, single-layer and CP-OFDM jobs between them,
       30% input gaps and 40% backpressure, then a 4-layer job of 1,200
       samples with no gaps whose rate must be one sample per 2 cycles
     - 1 2 3
     -
   * - ``qr_dfts_abort``
     - every other DFT-spread job aborted in the middle of a symbol whose
       group has arrived, with later groups and part of a group left for the
       marker to drop
     - 1 2 3 4
     -
   * - ``qr_throughput``
     - one job of the largest layer count at G = 2 with 300 groups, both
       inputs always valid, the output always ready
     - 1
     - 1
   * - ``qr_reset``
     - three resets in mid-traffic with every ready and ``qr_disp_valid``
       checked low during reset and until the first edge after it, then new
       jobs on the same contexts
     - 1 2
     - 1
   * - ``qr_abort_cut``
     - jobs whose chan stream stops within a group while their REs run on
       into that group and past it, with K-best, linear and single-layer
       jobs, so cut REs are dropped with and without a decomposition
     - 1 2 3 4
     - 1 2
   * - ``qr_gate``
     - three rounds of 10 jobs of 1 to 4 layers (1 or 2 in the small build),
       linear and aborted jobs among them, behind a clock gate that the
       testbench keeps by the rules of ``units/aly_pm.rst``, with PM_IDLE 1
       in the first round and 2 to 16 after. Both streams pause at the end
       of 80% of the jobs and at 20% of the group boundaries of whole
       CP-OFDM jobs, and half of the latter stop after the first 1 to L − 1
       columns of the next group. Two pauses in five close the gate on the
       first idle cycle, keep it closed for 1 to 30 cycles and reopen it,
       feeding only after a cycle with the registered open state high, as
       for a unit that is not fed. The
       others leave it to the idle rule, and a valid offered while the gate
       is closed opens it
     - 1 2
     - 1 2
   * - ``kb_random``
     - 240 vectors from random channels through the model's QR, 2 to 4
       layers, random K, mixed modulations per position, SNR of 0 to 40 dB,
       half seeded, 30% gaps and backpressure
     - 1 2 3
     - 1 2
   * - ``kb_modulation``
     - 16 vectors of the build's largest layer count for every modulation
       at every K, seeded and unseeded in turn; every case must occur
     - 1 2
     - 1 2
   * - ``kb_corner``
     - QPSK at the largest K (levels with fewer children than K), 40 dB
       vectors whose survivors all share a bit, 256-QAM at 30 dB where one
       parent gives both survivors of a pair, and full-scale inputs; each
       case must occur at least once
     - 1 2
     - 1
   * - ``kb_tie``
     - rotated components exactly on a midpoint between two points, with
       R_ii = 64 and no or integer interference, so residual and distance ties
       are everywhere
     - 1 2
     - 1
   * - ``kb_mixed``
     - 240 vectors of different K, 1 to 4 layers and modulations back to
       back, with no or few gaps, and ``gate_open`` low on 10% of cycles
     - 1 2 3
     - 1
   * - ``kb_throughput``
     - 400 vectors of the largest layer count per K with no gaps and no
       backpressure
     - 1
     - 1
   * - ``kb_reset``
     - three resets in mid-traffic with ``kb_coll_valid`` and ``busy`` checked
       low during reset, then a clean run
     - 1 2
     - 1
   * - ``kb_gated``
     - 80 vectors of 1 to 4 layers, one at a time with gaps of 20 to 200
       cycles, behind a clock gate that the testbench runs by the gate rule
       of ``units/aly_pm.rst`` with PM_IDLE of 1 to 4: the engine sees no
       clock edge while the gate is closed, so a ``busy`` that drops while
       one level holds the only vector closes the gate under it. Checks
       ``busy`` and an open gate while a vector is held, and that the gate
       closed between the vectors
     - 1 2
     - 1

In ``qr_gate`` the unit sees a clock edge only after a cycle in which its
gate was open. Every rot item is compared with the model as in the other
tests, so an item lost, repeated or changed across a close fails the run.
While the gate is closed, both input readies, ``qr_disp_valid`` and ``busy``
must be low. In every ``qr_`` test ``busy`` must be high while an RE, a
complete group or a channel marker of a K-best job is in the unit, and in
``qr_gate`` also while the first columns of a group are. At a pause between
groups or jobs ``busy`` must fall within 40 cycles of the last item leaving,
and over the three rounds the gate must close at least once within a job.
A pause within a group must therefore keep the gate open.

The small builds cap every job and vector at 2 layers and K at 8. The
``aly_qr`` testbench then drives random samples on antenna lanes 4 to 7,
which the unit must ignore, and the model and ``check_qr.py`` work with 4
antennas. The ``aly_kb`` testbench draws its vectors from channels of 4
antennas.

Measurements
~~~~~~~~~~~~

Rates are timed over the middle of a long run, from the cycles on which
items are taken, and a test fails if a rate is slower than the
specification states.

.. list-table::
   :header-rows: 1

   * - figure
     - test
     - limit
     - measured
   * - ``aly_qr`` decomposition interval at G = 2, 4 layers
     - ``qr_throughput``
     - 6 cycles
     - 6.000 cycles, with one rot item every 3.000 cycles
   * - ``aly_qr`` decomposition interval at G = 2, 2 layers, small build
     - ``qr_throughput``
     - 6 cycles
     - 6.000 cycles, with one rot item every 3.000 cycles
   * - ``aly_qr`` pass-through items of a linear job, both builds
     - ``qr_linear``
     - 1 cycle
     - 1.000 cycle
   * - ``aly_kb`` 4-layer vectors at K = 4, 8, 16
     - ``kb_throughput``
     - 2, 4 and 8 cycles
     - 2.000, 4.000 and 8.000 cycles
   * - ``aly_kb`` 2-layer vectors at K = 4, 8, small build
     - ``kb_throughput``
     - 2 and 4 cycles
     - 2.000 and 4.000 cycles
   * - largest relative error of ``aly_rsqrt`` and ``aly_recip``
     - ``arith_table``, ``arith_random``
     - 2^−13
     - 2^−13.42 and 2^−13.89
   * - ``aly_idft`` symbols back to back at 4 × 1,200 and 1 × 3,240
     - ``idft_cycles``
     - 6,040 and 6,136 cycles (``units/aly_idft.rst``)
     - 6,040 and 6,136 cycles, every size as stated
   * - ``aly_white`` samples of a whitening job and of a linear job
     - ``white_rate``
     - 2 and 1 cycles
     - 2.00 and 1.00 cycles
   * - largest error of the ``aly_idft`` output against the exact transform
     - every ``idft_`` test
     - 2^−9
     - 2^−9.72 (2,400 points)

``aly_qr`` runs with ``gate_open`` held high in every test except
``qr_gate``, and no ``qr_`` test drives INVALID markers. The small runs of
``aly_qr`` drive no DFT-spread jobs, because the small build has no
DFT-spread path.

aly_idft
~~~~~~~~

``dv/tb/idft/tb_idft_top.sv`` instantiates ``aly_idft`` with
``NUM_LAYERS`` = 4 and fills ``cfg_all_job`` from two ports per context,
``layers`` and ``num_prb``, with ``mode_dfts`` set. ``tb_idft.cpp`` drives
the eq stream and checks the time-sample stream. It is built with
``aly_idft_checker.sv`` and ``aly_idft_bind.sv`` and runs like the other
unit testbenches:

.. code-block:: sh

   dv/tb/run_unit_tests.sh idft_
   build/unit/idft/Vtb_idft +test=idft_abort +seed=3 \
     +verilator+rand+reset+2 +verilator+seed+3

Each test runs one or more batches of jobs. A job has one context, one size
M = 12 · NUM_PRB, 1 to 4 layers with layers · M at most 4,800, and its
symbols with consecutive symbol numbers, followed by its marker. Layer data
are drawn per layer and symbol from these kinds.

.. list-table::
   :header-rows: 1

   * - kind
     - every subcarrier of the layer (``eq_t`` integers)
   * - uniform
     - re and im uniform in ±(2^17 − 1)
   * - gauss
     - Gaussian with standard deviation (2^17 − 1)/4, clipped
   * - qam
     - 16 levels per component, ±1,260 to ±18,900
   * - saturated
     - every component at +(2^17 − 1) or −(2^17 − 1)
   * - impulse
     - 65,536 − 32,768j on subcarrier 0, zero elsewhere
   * - tone
     - (2^17 − 1) − 43,690j on one random subcarrier, zero elsewhere
   * - zero
     - zero

Every output item is compared field by field with ``idft_layer<int64_t>``
of the model: the header of the symbol's first input item, with
``symbol_first`` on t = 0 and ``symbol_last`` on t = M − 1, ``sample`` = t,
the mantissas and exponent of every layer of the job, and zero mantissas
and exponents beyond its layers. A marker is compared by its header. When
a symbol has left, the mantissas and exponents that the port gave are
scaled by 2^E and compared with a direct sum of the exact transform in
double precision. The normalized error of every layer that is not all zero
must be at most 2^−9. ``bias``, ``gain`` and the ``x_eq`` lanes beyond the
job's layers carry new random values with every item and on idle cycles,
held while an item waits, because they must not reach the output.

The testbench keeps the expected output order, which is every symbol and
marker in input order. As ``units/aly_idft.rst`` defines it, a symbol has
started to drain once its t = 0 item has been presented with
``idft_white_valid`` high, taken or not, and it must then drain to its end.
On the cycle an ABORTED marker is accepted, every symbol of its context
that has not started to drain is removed from the expected order. A marker
of any other status removes only an incomplete symbol. An item that is not
the next one of the expected order fails the run.

A run also fails when ``mmse_idft_ready`` is high while ``gate_open`` is
low, when ``busy`` is low while an accepted marker or an accepted symbol
that is neither dropped nor finished has not left, when ``busy`` is still
high 40 cycles after the last item, or when ``idft_white_valid`` is high
during a reset, on the cycle after it, or in the 64 cycles that follow a
reset in mid-traffic, after which ``busy`` must be low. The no-transfer
limit of this testbench is 200,000 cycles, because a large symbol can spend
many cycles in the transform with no port moving, and the cycle budget is 40
million.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - seeds
   * - ``idft_sizes``
     - every one of the 53 sizes once, in random order, with random layers
       and uniform, gauss or qam data, 20% input gaps and 20% output
       backpressure
     - 1 2 3
   * - ``idft_corners``
     - 12 sizes from 12 to 3,240 at the largest layer count, with all
       layers saturated, uniform beside saturated, and impulse, tone,
       saturated and zero layers mixed; each kind must be checked at least
       once
     - 1 2
   * - ``idft_mixed``
     - a 1-PRB symbol pair beside a 270-PRB pair in both orders with no
       gaps and no backpressure, then 16 jobs of random sizes and 1 to 3
       symbols back to back
     - 1 2
   * - ``idft_abort``
     - 24 jobs, every other one aborted: after its last whole symbol, part
       way through a symbol (mid-fill) or right after a whole symbol
       (mid-transform); every third aborted job holds its marker until its
       last whole symbol has started to drain, which must then drain to
       its end; the other jobs end with OK or READ_ERROR markers, or are
       INVALID jobs with a field code and no symbols; at least one symbol
       must be dropped and one must drain past an abort; then 16 aborted
       two-symbol jobs of the 16 smallest sizes under 80% backpressure,
       each marker held until the first symbol has 0 to 8 items left, so the
       abort meets the drain as it moves to the second symbol
     - 1 2 3 4 81 88
   * - ``idft_gate``
     - ``gate_open`` low for 1 to 30 cycles after every last item of a
       symbol, then low on 10% of all cycles
     - 1 2
   * - ``idft_reset``
     - three resets, the first and third 1 to 40 cycles after a symbol's
       last item is accepted (in the transform), the second 1 to 12 cycles
       after a symbol starts to drain, with one job of 3,240 in each round;
       each is followed by new jobs without a further reset, and six jobs
       that must run clean come last
     - 1 2
   * - ``idft_cycles``
     - every size at the largest layer count, first one symbol alone and
       then ten back to back, with no gaps and no backpressure
     - 1

Seeds 81 and 88 of ``idft_abort`` take an ABORTED marker at the hand-over
between two symbols of one job, on the cycle the drain takes the second
symbol's bank. They found a fault in which the unit drained that symbol
instead of dropping it. With the marker held on the drain's start cycle,
``idft_abort`` passes seeds 1 to 4, 81 and 88, and a sweep of seeds 5 to 100
passed as well.

The ``idft_`` tests print the largest error per size that they saw at the
port, and ``idft_cycles`` prints the cycle counts of every size. The table
gives both. The cycle counts were measured by
``dv/tb/run_unit_tests.sh idft_cycles`` (seed 1), with no input gaps and the
output always ready. The first two counts run from the edge that takes
subcarrier 0, or subcarrier M − 1, to the edge that takes sample M − 1 of a
symbol sent alone. The interval is the mean spacing of the last outputs of
symbols 4 to 10 of ten sent back to back, and the input side then runs at
the same interval. P · L · M / 4 is the count at 4 points per cycle per
pass, the rate of the requirements for ``aly_idft``. The error column is the
largest normalized error of z · 2^(E − 14) from the port against the exact
transform, over every ``idft_`` test on its fixed seeds, measured by
``dv/tb/run_unit_tests.sh idft_``.

``idft_cycles`` computes the counts that ``units/aly_idft.rst`` states from
the radix plan: the transform time T (the issue time C plus the overhead of
one layer or of several layers, and the stated 58 cycles for 12 × 4, where
segments wait for their layer), T + M + 4 from the last input to the last
output, and an interval of the larger of T and (2M + T + 3)/2, the bank
cycle of fill, transform and drain shared by two banks. A size fails if any
measured count is above its stated one. Every one of the 53 sizes measured
exactly the stated counts.

.. list-table::
   :header-rows: 1

   * - M
     - layers L
     - passes P
     - first input to last output
     - last input to last output
     - interval back to back
     - P · L · M / 4
     - largest error at the port
   * - 12
     - 4
     - 2
     - 85
     - 74
     - 58
     - 24
     - 2^−11.33
   * - 24
     - 4
     - 3
     - 162
     - 139
     - 111
     - 72
     - 2^−10.83
   * - 36
     - 4
     - 3
     - 225
     - 190
     - 150
     - 108
     - 2^−10.77
   * - 48
     - 4
     - 3
     - 273
     - 226
     - 174
     - 144
     - 2^−10.84
   * - 60
     - 4
     - 3
     - 339
     - 280
     - 216
     - 180
     - 2^−10.61
   * - 72
     - 4
     - 4
     - 478
     - 407
     - 331
     - 288
     - 2^−10.48
   * - 96
     - 4
     - 4
     - 614
     - 519
     - 419
     - 384
     - 2^−10.54
   * - 108
     - 4
     - 4
     - 689
     - 582
     - 470
     - 432
     - 2^−10.70
   * - 120
     - 4
     - 4
     - 768
     - 649
     - 525
     - 480
     - 2^−10.68
   * - 144
     - 4
     - 4
     - 901
     - 758
     - 610
     - 576
     - 2^−10.62
   * - 180
     - 4
     - 4
     - 1,131
     - 952
     - 768
     - 720
     - 2^−10.24
   * - 192
     - 4
     - 4
     - 1,189
     - 998
     - 802
     - 768
     - 2^−10.58
   * - 216
     - 4
     - 5
     - 1,562
     - 1,347
     - 1,127
     - 1,080
     - 2^−10.49
   * - 240
     - 4
     - 4
     - 1,479
     - 1,240
     - 996
     - 960
     - 2^−10.64
   * - 288
     - 4
     - 5
     - 2,058
     - 1,771
     - 1,479
     - 1,440
     - 2^−10.41
   * - 300
     - 4
     - 4
     - 1,843
     - 1,544
     - 1,240
     - 1,200
     - 2^−10.32
   * - 324
     - 4
     - 5
     - 2,321
     - 1,998
     - 1,670
     - 1,620
     - 2^−10.48
   * - 360
     - 4
     - 5
     - 2,572
     - 2,213
     - 1,849
     - 1,800
     - 2^−10.46
   * - 384
     - 4
     - 5
     - 2,730
     - 2,347
     - 1,959
     - 1,920
     - 2^−10.60
   * - 432
     - 4
     - 5
     - 3,065
     - 2,634
     - 2,198
     - 2,160
     - 2^−10.38
   * - 480
     - 4
     - 5
     - 3,404
     - 2,925
     - 2,441
     - 2,400
     - 2^−10.59
   * - 540
     - 4
     - 5
     - 3,827
     - 3,288
     - 2,744
     - 2,700
     - 2^−10.28
   * - 576
     - 4
     - 5
     - 4,073
     - 3,498
     - 2,918
     - 2,880
     - 2^−10.42
   * - 600
     - 4
     - 5
     - 4,252
     - 3,653
     - 3,049
     - 3,000
     - 2^−10.38
   * - 648
     - 4
     - 6
     - 5,238
     - 4,591
     - 3,939
     - 3,888
     - 2^−10.38
   * - 720
     - 4
     - 5
     - 5,083
     - 4,364
     - 3,640
     - 3,600
     - 2^−10.43
   * - 768
     - 4
     - 5
     - 5,417
     - 4,650
     - 3,878
     - 3,840
     - 2^−10.62
   * - 864
     - 4
     - 6
     - 6,958
     - 6,095
     - 5,227
     - 5,184
     - 2^−10.33
   * - 900
     - 4
     - 5
     - 6,355
     - 5,456
     - 4,552
     - 4,500
     - 2^−10.29
   * - 960
     - 4
     - 5
     - 6,763
     - 5,804
     - 4,840
     - 4,800
     - 2^−10.45
   * - 972
     - 4
     - 6
     - 7,825
     - 6,854
     - 5,878
     - 5,832
     - 2^−10.29
   * - 1,080
     - 4
     - 6
     - 8,696
     - 7,617
     - 6,533
     - 6,480
     - 2^−10.28
   * - 1,152
     - 4
     - 6
     - 9,262
     - 8,111
     - 6,955
     - 6,912
     - 2^−10.13
   * - 1,200
     - 4
     - 5
     - 8,443
     - 7,244
     - 6,040
     - 6,000
     - 2^−10.02
   * - 1,296
     - 3
     - 6
     - 8,463
     - 7,168
     - 5,868
     - 5,832
     - 2^−10.33
   * - 1,440
     - 3
     - 6
     - 9,402
     - 7,963
     - 6,519
     - 6,480
     - 2^−10.31
   * - 1,500
     - 3
     - 5
     - 8,666
     - 7,167
     - 5,663
     - 5,625
     - 2^−10.29
   * - 1,536
     - 3
     - 6
     - 10,024
     - 8,489
     - 6,949
     - 6,912
     - 2^−10.25
   * - 1,620
     - 2
     - 6
     - 8,141
     - 6,522
     - 4,898
     - 4,860
     - 2^−10.24
   * - 1,728
     - 2
     - 6
     - 8,673
     - 6,946
     - 5,214
     - 5,184
     - 2^−10.34
   * - 1,800
     - 2
     - 6
     - 9,040
     - 7,241
     - 5,437
     - 5,400
     - 2^−10.25
   * - 1,920
     - 2
     - 6
     - 9,636
     - 7,717
     - 5,793
     - 5,760
     - 2^−10.38
   * - 1,944
     - 2
     - 7
     - 10,732
     - 8,789
     - 6,841
     - 6,804
     - 2^−10.24
   * - 2,160
     - 2
     - 6
     - 10,835
     - 8,676
     - 6,512
     - 6,480
     - 2^−10.27
   * - 2,304
     - 2
     - 6
     - 11,553
     - 9,250
     - 6,942
     - 6,912
     - 2^−10.20
   * - 2,400
     - 2
     - 6
     - 12,036
     - 9,637
     - 7,233
     - 7,200
     - 2^−9.72
   * - 2,592
     - 1
     - 7
     - 9,839
     - 7,248
     - 4,919.5
     - 4,536
     - 2^−10.21
   * - 2,700
     - 1
     - 6
     - 9,558
     - 6,859
     - 4,779
     - 4,050
     - 2^−10.18
   * - 2,880
     - 1
     - 6
     - 10,187
     - 7,308
     - 5,093.5
     - 4,320
     - 2^−10.29
   * - 2,916
     - 1
     - 7
     - 11,057
     - 8,142
     - 5,528.5
     - 5,103
     - 2^−10.19
   * - 3,000
     - 1
     - 6
     - 10,610
     - 7,611
     - 5,305
     - 4,500
     - 2^−10.24
   * - 3,072
     - 1
     - 6
     - 10,859
     - 7,788
     - 5,429.5
     - 4,608
     - 2^−10.47
   * - 3,240
     - 1
     - 7
     - 12,272
     - 9,033
     - 6,136
     - 5,670
     - 2^−9.93

aly_white
~~~~~~~~~

``dv/tb/white/tb_white_top.sv`` instantiates ``aly_white`` with
``NUM_LAYERS`` = 4 and fills ``cfg_all_job`` from six ports per context,
``det_linear``, ``seed_en``, ``layers``, ``gran``, ``num_prb`` and the
modulation of both codewords, with ``mode_dfts`` set. Every item header is
passed as one packed ``item_hdr_t`` word. ``tb_white.cpp`` drives the ginv and time streams and checks
``white_qr_chan``, ``white_qr_re`` and ``white_lin``. It is built with
``aly_white_checker.sv`` and ``aly_white_bind.sv`` and runs like the other
unit testbenches:

.. code-block:: sh

   dv/tb/run_unit_tests.sh white_
   build/unit/white/Vtb_white +test=white_abort +seed=3 \
     +verilator+rand+reset+2 +verilator+seed+3

A job has one context, a size M from the 53 DFT-spread sizes, 1 to 4 layers
with L · M at most 4,800, a random G and modulation, a K-best or linear
detector, SEED set or clear, and 1 or 2 symbols with consecutive symbol
numbers. Each symbol is built as the units before ``aly_white`` would
deliver it. Random channel groups of L to 8 antennas go through the model's
``mmse_prepare`` and ``group_inverse``, which give the ginv items. QAM
symbols through those channels with unit noise go through ``mmse_equalize``
and ``idft_layer``, which give the time samples and block exponents. The
data kinds below change this recipe.

.. list-table::
   :header-rows: 1

   * - kind
     - symbol
   * - normal
     - channel amplitude log-uniform from 0.5 to 80 noise standard deviations
   * - identical columns
     - columns 0 and 1 of every channel group equal, so G is singular but
       for its loading
   * - quiet
     - amplitude 120 to 200 and no noise, so D is small and Φ near I
   * - saturated
     - γ_ll = 2^24 on 60% of entries and uniform below it otherwise, γ_ij
       and every z component at ±(2^25 − 1) and ±(2^17 − 1) or uniform
       between, exponents 0 to 31
   * - largest exponents
     - group inverses of the normal kind, z uniform over ±(2^17 − 1) and
       exponents 26 to 31, so nearly every scaled sample saturates

Expected values come from ``white_solve`` on the exact sum of the symbol's
group inverses and ``white_apply`` per sample (``dv/model/aly_white.h``),
with whitening for a K-best job of more than one layer. Every item is
compared field by field, and a marker by its header only.

The model is checked in turn by ``check_white.py``, which the script runs on
the dump of every run (``+dump=``). It computes the whitening from the
equations of ``numerics.rst`` in Python integers, with its own
``aly_recip`` and ``aly_rsqrt`` built from their table definitions, and
compares every channel column and samples 0 to 3 and M − 1 of every drained
symbol with the values the ports gave. It agreed on every test and seed of
the list, and a corrupted copy of it (no diagonal loading, a 19-bit xs, a
bias shift of 8) failed on the dump of ``white_corners`` each time.

.. list-table::
   :header-rows: 1

   * - output
     - data item
   * - ``white_qr_chan``
     - per whole symbol of a whitening job, column l with ``group`` 0,
       ``layer`` l, ``layer_last``, ``symbol_first`` and ``symbol_last`` on
       columns 0 and L − 1, status OK, the symbol's ctx and number, and Hw
       column l in antennas 0 to L − 1 with zero beyond
   * - ``white_qr_re``
     - per sample t, the time item's header, ``subcarrier`` t, and w in lanes
       0 to L − 1 of a whitening job, zero in every other lane and job
   * - ``white_lin``
     - per sample t, the time item's header, ``subcarrier`` t, x̂, bias and
       gain in lanes 0 to L − 1 of a linear or one-layer job or a seeded
       whitening job, zero in every other lane and job

Each output has its own expected order, job after job and each job ending
with its marker. The channel marker carries the ginv marker's header and
the other two the time marker's, which are the same in these tests. The
ginv stream of an ABORTED job holds its first whole symbols and part of the
next, and its time stream the first d of the whole symbols, as ``aly_mmse``
and ``aly_idft`` leave them after an abort. The channel columns of every
whole symbol are expected, also of one whose samples never come, and no
item is expected for a partial symbol.

A context is loaded for a job only after the job that used it before has
left all three outputs. A run fails at the first item that differs, with the
name of the first differing field and its expected and seen values, and
also when an item comes beyond the expected order, an input ready is high
while ``gate_open`` is low, a sample is taken on or before the cycle that
takes the last group of its symbol, a time marker is taken on or before
the cycle that takes its job's ginv marker, an output item changes or drops its valid
before it is taken, ``busy`` is low while an output is valid or a taken
sample has not left on both sample outputs, or ``busy`` is high 40 cycles
after the last item. A reset in mid-traffic must hold every ready and valid
low during reset and the readies low until the first edge after it, let
nothing out in the 64 cycles that follow, and leave ``busy`` low. The
no-transfer limit is 100,000 cycles and the cycle budget 60 million.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - seeds
   * - ``white_layers``
     - 96 samples at 1 to 4 layers, each as K-best without SEED, K-best with
       SEED and linear, 10% gaps and backpressure
     - 1 2
   * - ``white_sizes``
     - 12 samples at 1 to 4 layers, K-best and linear, 1,200 at 4 layers
       K-best with and without SEED and linear, 3,240 at 1 layer K-best and
       linear, then every one of the 53 sizes once at random layers and
       detector
     - 1 2
   * - ``white_random``
     - three rounds of 12 jobs of random size, layers and detector, some
       with READ_ERROR markers, 30% time gaps, no or 70% ginv gaps,
       backpressure of 10%, 50% and 80% with one output at 95%, and
       ``gate_open`` low on 5% of cycles, then 8 jobs of 4 to 14 symbols of
       at most 108 samples, whose solves set the pace
     - 1 2 3
   * - ``white_stall``
     - 10 random jobs with each output ready and not ready in runs of 1 to
       1,500 cycles, then three 12-sample whitening jobs of 4 symbols with
       ``white_qr_chan`` not ready for their first 6,000 cycles, so the
       solver must wait for room in the channel FIFO
     - 1 2 3
   * - ``white_corners``
     - identical columns, quiet, saturated and largest-exponent symbols at 1
       to 4 layers, 3,240 at 1 layer and 1,200 at 4 layers, K-best and
       linear; every output must carry an item with a saturated lane
     - 1 2
   * - ``white_abort``
     - 24 jobs, every other one aborted after 0 to all of its whole symbols
       with 0 to N − 1 groups of the next and 0 to all whole symbols
       drained, the others with OK or READ_ERROR markers or INVALID with no
       data, and ``gate_open`` low on 5% of cycles; then aborted three-symbol jobs with none or one symbol
       drained, so both slots are freed at the marker while a third sum
       waits; a partial sum and an undrained symbol must both occur
     - 1 2 3
   * - ``white_reset``
     - three rounds of four jobs, reset after a random number of samples or
       5 to 600 cycles into the run, then eight jobs that must run clean
     - 1 2
   * - ``white_rate``
     - three symbols per job with no gaps and no backpressure, at 3,240 × 1,
       1,200 × 4 K-best and linear, 1,536 × 3, 2,400 × 2, 96, 60 and 12
       samples
     - 1

``white_rate`` checks the rates and times that ``units/aly_white.rst``
states for every symbol, and a figure that is slower fails: the samples
of a symbol taken within 2(M − 1) cycles for a whitening job and M − 1 for
any other, the groups of a symbol within N − 1 cycles, each sample on both
outputs at most 9 cycles after it is taken, and for the first symbol of a
job the time from its last group to its first sample. The table gives the
figures that ``dv/tb/run_unit_tests.sh white_rate`` measured (seed 1).

.. list-table::
   :header-rows: 1

   * - job
     - cycles per sample
     - sample latency
     - last group to first sample, measured and stated
   * - 3,240 × 1, K-best and linear
     - 1.00
     - 9
     - 19, 19
   * - 1,200 × 4, whitening
     - 2.00
     - 9
     - 497, 497
   * - 1,200 × 4, linear
     - 1.00
     - 9
     - 25, 25
   * - 1,536 × 3, whitening
     - 2.00
     - 9
     - 253, 253
   * - 2,400 × 2, whitening
     - 2.00
     - 9
     - 113, 113

Each test was shown to fail with an expected value corrupted in a copy of
``tb_white.cpp``: a gain, a whitened component and a channel component off
by one and a marker with the wrong status failed every test, channel
columns left out for undrained symbols failed ``white_abort``, and a
latency limit of 8, a whitening interval of 1 or a stated solve time one
cycle short failed ``white_rate``.

``white_stall`` found a fault in the checker of ``aly_white``, which took a
channel column offered to a full channel FIFO for an overflow, while the
solver correctly held the column until ``white_qr_chan_ready``. The checker
now asserts that a held column stays valid and unchanged, and every column
of the test leaves intact.

Test plan
---------

The top-level tests are listed below. Every test takes a seed, and
``dv/tb/top/tests.txt`` lists the fixed seeds that the regression runs. The
review column names the finding of ``design_review.rst`` that the test
covers.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - review
   * - ``reg_id``
     - ID, BUILD (against the build parameters, also through the header
       macros), VERSION; writes to read-only registers change nothing
     -
   * - ``reg_reset_values``
     - every register's reset value, after the first reset and after a
       reset that follows writes; interrupts low
     - R10
   * - ``reg_rw_fields``
     - random writes and reads of every read-write field, unlisted bits read
       zero; CTRL.ABORT reads zero and an idle abort sets ABORT_DONE;
       INPUT_CREDIT adds and saturates
     -
   * - ``reg_bad_access``
     - SLVERR and zero data for unmapped offsets; SLVERR and no change for
       every partial strobe, also on the ring window
     -
   * - ``reg_ring_window``
     - all 512 ring words written and read back in random order
     -
   * - ``reg_ring_tail``
     - the RING_TAIL acceptance rule, RING_ERROR, RING_EMPTY and RING_FULL,
       and ``irq_error``
     -
   * - ``reg_comp_rd``
     - COMP_RD writes past COMP_WR refused with COMP_ERROR; W1C clears it
     -
   * - ``reg_irq``
     - W1C per bit, a zero write clears nothing, interrupt outputs follow
       status and enable, enabling a set bit raises its interrupt
     -
   * - ``reg_reset_mid_access``
     - reset during a read, a write or both, then a request from the first
       edge after ``rst_n`` rises, accepted no earlier than the third edge
     - R10
   * - ``reg_same_cycle``
     - a read and a write of one register accepted together return the old
       value, as does a read accepted before the write is taken; at least one
       of the 100 reads must be accepted in the cycle its write is taken
     -
   * - ``reg_write_rules``
     - full-strobe writes of read-only registers answered OKAY and ignored;
       partial strobes on read-only and unmapped offsets, IRQ_STATUS, CTRL,
       COMP_RD and RING_TAIL answered SLVERR, clearing, starting and flagging
       nothing
     -
   * - ``job_invalid``
     - every field code of the build, single and combined faults (lowest
       code wins), INVALID records, ERROR_INFO, ring and completion wrap, no
       LLR write, the tail rule with the head away from zero
     -
   * - ``job_comp_lag``
     - 63 records left unconsumed and 8 jobs queued: exactly one starts, then
       one more per consumed record
     - R11, C2
   * - ``job_w1c_race``
     - the latencies from a record's B response to ``irq_done`` rising and
       from a W1C to it falling are measured, then record B responses are
       released around W1C writes of DONE; where the two meet in one cycle
       DONE must stay set, earlier it must clear, later it must be set
     -
   * - ``job_random``
     - random jobs of every detector, K, modulation, granularity and size,
       with and without seed, changing LLR_CLIP, NOISE_FLOOR and
       ENGINE_MODE between rounds
     - R9, R13, R14
   * - ``job_two_codewords``
     - two codewords with unequal modulations
     - R15
   * - ``job_back_to_back``
     - 16 multi-layer jobs behind one doorbell, K and modulation changing
       from job to job, ENGINE_MODE all engines
     -
   * - ``job_corners``
     - every job a corner case: zero noise mantissa, two identical channel
       columns, saturated samples or very high noise
     - R13
   * - ``job_dfts``
     - DFT-spread jobs, one PRB beside a large single-layer allocation
       (large build)
     - R4
   * - ``job_read_error``
     - SLVERR and DECERR on header, RE and channel beats: READ_ERROR with
       every LLR written as the model gives with those beats zeroed; at least
       one READ_ERROR record must be seen
     -
   * - ``job_write_error``
     - SLVERR and DECERR on LLR bursts: WRITE_ERROR on exactly those jobs,
       at least one of them
     -
   * - ``job_abort``
     - abort at random points: ABORTED records whose byte counts give a
       matching prefix, dropped jobs without records or writes, credit
       cleared, ABORT_DONE; a job queued during the abort is kept and runs
       once ENABLE is set again; then a job checked against the model. At
       least one job of the four rounds must end ABORTED
     - R8
   * - ``job_abort_dfts``
     - as ``job_abort`` with DFT-spread jobs among those aborted (large build)
     - R8
   * - ``job_reset_traffic``
     - reset with bursts outstanding, a read from the first edge allowed,
       registers back at reset, no write to old buffers from the cycle
       ``rst_n`` falls, then clean jobs
     - R10
   * - ``job_paced``
     - paced and unpaced jobs mixed, REs written at air time, no RE read
       before credit
     - C1
   * - ``job_light_load``
     - single small jobs with idle gaps so clock gates close and reopen,
       every gate read closed in each gap, PM_STATUS bits of absent units
       zero
     - R12
   * - ``reg_same_cycle_effects``
     - a read and a write of IRQ_STATUS (W1C), INPUT_CREDIT (adds),
       RING_TAIL (doorbell) and PM_IDLE accepted in one cycle; the read
       returns the value before the write
     -
   * - ``job_comp_rd``
     - more than 128 INVALID jobs in batches, so both completion indices
       wrap; COMP_RD writes of its own value accepted without COMP_ERROR,
       backward and past COMP_WR refused with it; DONE, ERROR, ERROR_INFO and
       both interrupt outputs after each batch
     -
   * - ``job_field_corners``
     - valid descriptors at field edges (PRB_LIMIT, 14 symbols, all layers
       with two codewords at the largest K, LLR_SCALE 0 and 0xFF, one channel
       group, KBEST 3 or above KBEST_MAX on linear jobs, an unaligned
       LLR_BASE1 with one codeword) with INVALID jobs between them, one right
       behind the PRB_LIMIT job, behind one doorbell; STATUS BUSY against its
       context bits; write order as below
     -
   * - ``job_error_mix``
     - read and write errors in one job (WRITE_ERROR with both flags), an
       INVALID job among them, error responses to completion records; ERROR
       and ERROR_INFO from the last record that is not OK, kept through a
       later clean batch whose record error must not set ERROR
     -
   * - ``job_aw_waits_w``
     - random jobs against a memory that raises AWREADY only while WVALID is
       high
     -
   * - ``job_credit_race``
     - paced jobs whose symbols arrive after gaps of 300 to 600 cycles, with a
       zero INPUT_CREDIT write between most credit writes; INPUT_CREDIT must
       read zero once every record is read, and keep its value through
       unpaced jobs; no header or channel beat of a paced symbol returned
       before its first record has credit
     - C1
   * - ``job_abort_edge``
     - ABORT written while the last job's record B response is released on a
       swept cycle, ABORT written twice in one abort, ABORT written with
       ENABLE kept and a job queued during the abort; the held record keeps
       its INVALID status, no job starts during the abort, ABORT_DONE alone
       raises ``irq_done``
     - R8
   * - ``job_start_rate``
     - 12 INVALID jobs with every record B response held: RING_HEAD, polled
       from the ENABLE write, never moves faster than one job per 8 cycles
       and must be seen moving, exactly 8 jobs start, and the STATUS context
       bits count them
     -
   * - ``job_abort_errors``
     - aborts taken just after the first read error or LLR write error of
       multi-symbol jobs; ABORTED records never carry the read-error flag and
       carry the write-error flag exactly when one of the job's LLR bursts
       was answered with an error
     - R8
   * - ``job_abort_invalid``
     - an abort taken while an INVALID job is in flight behind a long K-best
       job; the INVALID job's record must be INVALID with its field code and
       no flag, and ERROR_INFO must hold that field code
     - R8
   * - ``job_ring_reuse``
     - every ring entry overwritten with random words as soon as RING_HEAD
       has passed it, while its job runs; the job must follow the descriptor
       it was copied with
     -
   * - ``job_linear_fine``
     - linear and seeded jobs of 20 to 40 PRB at LLR_SCALE 4.0 to 15.9, so
       that few LLRs saturate and a one-LSB change in the MMSE weights shows
     -
   * - ``job_layers``
     - K-best and linear jobs of every layer count of the build, shuffled
     -
   * - ``job_mod_k_change``
     - a long K-best job and five short ones behind one doorbell, each with a
       K and modulation other than the job before; engine 1 is switched off
       while it drains the long job and back on while engine 0 works
     -
   * - ``job_reconfig``
     - 30 jobs with ENGINE_MODE, GATE_EN and PM_IDLE changed at random
       while they run, PM_CTRL read back, every gate open with GATE_EN clear
     - R12
   * - ``job_mixed_random``
     - six rounds of 5 to 10 random jobs, in the large build each round led
       by a DFT-spread job of 2 or 3 symbols with CP-OFDM and further
       DFT-spread jobs behind it, and in both builds INVALID jobs (15%)
       between them, K, modulation and ENGINE_MODE changing from job to job
       and round to round, and an abort in every third round once LLRs are
       being written (the round fails if the write beats it waits for do not
       come within 400,000 cycles). W stalls of 20% to 40%, B latencies up to 100 cycles
       and, on some seeds, AWREADY only with WVALID hold the write port
       back. Every record and LLR byte is checked against the model and the
       write channels with the write-order watcher. In the large build at
       least one CP-OFDM LLR burst must be issued while an older DFT-spread
       job still has LLR bytes to write
     - R16
   * - ``job_abort_busy``
     - abort once long K-best jobs write LLRs, half of the aborts just after
       ENGINE_MODE 1 is written, then the checks of ``job_abort``, including
       at least one ABORTED record
     - R8
   * - ``job_reset_quiesce``
     - reset just after a PM_CTRL write under traffic, PM_STATUS read from
       the first edge after reset, then jobs with an engine change
     - R10
   * - ``job_paced_credit``
     - paced jobs whose credit comes in four chunks 3,000 cycles apart with
       PM_IDLE of 1 to 4; aly_rd's gate must stay open in every gap
     - C1
   * - ``pm_gates``
     - every gate open in the first cycles after reset, all closed after
       PM_IDLE, open with GATE_EN clear, then jobs and a reset in mid-traffic
     - R12
   * - ``pm_load``
     - LOAD_HIGH and the engine count of ENGINE_MODE 0 against the load rule
     -
   * - ``pm_quiesce``
     - engine quiesce and reopen, idle and under traffic, timed from the
       register port
     -
   * - ``perf_target1_k8``, ``perf_target1_k16``
     - target 1, and the full slot against the model
     - R1, R7, R14
   * - ``perf_target2``
     - target 2 for CP-OFDM and the staging lag, and both slots against the
       model
     - R2, R3, R9
   * - ``perf_target2_dfts``
     - target 2 for DFT-spread, and both slots against the model
     - R2, R4, R9
   * - ``perf_target1_k16_auto``
     - target 1 at K = 16 with the load-driven engine count
     - R1, R14
   * - ``perf_target4``
     - target 4 at one-third load, and the four slots against the model
     - R6
   * - ``rule_first_handshake``, ``rule_pm_idle_zero``,
       ``rule_load_high_edges``, ``rule_abort_credit``,
       ``rule_comp_rd_start``, ``rule_ring_overwrite``,
       ``rule_channel_priority``, ``rule_irq_set_wins``,
       ``rule_outputs_registered``, ``rule_test_en``,
       ``rule_re_read_order``
     - interface rules that hold in one exact cycle or at the ports only,
       described under `Interface rule tests`_
     -

Power management tests
~~~~~~~~~~~~~~~~~~~~~~

These tests check the gates, the load rule and the quiesce of the Power
management section of ``interface.rst`` and of ``units/aly_pm.rst`` from the
register port, and every job they run against the model byte for byte.
``present`` below is the set of PM_STATUS[9:0] bits of the units that the
build has (0x3FF for the large build, 0xDF for the small one).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - seeds
   * - ``pm_gates``
     - PM_STATUS read with its request presented from the first edge after
       reset, before the reset PM_IDLE of 16 runs out: gates equal
       ``present``, ENGINES the build's engines, QUIESCE, DFTS_ON and
       LOAD_HIGH clear. 40 cycles after PM_IDLE with no traffic every gate
       reads closed. GATE_EN clear opens every gate. Three rounds, the later
       two after a reset in mid-traffic
     - 1 2 3
   * - ``job_paced_credit``
     - three paced jobs alone, PM_IDLE of 1 to 4, the records credited in
       four chunks, the first 3,000 cycles after the job is queued. In the
       middle of every gap the job is held by aly_rd waiting for credit, so
       PM_STATUS[0] must read open
     - 1 2
   * - ``job_reconfig``
     - every 200 to 3,000 cycles one of: a new ENGINE_MODE (0 to 3) and
       GATE_EN, two mode writes back to back, a PM_IDLE from 0 to 200, or
       GATE_EN toggled. PM_CTRL must read back with a mode of 3 stored as 2.
       After a mode change ENGINES must reach the mode's count (1 to 2 in
       mode 0) within 20,000 cycles
     - 1 2 3
   * - ``job_mod_k_change``
     - the corner case of modulation and K changing between back-to-back jobs
       while the other engine drains
     - 1 2
   * - ``job_abort_busy``
     - aborts while both engines hold vectors of long jobs, some of them
       during an engine quiesce. After ABORT_DONE, ENGINES must match the
       mode and QUIESCE must be clear
     - 1 2 3
   * - ``job_reset_quiesce``
     - three resets, each a few cycles after a PM_CTRL write that starts a
       quiesce of engine 1 (GATE_EN clear on the small build), with bursts
       outstanding; the first read after reset is PM_STATUS, then PM_CTRL,
       the ring and the contexts are checked at reset and clean jobs run
     - 1 2
   * - ``job_layers``
     - jobs of 1, 2, 3 and 4 layers (1 and 2 on the small build), one in
       four linear, so the lanes of absent layers are idle in every unit
     - 1 2
   * - ``pm_load``
     - with ENABLE clear, INPUT_CREDIT alone sets the load (4 per credit).
       Four rounds of thresholds (reset values, LOW below HIGH, LOW above
       HIGH, LOW of 0 in ENGINE_MODE 1), each starting from zero credit
       after an idle abort and with LOAD_HIGH carried over from the round
       before, step the load to just below LOW, to exactly
       HIGH · 256 (no change), to 4 above it (set), and then move the
       thresholds around the load: LOW equal to the load (no change), LOW
       above it (clear), HIGH below it with LOW above (set). Each step is
       checked 12 cycles after the write against the rule, with ENGINES 2
       when LOAD_HIGH is set in mode 0. Then five jobs of 60 PRB and 3
       symbols with LOW 4 and HIGH 16: a K-best job must set LOAD_HIGH once
       started but not while in the ring, and add the second engine; linear,
       single-layer and paced jobs must not count until credit is given;
       LOAD_HIGH must be clear and one engine fed after each record
     - 1 2
   * - ``pm_quiesce``
     - with PM_STATUS read back to back, a quiesce or reopen of an idle engine
       must be over (QUIESCE low, ENGINES at the new count) in every read
       accepted 6 or more cycles after the PM_CTRL write: QUIESCE rises
       within 2 cycles, the bound allows 2 idle cycles, QUIESCE falls the
       cycle after and the read takes one more. A quiesce must drop ENGINES
       in every read from the fourth cycle after the write, and after it
       engine 1's gate must read closed with GATE_EN set and open with it
       clear. Four quiesces of a busy engine under traffic, in each of which
       QUIESCE must be read high at least once, and four reopens under
       traffic, which must meet the same 6 cycles. The test prints
       the longest busy quiesce from the write to QUIESCE low, which includes
       the engine's drain and is not bounded by the specification
     - 1 2

The figures below were measured with ``dv/tb/top/run_tests.sh large
pm_quiesce`` and ``dv/tb/top/run_tests.sh large perf_target1_k16_auto``.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
   * - quiesce or reopen of an idle engine, PM_CTRL write to the first read
       with QUIESCE low and ENGINES at the new count
     - 4 to 6 cycles, against the 6 that the bound allows from the port
   * - reopen of engine 1 under traffic, the same
     - 4 to 6 cycles
   * - quiesce of a busy engine at K = 16 under traffic, the same
     - 436 to 563 cycles, most of it the drain of the engine's last vectors
   * - target 1 at K = 16 with ENGINE_MODE 0 (``perf_target1_k16_auto``, G = 2)
     - 160,070 cycles against 166,500, against 158,036 with both engines
       forced (``.ci/run`` of commit 7030a4d)

DFT-spread tests
~~~~~~~~~~~~~~~~

The tests in ``dv/tb/top/tb_dfts_tests.cpp`` run on the large build, which
sets DFTS_EN. Each first reads BUILD and fails at once, with the BUILD value
in its message, unless DFTS_EN is set. Beyond it, every job is compared byte
for byte and record for record with ``run_job``, and the cycle budget
(``+budget=``) ends any run that hangs.

The tests write their own memory images. A DFT-spread job sends random QAM
symbols in time, spreads them with the unitary DFT over the allocation and
passes them through a four-tap channel that is evaluated at each group's
first subcarrier, plus noise at 3 to 25 dB. A seed of its own draws each
job's content, so one job can be written again at another scale.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - seeds
     - review
   * - ``dfts_lte_two_codewords``
     - LTE-A 4 layers × 1,200 subcarriers, two codewords at 16/64-QAM,
       64/256-QAM and 256-QAM/QPSK, K = 4, 8 and 16, 2 symbols each, both
       engines
     - 1 2
     - R15
   * - ``dfts_nr_256qam``
     - NR 1 layer × 3,240 subcarriers at 256-QAM, 2 symbols, with and
       without LINEAR, at 18 to 32 dB
     - 1 2
     - R4
   * - ``dfts_sizes``
     - every third of the 53 DFT-spread sizes per seed, so seeds 1 to 3
       cover them all; layers 1 to 4 within LAYERS · M ≤ 4,800, every
       modulation, K = 4, 8 and 16, seed on and off, linear jobs, two
       codewords, shared channel blocks; each seed's jobs must hold every
       layer count, modulation, K and seed setting before they are run
     - 1 2 3
     -
   * - ``dfts_prb_extremes``
     - one-PRB jobs of 1 to 4 layers beside 1 × 270 and 4 × 100 PRB jobs,
       all behind one doorbell
     - 1 2
     - R4
   * - ``dfts_corners``
     - two identical channel columns (2 and 4 layers); a flat channel at
       40 dB with K = 4 and 256-QAM, where at least a quarter of the
       model's LLRs must be ±LLR_CLIP (set to 77), so that all survivors
       share those bits; zero noise mantissa with 30% of the samples at
       full scale, K-best and linear
     - 1 2
     - R13
   * - ``dfts_scaling``
     - one job per mode and layer count (1 and 4) written at 2^0, 2^−3, 2^2
       and 2^5 (RE_EXP and CH_EXP shifted by the power, NOISE_EXP by twice
       it, NOISE_FLOOR far below every noise variance); every scaled job's
       LLR bytes must equal those of its unscaled twin, in both modes
     - 1
     - C3
   * - ``dfts_abort``
     - three rounds of a 4 × 600 or 1 × 3,240 DFT-spread job with jobs of
       both modes behind it, aborted once 10% to 90% of a symbol's records
       have been read: ABORTED records and prefixes, dropped jobs without
       writes, ABORT_DONE; then a DFT-spread and a CP-OFDM job checked
       against the model. At least one job of the three rounds must end
       ABORTED
     - 1 2
     - R8
   * - ``dfts_reset_traffic``
     - reset while 10% to 90% of the first symbol of a 4 × 1,200 or
       1 × 3,240 job has been read, registers back at reset, no write to
       old buffers from the cycle ``rst_n`` falls, then DFT-spread and
       CP-OFDM jobs checked
     - 1 2
     - R10
   * - ``dfts_mixed_traffic``
     - target 2 in mixed traffic: a full-band NR CP-OFDM carrier (4 ×
       3,276, 256-QAM, G = 2 on even seeds, G = 12 on odd seeds) beside an
       LTE-A DFT-spread carrier (4 × 1,200, 64-QAM, seeds 0, 1, 4, 5) or an
       NR one (1 × 3,240, 256-QAM, seeds 2, 3, 6, 7), both engines at K = 8,
       10% wait states. Seeds 0 to 3 put both carriers on air together for
       six NR symbol periods, the DFT-spread one starting half an NR symbol
       later. Seeds 4 to 7 send one DFT-spread symbol and then four CP-OFDM
       symbols at air rate, so the DFT-spread input is complete before the
       CP-OFDM symbols arrive. Every symbol is one paced job, the ring holds
       the jobs in the order in which their last RE arrives, and records are
       credited in ring order once they have arrived, so that no RE beat is
       read before its record is on air. Fails if any CP-OFDM symbol's last
       LLR byte is acknowledged more than 3,000 cycles, or any DFT-spread
       symbol's more than 20,000 cycles, after the air arrival of its last
       RE
     - 0 to 7
     - R16, R19, R20, R21
   * - ``dfts_perf_target2``
     - target 2 in DFT-spread mode: one paced LTE-A subframe of 4 × 1,200
       at 64-QAM (even seed) or one NR slot of 1 × 3,240 at 256-QAM (odd
       seed), 12 data symbols, both engines at K = 8, 10% wait states,
       RE beats accepted within 128 beats of their arrival; fails if the
       B response of any symbol's last LLR byte comes more than 20,000
       cycles after the air arrival of its last RE
     - 0 1
     - R2, R4, R9

   * - ``dfts_abort_busy``
     - four rounds of a long K = 16 DFT-spread job (4 × 600 or 4 × 1,200)
       and a long CP-OFDM job in either order, with short jobs of both
       modes behind them. PM_IDLE is 1, and the abort waits until both long
       jobs have started and one PM_STATUS read shows DFTS_ON and the gates
       of both engines, aly_idft and aly_white open. Half the aborts follow
       a write of ENGINE_MODE 1. Then the checks of ``job_abort``, PM_STATUS
       settled (DFTS_ON and QUIESCE clear, the pair's gates closed, the
       engine count of the mode) and a job of each mode checked. At least
       one job of the four rounds must end ABORTED
     - 1 2
     - R8
   * - ``dfts_reset_quiesce``
     - a short DFT-spread job ahead of a long CP-OFDM job. The first round
       reads PM_STATUS back to back after the B response of the DFT-spread
       record and finds where DFTS_ON falls. The later rounds reset from 4
       cycles before to 3 after that point, while the pair quiesces and the
       CP-OFDM job still runs. PM_STATUS is read from the first edge after
       reset, then the pair must read off with its gates closed, the ring
       and contexts at reset, and jobs of both modes are checked
     - 1 2
     - R10

Every seed listed above passes on the large build, except the
``dfts_mixed_traffic`` seeds that ``known_issues.rst`` lists. The figures below were
measured with ``dv/tb/top/run_tests.sh large dfts_perf_target2``,
``dv/tb/top/run_tests.sh large perf_target2_dfts`` and
``dv/tb/top/run_tests.sh large dfts_mixed_traffic``, all at 10% wait states.
Latency is counted from the air arrival of a symbol's last RE to the B
response of its last LLR byte.

.. list-table::
   :header-rows: 1

   * - run
     - worst latency (cycles)
     - mean latency (cycles)
     - limit
   * - ``dfts_perf_target2`` seed 0, LTE-A 4 × 1,200, 64-QAM, one subframe
     - 8,834
     - 8,812
     - 20,000
   * - ``dfts_perf_target2`` seed 1, NR 1 × 3,240, 256-QAM, one slot
     - 9,156
     - 9,146
     - 20,000
   * - ``perf_target2_dfts`` seed 0, LTE-A 4 × 1,200, two subframes
     - 8,838
     - 8,812
     - 20,000
   * - ``perf_target2_dfts`` seed 1, NR 1 × 3,240, two slots
     - 9,162
     - 9,145
     - 20,000

The table gives the worst latency of each mode in ``dfts_mixed_traffic``,
in cycles, measured with the job-ordered merges and again with the segment
merges of the Mixed traffic section of ``microarchitecture.rst``. Every
LLR byte and record matched the model in every run.

.. list-table::
   :header-rows: 1

   * - seed
     - traffic
     - CP-OFDM worst, job-ordered merges
     - DFT-spread worst, job-ordered merges
     - CP-OFDM worst, segment merges (limit 3,000)
     - DFT-spread worst, segment merges (limit 20,000)
   * - 0
     - together, LTE-A, G = 2
     - 22,281
     - 26,272
     - 10,144
     - 16,917
   * - 1
     - together, LTE-A, G = 12
     - 16,693
     - 18,636
     - 3,490
     - 11,920
   * - 2
     - together, NR 1 × 3,240, G = 2
     - 72,383
     - 81,705
     - 42,030
     - 54,959
   * - 3
     - together, NR 1 × 3,240, G = 12
     - 63,290
     - 72,627
     - 32,889
     - 45,823
   * - 4
     - after a DFT-spread symbol, LTE-A, G = 2
     - 7,716
     - 8,811
     - 2,021
     - 14,735
   * - 5
     - after a DFT-spread symbol, LTE-A, G = 12
     - 5,827
     - 8,805
     - 369
     - 14,743
   * - 6
     - after a DFT-spread symbol, NR 1 × 3,240, G = 2
     - 8,263
     - 9,138
     - 3,019
     - 15,486
   * - 7
     - after a DFT-spread symbol, NR 1 × 3,240, G = 12
     - 6,433
     - 9,141
     - 1,060
     - 15,498

With the job-ordered merges, a CP-OFDM symbol that follows a DFT-spread
symbol waits for the whole transform, which seeds 4 to 7 show, and with two
carriers on air the wait adds up from symbol to symbol. The segment merges
meet both limits on seeds 4, 5 and 7. Seed 6 met it by 24 cycles on the
branch that built the merges and misses it by 19 cycles (3,019) after the
K-best levels were given their own phases, so it is a listed known failure.
The segment-merge figures are from the ``.ci/run`` of commit d906dc0. Seeds 0 to 3 still fail, because reads and credit stay in job order
(R19): a DFT-spread symbol's records are credited only after its end and
read in one burst, and the CP-OFDM jobs behind it wait at the reader. With
NR 1 × 3,240 (seeds 2 and 3) both modes fall further behind every symbol,
at G = 12 as well as at G = 2. ``job_mixed_random`` passes seeds 1 to 3 with
the segment merges, with CP-OFDM bursts issued while older DFT-spread jobs
were unfinished in every seed, and fails its interleave requirement with
the job-ordered merges (seed 1, whose data checks all pass). The small
build passed all 102 of its top-level runs with the segment merges.

The new checks of the mixed-traffic tests were shown to fail as well. The
latency bounds of ``dfts_mixed_traffic`` fail on the job-ordered merges (the
table above). A pacer copy that credits every record at once, whether it
has arrived or not, stops seed 4 at cycle 420 with an RE beat read before
its record was on air. A write-order watcher copy that files the two
codewords of a job as two jobs of one codeword index stops
``job_mixed_random`` seed 1 at the first two-codeword job, because the
alternating bursts then resume a closed symbol. The interleave requirement
of ``job_mixed_random`` fails on the job-ordered merges.

The quiesce of the DFT-spread pair starts when the last DFT-spread record
is written, and the pair is empty by then, so DRAIN and WAKE last one or
two cycles. The port shows no more than DFTS_ON and QUIESCE, read a few
cycles apart, so ``dfts_reset_quiesce`` places its resets around the
measured fall of DFTS_ON rather than on a cycle seen to be in DRAIN.

The DFT-spread pair resets unfed. Its gates, open after reset like every
gate, close on the first idle cycle without waiting for PM_IDLE. The first
PM_STATUS read after reset therefore ignores the pair's two gate bits, and
``pm_gates`` requires them closed in the second read, while the other gates
must still be open.

Interface rule tests
~~~~~~~~~~~~~~~~~~~~

The tests of ``tb_rule_tests.cpp`` check rules of ``interface.rst`` that
hold in one exact cycle, or that the other tests see only in part. The
testbench sees only the ports, so each test places its event from the
register port or the memory model and reads the outcome back. Two rules of
the register port give the timing. A write takes effect on the edge that
ends the cycle in which both its AW and W are taken, and a read returns
the state of the cycle in which its AR is accepted, because a read accepted
with a write of the same register returns the old value. A latency that
``interface.rst`` leaves open is measured first, with one read per round at
offsets swept across the change. The test fails unless the last read that
shows the old state and the first that shows the new one are one cycle
apart. Each test then counts how often the targeted meeting happened and
fails if it never did.

.. list-table::
   :header-rows: 1

   * - test
     - rule
     - how the meeting is placed and confirmed
   * - ``rule_first_handshake``
     - the first AXI4-Lite handshake after reset
     - A write, a read or both are presented from the first edge after
       ``rst_n`` rises, 30 times, after resets from idle and with a request
       in flight. AR, AW and W must each be accepted on exactly the third
       edge, and the read must return the reset value of NOISE_FLOOR.
   * - ``rule_pm_idle_zero``
     - a PM_IDLE of 0 behaves as 1
     - With every gate opened by GATE_EN clear, GATE_EN is set and PM_STATUS
       read 0 to 12 cycles later, twice per offset, for PM_IDLE 0 to 3. The
       gates of the fed idle units must close on one edge. The first read
       with them closed must come at the same offset for PM_IDLE 0 and 1,
       and one cycle later for each further idle cycle. The DFT-spread pair
       is left out, because it is not fed and closes on its first idle
       cycle.
   * - ``rule_load_high_edges``
     - LOAD_HIGH follows an INPUT_CREDIT change on the 2nd edge and a job
       start on the 7th edge after RING_HEAD advances
     - With LOW and HIGH at 1, a credit of 65 records (a load of 260) or a
       started K-best job of 768 engine cycles sets LOAD_HIGH. INPUT_CREDIT
       and PM_STATUS are read at swept offsets from the credit write, and
       RING_HEAD and PM_STATUS at swept offsets from the ENABLE write that
       starts the job. The first read with LOAD_HIGH set must come exactly
       2 cycles after the first read with the new credit, and 7 after the
       first read with RING_HEAD advanced.
   * - ``rule_abort_credit``
     - an INPUT_CREDIT write in the cycle an abort completes sets the credit
     - The abort waits for an INVALID job whose record B response is held.
       Reads of INPUT_CREDIT around the release give the cycle in which the
       abort clears the credit. Credit writes are then taken from 3 cycles
       before that cycle to 3 after it, with 1,000 to 9,000 records of
       credit loaded. A write before it must leave zero, a write in it or
       after it the written value.
   * - ``rule_comp_rd_start``
     - a COMP_RD write in the cycle a job start is checked does not count
       for that check
     - With 64 records unconsumed, a queued INVALID job waits for a slot. A
       COMP_RD write frees one with ENABLE set, or, as the reference, ENABLE
       is written after the slot is freed. JOB_SEQ is read 0 to 18 cycles
       after the write, twice per offset and kind. A read 0 or 1 cycle after
       the COMP_RD write must show the old JOB_SEQ, and the job must not
       start sooner after the COMP_RD write than after the ENABLE write. The
       meetings are the COMP_RD rounds read one cycle before the start that
       the ENABLE write gives.
   * - ``rule_ring_overwrite``
     - a ring write to an entry between head and tail
     - Words 0 and 1 (LLR_SCALE and TAG) of a queued entry are rewritten
       with ENABLE clear, and the job must follow the new words. Then two
       jobs are queued, ENABLE is written, and the second job's two words
       are rewritten 0 to 11 cycles later, while its copy waits behind the
       start spacing of 8 cycles. Its record and LLRs must match the model
       for one of the four mixes of old and new words, and both old and new
       words must be seen. Where both LLR_SCALE values give the same LLRs,
       word 0 is counted as unknown.
   * - ``rule_channel_priority``
     - channel reads take priority over RE reads when both have staging
       space
     - Six jobs of one symbol (20 PRB in the large build, 40 in the small
       one, 12 subcarriers per channel matrix) each start with both staging
       buffers empty, and the memory withholds ARREADY, and its other
       handshakes, on 85% of cycles. No RE burst may be presented ahead of
       the job's first channel burst once 16 cycles have passed since the
       header beat arrived. The 16 cycles allow for a channel request that
       waits for the header's data. A meeting is an RE burst presented
       within 3 cycles of a channel burst being taken, and at least 16
       cycles after the header arrived.
   * - ``rule_irq_set_wins``
     - a set in the cycle of a W1C wins, for ERROR and ABORT_DONE
     - As in ``job_w1c_race``, the interrupt output gives the set latency
       from a record's B response and the clear latency from a W1C. The B
       response of an INVALID job's record (ERROR), or of the job that an
       abort waits for (ABORT_DONE), is then released from 2 cycles before
       the W1C to 2 after it, 40 times. The bit must end set where the set
       comes in the cycle of the W1C or later. For RING_ERROR and COMP_ERROR
       the test measures how close a W1C can follow the refused write and
       checks the outcome of each of 12 pairs.
   * - ``rule_outputs_registered``
     - every output is driven from a flop or a constant
     - After every rising edge of a run of random jobs, an abort and
       register traffic, every input except ``clk``, ``rst_n`` and
       ``test_en`` is twice replaced by random values and the model is
       evaluated with ``clk`` held high. No output may change.
   * - ``rule_test_en``
     - ``test_en`` forces every clock gate open
     - The same seeded run, four rounds of random jobs and an INVALID job
       with PM_IDLE 1 to 4 and GATE_EN set, is made from reset with
       ``test_en`` low and then high. Both runs are checked against the
       model, and in both PM_STATUS must show every fed gate closed after
       each idle gap. The test prints the first cycle in which the ports of
       the two runs differ.
   * - ``rule_re_read_order``
     - RE reads and input credit keep job order behind a paced job that
       waits for credit, while header and channel reads can run ahead
     - A paced job of 2 or 3 symbols is queued with 2 to 4 later jobs, one
       of which is paced in half of the seeds and one DFT-spread in the
       large build, and the memory withholds ARREADY and its other
       handshakes on 10% to 30% of cycles. Credit is
       given in stops: a symbol end of the first job (0 for the end before
       its first symbol), a record inside one of its symbols and a record
       inside the second paced job, with each record written to memory
       before it is credited. At each stop the test waits until INPUT_CREDIT
       holds only the records that cannot be requested (the lone record of a
       two-record beat in the small build) and the held job has issued
       exactly the RE beats its credit allows, then keeps the credit for
       1,000 to 4,000 cycles. It waits at most 200,000 cycles, a limit
       chosen by the test, because ``interface.rst`` gives no time from a
       credit write to the reads it allows. Every AR beat is checked as it is taken. An RE
       beat must come after every RE beat of every older job, a paced RE beat
       after all its records have credit, and a paced symbol's header and
       channel beats after its first record has credit, a credit write
       counting from the cycle after the block took it. Header and channel
       beats of later jobs are counted, not checked (see Specification
       coverage).

Each test runs seeds 1 and 2 on both builds. The figures below come from
``dv/tb/top/run_tests.sh large rule_`` and ``dv/tb/top/run_tests.sh small
rule_`` on commit 32dbd59. All 40 runs pass. In every ``rule_test_en`` run
the ports of the two runs part at the AW of a write burst, which comes one
or two cycles earlier or later with ``test_en`` high, and the runs go on
from there with different timing (``known_issues.rst``).

.. list-table::
   :header-rows: 1

   * - test
     - figure
     - large, seeds 1 and 2
     - small, seeds 1 and 2
   * - ``rule_first_handshake``
     - first writes and reads accepted on the third edge
     - 20 and 20 each, 10 of them together
     - 20 and 20 each, 10 of them together
   * - ``rule_pm_idle_zero``
     - first read with the gates closed after the GATE_EN write, for
       PM_IDLE 0, 1, 2 and 3
     - 2, 2, 3 and 4 cycles
     - 2, 2, 3 and 4 cycles
   * - ``rule_load_high_edges``
     - first read with the new credit and with LOAD_HIGH after the credit
       write, then with RING_HEAD advanced and with LOAD_HIGH after the
       ENABLE write
     - 1 and 3, 13 and 20 cycles
     - 1 and 3, 13 and 20 cycles
   * - ``rule_abort_credit``
     - cycle of the credit clear after the record's B response, then the
       credit writes in that cycle, before it and after it
     - 1, then 6, 19, 11 and 4, 19, 13
     - 1, then 2, 17, 17 and 5, 17, 14
   * - ``rule_comp_rd_start``
     - first read with the job started after the ENABLE write and after the
       COMP_RD write, and the COMP_RD rounds read one cycle earlier
     - 13 and 13 cycles, 2 and 2 rounds
     - 13 and 13 cycles, 2 and 2 rounds
   * - ``rule_ring_overwrite``
     - second job's word 0 seen old and new, word 1 seen old and new,
       copies that mixed them
     - 9, 11, 11, 13, 2 and 10, 9, 11, 13, 6
     - 11, 10, 10, 14, 5 and 12, 11, 11, 13, 5
   * - ``rule_channel_priority``
     - AR order at the start of each job (H header, C channel, R RE), and
       the jobs with an RE burst waiting behind a channel burst
     - HCCCCCCR..., 6 and 6 of 6
     - HCCCR... or HCCCCR..., 3 and 5 of 6
   * - ``rule_irq_set_wins``
     - set latency, clear latency and events set in the cycle of their W1C,
       of 40
     - ERROR 2, 2, 5 and 9, ABORT_DONE 3, 2, 6 and 10
     - ERROR 2, 2, 9 and 8, ABORT_DONE 3, 2, 7 and 6
   * - ``rule_irq_set_wins``
     - closest W1C after a refused RING_TAIL or COMP_RD write
     - 3 cycles after the set
     - 3 cycles after the set
   * - ``rule_outputs_registered``
     - input changes between edges, none of which moved an output
     - 9,188 and 10,850
     - 8,234 and 6,298
   * - ``rule_test_en``
     - cycles after reset with the ports of both runs identical
     - 586 and 1,875
     - 457 and 589

A copy of ``tb_rule_tests.cpp`` with one expectation changed per test, run
on the large build with seed 1, showed that the checks can fail. A credit
write in the abort's completion cycle expected to leave zero, a W1C that
meets the set expected to clear it, a start after COMP_RD required later
than after ENABLE, a LOAD_HIGH start edge of 6 and PM_IDLE 0 expected one
cycle later than 1 each failed at the changed check. ``rst_n`` added to the
inputs that are changed between edges made ``rule_outputs_registered`` fail
at once (``s_axil_awready`` fell), which shows that the probe sees a path
from an input to an output. A first handshake expected on the fourth edge,
a model given the new ring words for every mix, so that more than one mix
matched, and the channel and RE address ranges swapped each failed too, the
last at an RE burst presented 16 cycles after the header beat and ahead of
the first channel burst.

``rule_re_read_order`` runs seeds 1 to 4 on both builds. The figures below
come from ``dv/tb/top/run_tests.sh large rule_re_read_order`` and
``dv/tb/top/run_tests.sh small rule_re_read_order`` with the test of commit
459ae92, and all eight runs pass. The large testbench's model files were
compiled at -O0, because the -O2 build had compiled 3 of its 70 model
files after about 40 minutes on two cores of the loaded machine. The held
jobs stopped before a symbol, inside one and, in most seeds, inside the
second paced job. INPUT_CREDIT
settled at zero at every stop, except at the first stop of small seed 4,
where the lone record of a two-record beat kept 1 record of credit. Every
large seed has a DFT-spread job, paced and held in seeds 3 and 4.

.. list-table::
   :header-rows: 1

   * - figure
     - large, seeds 1 to 4
     - small, seeds 1 to 4
   * - RE beats of later jobs, each after the last RE beat of every older
       job
     - 156, 168, 60, 252
     - 132, 42, 54, 216
   * - header and channel beats of later jobs read ahead of an older job's
       RE beats, of them during a hold
     - 117 (59), 13 (13), 0, 113 (15)
     - 42 (10), 0, 0, 30 (0)
   * - header and channel beats after one of a later job
     - 0 in every seed
     - 0 in every seed

Seeds 5 to 10 of the large build and 5 to 16 of the small build, run by
hand, pass too. In all of these runs a read-ahead during a hold was seen
only while the held job was inside its last symbol, and not at every such
hold.

Three copies of ``tb_rule_tests.cpp``, each built in a scratch copy of the
small testbench and run on seeds 1 to 3, showed that the checks of
``rule_re_read_order`` can fail. With the job order reversed, so that an RE
beat must follow every RE beat of every newer job, each seed failed at the
first RE beat of the paced job. With one RE beat more expected at each stop
than the credit allows, each seed failed 200,000 cycles after the first
stop. With a paced header or channel beat expected only once the whole
symbol has credit, each seed failed at the first header read inside a
partly credited symbol.

Some rules cannot be seen at the ports:

* JOB_SEQ wraps at 2^32, which needs 2^32 jobs and, at one start every 8
  cycles, at least 2^35 cycles. A formal property on the sequence counter,
  or a testbench that loads the counter near 2^32, would check it.
* LOAD_HIGH follows an RE on the 5th edge after the K-best array takes it.
  That handshake is inside the block, so only a testbench that observes it
  can check the count.
* The operand registers of absent layers, antennas and levels do not load.
  The isolation checkers listed in ``units/aly_pm.rst`` are bound in every
  top-level run and assert it there.
* ``rule_outputs_registered`` shows that no input reaches an output without
  an edge. Logic between flops and an output, and the AND of the s_axil
  READY outputs with the synchronized reset, need a check of the netlist.
* The clocks that ``test_en`` forces open do not show at the ports, because
  the units take no input while their registered gate state is low.
  Checking them needs the gated clocks themselves, in a unit testbench of
  ``aly_pm`` or on the netlist.

Outcome tests
~~~~~~~~~~~~~

The tests of ``tb_outcome_tests.cpp`` check rules of ``interface.rst``
whose outcome the other tests accept in more than one form, or do not
reach. Each test sets up cases in which only one outcome meets the rule.

.. list-table::
   :header-rows: 1

   * - test
     - rule
     - how the cases are set up and checked
   * - ``rule_abort_outcome``
     - at an abort, a job whose input has all been passed on completes
       normally, and every other valid job in flight completes ABORTED once
       its outstanding reads and writes have finished
     - Each of six rounds first runs a small job until every byte of its LLR
       streams has been strobed, with every B response held, so its input
       has all been passed on. Even rounds then queue a paced job of 2 or 3
       symbols, credited for 0 to 2 whole symbols and waited on until those
       symbols are written, and an unpaced job behind it, whose RE records
       cannot be requested before the paced job's. Odd rounds queue an
       unpaced job whose read data the memory holds back for 2,000 to 4,000
       cycles, and abort within 300 cycles of its first read. In the large
       build the jobs that are cut are DFT-spread from round 2 on, and so is
       the first job in rounds 2 and 3. The first job must complete OK with
       the model's record and LLRs, the paced job ABORTED with exactly the
       bytes of its credited symbols, the job behind it ABORTED with none,
       and the held job ABORTED. COMP_WR is
       polled while the held job's reads are outstanding and must not count
       its record. Once the records are acknowledged, IRQ_STATUS must hold
       DONE, ERROR and ABORT_DONE, both interrupt outputs must be high, and
       ERROR_INFO must give ABORTED and the slot of the youngest job. No read
       burst may be accepted after ABORT_DONE, and a job queued after each
       abort must match the model.
   * - ``rule_invalid_no_reads``
     - an INVALID job reads no input and writes no LLR
     - Six rounds of 4 to 9 jobs, about 40% of them INVALID with every field
       code of the build and some with two faults, the others random valid
       jobs, about 30% of them paced and credited in steps of 1 to 100
       records, and in the large build some DFT-spread. Every address of an
       INVALID job (RE_BASE, CH_BASE and both LLR bases, with strides up to
       32 KB) lies in a window that no valid job uses. A read burst that
       touches the window fails the run, and so does a strobe there.
   * - ``rule_ring_tail_wrap``
     - the RING_TAIL acceptance rule, RING_ERROR, RING_EMPTY and RING_FULL
       with the head away from zero and past the wrap at 128
     - INVALID jobs move RING_HEAD by 1 to 80 entries per stage, over at
       least 300 jobs. With ENABLE clear, every ring entry is given an
       INVALID descriptor and RING_TAIL is written 40 times in even stages,
       ending with the ring full, and 3 to 12 times in odd stages. The values
       are head + 64, head + 65, one behind the tail, head + 127, small steps
       and random values. Each write must be accepted or refused by the rule
       taken modulo 128, and RING_TAIL, RING_ERROR, ``irq_error``, RING_EMPTY
       and RING_FULL are read after it. ENABLE is then set, and exactly the
       jobs from head to tail must run, in ring order.
   * - ``rule_quiesce_waits``
     - a change of the engine count asked for during a quiesce waits for it
       to end
     - Large build only. Two K-best jobs of 12 to 24 PRB at K = 16 run on
       both engines. Once they write LLRs, the memory withholds WREADY, so
       engine 1 keeps vectors that it cannot pass on. After 3,000 to 5,000
       cycles ENGINE_MODE 1 is written, and ENGINES must read 1 at once. If
       QUIESCE stays set for the next 2,000 cycles, ENGINE_MODE 2 is written,
       and every PM_STATUS read of the 2,000 cycles after it must show
       ENGINES 1 and QUIESCE set. The write port is then released, both
       engines must return, and the jobs must match the model. Of six rounds,
       at least one must hold the quiesce.

Each test runs seeds 1 and 2, ``rule_quiesce_waits`` on the large build and
the others on both builds. The figures below come from
``dv/tb/top/run_tests.sh <build>
'rule_abort_outcome\|rule_invalid_no_reads\|rule_ring_tail_wrap\|rule_quiesce_waits'``
on commit 408de13, for both builds. The whole small suite ran with them on
commit 3f0df85, whose small-build tests draw the same jobs, and again on
commit cd29024, which merges the ``aly_wr`` checker of 9ce4e1a. Both times
131 runs passed and only the two ``rule_abort_outcome`` runs failed, with
the same figures. The test fails on both builds and both seeds
(``known_issues.rst``).

.. list-table::
   :header-rows: 1

   * - test
     - figure
     - large, seeds 1 and 2
     - small, seeds 1 and 2
   * - ``rule_abort_outcome``
     - first jobs completed OK, jobs completed ABORTED as expected
     - 6 and 9, 6 and 9
     - 6 and 9, 6 and 9
   * - ``rule_abort_outcome``
     - held jobs whose ABORTED record COMP_WR counted while their reads
       were outstanding, and the read bursts outstanding then
     - 3 of 3 (16, 10, 6), 3 of 3 (4, 3, 11)
     - 3 of 3 (5, 10, 6), 3 of 3 (4, 3, 5)
   * - ``rule_abort_outcome``
     - ABORT_DONE read as set with reads outstanding, read bursts accepted
       from the answer to an ABORT write to ABORT_DONE
     - 0 and 0, 0 and 0
     - 0 and 0, 0 and 0
   * - ``rule_invalid_no_reads``
     - INVALID jobs of all jobs, paced jobs, read bursts checked
     - 18 of 34, 4, 165 and 17 of 38, 6, 251
     - 22 of 38, 7, 101 and 14 of 33, 5, 121
   * - ``rule_ring_tail_wrap``
     - heads of the sweeps
     - 0, 120, 114 and 0, 60, 15, 90, 47
     - 0, 95, 90, 59 and 0, 120, 80, 18
   * - ``rule_ring_tail_wrap``
     - tail writes accepted, refused and leaving the ring full, jobs run
     - 13, 42, 41, 306 and 32, 65, 31, 359
     - 38, 66, 24, 379 and 26, 65, 42, 338
   * - ``rule_quiesce_waits``
     - rounds with the quiesce held when the reopen was asked for, PM_STATUS
       reads while it was held
     - 6 of 6, 1,599 and 6 of 6, 1,607
     - not run

In every round of ``rule_abort_outcome`` with read data held back, the
ABORTED record was written, acknowledged and counted by COMP_WR while 3 to
16 read bursts of its job were still outstanding, and ABORT_DONE came only
after the last read beat. This holds for the DFT-spread jobs of the large
build as well. Every other outcome that the test checks held.

A copy of ``tb_outcome_tests.cpp`` of commit 408de13 with one expectation
changed, built in a scratch copy of the small testbench (the large one for
``rule_quiesce_waits``) and run on seed 1, showed that the checks can fail.
The first job expected ABORTED, a paced job expected to count one credited
symbol more, and ERROR_INFO expected with the slot of the oldest job each
stopped ``rule_abort_outcome`` at the changed check. A window moved onto
the buffers of the valid jobs, and a copy that turns a quarter of the
window's descriptors valid, stopped ``rule_invalid_no_reads`` at the first
read burst in the window (0x61000000 in the second case). Tail writes
accepted up to head + 65, and distances taken without the modulo, stopped
``rule_ring_tail_wrap`` at head 95, the first head past 64. ENGINES
expected at 2 while the quiesce was held stopped ``rule_quiesce_waits`` at
its first read (PM_STATUS 0x001100F5).

Specification coverage
~~~~~~~~~~~~~~~~~~~~~~

The table maps every rule of ``interface.rst`` that was audited against the
top-level tests to the tests that check it at the ports. "none" means that
no top-level test checks the rule, although a unit testbench or a formal
proof may. Checks made by the memory model or the driver in every job test
are marked "every job test". A rule whose outcome the testbench cannot
observe is listed with the reason.

.. list-table::
   :header-rows: 1

   * - rule
     - section
     - test
   * - BUILD fields equal the build parameters, DFTS_EN and K = 16 bits
     - Builds, Register map
     - ``reg_id``
   * - the small build rejects a DFT-spread job as INVALID with code MODE
     - Builds
     - ``job_invalid`` (small build)
   * - ``irq_done`` follows enabled DONE
     - Ports, Completion and interrupts
     - ``job_w1c_race``, ``job_comp_rd``, ``job_error_mix``
   * - ``irq_done`` follows enabled ABORT_DONE
     - Ports, Completion and interrupts
     - ``job_abort_edge``
   * - ``irq_error`` follows enabled RING_ERROR and COMP_ERROR
     - Ports, Completion and interrupts
     - ``reg_irq``, ``reg_ring_tail``, ``reg_write_rules``
   * - ``irq_error`` follows enabled ERROR
     - Ports, Completion and interrupts
     - ``job_comp_rd``, ``job_error_mix``
   * - ``test_en`` forces every clock gate open
     - Ports
     - ``rule_test_en`` (jobs, protocol and the gate rules with ``test_en``
       high, but the forced clocks themselves are not visible)
   * - every output is driven from a flop or a constant
     - Ports
     - ``rule_outputs_registered`` (no input reaches an output between
       edges, but logic between flops and an output is not visible)
   * - VALID, READY and interrupt outputs low during reset and until the
       first edge after the synchronizer releases
     - Reset
     - every test (checked on every cycle), ``reg_reset_mid_access``
   * - the first AXI4-Lite handshake completes no earlier than the third
       edge after ``rst_n`` rises, and a request presented earlier is served
     - Reset
     - ``rule_first_handshake`` (AR, AW and W on exactly the third edge),
       ``reg_reset_mid_access`` (third to eighth edge),
       ``job_reset_traffic``, ``job_reset_quiesce``, ``pm_gates``
   * - reset returns registers, ring, contexts, completion indices, credit
       and interrupts to their reset state
     - Reset
     - ``reg_reset_values``, ``reg_reset_mid_access``, ``job_reset_traffic``,
       ``job_reset_quiesce``
   * - no write of traffic in flight at reset reaches memory after it
     - Reset
     - ``job_reset_traffic``, ``dfts_reset_traffic``, ``job_reset_quiesce``,
       ``dfts_reset_quiesce``, ``pm_gates`` (every write region closed from
       the cycle ``rst_n`` falls)
   * - reset value of every register
     - Register map
     - ``reg_reset_values``
   * - partial-strobe writes of read-write registers and ring words answer
       SLVERR and change nothing
     - Register map
     - ``reg_bad_access``
   * - partial-strobe writes of read-only and unmapped offsets, IRQ_STATUS,
       CTRL and COMP_RD answer SLVERR and change nothing
     - Register map
     - ``reg_write_rules``
   * - unmapped offsets answer SLVERR and read zero
     - Register map
     - ``reg_bad_access``
   * - full-strobe writes of read-only registers answer OKAY and change
       nothing
     - Register map
     - ``reg_write_rules`` (``reg_id`` checks the value only)
   * - unlisted bits read zero and ignore writes
     - Register map
     - ``reg_rw_fields`` (read-write registers), ``reg_reset_values``,
       ``job_comp_rd`` (ERROR_INFO)
   * - CTRL.ABORT reads zero
     - Register map
     - ``reg_rw_fields``, ``job_abort_edge``
   * - STATUS.BUSY is set exactly while a context bit is set
     - Register map
     - ``job_field_corners``
   * - STATUS RING_EMPTY and RING_FULL
     - Register map, Job ring
     - ``reg_ring_tail``, ``job_invalid``, ``rule_ring_tail_wrap`` (head
       anywhere from 0 to 127)
   * - COMP_BASE[4:0] read zero
     - Register map
     - ``reg_rw_fields``
   * - INPUT_CREDIT adds the written value and saturates at 2^20 − 1
     - Register map, Input pacing
     - ``reg_rw_fields``
   * - an ENGINE_MODE write of 3 is stored as 2
     - Register map
     - ``job_reconfig``
   * - PM_STATUS gate bits of absent units read zero
     - Register map
     - ``job_light_load``, ``pm_gates``
   * - ring word w of entry e at 0x800 + 32 e + 4 w
     - Register map
     - ``reg_ring_window``
   * - the RING_TAIL acceptance rule and RING_ERROR
     - Job ring
     - ``reg_ring_tail`` (head at zero), ``job_invalid`` (head elsewhere, two
       writes), ``rule_ring_tail_wrap`` (head past 64 and past the wrap at
       128, then exactly the jobs from head to tail run)
   * - a job starts only while ENABLE is set
     - Job ring
     - ``reg_ring_tail``, ``job_field_corners``
   * - no job starts while an abort is in progress, even with ENABLE set
     - Job ring, Abort
     - ``job_abort_edge``
   * - a job starts only while fewer than 64 completion slots are taken
     - Job ring, Completion records
     - ``job_comp_lag``
   * - at most one job starts every 8 cycles and at most 8 are in flight
     - Job ring
     - ``job_start_rate`` (polled, with one cycle of slack per read)
   * - an entry belongs to software once RING_HEAD has passed it
     - Job ring
     - ``job_ring_reuse``
   * - sequence numbers from zero, one per job taken
     - Job ring
     - ``job_invalid``, ``job_comp_rd``, every job test (record word 1)
   * - sequence numbers wrap at 2^32
     - Job ring
     - none (needs 2^32 jobs, at least 2^35 cycles)
   * - descriptor fields, memory layouts, LLR order and the codeword split,
       against the model
     - Descriptor, Memory formats
     - ``job_random``, ``job_layers``, ``job_two_codewords``, ``job_corners``,
       ``dfts_sizes`` and the other job tests
   * - header reserved bytes are ignored, CH_STRIDE 0 reuses one block
     - Memory formats
     - ``job_random`` and the other job tests
   * - on a linear or one-layer job KBEST (also 3 or above KBEST_MAX) and SEED
       are ignored
     - Descriptor, Descriptor validation
     - ``job_field_corners``
   * - MOD1 and LLR_BASE1 (also unaligned) are ignored with TWO_CW clear
     - Descriptor, Descriptor validation
     - ``job_random`` (aligned), ``job_field_corners`` (unaligned)
   * - PRB at PRB_LIMIT, SYMBOLS 14, LLR_SCALE 0 and 0xFF accepted and run
     - Descriptor
     - ``job_field_corners``
   * - every field code, the lowest failing code reported
     - Descriptor validation
     - ``job_invalid``
   * - DFTS_LOAD accepts LAYERS · M = 4,800 and DFTS_SIZE accepts M = 3,240
     - Descriptor validation
     - ``dfts_lte_two_codewords``, ``dfts_nr_256qam``
   * - an INVALID job takes a context and a slot, writes no LLR and
       completes in job order
     - Descriptor validation
     - ``job_invalid``, ``job_comp_lag``, ``job_field_corners`` (behind
       valid jobs)
   * - an INVALID job reads no input
     - Descriptor validation, Abort
     - ``rule_invalid_no_reads`` (among valid and paced jobs, every address
       of the INVALID job in a window that no valid job uses)
   * - every LLR byte written once, no strobe outside the streams and records
     - LLR streams
     - every job test (memory model)
   * - LLR bytes written in stream order
     - LLR streams
     - ``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``,
       ``job_credit_race``
   * - one record per job at COMP_BASE + 32 · (n mod 64), in job order
     - Completion records
     - every job test (driver), ``job_comp_rd`` (wrap)
   * - record fields against the model
     - Completion records
     - every job test
   * - WRITE_ERROR over READ_ERROR, with both flags
     - Completion records
     - ``job_error_mix``
   * - ABORTED over READ_ERROR and WRITE_ERROR, with the write-error flag
       and without the read-error flag
     - Completion records
     - ``job_abort_errors``, ``job_abort``
   * - an INVALID job in flight at an abort completes as INVALID with its
       field code
     - Abort
     - ``job_abort_invalid``
   * - a record is issued only after the B responses of its job's LLR writes
     - Completion records, AXI4 memory port
     - ``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``,
       ``job_credit_race``
   * - COMP_WR advances only after the record's B response
     - Completion records
     - every job test (driver)
   * - DONE is set only after the record's B response
     - Completion records
     - ``job_w1c_race`` and the tests that watch ``irq_done`` (``job_random``,
       ``job_invalid``, ``job_comp_lag``, ``job_field_corners`` and others)
   * - COMP_RD writes past COMP_WR are refused with COMP_ERROR
     - Completion records
     - ``reg_comp_rd``, ``job_comp_lag``, ``job_comp_rd``
   * - backward COMP_RD writes are refused, and a write of the current value
       is accepted without COMP_ERROR
     - Completion records
     - ``job_comp_rd``
   * - a paced job reads no RE beat before all its records have credit
     - Input pacing
     - ``job_paced``, ``job_paced_credit``, ``job_credit_race`` (at the
       read data), ``rule_re_read_order`` (at the AR)
   * - one credit taken per paced record, none by unpaced jobs
     - Input pacing
     - ``job_credit_race``, ``rule_re_read_order`` (credit left while a
       paced job is held, also a lone record of a two-record beat)
   * - a paced symbol's header and channel block are read only once its
       first record has credit
     - Input pacing
     - ``job_credit_race`` (at the read data), ``rule_re_read_order`` (at
       the AR)
   * - credit cleared when an abort completes
     - Input pacing, Abort
     - ``job_abort``, ``pm_load``
   * - an INPUT_CREDIT write in the cycle an abort completes sets the credit
     - Input pacing
     - ``rule_abort_credit``
   * - a zero or tiny noise variance is replaced by NOISE_FLOOR
     - Noise floor
     - ``job_corners``, ``job_random``
   * - W1C per bit, and a set in the cycle of a clear wins
     - Completion and interrupts, Requests that meet
     - ``reg_irq``, ``job_w1c_race`` (DONE), ``rule_irq_set_wins``
       (ERROR and ABORT_DONE, as a W1C cannot reach the cycle that sets
       RING_ERROR or COMP_ERROR)
   * - enabling a bit already set raises its interrupt
     - Completion and interrupts
     - ``reg_irq``
   * - DONE on every acknowledged record whatever its status
     - Completion and interrupts
     - ``job_w1c_race``, ``job_comp_rd``, ``job_error_mix``,
       ``rule_abort_outcome`` (ABORTED)
   * - ERROR and ERROR_INFO from the last record that is not OK
     - Completion and interrupts, Register map
     - ``job_invalid``, ``job_comp_rd`` (INVALID), ``job_error_mix`` (every
       status but ABORTED), ``rule_abort_outcome`` (ABORTED after OK
       records)
   * - ERROR_INFO holds the field code of an INVALID job, also after an abort
     - Register map, Abort
     - ``job_abort_invalid``
   * - RING_ERROR and COMP_ERROR set by refused writes
     - Completion and interrupts
     - ``reg_ring_tail``, ``reg_comp_rd``, ``reg_irq``, ``job_comp_rd``
   * - a read error zeroes the beat, the job runs to its end, READ_ERROR
     - Errors
     - ``job_read_error``, ``job_error_mix``
   * - a write error gives WRITE_ERROR without a retry
     - Errors
     - ``job_write_error``, ``job_error_mix``
   * - an error response to a record write is not reported
     - Errors
     - ``job_error_mix``
   * - queued jobs dropped without a sequence number, record or write
     - Abort
     - ``job_abort``, ``job_abort_dfts``, ``dfts_abort``
   * - jobs in flight end ABORTED with a prefix given by the byte counts
     - Abort
     - ``job_abort``, ``job_abort_busy``, ``dfts_abort_busy``,
       ``rule_abort_outcome`` (exact counts of a paced job cut at a symbol
       end)
   * - a job whose input has all been passed on at the abort completes
       normally, every other valid job in flight ABORTED
     - Abort
     - ``rule_abort_outcome`` for the cases whose outcome is certain: a job
       with every LLR byte written must complete OK, a paced job short of
       credit, a job queued behind it and a job whose read data is held back
       must complete ABORTED. Other jobs are accepted with either outcome
       (``known_issues.rst``)
   * - an ABORTED job completes only once its outstanding reads and writes
       have finished
     - Abort
     - ``rule_abort_outcome`` (COMP_WR polled while the reads are held),
       which fails: the record is counted with the reads outstanding
   * - the block stops fetching at an abort
     - Abort
     - ``rule_abort_outcome`` (no read burst accepted after ABORT_DONE; the
       bursts between the ABORT write and ABORT_DONE are counted, not
       bounded, because ``interface.rst`` gives no latency)
   * - ABORTING clears and ABORT_DONE is set once every context is free
     - Abort
     - ``job_abort``, ``reg_rw_fields``, ``job_abort_edge``
   * - jobs queued during an abort start after it if ENABLE is set
     - Abort
     - ``job_abort_edge`` (ENABLE kept), ``job_abort`` (ENABLE written again)
   * - an ABORT write during an abort is ignored
     - Abort
     - ``job_abort_edge``
   * - a read and a write of one register in one cycle, read gives the old
       value
     - Requests that meet
     - ``reg_same_cycle`` (NOISE_FLOOR), ``reg_same_cycle_effects``
       (IRQ_STATUS, INPUT_CREDIT, RING_TAIL, PM_IDLE)
   * - a RING_TAIL write before the ABORT write is dropped, one after it kept
     - Requests that meet
     - ``job_abort``
   * - a ring write to an entry between head and tail
     - Requests that meet
     - ``rule_ring_overwrite`` (each copied word old or new)
   * - an INPUT_CREDIT write in the cycle credit is taken, both count
     - Requests that meet
     - ``job_credit_race`` (the meeting cycle is not observed, a lost update
       shows in the final credit)
   * - a COMP_RD write in the cycle a start is checked
     - Requests that meet
     - ``rule_comp_rd_start`` (against the start after an ENABLE write)
   * - the last job completes in the cycle ABORT is written, no ABORTED
       record
     - Requests that meet
     - ``job_abort_edge`` (release swept over nine cycles, the meeting cycle
       is not observed)
   * - burst ID, type, size, length, 4 KB rule, AxLOCK, AxPROT, AxQOS, AxCACHE
       and alignment
     - AXI4 memory port
     - every job test (memory model)
   * - at most 16 read and 16 write bursts outstanding
     - AXI4 memory port
     - every job test (memory model)
   * - RREADY and BREADY high while a burst is outstanding
     - AXI4 memory port
     - every job test (memory model)
   * - W beats presented without waiting for AWREADY
     - AXI4 memory port
     - ``job_aw_waits_w``
   * - no WVALID before its AW, WLAST on the last beat
     - AXI4 memory port
     - every job test (memory model)
   * - within a job, RE reads and header and channel reads each in symbol
       order, a symbol's header before its channel block
     - AXI4 memory port
     - ``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``,
       ``job_credit_race``
   * - channel reads take priority over RE reads when both have staging
       space
     - AXI4 memory port
     - ``rule_channel_priority`` (the first channel burst of a job, with
       both staging buffers empty)
   * - LLR writes of jobs of one mode issued in job order, and the writes
       of one symbol of one job contiguous among the writes of its
       codeword index
     - AXI4 memory port, Jobs in flight together
     - ``job_field_corners``, ``job_error_mix``, ``job_aw_waits_w``,
       ``job_credit_race``, ``job_mixed_random``
   * - records, COMP_WR and DONE in job order while CP-OFDM jobs overtake
       DFT-spread jobs, also across INVALID jobs and aborts
     - Jobs in flight together
     - ``job_mixed_random``, ``dfts_mixed_traffic``
   * - RE reads and input credit in job order, also behind a paced job that
       waits for credit, and a held paced job reads exactly the RE beats
       its credit allows
     - Jobs in flight together, Input pacing
     - ``rule_re_read_order`` (every AR beat, the large build also with
       DFT-spread jobs)
   * - header and channel reads can run ahead of the RE reads into later
       jobs, and are in job order
     - Jobs in flight together
     - not checked. ``interface.rst`` allows the read-ahead without
       requiring it, and its table gives job order for these reads while
       its text lets the header of an unpaced job pass a paced job that
       waits at a symbol end. ``rule_re_read_order`` counts the header and
       channel beats read ahead of an older job's RE beats and those that
       come after a later job's
   * - gates open on work and close after PM_IDLE with GATE_EN set
     - Power management
     - ``pm_gates``, ``job_light_load``, ``job_paced_credit``
   * - a PM_IDLE of 0 behaves as 1
     - Power management
     - ``pm_gates``, ``rule_pm_idle_zero`` (close edge for PM_IDLE 0 to 3)
   * - with GATE_EN clear every gate of a unit that may be fed stays open
     - Power management
     - ``pm_gates``, ``job_reconfig``, ``pm_quiesce``
   * - engine count per ENGINE_MODE
     - Engine count
     - ``job_reconfig``, ``pm_quiesce``, ``pm_load``
   * - the load sum and the LOAD_HIGH thresholds, also LOW above HIGH
     - Engine count
     - ``pm_load``
   * - LOAD_HIGH on the 7th, 5th and 2nd edge after a start, an RE and a
       credit change
     - Engine count
     - ``rule_load_high_edges`` (start and credit; the RE term is not
       visible at the ports), ``pm_load`` (12 cycles after a change)
   * - quiesce and reopen steps, QUIESCE and the 2-cycle bound
     - Quiesce
     - ``pm_quiesce``
   * - a change requested during a quiesce or reopen waits for it
     - Quiesce
     - ``job_reconfig`` (final engine count only), ``rule_quiesce_waits``
       (a reopen asked for during a quiesce held by the write port; a
       quiesce asked for during a reopen is not placed, because a reopen
       lasts at most 2 cycles)
   * - DFTS_ON while a context holds a valid DFT-spread job
     - Quiesce
     - ``dfts_abort_busy``, ``dfts_reset_quiesce``
   * - DFTS_ON reads zero in a build without the DFT-spread path
     - Quiesce
     - ``pm_gates`` (small build, after reset only)
   * - operand registers of absent layers, antennas and levels do not load
     - Operand isolation
     - none at the ports (the isolation checkers of ``units/aly_pm.rst``
       are bound in every top-level run, and ``perf_target4`` reports the
       enable activity)

Every new check of ``tb_spec_tests.cpp`` was shown to fail by a mutant of
the testbench, built from a copy of ``dv`` and run once on the large build
with seed 1. Each mutant inverts or shifts one expectation, for example a
read-only write expected to answer SLVERR, a COMP_RD write of its own value
expected to be refused, a record error expected to set ERROR, a record
expected before its LLR B responses, RE reads expected in falling symbol
order, or a paced header expected only once its whole symbol has credit.
Every mutant made its test fail at the mutated check. For
``job_aw_waits_w`` the mutant is a memory that never raises AWREADY, and the
test fails at its cycle limit, which shows that a write port waiting for
AWREADY before WVALID is reported and does not hang the regression.

Reference model
---------------

The reference model in ``dv/model`` computes, for one job, the LLR byte
streams and the completion record that the block must write. It is written
from ``interface.rst``, ``numerics.rst`` and the unit sections under
``doc/units``, never from the RTL. It covers CP-OFDM and DFT-spread jobs of
every detector (K-best with and without seed, linear, single layer) on both
builds, and every INVALID job. Every stage is a template on its number type. With
``int64_t`` it is bit-true, with every rounding, saturation and width of the
specification. With ``double`` the same code runs with rounding and
saturation removed, and is the double-precision model of target 3.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``aly_arith.h``
     - ``rnd_s``, ``sat_w``, ``lzc_n``, ``aly_rsqrt`` and ``aly_recip`` with their tables, format widths
   * - ``aly_norm.h``
     - selection of noise variance or NOISE_FLOOR, and sample normalization
   * - ``aly_qam.h``
     - QAM and PAM mapping, C_m, the symbol energy table, bit lookup
   * - ``aly_kbest.h``
     - the search: child order, survivor key, K-way merge, seed path, list entries
   * - ``aly_kb.h``
     - the level arithmetic of ``aly_kb``: scaled triangle, residuals, distance increments
   * - ``aly_llr.h``
     - symbol energy removal, bit minima, clip, scale, saturation, layer un-permutation
   * - ``aly_qr.h``, ``aly_mmse.h``, ``aly_lin.h``
     - sorted QR and rotation, MMSE weights and equalizer, seed slicing and linear LLRs
   * - ``aly_detect.h``
     - one RE through the chain of its job's detector
   * - ``aly_white.h``
     - group inverses, their mean, Σ_w and its factorization, the whitened channel, sample scaling and whitening, bias and gain
   * - ``aly_dfts.h``
     - one DFT-spread symbol: equalization, inverse DFT, whitening, detection of every time sample
   * - ``aly_job.h``, ``aly_memory.h``, ``aly_model.cpp``
     - descriptor fields and validation, beat reads with error zeroing, the job loop, codeword streams and record
   * - ``aly_model_real.h``
     - ``run_job_real``, the job in double precision
   * - ``aly_idft.h``
     - the inverse DFT of ``aly_idft`` for one layer of one symbol, its radix
       plan, twiddle tables and output order
   * - ``aly_model_cli.cpp``
     - command-line front end

``run_job`` takes the memory through a byte callback and asks the
beat-error callback once per 32-byte beat that the job reads. It treats that
callback as a function of the address. A beat with an error reads as zeros,
and the record then has status READ_ERROR and its flag. WRITE_ERROR and
ABORTED depend on the memory port, so the testbench adds them.

Command line
~~~~~~~~~~~~

``aly_model_cli`` reads a job file (or standard input for ``-``) and writes
the record and both LLR streams to standard output or to a second file
argument. The job file holds one item per line, and ``#`` starts a comment
line. Numbers may be decimal or ``0x`` hexadecimal. Memory that no line
writes reads as zero.

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - ``build L R E K P D``
     - NUM_LAYERS, NUM_ANTENNAS, NUM_ENGINES, KBEST_MAX, PRB_LIMIT, DFTS_EN (default: the large build)
   * - ``registers M X C``
     - NOISE_FLOOR mantissa and signed exponent, LLR_CLIP (default 1, −30, 127)
   * - ``descriptor W0 ... W7``
     - the eight descriptor words (required)
   * - ``sequence N``, ``slot S``
     - sequence number and ring slot for the record
   * - ``memory A B0 B1 ...``
     - bytes in hexadecimal, from address A upward
   * - ``error A``
     - the beat holding address A has an error response

The result has a line ``record`` with the eight record words in hexadecimal,
then for each codeword a line ``llr0 N`` or ``llr1 N`` with its byte count,
followed by the N bytes as two's complement hexadecimal, 32 to a line. The
program exits with 1 and a message on standard error if the job cannot be
modelled.

Building and running
~~~~~~~~~~~~~~~~~~~~

Build outputs go to ``build/model``. The QAM check needs py3gpp 0.6.0.

.. code-block:: sh

   mkdir -p build/model
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/aly_model_cli dv/model/aly_model_cli.cpp dv/model/aly_model.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/test_arith dv/tests/model/test_arith.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/test_kbest dv/tests/model/test_kbest.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/test_maxlog dv/tests/model/test_maxlog.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/test_units dv/tests/model/test_units.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/tests/model -o build/model/test_job dv/tests/model/test_job.cpp dv/model/aly_model.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/tests/model -o build/model/test_dfts dv/tests/model/test_dfts.cpp dv/model/aly_model.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/aly_qam_table dv/tests/qam/aly_qam_table.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/test_idft dv/tests/model/test_idft.cpp
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/idft_cli dv/tests/model/idft_cli.cpp
   python3 dv/tests/model/check_idft.py build/model/idft_cli build/model/idft
   pip install py3gpp==0.6.0
   python3 dv/tests/qam/check_qam.py build/model/aly_qam_table
   python3 dv/tests/model/check_cli.py build/model/aly_model_cli build/model/cli
   dv/tests/model/run.sh

Self-checks
~~~~~~~~~~~

Each program prints a line per check and ends with ``N passed, M failed``.
``dv/tests/model/run.sh`` builds and runs all of them and counts a program
that does not build, or a missing tool or package, as a failure.

.. list-table::
   :header-rows: 1

   * - program
     - checks
   * - ``check_qam.py``
     - every bit pattern of every modulation against py3gpp's
       ``nrSymbolModulate``, C_m against its formula, the symbol energy
       table, and the bit lookup that the LLR rule uses
   * - ``test_arith``
     - ``rnd_s`` and ``sat_w`` on both signs, ``lzc_n``, both tables,
       ``aly_rsqrt`` over every table index and exponent parity plus random
       and exhaustive inputs up to 2^20 and over the retained mantissa bits,
       its relative error below 2^−13, ``aly_recip`` likewise with its error
       below 2^−13.85, mantissa ranges, noise-floor selection, and
       normalized samples against v · 2^x / σ
   * - ``test_kbest``
     - at every level, the survivors equal the K smallest children under the
       key (distance, parent rank, child rank), found by enumerating and
       sorting every child of every parent apart from the model's merge,
       for K = 4, 8, 16, every modulation, mixed modulations, random
       triangles, tied keys, residuals midway between two points and lists
       in which every survivor shares a bit; the zigzag from the nearest
       point of ``aly_kb.rst`` against the ranking by residual; every LLR
       sign against the best entry; the seed path in entry 16
   * - ``test_maxlog``
     - double-precision LLRs against max-log LLRs by exhaustive enumeration
       of every symbol vector, where K covers every vector: the list LLRs
       from a QR of the test's own, the model's whole chain (sorted QR,
       rotation, search, LLRs), and for one layer the linear demapper;
       16-QAM cases also show that the uncorrected augmented metric gives
       different LLRs
   * - ``test_units``
     - the sorted QR against a Gram-Schmidt in double precision, with every
       bound and the ordering rule of ``aly_qr.rst``, over random, identical,
       weak and saturated channels; the MMSE estimate, bias and gain against
       a direct solve of G x = H̃^H ỹ (within 2 · 10^−3, because the MMSE
       section states no bound); the linear decision against the nearest point, the pair form
       of ``aly_lin.rst`` against its step 5, and linear LLRs against SINR
       times the metric difference
   * - ``test_job``
     - every descriptor field code and the lowest-code rule, the INVALID
       record, sent bits against LLR signs at high SNR for every modulation,
       K, granularity, one and two codewords, seed, linear jobs, a shared
       channel block and the small build, zero noise, saturated samples and
       identical columns, READ_ERROR with zeroed beats, the linear decision
       in every seeded list, every LLR sign against the best entry, the best
       entry against the linear decision on orthogonal channels, and
       bit-true against double precision
   * - ``test_dfts``
     - a known answer in both modes: with layer l alone on antenna l at gain
       g_l, no noise on the samples and a noise variance of one in the
       header, every QPSK LLR is ±2 g_l², checked within 1% in double
       precision and within 2 in the bit-true model for 1 to 4 layers,
       K-best (K = 16, with and without seed) and linear, M = 12, 60 and
       300; bit-true against double precision on 24 random DFT-spread jobs
       of 1 to 270 PRB; y, H and σ² scaled together by 2^−4, 2^−1, 2^3 and
       2^6 give identical bit-true LLRs, and double LLRs within 10^−9, in
       both modes (C3); READ_ERROR with zeroed beats; the double-precision
       whitening against a direct computation with the test's own matrix
       inverse (D, Hw^H Hw against Φ Σ_w^−1 Φ, Hw^H w against
       Φ Σ_w^−1 xs, the scaled samples against a direct inverse DFT, bias
       and gain), within 10^−9; the seed rule (below)
   * - ``check_cli.py``
     - job files written from Python through ``aly_model_cli``: record
       fields, stream lengths, LLR signs, a beat error and an INVALID job
   * - ``test_idft``
     - the 53 sizes and their radix plans (1,200 and 3,240 as listed in
       ``numerics.rst``), the output positions as a permutation, the kernel
       constants against their table, QW and STEP_M against their formulas,
       W(0) exact; the impulse at subcarrier 0, the constant input and
       single tones at M/4, M/2 and 3M/4 exactly; a tone at a random
       subcarrier, and uniform, Gaussian, saturated and QAM data
       at every size within 2^−9 of a direct sum in long double, bit-true
       against double within 2^−9, and double within 10^−12; no output
       saturation; zero input, inputs of ±1 and a layer 24 dB weaker, and a
       doubled input that adds exactly one to E with the same mantissas
   * - ``check_idft.py``
     - inputs drawn by NumPy through ``idft_cli`` against
       ``numpy.fft.ifft`` times M, at every size

The seed rule is checked as follows. With seeding on, every final list
must hold the linear decision, which ``test_dfts`` slices itself from the
estimate and bias that ``aly_lin`` receives (x̂_l/μ_l in CP-OFDM, x̂_l/Φ_ll
in DFT-spread), to the nearest point with ties to the smaller and clamped
to the constellation, in units of C_m in the bit-true model and of the
exact c_m in double precision. It runs in both modes and both precisions, on random
vectors and on three corner cases, with K of 4, 8 and 16 and mixed
modulations.

.. list-table::
   :header-rows: 1

   * - case
     - CP-OFDM vectors
     - DFT-spread time samples
     - missing
   * - random channel and noise
     - 3,000
     - 3,480
     - 0
   * - two identical channel columns
     - 1,000
     - 1,392
     - 0
   * - K = 4, 256-QAM, strong diagonal channel, so that all K survivors
       share a bit (every list is checked to reach this)
     - 1,000
     - 1,392
     - 0
   * - zero noise variance, every channel and sample component saturated
     - 1,000
     - 1,392
     - 0

Each count holds for the bit-true and for the double-precision model, and
every LLR sign agrees with the best entry in all of them. On a copy of the
model whose search drops the seed path, the check fails in the random, the
identical-column and the saturated rows, which then miss 49 to 1,282
decisions each. The shared-bit row still passes there, because at its SNR
the best entry is the linear decision.

Inverse DFT
~~~~~~~~~~~

``aly_idft.h`` gives the transform of one layer of one symbol:

.. code-block:: c++

   template <typename T>
   int idft_layer(const std::vector<T>& x_re, const std::vector<T>& x_im,
                  std::vector<T>& z_re, std::vector<T>& z_im,
                  IdftStats* stats = nullptr);

``x`` holds the M subcarriers as ``eq_t`` integers (14 fraction bits), ``z``
receives the M mantissas in natural order t = 0 … M − 1, and the return
value is the block exponent E, so that Z_t = z_t · 2^(E − 14). With
``int64_t`` the passes apply every rounding, saturation and table of
``numerics.rst``, and QW and STEP_M are computed from their formulas in the
model, not taken from the generated RTL tables. With ``double`` the same
passes run with the same block-exponent rule (applied to the integer part
of the peak) and with every rounding and saturation removed, and the kernel
constants and twiddles are the exact cosines and sines, so the result is
the exact transform to within 10^−12. ``idft_plan`` and ``idft_passes``
give the radices in pass order and the pass count of a size,
``idft_sizes`` lists the 53 sizes, and ``IdftStats`` returns the shift of
every pass and counts the outputs that saturate.

The table gives the largest normalized error ‖z · 2^(E − 14) − Z‖ / ‖Z‖ of
the bit-true model per size against ``numpy.fft.ifft`` times M, over five
inputs per size drawn by NumPy (uniform full scale, Gaussian, saturated,
QAM levels and a single full-scale subcarrier), with the input that gave
it. It was measured by
``python3 dv/tests/model/check_idft.py build/model/idft_cli build/model/idft``,
which ``dv/tests/model/run.sh`` runs. The limit of ``numerics.rst`` is 2^−9,
and every size meets it. The worst case is 2^−9.89, at 2,304 with a single tone,
and 2^−10.15 over the random inputs alone, at 3,240.

.. list-table::
   :header-rows: 1

   * - M
     - radices
     - worst error
     - input
   * - 12
     - 4, 3
     - 2^−11.44
     - gauss
   * - 24
     - 4, 2, 3
     - 2^−11.12
     - saturated
   * - 36
     - 4, 3, 3
     - 2^−10.84
     - uniform
   * - 48
     - 4, 4, 3
     - 2^−10.91
     - tone
   * - 60
     - 4, 3, 5
     - 2^−10.81
     - gauss
   * - 72
     - 4, 2, 3, 3
     - 2^−10.58
     - uniform
   * - 96
     - 4, 4, 2, 3
     - 2^−10.59
     - tone
   * - 108
     - 4, 3, 3, 3
     - 2^−10.46
     - tone
   * - 120
     - 4, 2, 3, 5
     - 2^−10.71
     - qam
   * - 144
     - 4, 4, 3, 3
     - 2^−10.68
     - gauss
   * - 180
     - 4, 3, 3, 5
     - 2^−10.19
     - tone
   * - 192
     - 4, 4, 4, 3
     - 2^−10.59
     - tone
   * - 216
     - 4, 2, 3, 3, 3
     - 2^−9.94
     - tone
   * - 240
     - 4, 4, 3, 5
     - 2^−10.62
     - tone
   * - 288
     - 4, 4, 2, 3, 3
     - 2^−10.43
     - gauss
   * - 300
     - 4, 3, 5, 5
     - 2^−10.56
     - qam
   * - 324
     - 4, 3, 3, 3, 3
     - 2^−10.50
     - saturated
   * - 360
     - 4, 2, 3, 3, 5
     - 2^−10.47
     - uniform
   * - 384
     - 4, 4, 4, 2, 3
     - 2^−10.66
     - gauss
   * - 432
     - 4, 4, 3, 3, 3
     - 2^−10.20
     - tone
   * - 480
     - 4, 4, 2, 3, 5
     - 2^−10.57
     - uniform
   * - 540
     - 4, 3, 3, 3, 5
     - 2^−10.39
     - saturated
   * - 576
     - 4, 4, 4, 3, 3
     - 2^−10.48
     - saturated
   * - 600
     - 4, 2, 3, 5, 5
     - 2^−10.46
     - saturated
   * - 648
     - 4, 2, 3, 3, 3, 3
     - 2^−10.36
     - saturated
   * - 720
     - 4, 4, 3, 3, 5
     - 2^−10.42
     - qam
   * - 768
     - 4, 4, 4, 4, 3
     - 2^−10.67
     - saturated
   * - 864
     - 4, 4, 2, 3, 3, 3
     - 2^−10.29
     - gauss
   * - 900
     - 4, 3, 3, 5, 5
     - 2^−10.10
     - tone
   * - 960
     - 4, 4, 4, 3, 5
     - 2^−10.18
     - tone
   * - 972
     - 4, 3, 3, 3, 3, 3
     - 2^−10.33
     - tone
   * - 1,080
     - 4, 2, 3, 3, 3, 5
     - 2^−10.30
     - uniform
   * - 1,152
     - 4, 4, 4, 2, 3, 3
     - 2^−10.20
     - qam
   * - 1,200
     - 4, 4, 3, 5, 5
     - 2^−10.32
     - gauss
   * - 1,296
     - 4, 4, 3, 3, 3, 3
     - 2^−10.35
     - saturated
   * - 1,440
     - 4, 4, 2, 3, 3, 5
     - 2^−10.10
     - tone
   * - 1,500
     - 4, 3, 5, 5, 5
     - 2^−10.10
     - tone
   * - 1,536
     - 4, 4, 4, 4, 2, 3
     - 2^−10.47
     - uniform
   * - 1,620
     - 4, 3, 3, 3, 3, 5
     - 2^−10.26
     - saturated
   * - 1,728
     - 4, 4, 4, 3, 3, 3
     - 2^−10.36
     - saturated
   * - 1,800
     - 4, 2, 3, 3, 5, 5
     - 2^−10.20
     - tone
   * - 1,920
     - 4, 4, 4, 2, 3, 5
     - 2^−10.02
     - tone
   * - 1,944
     - 4, 2, 3, 3, 3, 3, 3
     - 2^−10.14
     - tone
   * - 2,160
     - 4, 4, 3, 3, 3, 5
     - 2^−10.04
     - tone
   * - 2,304
     - 4, 4, 4, 4, 3, 3
     - 2^−9.89
     - tone
   * - 2,400
     - 4, 4, 2, 3, 5, 5
     - 2^−10.23
     - saturated
   * - 2,592
     - 4, 4, 2, 3, 3, 3, 3
     - 2^−10.20
     - gauss
   * - 2,700
     - 4, 3, 3, 3, 5, 5
     - 2^−10.15
     - tone
   * - 2,880
     - 4, 4, 4, 3, 3, 5
     - 2^−10.16
     - tone
   * - 2,916
     - 4, 3, 3, 3, 3, 3, 3
     - 2^−10.18
     - gauss
   * - 3,000
     - 4, 2, 3, 5, 5, 5
     - 2^−10.23
     - gauss
   * - 3,072
     - 4, 4, 4, 4, 4, 3
     - 2^−10.25
     - tone
   * - 3,240
     - 4, 2, 3, 3, 3, 3, 5
     - 2^−10.15
     - qam

DFT-spread model
~~~~~~~~~~~~~~~~

A DFT-spread job is modelled one symbol at a time, along the path of
``microarchitecture.rst``. Every subcarrier is equalized with the MMSE
weights of its group as in CP-OFDM, and the group inverses G^−1 of the
symbol are summed. ``idft_layer`` (`Inverse DFT`_) transforms the M estimates of each
layer to time mantissas and a block exponent. ``white_solve`` then forms D, Φ,
Σ_w, its factor and the whitened channel once per symbol, and
``white_apply`` scales and whitens every time sample. Each sample is then
detected as a CP-OFDM RE whose group serves the whole symbol: the whitened
channel is decomposed once, and every whitened sample is rotated and
searched. The scaled estimate, with bias Φ_ll and gain 1/D_ll, feeds the
seed and the linear LLRs. Linear and single-layer jobs skip the
factorization. The LLRs of a symbol leave in time order, t = 0 to M − 1,
and are split into codewords as in CP-OFDM.

In double precision the loading of 2^−24 and the pivot clamp are kept, as
``numerics.rst`` requires, and so is the floor at zero on the diagonal of
Σ_w. The upper limits of 2^24 on γ_ll and D_ll are treated as format
saturations and dropped, like every other saturation.

Fixed-point loss
----------------

The bit-true model must lose at most 0.3 dB against the double-precision
model (``run_job_real``) at an uncoded bit error rate of 10^−2, with 4
layers and 8 receive antennas, for 64-QAM and 256-QAM, at low, medium and
high delay spread, in CP-OFDM and in DFT-spread mode. The measurement runs both models on exactly the same
memory images, takes the sign of every LLR as the hard decision, and counts
bit errors against the transmitted bits. The sources are in
``dv/tests/target3``.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``channel.py``
     - NumPy channel, data and noise generator, and the writer of job files
       in the memory format of ``interface.rst``
   * - ``fxp_loss.cpp``
     - driver that links the model, runs every job file in both precisions
       and prints its bit and error counts
   * - ``run.py``
     - runner that builds the driver, sweeps SNR, interpolates and judges

Channel and data
~~~~~~~~~~~~~~~~

Every job is a K-best CP-OFDM job with SEED set, K = 8, G = 2, one codeword,
LLR_SCALE 0x10 (1.0) and LLR_CLIP 127. It covers 4 PRBs and 14 symbols, and
every symbol has its own channel block holding an independent channel
draw. A batch is 8 such jobs (5,376 REs), and the same batch is written at
every SNR point with the same channel, bits and unit noise, so the curves
are smooth in SNR.

The channel of each tap is a Kronecker-correlated Rayleigh matrix
R_rx^1/2 W R_tx^1/2, where W has independent unit-variance complex Gaussian
entries. Both correlation matrices are exponential, with element (i, j)
equal to ρ^|i − j|, ρ = 0.5 among the 8 receive antennas and ρ = 0.3
among the 4 transmit antennas, one layer per antenna and no precoding. The
tap powers are normalized to a sum of one, and the tap delays are rounded
to the sample grid of a 2,048-point FFT at 15 kHz subcarrier spacing
(30.72 MHz). The channel of each subcarrier is the sum of the taps at that
frequency, with the allocation centred on DC. Each layer is sent at power
1/4, so the received signal power per antenna is one and the SNR is the
per-antenna SNR, 10 log10(1/σ²).

.. list-table::
   :header-rows: 1

   * - delay spread
     - profile
     - delays (ns)
     - powers (dB)
   * - low
     - Pedestrian A
     - 0, 110, 190, 410
     - 0, −9.7, −19.2, −22.8
   * - medium
     - Vehicular A
     - 0, 310, 710, 1090, 1730, 2510
     - 0, −1, −9, −10, −15, −20
   * - high
     - Pedestrian B
     - 0, 200, 800, 1200, 2300, 3700
     - 0, −0.9, −4.9, −8.0, −7.8, −23.9

The profiles are those of Recommendation ITU-R M.1225, "Guidelines for
evaluation of radio transmission technologies for IMT-2000", Annex 2, which
"Detection algorithms and FPGA implementations for SC-FDMA uplink
receivers" also uses (Chapter 4, Table 2).

By default the stored channel estimate of a group is the mean of the true
channel over its two subcarriers, as an estimator feeding G = 2 would give.
At high delay spread this leaves an estimation error on every subcarrier,
which flattens the 256-QAM curve near 10^−2 to about 0.1 decade per dB,
against 0.3 at low delay spread. With
``--estimate exact`` the true channel is instead held at the first
subcarrier's value over each group, and the estimate equals it.

DFT-spread cases use the same channels, estimates, SNR and job settings
with MODE set. Each DFT-spread job covers 32 PRBs (M = 384, an LTE-A PUSCH
allocation) and 14 symbols, so a batch is one job of 5,376 time samples,
the same count as a CP-OFDM batch. The data symbols of each layer and
symbol are sent in time and spread over the allocation by the unitary DFT
X_k = M^−1/2 Σ_t x_t e^(−j2πkt/M) before the channel. The detector's
inverse transform then returns them in time order, which is also the order
of their bits in the LLR stream.

Samples are rounded to 16-bit I and Q with one exponent per symbol for the
REs and one for the channel, each the smallest that fits the largest
component. The noise variance is written as a 16-bit mantissa between
2^15 and 2^16 and its exponent. NOISE_FLOOR is set to 10^−3 of the mean
received power per antenna (1 + σ²), as "Noise floor" in ``interface.rst``
advises, so the floor takes over above an SNR of about 30 dB.

Counting and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~

A negative LLR decides 1 and a positive one 0. A zero LLR counts as half an
error in either precision, because it gives the decoder no decision. The
sweep has nine points 0.5 dB apart around a centre fixed per case. The SNR
at 10^−2 is interpolated linearly in log10(BER) between the two points that
bracket it, separately for each precision, and the loss is
SNR_fixed − SNR_double. Job j of batch b of case c (0 to 5 for CP-OFDM and
6 to 11 for DFT-spread, in the order of the result tables) uses seed 100000 (c + 1) + 100 b + j for NumPy's
``default_rng``.

Running
~~~~~~~

.. code-block:: sh

   dv/tests/target3/run.py                                  # quick, both modes, 6 batches, 7 points, about four minutes
   dv/tests/target3/run.py --mode full --waveform cp        # 16 batches, 9 points, three to five minutes
   dv/tests/target3/run.py --mode full --waveform dfts      # 16 batches, 9 points, about ten minutes
   dv/tests/target3/run.py --mode full --kbest 16 --estimate exact

The runner builds ``build/target3/fxp_loss`` with g++ unless you pass
``--no-build``, runs at most three processes, prints each batch as it
finishes, then the BER of every point and the loss of every case. It ends
with ``N passed, M failed`` over the cases run (six per mode, both modes
unless ``--waveform`` selects one) and exits non-zero if a loss
is above 0.3 dB, a curve does not cross 10^−2 within its sweep, the driver
does not build or a job fails. ``--llr-scale`` and ``--prb`` change the
descriptor's LLR_SCALE and the allocation of each CP-OFDM job (the batch
stays at 32 PRBs), and ``--dfts-prb`` the allocation of each DFT-spread job,
which must be a DFT-spread size. The quick mode suits a regression. The figures below come from
the full mode.

Results
~~~~~~~

Every full-mode point holds 2,064,384 bits for 64-QAM and 2,752,512 bits
for 256-QAM, so about 20,000 and 27,000 errors per precision near
10^−2. The CP-OFDM figures below were measured with
``dv/tests/target3/run.py --mode full`` before the DFT-spread cases were
added. The CP-OFDM cases keep their seeds, and the model gives the same
error counts as before on CP-OFDM job files.

.. list-table::
   :header-rows: 1

   * - modulation
     - delay spread
     - SNR double (dB)
     - SNR fixed (dB)
     - loss (dB)
     - result
   * - 64-QAM
     - low
     - 19.76
     - 19.81
     - 0.049
     - pass
   * - 64-QAM
     - medium
     - 20.00
     - 20.05
     - 0.052
     - pass
   * - 64-QAM
     - high
     - 20.46
     - 20.51
     - 0.051
     - pass
   * - 256-QAM
     - low
     - 25.64
     - 25.69
     - 0.050
     - pass
   * - 256-QAM
     - medium
     - 26.61
     - 26.66
     - 0.045
     - pass
   * - 256-QAM
     - high
     - 29.69
     - 29.72
     - 0.030
     - pass

Every case meets the 0.3 dB limit. The other settings below were measured
with the same seeds and the options given.

.. list-table::
   :header-rows: 1

   * - options
     - 64-QAM low, medium, high (dB)
     - 256-QAM low, medium, high (dB)
   * - ``--estimate exact``
     - 0.050, 0.052, 0.048
     - 0.050, 0.062, 0.053
   * - ``--kbest 16``
     - 0.049, 0.053, 0.052
     - 0.050, 0.045, 0.030
   * - ``--kbest 16 --estimate exact``
     - 0.050, 0.052, 0.049
     - 0.050, 0.062, 0.054
   * - ``--llr-scale 255``
     - −0.001, 0.003, 0.001
     - −0.001, 0.001, 0.001
   * - ``--prb 32``
     - 0.060, 0.053, 0.046
     - 0.055, 0.036, 0.025

The loss is almost all the rounding of the LLR output. At LLR_SCALE 1.0 one
LLR step is one noise variance, and about 0.7% of the fixed-point LLRs near
10^−2 round to zero. At the largest scale (255, that is 15.94) the loss
falls to within 0.003 dB of zero, so the formats before the LLR output cost
less than 0.01 dB. K = 16 moves the SNR at 10^−2 by less than 0.01 dB
against K = 8 in every case. Allocations of 32 PRBs per job, with their
wider spread of channel gains under one exponent, give losses within
0.02 dB of the 4-PRB figures.

Note that the 256-QAM case at high delay spread crosses 10^−2 near 29.7 dB
with the averaged estimate, where NOISE_FLOOR is about to take over and the
curve is flat. Its loss in dB is therefore the least well conditioned of
the six. With the exact estimate the same case crosses at 25.6 dB on a
steep curve and loses 0.053 dB.

The DFT-spread figures below were measured with
``dv/tests/target3/run.py --mode full --waveform dfts``.

.. list-table::
   :header-rows: 1

   * - modulation
     - delay spread
     - SNR double (dB)
     - SNR fixed (dB)
     - loss (dB)
     - result
   * - 64-QAM
     - low
     - 20.16
     - 20.20
     - 0.045
     - pass
   * - 64-QAM
     - medium
     - 20.90
     - 20.96
     - 0.052
     - pass
   * - 64-QAM
     - high
     - 21.51
     - 21.55
     - 0.041
     - pass
   * - 256-QAM
     - low
     - 26.00
     - 26.04
     - 0.046
     - pass
   * - 256-QAM
     - medium
     - 27.43
     - 27.48
     - 0.049
     - pass
   * - 256-QAM
     - high
     - 29.96
     - 29.99
     - 0.027
     - pass

Every DFT-spread case meets the 0.3 dB limit as well. As in CP-OFDM, the 256-QAM case
at high delay spread crosses 10^−2 near 30 dB, where NOISE_FLOOR takes
over, and is the least well conditioned.

The figures hold for the bit-true model. The top-level testbench holds the
RTL of the large build to that model byte for byte in both modes.

Code coverage
-------------

The testbench builds of ``make test`` count coverage, and ``make coverage``
reports it. Verilator instruments every basic block of the RTL
(``--coverage-line``), so each arm of an ``if``, ``case`` or ``?:`` is counted
as well as the statements in it, and it counts the cover points of the
checkers (``--coverage-user``). ``dv/coverage/scope.vlt`` turns line coverage
off in ``rtl/checkers`` and ``dv``, so that only the RTL is measured and the
checkers add no counters. Every passing run writes its own file, and a
failing run writes none. The top-level testbench and ``tb_unit.h`` clear the
counts when they first assert reset, because the random state that the
top-level testbench clocks before it reaches branches that no stimulus
does.

.. list-table::
   :header-rows: 1

   * - file or folder
     - contents
   * - ``build/top/<build>/coverage/<test>_<seed>.dat``
     - one top-level run
   * - ``build/unit/coverage/<test>_<seed>.dat``
     - one unit run (``small_`` before the test for the small aly_mmse build)
   * - ``build/test/coverage/<suite>.dat``, ``runs.txt``
     - the runs of one suite (``top_large``, ``top_small``, ``unit``) merged
       by ``scripts/run_tests.sh``, and how many there were
   * - ``build/coverage/merged.dat``
     - the three suites merged by ``make coverage``
   * - ``build/coverage/annotated``
     - every source with its counts, from ``verilator_coverage --annotate``
   * - ``build/coverage/missed.txt``
     - every line and branch point of the RTL that no run reached
   * - ``dv/coverage/exclusions.tsv``
     - code left out of the figures, with the reason for each entry
   * - ``dv/coverage/cover_points.tsv``
     - the cover points that must be hit, with the test of the test plan that
       aims at each

The coverage builds are verilated with ``-fno-split``, which keeps every
``always_comb`` block whole. Without it, Verilator 5.052 splits a block that
has no branch left at run time into its single statements, as the
Verilator issue "Block splitting alters side effects" describes. The line
counter of the block reads no signal, so it lands in a process of its own
that runs only in the evaluation at time 0, and the block reads as never
run once the counts are cleared at reset. Blocks that loop over a constant
table, such as those of the ``aly_mmse_step`` submodules and the
``aly_white`` solver, are the main case, because the loop and its case or
``if`` on table entries are folded away. The bodies of functions called
from continuous assignments (``path_addr``, ``list_addr``, ``slot_used``)
and of ``pivot_early`` were lost in the same way, and they are counted and
reached now, so they are no longer excluded. A one-module example clocked
seven times after the counts were cleared shows the effect.

.. list-table::
   :header-rows: 1

   * - ``always_comb`` block of the example
     - count without ``-fno-split``
     - count with ``-fno-split``
   * - loop of four over a constant table
     - 0 (body 0)
     - 7 (body 28)
   * - one assignment
     - 0
     - 7
   * - one ``if`` on a register bit
     - 7
     - 7

``-fno-split`` also leaves some false combinational loops that splitting
would have removed, which Verilator reports as UNOPTFLAT and settles by
evaluating the loop again. Builds without
coverage still split.

Running
~~~~~~~

``scripts/run_tests.sh`` sets ``ALY_COVERAGE=1`` for ``dv/tb/top/build.sh``
and ``dv/tb/run_unit_tests.sh`` unless you set it to 0. You can also pass it
to either script yourself. ``make coverage`` uses the coverage that ``make
test`` left in ``build/test/coverage`` and runs ``make test`` first if there
is none, so in CI it only merges and reports. It prints the passing runs of
each suite, the totals of each build's top-level runs on their own, the
exclusions with the number of points each removes, the lines and branches
of every folder of ``rtl/`` (checkers left out) and in total, and every
cover point with its test and count.

A line counts as covered when a block that contains it ran. A branch is an
arm of an ``if``, ``case`` or ``?:``, including an ``if`` without ``else``,
whose missing arm counts too. Points are summed over instances, both
builds and every run, so a line that only the large build reaches is
covered. Code that no build elaborates, such as the macro branch of the RAM
wrappers without ``ALY_ASAP7``, has no points and is in neither count.

The target fails when lines or branches are below 90%, when a cover point
was never hit or is absent from the data, when a suite left no coverage or
its merged file is missing, or when an exclusion matches no point. The 90%
applies to the merged count of both builds, because the requirement sets
it for the RTL as a whole. The totals of each build's top-level runs are
printed for information and do not fail the target. A failure named in
``dv/known_failures.txt`` as ``coverage lines``, ``coverage branches`` or
``coverage <cover point>`` is printed as a known failure and does not fail
the target.

The mutants start from the testbench builds that ``make test`` leaves, so
they are built with the counters too. Their runs write no coverage file,
and ``make coverage`` never reads them.

Exclusions
~~~~~~~~~~

Each row of ``dv/coverage/exclusions.tsv`` names a file and either the
whole file, a line range or a function, whose lines are found in the source,
so that the entry follows the function when lines move. The report prints
every entry with its reason and the number of points it removes. Only code
that Verilator never counts at run time is excluded. The RAM wrappers in
``rtl/common`` need no entry, because the tests reach every line of their
behavioural models.

.. list-table::
   :header-rows: 1

   * - file
     - functions
     - reason
   * - ``rtl/lin/aly_lin.sv``
     - ``build_pair_rom``, ``pam_value``
     - evaluated at elaboration for the constant table of nearest points
   * - ``rtl/mmse/aly_mmse_step.sv``, ``rtl/mmse/aly_mmse_step_scale.sv``
     - ``op_count``, ``op_list``, ``lanes_needed``, ``schedule``,
       ``op_ready``, ``entry_ready``, ``row_ready``, ``inv_ready``,
       ``max_of``, ``op_phases``, ``op_final``, and in the second file
       ``value_flags``, ``value_index``
     - evaluated at elaboration for the constant operation schedule
   * - ``rtl/kb/aly_kb_pkg.sv``
     - ``row_width``, ``path_width``
     - evaluated at elaboration for RAM widths

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
``rtl/checkers/aly_top_cover.sv``, bound to ``aly_top`` in both builds by
``aly_top_bind.sv``. None counts before the first reset. The conditions
that need the cycle before a reset sample it in flops that the reset does not
clear.

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - test
   * - ``c_reg_id_write``
     - a write to ID is executed
     - ``reg_id``
   * - ``c_reg_reset_after_write``
     - reset asserted while LLR_CLIP, ENGINE_MODE or PM_IDLE differs from its
       reset value
     - ``reg_reset_values``
   * - ``c_reg_credit_saturated``
     - INPUT_CREDIT at its maximum
     - ``reg_rw_fields``
   * - ``c_reg_read_slverr``, ``c_reg_write_slverr``
     - an SLVERR read or write response
     - ``reg_bad_access``
   * - ``c_ring_window_write``, ``c_ring_window_read``
     - a ring RAM write or read from the register port
     - ``reg_ring_window``
   * - ``c_ring_full``, ``c_ring_error``
     - 64 jobs between head and tail; a refused RING_TAIL write
     - ``reg_ring_tail``
   * - ``c_comp_error``
     - a refused COMP_RD write
     - ``reg_comp_rd``
   * - ``c_irq_done``, ``c_irq_error``
     - each interrupt output high
     - ``reg_irq``
   * - ``c_reg_reset_mid_access``
     - reset asserted with a read or write open on the register port
     - ``reg_reset_mid_access``
   * - ``c_reg_read_before_write``
     - a read and a write of one register executed in one cycle, the read
       returning the value before the write
     - ``reg_same_cycle``
   * - ``c_job_invalid``
     - an INVALID record written
     - ``job_invalid``
   * - ``c_job_comp_full``
     - a job waits in the ring because 64 records are unconsumed
     - ``job_comp_lag``
   * - ``c_job_done_w1c_race``
     - DONE set and cleared by a W1C in the same cycle
     - ``job_w1c_race``
   * - ``c_job_kbest_seed``, ``c_job_linear``
     - a seeded K-best job and a linear job started
     - ``job_random``
   * - ``c_job_two_codewords``
     - a job with two codewords of unequal modulation started
     - ``job_two_codewords``
   * - ``c_job_back_to_back``
     - four or more valid jobs in flight
     - ``job_back_to_back``
   * - ``c_job_dfts``
     - a DFT-spread job started
     - ``job_dfts``
   * - ``c_job_read_error``, ``c_job_write_error``
     - a READ_ERROR and a WRITE_ERROR record written
     - ``job_read_error``, ``job_write_error``
   * - ``c_job_aborted``, ``c_job_abort_done``
     - an ABORTED record written; ABORT_DONE set
     - ``job_abort``
   * - ``c_job_abort_dfts``
     - an abort with a DFT-spread job in flight
     - ``job_abort_dfts``
   * - ``c_job_reset_traffic``
     - reset asserted with a memory port channel valid
     - ``job_reset_traffic``
   * - ``c_job_paced_wait``
     - a paced job in flight with INPUT_CREDIT at zero
     - ``job_paced``, ``job_paced_credit``
   * - ``c_job_gate_reopen``
     - aly_rd's gate opens again after it closed
     - ``job_light_load``
   * - ``c_job_linear_fine``
     - a linear job with LLR_SCALE of 4.0 or more started
     - ``job_linear_fine``
   * - ``c_job_one_layer``
     - a single-layer job started
     - ``job_layers``
   * - ``c_job_mod_k_change``
     - a job started with a K and modulation other than the job before
     - ``job_mod_k_change``
   * - ``c_job_mode_change_busy``
     - ENGINE_MODE changed with a job in flight
     - ``job_reconfig``
   * - ``c_job_abort_quiesce``
     - an abort during an engine quiesce
     - ``job_abort_busy``
   * - ``c_job_reset_quiesce``
     - reset asserted during a quiesce
     - ``job_reset_quiesce``
   * - ``c_pm_all_gates_closed``
     - every gate closed
     - ``pm_gates``
   * - ``c_pm_load_high``
     - LOAD_HIGH set
     - ``pm_load``
   * - ``c_pm_quiesce_busy``
     - a quiesce with a job in flight
     - ``pm_quiesce``
   * - ``c_dfts_beside_cp_ofdm``
     - a DFT-spread and a CP-OFDM job in flight together
     - ``dfts_mixed_traffic``
   * - ``c_dfts_reset_quiesce``
     - reset asserted while the DFT-spread pair is on
     - ``dfts_reset_quiesce``

INVALID jobs are left out of every condition on started or busy jobs,
because a DFT-spread job on the small build, for example, starts a context
only to write its record. ``job_corners`` has no cover point, because its
corners are data values that the comparison with the model checks. The
``perf_`` tests have none either, because their figures are the check.

Results
~~~~~~~

The figures below are the output of the coverage step of ``.ci/run`` on a
fresh clone of commit d906dc0, over every run that ``make test`` made
there: 149 top-level runs of the large build, 103 of the small build and
147 unit runs. Five large-build runs of ``dfts_mixed_traffic`` failed on
their latency bound (seeds 0 to 3 and 6), and a failing run writes no
coverage. The coverage builds were verilated with ``-fno-split``.

.. list-table::
   :header-rows: 1

   * - folder
     - lines
     - branches
   * - ``cfg``
     - 357 of 357, 100.0%
     - 170 of 170, 100.0%
   * - ``common``
     - 116 of 116, 100.0%
     - 94 of 94, 100.0%
   * - ``idft``
     - 707 of 711, 99.4%
     - 283 of 285, 99.3%
   * - ``kb``
     - 805 of 836, 96.3%
     - 285 of 298, 95.6%
   * - ``lin``
     - 190 of 198, 96.0%
     - 70 of 76, 92.1%
   * - ``llr``
     - 240 of 264, 90.9%
     - 109 of 129, 84.5%
   * - ``mmse``
     - 935 of 972, 96.2%
     - 330 of 352, 93.8%
   * - ``pm``
     - 151 of 151, 100.0%
     - 88 of 88, 100.0%
   * - ``qr``
     - 774 of 780, 99.2%
     - 334 of 344, 97.1%
   * - ``rd``
     - 556 of 568, 97.9%
     - 265 of 274, 96.7%
   * - ``white``
     - 835 of 871, 95.9%
     - 323 of 349, 92.6%
   * - ``wr``
     - 333 of 333, 100.0%
     - 160 of 160, 100.0%
   * - total
     - 5,999 of 6,157, 97.4%
     - 2,511 of 2,619, 95.9%

All 41 cover points were hit, and lines and branches meet 90%, so ``make
coverage`` passes and ``coverage lines`` has left ``dv/known_failures.txt``.
The 114 points that remain missed are listed in
``build/coverage/missed.txt``. Before ``-fno-split`` the same suite gave
89.6% of lines and 94.8% of branches, because Verilator split the
branch-free ``always_comb`` blocks of the ``aly_mmse_step`` submodules and
of the solver store and cursor of ``aly_white`` into processes that ran
only at time 0, before the counts are cleared at reset.

Run time
~~~~~~~~

Coverage slows the testbench builds and runs of ``make test`` but not the
mutants. The figures below were measured on this machine with
``/usr/bin/time``, one build at a time at ``-j 2``, while other work kept
the load between 13 and 18 on its 8 cores, so the processor times compare
better than the wall-clock times. The runs are those of
``dv/tb/top/run_tests.sh``, with the same seeds, run one after the other.
They were measured before the coverage builds used ``-fno-split``, and the
cost of that option has not been measured.

.. list-table::
   :header-rows: 1

   * - measurement
     - without coverage
     - with coverage
   * - small top-level build, processor time (wall-clock)
     - 214 s (123 s)
     - 279 s (334 s)
   * - large top-level build, processor time (wall-clock)
     - 482 s (454 s)
     - 515 s (385 s)
   * - small runs ``reg_rw_fields`` 1, ``job_random`` 1,
       ``job_abort_busy`` 1, ``pm_quiesce`` 1, ``job_paced`` 1,
       ``job_reset_traffic`` 1, ``job_w1c_race`` 1, ``job_comp_lag`` 1,
       processor time in all
     - 3.1 s
     - 5.8 s
   * - large runs ``job_random`` 1, ``job_abort_dfts`` 1, ``dfts_sizes`` 1,
       ``dfts_abort`` 1, ``perf_target1_k8`` 0, processor time in all
     - 30.9 s
     - 42.7 s
   * - merge of the 316 runs into three suites (in ``make test``) and
       ``make coverage``
     -
     - 11 s and 1.2 s

gcc optimizes the one function that registers the coverage points so
slowly that its file alone had compiled for 15 minutes at ``-O2`` when the
first large build was stopped. The coverage builds therefore compile the
cold code without optimization, which took that file 54 s, and the rest at
``-O2`` as before. The small runs slow down more than the large ones,
because writing the coverage file costs a fixed 0.1 to 0.2 s per run.

Mutants
-------

The mutants are deliberate test bugs: one-line faults applied to a copy of
the repository and run against the test named in their row of
``dv/mutants/table.tsv``, which must fail. ``dv/mutants/README.rst`` gives
the rules of the draw. ``make mutants`` runs the rows of the units listed
in ``dv/mutants/active.txt`` as jobs of ``scripts/pool.py`` (see
`Continuous integration`_), longest first, and prints one line per mutant
and a summary. Each mutant starts from a copy of the testbench build that
``make test`` left in ``build/top/<build>`` or ``build/unit/<bench>``, and
a missing one is built first, without coverage. The copy is built with
coverage when its seed has it. Generated files that the fault leaves
unchanged keep the seed's timestamps, so make recompiles only the few files
that differ. A fault that removes or adds a register of the model, as when
it makes one constant, changes a generated header, and every model file is
then compiled again. A coverage copy compiles them at ``-O0`` in that case,
which takes about a fifth of the processor time of ``-O2``, and its one run
stays short. A top-level row runs its test on its build. A unit row runs its
test and seed on every bench that lists the test, the large build's first,
and the mutant is caught only if the test fails on all of them.

``scripts/run_one.sh`` gives each run its verdict. A mutant is killed only
when the testbench prints its own FAIL line, for a failed check, a design
assertion or the cycle watchdog. A mutant that does not build counts as not
built. A run that reaches the time-out (1,200 s at the top level, 600 s in
the unit benches) or ends without a FAIL line, as a crash does, counts as
not decided. Both fail ``make mutants``.

30 rows are in the table. M19 and M23 left it when the K-best engine was
rewritten and their lines were gone, and they are kept with that reason in
``dv/mutants/left.tsv``. ``scripts/mutants_draw.sh`` then drew M28 and M29
for aly_kb on a second seed, from lines not yet in the table, and drew the
share of aly_idft (M24 to M27) in the landing where its own tests first
passed, and the share of aly_white (M30 to M32) once its unit testbench
passed. Ids never repeat. A waived survivor is listed with its reason in
``dv/mutants/waived.tsv`` (at most two). A row whose test column reads
``proof`` is proved equivalent by ``dv/mutants/proofs/prove.sh`` on every
run, and a failed proof counts as a survivor. A survivor that is neither
killed, proved nor waived is a known issue in ``known_issues.rst`` and is
named in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1

   * - result
     - mutants
   * - killed
     - M01, M02, M03, M05, M06, M07, M08, M09, M11, M12, M13, M14, M16,
       M17, M18, M20, M21, M22, M24, M25, M26, M27, M28, M29, M30, M31
   * - proved equivalent
     - M10, M15, M32
   * - waived
     - M04 (see below)

M03 was waived while neither build could run a DFT-spread job. Since the
large build runs them, ``dfts_lte_two_codewords`` kills it: its LTE-A
4 × 1,200 job sits exactly at the DFT-spread load limit, and the mutant
rejects it with field code 8 (``scripts/mutant_one.sh M03``, 364 s).

Surviving mutants
~~~~~~~~~~~~~~~~~

M04, M09, M10, M18, M20 and M32 survived the tests first named in their
rows. Each except M04 now has a test aimed at it or an equivalence proof. The results below were obtained with ``scripts/mutant_one.sh`` on a
copy of the repository whose table row names the new test, with
``dv/tb/run_unit_tests.sh`` for the unit test and with
``dv/mutants/proofs/prove.sh`` for the proofs.

.. list-table::
   :header-rows: 1

   * - mutant
     - test or proof
     - result
   * - M18
     - ``top small pm_gates 1``
     - killed: PM_STATUS reads 0x00010000 in the first cycles after reset,
       where every gate of the build (0x0DF) must be open. Killed both
       before and after the load-driven engine count was added
   * - M09
     - ``top small job_linear_fine 1``
     - killed: 3 of 9 jobs differ from the model by one LSB in 3 to 55 LLR
       bytes (first: job 0, codeword 0 byte 336, −35 expected, −36 seen)
   * - M04
     - ``top small job_paced_credit 1``, ``dv/mutants/proofs/prove.sh M04``
     - waived, because no test at the top level can kill it. The mutant
       lowers the ``busy`` of ``aly_rd_re`` only while the RE side walks a
       job with nothing in flight. ``aly_rd`` then still reports busy,
       because the job's context is active until both of its markers have
       left. Two assertions of ``aly_rd_checker`` held in the 55 top-level
       runs made with them compiled in (31 on the small build and 24 on the
       large build, among them job_random, job_abort, job_abort_busy,
       job_paced_credit and job_reset_traffic). They are
       ``a_start_inactive`` (aly_cfg never starts a context that aly_rd
       still holds) and ``a_re_walk_active`` (the RE side walks only while a
       context is active). ``prove.sh M04`` builds the miter of
       ``aly_rd`` and its mutant on ``busy`` from reset, with
       ``a_start_inactive`` as an assumption and the staging RAM data left
       free (``dv/mutants/proofs/scope_miter.py``). abc pdr ran 50 minutes
       on a loaded machine without a result. A smaller miter with the other
       sub-units of ``aly_rd`` cut away gave a counterexample, but in it one
       copy still read a cut signal from its sub-unit, so it is not a result
   * - M10
     - ``dv/mutants/proofs/prove.sh M10``
     - proved equivalent: eqy proves 140 of the 142 partitions of
       ``aly_qr_update``, and the two that read the flag (``u3_first_q``,
       ``u3_remain_en_q``) are equal from reset; the same miter from any
       state fails
   * - M20
     - ``unit kb_gated 1``
     - killed on the current engine: the level checker's assertion that
       ``busy`` stays high while the level holds a vector fires in the
       first vector. On the engine before its rewrite the mutant survived
       this test, because a lone vector in any level kept the engine's
       ``busy`` high through its other terms
   * - M32
     - ``unit white_reset 1``, ``dv/mutants/proofs/prove.sh M32``
     - proved equivalent. The mutant changes the reset value of ``fill_q``, the
       slot that the solver of ``aly_white`` fills, and survived
       ``white_reset``. The proof compares ``slot_load`` from reset and
       leaves ``solve_start``, ``tail_q`` and ``solve_done`` free, under
       the assumption that the solver finishes only after a start since
       reset (``a_done_after_start``), which is proved on its own. The same
       miter from any state fails. The proof took 52 to 68 s in all on a
       loaded machine and under 190 MB (``time`` of ``prove.sh M32``)

A reset value cannot be proved with eqy alone, because eqy proves each
partition from any state, where the two flags differ. ``prove.sh`` therefore
runs eqy with the mutated flop left unmatched. eqy first tries Yosys SAT
induction (``sat`` strategy, up to 5 steps) on each partition and passes
the partitions it leaves open to SymbiYosys (smtbmc with bitwuzla, depth
20). Both give full proofs, and an open partition counts as not proved.
``prove.sh`` then proves the
partitions that eqy could not prove with a miter of the module and its
mutant that compares only those partitions' signals, holds ``rst_n`` low in
the first step and lets every other input run free
(``dv/mutants/proofs/reset_miter.py``, SymbiYosys with abc pdr, an unbounded
proof). As a control, the same miter started from any state must fail. The
configuration of each proof (top module, its other sources, the unmatched
flops) is in ``dv/mutants/proofs/<id>.conf``. The wrapper that drives the miter and
the SymbiYosys configuration are shared with ``scope_miter.py``, below,
through ``dv/mutants/proofs/miter_common.py``.

M15 changes a comparison in the function that fills the constant table of
``aly_lin``, and both sides give the same table. eqy would split
``aly_lin`` into about 2,200 partitions, so its configuration sets
``method=netlist`` instead. ``prove.sh`` then elaborates ``aly_lin`` with
and without the fault, writes both netlists with ``write_verilog -noattr``
and requires them to be identical. As a control, the fault of M14 in the
same file gives different netlists and fails this check. The proof takes 9
seconds.

A mutant whose module differs from reset on its own, as M04 does, can only
be equivalent at the scope of a parent. Its configuration then names the
parent (``scope``), the outputs to compare, the parent's input assumptions
and the wires to leave free. It can also add wrapper registers that an
assumption reads (``aux``) and name a flop whose only reader must be the
compared wire (``reader``). ``prove.sh`` skips eqy, builds the miter of
the parent and its mutated copy with ``scope_miter.py`` and proves it from
reset with abc pdr, and the same miter from any state must fail. A free
wire is an input shared by both copies, so the proof covers every value it
can take. Check that the cut reaches every reader in both copies, because a
wire that Yosys merged with another name can keep its old driver in one
copy.

``fill_q`` of M32 has one reader, ``slot_load``, the load enable of the two
slots, so M32 is proved at ``aly_white`` on ``slot_load`` alone. A miter of
the whole unit with the solver in place ran 20 minutes of abc pdr without a
result, because pdr had to show that the two copies of the solver and
stream control stay in step. The configuration therefore cuts the three
wires that ``fill_q`` and ``slot_load`` read, which leaves the two copies of
``fill_q`` and ``slot_load`` in the miter. Without a constraint the free
``solve_done`` could rise before the first start, so the wrapper keeps a
register of starts since reset (``aux`` in the configuration) and assumes
that ``solve_done`` is high only after one. ``aly_white_checker`` asserts
the same rule in every simulation of ``aly_white`` (``a_done_after_start``),
and it held in the 18 unit runs of ``aly_white`` and in the top-level
runs ``dfts_sizes`` (seeds 1 to 3) and ``job_dfts`` (seeds 1 and 2) of the
large build. ``prove.sh`` also proves the rule on ``aly_white_solve`` with
every input free, from reset with abc pdr (``lemma`` in the configuration,
``dv/mutants/proofs/m32_lemma.sby``). The same run with ``done`` asserted
never to rise fails, so the solver does finish in that proof. Before the miter is built, ``scope_miter.py`` checks that
``slot_load`` is the only reader of ``fill_q`` (``reader`` in the
configuration). It follows every path from ``fill_q`` through the netlist
that Yosys elaborates from the unmutated RTL and fails if one reaches a flop
other than ``fill_q`` itself, a memory or an output before ``slot_load``.
The same check with ``tail_q`` in place of ``fill_q`` fails, as it must.

The SAT strategy cut the proof of M10 from 13 minutes to under 2. The
figures are from ``time dv/mutants/proofs/prove.sh M10`` and the summary
lines of ``build/proofs/M10/eqy.log``, both on one core.

.. list-table::
   :header-rows: 1

   * - proof of M10
     - processor time
     - wall-clock time
   * - eqy with SymbiYosys only
     - 698 s in eqy
     - 772 s in eqy
   * - eqy with SAT first, then SymbiYosys
     - 93 s in eqy, 99 s in all
     - 96 s in eqy, 105 s in all

Formal proofs
-------------

SymbiYosys proves, at small sizes, the properties that simulation misses
most easily: write order, the top-two selection of the K-best tree, the
lifetime of a list head, the quiesce bound and the survivors of a whole
K-best level. An unbounded proof of the write order is written but not
yet closed. A proof that records follow the responses of their
jobs' writes is closed, but too slow for CI on a loaded machine. Each harness lives in its own folder under ``dv/formal``
with one ``.sby`` file. Through ``read_slang`` Yosys takes only a clocked
``assert property`` of one expression, so every property is written as
``!a || b`` there and again as concurrent SVA in the unit's bound checker,
which every Verilator test runs.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs ``scripts/formal.py``, which starts every folder under
``dv/formal`` that holds a ``.sby`` file, with that file's default tasks,
one proof per core (``ALY_BUILD_JOBS`` sets the count). Every process of a
proof runs under ``ulimit -v`` of 4 GB and the proof is stopped after 600
seconds, twice the longest time measured on a loaded machine, so that a
2-core CI host does not time out. The target fails when any proof fails, ends undecided, times out
or crashes, and the proof's log is left in ``build/formal/<folder>``. To
run some of the folders only, name them, as in ``make formal
PROOFS="wr_order kb_merge"``. CI runs ``make formal`` after ``make test``.

A folder that must not run in CI holds a file named ``OUTSIDE_CI`` whose
text gives the reason. The runner prints that reason and skips the folder.
The proofs of the seed rule (``dv/formal/kb_seed_prep``,
``kb_seed_level``, ``kb_seed_list`` and ``kb_seed_head``) are run by the
same target and are described in ``units/aly_kb.rst``.

Proofs in CI
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - harness and task
     - sizes
     - engine
     - unbounded or depth
     - run time
     - checker assertion
   * - every LLR byte is written once, after it entered, with its own value, and never after the byte that follows it
     - ``wr_order``, ``writes``
     - ``aly_wr``, 2 layers, real widths
     - smtbmc yices
     - depth 11
     - 128 s
     - ``a_stream_order``, ``a_stream_entered`` in ``aly_wr_checker``
   * - the job's done pulse, and the unit going idle after its marker, find every byte written
     - ``wr_order``, ``complete``
     - as above
     - smtbmc yices
     - depth 19
     - not timed at this depth
     - ``a_stream_complete``
   * - the checks above are reached within the depth
     - ``wr_order``, ``cover``
     - as above
     - smtbmc yices
     - depth 20
     - 381 s, run alone
     -
   * - the tree result is the two smallest keys (distance, parent rank, child rank) of the leaves it was given
     - ``kb_merge``
     - ``aly_kb_merge``, 4 parents, real widths
     - smtbmc yices
     - unbounded, k-induction at depth 3
     - 109 s
     - ``a_merge_top_two``, ``a_merge_leaves`` in ``aly_kb_level_checker``
   * - a vector on a K-best level keeps exactly its K smallest children, in key order, and ends at its target
     - ``kb_level``, ``prove``
     - ``aly_kb_level``, level 1, 2 parents per store, K = 4, 3-bit distances of the followed vector
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 2
     - 106 s
     - ``a_merge_top_two``, ``a_vector_order``, ``a_vector_count`` in ``aly_kb_level_checker``
   * - a quiesce or reopen lasts at most 2 idle cycles
     - ``pm_quiesce``
     - ``aly_pm_quiesce`` with two gates
     - smtbmc yices
     - unbounded, k-induction at depth 8
     - 2 s
     - quiesce bound in ``aly_pm_checker``

The run times are the wall-clock times that SymbiYosys reported in one run
of ``make formal PROOFS="pm_quiesce kb_merge wr_order"``, which took 289 s
in all on the 8-core machine while a testbench build and other work held
the load average near 17. The largest process of each proof peaked at
344 MB of resident memory for ``wr_order``, 62 MB for ``kb_merge`` and
38 MB for ``pm_quiesce``, as the runner prints them. Run alone on the same machine, the ``complete`` task took
100 s, so its 286 s is mostly waiting for a core.

A later run, with ``ALY_BUILD_JOBS=1`` and the load average near 26 from
testbench builds and other work, gave these wall-clock times for the
folders it ran: ``pm_quiesce`` 7 s, ``kb_seed_prep`` 98 s, ``kb_merge``
346 s and ``kb_seed_head`` 242 s for both its tasks, with peaks of 38, 55,
62 and 359 MB. ``kb_seed_list`` timed out at 600 s in that run and passed in
530 s when run again alone, although neither it nor the list stage had
changed since it passed in 57 s, so on a loaded host it can fail for lack
of time. ``wr_order`` and
``kb_seed_level`` were not run again.

The ``kb_level`` time in the table is from ``make formal PROOFS=kb_level`` with
``ALY_BUILD_JOBS=1`` at commit add6bd3, run alone while synthesis runs
held the load average near 14. Its largest process peaked at 101 MB.

Write order
~~~~~~~~~~~

``aly_wr_order_formal`` drives ``aly_wr`` of the small build from free
inputs and tracks one byte, chosen freely once: byte ``track_byte`` of
codeword ``track_cw`` of the job in context ``track_ctx``. The harness
demaps the byte by the codeword table of ``aly_wr.rst`` and keeps its value
when its RE enters. Because the byte and its successor are free, the
checks hold for every byte, and so each stream is written once and in
order. For every AW the harness notes, when the address is first
presented, which beat of the burst holds the tracked byte and its
successor, and it follows the W beats through those notes.

The environment is assumed to behave as follows:

* it holds a refused input item unchanged, changes the context only after
  an item with ``symbol_last`` or a marker, and uses the tracked context for
  one job only;
* the context table, COMP_BASE and the tracked byte stay fixed, every
  LLR base is 32-byte aligned, a two-codeword job has at least two layers,
  and the tracked job's streams lie in address ranges that no other write
  reaches;
* the memory answers only writes whose address and last data beat it has
  taken, holds a response until it is taken, and drives AWREADY, WREADY,
  BRESP and ``gate_open`` freely otherwise;
* reset is applied once, in the first cycle.

The tracked byte is first written at step 9 and its successor at step 10,
the job's done pulse first comes at step 16 and the idle unit at step 17
(``cover`` task), so both depths reach every check. The per-write checks
stop at depth 11 because step 12 did not finish within the time limit.
Neither proof is unbounded, so a fault that needs a longer trace, such as
a full beat buffer or a stream longer than a few beats, is left to
simulation.

The checker states the same rules for every byte at once. It follows each
codeword stream of each context and asserts that every LLR beat starts at
the byte where the stream left off (``a_stream_order``), that no beat
reaches past the bytes that have entered (``a_stream_entered``), and that
a done pulse finds every byte written (``a_stream_complete``). It takes
the codeword and context of each write from the issue stage. The byte
values are compared by the top-level testbench, not by the checker.

Write order without bound
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/wr_stream`` aims to prove ``a_stream_order``,
``a_stream_entered`` and ``a_stream_complete`` by k-induction, for streams
of any length and any backpressure. ``aly_wr_stream_formal`` drives
``aly_wr`` of the small build from free inputs with two contexts, whose
jobs interleave at symbol ends, and binds ``aly_wr_checker`` to it. The
harness wires the upper context bits to zero, so that Yosys drops the
state of the other six contexts, and it passes only the job fields that
``aly_wr`` uses to place and order writes. The proof reads the checker
with ``ALY_FORMAL`` defined, which leaves out the assertions that Yosys
cannot read, and it strengthens the induction with the checker's state
lemmas (``a_input_state`` to ``a_stream_state``, listed in
``units/aly_wr.rst``). The harness asserts the lemmas and the three stream
rules again as immediate assertions, because the checker's concurrent
assertions sample one clock edge later, and induction at depth 1 would
then not assume them in the step before the one it checks. Every
simulation that binds the checker checks the lemmas as well (below).

The lemmas were once read only with ``ALY_FORMAL`` defined, because most
top-level tests of both builds stopped on them. The first failure of
``job_field_corners`` seed 1 of the small build, at cycle 980, is
``a_job_state`` alone. The other lemma messages in its log are printed at
time 0, before reset. The lemma compared the packer's address with the
LLR base as written in the descriptor. The interface ignores LLR_BASE1 of
a one-codeword job, and the test makes it unaligned on purpose, while the
packer loads only the beat address of each base, so the lemma failed on
the first switch to such a job. The RTL is right, and the harness could
not reach that state because it then assumed every base aligned. The lemma
now clears the low five bits of each base, as the packer does.

With the lemmas in force, the runs below passed on commit ca82b40. Both
testbenches were built by ``dv/tb/top/build.sh`` with the C++ compiled at
``-O0`` instead of ``-O2``, to shorten the build on the loaded machine, and
the small build's with a copy of the checker that also printed a trace of
the unit's steps.

.. list-table::
   :header-rows: 1

   * - build
     - tests and seeds
     - result
   * - small
     - ``job_field_corners`` 1 to 3, ``job_mixed_random`` 1 to 3, ``job_abort`` 1 to 3, ``job_abort_busy`` 1 to 3, ``job_abort_edge`` 1 and 2, ``job_abort_errors`` 1 and 2, ``job_abort_invalid`` 1 and 2, ``job_aw_waits_w`` 1 and 2, ``job_w1c_race`` 1 and 2, ``job_random`` 1 to 5, ``job_two_codewords`` 1 and 2, ``job_back_to_back`` 1 and 2, ``job_write_error`` 1 and 2, ``job_error_mix`` 1 to 3, ``job_reset_traffic`` 1 and 2, ``job_invalid`` 1 to 3, ``job_comp_lag`` 1 and 2
     - all 42 pass
   * - large
     - ``job_field_corners`` 1 and 2, ``job_mixed_random`` 1 and 2, ``job_abort`` 1 and 2, ``job_abort_busy`` 1, ``job_aw_waits_w`` 1 and 2, ``job_w1c_race`` 1, ``job_two_codewords`` 1, ``job_random`` 1 and 2, ``job_write_error`` 1, ``job_abort_dfts`` 1 and 2, ``dfts_abort`` 1, ``dfts_abort_busy`` 1, ``job_reset_traffic`` 1
     - all 19 pass

The two lemma terms added for the second proof attempt (below) were run
afterwards in a small-build testbench built the same way, in
``job_field_corners`` 1 and 2, and in ``dv/tb/wr/run.sh 1 2 3``, which
passed with the same counts as before. The ``.ci/run`` of commit a147374
then ran every test of ``make test`` with the lemmas of ca82b40 in force.
It stopped on ``a_job_state`` in the large build's ``perf_target1_k8``
seeds 0 to 3, ``perf_target1_k16``, ``perf_target1_k16_auto`` and
``perf_target2`` seed 0, between cycles 131,951 and 143,462, late in a
full slot of 4-layer jobs. The lemmas were then read only with
``ALY_WR_LEMMAS`` defined, until the failure was traced.

The fault was in the lemma, not in the RTL. A large testbench
built from commit db9bba7 with ``ALY_WR_LEMMAS`` defined stopped on
``a_job_state`` in ``perf_target1_k8`` seed 0 at cycle 132,224, as in CI.
The job of that test is one codeword of 4 layers at 256-QAM over 273 PRB
and 12 symbols, 1,257,984 bytes. Besides its other terms, ``a_job_state``
required bit 20 of every byte count to be clear. That bound belongs to the
proof's environment (streams shorter than 2^20 bytes), but the interface
allows a stream of SYMBOLS · M · L · Qm bytes, up to 1,467,648 in one
codeword, and the unit's byte counts are 21 bits wide to hold it. A
4-layer 256-QAM RE adds 32 bytes, so the count of the full-slot job sets
bit 20 at its 32,768th RE, in its 11th symbol, late in the slot as in the
seven runs. The corrected lemma (below) differs from it in that term
alone, and with it the same run passes that cycle and the rest of the
slot, so no other term failed there.

Since commit 42978bf the term bounds each byte count by 1,467,648 instead.
That still keeps every count from wrapping, and the proof's environment
implies it. The ``ALY_WR_LEMMAS`` fence is removed, so every simulation
that binds the checker checks the lemmas, and ``wr_stream.sby`` no
longer passes the define. The proof was not run again with
the changed term. ``dv/tb/wr/run.sh`` now ends each run with the longest
stream the interface allows (below). With the checker of db9bba7 that run
stopped on ``a_job_state`` on seeds 1, 2 and 3, at 136,869, 138,675 and
139,195 ns, in the first cycle with the count at 1,048,576. A copy of that
checker that printed the lemma's inputs showed every other term holding
there: 1,048,544 bytes packed, 32 held in the input register and 1,047,808
written, each equal to the packer's count and address.

The runs below were made with the lemmas in force on commit 42978bf.
Both testbenches were built by ``dv/tb/top/build.sh`` with the C++
compiled at ``-O1`` instead of ``-O2``, and each run was started by
``dv/tb/top/run_tests.sh <build> --run <test> <seed>``. No ``aly_wr``
assertion fired after reset in any of them. ``make lint`` and ``make elab``
pass on commit 306d59e, and Yosys still reads the checker with the files
and defines of ``wr_stream.sby``.

.. list-table::
   :header-rows: 1

   * - build
     - tests and seeds
     - result
   * - large
     - ``perf_target1_k8`` 0 to 3, ``perf_target1_k16`` 0, ``perf_target1_k16_auto`` 0, ``perf_target2`` 0
     - all 7 pass, target 1 met in 158,036 to 160,070 cycles, target 2 with a worst symbol of 364 cycles
   * - large
     - the first listed seed of each of the other 73 large-build tests in ``dv/tb/top/tests.txt``, and ``perf_target2`` 1
     - 73 pass. ``dfts_mixed_traffic`` 0 fails on its missed target 2, as listed in ``dv/known_failures.txt``
   * - large
     - ``job_mixed_random`` 2 and 3, ``job_random`` 2 and 3, ``job_field_corners`` 2, ``job_two_codewords`` 2, ``job_abort_busy`` 2, ``job_abort_dfts`` 2, ``job_write_error`` 2, ``job_error_mix`` 2, ``dfts_lte_two_codewords`` 2, ``job_reset_traffic`` 2, ``job_back_to_back`` 2, ``job_dfts`` 2
     - all 14 pass
   * - small
     - every run of ``dv/tb/top/run_tests.sh small`` (``make test``)
     - all 127 pass

The environment is assumed to behave as follows:

* it changes the context only after an item with ``symbol_last`` or a
  marker, and sends no item of a job between the job's marker and its done
  pulse, so a context can carry one job after another;
* a context's job changes only while the context is free, from its done
  pulse to its first item, as ``aly_cfg`` loads a new descriptor;
* a job sends LLR items only if it passes validation (LLR_BASE0 aligned,
  1 or 2 layers, and with TWO_CW 2 layers and LLR_BASE1 aligned), and any
  other job sends only its marker, as an INVALID job does, so LLR_BASE1 of
  a one-codeword job can be unaligned;
* no stream reaches 2^20 bytes, fewer than the 1,467,648 that the
  interface allows;
* the memory answers only writes whose last data beat it has taken, and
  drives AWREADY, WREADY, BVALID, BRESP and ``gate_open`` freely otherwise;
* reset is applied once, in the first cycle.

The proof is not closed, so the folder holds an ``OUTSIDE_CI`` file. Run it
with ``sby -f wr_stream.sby prove`` from its folder. Its base case passes at
depth 1. The induction runs so far either ended on a lemma or on
``a_stream_order``, each time in a state that the lemmas did not yet
exclude, or were stopped undecided. The table lists the runs at depth 1
with ``smtbmc yices``, each under a limit of 2,400 s of wall-clock time on
the loaded machine. The earlier runs at depth 2 are described in
``known_issues.rst``. The cover task has not been run.

.. list-table::
   :header-rows: 1

   * - harness and checker
     - result
     - wall-clock time
   * - commit ca82b40 checker, harness with the lemmas as immediate assertions and the earlier environment (fixed table, all bases aligned)
     - base case passes, induction undecided
     - stopped at 2,400 s
   * - as above with the environment listed here
     - induction fails on ``a_stream_state``: a stream with bytes in flight had an unaligned base, which ``a_job_state`` no longer excluded once it cleared the low bits
     - 1,141 s
   * - with ``a_job_state`` requiring an aligned base for every stream that has received bytes
     - induction fails on ``a_job_state``: a job-end step found a byte that the marker's flush step had not written
     - 562 s
   * - with ``a_packer_state`` requiring no unwritten byte and no open burst in the job-end step of a marker
     - base case passes, induction undecided
     - stopped at 2,400 s

``dv/tb/wr/run.sh`` checks the lemmas and the rest of ``aly_wr_checker`` in
simulation. It builds ``aly_wr`` of the large build with the checker bound
and a random testbench (``dv/tb/wr/tb_wr_top.sv``), then runs the seeds you
name (1 and 2 by default). Each run sends 400 jobs in two contexts, whose
symbols interleave at symbol ends, with 1 to 4 layers, one or two
codewords, every modulation, some jobs ended early, about one marker in
eight with status ABORTED, random AWREADY and WREADY, and a SLVERR on about
one response in 50. It then sends one job with the longest stream the
interface allows, 14 symbols of 3,276 REs at 4 layers and 256-QAM in one
codeword (1,467,648 bytes). A run
passes when every job's done pulse has come and no assertion has fired.
The test is not part of ``make test``.

.. list-table::
   :header-rows: 1

   * - command
     - commit
     - result
   * - ``dv/tb/wr/run.sh 1 2 3``
     - 0e2d848 (checker), testbench of eb70727
     - every seed stopped on ``a_response_state``, at 861, 839 and 629 ns
   * - ``dv/tb/wr/run.sh 1 2 3``
     - eb70727 and 7874bc7
     - all three seeds pass, 400 jobs each, with 1,496, 1,528 and 1,558 writes answered
   * - ``dv/tb/wr/run.sh 1 2 3``
     - ca82b40, lemmas checked
     - all three seeds pass, with the same counts
   * - ``dv/tb/wr/run.sh 1 2 3`` with the longest stream added
     - testbench of 306d59e, checker of db9bba7
     - every seed stopped on ``a_job_state`` in the longest stream, at 136,869, 138,675 and 139,195 ns
   * - ``dv/tb/wr/run.sh 1 2 3``
     - 306d59e
     - all three seeds pass, 401 jobs each, with 4,378, 4,409 and 4,440 writes answered

Records after responses
~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/wr_record`` aims to prove, on ``aly_wr_issue`` alone, that a
job's record is issued only when none of the job's LLR writes waits for its
response (``a_record_after_b``) and that no LLR write of the job is issued
after it (``a_record_last``). Both are also assertions of
``aly_wr_checker``, stated there over every write the checker follows.
``aly_wr_record_formal`` feeds the burst FIFO heads and the job-end FIFO
head from free inputs for two contexts and follows the issued writes in a
queue of its own. Its lemma ``a_model`` ties that queue to the tag FIFO,
and every waiting record's response target to the issue numbers of its
job's outstanding LLR writes. The harness checks its assertions in the
same step, as immediate assertions, so that induction at depth 1 assumes
them in every earlier step.

The environment is assumed to behave as follows:

* a job end heads a burst FIFO only together with the job-end entry of the
  same context;
* no burst or job end of a job is offered between the job's job end being
  taken and its done pulse;
* the memory answers only writes that have been issued;
* the context table stays fixed and reset is applied once, in the first
  cycle.

The proof is closed by k-induction at depth 1 with the bitwuzla solver
(``smtbmc bitwuzla``), and its cover task reaches a record issued after
three writes at step 6. The table gives the wall-clock times that
SymbiYosys reported for one run of each task, with ``sby -f wr_record.sby
prove`` and ``sby -f wr_record.sby cover`` from the folder, with the
harness of commit d178a7f and the engines that ``wr_record.sby`` names,
while seven synthesis runs held the load average between 20 and 25 on the
8-core machine.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - result
     - wall-clock time
   * - ``prove``
     - smtbmc bitwuzla
     - pass, k-induction at depth 1
     - 1,440 s
   * - ``cover``
     - smtbmc yices
     - ``c_record`` reached at step 6
     - 35 s

The same induction with yices did not end within 20 minutes, and ``abc
pdr`` did not end within 30 minutes. Because the proof took longer than the
600 s limit of ``make formal`` on the loaded machine, the folder holds an
``OUTSIDE_CI`` file. The assertion ``a_record_after_b`` of the checker has
not yet been run in simulation against a copy with a fault.

Top-two tree
~~~~~~~~~~~~

``aly_kb_merge_formal`` feeds ``aly_kb_merge`` with free leaves, limited
to what a level can offer: each parent's two children in order under the
parent's rank, and at most 4 valid parents, as for K = 4. The harness
checks that each result names two leaves, that the second differs from
the first, and that no other valid leaf has a smaller key than the winner
it could replace. The proof assumes that the tree is loaded on every
cycle, because with held results the induction did not finish within the
time limit. Holding a result while ``run`` is low is therefore covered by
simulation only.

With 8 parents the base case did not finish within 5 minutes, so larger K
is left to the checker. That the turns of a vector together keep its K
smallest children is proved by the level proof below. The top-level tests
hold the RTL to the model, whose survivors ``test_kbest`` compares with a
brute-force enumeration.

Level selection
~~~~~~~~~~~~~~~

``dv/formal/kb_level`` proves that a vector on a whole ``aly_kb_level``
keeps exactly its K smallest children. ``aly_kb_level_formal`` drives
level 1 of an engine with ``NUM_LAYERS`` 2, 2 parents per store and 2
stores per slot from free inputs, and follows one vector, chosen freely
at its forward (``track_start``). The vector has 1 or 2 parents, K = 4
and 2 or 4 points per parent, so up to 8 children. The harness cuts the
expansion's data outputs and the next-child arithmetic loose and supplies
the children's distances in their place: each parent enters with its
first two children, and each refill brings the next children of the
parents that gave survivors. The selection itself, the parent stores, the
top-two tree, the survivor count, the refill routing, the launch and the
store bookkeeping are the RTL's.

For every turn of the vector the proof checks that the first survivor is
the child of smallest key (distance, parent rank, child rank) among those
not yet taken, that a second is taken exactly when one is left and the
target is not reached, and that it is then the next smallest
(``a_turn_pair``). The vector ends on exactly the turn that reaches
min(K, parents · points) (``a_turn_count``), and ``a_turn_smallest``
checks the harness's own model against every child not yet taken.
Together they say that the vector's survivors are its K smallest children,
in key order.

The environment keeps the following rules. Apart from the reset, each of
them is an assertion of ``aly_kb_level_checker`` or
``aly_kb_order_checker``, which are bound in every simulation:

* reset comes once, in the first cycle;
* slots are in range, a reservation finds a free store (``up_slot_free``),
  and per slot a forward and the done of that vector alternate, with a
  survivor in lane 0 at the done (``a_order_in``);
* a store is reserved with the forward, for the slot one phase behind the
  level's phase (``a_reserve_phase``), and survivors arrive for the slot
  one phase ahead of it (``a_lane_phase``);
* parents come in pairs at even ranks, a pair is split only at the done,
  they never outnumber the parents of a store, and the pair that fills the
  store ends the vector (``a_lane_pairs``), so with 2 parents per store
  each vector's parents come as one pair with its done;
* every round of another vector, whose children are free, finds a
  candidate (``a_round_finds``).

The early reservation is included: a slot with both stores in use takes a
third vector while its selection has at most 4 survivors to go. The
followed vector's children keep fixed distances, non-decreasing over each
parent's children, which is the order that the expansion and the
next-child step produce and that ``a_merge_leaves`` asserts in simulation,
and each parent has as many children as points.

In the ``prove`` task the followed vector's distances are 3-bit values.
Apart from the next-child step, which is cut loose, the level does no
arithmetic on distances. The top-two tree compares them with ``<=``, the
stores and pipeline registers copy them, and the tree compares only
children of one store. Renaming one vector's distances by an
order-preserving map therefore changes no decision of the level, and 8
values give 8 children every order, ties included. The ``wide`` task runs
the same proof with 24-bit distances, which takes about twice as long.

The phase rules lock every stage of the selection loop and of the
expansion to one slot, so the strengthening lemmas name the phase at
which each slot is in each stage (``a_level_state``): the tree, result and
refill stages of a selecting slot, the expansion stages with one pair and
its done each, a store that is complete exactly when its parents are
loaded, and a selection that stops at its target. For the early
reservation, a pair for a selecting store is only in the first three
expansion stages during that selection's last turn, and a vector reserved
into a selecting store waits only while that selection has at most 4, and
after its next turn at most 2, survivors to go. ``a_track_state`` follows
the vector from its forward through the expansion, by its age there, into
its store, and ties the store to the model's next two children of each
parent, before and after each refill lands. The lemmas of
``aly_kb_order_checker`` are asserted as well.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - result
     - wall-clock time
   * - ``prove``
     - smtbmc bitwuzla
     - pass, k-induction at depth 2
     - 106 s
   * - ``wide``
     - smtbmc bitwuzla
     - pass, k-induction at depth 2
     - 247 s
   * - ``level3``
     - smtbmc bitwuzla
     - pass, k-induction at depth 2
     - 175 s
   * - ``cover``
     - smtbmc bitwuzla
     - ``c_done``, the last turn of a vector with 2 parents and 4 points, reached at step 23
     - 899 s

The times are the wall-clock times that SymbiYosys reported, on the
harness of commit 6b09b89, which has changed since in comments only.
``prove`` ran in ``make formal PROOFS=kb_level`` at commit add6bd3, and
``wide`` and ``cover`` ran from the folder with ``sby -f kb_level.sby
wide`` and ``sby -f kb_level.sby cover``, while synthesis runs held the
load average near 14. ``level3`` ran with ``sby -j 1 -f kb_level.sby
level3`` at commit d9aab8a, with its base case and induction one after
the other. An earlier run of the ``wide`` induction alone took
483 s with two other proof runs beside it. The cover task found its witness
after 79 s of engine time and spent the rest writing the witness files,
with a peak of 268 MB. ``make formal`` runs ``prove`` only, because
``wide`` can take near the 600 s limit on a loaded host and ``cover``
takes longer than it, and ``level3`` is left out to keep the run short.

Task ``level3`` runs the same proof on level 3, the last level of the
engine, with 3-bit distances. The levels differ only in the widths of the
row and path data, which the proof cuts loose. The proof covers 2 parents
per store and K = 4 only. Larger stores, K of 8 and 16, 8 or more points
and level 2 were not run.
The symbols and paths of the survivors are cut loose with the path RAMs and
are left to the model comparison of the unit and top-level tests.

In simulation, ``aly_kb_level_checker`` states the same result for every
vector from the other side: every turn is the top two of its leaves
(``a_merge_top_two``), every parent offers its children in order
(``a_merge_leaves``), the survivors of a vector never decrease in distance
over its turns (``a_vector_order``), and a vector ends exactly at its
target (``a_vector_count``).

Showing that a proof can fail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each proof was run once on a copy with a fault, which it must reject.

.. list-table::
   :header-rows: 1

   * - proof
     - fault in the copy
     - result
   * - ``wr_order``, ``writes``
     - ``aly_wr_packer`` strobes every beat from byte 0 instead of from the mark
     - ``a_byte_once`` fails at step 10
   * - ``wr_order``, ``complete``
     - ``aly_wr_packer`` never writes a partial beat at a flush
     - ``a_done_written`` fails at step 13
   * - ``kb_merge``
     - ``cand_better`` in ``aly_kb_pkg`` lets the right candidate win ties
     - the induction fails (``a_final_top_two``), and in bounded mode the same assertion fails at step 3
   * - ``pm_quiesce``
     - ``aly_pm_gate`` ignores the open request
     - ``a_wake_open`` fails at step 4
   * - ``kb_seed_head``
     - ``aly_kb`` accepts a vector with 128 in flight (``<=`` for ``<`` in ``id_free``)
     - the induction fails on ``a_flight_limit``
   * - ``wr_record``, ``prove``
     - ``aly_wr_issue`` issues a record without waiting for ``slot_acked_q``
     - the induction fails on ``a_record_after_b`` (yices), and in bounded mode the same assertion fails at step 4
   * - ``kb_level``, ``prove``
     - ``cand_better`` in ``aly_kb_pkg`` lets the right candidate win ties
     - the induction fails on ``a_track_state``, and a bounded run from reset with ``ONE_VECTOR`` and ``TIED`` set, whose two parents have the same distances, fails the same assertion at step 17, while the same bounded run to depth 24 passes on the unchanged RTL

The checker assertions were tried the same way in simulation. With the tie
fault in a copy, ``dv/tb/run_unit_tests.sh kb_tie`` stopped on
``a_merge_top_two`` of level 1 with both seeds. With the strobe fault in a
copy, ``dv/tb/top/run_tests.sh large job_two_codewords`` failed on both
seeds, but on the testbench's own check that no LLR byte is written twice,
which runs before the clock edge at which ``a_stream_order`` samples. The
write order assertions have not yet been seen to fire.

The ``kb_seed_head`` fault is caught by the in-flight lemma. A bounded run
would need about 140 steps to reach a head write at an id whose head has
not been read, so ``a_head_kept`` itself has not been seen to fail. The
simulation assertions added with it (``a_flight_count``, ``a_head_kept``,
``a_vector_order``, ``a_vector_count``) hold in the ``kb`` unit tests and
have not been tried against a fault. ``a_lane_phase`` and
``a_lane_pairs`` hold in the ``kb`` and ``kb_small`` unit tests
(``dv/tb/run_unit_tests.sh kb``, 27 runs at commit 5596039) and in the
small build's top-level tests ``job_random``, ``job_corners`` and
``job_two_codewords`` with seed 1 (``dv/tb/top/run_tests.sh small --run``
with the RTL and checkers of 5596039). The other top-level tests were not
run with them, and they have not been tried against a fault either.

Continuous integration
----------------------

``.ci/run`` installs make, g++, Python 3, NumPy and py3gpp, stops at once if
a simulator, synthesis tool or solver of the machine image is missing, sets
``ALY_BUILD_JOBS`` to the number of cores and runs the test command of the
README. Lint and elaboration (``make -j 4 lint elab``) run beside ``make
test``, and their log, ``build/lint_elab.log``, is printed when both have
ended. ``make coverage``, ``make formal`` and ``make mutants`` then run one
after the other. The proofs run alone because their time limit is in
wall-clock seconds. Each step prints its run time, and the run fails if any
step fails.

Job slots
~~~~~~~~~

``make test`` and ``make mutants`` hand their work to ``scripts/pool.py``,
which runs a list of jobs in ``ALY_BUILD_JOBS`` slots. The slots are also
the tokens of a GNU make jobserver that the pool passes to every job in
``MAKEFLAGS``, so the make of a Verilator build takes more slots from the
same pool for its compiles and returns each one when its compile ends. Builds and runs therefore share the cores without
oversubscribing them, and a build can use every core that the runs leave
free. ``dv/tb/top/build.sh`` and ``dv/tb/run_unit_tests.sh`` leave out
their own ``-j`` when the pool has set ``ALY_JOBSERVER`` to 1, because an
explicit ``-j`` turns the jobserver off.

A job holds one slot, or more if it starts processes of its own, and it
can wait for others. Of the jobs that are ready, the one with the most
processor seconds in ``dv/run_times.tsv`` starts first, and every build is
placed ahead of every run. A job missing from the file gets a default:
30 s for a run of the large build, 10 s for a unit run, 3 s for a run of
the small build, 1,000 s or 100 s for a top-level or unit build, and 600 s
for a mutant on the large build, 300 s for a proved mutant and 100 s for
any other. Jobs with equal seconds start in list order. The file sets the
order and nothing else. The pool
prints a line for every job that ends, with its wall-clock and processor
seconds and the last line of its output, and writes the same figures to
``times.tsv`` in its folder. After a full run you can refresh the file with

.. code-block:: sh

   (head -n 2 dv/run_times.tsv
    awk -F'\t' 'FNR > 1 {print $1 "\t" $3}' build/test/pool/times.tsv \
      build/mutants/pool/times.tsv | sort -t$'\t' -k2,2nr) > build/run_times.tsv
   mv build/run_times.tsv dv/run_times.tsv

``scripts/run_tests.sh`` gives the pool these jobs.

.. list-table::
   :header-rows: 1

   * - job
     - command
     - waits for
     - count
   * - ``build.top_<build>``
     - ``dv/tb/top/build.sh <build>``
     -
     - 2
   * - ``build.unit_<bench>``
     - ``dv/tb/run_unit_tests.sh --build <bench>``
     -
     - 9
   * - ``top_<build>.<test>.<seed>``
     - ``dv/tb/top/run_tests.sh <build> --run <test> <seed>``
     - its build
     - 257
   * - ``unit_<bench>.<test>.<seed>``
     - ``dv/tb/run_unit_tests.sh --run <bench> <test> <seed>``
     - its bench
     - 147
   * - ``model``
     - ``dv/tests/model/run.sh``
     -
     - 1
   * - ``target3``
     - ``python3 dv/tests/target3/run.py --processes 3``, holding three
       slots (fewer on fewer cores)
     -
     - 1

A run waits for its build but starts even if the build failed, and then
fails because the build removed the old binary first. When the pool is
done, the ``--summary`` step of each suite gathers the result lines of its
runs into ``build/test/<suite>.log``, and a run that left no result line
fails as ``no result``. A failed build counts as one more failure, and the
end of its output is printed. The known failures are then
checked and the coverage is merged as before. Each testbench is built once,
with coverage, and serves both ``make test`` and ``make coverage``. Every
assertion is compiled into it, as in a build without coverage.

``make mutants`` gives the pool one job per active row (``scripts/mutant_one.sh
<id>``) and, when a seed build is missing, a build job that the rows of
that build wait for.

Run times
~~~~~~~~~

The ``.ci/run`` of commit a147374, in a fresh clone with an empty HOME on
the 8-core machine, took 51 minutes 12 seconds while other work (the end
of two synthesis runs, a netlist check, a boundary check and layout and
proof runs) shared the machine: 1,669 s for ``make test`` (465 jobs) with
457 s of lint and elaboration beside it, 2 s for coverage, 170 s for the
proofs and 1,219 s for the 30 mutants. It failed, on the ``aly_wr`` state
lemmas in seven large-build runs and on the format of one checker file.
Commit 39e4739 corrected the format and set the lemmas aside, and commit
42978bf corrected the lemma (Write order without bound). On 39e4739
the seven runs (``perf_target1_k8`` seeds 0 to 3, ``perf_target1_k16``,
``perf_target1_k16_auto`` and ``perf_target2`` seed 0) were run again in a
large testbench built by ``dv/tb/top/build.sh large`` and passed, with the
target figures of the README, and ``make lint`` passed. The other steps of
``.ci/run`` were not repeated on 39e4739. The pool's
``times.tsv`` gives 8,261 processor seconds for the jobs of ``make test``
and 5,141 for the mutants. On 2 cores these alone would take at least
6,700 s (112 minutes) if the two cores were never idle, before lint,
elaboration and the proofs, so ``.ci/run`` is expected to take about two
hours there. A run pinned to 2 cores was started on commit 94bbacf and
abandoned when its test step had run 63 minutes with 8 of its 465 jobs
done, because it could not end within the time available. Its later steps
went on beside the 8-core run until they were stopped. Its builds took 2,241 s (small
top level, 982 processor seconds) and 3,193 s (large top level, 1,915
processor seconds) of wall-clock time.

Commit eb74c04 cuts the processor time of the longest mutants and unit
builds and leaves every test, seed, mutant and coverage count as it was. A
mutant copy whose generated headers differ from its seed's compiles every
model file again, and it now compiles the hot code at ``-O0``. The ``kb``
and ``kb_small`` coverage builds compile their hot code at ``-O1``, because
at ``-O2`` gcc spent 184 s on one ``kb`` file. The table gives processor
seconds measured with ``/usr/bin/time`` at ``ALY_BUILD_JOBS=2`` under
``nice`` on the shared 6-core machine, on the RTL and tests of commit
db9bba7. A "before" figure comes from the pool's ``times.tsv`` of the
``.ci/run`` of a147374 unless it names the scripts of db9bba7.

.. list-table::
   :header-rows: 1

   * - job
     - command
     - before
     - after
   * - ``kb`` bench with coverage
     - ``ALY_COVERAGE=1 dv/tb/run_unit_tests.sh --build kb``
     - 603, and 484 with the scripts of db9bba7
     - 223
   * - ``kb_small`` bench with coverage
     - ``ALY_COVERAGE=1 dv/tb/run_unit_tests.sh --build kb_small``
     - 529
     - 127
   * - the 17 ``kb`` runs
     - ``dv/tb/run_unit_tests.sh --run kb ...``
     - 10.5 with the scripts of db9bba7, all passed
     - 11.7, all passed, coverage data equal byte for byte
   * - the 10 ``kb_small`` runs
     - ``dv/tb/run_unit_tests.sh --run kb_small ...``
     - not measured
     - 1.8, all passed
   * - mutant M16, headers changed
     - ``scripts/mutant_one.sh M16``
     - 802, and 732 with the scripts of db9bba7
     - 151
   * - mutant M22, headers changed
     - ``scripts/mutant_one.sh M22``
     - 793
     - 157
   * - mutant M29, headers changed in both benches
     - ``scripts/mutant_one.sh M29``
     - 1,032
     - 207
   * - mutant M13, headers unchanged on db9bba7
     - ``scripts/mutant_one.sh M13``
     - 809
     - 51
   * - mutant M07, headers unchanged
     - ``scripts/mutant_one.sh M07``
     - 193
     - 170
   * - mutants M20, M21 and M28, from the ``-O1`` seeds
     - ``scripts/mutant_one.sh``
     - not measured
     - 52, 53 and 36
   * - small top-level build with coverage, not changed
     - ``ALY_COVERAGE=1 dv/tb/top/build.sh small``
     - 887
     - 917

The eight mutants run here were all killed, as in the ``.ci/run`` of
a147374. M16 failed at cycle 366 of ``job_two_codewords`` seed 1 both
before and after, and M29 failed at cycles 59 and 36 of ``kb_random`` seed
1 in ``kb`` and ``kb_small``. M13 recompiled three
files, so its time on db9bba7 does not depend on the change, and its 809 s
in the ``.ci/run`` of a147374 have not been explained. ``.ci/run`` was not
run on eb74c04. The changed jobs save 2,894 processor seconds against the
13,388 of the jobs of a147374, which leaves 10,494 s, or 9,713 s if M13 and
M07 take the times above. Shared by 2 cores that never idle, this is 81 to
87 minutes for ``make test`` and ``make mutants``. Lint, elaboration, the
proofs and the package installation come on top, so ``.ci/run`` is expected
to take about 90 to 100 minutes on 2 cores.

The ``.ci/run`` of commit 7030a4d, which holds these cuts and the
corrected ``aly_wr`` lemma, was then measured in a fresh clone with an
empty HOME, pinned to 2 cores of the 6-core machine (``taskset -c 0,1``,
so ``nproc`` gave 2) while every other process was kept on the other four
cores. It passed in 85 minutes 23 seconds (5,123 s): 3,796 s for ``make
test`` (465 jobs, 7,200 processor seconds in the pool)
with 272 s of lint and elaboration beside it, 3 s for coverage, 269 s for
the proofs (8 of 8 passed) and 1,045 s for the 30 mutants (2,042
processor seconds, 26 killed, 3 proved equivalent, 1 waived). Every run matched the model except the five
listed known failures of ``dfts_mixed_traffic``.

The ``.ci/run`` of commit bad7e20, which adds the outcome tests and fails
the format check on a file that Verible cannot format, was run the same way
pinned to 4 cores (``taskset -c 0-3``). It passed in 33 minutes 53 seconds
(2,033 s): 1,433 s for ``make test`` (479 jobs, 5,304 processor seconds)
with 203 s of lint and elaboration beside it, 2 s for coverage, 122 s for
the proofs (8 of 8) and 467 s for the 30 mutants (1,816 processor seconds,
the same verdicts). Every run matched the model except the nine listed
known failures (``dfts_mixed_traffic`` and ``rule_abort_outcome``), and
every target figure equalled that of 7030a4d. ``.ci/run`` has not been
measured on 8 cores since eb74c04.

An earlier full ``.ci/run`` (commit d906dc0, before the pool) took 55
minutes 46 seconds on 8 cores with a second ``.ci/run`` beside it for its
first 29 minutes: 233 s for lint and elaboration, 1,704 s for ``make test``
(421 runs), 3 s for coverage, 129 s for the proofs and 1,277 s for the 30
mutants. On 2 cores ``.ci/run`` was last measured before coverage and the
proofs were added, at 51 minutes 56 seconds (``taskset -c 6,7``, with other
work on the same cores).

Before the pool, the five suites of ``make test`` ran side by side. The two
top-level suites and the unit suite each compiled with half of the cores,
so the three builds asked for one and a half times the cores at the start,
and the unit suite built its nine benches one after the other and ran its
147 runs one at a time. ``make mutants`` built a clean testbench of both
builds before its first mutant. Every top-level copy compiled the Verilator
runtime again, because its makefile named another root, and every unit
mutant built its benches from scratch and ran every seed of its test.

The flow of this section has not yet been timed as a whole. The pieces
below were measured with ``/usr/bin/time`` or the pool's ``times.tsv`` on
the 8-core machine while seven synthesis runs at a higher priority and
other builds held the load average between 20 and 26, so the wall-clock
times are long and the processor times compare best. The RTL, testbenches
and tests were those of commit e8ae259, which the new scripts leave as they
are.

.. list-table::
   :header-rows: 1

   * - piece
     - command
     - processor time (wall-clock)
   * - small top-level build with coverage, ``-j 2``
     - ``ALY_COVERAGE=1 dv/tb/top/build.sh small``
     - 537 s (2,582 s)
   * - large top-level build with coverage, ``-j 2``, stopped unfinished
     - ``ALY_COVERAGE=1 dv/tb/top/build.sh large``
     - 57 s to verilate, 971 s for 56 of its 100 objects
   * - ``aly_idft`` bench with coverage, one slot
     - ``dv/tb/run_unit_tests.sh --build idft`` in the pool
     - 102 s (477 s)
   * - ``aly_qr`` benches of both builds with coverage, three slots
     - ``dv/tb/run_unit_tests.sh --build qr`` and ``qr_small`` in the pool
     - 175 s (391 s) and 94 s (222 s)
   * - the 18 ``aly_idft`` runs, one slot
     - ``dv/tb/run_unit_tests.sh --run idft ...`` in the pool
     - 155 s, ``idft_cycles`` 71 s of it
   * - the 103 top-level runs of the small build, three slots
     - ``dv/tb/top/run_tests.sh small --run ...`` in the pool
     - 96 s (97 s), all passed
   * - model self-checks
     - ``dv/tests/model/run.sh``
     - 121 s
   * - fixed-point loss, quick mode, three processes
     - ``python3 dv/tests/target3/run.py --processes 3``
     - 587 s (969 s), 12 passed
   * - mutant M26 before, clean ``aly_idft`` build without coverage and
       ``idft_sizes`` seeds 1 to 3
     - ``scripts/mutant_one.sh M26`` of commit e8ae259
     - 66 s (474 s), killed
   * - mutant M26 after, copy of the coverage build and seed 1
     - ``scripts/mutant_one.sh M26``
     - 13 s (180 s), killed by a design assertion, one generated file
       compiled again
   * - mutant M05 after, copy of the small coverage build
     - ``scripts/mutant_one.sh M05``
     - 33 s (132 s), and 28 s (42 s) again once ``build.sh`` removed the
       old binary first, killed by 18 data mismatches both times
   * - mutant M11 after, copies of the ``aly_qr`` coverage builds of both
       builds
     - ``scripts/mutant_one.sh M11``
     - 48 s (298 s), killed on both benches
   * - mutant M04 after, copy of the small coverage build
     - ``scripts/mutant_one.sh M04``
     - 34 s (136 s), survived, as its waiver says
   * - the four ``aly_idft`` mutants through ``make mutants``, two slots
     - ``scripts/mutants.sh`` with only ``aly_idft`` active, in a copy of
       the tree
     - 190 s (344 s), four killed

``scripts/run_tests.sh`` itself was run in a copy of the tree cut down to
five top-level runs of the small build and the four ``arith`` runs, with
stand-ins for the model and target 3 suites. It printed ``11 passed, 0
failed`` after the pool, the summaries, the known-failure check and the
coverage merge, so the steps around the pool work, but it says nothing of
the time of the whole suite.

Most of a top-level mutant's time is the verilation of the small build
(about 25 s), because a fault changes one or two generated files. The
copies of the four ``aly_idft`` mutants were seeded from a build made in
another folder, so they compiled the Verilator runtime again (about 30 s
each), which a run in one checkout does not.
