Microarchitecture
=================

The block is a chain of units joined by valid/ready streams. Every item
carries the 3-bit context tag of its job. Up to the merges in front of
``aly_qr`` and ``aly_lin`` every stream is in job order (job, then symbol,
then channel group, then RE). From the merges on, the symbols of different
jobs can interleave, but the items of one job stay in order (see Mixed
traffic). Units look up a job's parameters
by tag in the context table of ``aly_cfg``, which holds a context unchanged
from job start until the job's completion record is acknowledged.

.. code-block:: text

              s_axil                     m_axi AR/R                    m_axi AW/W/B
                |                            |                              ^
            aly_cfg --- start, credit --> aly_rd                            |
             ^  |                          | chan   | re                    |
             |  +-- context table          +--fork--+--fork                 |
             |                             |        |                      |
             |                             |      aly_mmse --> aly_idft    |
             |                             |        |    \        |        |
             |                             |        |     ginv    v        |
             |                             |        |      \-> aly_white   |
             |                             |        |         |    |       |
             |                          [merge]<--chan, re----+    |       |
             |                             |     [merge]<----------+       |
             |                          aly_qr    aly_lin                  |
             |                             v        v                      |
             |                        aly_kb_array (dispatch, engines,     |
             |                                      collect)               |
             |                                   |                         |
             |                                aly_llr ---------------> aly_wr
             +------------------- done (record acknowledged) -------------+

            aly_pm: one clock gate per unit and per engine

Streams
-------

Every stream item starts with ``item_hdr_t``. A data item has ``marker``
clear. The end-of-job marker is an item with ``marker`` set and no payload.
It follows the job's last data item in every stream, and it carries the
job's status so far (OK, INVALID with its field code, READ_ERROR or
ABORTED). Every unit passes each marker on, in order, after the job's last
item, and a unit that holds per-group or per-symbol state for the job drops
that state when the marker arrives. ``symbol_first`` and ``symbol_last``
mark the first and last data items of a symbol in that stream.

.. list-table::
   :header-rows: 1

   * - stream
     - item type
     - from
     - to
     - items
   * - chan
     - ``chan_item_t``
     - aly_rd
     - aly_qr, aly_mmse (fork)
     - one per layer column of each channel group, then the marker
   * - re
     - ``re_item_t``
     - aly_rd
     - aly_qr, aly_mmse (fork)
     - one per RE, then the marker
   * - rot
     - ``rot_item_t``
     - aly_qr
     - aly_kb_array
     - one per RE item, marker included
   * - eq
     - ``eq_item_t``
     - aly_mmse
     - aly_lin (CP-OFDM jobs), aly_idft (DFT-spread jobs)
     - one per RE item, marker included
   * - ginv
     - ``ginv_item_t``
     - aly_mmse
     - aly_white
     - one per channel group of a DFT-spread job, then the marker
   * - time
     - ``idft_item_t``
     - aly_idft
     - aly_white
     - one per time sample, then the marker
   * - white chan
     - ``chan_item_t``
     - aly_white
     - aly_qr (chan merge)
     - one group of L columns per symbol of a K-best job with more than one layer, then the marker
   * - white re
     - ``re_item_t``
     - aly_white
     - aly_qr (re merge)
     - one per time sample, then the marker
   * - white lin
     - ``eq_item_t``
     - aly_white
     - aly_lin (merge)
     - one per time sample, then the marker
   * - lin
     - ``lin_item_t``
     - aly_lin
     - aly_kb_array
     - one per RE item, marker included
   * - list
     - ``list_item_t``
     - aly_kb_array
     - aly_llr
     - one per RE item, marker included
   * - llr
     - ``llr_item_t``
     - aly_llr
     - aly_wr
     - one per RE item, marker included

The rot and lin streams have exactly one item per RE item in every job,
whatever the detector, so the dispatcher joins them one for one. The only
exception is an aborted job whose channel group was cut short: aly_qr and
aly_mmse then both drop the same REs (``units/aly_rd.rst``, Abort). A unit that
has no work for a job (aly_qr for a linear job, aly_mmse and aly_lin for a
K-best job without seed) forwards the header and subcarrier with a zero
payload and does not toggle its datapath.

The chan stream carries every group of every symbol, M/G groups each, also
for a job whose channel stride is zero. The chan stream runs ahead of the re
stream. Consumers accept channel
columns whenever their group-result FIFO has space and accept an RE only
once its group's result is at the head, so aly_rd keeps separate staging
space for the two streams and each can progress while the other is held.

DFT-spread path
---------------

A DFT-spread job reads its REs and channel groups like a CP-OFDM job, and
``aly_mmse`` equalizes every subcarrier with the weights of its group. From
there the job takes its own path, given in ``numerics.rst`` under
"DFT-spread":

1. The forks after ``aly_rd`` send the chan and re items of a DFT-spread
   job, markers included, to ``aly_mmse`` only.
2. ``aly_mmse`` sends the eq items of a DFT-spread job to ``aly_idft`` and
   those of a CP-OFDM job to ``aly_lin``. For every channel group of a
   DFT-spread job it also sends the group inverse G^−1 on the ginv stream.
   A ginv item leaves when the group's first RE is equalized, so the ginv
   stream stays in step with the eq stream, and ``aly_mmse`` takes the first
   RE of a group only when its ginv output has room. The job's marker leaves
   on both outputs.
3. ``aly_idft`` transforms each symbol and drains its time samples to
   ``aly_white``.
4. ``aly_white`` sends one whitened channel group per symbol and the
   whitened samples to ``aly_qr``, and the scaled samples with their bias and
   gain to ``aly_lin`` (``units/aly_white.rst``).
5. From ``aly_qr`` and ``aly_lin`` on, a DFT-spread job is detected as a
   CP-OFDM job whose symbol has one channel group for all M samples. The
   rot and lin streams carry one item per time sample.

The chan and re inputs of ``aly_qr`` and the input of ``aly_lin`` each
have a merge that chooses between the CP-OFDM source and the DFT-spread
source one segment at a time (Mixed traffic below). The forks and merges
run on the ungated clock. They hold only branch flags, segment registers,
entry FIFOs and per-context flags, which load on a handshake, a decision or
a job start.

A job counts as DFT-spread for the forks and merges when its context has
MODE set and is valid. An INVALID job carries no data, so its markers take
the CP-OFDM path in both builds. In the small build (``DFTS_EN`` = 0) the
generate block that holds ``aly_idft``, ``aly_white`` and the merges is
empty, and the forks feed ``aly_qr`` and ``aly_mmse`` with every item.

``aly_mmse`` holds the eq and ginv items of a DFT-spread job until
``aly_pm`` feeds the pair (DFTS_ON). The wake of ``aly_idft`` and
``aly_white`` is taken after this hold, so a quiesce of the pair that is
still draining when a new DFT-spread job starts can end before the reopen.

A ginv item carries the header of its group's channel columns, with
``symbol_first`` on the first group of a symbol and ``symbol_last`` on its
last. The marker follows the job's last group. Because a ginv item leaves
with its group's first RE, ``aly_white`` has the complete sum of a symbol
before ``aly_idft`` can start to drain it, and an abort that cuts the eq
stream short leaves the symbol incomplete in ``aly_idft`` as well.

Mixed traffic
~~~~~~~~~~~~~

LTE-A uplink data is always DFT-spread, so CP-OFDM and DFT-spread jobs in
flight together is the normal case when one block serves NR and LTE-A
carriers. A DFT-spread symbol cannot leave ``aly_idft`` before it is whole,
and it then spends several thousand cycles in ``aly_idft`` and
``aly_white``. The merges in front of ``aly_qr`` and ``aly_lin`` therefore
choose by readiness, not by job order, and a CP-OFDM symbol never waits for
a DFT-spread symbol that is still being transformed or whitened.

A merge switches sources only between segments. A segment is either the
data items of one symbol of one job (a symbol segment, which ends with the
item that has ``symbol_last``) or the marker of one job (a marker segment).
A symbol is never split, so every unit from ``aly_qr`` on sees the job
change only after an item with ``symbol_last`` or after a marker.

.. code-block:: text

   rd_qr_re    --+                          +--> entry FIFO --> chan follower <-- rd_qr_chan, white_qr_chan
                 +--> leader (re merge) ----+
   white_qr_re --+         |                +--> entry FIFO --> lin follower  <-- mmse_lin, white_lin
                           v
                         aly_qr

The re merge in front of ``aly_qr`` (``aly_mix_lead``) decides. It writes
every decision as an entry (source, context, symbol, marker flag) into two
4-entry FIFOs, one in the chan merge in front of ``aly_qr`` and one in the
merge in front of ``aly_lin`` (both ``aly_mix_follow``). Each follower
passes the items of the entry at the head of its FIFO from the named source
and pops the entry when the segment ends. All three merges therefore give
the same sequence of segments. ``aly_qr`` needs this because it accepts an
RE only when the channel group at the head of its result queue belongs to
the RE's job, and the dispatcher needs it to join rot and lin items one for
one. The re stream leads because it is the only stream with a segment for
every symbol: a DFT-spread job that ``aly_white`` does not whiten (linear or
single-layer) has no channel items on ``white_qr_chan``, only its marker.

Leader
^^^^^^

The leader decides in a cycle in which it is not inside a segment, from the
items at the heads of its two sources, and registers the decision. The
segment's items pass from the next cycle. The rules are:

#. A DFT-spread head can always be chosen.
#. A CP-OFDM head can be chosen only when its job is clear: every
   DFT-spread job started before it has sent its eq marker from
   ``aly_mmse`` to ``aly_idft``.
#. After the last symbol of a job (symbol number NUM_SYMBOLS − 1) or a
   symbol segment that was cut, the next segment is that job's marker from
   the same source. The leader decides nothing else until the marker is at
   the head, and decides it on that cycle. The marker is also taken first
   whenever it is already at the head of the source behind its job's
   symbol.
#. When both heads can be chosen, the leader takes the source that did not
   supply the previous segment.
#. The leader takes the other source than that of the previous segment
   only if the previous segment ended with ``symbol_last`` or a marker, the
   chan follower has finished every entry, and the chan follower holds no
   early channel marker (see Abort below). Otherwise it stays with the
   source of the previous segment.
#. The leader decides only when both entry FIFOs have room.

Rule 2 avoids a deadlock through ``aly_mmse``, which serves both paths in
order. A CP-OFDM item leaves ``aly_mmse`` only behind every older
DFT-spread item, and a DFT-spread item can wait for a bank of ``aly_idft``,
which frees only when ``aly_white`` drains, which in turn needs the merges
to take a DFT-spread segment. A CP-OFDM segment chosen while an older
DFT-spread item is still in ``aly_mmse`` could therefore wait for a
DFT-spread segment that cannot start before it ends. Once the eq markers of
the older DFT-spread jobs have left ``aly_mmse``, no item of the CP-OFDM job
waits for the DFT-spread path. The ginv marker is not waited for, because
``aly_mmse`` keeps ginv items in their own output FIFO, which CP-OFDM items
never use. The leader keeps the clear state per context. When ``aly_rd``
takes a job start, the leader records for that context the DFT-spread
contexts that started before it and whose eq marker has not yet left
``aly_mmse``, reading or not, and it removes each one as its eq marker
leaves. The checker asserts the rule against its own record of start
order. At air rate a CP-OFDM job that starts right after a
DFT-spread job is clear once the DFT-spread job's last RE has been
equalized, which is the latency of ``aly_mmse``.

Rule 3 keeps an older job's completion independent of a later job's input.
Under rule 4 alone, the marker of a DFT-spread job whose last symbol has
just passed would wait for a whole CP-OFDM symbol of a later job, which
lasts until that symbol's last RE has arrived, and the record, COMP_WR and
DONE would wait with it. The leader reads NUM_SYMBOLS of the job's context
to know which symbol is the last. A CP-OFDM job's marker never meets a
later DFT-spread job's symbol, because the RE fork passes the later job's
REs to ``aly_mmse`` only after the leader has taken the marker. It can
meet the symbol of an older DFT-spread job, and rule 3 then takes the
marker first.

The marker can still be on its way when the last symbol ends, and the
leader waits for it rather than handing the turn to the other source.
This wait needs no further decision, only the entries that the followers
already hold. On the CP-OFDM side the RE fork presents the marker once
``aly_mmse`` has taken the job's last RE, and ``aly_rd`` has issued it once
every RE read of the job has returned. On the DFT-spread side ``aly_white``
sends the marker once ``aly_idft`` has drained the symbol and both output
FIFOs of ``aly_white`` have room. The wait is therefore bounded by the
drain of the symbol that has just been decided. The checker of
``aly_mix_lead`` reports the longest wait at the end of a run, which is
one cycle in the large-build top-level tests.

An aborted job whose stream stops at a symbol end (a DFT-spread job always
does, because ``aly_idft`` passes whole symbols only) is not covered by the
wait, because the leader cannot tell that no further symbol follows. Its
marker is taken first if it is already at the head, and otherwise it can
wait for one segment of the other source, which the abort also cuts short.

A follower needs no later decision to finish the entries it holds, so a full
entry FIFO only holds the leader back. Four entries cover the normal lag of
a follower, which is less than one segment.

Followers
^^^^^^^^^

A follower passes the item at the head of the entry's source while the item
belongs to the entry.

.. list-table::
   :header-rows: 1

   * - entry
     - items that belong
     - the entry ends
   * - symbol segment of job j, symbol s
     - data items of job j with symbol s, and on the chan follower also the marker of job j
     - after an item with ``symbol_last`` or a marker, or when a head that does not belong is offered
   * - marker segment of job j
     - every item of job j
     - after the marker of job j

An entry ends at once, without passing an item, when its source has no item
for it. On the chan follower this is a symbol segment of a DFT-spread job
that ``aly_white`` does not whiten, and any entry of a job whose channel
marker the follower has already passed early.

Abort
^^^^^

An abort cuts the streams of a job independently (``units/aly_rd.rst``,
Abort). The chan prefix can stop inside a symbol whose REs continue, and a
re segment can end at its job's marker without ``symbol_last``. ``aly_qr``
drops an RE whose group was cut only when it finds the job's channel marker
at the head of its result queue. The chan follower therefore passes a job's
channel marker inside a symbol segment when the job's channel items stop
there, and notes this per context. Rule 5 then keeps the leader on the same
source until the job's RE marker has passed, and until then that source can
only offer items of the same job. Rules 3 and 5 also keep it there after a
segment that ended without ``symbol_last``. On the DFT-spread side an abort
leaves the channel groups of symbols that ``aly_idft`` dropped in the
channel FIFO of ``aly_white``. The chan follower passes them only with the
job's marker entry, which follows the job's sample marker, and that marker
leaves ``aly_white`` only after its group marker has entered the same FIFO.
The FIFO therefore holds the groups of both solver slots and the marker
(``units/aly_white.rst``). ``aly_qr``, ``aly_lin``, the
dispatcher, ``aly_llr`` and ``aly_wr`` therefore never see another job
between the last item of a cut symbol and the marker of its job.

Wait bounds
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - head offered to the leader
     - bound
   * - DFT-spread
     - at most one CP-OFDM symbol segment starts before its segment, together with its job's marker when that symbol is the job's last
   * - CP-OFDM, job clear
     - at most one DFT-spread symbol segment starts before its segment, together with its job's marker when that symbol is the job's last
   * - marker after its job's last symbol or a cut symbol
     - decided on the cycle it reaches the head of its source, when both entry FIFOs have room

Rule 5 can add the segments of one aborted job to the first two bounds. The
checker of ``aly_mix_lead`` asserts those two bounds outside that case, and
the third in every case, together with the rule that the marker is the
next decision. A segment is
never interrupted, and at air rate a CP-OFDM segment lasts until its last
RE has arrived and passed ``aly_qr``. A ready DFT-spread symbol therefore
waits for at most one CP-OFDM symbol, which is up to the air time of that
symbol (11,893 cycles at 30 kHz) when it was chosen just before. A clear
CP-OFDM symbol waits for at most one DFT-spread symbol to pass ``aly_qr``:
2 cycles per sample for a K-best symbol (2,400 cycles for LTE-A 4 × 1,200)
and one cycle per sample for a linear symbol (3,240 cycles for NR
1 × 3,240). This wait falls before the CP-OFDM symbol's first RE passes the
leader, so at air rate it delays the symbol's last LLR only by the part of
the backlog that ``aly_qr`` and the engines have not worked off when that RE
arrives. ``aly_qr`` sets the CP-OFDM rate, max(2G + 1, 6) cycles per group
(3.0 cycles per RE at G = 2, 2.08 at G = 12).

.. list-table::
   :header-rows: 1

   * - beside a full-band NR CP-OFDM carrier (4 × 3,276, 11,893 cycles per symbol)
     - ``aly_qr`` load per LTE-A symbol time (23,786 cycles)
     - CP-OFDM backlog left at the symbol's last RE
   * - LTE-A 4 × 1,200 at any G, CP-OFDM at G = 2
     - 2 · 9,828 + 2,400 = 22,056 cycles (93 %)
     - at most 2,400 − 2,065 = 335 cycles
   * - LTE-A 4 × 1,200 at any G, CP-OFDM at G = 12
     - 2 · 6,825 + 2,400 = 16,050 cycles (67 %)
     - none
   * - NR 1 × 3,240 linear at any G, CP-OFDM at G = 2
     - 9,828 + 3,240 = 13,068 cycles per NR symbol (110 %)
     - grows by about 1,175 cycles every symbol

``aly_qr`` rotates a DFT-spread symbol with one channel group, so its
DFT-spread load does not depend on that carrier's G. The last case is
beyond the rate of ``aly_qr`` and also beyond the read port (about 1.12
beats per cycle with the NR carrier at G = 12), so target 2 is not met for
it. The table counts ``aly_qr`` alone. ``aly_mmse`` takes one RE item every
two cycles in either mode, so NR 1 × 3,240 beside the full-band carrier
needs 0.275 + 0.272 = 0.548 items per cycle, 110% of its rate, at any G.
LTE-A 4 × 1,200 at G = 12 beside the full-band carrier at G = 2 needs
0.826 + 0.067 = 0.894 beats per cycle of the read port, 99% of the 0.9 it
gives at 10% wait states (0.826 + 0.151 = 0.977 with LTE-A at G = 2 too),
so the backlog that a DFT-spread segment leaves at the reader is never
worked off, whatever the table gives for ``aly_qr`` (design-review finding
R24). These cases are listed in ``known_issues.rst``, as is the DFT-spread
wait of one CP-OFDM symbol, which can take an LTE-A symbol to about
8,800 + 11,893 cycles, past the 20,000 cycles that target 2 gives the
DFT-spread mode alone. Ending a CP-OFDM segment at a channel group would
shorten that wait, but ``aly_qr`` takes channel groups ahead of their REs
into one result queue, so the merges cannot stop between groups without a
result queue per job in ``aly_qr``.

Two carriers on air at the same time meet a further limit in ``aly_rd``,
which reads jobs and takes input credit in job order
(``interface.rst``, Jobs in flight together). The merges let a CP-OFDM job
overtake a DFT-spread job whose input is complete, which is the case that
``dfts_mixed_traffic`` measures.

Each decision takes one cycle. ``aly_qr`` receives the channel groups of a
segment only after the decision, so the first RE of every segment also
waits for the decomposition of its group.

The top-level test ``dfts_mixed_traffic`` runs full-band NR CP-OFDM
symbols (4 layers, 273 PRBs, 256-QAM, K = 8, both engines, G = 2 or 12)
beside a DFT-spread carrier at G = 12 (LTE-A 4 × 1,200 at 64-QAM or NR
1 × 3,240 at 256-QAM), one job per symbol at air rate with 10% memory wait
states. Seeds 4 to 7 queue one DFT-spread symbol and then four CP-OFDM
symbols, and seeds 0 to 3 run the two carriers on air together. Latency is
counted from a symbol's last RE to the write response of its last LLR, and
the figures are in ``verification.rst``, Results. After a DFT-spread symbol
the worst CP-OFDM symbol is the one that the DFT-spread symbol was placed
in front of, and only CP-OFDM at G = 2 after NR 1 × 3,240 (seed 6) misses
the 3,000-cycle bound. Seeds 0 to 3 fail on the limits above, except
seed 1.

Clock gating
------------

Every unit except aly_cfg and aly_pm runs on its own gated clock from
``aly_pm``. Each gated unit has these ports in addition to its streams.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clk``
     - in
     - the unit's gated clock
   * - ``rst_n``
     - in
     - synchronized reset
   * - ``gate_open``
     - in
     - registered open state of the unit's gate, which qualifies every input ready of the unit
   * - ``busy``
     - out
     - the unit holds an item or has an output valid; the gate stays open while it is high

``aly_pm`` opens a unit's gate when an input valid of the unit is high and
closes it after PM_IDLE cycles in which ``busy`` and every input valid were
low. A unit that ``aly_pm`` has stopped feeding (engine 1, or the
DFT-spread pair) is closed as soon as it holds nothing. Because ready is qualified by the registered open state, no handshake
completes on an edge that the unit does not see.

In most units every input ready is ANDed with ``gate_open``. The exceptions
keep their readies in flops:

* ``aly_wr``, ``aly_llr`` and ``aly_lin`` load their input ready flop only
  while ``gate_open`` is high and an input valid or ``busy`` is high, so
  the gate stays open through the edge that takes the item. Their ``busy``
  is registered as well. An offered item sets it, and it falls one cycle
  after the unit empties.
* ``m_axi_bready`` of ``aly_wr`` and ``m_axi_rready`` of ``aly_rd`` are
  flops that are high from the first edge after reset. A response or read
  beat arrives only while a write or burst is outstanding, which keeps the
  unit busy and its gate open.

Because these readies are flops, the first item after an idle spell waits
one extra cycle. The input readies of ``aly_wr`` and ``aly_llr`` and of the
K-best dispatcher's rot input and the collector's order input come from
``aly_skid``, a two-entry skid buffer with a registered ready. ``aly_lin``
and the collector send their output items through one as well.
``aly_skid_checker`` is bound to every instance.

Unit ports
----------

Port names follow the net names in ``aly_top``: source, destination and
meaning. Stream ports come in threes, ``<name>_valid``, ``<name>_ready`` and
``<name>_item``. ``cfg_all_job`` is a ``job_t [NUM_CTX-1:0]`` array indexed
by context tag.

aly_cfg (ungated):

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``s_axil_*``
     - slave
     -
     - register port
   * - ``irq_done``, ``irq_error``
     - out
     - logic
     - interrupts
   * - ``cfg_all_job``
     - out
     - ``job_t [NUM_CTX-1:0]``
     - context table
   * - ``cfg_all_ctx_busy``
     - out
     - ``logic [NUM_CTX-1:0]``
     - context in use
   * - ``cfg_rd_start_valid``, ``_ready``, ``cfg_rd_start_ctx``
     - out, in, out
     - ``ctx_t``
     - a job context has been filled; aly_rd takes it in job order
   * - ``cfg_rd_credit``
     - out
     - ``logic [CREDIT_W-1:0]``
     - current input credit
   * - ``rd_cfg_credit_take_valid``, ``rd_cfg_credit_take_count``
     - in
     - ``logic``, ``logic [5:0]``
     - records taken this cycle; ``cfg_rd_credit`` shows the take from the next cycle
   * - ``cfg_rd_abort``
     - out
     - logic
     - high from the cycle an abort is taken until aly_rd reports it flushed
   * - ``rd_cfg_abort_done``
     - in
     - logic
     - one-cycle pulse: every in-flight context has its marker sent and every read burst has drained
   * - ``cfg_all_noise_floor_mant``, ``_exp``
     - out
     - 16 and 8 bits
     - NOISE_FLOOR
   * - ``cfg_llr_clip``
     - out
     - 7 bits
     - LLR_CLIP
   * - ``wr_cfg_done_valid``, ``wr_cfg_done``
     - in
     - ``done_t``
     - a completion record has been acknowledged; frees the context
   * - ``cfg_wr_comp_base``, ``cfg_wr_comp_slot``
     - out
     - ``addr_t``, 6 bits
     - where the next record goes
   * - ``cfg_pm_engine_mode``, ``cfg_pm_gate_en``, ``cfg_pm_idle``, ``cfg_pm_thresh_low``, ``cfg_pm_thresh_high``
     - out
     -
     - PM_CTRL, PM_IDLE and PM_THRESH fields
   * - ``pm_cfg_gate_open``, ``pm_cfg_engines_active``, ``pm_cfg_quiesce``, ``pm_all_dfts_enable``, ``pm_cfg_load_high``
     - in
     -
     - PM_STATUS fields

aly_rd: ``cfg_all_job``, the start, credit and abort ports above, the noise
floor, the AR and R channels of ``m_axi``, and the streams ``rd_chan``
(``chan_item_t``) and ``rd_re`` (``re_item_t``). Parameters
``NUM_LAYERS`` and ``NUM_ANTENNAS``.

aly_qr: ``cfg_all_job``, inputs ``rd_qr_chan`` and ``rd_qr_re``, output
``qr_disp`` (``rot_item_t``). Parameters ``NUM_LAYERS`` and
``NUM_ANTENNAS``. In the large build both inputs come from the merges.

aly_mmse: ``cfg_all_job``, inputs ``rd_mmse_chan`` and ``rd_mmse_re``,
outputs ``mmse_lin`` and ``mmse_idft`` (``eq_item_t``) and ``mmse_white``
(``ginv_item_t``). Parameters ``NUM_LAYERS``, ``NUM_ANTENNAS`` and
``DFTS_EN``.

aly_lin: ``cfg_all_job``, input ``mmse_lin``, output ``lin_disp``
(``lin_item_t``). Parameter ``NUM_LAYERS``. In the large build the input
comes from the merge.

aly_idft: ``cfg_all_job``, input ``mmse_idft`` (``eq_item_t``), output
``idft_white`` (``idft_item_t``). Parameter ``NUM_LAYERS``.

aly_white: ``cfg_all_job``, inputs ``mmse_white`` (``ginv_item_t``) and
``idft_white``, outputs ``white_qr_chan`` (``chan_item_t``),
``white_qr_re`` (``re_item_t``) and ``white_lin`` (``eq_item_t``).
Parameter ``NUM_LAYERS``.

aly_kb_array: ``cfg_all_job``, inputs ``qr_disp`` and ``lin_disp``, output
``array_llr`` (``list_item_t``), ``pm_array_engine_enable`` (one bit per
engine: the dispatcher feeds only enabled engines), and per engine
``engine_clk``, ``engine_gate_open`` and ``engine_busy``. The dispatcher
and collector run on ``clk``. Parameters ``NUM_LAYERS``, ``NUM_ENGINES`` and
``KBEST_MAX``.

aly_llr: ``cfg_all_job``, ``cfg_llr_clip``, input ``array_llr``, output
``llr_wr`` (``llr_item_t``). Parameter ``NUM_LAYERS``.

aly_wr: ``cfg_all_job``, ``cfg_wr_comp_base``, ``cfg_wr_comp_slot``, input
``llr_wr``, the AW, W and B channels of ``m_axi``, output
``wr_cfg_done_valid`` and ``wr_cfg_done``. Parameter ``NUM_LAYERS``.

aly_pm: ``clk``, ``rst_n``, ``test_en``, the PM fields of aly_cfg,
``cfg_all_job``, ``cfg_all_ctx_busy``, ``cfg_rd_credit``, the observed
``qr_disp`` handshake and header, one wake (input valid) and one busy bit per
gated unit, and per gated unit the gated clock and ``gate_open``;
``pm_array_engine_enable`` and ``pm_all_dfts_enable``.

Shared arithmetic blocks
------------------------

``aly_rsqrt`` and ``aly_recip`` implement the reciprocal square root and
reciprocal of ``numerics.rst``. Each accepts one input per cycle and gives
its result a fixed number of cycles later, with ``out_valid`` following
``in_valid``. Their registers load only on cycles with a valid input in the
stage before.

.. list-table::
   :header-rows: 1

   * - port
     - aly_rsqrt
     - aly_recip
   * - ``clk``, ``rst_n``
     - in
     - in
   * - ``in_valid``
     - in
     - in
   * - ``in_value``
     - in, ``RSQRT_IN_W`` (40) bits unsigned
     - in, ``RECIP_IN_W`` (32) bits unsigned
   * - ``out_valid``
     - out, ``RSQRT_LATENCY`` (5) cycles after ``in_valid``
     - out, ``RECIP_LATENCY`` (4) cycles after ``in_valid``
   * - ``out_mant``
     - out, Y, ``RSQRT_MANT_W`` (17) bits
     - out, Y, ``RECIP_MANT_W`` (18) bits
   * - ``out_exp``
     - out, E, ``ARITH_EXP_W`` (7) bits signed
     - out, E, ``ARITH_EXP_W`` (7) bits signed

Each unit's own section under ``doc/units`` gives its internal structure,
rates, buffer depths (rate times latency) and bit-true arithmetic.
