aly_white
=========

``aly_white`` turns the time samples of a DFT-spread symbol into a problem
that ``aly_qr`` and ``aly_lin`` solve as they would a CP-OFDM one. For each
symbol it sums the group inverses G^−1 that ``aly_mmse`` sends, forms the
time-domain channel Φ and the residual covariance Σ_w, factors Σ_w and
sends the whitened channel V^H Φ to ``aly_qr`` as one channel group. It then
scales every time sample to constellation units, whitens it for ``aly_qr``
and passes the unwhitened estimate with its bias and gain to ``aly_lin``.
The arithmetic is in the "Whitening" section of ``numerics.rst``. The unit
is part of the large build only.

.. code-block:: text

   mmse_white -> accumulator -> solve (mean, Σw, Cholesky, Hw, bias, gain)
                                  |                 |
                                  |          white_qr_chan FIFO -> white_qr_chan
                                  v
                           slot 0 / slot 1 (V, bias, gain, 1/sqrt(M))
                                  |
   idft_white  ---------------> apply (scale, whiten) -> white_qr_re FIFO -> white_qr_re
                                                      -> white_lin FIFO   -> white_lin

Structure
---------

.. csv-table::
   :header: "module", "contents"

   "``aly_white``", "stream control, group accumulator, the two symbol slots, marker join, the three output FIFOs, ``busy``"
   "``aly_white_solve``", "solver sequence and write-back pipeline, with one ``aly_rsqrt`` and one ``aly_recip``"
   "``aly_white_store``", "the solver's working registers for D, S and V, the channel column, bias and gain, the operands of every product and the write-back of every component"
   "``aly_white_cursor``", "order of the components of each solver phase and their products"
   "``aly_white_mac``", "the solver's one real multiplier, accumulator and rounding shift"
   "``aly_white_apply``", "per-sample scaling by 1/√M and the block exponents, whitening by V^H"
   "``aly_white_pkg``", "internal formats and the slot type"

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``, ``rst_n``", "in", "logic", "gated clock and synchronized reset"
   "``gate_open``", "in", "logic", "registered open state of the gate; both input readies are ANDed with it"
   "``busy``", "out", "logic", "a group sum, solve, slot, sample or output item is held anywhere in the unit"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table; ``det_linear``, ``seed_en``, ``layers`` and ``num_prb`` are read"
   "``mmse_white_valid``, ``_ready``, ``_item``", "in, out, in", "``ginv_item_t``", "group inverses of DFT-spread jobs and their markers"
   "``idft_white_valid``, ``_ready``, ``_item``", "in, out, in", "``idft_item_t``", "time samples and markers"
   "``white_qr_chan_valid``, ``_ready``, ``_item``", "out, in, out", "``chan_item_t``", "one whitened channel group per symbol of a K-best job, then the marker"
   "``white_qr_re_valid``, ``_ready``, ``_item``", "out, in, out", "``re_item_t``", "one item per time sample, then the marker"
   "``white_lin_valid``, ``_ready``, ``_item``", "out, in, out", "``eq_item_t``", "one item per time sample, then the marker"

The parameter is ``NUM_LAYERS`` (4). Lanes of the packed types at or beyond
the job's layer count are driven as zero.

Streams
-------

A job whitens when ``det_linear`` is clear and ``layers`` is above 1. Every
other DFT-spread job is linear here, and it gets no factorization.

The group input holds, per symbol, the symbol's N = M/G groups in order,
the first with ``symbol_first`` and the last with ``symbol_last``, and the
job ends with its marker. The checker asserts that a group without
``symbol_first`` arrives only inside a symbol (``a_group_open``). The sample input is the output of ``aly_idft``
(``units/aly_idft.rst``). Symbols arrive on both inputs in the same order.

The outputs carry the following, in job and symbol order.

.. csv-table::
   :header: "output", "whitening job", "linear job"

   "``white_qr_chan``", "per symbol, one group of L columns (``group`` 0, ``layer`` l, ``h`` column l of Hw, ``symbol_first`` on column 0, ``symbol_last`` on column L − 1); the job's marker", "the job's marker only"
   "``white_qr_re``", "per sample t, ``subcarrier`` t and ``y`` the whitened sample w; the job's marker", "per sample t, ``subcarrier`` t and a zero payload; the job's marker"
   "``white_lin``", "per sample t, x̂, bias and gain when ``seed_en`` is set, else a zero payload; the job's marker", "per sample t, x̂, bias and gain; the job's marker"

A sample item carries the header of its time sample, and a channel column
the context and symbol of its symbol with status OK. The markers are given
under "Operation".

In DFT-spread jobs ``aly_qr`` takes one channel group for all M samples of
a symbol, instead of one per G REs. For a linear job it drops the channel
marker and passes the samples with a zero payload, as it does for a linear
CP-OFDM job.

Operation
---------

The accumulator loads the sum A from the first group of a symbol, adds
every further group, and counts the groups. When the last group of the
symbol is accepted, the sums and the count pass to the solver, and the
accumulator takes the next symbol once the solver has read them.

The solver starts a symbol when it is idle and one of the two slots is
free. It computes D and, for a linear job, only the bias and gain. For a
whitening job it goes on to Σ_w, the Cholesky factorization and Hw, writing
the L columns of Hw to the channel FIFO as they are finished. While the
FIFO is full the solver holds the finished column and waits, and the
samples of the symbols already solved keep flowing. The slot receives V,
the bias and gain of every layer and (Ym, Em) for the job's M.

The apply stage takes the time samples of the oldest ready slot. After the
last sample of its symbol is taken the next slot becomes the head, and the
slot is freed when that sample leaves the apply stage, which reads the slot
until then. The group input stalls while the accumulator holds a complete
symbol that the solver has not read, which happens while the solver is busy
or both slots are reserved. The sample input stalls until the slot of its
symbol is ready, so a small symbol whose transform is short waits for its
solve.

Markers. A marker on the group input is taken once the solver is idle, no
complete sum waits for it, the channel FIFO has room, and no earlier group
marker is pending. It drops a partial sum (which only an abort leaves), goes
into the channel FIFO behind the channel groups of its job, and stays
pending. The marker of the same job on the sample input is taken once that
group marker is pending and no sum, solve or slot of the job is left. It
then passes through the apply stage, so it leaves on ``white_qr_re`` and
``white_lin`` behind the job's last sample. The channel marker carries the
header of the group marker and the other two that of the sample marker.

While a marker is at the head of the sample input, a solved slot of its job
at the head of the slots is freed if none of its samples has been taken,
one slot per cycle. Such a symbol was dropped by ``aly_idft`` on an abort,
because ``aly_idft`` drains every symbol it has started before it passes the
marker. Its channel group has already gone to ``aly_qr``, which drops it at
the job's marker. For a job that ends normally no partial sum or slot is
dropped, and the checker asserts this for every marker whose status is not
ABORTED.

Rates and latency
-----------------

.. csv-table::
   :header: "item", "figure"

   "group input", "one group per cycle"
   "sample input, whitening job", "one sample per 2 cycles"
   "sample input, linear job", "one sample per cycle"
   "sample accepted to ``white_qr_re_valid`` and ``white_lin_valid``", "9 cycles when the output FIFOs are empty"
   "last group of a symbol to its first sample", "see the solver schedule below"
   "output FIFO depth, ``white_qr_re`` and ``white_lin``", "32 each"
   "channel FIFO depth", "9"

The channel FIFO holds the groups of both slots and a marker (2L + 1 at
L = 4). After an abort, the groups of symbols that ``aly_idft`` dropped stay
in it until the merge in front of ``aly_qr`` takes the job's marker entry,
which it does only after the sample marker has passed. The sample marker
needs the group marker, and the group marker needs room in this FIFO, so a
shallower FIFO would deadlock (``microarchitecture.rst``, Mixed traffic).

A sample is accepted only when both sample FIFOs have room for every
sample in flight in the seven apply stages. The two sample FIFOs are
``aly_fifo_ram`` instances, whose head register adds one cycle of latency
and holds one more item. A depth of 10 would keep one sample per cycle
flowing. The depth is 32 because the register-file macro has 32 words, so
the deeper FIFO costs no area and lets ``aly_qr`` and ``aly_lin`` drift
further apart. The ``white_qr_re`` FIFO stores only the first four lanes
of ``y``, which are the only ones the unit drives.

Solver schedule. The solver forms every result component as a sum of real
products, one product per cycle, and writes it back 4 cycles after its last
product issues. The components of one phase do not read each other, so
they issue back to back. A phase that reads the results of the one before
it starts after the last write of that phase, and no hazard check is
needed. The V column and the R row of a Cholesky step follow each other
without this drain, and so do the trailing update and the N update, because
neither of each pair reads what the other writes. Each channel column is
pushed after its last write. Each Cholesky step waits for ``aly_rsqrt``, and
the bias and gain wait for ``aly_recip``. The schedule does not depend on the
data. The solve itself takes 495, 251 and 111 cycles for whitening at 4, 3
and 2 layers, and 17 + 2(L − 1) cycles for a linear or one-layer job. The
``white_rate`` test (``dv/tb/run_unit_tests.sh white_rate``) reports the
time from the last group of a symbol to its first sample, which adds 2
cycles of hand-over to the solve.

.. csv-table::
   :header: "job", "last group to first sample, cycles"

   "whitening, 4 layers", "497"
   "whitening, 3 layers", "253"
   "whitening, 2 layers", "113"
   "linear, 4 layers", "25"
   "linear, 1 layer", "19"

At air rate the solver never limits the unit. Every DFT-spread symbol of a
job, a 1-PRB symbol of 12 samples as much as a 270-PRB one, arrives once per
11,893 cycles in NR and once per 23,786 cycles in LTE-A (``verification.rst``),
and the solve of a symbol overlaps the samples of the one before it. Even
with all 8 contexts holding 4-layer whitening jobs, the solves take 3,960
cycles of each NR symbol.

When symbols are not paced, for example the symbols of a job whose input
was written before the job started, a symbol waits for the solver only when
the solve takes longer than both the transform of ``aly_idft``
(``units/aly_idft.rst``, cycle counts) and the 2M cycles its samples take
here. This is the case for whitening symbols of at most 60 subcarriers at
3 layers and 108 at 4 layers, and for these sizes the symbol rate is one
per solve. At 2 layers the next symbol's whitened group reaches ``aly_qr``
only after the current symbol's last sample has passed the merges, so a
symbol takes about 92 + 2M + 1 cycles (189 at 48 subcarriers). Linear and one-layer symbols never wait for the solver,
because the shortest transform is longer than their solve.

Every multiply of the solver splits its operands (up to 38 × 31 bits) into
four partial products of at most 20 × 17 bits in one stage and adds them to
the accumulator in the next. The apply stage splits each 30-bit factor entry
into a high and a low half, which use the same multipliers on the two cycles
of a whitened sample.

Power
-----

The accumulator, the solver registers and the slots load only on the
cycles that change them, and only for layers below the job's layer count.
The apply stage loads its multiplier operands only for whitening jobs and
the scaling registers only for layers below the layer count. Markers move
only header registers. At the start of a whitening solve the solver clears
V in the lanes below the layer count only.

Every per-layer register has a named load enable, one bit per layer lane or
per off-diagonal entry (row, col), which belongs to layer col. The checker
asserts that no enable is high for a lane at or above the layer count of
the job whose item the register takes. It reads that layer count from
``cfg_all_job`` by the context of the item, and times the apply stages from
the sample input, so the checks do not reuse the lane gates of the RTL. The
unit has no per-antenna or tree-level registers. The output FIFOs store
whole items, whose lanes of absent layers are zero.

.. csv-table::
   :header: "registers", "load enable", "assertion"

   "group sums, diagonal and off-diagonal", "``acc_diag_load``, ``acc_off_load``", "``a_absent_group_diag``, ``a_absent_group_off``"
   "slot bias and gain, V diagonal, V off-diagonal", "``slot_lane_load``, ``slot_diag_load``, ``slot_off_load``", "``a_absent_slot_lane``, ``a_absent_slot_diag``, ``a_absent_slot_off``"
   "solver D, S and V, diagonal and off-diagonal", "``d_diag_load``, ``s_diag_load``, ``v_diag_load``, ``d_off_load``, ``s_off_load``, ``v_off_load``", "``a_absent_d_diag``, ``a_absent_s_diag``, ``a_absent_v_diag``, ``a_absent_d_off``, ``a_absent_s_off``, ``a_absent_v_off``"
   "solver bias and gain, channel column", "``gain_load``, ``column_load``", "``a_absent_gain``, ``a_absent_column``"
   "apply stages 0 to 2 (sample, product, scaled sample)", "``z_load``, ``product_load``, ``scaled_load``", "``a_absent_z``, ``a_absent_product``, ``a_absent_scaled``"
   "apply whitening (high and low products, row sum, whitened sample)", "``high_load``, ``low_load``, ``sum_load``, ``white_load``", "``a_absent_high``, ``a_absent_low``, ``a_absent_sum``, ``a_absent_white``"
   "apply linear estimate, stages 3 to 6", "``eq_s3_load`` to ``eq_s6_load``", "``a_absent_eq_s3`` to ``a_absent_eq_s6``"

Each of these assertions fires on a copy of the RTL in which its enable is
forced high in every lane whenever it is high in one (``white_layers``
seed 1).

Timing
------

Every multiply has a stage of its own and stays within about 20 × 17 bits.
The deepest stages are the row sum of the apply stage, which adds up to 16
partial products of one row, and the accumulate stage of the solver, which
adds four partial products to a 72-bit sum.

Synthesis figures are in ``implementation.rst``. The large build's unit
meets 333 MHz at the slow corner, and its worst path ends at the
``white_qr_chan_item`` port.

Size
----

.. csv-table::
   :header: "quantity", "bits"

   "flop bits", "10,830"
   "RAM bits, ``white_qr_re`` FIFO", "32 × 177 = 5,664, in 4 ``fakeregfile_32x46``"
   "RAM bits, ``white_lin`` FIFO", "32 × 321 = 10,272, in 7 ``fakeregfile_32x46``"

Yosys counted the flop bits with the register-file Liberty views read as
black boxes, ``read_slang -DALY_ASAP7 -DSYNTHESIS --ignore-assertions
--no-implicit-memories -f rtl/white.f --top aly_white``, then ``proc``,
``opt_clean``, ``wreduce`` and ``stat -width``, as the sum of the widths of
every flop cell.

Reset
-----

Reset empties the accumulator, the slots, the solver and the output FIFOs.
Both input readies and every output valid are low while ``rst_n`` is low,
and the readies stay low until the first clock edge after its release.

The slot that the solver fills (``fill_q``) is loaded on every solver start
and read only by ``slot_load`` when the solver finishes, so its reset value
is never used. The checker asserts that the solver finishes only after a
start since reset (``a_done_after_start``). The equivalence proof of
mutant M32 in ``verification.rst`` assumes this rule and proves it on
``aly_white_solve``. ``a_done_after_start`` fires on a copy in which
``done`` is forced high in the idle state.
