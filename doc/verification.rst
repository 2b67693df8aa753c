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
   * - ``tb_reg_tests.cpp``, ``tb_job_tests.cpp``, ``tb_perf_tests.cpp``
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

   verilator --cc --exe --build -j 2 --assert -DALY_ASSERT \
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
     dv/tb/top/tb_perf_tests.cpp dv/model/aly_model.cpp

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

Every flop starts from a random value (``+verilator+rand+reset+2``), and
``rst_n`` is held low for a random number of cycles. Before that first reset
the testbench clocks the random state for four cycles with ``rst_n`` high and
ignores design assertions, because a flop whose synchronized reset starts
low, or whose clock gate starts closed, would otherwise see no reset edge in
simulation. The seed sets both the testbench's random stream and
Verilator's. A run that passes its cycle budget (``+budget=``, two million
cycles by default) fails. A design assertion that fires also fails the run.
``test_en`` is low in every test.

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
a new record B response.

Paced jobs have their headers and channel blocks written at once and their
RE records written at air time. The driver adds the records that have
arrived to INPUT_CREDIT, and the memory model fails a run that reads an RE
beat before all its records have credit.

Measurements
~~~~~~~~~~~~

The ``perf_`` tests print a ``RESULT`` line. They fail only on a functional
mismatch, never on the figure itself.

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

Air time is 11,893 cycles per NR symbol and 23,786 per LTE-A symbol, with 14
symbols per slot or subframe. Symbols 2 and 11 (NR) or 3 and 10 (LTE-A) are
left empty for DMRS, and the REs of a symbol arrive evenly over it. A paced
run fails if any RE beat is accepted more than 128 beats (the RE staging
buffer of ``aly_rd``) after its own arrival.

``+wait=PERCENT`` replaces a measurement's wait states. It shows that the
staging check can fail: at G = 2 the read port needs 0.826 beats per cycle,
so ``perf_target2`` with an even seed and ``+wait=45`` falls behind air rate
and stops once an RE beat lags its arrival by more than 128 beats.

Unit testbenches
----------------

The reciprocal square root and reciprocal blocks, ``aly_qr`` and the
``aly_kb`` engine have testbenches of their own. Each is a C++ program built
by Verilator around a small SystemVerilog top that instantiates the unit with
the large build's parameters and turns its packed stream items into plain
ports. Assertions are on (``--assert -DALY_ASSERT``), with the unit's checker
and bind files, ``aly_common_bind.sv`` and the common checkers compiled in.
The RTL of a unit is every file of its directory in ``rtl/large.f``, with
``rtl/pkg/aly_pkg.sv`` and the common wrappers.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/arith/tb_unit.h``
     - clock, reset, seed, cycle watchdog and check counting, shared by the
       three testbenches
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
   * - ``dv/tb/run_unit_tests.sh``
     - builds the three programs, runs every test on its fixed seeds

Running
~~~~~~~

You run the whole suite, or the tests whose name matches a pattern, with

.. code-block:: sh

   dv/tb/run_unit_tests.sh
   dv/tb/run_unit_tests.sh qr_abort
   build/unit/qr/Vtb_qr +test=qr_random +seed=2 +dump=groups.json \
     +verilator+rand+reset+2 +verilator+seed+2

The script builds each testbench into ``build/unit/<unit>`` with
``-j 2``, runs every test once per seed of the list at its top, writes a log
per run to ``build/unit/logs``, prints the ``RESULT`` lines of each run and
ends with ``N passed, M failed``. It exits non-zero on any failure, and a
build that fails, a missing binary, a crash or a time-out counts as a
failure of every run it affects. After each ``aly_qr`` run it checks the
dump with ``check_qr.py``, whose failure fails the run. A clean build takes
about five minutes, most of it for the engine, and the runs less than a
minute.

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
       fields included; key order of the list; ``busy`` while a vector is
       held; ready low while ``gate_open`` is low; acceptance on the first
       edge after reset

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
   * - ``arith_table``
     - every table index of both blocks at every shift that reaches it, at
       both bucket edges and one value inside, one input per cycle
     - 1 2
   * - ``arith_random``
     - 20,000 random inputs per block, uniform and log-uniform, powers of two
       and four and their neighbours, zero and full scale, with 30% gaps
     - 1 2 3
   * - ``arith_reset``
     - 20 resets with both pipelines full; nothing from before a reset may
       come out after it
     - 1 2
   * - ``qr_random``
     - 14 jobs of 2 to 4 layers, every G, 1 or 2 symbols, 1 to 3 PRBs, SNR of
       0 to 40 dB, 30% input gaps and output backpressure, contexts reused
     - 1 2 3
   * - ``qr_identical``
     - two identical channel columns in every group
     - 1 2
   * - ``qr_saturated``
     - every channel and RE component at ±(2^17 − 1), as zero noise variance
       gives after normalization
     - 1 2
   * - ``qr_linear``
     - linear and single-layer jobs between K-best jobs, then a linear job
       with no gaps whose pass-through rate must be one item per cycle
     - 1 2
   * - ``qr_layers``
     - jobs of 2 and 3 layers only
     - 1 2
   * - ``qr_abort``
     - every other job aborted: its chan stream stops after a random number
       of groups, possibly part-way through a group, and its re stream after a
       random number of REs, each followed by an ABORTED marker
     - 1 2 3 4 5
   * - ``qr_throughput``
     - one 4-layer job at G = 2 with 300 groups, both inputs always valid,
       the output always ready
     - 1
   * - ``qr_reset``
     - three resets in mid-traffic with every ready and ``qr_disp_valid``
       checked low during reset and until the first edge after it, then new
       jobs on the same contexts
     - 1 2
   * - ``kb_random``
     - 240 vectors from random channels through the model's QR, 2 to 4
       layers, random K, mixed modulations per position, SNR of 0 to 40 dB,
       half seeded, 30% gaps and backpressure
     - 1 2 3
   * - ``kb_modulation``
     - 16 four-layer vectors for every modulation at every K
     - 1 2
   * - ``kb_corner``
     - QPSK at K = 16 (levels with fewer children than K), 40 dB vectors
       whose survivors all share a bit, 256-QAM at 30 dB where one parent
       gives both survivors of a pair, and full-scale inputs; each case must
       occur at least once
     - 1 2
   * - ``kb_tie``
     - rotated components exactly on a midpoint between two points, with
       R_ii = 64 and no or integer interference, so residual and distance ties
       are everywhere
     - 1 2
   * - ``kb_mixed``
     - 240 vectors of different K, 1 to 4 layers and modulations back to
       back, with no or few gaps, and ``gate_open`` low on 10% of cycles
     - 1 2 3
   * - ``kb_throughput``
     - 400 four-layer vectors per K with no gaps and no backpressure
     - 1
   * - ``kb_reset``
     - three resets in mid-traffic with ``kb_coll_valid`` and ``busy`` checked
       low during reset, then a clean run
     - 1 2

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
   * - ``aly_qr`` pass-through items of a linear job
     - ``qr_linear``
     - 1 cycle
     - 1.000 cycle
   * - ``aly_kb`` 4-layer vectors at K = 4, 8, 16
     - ``kb_throughput``
     - 2, 4 and 8 cycles
     - 2.000, 4.000 and 8.000 cycles
   * - largest relative error of ``aly_rsqrt`` and ``aly_recip``
     - ``arith_table``, ``arith_random``
     - 2^−13
     - 2^−13.42 and 2^−13.89

The unit testbenches run the large build's parameters only. ``aly_qr`` runs
with ``gate_open`` held high, and its tests drive neither INVALID markers nor
DFT-spread groups.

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
       value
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
       every LLR written as the model gives with those beats zeroed
     -
   * - ``job_write_error``
     - SLVERR and DECERR on LLR bursts: WRITE_ERROR on exactly those jobs
     -
   * - ``job_abort``
     - abort at random points: ABORTED records whose byte counts give a
       matching prefix, dropped jobs without records or writes, credit
       cleared, ABORT_DONE; a job queued during the abort is kept and runs
       once ENABLE is set again; then a job checked against the model
     - R8
   * - ``job_abort_dfts``
     - as ``job_abort`` with DFT-spread jobs among those aborted (large build)
     - R8
   * - ``job_reset_traffic``
     - reset with bursts outstanding, a read from the first edge allowed,
       registers back at reset, no write to old buffers, then clean jobs
     - R10
   * - ``job_paced``
     - paced and unpaced jobs mixed, REs written at air time, no RE read
       before credit
     - C1
   * - ``job_light_load``
     - single small jobs with idle gaps so clock gates close and reopen,
       PM_STATUS bits of absent units zero
     - R12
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

Planned once DFT-spread is built: a scaling test that runs one job twice,
the second time with y, H and σ² scaled together by 2^10 (exponent fields
shifted, NOISE_FLOOR scaled with them), and requires identical LLRs in both
modes (C3), and a mixed-traffic run that reports the wait of a CP-OFDM
symbol queued behind a DFT-spread symbol (R16).

Reference model
---------------

The reference model in ``dv/model`` computes, for one job, the LLR byte
streams and the completion record that the block must write. It is written
from ``interface.rst``, ``numerics.rst`` and the unit sections under
``doc/units``, never from the RTL. It covers CP-OFDM jobs of every detector
(K-best with and without seed, linear, single layer) on both builds, and
every INVALID job. Every stage is a template on its number type. With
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
   * - ``aly_job.h``, ``aly_memory.h``, ``aly_model.cpp``
     - descriptor fields and validation, beat reads with error zeroing, the job loop, codeword streams and record
   * - ``aly_model_real.h``
     - ``run_job_real``, the job in double precision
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
   g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -o build/model/aly_qam_table dv/tests/qam/aly_qam_table.cpp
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
   * - ``check_cli.py``
     - job files written from Python through ``aly_model_cli``: record
       fields, stream lengths, LLR signs, a beat error and an INVALID job

Not modelled yet
~~~~~~~~~~~~~~~~

DFT-spread jobs are not modelled, because no section gives the bit-true
arithmetic of ``aly_idft`` and ``aly_white``. ``run_job`` throws for a
valid DFT-spread job, so a testbench that asks for one fails.

Fixed-point loss
----------------

The bit-true model must lose at most 0.3 dB against the double-precision
model (``run_job_real``) at an uncoded bit error rate of 10^−2, with 4
layers and 8 receive antennas, for 64-QAM and 256-QAM, at low, medium and
high delay spread. The measurement runs both models on exactly the same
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
SNR_fixed − SNR_double. Job j of batch b of case c (0 to 5, in the order of
the result tables) uses seed 100000 (c + 1) + 100 b + j for NumPy's
``default_rng``.

Running
~~~~~~~

.. code-block:: sh

   dv/tests/target3/run.py                 # quick, 6 batches, 7 points, one to two minutes
   dv/tests/target3/run.py --mode full     # 16 batches, 9 points, three to five minutes
   dv/tests/target3/run.py --mode full --kbest 16 --estimate exact

The runner builds ``build/target3/fxp_loss`` with g++ unless you pass
``--no-build``, runs at most three processes, prints each batch as it
finishes, then the BER of every point and the loss of every case. It ends
with ``N passed, M failed`` over the six cases and exits non-zero if a loss
is above 0.3 dB, a curve does not cross 10^−2 within its sweep, the driver
does not build or a job fails. ``--llr-scale`` and ``--prb`` change the
descriptor's LLR_SCALE and the allocation of each job (the batch stays at
32 PRBs). The quick mode suits a regression. The figures below come from
the full mode.

Results
~~~~~~~

Every full-mode point holds 2,064,384 bits for 64-QAM and 2,752,512 bits
for 256-QAM, so about 20,000 and 27,000 errors per precision near
10^−2. The figures below were measured with
``dv/tests/target3/run.py --mode full``.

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

DFT-spread jobs are not measured, because the model does not cover them
(see "Not modelled yet"). The figures hold for the bit-true model, to which
the top-level testbench holds the RTL byte for byte.

Mutants
-------

The mutants are deliberate test bugs: one-line faults applied to a copy of
the repository and run against the test named in their row of
``dv/mutants/table.tsv``, which must fail. ``dv/mutants/README.rst`` gives
the rules of the draw. ``make mutants`` runs the rows of the units listed
in ``dv/mutants/active.txt``, one copy for every two cores at a time
(``MUTANT_JOBS`` overrides this), and prints one line per mutant and a
summary. A top-level mutant starts from a copy of the clean testbench build
in ``build/top``, which ``make mutants`` builds first if it is missing.
Generated files that the fault leaves unchanged keep their old timestamps,
so make recompiles only the few files that differ.

23 of the 30 rows are drawn. The shares of aly_idft (4) and aly_white (3)
are drawn when those units exist. A waived survivor is listed with its
reason in ``dv/mutants/waived.tsv`` (at most two). A survivor that is
neither killed nor waived is a known issue in ``known_issues.rst`` and is
named in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1

   * - result
     - mutants
   * - killed
     - M01, M02, M05, M06, M07, M08, M11, M12, M13, M14, M16, M17, M19,
       M21, M22, M23
   * - waived (unreachable in the shipped builds, or equivalent)
     - M03, M15
   * - survived, listed as known issues
     - M04, M09, M10, M18, M20
