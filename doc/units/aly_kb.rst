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

Data that the selection loop does not compare is kept in RAM. Every vector
gets an id when it is accepted, and its rows of the scaled triangle and its
list head are written once, by id. Each level reads only its own row, and
reads a parent's symbol path, distance and residual only when the parent
wins a survivor. Lists are assembled in RAM and read out a word per cycle.

Engine
------

Ports
~~~~~

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``", "in", "logic", "the engine's gated clock"
   "``rst_n``", "in", "logic", "asynchronous reset of the control state"
   "``gate_open``", "in", "logic", "registered open state of the engine's clock gate"
   "``busy``", "out", "logic", "a vector is held, from its acceptance until its list leaves"
   "``disp_kb_valid``, ``disp_kb_ready``, ``disp_kb_vector``", "in, out, in", "``kb_vector_t``", "vector input"
   "``kb_coll_valid``, ``kb_coll_ready``, ``kb_coll_list``", "out, in, out", "``kb_list_t``", "list output"

Parameters are ``NUM_LAYERS`` (1 to 4), ``KBEST_MAX`` (8 or 16) and
``ENGINE``, the engine's index, which only its bound checker reads. A vector
must have 1 to ``NUM_LAYERS`` layers and K of at most ``KBEST_MAX``.

Flow control
~~~~~~~~~~~~

``disp_kb_ready`` is high only while ``gate_open`` is high, the engine is
not frozen, the first level has a free store in the slot that the next
vector takes and fewer than 128 vectors are in the engine. Vector n is
accepted into slot n mod 5 with id n mod 128, and the lists leave in
acceptance order. The producer must hold an offered vector stable until it
is accepted.

Each engine ends in an output queue of 8 lists. A registered freeze rises on
the cycle after the queue holds 7 or more lists and holds every register of
the engine except the queue's read side. The last entry takes the one list
that can arrive while the freeze is being registered. The depth lets one
engine run ahead of the other by several lists, because the collector takes
lists in dispatch order and the two engines' latencies differ by a few
cycles from vector to vector. ``kb_coll_list`` is
stable while ``kb_coll_valid`` is high and ``kb_coll_ready`` is low.

``busy`` is high from the cycle after a vector is accepted until its list
has left. The power manager keeps the gate open while it is high.

Rate
~~~~

With ``kb_coll_ready`` held high an engine accepts one vector every K/2
cycles for K = 4, 8 and 16, at every modulation and layer count. Vectors of
different K, layer count and modulation can follow each other without a
gap. The unit test kb_throughput (``dv/tb/run_unit_tests.sh kb_throughput``)
measured 2.000, 4.000 and 8.000 cycles per 4-layer list at K = 4, 8 and 16,
and 2.000 and 4.000 cycles per 2-layer list at K = 4 and 8 with the small
build's parameters.

Reset
~~~~~

``rst_n`` clears every slot, store and pipeline valid, the freeze, the
vector id and the output queue, and sets the phase of level ℓ to ℓ mod 5. Datapath registers and RAMs are not reset
and are never read before they are loaded. During reset ``disp_kb_ready``, ``kb_coll_valid`` and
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

.. csv-table::
   :header: "(i, j)", "(0, 1)", "(0, 2)", "(0, 3)", "(1, 2)", "(1, 3)", "(2, 3)"

   "``r_off`` index", "0", "1", "2", "3", "4", "5"

Residual
~~~~~~~~

A path fixes the odd integers a_re(j) and a_im(j) of every position j
above p. Its residual at level ℓ has 12 fraction bits:

  even ℓ:  b = 8 · Re y_p − Σ over j = p + 1 to L − 1 of (Re S_pj · a_re(j) − Im S_pj · a_im(j))

  odd ℓ:  b = 8 · Im y_p − Σ over j = p + 1 to L − 1 of (Re S_pj · a_im(j) + Im S_pj · a_re(j))

The child with PAM value a has the residual e(a) = b − S_pp · a and the
distance increment

  Δ(e) = 2^24 − 1 if \|e\| ≥ 2^21, else min(rnd_18(e²), 2^24 − 1)

so that Δ has the 6 fraction bits of ``dist_t``. A child of a parent with
distance d has the distance min(d + Δ(e(a)), 2^24 − 1).

Child order
~~~~~~~~~~~

The P children of a parent (P from the position's modulation) are ranked by
\|e(a)\|, ties going to the smaller a. Because S_pp > 0 the engine needs no
division for this. It finds the nearest point by comparing b with the
midpoints between neighbouring points,

  a* = −(P − 1) + 2 · #{ k ∈ {−(P/2 − 1), …, P/2 − 1} : b > 2k · S_pp }

so a residual exactly on a midpoint takes the smaller point and a residual
beyond the outermost point takes the edge point. It then enumerates the rest
in zigzag order, starting on the side of a* + 2 if e(a*) > 0 and on the
side of a* − 2 otherwise, alternating sides and continuing on one side once
the other reaches the constellation edge. This order is exactly the ranking
by \|e\| above. ``r_diag_inv`` is not used.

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

.. csv-table::
   :header: "field", "value"

   "``ctx``", "the vector's ``ctx``"
   "``entry[i]``, i < min(K, N · P) of the last level", "``valid`` set, the i-th survivor's distance, ``sym[ℓ]`` its PAM value at tree level ℓ for ℓ < 2L and zero above"
   "``entry[16]`` with ``seed_valid``", "``valid`` set, the seed distance, ``sym[ℓ]`` = ``seed[ℓ]`` for ℓ < 2L and zero above"
   "every other entry", "all fields zero"

Fields of ``kb_vector_t`` for positions at or above L are ignored.

Structure
---------

The first level stage takes its one parent from a preparation pipeline of
10 stages. It scales R, writes each level's row into that level's row RAM
(stage 1), computes the seed distance and writes the list head (stage 9).
Each level stage has these parts:

* a row RAM of 128 rows, indexed by vector id, holding the rotated
  component, S_pp and the row of S that the level uses, with the point
  count and K. It is read a cycle ahead of the survivors that need it;
* an expansion pipeline of 9 stages that computes, for up to two parents
  per cycle, the residual b, the nearest point and the first two children
  with their distances;
* two parent stores per slot (four in the first level). A store holds, in
  flops, each parent's next two children and zigzag position, the part that
  the top-two tree reads;
* two copies of a path RAM, one word per parent pair and store, with each
  parent's distance, residual and upper symbols;
* the selection loop: a top-two tree over the 16 parents (two stages), the
  survivor output and the next-child arithmetic (one stage), the square
  (one stage) and the distance update (one stage).

A slot is launched on the cycle before its turn, once its oldest store is
complete and the next level has room in the same slot. It selects in
place, so the store stays in use until its last turn. The tree's second
stage addresses both path RAMs with the two winning parents, so their paths
arrive with the registered winners. The top-two tree compares each parent's
next two children, so both survivors of a turn can come from one parent.
The parents that gave survivors get their next children in the same turn,
which keeps every parent's pair filled.

Each level has its own phase register and runs one phase ahead of the
level above it, so a slot's turn in level ℓ + 1 comes one cycle before its
turn in level ℓ. The upstream level reserves a store when it launches, and
it launches only if the next level reports a free store in that slot
(``up_slot_free``). A level reports a free store from its registered state
alone, when the slot holds fewer vectors than stores, or when both stores
are in use and the selecting vector has at most 4 survivors to go. The
report therefore never depends on a launch in the same cycle, and no
launch decision passes through another level's.

The early reservation keeps the rate. When the level above asks, a vector
that completed in this level in time has already been launched one cycle
before, and it counts as selecting. Its selection ends within two turns,
about six cycles before the first parent of the new vector leaves the
expansion, so the new vector can reuse its store. Without the early
reservation the upstream level could not run a vector ahead and the rate
would fall below one vector every K/2 cycles. The stagger costs no rate at
K = 4, 8 or 16 (see Rate), so no third store and no registered free count
are needed.

The list stage notes each vector's id per slot and writes the survivors of
the last level into a list RAM at the vector's id modulo 32, a word per
survivor pair. Lists not yet read span at most 18 ids, the 8 of the output
queue and two per slot. The read side reads a list's head and ceil(N/2)
words into one of two list registers, which alternate, so it sustains one
list every K/2 cycles. It puts the symbols in tree order and zeroes every
entry that is not a survivor.

A layer count below ``NUM_LAYERS`` leaves the first 2 · (``NUM_LAYERS`` −
L) level stages with a single point per parent. They hold no layer of the
vector and pass the root on with its distance unchanged. Their operand
registers never load for that vector, so their multipliers see constant
inputs: the interference terms and everything after them in the
expansion, the next-child residual and its square in the selection loop,
and the seed path's registers of those levels in the preparation.

Storage
~~~~~~~

An engine of the large build holds 132,770 flop bits and 66 macros
(440,192 RAM bits), counted with ``aly_kb`` as top at commit aa4c028. You
repeat the count from the repository root. The first command writes the
file list, the second reads the RAM macros as black boxes, and the third
sums width times count over the flop cells and counts the macros::

    (echo rtl/pkg/aly_pkg.sv; grep '^rtl/kb/.*_pkg' rtl/large.f;
     grep '^rtl/common/' rtl/large.f; grep '^rtl/kb/' rtl/large.f | grep -v _pkg) > build/kb.f
    L=$FLOW_HOME/platforms/asap7/lib/NLDM
    yosys -q -p "read_liberty -lib $L/fakeregfile_32x46.lib $L/fakeregfile_64x64.lib
      $L/fakeregfile_128x64.lib $L/fakeram7_256x32.lib;
      read_slang -DALY_ASAP7 --no-implicit-memories -f build/kb.f --top aly_kb;
      proc; opt_clean; wreduce; tee -o build/kb_stat.txt stat -width"
    awk '$2 ~ /^\$[a-z]*dff[a-z]*_[0-9]+$/ {n = split($2, f, "_"); bits += $1 * f[n]}
      $2 ~ /^fake/ {macros += $1} END {print bits " flop bits, " macros " macros"}' build/kb_stat.txt

Without ``-DALY_ASAP7`` the wrappers'
behavioural models count as flops. The RAMs of one engine are:

.. csv-table::
   :header: "RAM", "words × bits", "instances", "128 × 64 register-file tiles"

   "row RAM, level ℓ", "128 × (51 + 48 · floor(ℓ/2))", "8", "20"
   "path RAM, levels 1 to 7", "128 × 2 · (56 + 5ℓ), 80 words used", "14", "40"
   "path RAM, level 0", "32 × 56, flops", "1", "0"
   "list head RAM", "128 × 71", "1", "2"
   "list RAM", "256 × 128", "1", "4"

The largest flop arrays left are the parent stores of each level, 11,680
bits (5 slots × 2 stores × 16 parents × 73 bits). The top-two tree reads
all 16 parents of a store every cycle, so they cannot be a RAM.

Array
-----

Ports
~~~~~

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``, ``rst_n``", "in", "logic", "clock and reset of the dispatcher and collector"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table"
   "``qr_disp_valid``, ``_ready``, ``_item``", "in, out, in", "``rot_item_t``", "rotated REs and markers"
   "``lin_disp_valid``, ``_ready``, ``_item``", "in, out, in", "``lin_item_t``", "seeds, linear LLRs and markers"
   "``array_llr_valid``, ``_ready``, ``_item``", "out, in, out", "``list_item_t``", "lists, linear LLRs and markers in rot stream order"
   "``pm_array_engine_enable``", "in", "``logic [NUM_ENGINES-1:0]``", "engines that may be given new vectors"
   "``engine_clk``", "in", "``logic [NUM_ENGINES-1:0]``", "gated clock of each engine"
   "``engine_gate_open``", "in", "``logic [NUM_ENGINES-1:0]``", "registered open state of each engine's gate"
   "``engine_busy``", "out", "``logic [NUM_ENGINES-1:0]``", "the engine holds a vector or is being offered one"

Parameters are ``NUM_LAYERS``, ``NUM_ENGINES`` (1 or 2) and ``KBEST_MAX``
(8 or 16). ``engine_busy`` also serves as the engine's wake request, because
it rises with the offer. During reset, and until the first rising edge of
``clk`` after ``rst_n`` rises, ``qr_disp_ready``, ``lin_disp_ready`` and
``array_llr_valid`` are low.

Dispatcher
~~~~~~~~~~

Lin items wait in an 8-entry FIFO, and rot items enter through a
two-entry skid buffer, so ``qr_disp_ready`` comes from a flop. The skid
buffer adds one cycle to every rot item. The dispatcher takes the rot item
at the head of the skid buffer and the lin item at the head of the FIFO
together, one pair per cycle at most, and
the two must belong to the same RE or marker. The job is looked up in
``cfg_all_job`` by the rot item's context, and the pair is routed:

* a marker goes to the collector as a marker;
* a data item of a job with LINEAR set or with one layer goes to the
  collector with the lin item's LLRs;
* any other data item becomes a ``kb_vector_t`` for an engine.

The modulation of sorted position i is that of natural layer perm[i]. With
TWO_CW set, layers floor(L/2) and above take MOD1 and the rest MOD0, as in
3GPP TS 36.211. Without TWO_CW every layer takes MOD0. The vector has:

.. csv-table::
   :header: "field", "value"

   "``ctx``, ``kbest``, ``layers``", "the item's context, the job's KBEST and LAYERS"
   "``mod_sorted``", "the rule above, for all four positions"
   "``y_rot``, ``r_diag``, ``r_diag_inv``, ``r_off``", "copied from the rot item"
   "``seed_valid``", "the job's SEED"
   "``seed[ℓ]``, ℓ < 2L, with SEED", "``seed_re[perm[L − 1 − floor(ℓ/2)]]`` for even ℓ, ``seed_im[...]`` for odd ℓ, from the lin item"
   "``seed[ℓ]`` otherwise", "zero"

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

The collector reads the dispatch-order FIFO through a two-entry skid buffer
and waits only for the source that the buffer's head names: the named
engine's output, the bypass FIFO, or nothing for a marker. An engine whose
list is at the head is therefore never held up by the other engine. The
output leaves through a second skid buffer, which takes the place of an
output register and adds no cycle. ``array_llr_ready`` therefore ends at
that buffer, and ``array_llr_item`` is stable while ``array_llr_valid`` is
high and ``array_llr_ready`` is low. The order skid buffer adds one cycle to
bypass items and markers only. ``kb_coll_ready`` and
``disp_coll_bypass_ready`` are decoded in two gates from the collector's
own flops.

.. csv-table::
   :header: "field", "K-best item", "linear item", "marker"

   "``hdr``, ``subcarrier``", "from the rot item", "from the rot item", "from the rot item"
   "``bypass``", "0", "1", "0"
   "``layers``", "the job's LAYERS", "the job's LAYERS", "the job's LAYERS"
   "``perm``", "from the rot item", "from the rot item", "from the rot item"
   "``mod_sorted``", "the rule above", "the rule above", "the rule above"
   "``entry``", "the engine's list", "zero", "zero"
   "``llr``", "zero", "from the lin item", "zero"

The array holds no per-job state, so a marker needs no action beyond its
place in the order. An abort's marker leaves after the lists of every
earlier vector.

Buffers
~~~~~~~

.. csv-table::
   :header: "buffer", "depth", "sizing"

   "lin FIFO", "8 items", "covers 16 cycles of latency difference between the branches at one RE per 2 cycles; a larger difference costs rate but cannot deadlock, because each branch of the fork drains on its own"
   "dispatch order", "256 records, 1R1W register file with a 4-entry read-ahead", "items between dispatch and collection; two engines at K = 8 hold about 150 vectors (rate times latency)"
   "bypass", "4 LLR blocks", "linear items waiting behind older lists"
   "engine queue", "1 vector per engine", "a vector bound to an engine waits here, so the other engine can be fed meanwhile"
   "engine output", "8 lists", "freeze at 7, one spare entry for the registered freeze; 4 lists would cost two engines 10% of their rate at K = 4"

Checkers
--------

``aly_kb_checker``, ``aly_kb_level_checker`` and ``aly_kb_array_checker``
are bound to the engine, each level stage and the array, and
``aly_kb_prep_checker``, ``aly_kb_order_checker`` and
``aly_kb_list_checker`` to the preparation, each level and the list stage.
Besides stable offers and outputs, ready only with the gate open, lists in
key order with invalid entries zero and busy high while a level holds a
vector, they assert:

.. csv-table::
   :header: "assertion", "rule"

   "``a_merge_leaves``", "every parent offers its children in distance order under its own rank"
   "``a_merge_top_two``", "each turn's pair names two different leaves, with no valid leaf of smaller key (distance, parent rank, child rank)"
   "``a_vector_order``, ``a_vector_count``", "no survivor of a vector is smaller than an earlier one, and the vector ends exactly at its target, so its survivors are its K smallest children"
   "``a_reserve_phase``, ``a_reserve_early``", "a reservation arrives one phase after the level's own launch, and a full slot takes one only for a selection with at most 4 survivors left"
   "``a_lane_phase``, ``a_lane_pairs``", "survivors arrive one phase ahead, in pairs at even ranks, split only at the vector's done (level 0 is exempt from the phase rule)"
   "``a_round_finds``", "every turn of the top-two tree finds a survivor"
   "``a_seed_entry``, ``a_list_order``", "entry 16 of every list carries exactly the seed of its vector, with the levels at and above 2L zeroed, or is invalid for an unseeded vector, and the list's ctx is that vector's"
   "``a_flight_limit``", "fewer than 128 vectors are in the engine when one is accepted"
   "isolation", "the operand registers of a level stay unchanged while it handles a vector with an absent layer there"
   "array", "each rot item meets the lin item of its RE, and every engine list belongs to the record at the head of the dispatch order"

The tree result is proved for four parents in ``dv/formal/kb_merge``, and
the survivors of a whole level for 2 parents per store and K = 4 in
``dv/formal/kb_level`` (``verification.rst``, Formal proofs). The seed
distance is compared with the model in the unit tests.

``aly_kb_checker`` also keeps the target 4 count of its engine. On every
edge of the engine's clock after reset it adds the width of every register
whose load enable is high, and it holds ``FLOP_BITS``, the sum of the
declared widths of the same registers. With ``ALY_ACTIVITY`` defined it
reports both as unit ``aly_kb<ENGINE>`` through ``aly_activity_report``.
``FLOP_BITS`` is 133,644 in the large build, 0.7% above the Yosys count
under `Storage`_, because it counts declared widths, including bits that
synthesis removes. The macro RAMs are not included.

Seed rule proof
---------------

The seed never enters the selection. The preparation writes it into the
list head of the vector's id, and the list stage copies that head into
entry 16 when it reads the list out. The list therefore holds the linear
decision if list n reads the head that vector n wrote. Vector n takes slot
n mod 5 and id n mod 128 and keeps its slot in every level. Four
SymbiYosys proofs, run by ``make formal``, decide this by k-induction with
the data path cut loose, because ids and the seed entry do not depend on
distances or symbols:

.. csv-table::
   :header: "folder", "stage", "what is proved", "size", "induction depth"

   "``dv/formal/kb_seed_prep``", "``aly_kb_prep``", "each accepted vector leaves once, ten running edges after acceptance, with its list head written and its id and slot forwarded (``a_prep_head_write``, ``a_prep_forward``, ``a_prep_head_data``)", "``NUM_LAYERS`` 2", 3
   "``dv/formal/kb_seed_level``", "``aly_kb_level``, tasks ``level0`` and ``level1``", "per slot, ids leave in arrival order and after arrival, forwards and dones alternate (``a_order_ids``, ``a_order_room``, ``a_order_out``)", "``NUM_LAYERS`` 2, K = 4", 2
   "``dv/formal/kb_seed_list``", "``aly_kb_list``", "heads are read in slot rotation, and every list carries its head's ctx and seed (``a_list_head_order``, ``a_list_seed``)", "``NUM_LAYERS`` 2, K = 4, 8 lists queued", 2
   "``dv/formal/kb_seed_head``", "``aly_kb`` with the stages as event counts", "no list head is overwritten before it is read (``a_flight_count``, ``a_flight_limit``, ``a_head_kept``)", "``NUM_LAYERS`` 2, K = 4", 2

Each proof takes the input rules of its stage as assumptions, and the same
rules are checker assertions (``a_prep_in_run``, ``a_order_in``,
``a_list_in``) in every simulation. The output rules of each level are the
input rules of the next, so by induction over the levels list n reads the
head of vector n. The step that joins two levels, that a forward always
finds a free store, is an assertion only, and ``a_seed_entry`` covers the
whole path in simulation. Levels above 1, K of 8 and 16 and ``NUM_LAYERS``
above 2 have not been run.
