aly_mmse
========

``aly_mmse`` is the linear MMSE equalizer. For every channel group of a job
that needs it, the unit forms the regularized Gram matrix
G = H̃^H H̃ + I, factors it as G = R^H R by Cholesky, inverts the factor to
V = R^−1 and keeps the weights in factored form, W = V B^H with B = H̃ V,
together with the bias and gain of every layer. Every RE of the group is
then equalized to x̂ = V (B^H ỹ), in natural layer order. Because G^−1 =
V V^H, this is the MMSE estimate G^−1 H̃^H ỹ, and it needs only 42 complex
products per RE.

The group path is a static pipeline. A group enters it at most once every 6
cycles and takes a fixed number of cycles, so each register holds its value
for the 6 cycles that the later stages need and no stage ever stalls.
Finished groups wait in a result FIFO, and the RE path pairs each RE with
the group at its head.

.. code-block:: text

   rd_mmse_chan -> Gram (2 inner-product units) -> step 0 -> ... -> step L-1
                        |                                               |
                        +-> column FIFO ------------------------> finish (bias, gain, B)
                                                                        |
   markers -> delay line --------------------------------------> result FIFO
                                                                        |
   rd_mmse_re  ---------------------------------------------> apply -> output FIFO -> mmse_lin

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``aly_mmse``
     - stream control, group spacing, result reservations, marker delay
       line, column and result FIFOs (``aly_fifo_ram``), output FIFO,
       ``busy``
   * - ``aly_mmse_gram``
     - column registers, two inner-product units, Gram matrix, capture of
       a finished matrix into the first step
   * - ``aly_mmse_step``
     - one Cholesky step with its own ``aly_rsqrt``, instantiated once per
       layer of the build
   * - ``aly_mmse_finish``
     - diagonal of G^−1, bias, four ``aly_recip`` for the gain, weights B
       at one antenna pair per cycle
   * - ``aly_mmse_apply``
     - per-RE projection u = B^H ỹ, half the antennas per cycle, and
       equalization x̂ = V u
   * - ``aly_mmse_pkg``
     - internal formats and the result types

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
     - a column, group, marker or RE is held anywhere in the unit
   * - ``cfg_all_job``
     - in
     - ``job_t [NUM_CTX-1:0]``
     - context table; ``det_linear``, ``seed_en``, ``layers`` and ``gran`` are read
   * - ``rd_mmse_chan_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``chan_item_t``
     - channel columns and markers
   * - ``rd_mmse_re_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``re_item_t``
     - REs and markers
   * - ``mmse_lin_valid``, ``_ready``, ``_item``
     - out, in, out
     - ``eq_item_t``
     - one equalized item per RE item, markers included

The parameters are ``NUM_LAYERS`` (4 or 2) and ``NUM_ANTENNAS`` (8 or 4).

Streams
-------

A job needs the MMSE when ``det_linear`` is set, when ``layers`` is 1 or
when ``seed_en`` is set. For every other job the unit takes channel columns
and channel markers as soon as ``gate_open`` is high and drops them, and it
forwards every RE item as an ``eq_item_t`` with the header and subcarrier
of the RE and a zero payload. The datapath registers do not load for these
items.

For a job that needs the MMSE, the channel stream must hold the job's
groups in order, each as columns 0 to L − 1 with ``layer_last`` on the
last, followed by the job's marker. The RE stream holds the REs in order,
G = ``gran_size(gran)`` REs per group, followed by the job's marker. The
unit counts the REs of a job in groups of G and takes a new group result
for the first RE of each group.

The output carries exactly one item per RE item, in RE order. A data item
carries x̂, bias and gain for the layers below the job's layer count and
zeros for the rest. A marker is forwarded with its own header and
subcarrier and a zero payload.

When an RE marker of a job that needs the MMSE arrives, the unit discards
group results from the head of the result FIFO, one per cycle, up to and
including the channel marker of the same job, and then forwards the RE
marker. This drops the groups of an aborted job that were read ahead of its
REs. A channel marker that arrives in the middle of a group (fewer columns
than the job's layers) drops the partial group. The RE marker waits until
the channel marker has passed through the group pipeline.

Flow control
------------

.. list-table::
   :header-rows: 1

   * - input
     - accepted when ``gate_open`` is high and
   * - channel column 0 of a group
     - the previous column's inner products are issued or issuing, and fewer
       than ``RESULT_DEPTH`` groups and markers are reserved
   * - channel column j > 0
     - the previous column's inner products are issued or issuing
   * - last column of a group
     - in addition, its final inner product will be issued at least 6
       cycles after the previous group's
   * - channel marker
     - no inner product is pending and a reservation is free (a partial
       group passes its reservation to the marker)
   * - RE of a job without MMSE, or RE of a group already started
     - no item was accepted in the previous cycle, and the output FIFO has
       room for every item in flight
   * - first RE of a group
     - in addition, a group result is at the head of the result FIFO
   * - RE marker of a job with MMSE
     - in addition, that job's channel marker is at the head of the result FIFO

A reservation is taken when column 0 of a group, or a marker that follows a
complete group, is accepted, and it is returned when the group or marker
leaves the result FIFO. The result FIFO therefore never overflows, and the
channel stream can run ahead of the REs by up to ``RESULT_DEPTH`` groups.

Both input readies are low while ``rst_n`` is low and in the first cycle
after it rises, because the gate is open during reset.

Column j takes floor(j/2) + 1 cycles of the two inner-product units, so the
four columns of a large-build group take 6 cycles. Groups enter the
Cholesky steps at least 6 cycles apart.

Latency and buffers
-------------------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - group, last column accepted to result in the FIFO
     - floor(j/2) + 1 issue cycles, then 12 + 9 · ``NUM_LAYERS`` cycles (50 for the large build at j = 3)
   * - channel marker accepted to result FIFO
     - 12 + 9 · ``NUM_LAYERS`` cycles
   * - result written to the head of an empty result FIFO
     - 2 cycles
   * - RE accepted to ``mmse_lin_valid``
     - 8 cycles when the output FIFO is empty
   * - group rate
     - one per 6 cycles
   * - RE rate
     - one item (RE or marker) per 2 cycles
   * - ``RESULT_DEPTH``
     - ceil((18 + 9 · ``NUM_LAYERS``) / 6) + 2, that is 11 (large) and 8 (small)
   * - column FIFO depth
     - floor((5 + 9 · ``NUM_LAYERS`` + ``NUM_ANTENNAS`` / 2) / 6) + 1, that is 8 and 5
   * - output FIFO depth
     - 8

The projection multipliers serve the lower half of the antennas in the
first cycle of an RE and the upper half in the second, which is why items
are taken at most every other cycle.

The column and result FIFOs are ``aly_fifo_ram`` instances, so their
storage sits in ``aly_ram_1r1w`` and maps to register-file macros (11 × 2,204
and 8 × 1,155 bits in the large build). The head entry is held in the RAM's
output register and stays counted until it is popped. A pop that leaves
another entry reads it in the same cycle, so a full FIFO still delivers one
entry per cycle, but an entry written into an empty FIFO reaches the head
one cycle later than in a flop FIFO. The weight stage reads the column FIFO
at least 24 cycles after the push, so that FIFO adds no delay, and the
first RE of a group waits one cycle longer only when it finds the result
FIFO empty. The group and RE rates do not change.

The result FIFO depth follows Little's law. When the REs keep up, a group
holds its reservation for the 54 cycles from its first column to the result
FIFO, and one group arrives every 6 cycles. Two more entries cover the
group being equalized and a channel marker.

Arithmetic
----------

All values are integers in the formats below. ``rnd_s`` and ``sat_w`` are
those of ``numerics.rst``, and every other operation is exact. Complex
products are formed exactly and rounded once per component. L is the job's
layer count and R is ``NUM_ANTENNAS``. Layers at or beyond L take no part:
their outputs are zero and they do not change the results of the other
layers.

.. list-table::
   :header-rows: 1

   * - quantity
     - width, fraction bits
     - range
   * - h, y (input samples)
     - 18 signed, 9
     - ``sample_t``
   * - Gram and trailing matrix S
     - 41 signed, 18
     - exact
   * - R (off-diagonal)
     - 25 signed, 14
     - saturated
   * - N (negated inverse sums)
     - 25 signed, 14
     - saturated
   * - V (inverse factor)
     - 26 signed, 24
     - diagonal in (0, 1], off-diagonal saturated
   * - d (diagonal of G^−1)
     - 32 unsigned, 24
     - exact
   * - B (weights)
     - 24 signed, 22
     - saturated
   * - u (projection)
     - 26 signed, 14
     - saturated

Gram matrix. For i ≤ j < L,

* S_ij.re = Σ_a (h_ai.re · h_aj.re + h_ai.im · h_aj.im), plus 2^18 when i = j,
* S_ij.im = Σ_a (h_ai.re · h_aj.im − h_ai.im · h_aj.re),

where h_al is antenna a of layer column l and a runs over the R antennas.

Cholesky steps. Set N_ij = 0 for all i < j, then for k = 0 to L − 1 in
turn:

1. D = max(S_kk.re, 2^18), and (Y, E) = ``aly_rsqrt(D)``. E lies in
   [9, 19], and 1/R_kk = Y · 2^(−7−E).
2. V_kk = Y · 2^(17−E) when E ≤ 17, else rnd_(E−17)(Y). Its imaginary part
   is zero.
3. For i < k, V_ik = sat_26(rnd_(E−3)(Y · N_ik)), per component.
4. For j > k, R_kj = sat_25(rnd_(11+E)(Y · S_kj)), per component.
5. For k < i ≤ j, S_ij = S_ij − rnd_10(conj(R_ki) · R_kj). On the diagonal
   this is S_ii.re − rnd_10(R_ki.re² + R_ki.im²).
6. For i ≤ k < j, N_ij = sat_25(N_ij − rnd_24(V_ik · R_kj)), per component.

Step 3 uses the N of earlier steps, and step 6 uses the V of steps 2 and 3.
The clamp in step 1 keeps every pivot at least one, which the +I term
guarantees in exact arithmetic.

Bias and gain. For each layer l < L,

* d_l = Σ_(j=l)^(L−1) rnd_24(V_lj.re² + V_lj.im²),
* bias_l = 0 when d_l ≥ 2^24, else rnd_7(2^24 − d_l),
* (Y, E) = ``aly_recip(d_l)``, and gain_l = sat_18(Y · 2^(15−E)) when
  E ≤ 15, else sat_18(rnd_(E−15)(Y)), saturating unsigned at 2^18 − 1.

Weights. For every antenna a and layer j < L,

* B_aj = sat_24(rnd_11(Σ_(k=0)^(j) h_ak · V_kj)), per component.

Equalization. For every RE with samples y_a,

* u_j = sat_26(rnd_17(Σ_a conj(B_aj) · y_a)), per component, for j < L,
* x̂_l = sat_18(rnd_24(Σ_(j=l)^(L−1) V_lj · u_j)), per component, for l < L.

The result is x̂ in ``eq_t`` (14 fraction bits), bias in ``bias_t`` (17
fraction bits) and gain in ``gain_t`` (8 fraction bits).

Accuracy
--------

The reciprocal square root carries a relative error of about 2^−13, so the
Schur complement of step 5 is exact only to about 2^−12 of the pivot. This
is far below the noise for ordinary channels. When two layer columns are
nearly equal and strong, the complement is a small difference of two large
numbers, and the bias and gain of those layers become coarse. The pivot
clamp keeps every result bounded, so a rank-deficient channel, or a zero
noise variance with saturated inputs, still gives defined outputs with R_kk
at least one, but not MMSE-accurate ones for the colliding layers.

Power
-----

Every datapath register has an enable that is high only on the cycle its
group or RE arrives. The per-group registers of the RE path (weights,
inverse factor, bias and gain) load once per group and move from stage to
stage with the group's first RE. Channel columns of absent layers are never
loaded, their inner products are not issued, and the steps of absent
layers see the identity, so their operand registers keep constant values.
Jobs without the MMSE move only header registers.

Timing
------

Every multiply has a stage of its own. The widest are the 41 × 18 products
of step 4 and the 26 × 26 products of the equalization and of d. The
variable rounding shifts of steps 3 and 4 are split into a fixed shift,
which costs nothing, and a shift by E − 9 of at most 10 places, because a
full-width variable shift followed by the rounding add does not fit one
cycle. Stand-alone models of these stages, mapped to the ASAP7 RVT
slow-corner cells without wire load, arrive at 2.1 ns or earlier against
the 3.0 ns clock. The unit has not yet been through the layout flow.
