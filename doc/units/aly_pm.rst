aly_pm
======

``aly_pm`` owns the clock gate of every gated unit, the engine enables of the
K-best array and the enable of the DFT-spread path. It runs on the ungated
clock. It has three parts:

* ``aly_pm_gate``, one per unit of the build, holds the registered open
  state of the unit's gate, counts idle cycles and drives one
  ``aly_clock_gate``;
* ``aly_pm_load`` keeps the running load count and the LOAD_HIGH decision;
* ``aly_pm_quiesce``, one for engine 1 and one for the DFT-spread pair,
  stops feeding its unit, waits for it to drain, closes its gate, and opens
  it again before feeding resumes.

The register-level behaviour (engine count rule, quiesce, PM_STATUS) is
specified in the Power management section of ``interface.rst``. This
document covers how it is built and what every unit must do for it.

Ports
-----

.. csv-table::
   :header: "port", "dir", "width", "meaning"

   "``clk``, ``rst_n``", "in", "1", "ungated clock, synchronized reset"
   "``test_en``", "in", "1", "passed to every ``aly_clock_gate``; forces its clock through"
   "``cfg_pm_engine_mode``", "in", "2", "PM_CTRL.ENGINE_MODE"
   "``cfg_pm_gate_en``", "in", "1", "PM_CTRL.GATE_EN"
   "``cfg_pm_idle``", "in", "16", "PM_IDLE"
   "``cfg_pm_thresh_low``, ``cfg_pm_thresh_high``", "in", "16", "PM_THRESH.LOW and HIGH"
   "``cfg_all_job``, ``cfg_all_ctx_busy``", "in", "``NUM_CTX`` contexts", "context table and context ownership"
   "``cfg_rd_credit``", "in", "20", "INPUT_CREDIT"
   "``qr_disp_valid``, ``qr_disp_ready``, ``qr_disp_hdr``", "in", "1, 1, ``item_hdr_t``", "the rot stream handshake into the dispatcher, observed"
   "``unit_wake``", "in", "``NUM_GATED``", "per unit, the OR of the unit's input valids"
   "``unit_busy``", "in", "``NUM_GATED``", "per unit, its ``busy`` output"
   "``unit_clk``", "out", "``NUM_GATED``", "per unit, the gated clock"
   "``unit_gate_open``", "out", "``NUM_GATED``", "per unit, the registered open state (the unit's ``gate_open``)"
   "``pm_array_engine_enable``", "out", "``ENGINES_MAX``", "engines the dispatcher may give new vectors"
   "``pm_all_dfts_enable``", "out", "1", "the DFT-spread path may be given new items (PM_STATUS.DFTS_ON)"
   "``pm_cfg_gate_open``", "out", "``NUM_GATED``", "PM_STATUS[9:0], equal to ``unit_gate_open``"
   "``pm_cfg_engines_active``", "out", "2", "PM_STATUS.ENGINES"
   "``pm_cfg_quiesce``", "out", "1", "PM_STATUS.QUIESCE"
   "``pm_cfg_load_high``", "out", "1", "PM_STATUS.LOAD_HIGH"

Every per-unit vector is indexed by ``unit_e``. The parameters are
``NUM_ENGINES`` (1 or 2) and ``DFTS_EN``. A unit that the build lacks
(engine 1 with one engine, aly_idft and aly_white without DFT-spread) has no
gate and no quiesce logic. Its ``unit_clk`` and ``unit_gate_open`` are tied
low, its wake and busy inputs are ignored, and its PM_STATUS bit reads zero.

Clock gates
-----------

Every gate is open after reset. A unit that may be fed follows the idle
rule. Its gate closes on the edge that ends the PM_IDLE-th consecutive
cycle in which the unit's wake and busy are both low and GATE_EN is set. A
PM_IDLE of 0 behaves as 1. Any cycle with wake or busy high restarts the
count. A closed gate opens on the edge that ends the first cycle with wake
or busy high. ``unit_gate_open`` is high from that edge, and the gated clock
gives its first edge one cycle later, which is the first edge on which the
unit can complete a handshake.

A unit that is being quiesced, or is not fed, has its gate closed on the
edge that ends the first cycle in which its wake and busy are both low,
without waiting for PM_IDLE. A unit being reopened has its gate opened on
the next edge whatever its wake and busy. GATE_EN clear keeps every gate
open in both cases.

.. csv-table::
   :header: "situation in cycle n", "``unit_gate_open`` in cycle n + 1"

   "wake or busy high, or GATE_EN clear, or a reopen in progress", "high"
   "wake and busy low, GATE_EN set, unit quiesced or not fed", "low"
   "wake and busy low in cycles n − PM_IDLE + 1 to n, GATE_EN set, unit fed", "low"
   "otherwise", "unchanged"

The clock of a closed gate has no edges. The unit must AND each of its input
readies with ``gate_open``, so no handshake completes on an edge that the
unit does not see. With ``test_en`` high every gated clock runs, but
``unit_gate_open`` still follows the rules above, so every handshake still
waits for an open gate. The ports do not always follow the same cycles as
in mission mode (``known_issues.rst``, ports with ``test_en`` high).

Load count
----------

``aly_pm_load`` keeps one remaining-work counter per context and their
running total, so it never reads the ring or searches the context table.
Three events change them, each taken through a register stage so that no
cycle holds more than one add per operand path:

.. csv-table::
   :header: "event", "seen as", "effect"

   "job start", "a bit of ``cfg_all_ctx_busy`` rising; the context's job is already in ``cfg_all_job``", "12 · PRB · SYMBOLS · K/2 loaded into the context's counter and added to the total, for a valid unpaced K-best job, else 0"
   "RE passed to an engine", "``qr_disp_valid`` and ``qr_disp_ready`` with a data item of a valid unpaced K-best job", "K/2 taken from the context's counter and from the total"
   "record written", "a bit of ``cfg_all_ctx_busy`` falling", "the context's counter cleared and its value taken from the total"

At most one job starts every 8 cycles, so one start pipeline serves every
context. The product PRB · SYMBOLS is one 9 × 4 multiply, and the factor 12
and K/2 are shifts and one add, each in its own stage. The load is the total
plus 4 · INPUT_CREDIT, registered. LOAD_HIGH is a flop loaded from the load
by the rule of ``interface.rst``, with the thresholds shifted left by 8.

The observed rot handshake counts an RE when it enters the dispatcher, one
FIFO stage before it is bound to an engine.

Quiesce
-------

Each ``aly_pm_quiesce`` holds a state and drives the enable of its unit
group and the open and close requests of the group's gates.

.. csv-table::
   :header: "state", "enable", "gate request", "leaves when"

   "ON", "high", "none (idle rule)", "the group is no longer wanted, to DRAIN"
   "DRAIN", "low", "close when idle", "a cycle in which every wake and busy of the group is low, to OFF"
   "OFF", "low", "close when idle", "the group is wanted, to WAKE"
   "WAKE", "low", "open", "every gate of the group has its registered open state high, to ON"

QUIESCE (PM_STATUS[20]) is the OR over the instances of state DRAIN or WAKE.
Engine 1 is wanted when the engine count of ``interface.rst`` is two, and
it resets to ON. The DFT-spread pair is wanted while any context is busy
with a job that has MODE set and passed validation, and it resets to OFF,
so its gates, open after reset like every gate, close on the first idle
cycle. Engine 0 and the other units are always fed and have no quiesce.

The enable of engine 1 is ``pm_array_engine_enable[1]``. The dispatcher
binds a vector to an engine only while its enable is high, so after the
edge that enters DRAIN no new vector is bound to the engine. The vector
bound on that edge is already in the engine's queue and holds its busy high,
so DRAIN cannot see a false idle cycle. The enable of the DFT-spread pair
is ``pm_all_dfts_enable``. The unit that routes DFT-spread items to aly_idft
must hold them while it is low. In this release no such unit is built, the
pair's wake and busy are tied low, and the enable drives only DFTS_ON.

Quiesce bound
~~~~~~~~~~~~~

The bound is 2 cycles, counted over the cycles of DRAIN and WAKE in which
the group holds nothing. DRAIN leaves on the edge that ends its first such
cycle, so it has at most one. WAKE raises the open request in its first
cycle, the gate's open state is high from the next edge, and WAKE leaves on
the edge after, so it has at most two, and only one when the gate was
already open. A group in WAKE never holds work, because it is not fed. The
drain cycles, in which the group still holds work, are not part of the
bound, because they depend on how fast the rest of the block takes the
group's output. In the top-level test pm_quiesce (``dv/tb/top/run_tests.sh
large pm_quiesce``) the longest quiesce of an engine under traffic took 527
cycles with seed 1 and 606 cycles with seed 2, from the PM_CTRL write to
QUIESCE low, and a reopen took at most 6 cycles.

Isolation policy
----------------

Clock gating stops a whole unit while it is idle. Within a working unit
every datapath register has its own load enable, and the enable is high
only on the cycle the register takes new data for an item. Each unit
implements these rules for the job whose data is in the stage:

* the operand registers of a layer lane at or above the job's LAYERS never
  load;
* the operand registers of an antenna lane at or above ``NUM_ANTENNAS``
  never load;
* the operand registers of a tree level at or above 2 · LAYERS never load;
* lanes of list entries that are not valid never load.

A lane that is not loaded keeps its old value, which no later stage reads
for that job. Each check below asserts that the registers keep their value
on every edge on which their stage loads an item whose job lacks the lane.

.. csv-table::
   :header: "unit", "registers checked", "checker"

   "aly_lin", "stage 0 and stage 1 operands per layer", "``aly_lin_checker``"
   "aly_llr", "symbol bits per tree level, and every per-slot register of stages 2 to 6 per sorted position", "``aly_llr_checker``"
   "aly_qr", "norm and cross products, norm sums and rounded norms per column of every step, and the cross sums and Gram entries of every column pair", "``aly_qr_step_checker``"
   "aly_qr", "rotator products and sums per sorted position", "``aly_qr_rotate_checker``"
   "aly_mmse", "Gram products and column buffer per antenna, Cholesky input load enable per layer", "``aly_mmse_gram_checker``"
   "aly_mmse", "load enables of the Cholesky steps per absent column, and load counts of their shared registers", "``aly_mmse_step_checker``"
   "aly_mmse", "finish, weight, projection and equalization operands per layer", "``aly_mmse_finish_checker``, ``aly_mmse_apply_checker``"
   "aly_mmse", "group inverse operands per layer", "``aly_mmse_ginv_checker``"
   "aly_white", "group sums, slot lanes, solver D, S and V, bias, gain and channel column, and apply-stage operands per layer", "``aly_white_checker``"

Target 4 measurement
--------------------

Target 4 requires that at one-third load the flop enables of each K-best
engine, of aly_qr and of aly_idft are high on at most 40% of cycles. Full
load is the slot of target 1: 3,276 subcarriers, 12 data symbols, 4 layers,
256-QAM, K = 8, in 0.5 ms (166,500 cycles). One-third load is that slot
at one third of the bandwidth, with its input paced at air rate:

.. csv-table::
   :header: "parameter", "CP-OFDM", "DFT-spread"

   "allocation", "91 PRB (1,092 subcarriers)", "90 PRB (1,080 subcarriers, the largest valid size up to one third)"
   "layers, modulation, K", "4, 256-QAM, K = 8", "4, 256-QAM, K = 8"
   "symbols per slot", "12 data symbols, one job per slot with PACED set", "12 data symbols, one job per slot with PACED set"
   "pacing", "symbol s of a slot credited at cycle 11,893 · s after the slot starts", "the same"
   "engine mode", "0 (load-driven), GATE_EN set, PM_IDLE 16", "the same"

The symbol period of 11,893 cycles is 166,500 / 14 rounded up, so the 12
data symbols end within the slot and the last two symbol periods carry no
data, as the pilot and control symbols would. The measurement runs at least
4 slots back to back, and its window is every ungated ``clk`` cycle from the
start of the first slot to the end of the last.

Each counted unit's bound checker keeps a 64-bit count of enabled flop bits.
On every edge of the unit's own gated clock it adds, over all the unit's
registers, the register's width where its load enable is high on that
cycle. It also holds FLOP_BITS, the total flop bits of the unit as counted.
Under ``ALY_ACTIVITY`` the checker reports both through the DPI-C function
``aly_activity_report(unit, enable_bits, flop_bits)`` from a ``final``
block, with the unit names ``aly_kb0``, ``aly_kb1``, ``aly_qr`` and
``aly_idft``. The top-level testbench defines ``ALY_ACTIVITY``, implements
the function, counts the window's cycles and reports enable_bits /
(FLOP_BITS · cycles) per unit. Unit testbenches do not define
``ALY_ACTIVITY``.

Known limitations
-----------------

* Paced jobs count through INPUT_CREDIT at the K = 8 cost, whatever their K.

Checker
-------

``aly_pm_checker`` is bound to every ``aly_pm`` instance. For every unit of
the build it asserts that the gate does not close in a cycle after one in
which it was open and the unit's busy or wake was high, that a wake opens
the gate on the next edge, and that GATE_EN clear opens it on the next edge.
For units the build lacks it asserts that the gate is never open. For every
quiesced group it asserts that the quiesce bound holds, once as a
concurrent property and once as a counter compared with the bound in a
single-expression ``assert property`` for SymbiYosys, that a group that is
fed has its quiesce finished, and that a group in OFF or WAKE has wake and
busy low, so nothing is dispatched to it. It also asserts that engine 0 is
always enabled, that ``pm_cfg_engines_active`` equals the number of enabled
engines, that the load total equals the sum of the context counters and
that no context counter underflows.

The quiesce bound is also proved with SymbiYosys by k-induction (depth 8)
on ``aly_pm_quiesce`` with two ``aly_pm_gate`` instances, as for the
DFT-spread pair, with every input free. It runs in CI under ``make
formal``, and ``make formal PROOFS=pm_quiesce`` runs it alone.
The harness adds four invariants that make the bound inductive. With the
open request removed from the gate in a copy, the proof fails at step 4.
