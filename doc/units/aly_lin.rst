aly_lin
=======

``aly_lin`` turns the equalized REs of ``aly_mmse`` into either the seed
vector of a K-best job or the max-log LLRs of a linear job. Both start from
the same hard decision per dimension, which slices x̂ against μ times the
decision thresholds of the constellation, so no division by μ is needed.
For the LLRs, the nearest point with each bit value is taken from a table
indexed by that decision, and the metric difference is scaled by the
gain, which equals SINR/μ.

The unit is a seven-stage pipeline that never stalls. It takes a linear
item with more than one layer every other cycle, because its LLR lanes work
on the real dimension in one cycle and on the imaginary dimension in the
next, so one set of lanes serves both. A single-layer linear item runs its
imaginary dimension on the lanes of layer 1 in the same cycle, so these
items, like seed items, markers and items without a payload, are taken one
per cycle. This carries the single-layer samples of DFT-spread jobs at the
rate ``aly_white`` delivers them.

The input ready is a flop. It is loaded high only if the output FIFO will
have room for every item in flight, the cycle did not accept a multi-layer
linear item, ``gate_open`` is high, and an item is offered or ``busy`` is
high, so the gate stays open through the edge that takes the item. The
ready is low while ``rst_n`` is low and in the first cycle after it rises.
After an idle spell the first item waits one extra cycle for the ready.
``busy`` is registered. An offered item sets it, and it falls one cycle
after the unit empties.

The output item leaves through a two-entry skid buffer after the output
FIFO, so ``lin_disp_valid`` and ``lin_disp_item`` come from flops.

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``, ``rst_n``", "in", "logic", "gated clock and synchronized reset"
   "``gate_open``", "in", "logic", "registered open state of the gate, which the input ready flop is loaded with"
   "``busy``", "out", "logic", "a flop, set when an item is offered or is in the pipeline, the output FIFO or the skid buffer"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table; ``det_linear``, ``seed_en``, ``layers``, ``two_cw``, ``mod0``, ``mod1`` and ``llr_scale`` are read"
   "``mmse_lin_valid``, ``_ready``, ``_item``", "in, out, in", "``eq_item_t``", "equalized REs and markers"
   "``lin_disp_valid``, ``_ready``, ``_item``", "out, in, out", "``lin_item_t``", "one item per input item, markers included"

The parameter is ``NUM_LAYERS`` (4 or 2).

Operation
---------

Every input item gives exactly one output item, in order, with the input's
header and subcarrier. The payload depends on the job of the item's
context, with L = ``layers``.

.. csv-table::
   :header: "job", "payload"

   "linear (``det_linear`` set, or L = 1)", "LLRs of layers l < L, bits b0 to b(Qm−1); every other LLR and all seeds zero"
   "seed (not linear, ``seed_en`` set)", "seeds of layers l < L; every other seed and all LLRs zero"
   "any other", "zero"
   "marker", "zero"

Layer l uses ``mod1`` when ``two_cw`` is set and l ≥ floor(L/2), and
``mod0`` otherwise, following the codeword split of 3GPP TS 36.211 Section
6.3.3.2.

Arithmetic
----------

For one layer, let M be its bias (``bias_t``, 17 fraction bits), Gn its
gain (``gain_t``, 8 fraction bits) and S the job's ``LLR_SCALE``, with the
layer's modulation giving P points per dimension, n = Qm/2 bits per
dimension and the constant C = C_m of ``numerics.rst``. Each dimension (real,
then imaginary) is handled alike with X its component of x̂ (``eq_t``, 14
fraction bits). Every operation is exact on integers unless a rounding is
given.

1. MC = M · C.
2. The decision is a* = −(P − 1) + 2 · T, where T counts the integers k in
   [−(P/2 − 1), P/2 − 1] with X · 2^19 > 2k · MC. This is the point nearest
   to x̂/μ in units of C/2^16, ties going to the smaller point and the
   result clamped to the constellation. With M = 0 every threshold is
   zero.
3. Seed jobs output a* of the real dimension as ``seed_re`` and of the
   imaginary dimension as ``seed_im``.

For linear jobs, every dimension bit i from 0 to n − 1 gives LLR bit b = 2i
for the real and b = 2i + 1 for the imaginary dimension:

4. For each point a of the dimension, Hn(a) = MC · a² − X · a · 2^20.
5. D = (smallest Hn(a) over points whose bit i is 1) − (smallest Hn(a)
   over points whose bit i is 0). The bit labels are those of the QAM
   mapping in ``numerics.rst``, where the real part carries b0, b2, b4, b6
   and the imaginary part b1, b3, b5, b7.
6. Z = rnd_19(D), which always fits 26 bits signed.
7. K = rnd_16(Gn · C · S), at most 26 bits unsigned, once per layer.
8. LLR_b = sat_8(rnd_26(K · Z)).

In real numbers Hn(a) is 2^49/C times μc²a² − 2cx̂a, which is μ times the
squared distance from x̂/μ to the point ca, less a term that does not
depend on a. Step 8 therefore gives SINR times the difference between the
smallest squared distances to points with b = 1 and with b = 0, times the
LLR scale, with SINR = μ/(1 − μ) = μ · gain. The LLR is positive where bit
0 is more likely.

The pipeline finds the two minima of step 5 without evaluating every
point. Given a*, the nearest point with each bit value is a constant of
the modulation, the bit and a*, held in a 512-entry table built at
elaboration, and D = (a1 − a0) · (MC · (a1 + a0) − X · 2^20) for that pair
(a0, a1). This is equal to step 5 for every input, including decisions on
a threshold and M = 0, so a model can use either form.

Latency and buffers
-------------------

.. csv-table::
   :header: "item", "figure"

   "input accepted to ``lin_disp_valid``", "9 cycles when the output FIFO and the skid buffer are empty"
   "rate, linear item with more than one layer", "one item per 2 cycles"
   "rate, every other item", "one item per cycle"
   "output FIFO depth", "9"
   "output skid buffer", "2 items"

The credit check counts the seven pipeline stages and the item at the FIFO
output, so a depth of 9 is the least that keeps one item per cycle flowing.

Power
-----

Operand registers load only for layers below the job's layer count, and
the LLR lanes only for linear jobs and for dimension bits that the layer's
modulation has. The lanes of layer 1 also load for single-layer items. Seed jobs use only the slicer, and markers and other jobs
move only the item header.

Timing
------

The slicer compares X · 2^19 with up to 15 multiples of MC, each formed by
one add, in one stage. The term MC · (a1 + a0) − X · 2^20 is one small
multiply (MC by an even number of at most 30) and a subtract in one stage,
which is the slowest stage inside the unit. The widest product is K · Z,
27 × 26 bits, with a stage of its own. The unit meets 333 MHz after
synthesis in both builds, and the small build's unit also meets it after
placement (``implementation.rst``).
