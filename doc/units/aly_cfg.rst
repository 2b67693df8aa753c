aly_cfg
=======

``aly_cfg`` is the AXI4-Lite register slave and the owner of the job ring,
the eight job contexts, the completion indices, the input credit, the
interrupts and the abort sequence. Everything it shows at the register port
is specified in ``interface.rst``. This section gives the structure, the
timing and the choices that ``interface.rst`` leaves to the unit. It runs on
the ungated clock.

Structure
---------

.. csv-table::
   :header: "module", "contents"

   "``aly_cfg``", "register file, read multiplexer, tail and COMP_RD acceptance, input credit, IRQ_STATUS, IRQ_ENABLE, ERROR_INFO and the interrupt flops"
   "``aly_cfg_port``", "AXI4-Lite channels: one holding register each for AW, W and AR, the B and R registers, ordering of reads against writes, and the software side of the ring RAM"
   "``aly_cfg_ring``", "the ring RAM (two ``aly_ram_1p`` of 256 × 32), bank arbitration and the descriptor copy sequencer with its eight-word descriptor register"
   "``aly_cfg_check``", "field decode into ``job_t`` and the validation checks, one register stage"
   "``aly_cfg_jobs``", "start decision, context reservation, RING_HEAD, JOB_SEQ, COMP_WR, the context table, the start queue to ``aly_rd`` and the abort state"

.. code-block:: text

    s_axil --> aly_cfg_port --+--> register file --> irq_done, irq_error
                              |        ^
                              |        | head, seq, COMP_WR, events
                              v        |
                        aly_cfg_ring --+--> aly_cfg_check --> aly_cfg_jobs --> cfg_all_job
                        (2 x 256 x 32)                          |     ^         cfg_rd_start
                                                                v     |
                                                          cfg_rd_abort  wr_cfg_done

Parameters
----------

.. csv-table::
   :header: "parameter", "large", "small", "use"

   "``NUM_LAYERS``", "4", "2", "BUILD, LAYERS check"
   "``NUM_ANTENNAS``", "8", "4", "BUILD"
   "``NUM_ENGINES``", "2", "1", "BUILD"
   "``KBEST_MAX``", "16", "8", "BUILD[13], KBEST check"
   "``PRB_LIMIT``", "273", "106", "BUILD, PRB check"
   "``DFTS_EN``", "1", "0", "BUILD[12], MODE check"

Ports
-----

The ports are those of the aly_cfg table in ``microarchitecture.rst``, plus
``clk`` and ``rst_n`` (the synchronized reset). The register port is
``s_axil_awaddr`` (12 bits), ``s_axil_awprot`` (3), ``s_axil_awvalid``,
``s_axil_awready``, ``s_axil_wdata`` (32), ``s_axil_wstrb`` (4),
``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_bresp`` (2),
``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_araddr`` (12),
``s_axil_arprot`` (3), ``s_axil_arvalid``, ``s_axil_arready``,
``s_axil_rdata`` (32), ``s_axil_rresp`` (2), ``s_axil_rvalid`` and
``s_axil_rready``. The remaining widths are:

.. csv-table::
   :header: "port", "width"

   "``cfg_rd_credit``", "20"
   "``rd_cfg_credit_take_count``", "6"
   "``cfg_all_noise_floor_mant``, ``cfg_all_noise_floor_exp``", "16, 8 (two's complement)"
   "``cfg_llr_clip``", "7"
   "``cfg_wr_comp_base``, ``cfg_wr_comp_slot``", "32 (bits [4:0] zero), 6"
   "``cfg_pm_engine_mode``, ``cfg_pm_gate_en``", "2, 1"
   "``cfg_pm_idle``, ``cfg_pm_thresh_low``, ``cfg_pm_thresh_high``", "16 each"
   "``pm_cfg_gate_open``, ``pm_cfg_engines_active``, ``pm_cfg_quiesce``", "10, 2, 1"

``cfg_wr_comp_slot`` is COMP_WR[5:0], the ring slot of the oldest record not
yet acknowledged. Record n goes to slot ``seq[5:0]`` of its context, which is
the same value, so ``aly_wr`` can use either.

Register port
-------------

Each of AW, W and AR has a one-entry holding register, and each ready is the
synchronized reset ANDed with "holding register empty". The ready outputs
therefore rise on the edge on which the reset synchronizer releases, and the
first handshake completes on the third rising edge after ``rst_n`` rises,
as ``interface.rst`` states. AW and W are accepted independently. A write
executes once both are held and the B register is free or being emptied. A
register read executes once the R register is free or being emptied. A ring
read is issued to the RAM first and loads the R register in the next cycle.
The response timing of every access is given in ``interface.rst``, Register
map.

.. csv-table::
   :header: "access, with BREADY and RREADY held high", "accesses at most"

   "register write", "1 every 2 cycles"
   "register read", "1 every 2 cycles"
   "ring write", "1 every 2 cycles"
   "ring read", "1 every 3 cycles"

Address bits [1:0] and both PROT inputs are ignored. A write to a mapped
read-only register is answered with OKAY and changes nothing. A read of the
ring window returns OKAY and the RAM word.

Reads and writes are ordered as follows. A held read that cannot execute in
the current cycle holds back the held write. So a read accepted before or in
the same cycle as a write returns the value before the write. A read accepted
after BVALID of a write has risen returns the value after it. A read
accepted in between can return either.

Register timing
---------------

A register write takes effect on the edge on which its BVALID rises. The
cycle after that edge is cycle 1 in the table below.

.. csv-table::
   :header: "write", "visible effect"

   "RING_TAIL (doorbell) with ENABLE set and a job startable", "start decision in cycle 1, descriptor reads in cycles 2 to 9, validation in cycle 11, commit at the end of cycle 12. ``cfg_rd_start_valid``, RING_HEAD, JOB_SEQ and STATUS show the job from cycle 13"
   "CTRL.ENABLE set with jobs queued", "as the doorbell"
   "CTRL.ENABLE cleared", "no decision from cycle 1. A job whose decision came earlier still starts, so up to two jobs can start within the next 12 cycles"
   "CTRL.ABORT", "ABORTING, ``cfg_rd_abort`` and RING_HEAD = RING_TAIL from cycle 1"
   "COMP_RD", "used by the start decision from cycle 1"
   "IRQ_STATUS, IRQ_ENABLE", "``irq_done`` and ``irq_error`` follow from cycle 1"
   "NOISE_FLOOR, LLR_CLIP, PM_CTRL, PM_IDLE, PM_THRESH", "outputs change from cycle 1"

Job start
---------

A start decision needs the conditions of ``interface.rst``, no descriptor
copy in progress other than in its last read cycle, and no ABORT write in
the same cycle. Two counts include the copies that have been decided but not
committed (at most two): the ring is taken as not empty only if
(RING_TAIL − RING_HEAD) mod 128 exceeds that number, and the completion slot
check is (JOB_SEQ − COMP_RD) mod 128 + that number < 64. A copy takes the
entry at RING_HEAD plus that number. With 63 records written and unconsumed
and 8 jobs queued, exactly one job starts.

The decision reserves the lowest-numbered context that is neither in use nor
reserved. A context freed by ``wr_cfg_done_valid`` in one cycle can be
reserved from the next cycle on. With the conditions holding, decisions
come every 8 cycles, so jobs start at one per 8 cycles and the 8th job of a
burst of doorbells starts 56 cycles after the first.

The copy reads word w of the entry in cycle w of the copy, from bank w mod 2,
and the words go into an eight-word register. The validation stage decodes
the fields, applies every check of ``interface.rst`` and records the lowest
failing code. The DFT-spread size check is a table of the 53 PRB values that
are 2^a · 3^b · 5^c up to 270. The load check compares PRB with
floor(400 / LAYERS), so no multiplier or divider is used.

At commit the job is written to its context, the context is marked in use,
RING_HEAD and JOB_SEQ advance, and the context tag is pushed into the start
queue. The queue has 8 entries, one per context, so it never refuses a push.
``cfg_rd_start_valid`` offers the tags in job order and holds each until
``cfg_rd_start_ready``. INVALID jobs are offered like any other.

Contents of a context
~~~~~~~~~~~~~~~~~~~~~

``cfg_all_job[c]`` is written only at the commit of a job into context c and
is stable until the context is freed. After a reset, contexts that have not
been written hold undefined values.

.. csv-table::
   :header: "field", "value"

   "descriptor fields", "the raw field values, also those that the job ignores (MOD1 and LLR_BASE1 without TWO_CW, KBEST and SEED on a linear job) and those of an INVALID job"
   "``seq``", "JOB_SEQ at commit"
   "``slot``", "ring entry the descriptor was copied from"
   "``invalid``, ``field``", "set with the lowest failing code, else 0 and FIELD_NONE"

Completion
----------

``wr_cfg_done_valid`` in cycle D frees context ``wr_cfg_done.ctx`` and, at
the end of cycle D, advances COMP_WR and sets DONE. If the status is not OK
it also sets ERROR and loads ERROR_INFO with the status from ``wr_cfg_done``
and the field code and slot from the context. The field code is the one of
the validation, so it is nonzero only for a job that failed validation, also
when that job ends as ABORTED. ``irq_done`` and ``irq_error`` are high from
cycle D + 1. ``wr_cfg_done_valid`` must name a context in use, and it can
come in any cycle, also in the cycle of a commit.

Interrupts
----------

Both interrupt outputs are flops loaded from the next value of IRQ_STATUS
and IRQ_ENABLE, so they change on the same edge as the registers. When a
write-one-to-clear and an event meet on a bit in one cycle, the bit stays set.

Input credit
------------

The credit is updated once per cycle to min(credit − taken + written,
2^20 − 1), where taken is ``rd_cfg_credit_take_count`` when
``rd_cfg_credit_take_valid`` is high and written is bits [19:0] of an
INPUT_CREDIT write, each zero otherwise. ``aly_rd`` must never take more than
``cfg_rd_credit``. In the cycle an abort completes, the credit is set to the
written value, so a credit write in that cycle is kept and the old credit is
lost.

Abort
-----

An abort proceeds in four steps.

1. The CTRL write with ABORT set takes effect. ABORTING and ``cfg_rd_abort``
   rise, RING_HEAD is set to RING_TAIL, and every copy that has been decided
   but not committed is dropped with its context reservation, because its
   entry still lies between head and tail. This includes a job whose commit
   would have happened in that cycle.
2. ``aly_rd`` flushes and pulses ``rd_cfg_abort_done``. ``cfg_rd_abort``
   falls on the next edge. The block always waits for this pulse, also when
   no job was in flight.
3. The jobs in flight complete through ``wr_cfg_done_valid`` as usual.
4. In the first cycle after the pulse in which no context is in use, the
   credit is cleared, ABORTING falls and ABORT_DONE is set, all on the same
   edge.

While ABORTING is set, ENABLE can be written, further ABORT writes are
ignored and tail writes are accepted under the usual rule. Queued jobs start
from the cycle after ABORTING falls, provided ENABLE is set.

Ring RAM
--------

The ring is two ``aly_ram_1p`` of 256 × 32, even words in bank 0 and odd words
in bank 1, each addressed by entry and word / 2. A descriptor copy reads one
word per cycle and alternates banks, and it has priority over software. A
software ring access to the bank that the copy uses in that cycle waits one
cycle. A held ring read goes before a held ring write. Software can read and
write any entry at any time, with the outcome for entries between head and
tail given in ``interface.rst``.

Buffers
-------

.. csv-table::
   :header: "buffer", "depth", "reason"

   "AW, W and AR holding registers", "1 each", "the register port needs no throughput"
   "descriptor register", "8 words", "one copy; the next copy's first word arrives after validation has read the last word"
   "validated job register", "1", "commit the cycle after validation"
   "copies decided and not committed", "2", "decision to commit is 11 cycles, decisions are 8 cycles apart"
   "start queue", "8 tags", "one per context"

Reset
-----

Reset clears the holding, B and R registers, the ring indices, JOB_SEQ,
COMP_WR, COMP_RD, the credit, the context in-use bits and reservations, the
start queue, the abort state and every register to its ``interface.rst``
reset value. The ring RAM, the descriptor register and the context table keep
their contents and are not read until written again.

Checker
-------

``aly_cfg_checker`` is bound to every ``aly_cfg`` instance. It asserts:

* no ready or valid output, interrupt, start offer or flush request during
  reset;
* B and R responses held stable until accepted, and the master's AW, W and
  AR requests held until accepted;
* ``irq_done`` and ``irq_error`` equal to the OR of the enabled status bits;
* ring occupancy at most 64, completion slots taken at most 64, jobs in
  flight at most 8, and COMP_RD never ahead of COMP_WR;
* at least 8 cycles between start decisions, no decision during an abort,
  and room in the start queue at every commit;
* start offers only for contexts in use, held until taken;
* completions only for contexts in use, with a defined status;
* a context's contents unchanged while it stays in use;
* credit takes no larger than the credit;
* ``cfg_rd_abort`` only while ABORTING is set;
* no software ring access to a bank that the copy is using.
