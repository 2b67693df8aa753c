aly_wr
======

``aly_wr`` is the AXI4 write master at the end of the chain. It splits each
RE's LLRs between the job's codewords, packs each codeword's bytes into
256-bit beats at consecutive addresses from its LLR base, writes them in
INCR bursts, and writes a completion record for every job once all of the
job's LLR writes have been acknowledged. Records leave in job order. It
reports each acknowledged record to ``aly_cfg``. A CP-OFDM job and a
DFT-spread job can reach the unit interleaved at symbol ends, so the unit
keeps the write state of every job in flight.

Structure
---------

.. csv-table::
   :header: "module", "contents"

   "``aly_wr``", "input skid buffer, step control, job table, burst FIFOs, job-end FIFO, ``busy``"
   "``aly_wr_demap``", "input register, layer-to-codeword demapping"
   "``aly_wr_packer``", "one per codeword: fill state, byte buffer, burst forming, 32-beat buffer"
   "``aly_wr_issue``", "AW register, burst choice, one waiting record per context, record order, response tracking, ``wr_cfg_done``"
   "``aly_wr_wdata``", "write order, record beats, beat fetch, W register"
   "``aly_wr_pkg``", "types and sizes of the unit"

.. code-block:: text

   llr_wr --> skid --> demap --> step control --+--> packer 0 --> burst FIFO 0 --+--> issue --> AW
                                                +--> packer 1 --> burst FIFO 1 --+      |  ^
                                                +--> job-end FIFO ---------------+      |  B
                                                                                        v
                                 packer beat buffers -----------------------------> wdata --> W

Parameters
----------

.. csv-table::
   :header: "parameter", "large", "small", "meaning"

   "``NUM_LAYERS``", "4", "2", "most layers in a job, and LLRs of layers at or above it are never read"

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``", "in", "logic", "gated clock of the unit"
   "``rst_n``", "in", "logic", "synchronized reset, active low"
   "``gate_open``", "in", "logic", "registered gate state, which the ``llr_wr_ready`` flop is loaded with"
   "``busy``", "out", "logic", "a flop, set when an item is offered or the unit holds bytes, beats, bursts, job ends or records, has a write outstanding, or has an AXI valid or the done pulse high"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table: ``layers``, ``two_cw``, ``mod0``, ``mod1``, ``llr_base0``, ``llr_base1``, ``job_tag``, ``seq``, ``slot``"
   "``cfg_wr_comp_base``", "in", "``addr_t``", "COMP_BASE"
   "``cfg_wr_comp_slot``", "in", "``logic [5:0]``", "records acknowledged since reset, modulo 64"
   "``llr_wr_valid``, ``llr_wr_ready``, ``llr_wr_item``", "in, out, in", "``llr_item_t``", "LLRs of one RE, or a marker"
   "``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``", "master", "", "write channels of the memory port"
   "``wr_cfg_done_valid``, ``wr_cfg_done``", "out", "``done_t``", "one-cycle pulse per acknowledged record, with its context and status"

Every AXI output is a register or a constant, and so are ``llr_wr_ready``
and ``busy``. AWID is 0, AWSIZE 5, AWBURST
INCR, AWCACHE 0b0011, and AWLOCK, AWPROT and AWQOS are zero. BID is not
used. A response is an error when BRESP is SLVERR or DECERR.

Codeword demapping
------------------

The job's context gives the layer count L, TWO_CW and the modulations. Each
RE contributes to each codeword the bytes of its layers in increasing
order, and for each layer bits 0 to Qm − 1 of ``llr[layer]``.

.. csv-table::
   :header: "TWO_CW", "layers of codeword 0", "layers of codeword 1", "bytes per RE"

   "0", "0 to L − 1 at MOD0", "none", "L · Qm0 and 0"
   "1", "0 to floor(L/2) − 1 at MOD0", "floor(L/2) to L − 1 at MOD1", "floor(L/2) · Qm0 and (L − floor(L/2)) · Qm1"

Other bytes of ``llr`` are ignored, as are ``subcarrier``, ``symbol`` and
``symbol_first``. The unit places bytes purely by stream order, so it
relies on the input holding exactly each job's REs in order. The items of
different jobs may interleave, but the context changes only after an item
with ``symbol_last`` or after a marker.

Packing and strobes
-------------------

Codeword c of a job writes its byte stream from LLR_BASEc, which must be
32-byte aligned. Byte i of the stream goes to LLR_BASEc + i. The packer of each
codeword holds the current beat of its stream, the fill point (the stream
offset modulo 32 of the next byte) and the mark (the first byte of the beat
not yet written).

Beats are written on three occasions:

.. csv-table::
   :header: "occasion", "beat written", "strobes"

   "the RE fills the beat", "the full beat", "from the mark to byte 31"
   "the item has ``symbol_last`` set", "the current beat, if it holds bytes not yet written", "from the mark to the fill point"
   "a marker arrives", "the current beat, if it holds bytes not yet written", "from the mark to the fill point"

After a flush the mark moves to the fill point. After a full beat the next
beat starts with the mark at byte 0 and the fill point after the bytes
carried over.
So every stream byte is strobed exactly once, the strobes of one write are
contiguous, every write holds bytes of exactly one symbol of one codeword,
and a beat that a symbol ends in part-way is written again later with the
complementary strobes. Bytes outside the stream are never strobed. WDATA of
unstrobed bytes is undefined. A job's last bytes are flushed by its marker,
so an aborted job writes exactly the prefix it received.

Job switches
------------

After a flush, the packer state of a job is the beat address, the fill
point (equal to the mark) and the byte count of each codeword. The job
table holds these for every context, 53 bits per codeword. The packers work
on one context at a time. When the item in the demap register belongs to
another context, the step control spends one step on the switch: it writes
the packers' state into the table row of the old context and loads the row
of the new one. A context that has not yet been loaded since its job
started gets its LLR bases, fill point 0 and byte count 0. A job end clears
the context's row.

The input changes context only after ``symbol_last`` or a marker, which
both flush, so a switch always finds the packers with no unwritten byte and
no open burst. The checker asserts this (``a_switch_clean``). Bytes of the
beat below the loaded mark keep what the previous job left in the byte
buffer. They are not strobed, and WDATA of unstrobed bytes is undefined. A
switch therefore writes no extra beat and no byte twice.

Burst formation
---------------

Each codeword forms bursts from its own beats in stream order. A burst is a
run of consecutive beat addresses. It is closed, and queued for issue, when
any of these holds:

* it has 16 beats
* its last beat is the last beat of a 4 KB page
* a symbol end or a marker flushes the codeword

A partial beat written at a flush is the last beat of its burst, and a flush
with no open beats closes nothing.

A burst is issued only after every beat it holds has been written into the
codeword's beat buffer, so the unit never issues an AW whose data it does
not hold. Because a burst ends at every partial beat, the complementary
write of that beat starts a later burst at the same address.

Ordering
--------

The order on the write channels follows these rules, which you can check
from the ports alone.

.. csv-table::
   :header: "rule", "statement"

   "stream order", "the writes of one codeword stream are issued in stream order"
   "codewords of one job", "bursts of the two codewords of a job interleave, and when both have a burst ready they alternate"
   "jobs interleave at symbol ends", "in each codeword's burst order, the bursts of one symbol of one job are contiguous, and a job's bursts follow the order of its items"
   "record after responses", "a job's record AW is issued only after the B responses of every write issued before its job end reached the issue stage, which include all of that job's LLR writes"
   "later jobs do not wait", "LLR bursts of later jobs can be issued while a record waits for responses, so a record can follow LLR writes of later jobs"
   "record order", "records are issued in job order (by sequence number), whatever order the job ends arrive in, and the oldest waiting record is issued before any further LLR burst once its responses are in"
   "data after address", "W beats follow the AW order, and the first W beat of a burst is presented no earlier than the cycle after its AWVALID rises, without waiting for AWREADY"
   "outstanding writes", "at most 16 writes have their AW issued and their B response not yet received"
   "done", "``wr_cfg_done_valid`` pulses in the cycle after the record's B handshake, once per job, in job order"

Completion records
------------------

A record is one full-strobe beat in the layout of the interface
specification. Its fields come from the job's marker, the responses of its
LLR writes and the context table.

.. csv-table::
   :header: "field", "value"

   "TAG, sequence number, ring slot", "``job_tag``, ``seq`` and ``slot`` of the context"
   "STATUS", "ABORTED if the marker says ABORTED, else INVALID if it says INVALID, else WRITE_ERROR if any LLR write of the job had an error response, else READ_ERROR if the marker says READ_ERROR, else OK"
   "FIELD", "the marker's field code when its status is INVALID, else zero"
   "byte counts", "bytes of each codeword stream received for the job, all of them written (zero for codeword 1 of a one-codeword job)"
   "FLAGS", "[8] marker status READ_ERROR, [9] an LLR write of the job had an error response, [10] marker status ABORTED"

A job end passed to the issue stage waits in the record slot of its
context, together with the count of writes issued so far. The next record
is the one of the context whose sequence number (``cfg_all_job[ctx].seq``)
equals the number of records issued since reset, modulo 128. The match is
registered, so consecutive records are at least two cycles apart. A job
that ends before an older job waits in its slot until that job's record
has been issued.

An INVALID job has no LLR items, so it writes only its record. The record
goes to cfg_wr_comp_base + 32 · ((cfg_wr_comp_slot + n) mod 64), where n is
the number of records issued whose done pulse has not yet been given. This
equals the job's sequence number modulo 64 as long as ``aly_cfg`` advances
``cfg_wr_comp_slot`` on the clock edge that samples ``wr_cfg_done_valid``,
and the bound checker asserts it. An error response to the record itself is
not reported, and ``wr_cfg_done.status`` is the record's STATUS.

Rates and buffers
-----------------

The unit takes one item per cycle, and the input skid buffer adds one
cycle of latency. An item with ``symbol_last`` takes one
more cycle for its flush, and a marker takes two (flush, then job end). An
item of another context than the packers' takes one more cycle for the
switch.
The write channels carry one beat per cycle, so a four-layer 256-QAM job (32
bytes per RE) runs at one RE per cycle with either one or two codewords,
given enough outstanding writes to cover the response latency.

.. csv-table::
   :header: "buffer", "size", "holds"

   "beat buffer, per codeword", "32 beats of 266 bits (data and the first and last strobed byte), 1R1W", "written beats until their W transfer, two full bursts"
   "burst FIFO, per codeword", "8", "closed bursts and job-end tokens"
   "job-end FIFO", "4", "marker status and byte counts of finished jobs"
   "job table", "8 contexts × 2 codewords × 53 bits", "beat address, fill point and byte count of every job between its symbols"
   "waiting records", "one per context", "jobs whose record waits for responses or for an older record"
   "record FIFO", "8", "record contents between AW and W"
   "write order and response tags", "16 each", "outstanding writes"

The step control stalls the input while either beat buffer, either burst
FIFO or the job-end FIFO is full. Both codewords reach a job end in the same
step, and a job end is passed to the issue stage only when it heads both
burst FIFOs.

Reset and gating
----------------

Reset empties every buffer, clears every count and drops every outstanding
write, as the memory port's reset does on the other side. ``llr_wr_ready``,
``m_axi_bready`` and ``busy`` are low while ``rst_n`` is low.

``m_axi_bready`` is a flop that rises on the first edge after reset and
then stays high. It is not ANDed with ``gate_open``, because a B response
arrives only while a write is outstanding, which keeps ``busy`` high and
the gate open. The checker asserts that ``m_axi_bvalid`` implies ``busy``.

``llr_wr_ready`` is the ready flop of the input skid buffer. It is loaded
high only while ``gate_open`` is high and either ``llr_wr_valid`` or
``busy`` is high, so the gate stays open through the edge that takes the
item. After an idle spell the ready therefore rises in the cycle after the
first item is offered, and that item waits one extra cycle. ``busy`` is
registered. An offered item sets it, and it falls one cycle after the unit
empties. It stays high while AWVALID or WVALID is high or a write is
outstanding, so the gate cannot close under a handshake.

Assertions
----------

``aly_wr_checker`` is bound to every instance by ``aly_wr_bind``.

.. csv-table::
   :header: "assertion", "rule"

   "``a_aw_stable``, ``a_w_stable``", "AW and W hold their values until accepted"
   "``a_aw_fixed``", "AWID, AWSIZE, AWBURST, AWLOCK, AWCACHE, AWPROT and AWQOS"
   "``a_aw_shape``", "aligned, 1 to 16 beats, no 4 KB crossing"
   "``a_w_after_aw``", "no W beat before its burst's AWVALID has been presented"
   "``a_wlast``", "WLAST on exactly the last beat of each burst"
   "``a_strobe``", "no beat without strobes"
   "``a_outstanding``", "at most 16 writes outstanding"
   "``a_response_busy``", "a B response arrives only while ``busy`` is high"
   "``a_bready_open``", "BREADY is high from the first edge after reset"
   "``a_ready_gated``", "``llr_wr_ready`` is low while ``gate_open`` is low"
   "``a_in_stable``", "a held input item does not change"
   "``a_done_after_b``", "every done pulse follows a B handshake"
   "``a_record_slot``", "the record slot equals the job's sequence number modulo 64"
   "``a_order_room``", "the write order FIFO never overflows"
   "``a_strobe_run``", "the strobes of a beat are contiguous"
   "``a_stream_order``", "each LLR beat starts at the byte where its codeword stream left off, so every byte is written once and in order"
   "``a_stream_entered``", "no LLR beat reaches past the bytes of its stream that have entered"
   "``a_stream_complete``", "a done pulse finds every byte of the job's streams written"
   "``a_switch_point``", "the input context changes only after an item with ``symbol_last`` or a marker"
   "``a_switch_clean``", "a switch finds no unwritten byte and no open burst in either packer"
   "``a_record_order``", "records are issued in sequence order, and a waiting record's context never repeats"
   "``a_record_after_b``", "a record is issued only when no LLR write of its job is waiting for its response"
   "``a_record_last``", "no LLR write of a job is issued after the job's record"

``a_stream_order``, ``a_stream_entered`` and ``a_stream_complete`` restate
for every byte the write order proof of ``dv/formal/wr_order``, described
in the Formal proofs section of ``verification.rst``.

The checker also holds the state lemmas that the unbounded proof of
``dv/formal/wr_stream`` needs, and every simulation that binds the checker
checks them as well. They follow each beat from the packer to the W channel
by a copy, per beat buffer entry, of the beat's context, beat address and
index in its burst.

.. csv-table::
   :header: "assertion", "state it ties together"

   "``a_input_state``", "the input register and the flush step against the last item taken"
   "``a_packer_state``", "fill point, mark and open burst of each packer"
   "``a_job_state``", "the bytes each job has entered, packed and written against the packer, the job table and the job's phase"
   "``a_ring_state``", "every beat buffer entry against the issued, queued or open burst that covers it"
   "``a_order_state``", "the write order FIFO, the fetch position, the staged beat and the W register against the issued bursts"
   "``a_response_state``", "the response tags, the waiting records and their response targets against the outstanding writes"
   "``a_token_state``", "the job ends in both burst FIFOs against the job-end FIFO"
   "``a_stream_state``", "every beat in flight starts where the one before it in its stream ended"

These lemmas are single expressions, because Yosys reads only that form.
``a_job_state`` clears the low five bits of each LLR base before it
compares addresses, because LLR_BASE1 of a one-codeword job and the bases
of an INVALID job need not be aligned. No byte is written to such a
stream, but the packer still loads its beat address. The lemma also
states that a stream which has received bytes has an aligned base, and
that no stream holds more than 1,467,648 bytes, the largest one the
interface allows (14 symbols of 3,276 subcarriers, 4 layers at 256-QAM).
The bound keeps the 21-bit byte counts from wrapping. Note that it is not
2^20, because a legal full-slot job passes 2^20 bytes. The other
assertions of the checker are left out of the proof with ``ALY_FORMAL``.
