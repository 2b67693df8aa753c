aly_rd
======

``aly_rd`` is the AXI4 read master and input stage. It takes started jobs
from ``aly_cfg`` in order, reads each symbol's header, channel block and RE
records over the read channels of ``m_axi``, scales every sample by 1/σ and
delivers two in-order streams: channel columns on ``rd_chan`` and resource
elements on ``rd_re``. The channel stream runs ahead of the RE stream, and
each stream has its own staging buffer, so either can progress while the
other is held.

Structure
---------

.. csv-table::
   :header: "module", "contents"

   "``aly_rd``", "job queue (8 contexts in start order), per-context state (reads outstanding, read error, abort), abort sequencing, ``busy``"
   "``aly_rd_chan_cursor``", "walks jobs, symbols and bursts of the headers and channel blocks"
   "``aly_rd_re_cursor``", "walks jobs, symbols and bursts of the RE records, takes input credit"
   "``aly_rd_fetch``", "burst choice, AR register, 16-entry burst FIFO, R register, the two staging buffers with their space and fill counts"
   "``aly_rd_hdr``", "noise clamp, ``aly_rsqrt`` and the per-symbol shifts"
   "``aly_rd_chan``", "channel output: header reads, column walk, normalizer, output FIFO"
   "``aly_rd_re``", "RE output: parameter FIFO, subcarrier walk, normalizer, output FIFO"
   "``aly_rd_norm``", "sample normalizer, one record per cycle: multiply, scale, then round and saturate into the output FIFO"

.. code-block:: text

     cfg start --> job queue --+--> chan cursor --+
                               |                  +--> AR --> m_axi
                               +--> RE cursor ----+
                                       ^
                      cfg credit ------+

     m_axi R --> R register --+--> chan staging (128 beats) --> aly_rd_chan --> rd_chan
                              |                                   |      ^
                              |                        header     v      | parameters
                              |                                 aly_rd_hdr
                              |                                          | parameters
                              |                                          v
                              +--> RE staging (128 beats) ----> aly_rd_re ----> rd_re

Parameters
----------

.. csv-table::
   :header: "parameter", "large", "small", "meaning"

   "``NUM_LAYERS``", "4", "2", "most layers in a job"
   "``NUM_ANTENNAS``", "8", "4", "receive antennas R; a record is 4R bytes, so a 32-byte beat holds one record (R = 8) or two (R = 4)"

You select the build with these two parameters. Other values of
``NUM_ANTENNAS`` are rejected at elaboration.

Ports
-----

.. csv-table::
   :header: "port", "dir", "type", "meaning"

   "``clk``, ``rst_n``", "in", "logic", "gated clock, synchronized active-low reset"
   "``gate_open``", "in", "logic", "registered open state of the unit's gate, which ``cfg_rd_start_ready`` is ANDed with"
   "``busy``", "out", "logic", "high while a job is held, a burst is outstanding or an item is in the unit"
   "``cfg_all_job``", "in", "``job_t [NUM_CTX-1:0]``", "context table"
   "``cfg_rd_start_valid``, ``cfg_rd_start_ready``, ``cfg_rd_start_ctx``", "in, out, in", "``ctx_t``", "started job, taken in job order"
   "``cfg_rd_credit``", "in", "``logic [19:0]``", "input credit in RE records"
   "``rd_cfg_credit_take_valid``, ``rd_cfg_credit_take_count``", "out", "``logic``, ``logic [5:0]``", "records taken in this cycle"
   "``cfg_rd_abort``", "in", "logic", "abort in progress"
   "``rd_cfg_abort_done``", "out", "logic", "one-cycle pulse when the reader is flushed"
   "``cfg_all_noise_floor_mant``, ``cfg_all_noise_floor_exp``", "in", "16 bits, 8 bits signed", "NOISE_FLOOR"
   "``m_axi_ar*``", "out (``arready`` in)", "AXI4", "``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``, ``arqos``, ``arvalid``, ``arready``"
   "``m_axi_r*``", "in (``rready`` out)", "AXI4", "``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``"
   "``rd_chan_valid``, ``rd_chan_ready``, ``rd_chan_item``", "out, in, out", "``chan_item_t``", "channel stream"
   "``rd_re_valid``, ``rd_re_ready``, ``rd_re_item``", "out, in, out", "``re_item_t``", "RE stream"

The AR outputs come from flops or constants, and ARLEN is held in its flop
as the AXI length (beats − 1). The stream outputs come from the output
FIFOs. ``rd_cfg_credit_take_valid`` and ``rd_cfg_credit_take_count`` are
decoded from the reader's own flops in the cycle a burst is chosen.
Both readies come from one flop that is low during reset and rises on the
first edge after it. ``cfg_rd_start_ready`` is ANDed with ``gate_open``.
``m_axi_rready`` is the flop alone and stays high, because a burst is
issued only when its staging space is reserved. It is not ANDed with
``gate_open``, because the gate closes only while no burst is outstanding,
so no R beat can arrive while it is closed.

Jobs
----

Started jobs enter a queue of up to 8 contexts. A job stays in the queue
until both of its markers have been accepted, and the queue accepts a start
while it holds fewer than 8 jobs. Both cursors and both output sides walk
the queue in order, each at its own pace, so the reads of job n + 1 start as
soon as the cursors have issued the last reads of job n, while the items of
job n are still leaving.

Each job reads, for every symbol s from 0 to SYMBOLS − 1:

.. csv-table::
   :header: "block", "start address", "beats", "read by"

   "header", "RE_BASE + s · RE_STRIDE", "1", "channel cursor"
   "channel block", "CH_BASE + s · CH_STRIDE", "ceil(M / G · L / B)", "channel cursor"
   "RE records", "RE_BASE + s · RE_STRIDE + 32", "M / B", "RE cursor"

M is 12 · PRB, G the channel granularity, L the job's layer count and B the
records per beat (1 in the large build, 2 in the small build). A channel
stride of zero reads the same block for every symbol. An INVALID job is not
read at all.

Bursts
------

Each block is cut into INCR bursts from its start address. A burst's length
in beats is the smallest of:

* the beats left in the block,
* 16,
* the beats up to the next 4 KB boundary,
* for the RE records of a paced job, floor(credit / B).

Bursts use ARID 0, ARSIZE 5 (32 bytes), ARBURST INCR, ARCACHE 0b0011 and zero
ARLOCK, ARPROT and ARQOS. The bursts of one cursor are issued in block
order. A burst is chosen only when the AR register is empty, the burst FIFO
has room (at most 16 bursts are outstanding, counted from the cycle of
choice to the last beat), and the destination staging buffer has free space
for all of its beats, which is reserved at that moment. When both cursors
offer a burst that fits, the channel cursor wins. A cursor offers its next
burst two cycles after its previous one was chosen, so at most one burst is
issued every two cycles.

The interleaving of the two cursors' bursts is set by staging space and is
not otherwise specified, so you should check each cursor's order on its own. Because the channel cursor has priority and stops
only when its buffer is full, the channel block of a symbol is normally read
ahead of its REs. The header of a symbol is always read before its channel
block.

No burst is chosen while ``cfg_rd_abort`` is high. A burst already in the AR
register is held until its handshake, as AXI requires.

Staging
-------

The R beats go into one of two buffers, each 128 beats of 256 bits on
``aly_ram_1r1w`` with one write and one read per cycle. The channel buffer
holds headers and channel blocks, and the RE buffer holds RE records. The
burst FIFO records the destination of every burst, and the read data return
in issue order on the one ID. An error response (SLVERR or DECERR) stores
zeros in place of the beat and marks the job as having a read error.

The sizes follow from rate times latency. The read port carries one beat per
cycle, and up to 16 bursts of 16 beats, 256 beats, can be in flight, which
covers a read round trip of 256 cycles with both streams moving. Each stream
alone can have 128 beats reserved, so a stream that runs alone sustains one
beat per cycle up to a round trip of about 120 cycles (128 beats less the 6
cycles from the R handshake to the output). Splitting the space lets the
channel stream read 128 beats past what the consumers have taken (32 groups
of 4 layers in the large build) while REs still flow, and lets REs flow while
the consumers hold channel columns.

In the small build each output side uses a beat for two consecutive items
and reads the buffer once for them, because the buffer output holds its
value until the next read.

Channel read-ahead
------------------

The channel stream is ahead of the RE stream by as much as the consumers
accept. ``aly_qr`` and ``aly_mmse`` take channel columns while their
group-result FIFOs have space and take an RE only once its group's result is
ready, so the reader never makes the RE stream wait for the channel stream or
the reverse. A stream waits only for its own staged beats, its output space
and, on the RE side, the symbol's normalization parameters, which the
channel side produces when it reads the header.

Input pacing
------------

A paced job reads RE records only as far as ``cfg_rd_credit`` covers them.
When a paced RE burst is chosen, ``rd_cfg_credit_take_valid`` is high for
that cycle and ``rd_cfg_credit_take_count`` is the burst's records (beats
times B, at most 32). ``aly_cfg`` subtracts the count at that clock edge, so
the next burst is formed from the reduced credit. In the small build a beat
is requested only when both of its records have credit. A burst formed from
the credit stays valid until it is chosen, because only the reader lowers
the credit.

The RE cursor walks the jobs in order, so while a paced job waits for
credit no RE record of a later job is read. The header and channel block of a paced symbol are read only after the RE
cursor has chosen the symbol's first burst of records. Jobs without PACED
neither wait for credit nor take it.

Normalization
-------------

Normalization is bit-true to "Input normalization" in ``numerics.rst``.

.. csv-table::
   :header: "stage", "work"

   "header read", "the channel side reads the header beat; bytes 0 to 4 go to ``aly_rd_hdr``"
   "clamp", "noise and floor are compared by leading-one position, then by aligned mantissa; a zero noise mantissa always loses and a zero floor mantissa counts as one; on equal values the header's noise is kept"
   "root", "X = m · 2^p into ``aly_rsqrt`` (5 cycles)"
   "shifts", "s = x − e'/2 − E − 7 for RE_EXP and for CH_EXP"
   "multiply", "every 16-bit component times Y"
   "scale", "shift left by min(s, 17) when s ≥ 0, else add 2^(k−1) with k = min(−s, 34)"
   "round and saturate", "shift right by k, saturate to 18 bits, then into the output FIFO"

The clamped shift amounts give the same results as the unclamped formula,
since any nonzero product shifted left by 17 saturates and any product
shifted right by 34 rounds to zero. The channel side holds the symbol's
parameters while it walks the channel block, and the RE side takes them from
a four-entry FIFO, one entry per symbol, popped after the symbol's last
record. The channel side reads a header only when that FIFO has space and no
other header is being processed. The header costs the channel stream a gap
of 10 cycles at the start of every symbol.

Streams
-------

Within a job, the channel stream carries for every symbol every group g from
0 to M / G − 1, and within it every layer l from 0 to L − 1, then the
marker. The RE stream carries for every symbol every subcarrier k from 0 to
M − 1, then the marker. Each stream holds the job's items in that order and
the jobs in start order.

.. csv-table::
   :header: "field", "channel column", "RE", "marker"

   "``hdr.marker``", "0", "0", "1"
   "``hdr.status``, ``hdr.field``", "OK, 0", "OK, 0", "the job's status and field code (below)"
   "``hdr.ctx``", "job's context", "job's context", "job's context"
   "``hdr.symbol``", "s", "s", "0"
   "``hdr.symbol_first``", "g = 0 and l = 0", "k = 0", "0"
   "``hdr.symbol_last``", "last group and l = L − 1", "k = M − 1", "0"
   "``group``, ``layer``, ``layer_last``", "g, l, l = L − 1", "", "0"
   "``subcarrier``", "", "k", "0"
   "``h``, ``y``", "antenna a of column l of group g, normalized with CH_EXP", "antenna a of subcarrier k, normalized with RE_EXP", "0"

Antennas at or above ``NUM_ANTENNAS`` are zero. In the small build column
c = g · L + l of a channel block sits in beat floor(c / 2), bytes 16 (c mod
2) onwards, and subcarrier k in beat 1 + floor(k / 2) of the RE block.

Markers
-------

Every job sends exactly one marker in each stream, after its last data item.
The status is, in order of precedence:

.. csv-table::
   :header: "status", "when"

   "ABORTED", "the job was aborted (below)"
   "INVALID", "``job_t.invalid`` is set; ``field`` carries ``job_t.field`` and the job has no data items"
   "READ_ERROR", "any beat read for the job (header, channel or RE) had an SLVERR or DECERR response"
   "OK", "otherwise"

A marker of a job that is not aborted leaves only after every read of the
job, in both streams, has returned, so both markers carry the full read
status. An ABORTED marker leaves only once no read burst of its job is
outstanding in either stream. It is offered 5 cycles after the last R beat
of the job when it waits for that beat. Software frees the job's input
buffers on its record, so the block must not read them after that.

Read errors
-----------

An error beat is replaced by zeros and the job runs to its end. A zeroed
header gives RE_EXP and CH_EXP of zero and a zero noise mantissa, which the
floor replaces.

Abort
-----

When ``cfg_rd_abort`` rises, every held job that still has data items to
read from staging in either stream is marked aborted. Jobs started while
``cfg_rd_abort`` is high are aborted at once, except INVALID jobs. While the
abort is in progress:

* no burst is chosen and both cursors drop their remaining work,
* beats of outstanding bursts are accepted and discarded, and the staging
  buffers are emptied once the last burst has returned,
* each stream finishes the items it had already read from staging (at most
  8), then sends the marker of every held job whose marker it has not sent,
  in job order, ABORTED for an aborted job and the normal status otherwise,
* the parameter FIFO and header results are discarded.

A job whose markers were sent before the abort is not affected. A job whose
data items had all been read in both streams keeps its normal status, so a
job that finishes within a few cycles of the abort can end either way. Your
model should therefore accept ABORTED for any job whose marker was not sent
when ``cfg_rd_abort`` rose. An aborted job's stream is a prefix of its normal
items followed by the marker.

Because each stream ends on its own, the chan prefix of an aborted job can
stop inside a channel group, or before a group whose REs are in the re
prefix. This can happen when the chan stream is held at a merge behind a
DFT-spread job or when it stalls with a partial group staged. ``aly_qr`` and
``aly_mmse`` therefore count a group as present once they have accepted its
``layer_last`` column. Both units apply the same rule to an RE whose group is
not present when the job's channel marker has been accepted: the RE is
consumed and nothing is sent for it. Every later RE of the job is dropped in
the same way, because its group is not present either. Both units see the
same two prefixes, so they drop the same REs, whether or not they have work
for the job, and the rot and lin streams stay paired one for one. The job's
LLR streams end at the last RE before the first cut group, and the record's
byte counts give that length.

``rd_cfg_abort_done`` pulses for one cycle once every held job has had both
markers accepted, no burst is outstanding, no start request is pending and
the header pipeline is empty. It is not raised again until
``cfg_rd_abort`` has fallen.

Reset
-----

Reset empties the queue, drops all bursts and staged beats, and returns every
cursor to idle. The AXI reset is shared with the interconnect, so no read
data of an earlier burst arrives after it. ``rd_cfg_credit_take_valid``,
``rd_cfg_abort_done`` and both stream valids are low during reset.

Throughput
----------

.. csv-table::
   :header: "figure", "value"

   "read port, large build", "one beat per cycle while the consumers keep up"
   "stream rate", "one item per cycle per stream; in the small build a stream alone therefore uses half a beat per cycle, and both together one"
   "AR rate", "one burst every two cycles at most"
   "latency, R handshake to item valid", "6 cycles on an idle stream whose symbol parameters are ready"
   "header gap in the channel stream", "10 cycles per symbol"
   "output FIFO per stream", "5 items, filled against a count of items in the 3-stage pipeline, so a consumer that is always ready gets one item per cycle"

Checker
-------

``aly_rd_checker`` is bound to every ``aly_rd`` instance and asserts:

.. csv-table::
   :header: "property", "meaning"

   "AR stable, length, page, alignment, attributes", "a held AR request does not change; ARLEN below 16; no burst crosses 4 KB; fixed attributes"
   "no AR in abort", "no new burst starts during an abort"
   "outstanding", "at most 16 bursts in flight, and read data only with a burst outstanding"
   "``a_rready_high``", "RREADY is high while the gate is open"
   "``a_rbeat_gated``", "an R handshake happens only while the gate is open"
   "staging", "free space plus staged beats never exceed 128 in either buffer"
   "output space", "an item leaving the normalizer always finds room in its output FIFO"
   "start ready", "only while the gate is open"
   "busy", "high while a burst is outstanding or an item is offered"
   "credit", "a take is nonzero and never exceeds ``cfg_rd_credit``"
   "abort done", "a one-cycle pulse inside the abort, with no burst outstanding and no item offered"
   "``a_chan_aborted_drained``, ``a_re_aborted_drained``", "no ABORTED marker is offered while a read burst of its job is outstanding"
   "streams", "an offered item is held until accepted; markers carry no payload; data items carry status OK"
   "start", "a held start request does not change"
   "``a_start_inactive``", "a job is never started on a context that ``aly_rd`` still holds"
   "``a_re_walk_active``", "the RE side walks a job only while a context is active"
