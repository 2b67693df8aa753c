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

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``aly_white``
     - stream control, group accumulator, the two symbol slots, marker
       join, the three output FIFOs, ``busy``
   * - ``aly_white_solve``
     - sequential solver with one real multiplier, one ``aly_rsqrt`` and one
       ``aly_recip``, working registers for D, S and V
   * - ``aly_white_apply``
     - per-sample scaling by 1/√M and the block exponents, whitening by V^H
   * - ``aly_white_pkg``
     - internal formats and the slot type

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - gated clock and synchronized reset
   * - ``gate_open``
     - in
     - logic
     - registered open state of the gate; both input readies are ANDed with it
   * - ``busy``
     - out
     - logic
     - a group sum, solve, slot, sample or output item is held anywhere in the unit
   * - ``cfg_all_job``
     - in
     - ``job_t [NUM_CTX-1:0]``
     - context table; ``det_linear``, ``seed_en``, ``layers`` and ``num_prb`` are read
   * - ``mmse_white_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``ginv_item_t``
     - group inverses of DFT-spread jobs and their markers
   * - ``idft_white_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``idft_item_t``
     - time samples and markers
   * - ``white_qr_chan_valid``, ``_ready``, ``_item``
     - out, in, out
     - ``chan_item_t``
     - one whitened channel group per symbol of a K-best job, then the marker
   * - ``white_qr_re_valid``, ``_ready``, ``_item``
     - out, in, out
     - ``re_item_t``
     - one item per time sample, then the marker
   * - ``white_lin_valid``, ``_ready``, ``_item``
     - out, in, out
     - ``eq_item_t``
     - one item per time sample, then the marker

The parameter is ``NUM_LAYERS`` (4). Lanes of the packed types at or beyond
the job's layer count are driven as zero.

Streams
-------

A job whitens when ``det_linear`` is clear and ``layers`` is above 1. Every
other DFT-spread job is linear here, and it gets no factorization.

The group input holds, per symbol, the symbol's N = M/G groups in order,
the first with ``symbol_first`` and the last with ``symbol_last``, and the
job ends with its marker. The sample input is the output of ``aly_idft``
(``units/aly_idft.rst``). Symbols arrive on both inputs in the same order.

The outputs carry the following, in job and symbol order.

.. list-table::
   :header-rows: 1

   * - output
     - whitening job
     - linear job
   * - ``white_qr_chan``
     - per symbol, one group of L columns (``group`` 0, ``layer`` l, ``h``
       column l of Hw, ``symbol_first`` on column 0, ``symbol_last`` on
       column L − 1); the job's marker
     - the job's marker only
   * - ``white_qr_re``
     - per sample t, ``subcarrier`` t and ``y`` the whitened sample w; the
       job's marker
     - per sample t, ``subcarrier`` t and a zero payload; the job's marker
   * - ``white_lin``
     - per sample t, x̂, bias and gain when ``seed_en`` is set, else a zero
       payload; the job's marker
     - per sample t, x̂, bias and gain; the job's marker

Every data item carries the header of its time sample. A marker leaves on
all three outputs with the header of the sample input's marker.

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
the L columns of Hw to the channel FIFO as they are finished. The slot
receives V, the bias and gain of every layer and (Ym, Em) for the job's M.

The apply stage takes the time samples of the oldest ready slot. A slot is
freed after its symbol's last sample is accepted. The group input stalls
while both slots are taken and the solver holds a finished symbol, and the
sample input stalls until the slot of its symbol is ready, so a small
symbol whose transform is short waits for its solve.

Markers. A marker on the group input waits at the head of that input until
the marker of the same job is at the head of the sample input, the solver
is idle, and every output can take it. In that cycle both markers are
taken, the partial sum of the job (if any) and every slot of the job are
dropped, and the marker leaves on the three outputs. While a marker of a job
is at the head of the sample input, every slot of that job is freed, because
``aly_idft`` has already drained every symbol of the job that it will
drain. This frees the slots of symbols that ``aly_idft`` dropped on an
abort. The channel groups of those symbols have already gone to ``aly_qr``,
which drops them at the job's marker. For a job that ends normally no
partial sum or slot is left, and the checker asserts this for every marker
whose status is not ABORTED.

Rates and latency
-----------------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - group input
     - one group per cycle
   * - sample input, whitening job
     - one sample per 2 cycles
   * - sample input, linear job
     - one sample per cycle
   * - sample accepted to ``white_qr_re_valid`` and ``white_lin_valid``
     - 7 cycles when the output FIFOs are empty
   * - solve, last group of a symbol accepted to slot ready
     - see the solver schedule below
   * - output FIFO depth, ``white_qr_re`` and ``white_lin``
     - 8 each
   * - channel FIFO depth
     - 4

A sample is accepted only when both sample FIFOs have room for every
sample in flight, so the two outputs never hold each other up for more than
the FIFO depth.

Solver schedule. The solver forms every result component as a sum of real
products, one product per cycle, and writes it back
``SOLVE_DRAIN`` (4) cycles after its last product. A result that feeds a
later product is therefore written before it is read, and no other hazard
check is needed. Each Cholesky step waits for ``aly_rsqrt``, and the bias
and gain wait for ``aly_recip``. The solve takes one sequence per symbol,
against at least 11,893 cycles per symbol at air rate, so one solver serves
every layer count.

Power
-----

The accumulator, the solver registers and the slots load only on the
cycles that change them, and only for layers below the job's layer count.
The apply stage loads its multiplier operands only for whitening jobs and
the scaling registers only for layers below the layer count. Markers move
only header registers.

Reset
-----

Reset empties the accumulator, the slots, the solver and the output FIFOs.
Both input readies and every output valid are low while ``rst_n`` is low,
and the readies stay low until the first clock edge after its release.
