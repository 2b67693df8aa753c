aly_llr
=======

``aly_llr`` turns each candidate list from the K-best array into 8-bit
max-log LLRs in natural layer order. It removes the symbol energy that the
augmented metric added, takes the per-bit minima over the valid list
entries, scales, rounds and saturates the difference, and clips bits for
which only one value survives. Items of linear jobs pass through with
their LLRs unchanged, and markers pass through in order.

Structure
---------

The input is taken into a two-entry skid buffer, and a list is processed
from the buffer's head in chunks of five entries, one chunk per cycle. The
item stays at the head until its last chunk has been issued. Chunks of one
item follow each other on consecutive cycles and are folded into one set of
running minima.

.. csv-table::
   :header: "chunk", "list entries"

   "0", "0, 1, 2, 3 and 16 (the seed path)"
   "1", "4 to 8"
   "2", "9 to 13"
   "3", "14 and 15"

The last chunk issued is the highest one that holds a valid entry. A full
list therefore takes one cycle at K = 4, two at K = 8 and four at K = 16,
and the table under Stream rules gives every case.

.. csv-table::
   :header: "stage", "work"

   "issue", "chunk select, symbol energy and dimension bits of each lane"
   "s1", "lane registers (distance, energy, bits)"
   "s2", "metric m = d − E of each lane, bits by sorted position"
   "s3", "minimum of lanes 0 to 3 for each bit and bit value"
   "s4", "fold with lane 4 and with the running minima"
   "s5", "D1 − D0 and clip decisions"
   "s6", "product with LLR_SCALE"
   "output", "rounding, saturation, clipping, natural layer order"

Every stage advances together and holds while ``llr_wr_valid`` is high and
``llr_wr_ready`` is low. With the output ready, ``llr_wr_valid`` rises 7
cycles after the cycle in which an item's last chunk is issued. A one-chunk
item that finds the skid buffer empty therefore leaves 8 cycles after its
input handshake.

``array_llr_ready`` is the ready flop of the skid buffer. It is low while
``rst_n`` is low, and it is loaded high only while ``gate_open`` is high
and either ``array_llr_valid`` or ``busy`` is high, so the gate stays open
through the edge that takes the item. After an idle spell the first item
therefore waits one extra cycle. ``busy`` is registered. An offered item
sets it, and it falls one cycle after the unit empties.

Bypass LLRs do not travel through the stages. They wait in an 8-entry FIFO
beside the pipeline and are loaded into the output register when the bypass
item reaches it.

Parameters
----------

.. csv-table::
   :header: "parameter", "large", "small", "meaning"

   "``NUM_LAYERS``", "4", "2", "most layers in a job, and layers at or above it are never computed"

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``", "in", "logic", "gated clock of the unit"
   "``rst_n``", "in", "logic", "synchronized reset, active low"
   "``gate_open``", "in", "logic", "registered gate state, which the ``array_llr_ready`` flop is loaded with"
   "``busy``", "out", "logic", "a flop, set when an item is offered or is in the skid buffer or the pipeline, or the output is valid"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table, of which only ``llr_scale`` is used"
   "``cfg_llr_clip``", "in", "``logic [6:0]``", "LLR_CLIP"
   "``array_llr_valid``, ``array_llr_ready``, ``array_llr_item``", "in, out, in", "``list_item_t``", "candidate lists, bypass items and markers"
   "``llr_wr_valid``, ``llr_wr_ready``, ``llr_wr_item``", "out, in, out", "``llr_item_t``", "one item per input item, in the same order"

Arithmetic
----------

The formulas of the numerical specification apply exactly. The details
below are the ones it leaves to this unit.

Levels and modulations. With L = ``layers`` of the item, tree level 2n is
the real part and level 2n + 1 the imaginary part of sorted position
p = L − 1 − n, and both take the modulation ``mod_sorted[p]``. Levels 2L
and above are ignored.

Symbol energy. Each of the 2L levels contributes ENERGY(a) in ``dist_t``
units, looked up by modulation and by the magnitude of a:

.. csv-table::
   :header: "modulation", "a = ±1", "±3", "±5", "±7", "±9", "±11", "±13", "±15"

   "QPSK", "32", "", "", "", "", "", "", ""
   "16-QAM", "6", "58", "", "", "", "", "", ""
   "64-QAM", "2", "14", "38", "75", "", "", "", ""
   "256-QAM", "0", "3", "9", "18", "30", "46", "64", "85"

The sum E is at most 680. The metric m = d − E is a 25-bit signed value.

Bits of a PAM value. For a modulation with k = Qm/2 bits per dimension,
the dimension bits c0 to c(k−1) of a PAM value a invert the mapping of
3GPP TS 38.211 Section 5.1:

* c0 = 1 if a < 0, else 0
* v1 = 2^(k−1) − abs(a), and for j ≥ 2, vj = 2^(k−j) − abs(v(j−1))
* cj = 1 if vj < 0, else 0.

Bit b of a layer is c(b/2) of its real PAM value for even b and c((b−1)/2)
of its imaginary PAM value for odd b. For 16-QAM, for example, a = −3 gives
c0 = 1 and c1 = 1.

Minima. D0 and D1 of bit b of sorted position p are the smallest m over the
valid entries whose bit is 0 and 1. Which entry supplies a minimum does not
matter, because only its value is used.

LLR. Where both values exist, LLR = sat_8(rnd_10((D1 − D0) · LLR_SCALE)),
with LLR_SCALE taken from ``cfg_all_job[ctx].llr_scale``. A difference
outside the 19-bit signed range is replaced by ±(2^18 − 1) before the
product. This never changes the result, because any such difference
saturates for every LLR_SCALE of 1 or more, and LLR_SCALE = 0 gives 0 either
way. Where only bit value 0 exists, the LLR
is +LLR_CLIP, and where only 1 exists, −LLR_CLIP. A list with no valid entry
gives 0 for every bit. ``cfg_llr_clip`` is sampled on the cycle before the
item appears at the output, so you must not change LLR_CLIP while jobs are
in flight if you need one value for a whole job.

Output order. The LLRs of sorted position p go to natural layer
``perm[p]``, bits 0 to Qm − 1. Every other byte of ``llr`` is zero: layers
at or above ``layers``, bits at or above Qm of each layer, and all bytes of
a marker. Entries of ``perm`` at positions at or above ``layers`` are
ignored. ``perm`` must be a permutation of the job's layers. If it is not,
the higher sorted position wins.

Stream rules
------------

``hdr`` and ``subcarrier`` are copied unchanged. A bypass item (``bypass``
set, marker clear) leaves with its ``llr`` field unchanged in all 32 bytes,
and its list entries are not read. A marker leaves with its header and no
payload, after every item that came before it.

.. csv-table::
   :header: "item", "issue cycles"

   "list with valid entries only among 0 to 3 and 16", "1"
   "list whose highest valid entry below 16 is 4 to 8", "2"
   "list whose highest valid entry below 16 is 9 to 13", "3"
   "list with entry 14 or 15 valid", "4"
   "bypass item or marker", "1"

Power
-----

The lane registers load only for valid entries, the minimum and scaling
stages load only for list chunks, and markers and bypass items move only
their header registers and the bypass FIFO. A linear job therefore leaves
the distance datapath still.

Assertions
----------

``aly_llr_checker`` is bound to every instance by ``aly_llr_bind``.

.. csv-table::
   :header: "assertion", "rule"

   "``a_sign``", "every LLR of a list has the sign of the best entry's bit, where zero agrees with either and the best entry is the valid entry with the smallest m (ties to the lowest index)"
   "``a_order``", "items and markers leave in the order they arrived"
   "``a_in_stable``, ``a_out_stable``", "a held item does not change on either stream"
   "``a_ready_gated``", "``array_llr_ready`` is low while ``gate_open`` is low"
   "``a_bypass_room``, ``a_bypass_data``", "the bypass FIFO never overflows or runs dry"
