K-best engine array
===================

``aly_kb_array`` turns each rotated RE from ``aly_qr`` into a list of
candidate symbol vectors for ``aly_llr``. The dispatcher joins every rot
item with its lin item, sends K-best vectors to one or two ``aly_kb``
engines in turn and passes linear items and markers around them. The
collector takes the results back in dispatch order, so the list stream is in
the same order as the rot stream.

An engine is a chain of 2 · ``NUM_LAYERS`` level stages and a list stage.
Each level stage holds up to five vectors, one per slot, and works on them
in rotation, one slot per cycle. A slot's turn comes every five cycles,
which is exactly the length of the selection loop, so every register of a
slot loads only on the cycle its own result returns. In each turn a level
picks the two smallest children of the slot's parents, so a vector leaves a
level after K/2 turns and the engine sustains one vector every K/2 cycles.

Engine
------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``
     - in
     - logic
     - the engine's gated clock
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset of the control state
   * - ``gate_open``
     - in
     - logic
     - registered open state of the engine's clock gate
   * - ``busy``
     - out
     - logic
     - a vector is held, from its acceptance until its list leaves
   * - ``disp_kb_valid``, ``disp_kb_ready``, ``disp_kb_vector``
     - in, out, in
     - ``kb_vector_t``
     - vector input
   * - ``kb_coll_valid``, ``kb_coll_ready``, ``kb_coll_list``
     - out, in, out
     - ``kb_list_t``
     - list output

Parameters are ``NUM_LAYERS`` (1 to 4) and ``KBEST_MAX`` (8 or 16). A vector
must have 1 to ``NUM_LAYERS`` layers and K of at most ``KBEST_MAX``.

Flow control
~~~~~~~~~~~~

``disp_kb_ready`` is high only while ``gate_open`` is high, the engine is
not frozen and the first level has a free buffer in the slot that the next
vector takes. Vector n is accepted into slot n mod 5, and the lists leave in
acceptance order. The producer must hold an offered vector stable until it
is accepted.

Each engine ends in an output FIFO of 8 lists. A registered freeze rises on
the cycle after the FIFO holds 7 or more lists and holds every register of
the engine except the FIFO's read side. The last entry takes the one list
that can arrive while the freeze is being registered. The depth lets one
engine run ahead of the other by several lists, because the collector takes
lists in dispatch order and the two engines' latencies differ by a few
cycles from vector to vector. ``kb_coll_list`` is
stable while ``kb_coll_valid`` is high and ``kb_coll_ready`` is low.

``busy`` is high from the cycle after a vector is accepted until its list
has left. The power manager keeps the gate open while it is high.

Rate and latency
~~~~~~~~~~~~~~~~

With ``kb_coll_ready`` held high an engine accepts one vector every K/2
cycles for K = 4, 8 and 16, at every modulation and layer count. Vectors of
different K, layer count and modulation can follow each other without a
gap. In a stream at that rate the largest latency from acceptance to
``kb_coll_valid`` was 184 cycles at K = 4, 311 at K = 8 and 601 at K = 16.

Reset
~~~~~

``rst_n`` clears every slot, buffer and pipeline valid, the freeze and the
output FIFO. Datapath registers are not reset and are never read before
they are loaded. During reset ``disp_kb_ready``, ``kb_coll_valid`` and
``busy`` are low. Ready stays low until the first rising edge of ``clk``
after ``rst_n`` rises and is high after it, so a vector offered from the
start is accepted on the second edge, provided ``gate_open`` is high.

Arithmetic
----------

Everything below is exact integer arithmetic with ``rnd_s`` as defined in
the numerical specification. A model that follows it reproduces every
distance and every list. Sorted positions are numbered 0 to L − 1, where L
is the vector's layer count, and tree level ℓ (0 to 2L − 1) is the real part
of position p = L − 1 − floor(ℓ/2) for even ℓ and its imaginary part for odd
ℓ.

Scaled triangle
~~~~~~~~~~~~~~~

Every entry of column j of R is scaled by the constant C_m of the
modulation of position j (``mod_sorted[j]``), with real and imaginary parts
scaled separately:

  S_jj = rnd_13(R_jj · C_j),  S_ij = rnd_13(Re R_ij · C_j) + i · rnd_13(Im R_ij · C_j)

The products have 25 fraction bits, so S has 12 fraction bits and fits in
24 bits. ``r_off`` holds R_ij for i < j in row order:

.. list-table::
   :header-rows: 1

   * - (i, j)
     - (0, 1)
     - (0, 2)
     - (0, 3)
     - (1, 2)
     - (1, 3)
     - (2, 3)
   * - ``r_off`` index
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5

Residual
~~~~~~~~

A path fixes the odd integers a_re(j) and a_im(j) of every position j
above p. Its residual at level ℓ has 12 fraction bits:

  even ℓ:  b = 8 · Re y_p − Σ over j = p + 1 to L − 1 of (Re S_pj · a_re(j) − Im S_pj · a_im(j))

  odd ℓ:  b = 8 · Im y_p − Σ over j = p + 1 to L − 1 of (Re S_pj · a_im(j) + Im S_pj · a_re(j))

The child with PAM value a has the residual e(a) = b − S_pp · a and the
distance increment

  Δ(e) = 2^24 − 1 if |e| ≥ 2^21, else min(rnd_18(e²), 2^24 − 1)

so that Δ has the 6 fraction bits of ``dist_t``. A child of a parent with
distance d has the distance min(d + Δ(e(a)), 2^24 − 1).

Child order
~~~~~~~~~~~

The P children of a parent (P from the position's modulation) are ranked by
|e(a)|, ties going to the smaller a. Because S_pp > 0 the engine needs no
division for this. It finds the nearest point by comparing b with the
midpoints between neighbouring points,

  a* = −(P − 1) + 2 · #{ k ∈ {−(P/2 − 1), …, P/2 − 1} : b > 2k · S_pp }

so a residual exactly on a midpoint takes the smaller point and a residual
beyond the outermost point takes the edge point. It then enumerates the rest
in zigzag order, starting on the side of a* + 2 if e(a*) > 0 and on the
side of a* − 2 otherwise, alternating sides and continuing on one side once
the other reaches the constellation edge. This order is exactly the ranking
by |e| above. ``r_diag_inv`` is not used.

Survivors
~~~~~~~~~

Level 0 has one parent, the root, with distance 0. The children of all
parents of a level are compared by the key (distance, parent rank, child
rank) in that order, where the parent rank is the parent's index in the
previous level's survivor list. The survivors are the first
min(K, N · P) children in key order, where N is the number of parents, and
they keep that order. A level with at most K children therefore keeps them
all. The survivors of level 2L − 1 are the list.

Seed path
~~~~~~~~~

With ``seed_valid`` set, ``seed[ℓ]`` gives the seed's PAM value at tree
level ℓ. Its residuals use its own symbols as the upper symbols, and its
distance is min(Σ over ℓ = 0 to 2L − 1 of Δ(e_ℓ), 2^24 − 1), which equals
the child rule applied level by level. The seed takes no part in the
selection.

List format
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ctx``
     - the vector's ``ctx``
   * - ``entry[i]``, i < min(K, N · P) of the last level
     - ``valid`` set, the i-th survivor's distance, ``sym[ℓ]`` its PAM value at tree level ℓ for ℓ < 2L and zero above
   * - ``entry[16]`` with ``seed_valid``
     - ``valid`` set, the seed distance, ``sym[ℓ]`` = ``seed[ℓ]`` for ℓ < 2L and zero above
   * - every other entry
     - all fields zero

Fields of ``kb_vector_t`` for positions at or above L are ignored.

Structure
---------

The first level stage takes its one parent from a preparation pipeline,
which scales R and computes the seed distance. Each level stage has these
parts:

* an expansion pipeline of 9 stages that computes, for up to two parents
  per cycle, the residual b, the nearest point and the first two children
  with their distances;
* two parent buffers per slot (three in the first level), filled by the
  expansion, so a slot can receive the next vector while it selects;
* the selection state of each slot, which holds for every parent its next
  two children and its zigzag position;
* the selection loop: a top-two tree over the 16 parents (two stages), the
  survivor output and the next-child arithmetic (one stage), the square
  (one stage) and the distance update (one stage).

A slot is launched, with its buffer copied into its selection state, on the
cycle before its turn, once the buffer is complete and the next level has a
free buffer in the same slot. Every level launches a slot on the same phase,
so a buffer released by a launch can be reserved by the upstream level in
the same cycle. The top-two tree compares each parent's next two children,
so both survivors of a turn can come from one parent. The parents that gave
survivors get their next children in the same turn, which keeps every
parent's pair filled.

A layer count below ``NUM_LAYERS`` leaves the first 2 · (``NUM_LAYERS`` −
L) levels with a single point per parent. Those levels pass the root on with
its distance unchanged and do not load their arithmetic registers.

Array
-----

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and reset of the dispatcher and collector
   * - ``cfg_all_job``
     - in
     - ``job_t [NUM_CTX-1:0]``
     - context table
   * - ``qr_disp_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``rot_item_t``
     - rotated REs and markers
   * - ``lin_disp_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``lin_item_t``
     - seeds, linear LLRs and markers
   * - ``array_llr_valid``, ``_ready``, ``_item``
     - out, in, out
     - ``list_item_t``
     - lists, linear LLRs and markers in rot stream order
   * - ``pm_array_engine_enable``
     - in
     - ``logic [NUM_ENGINES-1:0]``
     - engines that may be given new vectors
   * - ``engine_clk``
     - in
     - ``logic [NUM_ENGINES-1:0]``
     - gated clock of each engine
   * - ``engine_gate_open``
     - in
     - ``logic [NUM_ENGINES-1:0]``
     - registered open state of each engine's gate
   * - ``engine_busy``
     - out
     - ``logic [NUM_ENGINES-1:0]``
     - the engine holds a vector or is being offered one

Parameters are ``NUM_LAYERS``, ``NUM_ENGINES`` (1 or 2) and ``KBEST_MAX``
(8 or 16). ``engine_busy`` also serves as the engine's wake request, because
it rises with the offer. During reset, and until the first rising edge of
``clk`` after ``rst_n`` rises, ``qr_disp_ready``, ``lin_disp_ready`` and
``array_llr_valid`` are low.

Dispatcher
~~~~~~~~~~

Lin items wait in an 8-entry FIFO. The dispatcher takes a rot item and the
lin item at the head of that FIFO together, one pair per cycle at most, and
the two must belong to the same RE or marker. The job is looked up in
``cfg_all_job`` by the rot item's context, and the pair is routed:

* a marker goes to the collector as a marker;
* a data item of a job with LINEAR set or with one layer goes to the
  collector with the lin item's LLRs;
* any other data item becomes a ``kb_vector_t`` for an engine.

The modulation of sorted position i is that of natural layer perm[i]. With
TWO_CW set, layers floor(L/2) and above take MOD1 and the rest MOD0, as in
3GPP TS 36.211. Without TWO_CW every layer takes MOD0. The vector has:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ctx``, ``kbest``, ``layers``
     - the item's context, the job's KBEST and LAYERS
   * - ``mod_sorted``
     - the rule above, for all four positions
   * - ``y_rot``, ``r_diag``, ``r_diag_inv``, ``r_off``
     - copied from the rot item
   * - ``seed_valid``
     - the job's SEED
   * - ``seed[ℓ]``, ℓ < 2L, with SEED
     - ``seed_re[perm[L − 1 − floor(ℓ/2)]]`` for even ℓ, ``seed_im[...]`` for odd ℓ, from the lin item
   * - ``seed[ℓ]`` otherwise
     - zero

Engines take vectors in turn. When a vector is taken from the inputs it is
bound to the engine whose turn it is, or to the other engine if that one is
not enabled, and the turn passes to the other engine. The vector waits in
that engine's one-entry queue, and the binding does not change, so an offer
is never withdrawn. While no engine is enabled, or the chosen engine's queue
is full, the dispatcher takes no K-best item. Each item that leaves the dispatcher writes
one record to the dispatch-order FIFO with its route and, for a vector, the
engine.

Collector
~~~~~~~~~

The collector reads the dispatch-order FIFO and waits only for the source
that its head names: the named engine's output, the bypass FIFO, or nothing
for a marker. An engine whose list is at the head is therefore never held
up by the other engine. The output is registered, and ``array_llr_item`` is
stable while ``array_llr_valid`` is high and ``array_llr_ready`` is low.

.. list-table::
   :header-rows: 1

   * - field
     - K-best item
     - linear item
     - marker
   * - ``hdr``, ``subcarrier``
     - from the rot item
     - from the rot item
     - from the rot item
   * - ``bypass``
     - 0
     - 1
     - 0
   * - ``layers``
     - the job's LAYERS
     - the job's LAYERS
     - the job's LAYERS
   * - ``perm``
     - from the rot item
     - from the rot item
     - from the rot item
   * - ``mod_sorted``
     - the rule above
     - the rule above
     - the rule above
   * - ``entry``
     - the engine's list
     - zero
     - zero
   * - ``llr``
     - zero
     - from the lin item
     - zero

The array holds no per-job state, so a marker needs no action beyond its
place in the order. An abort's marker leaves after the lists of every
earlier vector.

Buffers
~~~~~~~

.. list-table::
   :header-rows: 1

   * - buffer
     - depth
     - sizing
   * - lin FIFO
     - 8 items
     - covers 16 cycles of latency difference between the branches at one RE per 2 cycles; a larger difference costs rate but cannot deadlock, because each branch of the fork drains on its own
   * - dispatch order
     - 256 records, 1R1W register file with a 4-entry read-ahead
     - items between dispatch and collection; two engines at K = 8 hold about 150 vectors (rate times latency)
   * - bypass
     - 4 LLR blocks
     - linear items waiting behind older lists
   * - engine queue
     - 1 vector per engine
     - a vector bound to an engine waits here, so the other engine can be fed meanwhile
   * - engine output
     - 8 lists
     - freeze at 7, one spare entry for the registered freeze; with 4 lists two engines lost 10% of their rate at K = 4

Checkers
--------

``aly_kb_checker``, ``aly_kb_level_checker`` and ``aly_kb_array_checker``
are bound to the engine, each level stage and the array. They assert that
an engine's ready is high only with its gate open, that offers and outputs
stay stable while held, that an engine never runs with a full output FIFO,
that every list is in key order with invalid entries zero, that no buffer
holds more vectors than it has room for, that every turn finds a survivor
and emits them in key order, that each rot item meets the lin item of the
same RE, and that every engine list belongs to the record at the head of the
dispatch order.
