Interface specification
=======================

Aylsham-LSD reads received resource elements (REs) and channel estimates
from shared memory over an AXI4 master port, detects them, and writes 8-bit
log-likelihood ratios (LLRs) and a completion record per job back to memory.
Software drives it through an AXI4-Lite register space that holds a 64-entry
job ring. This document specifies everything that can be seen at the ports
and registers. The arithmetic that turns inputs into LLRs is specified in
``numerics.rst``.

Builds
------

The block is one module, ``aly_top``, configured by parameters. Two builds
are shipped.

.. list-table::
   :header-rows: 1

   * - parameter
     - large
     - small
     - meaning
   * - ``NUM_LAYERS``
     - 4
     - 2
     - most layers in a job (L max)
   * - ``NUM_ANTENNAS``
     - 8
     - 4
     - receive antennas (R)
   * - ``NUM_ENGINES``
     - 2
     - 1
     - K-best engines
   * - ``KBEST_MAX``
     - 16
     - 8
     - largest list size K
   * - ``PRB_LIMIT``
     - 273
     - 106
     - largest allocation in physical resource blocks
   * - ``DFTS_EN``
     - 1
     - 0
     - DFT-spread jobs supported

The BUILD register reports these values. Bit 12 (DFTS_EN) is set in the
large build, which contains the DFT-spread path (aly_idft and aly_white).
The small build has no such path, so it rejects a DFT-spread job as INVALID
with field code MODE.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - the only clock, 333 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - active-low reset, asserted asynchronously, released through an internal synchronizer
   * - ``test_en``
     - in
     - 1
     - forces every internal clock gate open (scan and gate-level tests); tie low in mission mode
   * - ``irq_done``
     - out
     - 1
     - level interrupt, OR of the enabled DONE and ABORT_DONE status bits
   * - ``irq_error``
     - out
     - 1
     - level interrupt, OR of the enabled ERROR, RING_ERROR and COMP_ERROR status bits
   * - ``s_axil_*``
     - slave
     - 12-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR, R channels with PROT)
   * - ``m_axi_*``
     - master
     - 32-bit address, 256-bit data, 4-bit ID
     - AXI4 memory port (AW, W, B, AR, R channels)

All outputs are driven from flops or from constants, except the s_axil
READY outputs, which are a flop ANDed with the synchronized reset. All AXI signal names
follow the AXI specification with the prefix of their interface, for example
``m_axi_arvalid`` and ``s_axil_wstrb``.

Reset
-----

``rst_n`` is the AXI interface reset (ARESETn) of both the register port and
the memory port. The interconnect must reset its side of both interfaces
together with the block, so no transaction survives a reset on either port.
While ``rst_n`` is low, and until the first rising edge of ``clk`` after the
internal synchronizer releases, every VALID and READY output of both
interfaces except the s_axil READY outputs is low, ``irq_done`` and
``irq_error`` are low, and no transfer is accepted.

The synchronizer releases the internal reset on the second rising edge of
``clk`` after ``rst_n`` rises, and the s_axil READY outputs rise on that
edge. The first AXI4-Lite handshake can complete on the third rising edge
after ``rst_n`` rises. ``m_axi_rready`` and ``m_axi_bready`` are high from
the third rising edge after ``rst_n`` rises. A request presented earlier is
held by the master until the ready output rises, as AXI requires.

Reset returns every register to its reset value, empties the ring (head and
tail zero), invalidates every job context, clears the completion indices and
the input credit, and lowers both interrupts. Memory contents are not
touched. The block has one clock domain, so no part of it can be reset
alone. Abort is the way to stop traffic without a reset.

Register map
------------

Every register is 32 bits wide and word aligned. Address bits [1:0] and
both PROT inputs are ignored. Writes must strobe all four bytes. A write
with any other strobe pattern changes nothing and is answered with SLVERR,
whatever its address. Accesses to unmapped addresses are answered with
SLVERR, and reads of them return zero. A fully strobed write to a read-only
register is answered with OKAY and changes nothing. Bits not listed read as
zero and ignore writes.

With BREADY and RREADY high, BVALID rises on the rising edge after the one
on which a write's handshake completes (the later of AW and W), and RVALID
on the rising edge after the one on which a read's AR handshake completes.
A ring read takes one more edge, because the ring RAM has one cycle of
latency. A ring access takes one more edge again when a descriptor copy
uses its bank in that cycle, so a ring write takes 1 or 2 edges and a ring
read 2 or 3. A register write takes effect on the rising edge on which its
BVALID rises. RDATA comes from a flop, so a read returns the register state
of the cycle before its RVALID rises.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ID
     - RO
     - 0x414C_5944
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [2:0] NUM_LAYERS, [7:4] NUM_ANTENNAS, [9:8] NUM_ENGINES, [12] DFTS_EN, [13] K = 16 supported, [31:16] PRB_LIMIT
   * - 0x008
     - VERSION
     - RO
     - 0x0001_0000
     - [31:16] major, [15:0] minor
   * - 0x010
     - CTRL
     - RW
     - 0
     - [0] ENABLE: jobs start only while set. [1] ABORT: write 1 to start an abort, reads 0
   * - 0x014
     - STATUS
     - RO
     - 0x4
     - [0] BUSY: a job context is in use. [1] ABORTING. [2] RING_EMPTY. [3] RING_FULL. [15:8] context in use, one bit per context
   * - 0x020
     - RING_HEAD
     - RO
     - 0
     - [6:0] next ring entry the block takes
   * - 0x024
     - RING_TAIL
     - RW
     - 0
     - [6:0] doorbell: one past the last entry software has written
   * - 0x028
     - COMP_BASE
     - RW
     - 0
     - [31:5] base address of the completion ring, 32-byte aligned; [4:0] read as zero
   * - 0x02C
     - COMP_WR
     - RO
     - 0
     - [6:0] completion records written and acknowledged, modulo 128
   * - 0x030
     - COMP_RD
     - RW
     - 0
     - [6:0] completion records consumed by software, modulo 128
   * - 0x034
     - INPUT_CREDIT
     - RW
     - 0
     - [19:0] RE records available to paced jobs; a write adds its value, a read returns the current credit
   * - 0x038
     - JOB_SEQ
     - RO
     - 0
     - sequence number that the next job taken from the ring gets
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - [0] DONE, [1] ERROR, [2] ABORT_DONE, [3] RING_ERROR, [4] COMP_ERROR
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x048
     - ERROR_INFO
     - RO
     - 0
     - last record with a status other than OK: [2:0] status, [15:8] field code of an INVALID job, else zero, [21:16] ring slot
   * - 0x050
     - NOISE_FLOOR
     - RW
     - 0x00E2_0001
     - [15:0] mantissa, [23:16] exponent (two's complement); smallest noise variance used (see Noise floor)
   * - 0x054
     - LLR_CLIP
     - RW
     - 0x7F
     - [6:0] LLR magnitude given where no list entry has the other bit value
   * - 0x060
     - PM_CTRL
     - RW
     - 0x12
     - [1:0] ENGINE_MODE (0 load-driven, 1 one engine, 2 all engines; a write of 3 is stored as 2), [4] GATE_EN: clock gates may close
   * - 0x064
     - PM_IDLE
     - RW
     - 16
     - [15:0] idle cycles before a unit's clock gate closes
   * - 0x068
     - PM_THRESH
     - RW
     - 0x0040_0010
     - [15:0] LOW and [31:16] HIGH load thresholds in units of 256 engine cycles (see Power management)
   * - 0x06C
     - PM_STATUS
     - RO
     - build
     - [9:0] clock gate open, one bit per unit, [17:16] ENGINES: engines the dispatcher may feed, [20] QUIESCE: a quiesce or reopen is in progress, [21] DFTS_ON: the DFT-spread path may be fed, [22] LOAD_HIGH: the load rule asks for two engines
   * - 0x800 to 0xFFC
     - RING
     - RW
     - undefined
     - 64 descriptors of 8 words; word w of entry e is at 0x800 + 32 e + 4 w

The unit order of PM_STATUS[9:0] is: aly_rd, aly_mmse, aly_qr, aly_lin,
engine 0, engine 1, aly_llr, aly_wr, aly_idft, aly_white. Bits of units that
the build does not have read as zero. The other PM_STATUS fields are
described under Power management.

The ring is held in RAM, so its reset value is undefined and a ring word must
be written before it is read.

Job ring
--------

The ring holds 64 descriptors. RING_HEAD and RING_TAIL are 7-bit counters
modulo 128, and the entry index is their low six bits. The ring is empty when
head equals tail and full when they differ by 64.

To queue jobs, you write one or more descriptors at the entries from the
tail onward and then write RING_TAIL with the new tail. A tail write is
accepted only if it moves the tail forward by at most the free space, that
is, if (new − head) mod 128 ≤ 64 and (new − head) mod 128 ≥ (old − head) mod
128. Any other tail write changes nothing and sets RING_ERROR.

A job starts when all of the following hold: ENABLE is set, no abort is in
progress, the ring is not empty, a job context is free, and fewer than 64
completion slots are taken (see below). The block then copies the head
descriptor into a context and advances RING_HEAD by one. From that cycle the
entry belongs to software again. At most one job starts every 8 cycles, and
at most 8 jobs are in flight.

Each job taken from the ring gets the sequence number in JOB_SEQ, which then
increments. Sequence numbers start at zero after reset and wrap at 2^32.

Descriptor
----------

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - description
   * - 0
     - [0]
     - MODE
     - 0 CP-OFDM, 1 DFT-spread
   * - 0
     - [1]
     - LINEAR
     - 1 detects with the linear MMSE demapper instead of K-best
   * - 0
     - [2]
     - SEED
     - 1 seeds the linear decision into the K-best list
   * - 0
     - [3]
     - TWO_CW
     - 1 two codewords (needs two or more layers)
   * - 0
     - [4]
     - PACED
     - 1 RE reads wait for input credit
   * - 0
     - [10:8]
     - LAYERS
     - layers, 1 to NUM_LAYERS
   * - 0
     - [13:12]
     - KBEST
     - 0 K = 4, 1 K = 8, 2 K = 16
   * - 0
     - [15:14]
     - GRAN
     - subcarriers per channel matrix: 0 two, 1 four, 2 six, 3 twelve
   * - 0
     - [17:16]
     - MOD0
     - modulation of codeword 0: 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   * - 0
     - [19:18]
     - MOD1
     - modulation of codeword 1, same encoding
   * - 0
     - [31:24]
     - LLR_SCALE
     - unsigned, 4 fraction bits (0x10 is 1.0)
   * - 1
     - [8:0]
     - PRB
     - allocation in resource blocks, 1 to PRB_LIMIT; M = 12 PRB subcarriers
   * - 1
     - [15:12]
     - SYMBOLS
     - OFDM symbols in the job, 1 to 14
   * - 1
     - [31:16]
     - TAG
     - software tag, copied to the completion record
   * - 2
     - [31:0]
     - RE_BASE
     - address of symbol 0's RE block
   * - 3
     - [31:0]
     - RE_STRIDE
     - bytes from one symbol's RE block to the next
   * - 4
     - [31:0]
     - CH_BASE
     - address of symbol 0's channel block
   * - 5
     - [31:0]
     - CH_STRIDE
     - bytes from one symbol's channel block to the next; zero reuses one block
   * - 6
     - [31:0]
     - LLR_BASE0
     - address of codeword 0's LLR stream
   * - 7
     - [31:0]
     - LLR_BASE1
     - address of codeword 1's LLR stream

Bits not listed are reserved and must be zero. A job with LINEAR set, or
with one layer, is detected by the linear demapper, and KBEST and SEED are
then ignored. MOD1 and LLR_BASE1 are ignored when TWO_CW is clear.

Descriptor validation
~~~~~~~~~~~~~~~~~~~~~

Every descriptor is checked when it is copied. A job that fails a check is
not run. It still takes a context and a completion slot, and it completes in
job order with status INVALID and the lowest failing field code.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - the check fails when
   * - 1
     - MODE
     - MODE is DFT-spread and DFTS_EN is 0
   * - 2
     - LAYERS
     - LAYERS is 0 or above NUM_LAYERS
   * - 3
     - KBEST
     - KBEST is 3, or selects a K above KBEST_MAX, on a job detected by K-best
   * - 4
     - CODEWORDS
     - TWO_CW is set with fewer than two layers
   * - 5
     - PRB
     - PRB is 0 or above PRB_LIMIT
   * - 6
     - SYMBOLS
     - SYMBOLS is 0 or above 14
   * - 7
     - DFTS_SIZE
     - DFT-spread with M above 3,240 or not of the form 12 · 2^a · 3^b · 5^c
   * - 8
     - DFTS_LOAD
     - DFT-spread with LAYERS · M above 4,800
   * - 9
     - ALIGN
     - RE_BASE, RE_STRIDE, CH_BASE, CH_STRIDE, LLR_BASE0 or (with TWO_CW) LLR_BASE1 not a multiple of 32
   * - 10
     - RESERVED
     - a reserved bit is set

Memory formats
--------------

All multi-byte values are little-endian. Sample values are two's
complement. Every block starts on a 32-byte boundary. Addresses are
computed modulo 2^32, so RE_BASE + s · RE_STRIDE, CH_BASE + s · CH_STRIDE,
COMP_BASE + 32 · (n mod 64) and every address inside a block or an LLR
stream wrap from 0xFFFF_FFE0 to 0.

Symbol header and RE block
~~~~~~~~~~~~~~~~~~~~~~~~~~

Symbol s of a job has its RE block at RE_BASE + s · RE_STRIDE. The block
starts with a 32-byte header, followed by M records, one per subcarrier k,
at header + 32 + k · 4R bytes (32 bytes per record in the large build and
16 bytes in the small build, where two records share a beat).

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - description
   * - 0
     - RE_EXP
     - signed exponent of the RE samples
   * - 1
     - CH_EXP
     - signed exponent of the channel samples of this symbol
   * - 3:2
     - NOISE_MANT
     - unsigned mantissa of the noise variance
   * - 4
     - NOISE_EXP
     - signed exponent of the noise variance
   * - 31:5
     - reserved
     - ignored

A record holds antenna a at bytes 4a to 4a + 3, with I in the lower and Q in
the upper 16 bits. The received sample of antenna a is
(I + jQ) · 2^RE_EXP, a channel coefficient is (I + jQ) · 2^CH_EXP, and the
noise variance per receive antenna is NOISE_MANT · 2^NOISE_EXP, all in the
same power units.

Channel block
~~~~~~~~~~~~~

Symbol s has its channel block at CH_BASE + s · CH_STRIDE. It holds M / G
groups. Group g covers subcarriers gG to gG + G − 1 and starts at byte
g · L · 4R. It holds the job's L layer columns in layer order, each with R
antennas in the record layout above, so column l, antenna a of group g is at
byte g · L · 4R + l · 4R + 4a.

LLR streams
~~~~~~~~~~~

Each codeword's LLRs form one contiguous byte stream from LLR_BASEc. The
order is symbol, then subcarrier, then the codeword's layers in increasing
order, then bit b0 to b(Qm−1) of each layer, in the bit order of the QAM
mapping of 3GPP TS 38.211 Section 5.1. Each byte is a two's complement LLR
in [−127, 127], positive where the bit is more likely to be 0.

With one codeword, every layer belongs to it. With two codewords the layers
split as in 3GPP TS 36.211 Section 6.3.3.2: codeword 0 takes the first
floor(L/2) layers and codeword 1 the rest, each at its own modulation.

A codeword's stream holds SYMBOLS · M · L_c · Qm_c bytes, where L_c and
Qm_c are its layer count and bits per symbol.

Every LLR byte is written exactly once, in stream order, by strobed bursts.
The block writes the bytes it holds at the end of every symbol, so a beat
that a symbol ends in part-way is written twice: first with the strobes of
the bytes of that symbol, later with the strobes of the bytes that follow.
Bytes outside the stream are never strobed. Writes of other jobs can come
between the two, as described under Jobs in flight together.

Completion records
~~~~~~~~~~~~~~~~~~

Each job taken from the ring writes exactly one 32-byte record, in job
order, at COMP_BASE + 32 · (n mod 64), where n is the number of records
written since reset, which is also the job's sequence number. COMP_BASE is
read when the record's write is issued, so a COMP_BASE write while jobs are
in flight moves every record issued after the write takes effect.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [15:0]
     - TAG from the descriptor
   * - 0
     - [18:16]
     - STATUS: 0 OK, 1 INVALID, 2 READ_ERROR, 3 WRITE_ERROR, 4 ABORTED
   * - 0
     - [31:24]
     - FIELD: field code of an INVALID job, else zero
   * - 1
     - [31:0]
     - sequence number
   * - 2
     - [31:0]
     - LLR bytes written for codeword 0
   * - 3
     - [31:0]
     - LLR bytes written for codeword 1, zero when TWO_CW is clear
   * - 4
     - [5:0]
     - ring slot the descriptor was taken from
   * - 4
     - [10:8]
     - FLAGS: [8] a read response was an error, [9] a write response was an error, [10] aborted
   * - 5 to 7
     - all
     - zero

An INVALID job writes no LLR bytes, so both of its byte counts are zero.
When several conditions hold, STATUS reports the most severe, in the order
ABORTED, INVALID, WRITE_ERROR, READ_ERROR, and FLAGS reports all of them,
except that an aborted job does not report a read error in FLAGS[8].

A record is written only after the B responses of all the job's LLR writes,
and COMP_WR advances and DONE is set only after the record's own B response.
When you have read records, write COMP_RD with the count consumed. A COMP_RD
write is accepted only if it does not move the index backward or past
COMP_WR, that is, if (new − old) mod 128 ≤ (COMP_WR − old) mod 128, where
old is the current COMP_RD. A write of the current value is accepted and
changes nothing. Any other write changes nothing and sets COMP_ERROR.

A job starts, or is rejected as INVALID, only while (JOB_SEQ − COMP_RD) mod
128 is below 64. That count includes jobs started whose records are not yet
written, so a record is never written over one that software has not
consumed.

Input pacing
------------

A job with PACED set reads its RE records only as far as input credit
allows. INPUT_CREDIT counts RE records that the channel estimator, or
software on its behalf, has made available. A write adds its value to the
credit, saturating at 2^20 − 1. The block takes one credit for every RE
record of a paced job that it requests, in job order, and never requests a
record of a paced job without credit. In the small build a beat that holds
two records is requested only when both have credit.

A paced job's symbol header and channel block are read once the first record
of that symbol has credit, so you must write them before crediting the
symbol's first record. Jobs without PACED neither wait for nor take credit.
Credit is cleared when an abort completes. An INPUT_CREDIT write in that
same cycle sets the credit to the written value.

Jobs are read in ring order. The RE records of a job are requested only
after every RE record of every older job has been requested, whatever the
modes of the jobs. A paced job that waits for input credit therefore holds
the RE reads of every later job, paced or not, until its own records have
credit. Only the headers and channel blocks of later jobs without PACED can
be read meanwhile. You should queue jobs in the order in which their last
RE record will arrive and credit records as they arrive, so that no job
waits behind a job whose input is not yet on air.

Noise floor
-----------

NOISE_FLOOR holds a noise variance of mantissa · 2^exponent, in the power
units of the symbol headers. For every symbol the block uses the larger of
the header's noise variance and the floor, so a zero or tiny variance in a
header is replaced by the floor (``numerics.rst``, Input normalization,
gives the exact rule). The comparison is made once per symbol, when the
symbol's header is processed. A NOISE_FLOOR write applies to the symbols
whose headers are processed after the write takes effect, and every symbol
uses one floor value throughout.

Samples are scaled by 1/σ into an 18-bit format with 9 fraction bits, so a
normalized sample saturates at 256 times the noise standard deviation. At
high SNR the sum of several layers then clips and detection degrades. Set
NOISE_FLOOR to about 10^−3 of the mean received power per antenna, which
caps the SNR that the detector sees at 30 dB.

Completion and interrupts
-------------------------

IRQ_STATUS bits are set by the events below and cleared by writing one to
them. If an event sets a bit in the same cycle as a write clears it, the bit
stays set. ``irq_done`` is high while (DONE or ABORT_DONE) is set and
enabled, and ``irq_error`` while (ERROR, RING_ERROR or COMP_ERROR) is set and
enabled. Enabling a bit that is already set raises its interrupt.

.. list-table::
   :header-rows: 1

   * - bit
     - set when
   * - DONE
     - a completion record is acknowledged, whatever its status
   * - ERROR
     - a completion record with status other than OK is acknowledged; ERROR_INFO is updated in the same cycle
   * - ABORT_DONE
     - an abort completes
   * - RING_ERROR
     - a RING_TAIL write is refused
   * - COMP_ERROR
     - a COMP_RD write is refused

Errors
------

A read response of SLVERR or DECERR replaces the beat with zeros. The job
runs to its end, every LLR byte is written, and the job completes with
READ_ERROR. A zeroed header gives a zero noise variance, which the noise
floor then replaces.

A write response of SLVERR or DECERR to an LLR write makes the job complete
with WRITE_ERROR. The block does not retry. An error response to a
completion record's own write is not reported.

Abort
-----

Writing CTRL.ABORT while no abort is in progress starts one. ABORTING is
set, no job starts, and the jobs still queued in the ring are dropped by
setting RING_HEAD to RING_TAIL. Dropped jobs get no sequence number and no
record. The block stops fetching. A job whose input data had all been
passed on by the reader when the abort was taken completes normally. An
INVALID job reads no input, so it always completes as INVALID, with its
field code. Every other job in flight completes
with ABORTED once its outstanding reads and writes have finished, and its LLR
streams hold a prefix of what a normal run writes; the record's byte counts
give the prefix length. When every context is free, the input credit is
cleared, ABORTING clears and ABORT_DONE is set.

Descriptors written and RING_TAIL advanced while the abort is in progress
are kept, and their jobs start once ABORTING has cleared, provided ENABLE is
set. An ABORT write during an abort is ignored.

Jobs in flight together
-----------------------

The block reads jobs in job order, but it detects CP-OFDM and DFT-spread
jobs side by side. A DFT-spread symbol is transformed and whitened for
several thousand cycles after its last RE arrives, and CP-OFDM symbols that
arrive meanwhile are detected and written first. The symbols of one job are
still detected and written in order, and the block moves from one job to
another only at the end of a symbol or of a job. Only jobs of different
modes interleave. CP-OFDM jobs keep job order among themselves, and so do
DFT-spread jobs. The table gives what you see when jobs overlap.

.. list-table::
   :header-rows: 1

   * - item
     - order
   * - RE reads and input credit
     - job order, as for jobs one after another; credit is taken when a record is requested, whatever the detection order
   * - header and channel reads
     - job order, except that a later job without PACED can be read while an older paced job waits for credit (below); they can run ahead of the RE reads into later jobs
   * - JOB_SEQ and the sequence number of a job
     - given when the job starts, in ring order
   * - LLR writes of one codeword stream
     - stream order
   * - LLR writes of different jobs
     - can interleave; taking only the codeword 0 writes of all jobs, or only the codeword 1 writes, the writes that carry one symbol of one job are contiguous
   * - completion records, COMP_WR, DONE, ERROR and ERROR_INFO
     - job order

A job whose last LLR write is acknowledged before an older job's record has
been issued holds its own record until that record is issued, so records
never leave job order. The records, COMP_WR, the slot reservation by
(JOB_SEQ − COMP_RD) and the interrupts therefore behave exactly as with
jobs that run one after another. Once a job's last LLR write has been
acknowledged and every older job's record has been issued, the job's
record AW is raised within 64 cycles. The LLR writes themselves can wait
for a later job's input, as described below.

RE reads and input credit stay in job order, so a job's RE records are read
only after every older job's records have been requested. Header and
channel reads run ahead of the RE reads and can reach later jobs: the header
and channel block of a job without PACED can be read while an older paced
job waits for credit. A paced job's header and channel still wait for the
credit of its symbol's first record (see Input pacing). A CP-OFDM job overtakes a
DFT-spread job in detection once the DFT-spread job's input is complete,
which is the case when you queue one job per symbol in the order the
symbols end and credit each job's records as they arrive. Two carriers
whose symbols overlap in time then still wait for each other at the reader:
the records of a symbol that ends later cannot be credited before every
record of the job queued ahead of it. ``known_issues.rst`` lists this limit.

A ready DFT-spread symbol waits at the merges while a CP-OFDM symbol that
was chosen before it passes. The wait lasts until the CP-OFDM symbol's last
RE has been credited, read and passed ``aly_qr``, however late that is, so
an earlier job's LLRs can wait for a later job's input. For example, a
DFT-spread job of 10 PRB whose input is complete, followed by a paced
CP-OFDM job of 20 PRB and one symbol that is credited for 120 of its 240
records (both jobs 2 layers, K = 8), writes none of its LLRs until the
other 120 records are credited. You must never hold back a later job's
credit until an earlier job completes.

An abort with two jobs interleaved acts on each of them as described under
Abort. Each job completes ABORTED, or normally if all of its input had been
passed on when the abort was taken, its LLR streams hold a prefix of a
normal run, and the records come in job order. The block does not move to
the other job inside a cut symbol, so the writes of each job are split
between jobs only at symbol ends, as in a run without abort.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - AXI4-Lite read and write of the same register accepted in one cycle
     - the read returns the value before the write
   * - RING_TAIL write in the cycle the abort is taken
     - the register port serializes writes, so they cannot meet; a tail write accepted before the ABORT write is dropped with the queue, one accepted after it is kept
   * - ring write to an entry between head and tail
     - the job uses the RAM contents when it is copied, which can mix old and new words; software must not write an entry it has handed over
   * - IRQ_STATUS write-one-to-clear in the cycle the bit is set again
     - the bit stays set
   * - INPUT_CREDIT write in the cycle credit is taken
     - both take effect
   * - COMP_RD write in the cycle a job start is checked
     - the start check uses the value before the write
   * - LLR writes of a CP-OFDM job and a DFT-spread job in flight together
     - they interleave at symbol ends (see Jobs in flight together)
   * - last LLR write response of a job before the record of an older job
     - the job's record is issued after the older job's record
   * - completion of the last in-flight job in the cycle ABORT is written
     - the abort is taken and completes with no ABORTED record

AXI4 memory port
----------------

Reads use ARID 0 and writes AWID 0. Every burst is INCR with 32-byte beats
(AxSIZE 5), 1 to 16 beats, and never crosses a 4 KB boundary. AxLOCK,
AxPROT and AxQOS are zero and AxCACHE is 0b0011. At most 16 read bursts and
16 write bursts are outstanding. RREADY and BREADY are driven from flops
and stay high from the edge given under Reset.
A read burst is issued only when staging space for all its beats is
reserved. A write burst is issued only when all its data is held. Its first
W beat is presented no earlier than the cycle after its AWVALID rises,
without waiting for AWREADY, so a slave that waits for WVALID before raising
AWREADY is served. Every address is a multiple of 32.

Within a job, each read stream follows symbol order: headers, channel
blocks and RE records are each read symbol by symbol. A symbol's header is
read before its channel block. The streams are not ordered against each
other, so the next symbol's header and channel block can be read before the
current symbol's RE records, and RE records may be read before their
symbol's header. Channel reads take priority over RE reads when both have
staging space. Reads of the next job can start while earlier jobs are
still being detected. The LLR writes of each codeword stream are issued in
stream order, and the writes of different jobs can interleave at symbol
ends (see Jobs in flight together). Completion records are issued in job
order. All writes use the one write ID, so they complete in the order
issued. A record is issued after the B responses of its job's LLR writes,
so LLR writes of other jobs can be issued before it.

Power management
----------------

Every unit named in PM_STATUS[9:0] runs on its own gated clock. A gate
opens when work arrives for its unit and closes after PM_IDLE cycles in
which the unit held nothing, provided GATE_EN is set. A PM_IDLE of 0
behaves as 1. PM_STATUS[9:0] shows the registered open state of every
gate. With GATE_EN clear every gate of a unit that may be fed stays open.

Engine count
~~~~~~~~~~~~

ENGINE_MODE sets how many K-best engines the dispatcher may feed. Engine 0
is always fed. In the small build, which has one engine, every mode feeds
engine 0 only and LOAD_HIGH still follows the rule below.

.. list-table::
   :header-rows: 1

   * - ENGINE_MODE
     - engines fed (large build)
   * - 0 (load-driven)
     - two while LOAD_HIGH is set, else one
   * - 1 (one engine)
     - one
   * - 2 (all engines)
     - two

The load is the engine work waiting, counted in engine cycles. A K-best
vector costs K/2 engine cycles, which is the time an engine takes for it at
every layer count and modulation. The load is the sum of two terms:

* for every job held in a context without PACED, whose descriptor passed
  validation and which is detected by K-best (LINEAR clear and two or more
  layers), 12 · PRB · SYMBOLS · K/2 when the job starts, less K/2 for each
  of its REs passed to an engine, and nothing from the edge on which
  COMP_WR advances past its record (the record is acknowledged);
* 4 · INPUT_CREDIT, that is, every credited RE at the cost of a K = 8
  vector. Credit is not tied to a job, so paced jobs count through it
  whether they use K-best or not, and credit counts even while no paced job
  is queued.

Descriptors still in the ring do not count, because their fields are read
only when their job starts. An aborted job stops counting on the edge on
which COMP_WR advances past its record.

LOAD_HIGH is updated on every cycle, in every mode, from the load of the
cycle before:

.. list-table::
   :header-rows: 1

   * - load
     - LOAD_HIGH
   * - above 256 · HIGH
     - set
   * - below 256 · LOW
     - clear
   * - otherwise
     - unchanged

LOAD_HIGH is clear after reset. It reflects a job start on the 7th rising
edge after RING_HEAD advances past the job, an RE on the 5th edge after the
K-best array takes it, and an INPUT_CREDIT change on the 2nd edge after the
change. With the reset values
(LOW 16, HIGH 64) a second engine is added when more than 16,384 engine
cycles are waiting, for example more than 4,096 REs at K = 8, and removed
when fewer than 4,096 are waiting. If LOW is above HIGH, a load between
them sets LOAD_HIGH.

Quiesce
~~~~~~~

The engine count and the DFT-spread path never change under work. Removing
an engine is a quiesce:

#. the dispatcher stops giving the engine vectors, and ENGINES drops at
   once;
#. the engine passes on the vectors it already holds;
#. on the edge that ends the first cycle in which it holds nothing, its
   gate closes (if GATE_EN is set) and the quiesce ends.

Adding an engine is a reopen: its gate opens, and on the edge after the
gate's registered open state is high the dispatcher may feed it again and
ENGINES rises. QUIESCE is high while a quiesce or reopen is in progress
and falls on the edge that ends it. It rises on the first edge after a PM_CTRL
write that changes the engine count takes effect, or after LOAD_HIGH changes
in mode 0.
A change requested while a quiesce or reopen is in progress waits for it to
end.

The quiesce bound counts the cycles of a quiesce or reopen in which the
unit holds nothing. There are at most 2 of them, so a reopen takes at most
2 cycles and a quiesce ends at most 1 cycle after the drain. The drain
itself lasts as long as the unit's output takes the work it holds. For an
engine this is its last vector's latency (see the K-best engine array
unit), plus any time the list output of the block is held back by the
memory write port.

The DFT-spread path (aly_idft and aly_white) is handled the same way, as one
pair. It is fed (DFTS_ON set) while any context holds a valid DFT-spread job,
and it is quiesced on the edge on which COMP_WR advances past the last
such record. DFT-spread
items of a job wait for DFTS_ON. In builds without DFT-spread, DFTS_ON reads
zero and the pair has no gates.

Operand isolation
~~~~~~~~~~~~~~~~~

Between jobs and during a job, datapath registers load only when they take
new data. The operand registers of layers at or above a job's LAYERS, of
antennas at or above NUM_ANTENNAS and of tree levels at or above
2 · LAYERS never load while that job's data passes, so they do not toggle.
The measured enable activity of the K-best engines, aly_qr and aly_idft is
reported by the top-level tests (see the power manager unit for how it is
counted).

Sustained load
--------------

The table below gives, for each load, whether the block keeps up with air
rate and the reason. Each unit has its own rate: ``aly_qr`` takes one
channel group every max(2G + 1, 6) cycles (3.0 cycles per RE at G = 2, 2.08 at G = 12),
``aly_mmse`` one RE item every two cycles in either mode and one channel
group every 6 cycles (3 cycles per RE at G = 2), a K-best engine
one vector every K/2 cycles, and the read port gives 0.9 beats per cycle
at 10% wait states. A CP-OFDM carrier of 273 PRB at G = 2 needs 0.826
beats per cycle, so the memory must hold its wait states below about 17%.

.. csv-table::
   :header: "traffic", "served", "reason"

   "CP-OFDM alone, up to 273 PRB, 4 layers, 256-QAM, K = 8 on one engine, 20% wait states", "yes, a full slot in under 166,500 cycles", "the engine takes 4 cycles per RE, 157,248 cycles for 12 symbols of 273 PRB"
   "CP-OFDM alone at air rate, both engines, K = 8, 10% wait states", "yes", "at G = 2 ``aly_qr`` needs 9,828 of the 11,893 cycles of a symbol and the read port 0.826 of its 0.9 beats per cycle"
   "DFT-spread alone at air rate, LTE-A 4 × 1,200 or NR 1 × 3,240", "yes", "an ``aly_idft`` bank is free again within two symbol periods (``units/aly_idft.rst``)"
   "one DFT-spread symbol, then full-band CP-OFDM symbols that start after it ends", "yes, except CP-OFDM at G = 2 after NR 1 × 3,240 (measured with the NR symbol at G = 2 and at G = 12)", "``aly_qr`` needs 3 cycles per RE at G = 2 and the DFT-spread items pass first"
   "full-band NR CP-OFDM at G = 2 and LTE-A 4 × 1,200 DFT-spread at G = 12 on air together", "no", "reads in job order, and 0.894 beats per cycle, 99% of the read port (0.977 with the LTE-A carrier at G = 2 too)"
   "full-band NR CP-OFDM and LTE-A 4 × 1,200 DFT-spread on air together, both at G = 12", "yes, in the measured run", "reads stay in job order, but at G = 12 ``aly_qr`` needs 2.08 cycles per RE and leaves room for the DFT-spread items"
   "full-band NR CP-OFDM and NR 1 × 3,240 DFT-spread on air together", "no, the backlog grows every symbol", "110% of ``aly_mmse`` at any G, and with CP-OFDM at G = 2 also 110% of ``aly_qr`` and, with NR at G = 12, 1.12 beats per cycle of the read port"

The measured latencies are given in ``README.rst``, Measured results.

When two carriers are on air together, a symbol that ends later cannot be
credited before every record of the job queued ahead of it (see Input
pacing). A ready DFT-spread symbol also waits at the merges for a CP-OFDM
symbol that was chosen before it, until that symbol's last RE has passed
``aly_qr`` (see Jobs in flight together). At air rate this is up to one
CP-OFDM symbol time, 11,893 cycles at 30 kHz. ``known_issues.rst`` lists
these limits.

Performance
-----------

The rates the block is built for are given in ``README.rst`` with the figures
measured by ``make test``.
