aly_qr
======

``aly_qr`` turns each channel group of a K-best job into the sorted QR
decomposition of the augmented matrix [H̃; I] and rotates every RE of the
group to Q1^H ỹ. It also contains the two shared arithmetic blocks,
``aly_rsqrt`` and ``aly_recip``, which ``aly_rd`` and ``aly_mmse`` use as
well.

The decomposition runs as a chain of one pipeline step per sorted position.
The matrix travels through the chain as row beats of two rows each, so the
large build takes 6 beats for its 12 rows and starts one decomposition
every 6 cycles. Finished groups wait in a result queue, and the rotator
pairs each RE with the group at the head of that queue.

.. code-block:: text

   rd_qr_chan -> front (two column buffers, row streamer)
                   -> step 0 -> step 1 -> ... -> step L-1 -> result queue
                                                                |
   rd_qr_re  ----------------------------------------------> rotator -> qr_disp

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``, ``rst_n``", "in", "logic", "gated clock and synchronized reset"
   "``gate_open``", "in", "logic", "registered open state of the gate; both input readies are ANDed with it"
   "``busy``", "out", "logic", "an item is held anywhere in the unit, including the result queue"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table; ``mode_dfts``, ``det_linear``, ``layers`` and ``gran`` are read"
   "``rd_qr_chan_valid``, ``_ready``, ``_item``", "in, out, in", "``chan_item_t``", "channel columns and markers"
   "``rd_qr_re_valid``, ``_ready``, ``_item``", "in, out, in", "``re_item_t``", "REs and markers"
   "``qr_disp_valid``, ``_ready``, ``_item``", "out, in, out", "``rot_item_t``", "one rotated item per RE item, markers included, except REs dropped after an abort"

The parameters are ``NUM_LAYERS`` (4 or 2) and ``NUM_ANTENNAS`` (8 or 4).
Lanes of the packed types beyond these sizes are driven as zero.

Normal operation
----------------

A job needs a decomposition when ``det_linear`` is clear and ``layers`` is
not 1. For such a CP-OFDM job the unit expects, per symbol, one channel
group for every G REs (G from ``gran``), with the group's L columns in layer
order and ``layer_last`` on column L − 1. Every symbol must bring its own
groups, also when the job reuses one channel block for all symbols.

The channel input accepts a column whenever the column buffer being filled
is free. Two buffers alternate, so one group fills while the other is
streamed. A group starts its decomposition once the previous start is at
least 6 cycles old and the result queue has a free entry, counting groups
still in the pipeline.

An RE is accepted only when the head of the result queue is a group of its
own job. A head that belongs to another job means the two streams are out
of order, and the checker reports it. A CP-OFDM job and a DFT-spread job
can take turns at every symbol end. The merges in front of the unit give
both inputs the same sequence of symbols and markers (``microarchitecture.rst``,
Mixed traffic), so the rule holds for interleaved jobs as well. The rotator takes one RE every 2 cycles. The head is released after
the second cycle of the group's G-th RE, and the next head is available one
cycle later, so a group costs 2G + 1 cycles in the rotator.

Each output item carries the RE's header and subcarrier, ``y_rot``, and the
group's ``perm``, ``r_diag``, ``r_diag_inv`` and ``r_off``. Sorted position
i holds original layer ``perm[i]``. ``r_off`` is in the order (0,1), (0,2),
(0,3), (1,2), (1,3), (2,3). Every field of a sorted position at or beyond
the job's layer count, and every ``r_off`` entry whose column is such a
position, is zero.

DFT-spread jobs
---------------

A DFT-spread job reaches the unit from ``aly_white`` as a CP-OFDM job with
one channel group per symbol. The group holds the L whitened columns, and
the M time samples of the symbol follow as REs, the last with
``symbol_last``. The unit reads ``mode_dfts`` from the context table by the
item's ``ctx`` and, for such a job, ends the group at the RE that has
``symbol_last`` set instead of counting G REs. The ``gran`` field of a
DFT-spread job is therefore not read, and every allocation size up to
3,240 samples is rotated with the group of its own symbol.

The rotator costs 2M + 1 cycles per symbol, and the decomposition runs once
per symbol. Markers and aborts behave as for CP-OFDM jobs. An RE marker that
arrives in the middle of a symbol drops the symbol's group and every later
group of the job from the head of the result queue.

Linear jobs
-----------

For a job that needs no decomposition, channel columns and the channel
marker are accepted and dropped. Each RE item, marker included, leaves as a
rot item with the same header and subcarrier and a zero payload. These
items do not touch the result queue and load no arithmetic register. The
first RE of each group of a CP-OFDM job waits until the group's last column
has been accepted, so the items pass at one per cycle while the channel
stream keeps up (L columns for every G REs). ``aly_mmse`` equalizes the
REs of such a job only after the same columns, so the block's rate for
these jobs is set there.

Markers and abort
-----------------

The channel marker of a job enters the decomposition chain like a group but
loads no datapath register, and it takes one entry of the result queue.

When the RE marker of a job arrives, the unit drops every group of that job
still at the head of the result queue, one per cycle, and then removes the
job's channel marker and forwards the RE marker with a zero payload. The RE
marker waits until the channel marker has reached the head. For a job that
ends normally no group is left, and the checker asserts this for every
marker whose status is not ABORTED.

A group whose columns stop part-way is dropped when the channel marker
arrives. An RE whose group an abort cut short is then dropped without
output, as ``aly_mmse`` does (``units/aly_rd.rst``, "Abort"). For a job with a
decomposition this is an RE that finds its own job's channel marker at the
head of the result queue. For a CP-OFDM job without one, the rotator keeps
per context the number of complete groups not yet started by an RE and
whether the channel marker has been accepted. The first RE of a group
passes while that number is above zero, is dropped once it is zero and the
channel marker has been accepted, and waits otherwise. The RE marker of
such a job waits for its channel marker. The checker asserts that every
dropped RE belongs to a job whose channel marker is ABORTED.

Reset
-----

Reset empties the column buffers, the chain, the result queue and the
output queues. Both input readies and ``qr_disp_valid`` are low while
``rst_n`` is low, and the readies stay low until the first clock edge after
its release. The RAMs keep their contents, but no entry is read before it
is written again.

Arithmetic
----------

The formats below are in addition to those of the numerical specification.

.. csv-table::
   :header: "quantity", "format"

   "working entry a", "24 bits signed, 12 fraction"
   "unit vector entry q", "18 bits signed, 16 fraction"
   "squared norm N and Gram entry G", "exact, 24 fraction"
   "rsqrt input X", "40 bits unsigned, 18 fraction"
   "rounded Gram entry g", "41 bits signed, 12 fraction"
   "projection r", "24 bits signed, 12 fraction"

Real and imaginary parts are rounded and saturated separately. Products and
sums are exact until a ``rnd`` or ``sat`` is applied.

The augmented matrix has R + L rows. For original layer j < L, row a < R of
column j is the channel sample times 2^3, and row R + l is 2^12 when l = j
and zero otherwise. The remaining set S starts as all L layers. Step k, for
k = 0 to L − 1, works on the columns as they leave step k − 1:

1. For every j in S, N_j = Σ over all rows of (re² + im²), and
   X_j = min(rnd_6(N_j), 2^40 − 1).
2. The pivot p is the j in S with the smallest X_j, ties going to the lowest
   original layer. perm[k] = p.
3. (Y, E) is the reciprocal square root of X_p. Because X carries 18
   fraction bits, 1/√N = Y · 2^(−7−E).
4. r_diag[k] = max(min(rnd_(16+E)(X_p · Y), 2^19 − 1), 2^9). The lower
   clamp keeps R_kk ≥ 1 when rounding leaves a norm just under one.
5. r_diag_inv[k] = min(rnd_E(Y · 2^10), 2^17).
6. q = sat_18(rnd_(E+3)(a_p · Y)) for every row.
7. For every other j in S, with u = min(p, j) and v = max(p, j),
   G_uv = Σ over all rows of conj(a_u) · a_v, so that
   Re G = Σ (a_u,re a_v,re + a_u,im a_v,im) and
   Im G = Σ (a_u,re a_v,im − a_u,im a_v,re). Then g = rnd_12(G_uv) per part,
   conjugated after rounding when j < p. The projection is
   r_j = sat_24(rnd_(7+E)(g · Y)) per part, and the row of R is
   R_kj = sat_20(rnd_3(r_j)) per part.
8. Every row of every other j in S is updated to
   a_j = sat_24(a_j − rnd_16(r_j · q)), with the complex product
   (r_re q_re − r_im q_im) + i (r_re q_im + r_im q_re) taken exactly.
9. p leaves S.

``r_off`` entry (i, c) is R_i,perm[c]. The unit vector of sorted position
k keeps its top R rows, q_k. For each RE,

  y_rot[k] = sat_20(rnd_16(Σ over a < R of conj(q_k[a]) · ỹ[a])),

that is, Re = Σ (q_re y_re + q_im y_im) and Im = Σ (q_re y_im − q_im y_re),
summed exactly before the rounding.

Accuracy
--------

You can check a group against NumPy with these steps. Build A = [H̃; I] in
double precision from the 18-bit samples, put its columns in the order
``perm`` from the output, and take ``numpy.linalg.qr``, with each column of
Q and row of R multiplied by the phase that makes R's diagonal real and
positive. ỹ is the RE's samples divided by 512, and R_hw and y_hw are the
output fields divided by 512. With ‖A‖ the spectral norm of A:

.. csv-table::
   :header: "check", "bound", "largest seen"

   "every entry of R_hw − R", "2^−7 ‖A‖", "1.9 · 10^−3 ‖A‖"
   "every entry of R_hw^H R_hw − A^H A", "2^−8 ‖A‖²", "1.0 · 10^−3 ‖A‖²"
   "every entry of y_hw − Q1^H ỹ", "2^−9 ‖A‖ max(1, ‖ỹ‖)", "4.6 · 10^−4 ‖A‖ max(1, ‖ỹ‖)"
   "r_diag_inv / 2^17 − 1 / R_kk", "2^−7", "2.0 · 10^−3"
   "r_diag", "at least 2^9 (R_kk ≥ 1)", ""

The second row checks the whole augmented matrix without Q, because
R^H R = H̃^H H̃ + I holds exactly when Q1 R rebuilds H̃ and Q2 R rebuilds
the identity part. The ordering rule can be checked in double precision: at
every step, the residual squared norm of column perm[k] must not exceed
(1 + 2^−10) times the smallest residual squared norm in S, plus 2^−10.

The bounds are measured, not proven. They were met, with the margins shown,
by about 3,800 groups of random channels from 0 to 40 dB, of two identical
columns, and of channels and REs saturated at ±(2^17 − 1), in both builds.
The rotation of identical columns is the least accurate case, because the
second column's residual is the small difference of two large vectors.

Timing and buffers
------------------

.. csv-table::
   :header: "figure", "large build", "small build"

   "beats per decomposition (rows / 2)", "6", "3"
   "decomposition interval", "6 cycles", "6 cycles"
   "latency of one step, first beat in to first beat out", "21 cycles", "21 cycles"
   "last column accepted to group at the head of the result queue", "92 cycles", "48 cycles"
   "RE accepted to rot item valid", "5 cycles (4 for a pass-through item)", "5 cycles (4 for a pass-through item)"
   "result queue (RAM, 1,573 bits per entry)", "18 entries", "10 entries"
   "row buffer per step (RAM, 384 bits per beat)", "18 beats", "18 beats"
   "meta FIFO per step (3 entries), bits per entry", "32, 230, 428, 626", "28, 146"
   "step output register", "230, 428, 626, 664 bits", "146, 184 bits"
   "Gram rows waiting per step", "none", "up to 3"
   "column buffers", "2 groups", "2 groups"
   "output queues (head in flops, triangle in ``aly_fifo_ram``)", "12 items", "12 items"
   "output entry, head and triangle", "193 and 400 bits", "113 and 120 bits"

The result queue depth is the pipeline latency divided by the interval,
rounded up, plus 2. Its space is reserved when a group starts, so a group
never waits inside the chain and every step has a fixed latency. The row
buffer of a step holds each beat for BEATS + 10 cycles, from its arrival
until the step replays it, plus two beats of margin. The small build adds 3
cycles to this, the time its rows wait for the Gram products.
The meta FIFO of a step carries only the tag of a decomposition, the layers
of its working slots and the results of earlier steps, for the build's own
layers.

The rotator reserves an entry of the output queues when it accepts an RE
and frees it when the dispatcher pops the rot item. The dispatcher pops an
item only together with the ``aly_lin`` item of the same RE, up to 19
cycles after the accept at full rate. Ten entries cover that round trip at
one RE every 2 cycles, and the other two are margin, so the RE fork in
front of ``aly_qr`` and ``aly_mmse`` is never held by a full queue. An
entry carries only the build's own layers. The triangle is the wide part,
so it is kept in ``aly_fifo_ram``, whose read register loads at least one
cycle before the head of the same item reaches the output. In the large
build the 12 × 400 bits fill 9 ``fakeregfile_32x46`` macros, which take
less area than 4,800 flops and their read multiplexer. The small build's
12 × 120 bits stay in flops. The rotator checker asserts that the
reservation never exceeds the depth and that neither queue holds more items
than are reserved.

A step works as follows. Its Gram stage forms, for every beat, the squared
norms of the remaining columns and the Gram entries of every pair of them,
and accumulates them over the beats. The pivot is chosen two cycles after
the last beat and sent to ``aly_rsqrt``. Two cycles after the result, the
diagonal, the reciprocal and the projections are rounded. The step then
replays the beats from its row buffer, scales the pivot column into q,
subtracts the projections and closes the gap left by the pivot, so the
remaining columns stay in original-layer order. The finished unit vectors
ride along in the freed column slots to the result queue.

Each norm is squared on a squarer, not on a general multiplier, so the Gram
stages of the large build hold 80 multipliers of 24 × 24 bits and 40
squarers. In the large build every row of a beat has its own products,
because the Gram stage is busy on every cycle and each step squares columns
that the step before has just updated. In the small build one set of norm
squarers and cross multipliers serves both rows of each beat, one row per
cycle, so the Gram stage runs at half duty. The second row waits in a queue
of the step, which holds up to 3 rows and must be empty when the next
decomposition starts (``a_rows_drained`` in the step checker). The
decomposition interval stays at 6 cycles in both builds.

The 16 scaling multipliers of the steps (40 × 17 and 41 × 18) and the 12
multipliers of the four ``aly_rsqrt`` take new operands once per
decomposition. They are not shared over the 6-cycle interval, for two
reasons. A step multiplies its pivot norm and Gram row by the reciprocal
square root on the cycle it returns, which is the last cycle before the
next decomposition may overwrite them, so spreading the products over more
cycles needs a second copy of those registers (288 bits in step 0).
Decompositions start at least 6 cycles apart but not on a fixed grid, so
two steps can request a reciprocal square root in the same cycle (in the
large build, steps 0 and 1 when two starts are 21 cycles apart), and the
chain cannot stall.

Power
-----

Every datapath register loads only when it takes new data. A marker, a
linear job and a step beyond a job's layer count load none. Registers of
absent columns, the identity rows of absent layers, and the rotator lanes
of absent sorted positions keep their values, so their multipliers see
constant inputs. This includes the products, cross sums and rounded Gram
entries of every column pair with an absent column. The rotator loads its
product registers on two cycles per RE, and the Gram and update registers
of a step load once per beat.

The step checker asserts that the norm and pair registers of absent columns
hold their values in every stage up to the Gram entries, and the rotator
checker does the same for the product and sum registers of absent sorted
positions.

The checker reports, at the end of a simulation, the fraction of open
cycles on which the decomposition chain moved a beat and on which an RE was
accepted.

For target 4 an ``aly_activity_counter`` is bound into every block of the
unit that holds flops (front, steps, update passes, rsqrt, result queue,
rotator, their FIFOs and small RAMs), and the checker sums them and reports
``aly_qr`` through ``aly_activity_report``. The count covers every flop
register that synthesis keeps, including control flops that load on every
edge. It leaves out RAM arrays of more than 4,096 bits (the row buffers,
the result queue and the large build's triangle queue), which are macros
on ASAP7, and registers that nothing reads. The latter are all in the
last step, which has one working column: its Gram row, projections and their products, the slot enables and pivot
copies of its update pass, and its last-beat flags, which ``aly_qr_result``
does not take (595 bits in the large build).

.. csv-table:: Flop bits of ``aly_qr``, RTL of 0097651
   :header: "flop bits", "large build", "small build"

   "FLOP_BITS of the activity counters", "32,734", "not measured"
   "Yosys, RAM macros as black boxes", "32,734", "10,760"

Mapped to generic gates (``syn/area.py <build> aly_qr <out> generic``,
RTL of 0097651), the unit has 1,038,284 cells in the large build and
191,981 in the small build.

The large build's FLOP_BITS is the figure that ``perf_target4`` reports.
The small build runs no activity measurement. You can repeat the Yosys count from the
repository root with the command of ``units/aly_kb.rst`` and ``aly_qr`` as
top (add ``-G NUM_LAYERS=2 -G NUM_ANTENNAS=4`` to ``read_slang`` for the
small build)::

    (echo rtl/pkg/aly_pkg.sv; grep '^rtl/qr/.*_pkg' rtl/large.f;
     grep '^rtl/common/' rtl/large.f; grep '^rtl/qr/' rtl/large.f | grep -v _pkg) > build/qr.f
    L=$FLOW_HOME/platforms/asap7/lib/NLDM
    yosys -q -p "read_liberty -lib $L/fakeregfile_32x46.lib $L/fakeregfile_64x64.lib
      $L/fakeregfile_128x64.lib $L/fakeram7_256x32.lib;
      read_slang -DALY_ASAP7 --no-implicit-memories -f build/qr.f --top aly_qr;
      proc; opt_clean; wreduce; tee -o build/qr_stat.txt stat -width"
    awk '$2 ~ /^\$[a-z]*dff[a-z]*_[0-9]+$/ {n = split($2, f, "_"); bits += $1 * f[n]}
      END {print bits " flop bits"}' build/qr_stat.txt

The count leaves out the read-data registers of the RAMs over 4,096
bits, which are inside the macros on ASAP7.

In ``perf_target4`` the enables of ``aly_qr`` are high on 11.0% of its flop
cycles at one-third load in the CP-OFDM run at G = 2, 2.7% at G = 12 and
1.0% in the DFT-spread runs.

Shared arithmetic blocks
------------------------

``aly_rsqrt`` and ``aly_recip`` follow the reciprocal square root and
reciprocal of the numerical specification exactly, with the seed tables in
``aly_arith_tables_pkg``, which ``scripts/gen_tables.py`` generates. Each
has one register stage per step of the algorithm, and every data register
loads only when the stage before it holds a valid input.

.. csv-table::
   :header: "stage", "aly_rsqrt", "aly_recip"

   "1", "even normalization, a and E", "normalization, a and E"
   "2", "table lookup of T", "table lookup of T"
   "3", "t = floor(T² / 2^16)", "p and r"
   "4", "p and r", "Y"
   "5", "Y", ""

Two ranges differ from the numerical specification. The rsqrt mantissa Y
lies in [2^15, 2^16], because Y = 2^15 occurs for inputs just below a power
of four. The reciprocal mantissa lies in [2^16 − 1, 2^17], because
Y = 2^16 − 1 occurs for inputs just below a power of two. Both fit the
stated port widths. Over every value of the retained mantissa bits, the
largest relative error is 2^−13.39 for the reciprocal square root and
2^−13.89 for the reciprocal.

Verification
------------

The unit testbench in ``dv/tb/qr`` compares every rot item bit for bit with
the decomposition and rotation of the reference model (``dv/model/aly_qr.h``)
and checks every decomposition that reached the port against NumPy with
``check_qr.py``, using the bounds under `Accuracy`_. It runs with the large
build's parameters and again with the small build's (``NUM_LAYERS`` 2,
``NUM_ANTENNAS`` 4), where jobs have 1 or 2 layers and the four absent
antenna lanes carry random samples. You run both with
``dv/tb/run_unit_tests.sh qr_``. The small build runs every test below
except ``qr_layers``, ``qr_dfts`` and ``qr_dfts_abort``.

The tests and their seeds are listed in ``verification.rst`` (Unit
testbenches). Every test except ``qr_gate`` holds ``gate_open`` high. Every test except
``qr_throughput`` and the timed part of ``qr_dfts`` and ``qr_linear`` holds
back each input on 20% to 40% of cycles and the output
on 20% to 50%. A DFT-spread job sets a random ``gran`` field, which the
unit must ignore. The checker counts the REs of every released group and
asserts that it is G for a CP-OFDM job and 12 · PRB for a DFT-spread
job, and that ``symbol_last`` is on the last sample and no other.

.. csv-table::
   :header: "rate, both inputs always valid", "limit", "measured"

   "decomposition interval, G = 2 (``qr_throughput``)", "6 cycles", "6.000 cycles"
   "rot items of a G = 2 job (``qr_throughput``)", "", "3.000 cycles per RE"
   "samples within a DFT-spread symbol of 1,200 (``qr_dfts``)", "2 cycles", "2.000 cycles per sample"
   "pass-through items of a linear job (``qr_linear``)", "1 cycle", "1.000 cycles per item"
