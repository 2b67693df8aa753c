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

The eq items of a CP-OFDM job go to ``aly_lin``. In a build with
``DFTS_EN`` set, the eq items of a DFT-spread job go to ``aly_idft``
instead, and the unit sends the group inverse G^−1 = V V^H of each of the
job's channel groups to ``aly_white``.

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
   rd_mmse_re  ---------------------------------------------> apply -> output FIFO -> mmse_lin or mmse_idft
                                                                        |
   step L-1 -> group inverse (DFTS_EN) -> ginv FIFO ----------> ginv output FIFO -> mmse_white

Structure
---------

.. csv-table::
   :header: "module", "contents"

   "``aly_mmse``", "stream control, group spacing, result reservations, marker delay line, column and result FIFOs (``aly_fifo_ram``), output FIFO and its routing, ``busy``, and with ``DFTS_EN`` the group mode and header FIFOs, the ginv FIFO (``aly_fifo_ram``) and the ginv output FIFO"
   "``aly_mmse_gram``", "column registers, two inner-product units, Gram matrix, capture of a finished matrix into the first step"
   "``aly_mmse_step``", "one Cholesky step, instantiated once per layer of the build, with its own ``aly_rsqrt``, the step tokens and the update schedule"
   "``aly_mmse_step_scale``", "scaling of the pivot row and the inverse column by the root, with one or two multipliers shared by the entries"
   "``aly_mmse_step_lanes``", "operand selection and the complex product lanes of the Schur and inverse updates"
   "``aly_mmse_step_update``", "carried columns of the state, their updates and the output state"
   "``aly_mmse_finish``", "diagonal of G^−1 on the weight multipliers, bias, one ``aly_recip`` for the gains of every layer, weights B at one antenna pair per cycle"
   "``aly_mmse_ginv``", "the entries of G^−1 above the diagonal with eight multipliers over five cycles, built only with ``DFTS_EN``"
   "``aly_mmse_apply``", "per-RE projection u = B^H ỹ, half the antennas per cycle, and equalization x̂ = V u"
   "``aly_mmse_products``", "one product array of the apply, finish, Gram or group inverse stage, kept as its own module so that synthesis maps each array alone"
   "``aly_mmse_pkg``", "internal formats and the result types"

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``, ``rst_n``", "in", "logic", "gated clock and synchronized reset"
   "``gate_open``", "in", "logic", "registered open state of the gate; both input readies are ANDed with it"
   "``busy``", "out", "logic", "a column, group, marker or RE is held anywhere in the unit"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table; ``mode_dfts``, ``invalid``, ``det_linear``, ``seed_en``, ``layers`` and ``gran`` are read"
   "``rd_mmse_chan_valid``, ``_ready``, ``_item``", "in, out, in", "``chan_item_t``", "channel columns and markers"
   "``rd_mmse_re_valid``, ``_ready``, ``_item``", "in, out, in", "``re_item_t``", "REs and markers"
   "``mmse_lin_valid``, ``_ready``, ``_item``", "out, in, out", "``eq_item_t``", "one equalized item per RE item of a CP-OFDM job, markers included"
   "``mmse_idft_valid``, ``_ready``, ``_item``", "out, in, out", "``eq_item_t``", "one equalized item per RE item of a DFT-spread job, markers included"
   "``mmse_white_valid``, ``_ready``, ``_item``", "out, in, out", "``ginv_item_t``", "one group inverse per equalized channel group of a DFT-spread job, then the job's marker"

.. csv-table::
   :header: "parameter", "large build", "small build"

   "``NUM_LAYERS``", "4", "2"
   "``NUM_ANTENNAS``", "8", "4"
   "``DFTS_EN``", "1", "0"

Without ``DFTS_EN`` the DFT-spread logic is not built, ``mmse_idft_valid``
and ``mmse_white_valid`` are held low and their items are zero, and every
item leaves on ``mmse_lin``. The default of ``DFTS_EN`` is 1.

Streams
-------

A job is DFT-spread here when ``DFTS_EN`` is set and its context has
``mode_dfts`` set and ``invalid`` clear. An INVALID job carries only its
markers, and they take the CP-OFDM path in every build. A DFT-spread job
always needs the MMSE. A CP-OFDM job needs it when ``det_linear`` is set,
when ``layers`` is 1 or when ``seed_en`` is set. For every other job the
unit takes channel columns and channel markers as soon as ``gate_open`` is
high and drops them, and it forwards every RE item as an ``eq_item_t`` with
the header and subcarrier of the RE and a zero payload. The datapath
registers do not load for these items.

For a job that needs the MMSE, the channel stream must hold the job's
groups in order, each as columns 0 to L − 1 with ``layer_last`` on the
last, followed by the job's marker. The RE stream holds the REs in order,
G = ``gran_size(gran)`` REs per group, followed by the job's marker. The
unit counts the REs of a job in groups of G and takes a new group result
for the first RE of each group.

The eq outputs together carry exactly one item per RE item that is not
dropped after an abort, in RE order,
on ``mmse_lin`` for a CP-OFDM job and on ``mmse_idft`` for a DFT-spread
job. A data item carries x̂, bias and gain for the layers below the job's
layer count and zeros for the rest. A marker is forwarded with its own
header and subcarrier and a zero payload.

For a DFT-spread job the ginv output carries one item for each group whose
first RE is equalized, in group order, and then one marker. The fields are
set as follows.

.. csv-table::
   :header: "field", "data item", "marker"

   "``hdr``", "header of the group's column 0, with ``symbol_last`` taken from its last column, so ``symbol_first`` marks the first group of a symbol and ``symbol_last`` its last", "header of the job's RE marker, the same as on ``mmse_idft``"
   "``group``", "``group`` of the channel columns", "zero"
   "``diag[l]``", "γ_ll for l below the job's layer count, else zero", "zero"
   "``off[off_index(i, j)]``", "γ_ij for i < j below the job's layer count, else zero", "zero"

The marker of the ginv stream is the job's RE marker, because that is the
marker that leaves on the eq stream. The channel marker only ends the
group results in the result FIFO. The ginv item of a group is written to
the ginv output FIFO in the cycle the group's first RE is accepted, and the
marker in the cycle the RE marker is accepted. When the ginv output FIFO
is empty, the item is offered from the next cycle, 7 cycles before the eq
item of the same RE. Groups that an RE marker
discards from the result FIFO discard their inverses as well, so an aborted
job sends the inverses of exactly the groups it equalized.

When an RE marker of a job that needs the MMSE arrives, the unit discards
group results from the head of the result FIFO, one per cycle, up to and
including the channel marker of the same job, and then forwards the RE
marker. This drops the groups of an aborted job that were read ahead of its
REs. A channel marker that arrives in the middle of a group (fewer columns
than the job's layers) drops the partial group. The RE marker waits until
the channel marker has passed through the group pipeline.

An RE whose group an abort cut short is dropped without output, as
``aly_qr`` does (``units/aly_rd.rst``, "Abort"). For a job with MMSE this is the
first RE of a group that finds its own job's channel marker at the head of
the result FIFO. For a job without MMSE the unit keeps, per context, the
number of complete groups not yet started by an RE and whether the channel
marker has been accepted. The first RE of a group passes while that number
is above zero, is dropped once it is zero and the channel marker has been
accepted, and waits otherwise. The RE marker of such a job waits for its
channel marker and clears the context's count. The checker asserts that a
dropped RE belongs to a job whose channel marker is ABORTED.

Flow control
------------

.. csv-table::
   :header: "input", "accepted when ``gate_open`` is high and"

   "channel column 0 of a group", "the previous column's inner products are issued or issuing, and fewer than ``RESULT_DEPTH`` groups and markers are reserved"
   "channel column j > 0", "the previous column's inner products are issued or issuing"
   "last column of a group", "in addition, its final inner product will be issued at least 6 cycles after the previous group's"
   "channel marker", "no inner product is pending and a reservation is free (a partial group passes its reservation to the marker)"
   "RE of a job without MMSE, or RE of a group already started", "no item was accepted in the previous cycle, and the output FIFO has room for every item in flight"
   "first RE of a group of a job without MMSE", "in addition, a complete group of the job has not yet been started, or the job's channel marker has been accepted (the RE is then dropped)"
   "RE marker of a job without MMSE", "in addition, that job's channel marker has been accepted"
   "first RE of a group", "in addition, a group result is at the head of the result FIFO, or the job's own channel marker is (the RE is then dropped and needs no output room)"
   "RE marker of a job with MMSE", "in addition, that job's channel marker is at the head of the result FIFO"
   "first RE of a group, or RE marker, of a DFT-spread job", "in addition, the ginv output FIFO has room"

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

.. csv-table::
   :header: "item", "figure"

   "group, last column accepted to result in the FIFO", "floor(j/2) + 1 issue cycles, then the channel marker latency below (63 for the large build at j = 3)"
   "channel marker accepted to result FIFO", "4 + 12 · ``NUM_LAYERS`` + max(8, 5 + ``NUM_LAYERS``) cycles, that is 61 (large) and 36 (small)"
   "result written to the head of an empty result FIFO", "2 cycles"
   "RE accepted to ``mmse_lin_valid`` or ``mmse_idft_valid``", "8 cycles when the output FIFO is empty"
   "first RE of a group, or RE marker, accepted to ``mmse_white_valid``", "1 cycle when the ginv output FIFO is empty"
   "group rate", "one per 6 cycles"
   "RE rate", "one item (RE or marker) per 2 cycles"
   "``RESULT_DEPTH``", "ceil((10 + 12 · ``NUM_LAYERS`` + max(8, 5 + ``NUM_LAYERS``)) / 6) + 2, that is 14 (large) and 9 (small)"
   "column FIFO depth", "floor((5 + 12 · ``NUM_LAYERS`` + ``NUM_ANTENNAS`` / 2) / 6) + 1, that is 10 and 6"
   "output FIFO depth", "8"
   "ginv FIFO depth (``DFTS_EN``)", "``RESULT_DEPTH``"
   "group mode and header FIFO depth (``DFTS_EN``)", "floor((12 + 12 · ``NUM_LAYERS``) / 6) + 1, that is 11 (large)"
   "ginv output FIFO depth (``DFTS_EN``)", "2"

The projection multipliers serve the lower half of the antennas in the
first cycle of an RE and the upper half in the second, which is why items
are taken at most every other cycle.

The column, result and ginv FIFOs are ``aly_fifo_ram`` instances, so their
storage sits in ``aly_ram_1r1w``. Their RAM words hold only the layer and
antenna lanes of the build. The unit packs these lanes before the RAM and
unpacks them after it, with zeros in the other lanes. A RAM of more than
4,096 bits maps to register-file macros and a smaller one is built from
flops, as the table shows.

.. csv-table::
   :header: "FIFO", "large build, depth × width", "small build, depth × width"

   "column", "10 × 1,155, 26 macros", "6 × 291, flops"
   "result", "13 × 2,207, 48 macros", "9 × 619, 14 macros"
   "ginv (``DFTS_EN``)", "13 × 444, 10 macros", "not built"

The head entry is held in the RAM's
output register and stays counted until it is popped. A pop that leaves
another entry reads it in the same cycle, so a full FIFO still delivers one
entry per cycle, but an entry written into an empty FIFO reaches the head
one cycle later than in a flop FIFO. The weight stage reads the column FIFO
at least 24 cycles after the push, so that FIFO adds no delay, and the
first RE of a group waits one cycle longer only when it finds the result
FIFO empty. The group and RE rates do not change.

The result FIFO depth follows Little's law. When the REs keep up, a group
holds its reservation for the 66 cycles from its first column to the result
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

.. csv-table::
   :header: "quantity", "width, fraction bits", "range"

   "h, y (input samples)", "18 signed, 9", "``sample_t``"
   "Gram and trailing matrix S", "41 signed, 18", "exact"
   "R (off-diagonal)", "25 signed, 14", "saturated"
   "N (negated inverse sums)", "25 signed, 14", "saturated"
   "V (inverse factor)", "26 signed, 24", "diagonal in (0, 1], off-diagonal saturated"
   "d (diagonal of G^−1)", "32 unsigned, 24", "exact"
   "B (weights)", "24 signed, 22", "saturated"
   "u (projection)", "26 signed, 14", "saturated"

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

The squares in d_l are formed on side 0 of the weight multipliers in the
start cycle, in which they are idle, as V² = (V >>> 8) · V · 2^8 +
V[7:0] · V, which is exact. One ``aly_recip`` takes the layers one per
cycle, the last layer first, so the gain of layer 0 is ready 5 + L cycles
after the start and the finish stage takes max(8, 5 + L) cycles.

Weights. For every antenna a and layer j < L,

* B_aj = sat_24(rnd_11(Σ_(k=0)^(j) h_ak · V_kj)), per component.

Group inverse. The entries γ of G^−1 are those of the "Whitening"
section of ``numerics.rst``. The diagonal γ_ll is min(d_l, 2^24) with the d_l
of the bias above. Each term rnd_24(V_ik · conj(V_jk)) is formed exactly in
58 bits and rounded to 29 bits, the up to three terms of an entry add
exactly in 31 bits, and the sum saturates to 26 bits.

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

Group inverse schedule
----------------------

The inverse factor V at the output of the last step holds for the 6 cycles
of a group. ``aly_mmse_ginv`` starts with the weight stage when the group
is DFT-spread, which a one-bit mode FIFO written at the group's last issue
tells it. Two lanes of four 26 × 26 multipliers form the ten terms V_ik ·
conj(V_jk), i < j ≤ k, two per cycle. The terms run in rounds of k − j,
and within a round in the order of (i, j), so the two terms of a cycle
always belong to different entries. A term is rounded in the next cycle
and added into its entry in the cycle after, one add per entry and cycle,
and the first term of an entry replaces the old sum. The last sum is
ready 7 cycles after the start, and the entries saturate on their way into
the ginv FIFO, which is written together with the result FIFO. The
schedule starts max(8, 5 + L) − 8 cycles after the weight stage (one cycle
in the large build), so the FIFO is written max(8, 5 + L) cycles after it. The header of the group comes from a header FIFO written
at the same last issue. The ginv FIFO holds DFT-spread groups only, and the
RE side pops it with the result FIFO.

Power
-----

Every datapath register has an enable that is high only on the cycle its
group or RE arrives. The per-group registers of the RE path (weights,
inverse factor, bias and gain) load once per group and move from stage to
stage with the group's first RE. Jobs without the MMSE move only header
registers, and CP-OFDM groups leave the group inverse idle.

The operand registers of antennas the build lacks never load, in the Gram
column buffer and in the RE samples. Channel columns of absent layers are
never loaded and their inner products are not issued. From the weight
stage on, every operand register of a layer at or beyond the group's layer
count keeps its value: the squares, diagonal, bias, reciprocal inputs,
inverse factor and weights of the weight stage, the weights, projection
products and sums, and equalizer products of the RE path, and the terms and
entries of the group inverse. The group result carries the layer count for
this, and the outputs of absent layers are driven as zero.

The Gram stage captures only the columns of the group's layers into the
first step, and it passes the layer count along with the matrix. Each
Cholesky step keeps the count of its group beside the step tokens and
hands it to the next step with the state. No step reads an entry of an
absent column, so the absent columns need no identity and keep their old
values. In a step whose pivot is at or beyond the layer count the root is
not started, and only the carried columns of the inverse factor of the
present layers load. The phases of such a step run from their own tokens,
so its latency does not change. In a step with a present pivot, the
source values, scale products, row entries, Schur and inverse products,
carried entries and output entries of absent columns keep their values.
The source shift register passes only the values of present columns, and
a lane whose op has an absent column skips its slot.

Timing
------

Every multiply has a stage of its own. The widest are the 41 × 18 products
of step 4 and the 26 × 26 products of the equalization, of d and of the
group inverse. The
variable rounding shifts of steps 3 and 4 are split into a fixed shift,
which costs nothing, and a shift by E − 9 of at most 10 places, because a
full-width variable shift followed by the rounding add does not fit one
cycle. The small build's unit meets 333 MHz after synthesis with +103.9 ps
of slack. The large build's unit has not finished synthesis, so its timing
is not known (``implementation.rst``, ``known_issues.rst``).

Checks
------

``aly_mmse_checker`` asserts the handshakes, the group spacing, the room of
the column, result, output, mode, header and ginv FIFOs when they are
written, the reservations, the pairing of RE and
channel markers, the routing of every eq item to exactly one output, and
that the mode, header and ginv FIFOs stay in step with the group results.
The isolation rules above are asserted on every edge on which a stage loads
an item whose group lacks the lane. The checks of the Gram stage's
Cholesky input and of the Cholesky steps assert the load enables
themselves. The other checks compare register values, so a load that
writes an unchanged value passes them.

The step checker takes the layer count of each group at the step's start
and follows the group through the schedule. An enable of a row entry, of
the inverse column, of a carried entry or of an output entry must be low
for a column that no group in the matching phases has. The source, scale
product and lane registers are shared by the columns, so the checker
counts their loads over the slots of each group and compares the count
with the number of loads of the group's present values and ops. A step
with L layers, pivot k < L and t = L − 1 − k trailing columns makes
t² + t + 2kt lane loads and 2(L − 1) scale products, and a step with
k ≥ L makes none and does not start its root.

.. csv-table::
   :header: "registers checked", "checker"

   "Gram column buffer and products per absent antenna, load enable of each absent column of the Cholesky input", "``aly_mmse_gram_checker``"
   "load enables of the root, row entries, inverse column, carried and output entries per absent column, and load counts of the source, scale product and lane registers of every Cholesky step", "``aly_mmse_step_checker``"
   "squares, diagonal terms, diagonal, bias, inverse factor, weight products and weights per absent layer, weights per absent antenna", "``aly_mmse_finish_checker``"
   "RE samples per absent antenna, weights, projection products, partial sums, projections and equalizer products per absent layer", "``aly_mmse_apply_checker``"
   "products and terms of terms with an absent column, entries with an absent column", "``aly_mmse_ginv_checker``"

Verification
------------

The unit testbench in ``dv/tb/mmse`` compares every eq item with
``mmse_equalize`` and every ginv item with ``group_inverse`` of the
reference model, bit for bit, headers and markers included. It runs with
the large build's parameters and, as ``mmse_small``, with the small build's,
where the four antenna lanes that the build lacks carry random samples.
``verification.rst`` (Unit testbenches) lists its tests. The ``mmse_rate``
run of seed 1 takes 1,806 cycles for 600 REs at granularity 2 and 1,208 at
granularity 12, in both modes.

Flop and RAM bits
-----------------

.. csv-table::
   :header: "build", "flop bits", "register-file macros"

   "large, ``DFTS_EN`` set", "40,424", "84"
   "large, ``DFTS_EN`` clear", "38,184", "74"
   "small", "18,378", "14"

The figures are measured with ``aly_mmse`` as top by the Yosys commands
given for the engine in ``units/aly_kb.rst`` (Storage), with the file list
of ``rtl/mmse`` and its packages, ``aly_rsqrt`` and ``aly_recip``, and the
parameters of each row passed as ``-G`` options to ``read_slang``. The
census of ``scripts/synth.sh`` also runs ``opt -fast`` before it counts, so
its figures in ``implementation.rst`` are lower. The macros are 32 × 46
register files, and no FIFO uses more than 13 of a tile's 32 words.
