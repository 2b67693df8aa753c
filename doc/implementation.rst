Implementation
==============

Synthesis
---------

Each unit is synthesized on its own by the stock OpenROAD flow on the ASAP7
PDK and timed at the slow corner (WC) with OpenSTA against the 3.0 ns clock
of ``syn/constraint.sdc``. A whole build is not synthesized as one netlist,
because it is too large for one flow run on a 24 GB machine. You run every
unit of both builds from the repository root:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make synth

``make synth`` calls ``scripts/synth.sh`` once per build. The script takes
the build, a work folder and, optionally, the units to synthesize, so you
can repeat a single unit:

.. code-block:: sh

   NUM_CORES=2 scripts/synth.sh large build/syn/large aly_qr

Without named units it runs ``aly_cfg``, ``aly_pm``, ``aly_rd``,
``aly_wr``, ``aly_llr``, ``aly_lin``, ``aly_idft`` and ``aly_white`` (large
build only), ``aly_mmse``, ``aly_qr``, and the K-best array as its
dispatcher (``aly_kb_dispatch``), collector (``aly_kb_collect``) and one
engine (``aly_kb``), in turn. A unit that fails does not stop the others.
One engine netlist stands for every engine, because the ``ENGINE``
parameter reaches no logic. The script then synthesizes the glue of the top
and checks every boundary between units (see Unit boundaries). Every unit
is synthesized from the same ``syn/config.mk`` and timed with the same SDC.

``ALY_NETLISTS`` names the work folders of earlier runs, a later folder
winning where two hold the same unit. The script then times their netlists
with the current SDC instead of running the flow, which takes minutes
instead of hours:

.. code-block:: sh

   ALY_NETLISTS="<run> <other run>" scripts/synth.sh large build/syn/retime

For every unit the script first runs a quick coarse Yosys pass (read,
``proc``, ``opt``, ``wreduce``) and ``syn/census.py`` lists its multipliers
and flop bits by source line. The flow then synthesizes the unit, and
OpenSTA reports its slack. Each unit leaves these files in the work folder:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``synth_<top>.log``
     - flow log
   * - ``reports/asap7/<build>_<top>/base/census.txt``
     - multipliers with operand widths, largest flop groups
   * - ``reports/asap7/<build>_<top>/base/synth_stat.txt``
     - cells, area and macros
   * - ``reports/asap7/<build>_<top>/base/timing_wc.txt``
     - worst slack, then one line per endpoint group with its worst slack,
       failing and total endpoints, then the full worst path of each group
   * - ``summary.txt``
     - one line per unit: cells, area, flop bits, macros, multipliers,
       worst slack and run time
   * - ``synth_<top>_glue.log``
     - flow log of the glue
   * - ``boundary.txt``
     - output of the boundary check
   * - ``boundary/``
     - port figures of every unit (``<unit>.ports``) and the scripts and
       logs of the check

An endpoint group is the top-level instance that holds the endpoint, or,
for a register at the unit's top level, the register name without its bit
index. Output ports form the group ``ports``.

``ALY_CENSUS_ONLY=1`` stops after the census, which takes seconds per unit
and is the quickest way to check the multiplier count of a change.

Configuration
~~~~~~~~~~~~~

``syn/config.mk`` reads the file list of the build, so packages come first,
as the slang frontend needs them. It defines ``ALY_ASAP7``, which selects the
library clock gate and the RAM macros in the wrappers. Synthesis runs with
``-noabc`` in the generic script, and the flow then maps the netlist with its
own ABC script.

The build's parameters are passed to whichever top is synthesized, through
``VERILOG_TOP_PARAMS``:

.. list-table::
   :header-rows: 1

   * - build
     - ``NUM_LAYERS``
     - ``NUM_ANTENNAS``
     - ``NUM_ENGINES``
     - ``KBEST_MAX``
     - ``PRB_LIMIT``
     - ``DFTS_EN``
   * - large
     - 4
     - 8
     - 2
     - 16
     - 273
     - 1
   * - small
     - 2
     - 4
     - 1
     - 8
     - 106
     - 0

A unit takes the parameters it declares, and slang ignores the others.

The slang frontend is given ``--no-implicit-memories``. Unpacked arrays inside
the units are therefore synthesized as registers and not as inferred
memories, which the flow would refuse above 4,096 bits. Note that this also
hides a flop array over 4,096 bits that should have been a RAM, so the
census lists the largest flop groups of every unit.

Modules of more than 10,000 gate equivalents are kept as hierarchy
(``SYNTH_HIERARCHICAL``), so area can be read per submodule and ABC maps
one module at a time. Smaller modules are flattened into their parent.

Before placement the reset tree is not buffered, so the timing script
disables recovery and removal checks and times data pins only. The SDC
itself holds one exception, the false path from the ``rst_n`` input to the
reset synchronizer.

Unit boundaries
~~~~~~~~~~~~~~~

Each unit is timed on its own, so ``syn/constraint.sdc`` splits every
cycle that crosses a unit boundary between the two units. Unit outputs are
registered. A unit may spend 500 ps from its last flop to an output port
and 2,300 ps from an input port to its first flop. The 100 ps left after
setup uncertainty are allowed for the wire between them. Every port except
``clk`` and the gated clock outputs of ``aly_pm`` (``unit_clk``) takes
these delays, the top-level ports of ``aly_top`` included:

.. list-table::
   :header-rows: 1

   * - constraint
     - value (ps)
   * - clock period
     - 3,000
   * - clock uncertainty, setup
     - 100
   * - clock uncertainty, hold
     - 20
   * - input delay, maximum
     - 600
   * - input delay, minimum
     - 50
   * - output delay, maximum
     - 2,400
   * - output delay, minimum
     - −50
   * - wire allowance (``wire_max``)
     - 100

The input delay is the driving unit's 500 ps plus the wire, and the output
delay is the receiving unit's 2,300 ps plus the wire. The output delay of
the driver and the input delay of the receiver therefore add up to the
period on every boundary. After CTS in a unit's place-and-route run
both are counted from the clock edge at the unit's own registers (Place
and route, Clock reference), so each pair still adds up to the period
between the two units' flops. A minimum output delay of −50 ps requires a unit
to hold its outputs for 50 ps after the clock edge, which is the minimum
input delay the receiving unit assumes.

Some ports cannot be registered. The ready from ``aly_wr`` passes
``aly_llr`` and the collector without a flop on its way to the engines and
the dispatcher, the dispatcher, ``aly_qr`` and ``aly_idft`` decode their input
readies from the offered item, every unit ANDs the gate open signal of ``aly_pm`` into its
readies, and a few readies and busy outputs are decoded from many state
flops. Such
a connection takes a budget pair instead: the driving unit's output delay
and the receiving unit's input delay of that connection, which again add
up to the period. The pairs are listed once, in ``port_budgets`` of the
SDC, keyed by the unit (the current design) and the port. The driver
budget is the period less setup uncertainty and the output delay. The
measured column gives the slow-corner arrival at the driver's port, from
its last flop or, on a path without a flop, from its input delay.

.. list-table::
   :header-rows: 1

   * - driver output
     - receiver input
     - output delay (ps)
     - input delay (ps)
     - driver budget (ps)
     - measured in the driver (ps)
   * - ``aly_wr`` ``llr_wr_ready``
     - ``aly_llr``
     - 2,100
     - 900
     - 800
     - 512 from a flop, 553 from ``gate_open``
   * - ``aly_llr`` ``array_llr_ready``
     - ``aly_kb_collect`` (``aly_kb_array``)
     - 1,800
     - 1,200
     - 1,100
     - 905 from a flop, 1,023 from ``llr_wr_ready``
   * - ``aly_kb_collect`` ``kb_coll_ready``
     - ``aly_kb``
     - 1,300
     - 1,700
     - 1,600
     - 1,456 from ``array_llr_ready``
   * - ``aly_kb_collect`` ``disp_coll_order_ready``, ``disp_coll_bypass_ready``
     - ``aly_kb_dispatch``
     - 1,300
     - 1,700
     - 1,600
     - 1,452 from ``array_llr_ready``
   * - ``aly_kb`` ``disp_kb_ready``
     - ``aly_kb_dispatch``
     - 2,200
     - 800
     - 700
     - not tabulated
   * - ``aly_kb_dispatch`` ``qr_disp_ready`` (``aly_kb_array``)
     - ``aly_qr``, ``aly_pm``
     - 1,700
     - 1,300
     - 1,200
     - 1,094 from ``qr_disp_item``
   * - ``aly_qr`` ``rd_qr_re_ready``
     - ``aly_rd`` ``rd_re_ready``, ``aly_white`` ``white_qr_re_ready``
     - 1,450
     - 1,550
     - 1,450
     - 940 from a flop, 1,184 from ``rd_qr_re_item``
   * - ``aly_qr`` ``rd_qr_chan_ready``
     - ``aly_rd`` ``rd_chan_ready``, ``aly_white`` ``white_qr_chan_ready``
     - 1,900
     - 1,100
     - 1,000
     - 871 from ``rd_qr_chan_item``
   * - ``aly_mmse`` ``rd_mmse_re_ready``
     - ``aly_rd`` ``rd_re_ready`` (through the fork)
     - 1,600
     - 1,550
     - 1,300
     - not tabulated
   * - ``aly_mmse`` ``rd_mmse_chan_ready``
     - ``aly_rd`` ``rd_chan_ready`` (through the fork)
     - 1,900
     - 1,100
     - 1,000
     - not tabulated
   * - ``aly_idft`` ``mmse_idft_ready``
     - ``aly_mmse``
     - 1,900
     - 1,100
     - 1,000
     - 549 from a flop, 837 from ``mmse_idft_item``
   * - ``aly_white`` ``idft_white_ready``
     - ``aly_idft``
     - 1,800
     - 1,200
     - 1,100
     - not tabulated
   * - ``aly_white`` ``mmse_white_ready``
     - ``aly_mmse``
     - 1,800
     - 1,200
     - 1,100
     - not tabulated
   * - ``aly_rd`` ``cfg_rd_start_ready``
     - ``aly_cfg``
     - 2,200
     - 800
     - 700
     - 508 from a flop, 491 from ``gate_open``
   * - ``aly_lin`` ``mmse_lin_ready``
     - ``aly_mmse``, ``aly_white`` (``white_lin_ready``)
     - 2,100
     - 900
     - 800
     - 739 from a flop
   * - ``aly_pm`` ``unit_gate_open``
     - ``gate_open`` of every gated unit, ``engine_gate_open`` of ``aly_kb_array``
     - 2,600
     - 400
     - 300
     - 265 from a flop
   * - ``aly_rd`` ``busy``
     - ``aly_pm`` ``unit_busy[0]``
     - 1,900
     - 1,100
     - 1,000
     - 835 from ``cfg_rd_abort``
   * - ``aly_lin`` ``busy``
     - ``aly_pm`` ``unit_busy[3]``
     - 2,200
     - 800
     - 700
     - 657 from a flop
   * - ``aly_llr`` ``busy``
     - ``aly_pm`` ``unit_busy[6]``
     - 1,900
     - 1,100
     - 1,000
     - 899 from a flop
   * - ``aly_wr`` ``busy``
     - ``aly_pm`` ``unit_busy[7]``
     - 2,200
     - 800
     - 700
     - 607 from a flop
   * - ``aly_mmse`` ``busy``
     - ``aly_pm`` ``unit_busy[1]``
     - 1,900
     - 1,100
     - 1,000
     - not tabulated
   * - ``aly_qr`` ``busy``
     - ``aly_pm`` ``unit_busy[2]``
     - 1,900
     - 1,100
     - 1,000
     - not tabulated
   * - ``aly_white`` ``busy``
     - ``aly_pm`` ``unit_busy[9]``
     - 1,900
     - 1,100
     - 1,000
     - not tabulated
   * - ``aly_rd`` ``rd_cfg_credit_take_valid``
     - ``aly_cfg``
     - 1,900
     - 1,100
     - 1,000
     - 749 from a flop, 825 from ``cfg_rd_abort``
   * - reset synchronizer of ``aly_top``
     - ``aly_cfg`` ``rst_n``
     - none
     - 400
     - none
     - a flop and the reset tree

The figures are the larger of the two builds, from the netlists listed
under Boundary check, and those of ``aly_qr`` are from the small build
only. The readies of ``aly_qr`` reach ``aly_rd`` through the stream fork,
which also takes the readies of ``aly_mmse``. The output delays of
``aly_mmse`` are at least those of ``aly_qr``, so the sum with the input
delay of ``aly_rd`` is at least the period (3,150 ps on the RE ready).
The rows marked not tabulated were budgeted after the synthesis runs that
gave the other figures. ``aly_cfg`` gates its AXI-Lite readies with ``rst_n``
without a flop, so its ``rst_n`` takes 400 ps of input delay. The driving
side is the last flop of the reset synchronizer in the glue, which has no
output delay because it is not a unit port. The ``unit_busy`` bits follow
the unit numbers of ``aly_pkg`` (``UNIT_RD`` is 0, ``UNIT_LIN`` 3,
``UNIT_MMSE`` 1, ``UNIT_QR`` 2, ``UNIT_LLR`` 6, ``UNIT_WR`` 7,
``UNIT_WHITE`` 9), and a pair must move with them.

The SDC has no multicycle path. Its only false path is the one from the
``rst_n`` input of ``aly_top`` to the reset synchronizer (see
Configuration).

Boundary check
~~~~~~~~~~~~~~

``scripts/boundary.py`` adds up the delays of both sides along every
connection between units, and ``make synth`` runs it after the units of
each build. It works in four steps:

1. Yosys elaborates ``aly_top`` (or ``aly_top_small``) from the RTL with
   every unit as a black box and writes the unit pins to JSON. The units
   are those that ``make synth`` synthesizes, so ``aly_kb_array`` is opened
   into its dispatcher, engines and collector.
2. OpenSTA times each unit netlist at the slow corner with the SDC, with
   recovery and removal off. For every output port it reports the worst
   delay from a flop, with the input delays removed. For every input port
   it reports the worst delay to a flop, setup included, from the port's
   slack with the output delays removed. For every output that an input
   reaches without a flop it reports the delay from each input in its
   fanin.
3. The glue netlist (the top synthesized with every unit as a black box)
   holds the reset synchronizer, the stream forks and merges, the wake
   and DFT-spread enable logic and the busy OR of ``aly_kb_array``. Yosys
   turns its unit pins into ports (``expose -evert``). OpenSTA times it
   with the driving unit's flop-to-port delay as the input delay of each
   unit output pin and the receiving unit's port-to-flop delay as the
   output delay of each unit input pin, so every path through the glue is
   timed from the driving flop to the receiving flop. Where a unit passes
   an input to an output without a flop, the arrival at the input plus the
   unit's delay becomes the arrival at the output, and the glue is timed
   again until no arrival grows.
4. The script lists the worst path of every connection, prints the worst
   boundary and fails if a total exceeds 2,800 ps (the period less setup
   uncertainty and the wire allowance), if a unit netlist, a port figure
   or the glue netlist is missing, or if a line of OpenSTA's output cannot
   be parsed.

The clock gates sit in ``aly_pm`` (``aly_pm_gate``) and are timed with it.
The gated clocks are ideal in every step, so skew between the gated and
ungated clocks is not part of the sums. You can run the check on its own
on the netlists of one or more work folders, a later folder winning:

.. code-block:: sh

   scripts/boundary.py large build/syn/large/boundary build/syn/large

The check was run on the netlists of the synthesis results above
(commit 7316cf3, and d1f54d0 for the engine), with the glue of each top
synthesized from d1f54d0, by ``scripts/boundary.py <build> <work> <unit
runs> <glue run>``. No file of ``rtl/large.f`` or ``rtl/small.f`` has
changed since, so the RTL is that of the current commit. When only some files change,
``scripts/unit_digest.py <build> <unit> ...`` prints a digest of each
unit's elaborated netlist with source locations removed, so you can see
which netlists a change leaves valid.

Every unit that has a netlist meets the SDC at the slow corner, and in
each its worst path ends at a port, as the budget intends:

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack, large (ps)
     - worst slack, small (ps)
     - worst path
   * - ``aly_cfg``
     - +74.9
     - +74.9
     - ``rst_n`` to ``s_axil_arready``
   * - ``aly_pm``
     - +35.3
     - +87.2
     - ``unit_gate_open`` flop to port
   * - ``aly_rd``
     - +74.5
     - +74.5
     - ``gate_open`` to ``m_axi_rready``
   * - ``aly_wr``
     - +71.8
     - +70.0
     - ``gate_open`` to ``m_axi_bready``
   * - ``aly_llr``
     - +77.5
     - +77.5
     - ``llr_wr_ready`` to ``array_llr_ready``
   * - ``aly_lin``
     - +43.1
     - +68.7
     - ``busy`` (large), ``lin_disp_item`` (small)
   * - ``aly_qr``
     - +49.8
     - +80.7
     - ``busy``
   * - ``aly_mmse``
     - not finished
     - +103.9
     - ``rd_mmse_chan_item`` to ``rd_mmse_chan_ready`` (small)
   * - ``aly_idft``
     - +110.3
     - none
     - ``idft_white_item``
   * - ``aly_white``
     - +57.5
     - none
     - ``white_qr_chan_item``
   * - ``aly_kb_dispatch``
     - +125.6
     - +105.6
     - ``disp_coll_bypass_llr`` (large), ``qr_disp_item`` to ``qr_disp_ready`` (small)
   * - ``aly_kb_collect``
     - +144.2
     - +210.2
     - ``array_llr_ready`` to the collector's readies
   * - ``aly_kb``
     - +72.2
     - +52.2
     - ``occupancy_q`` to ``busy`` (large), ``gate_open`` to ``disp_kb_ready`` (small)

Before the pairs of ``aly_white`` and ``aly_mmse`` were added, the large
``aly_white`` missed by 340.7 ps and the small ``aly_mmse`` by 485.5 ps, on
the same kind of port: ``aly_white`` decodes ``idft_white_ready`` from the
offered item's marker and context and ``mmse_white_ready`` from the offered
valid, ``aly_mmse`` decodes both input readies from the offered item, and
both decode ``busy`` from many flops. Each such port now takes a budget
pair, as the readies of ``aly_qr`` and ``aly_idft`` already did.

The glue of ``aly_top`` is 3,374 cells (355 µm²) and that of
``aly_top_small`` 49 cells (5 µm²). In the small build all 98 connections
fit, and the check passes with the worst at 2,127.8 ps. The sums do not
depend on the budget pairs, which set only each unit's own slack. The
large build's check fails, because its ``aly_mmse`` has no netlist of
this RTL. With the ``aly_qr`` netlist of db9bba7 added (``scripts/boundary.py
large <work> <unit runs> <qr run> <glue run>``), the 136 connections among
its other units and the glue were timed and fit, the worst at 1,780.0 ps
(``rd_qr_re_ready`` from ``aly_qr`` to ``aly_rd``, 1,395.0 ps of it in
``aly_qr``). Before, without ``aly_qr``, 122 connections fitted with the
worst at 1,474.5 ps (``rd_cfg_credit_take_valid`` from ``aly_rd`` to
``aly_cfg``). Every connection to or from ``aly_mmse`` is missing from
these figures.
The worst connections of the small build were:

.. list-table::
   :header-rows: 1

   * - driver
     - receiver
     - driver (ps)
     - glue (ps)
     - receiver (ps)
     - total (ps)
   * - ``u_rd.rd_re_item``
     - ``u_qr.rd_qr_re_item``
     - 360
     - 0
     - 1,768
     - 2,128
   * - ``u_cfg.cfg_all_job``
     - ``u_qr``
     - 99
     - 0
     - 1,648
     - 1,747
   * - ``u_rd.rd_re_valid``
     - ``u_qr.rd_qr_re_valid``, through the stream fork
     - 173
     - 52
     - 1,470
     - 1,696
   * - ``u_pm.unit_gate_open[2]``
     - ``u_qr.gate_open``
     - 157
     - 0
     - 1,512
     - 1,669
   * - ``u_rd.rd_cfg_credit_take_valid``
     - ``u_cfg``
     - 749
     - 0
     - 758
     - 1,507

The other 93 connections of the small build are at most 1,402 ps. The
driver figure of a path through a unit without a flop includes the upstream
unit. The ready of ``aly_qr`` reaches ``aly_rd`` in 1,271 ps, of which
944 ps are the arrival at the ``aly_qr`` port, and the ready of
``aly_mmse`` in 969 ps.

RAM macros
~~~~~~~~~~

With ``ALY_ASAP7`` defined, every ``aly_ram_1p`` and ``aly_ram_1r1w`` instance
over 4,096 bits is built from ASAP7 fake macros. A 1R1W wrapper uses the
shallowest register file that holds its depth (``fakeregfile_32x46``,
``fakeregfile_64x64``, or stacked ``fakeregfile_128x64``), and a one-port
wrapper uses ``fakeram7_256x32``. Tiles are placed side by side for width and
stacked for depth. Only the addressed bank is enabled, and a register loaded
on each read steers the output multiplexer. The write mask is tied high.
Smaller instances keep the behavioural model and become flops.

``aly_fifo_ram`` is a FIFO with the ports of ``aly_fifo`` whose storage is an
``aly_ram_1r1w``. Its head entry sits in the RAM's output register, so an
entry written into an empty FIFO is visible one cycle later than in
``aly_fifo``, and a pop that leaves another entry reads it in the same
cycle. Every FIFO over 4,096 bits uses it.

The macros of the large build outside ``aly_kb_array`` are:

.. list-table::
   :header-rows: 1

   * - instance
     - wrapper
     - depth × width
     - macros
   * - ``u_rd.u_fetch.u_chan_stage``, ``u_rd.u_fetch.u_re_stage``
     - 1R1W
     - 128 × 256
     - 4 ``fakeregfile_128x64`` each
   * - ``u_qr.u_result.u_result_ram``
     - 1R1W
     - 18 × 1,573
     - 35 ``fakeregfile_32x46``
   * - ``u_qr.g_step[0..3].u_step.u_row_ram``
     - 1R1W
     - 18 × 384
     - 9 ``fakeregfile_32x46`` each
   * - ``u_mmse.u_result_fifo.u_ram``
     - 1R1W (``aly_fifo_ram``)
     - 13 × 2,207
     - 48 ``fakeregfile_32x46``
   * - ``u_mmse.u_columns_fifo.u_ram``
     - 1R1W (``aly_fifo_ram``)
     - 10 × 1,155
     - 26 ``fakeregfile_32x46``
   * - ``u_mmse.g_dfts.u_ginv_fifo.u_ram``
     - 1R1W (``aly_fifo_ram``)
     - 13 × 444
     - 10 ``fakeregfile_32x46``
   * - ``u_wr.u_packer0.u_beat_ram``, ``u_wr.u_packer1.u_beat_ram``
     - 1R1W
     - 32 × 266
     - 6 ``fakeregfile_32x46`` each
   * - ``u_cfg.u_ring.g_bank[0..1].u_ram``
     - one port
     - 256 × 32
     - 1 ``fakeram7_256x32`` each

The RAMs of the K-best engines are listed in ``units/aly_kb.rst``.

The wrappers assume that a macro holds its read data while it is not
read, that a one-port macro holds it through a write, and that a register
file returns the old data when one address is read and written in the same
cycle. The behavioural model in the wrappers does the same. The platform's
Verilog models of these macros do not: they drive X on a cycle without a
read and OR the write data into the old word. They are placeholders for
the flow, so before tape-out the real macros must be checked against these
assumptions. The netlist reset check uses its own models
(``dv/netlist/aly_macro_models.v``) for the same reason.

Results
~~~~~~~

Every unit of both builds except the K-best engine was synthesized from
commit 7316cf3, and the engine of both builds from commit d1f54d0, which
adds the three area changes of the engine (Area account, Changes). The
runs started together on an 8-core machine (``NUM_CORES=2 scripts/synth.sh
<build> <work> <units>``, one work folder per group of units, the groups
on six cores). Cells, area and macros come from ``synth_stat.txt``, flop
bits are the flop cells of the netlist, multipliers come from the census,
and the run time is that of the flow. The worst setup slack is that of
``scripts/synth.sh`` at the slow corner with the SDC of the current
commit. No file of the synthesis file lists has changed since these
commits, and the only change to ``syn/config.mk`` in between concerned the
large ``aly_mmse``, which has no netlist, so the figures hold for the
current RTL. Every unit of 7316cf3 gave the same cells, area and slack as
its run on commit e8ae259 with the current SDC, except the large
``aly_qr``, whose run on 7316cf3 was stopped (below). The large ``aly_qr``
was synthesized again from commit db9bba7, whose ``aly_qr`` RTL is that of
e8ae259, alone on two cores beside layout and simulation work. It gave the
cells, area, flop bits, macros, multipliers and slack of its e8ae259 run
in 174 minutes, against 181.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - area (µm²)
     - flop bits
     - macros
     - multipliers
     - worst slack (ps)
     - minutes
   * - ``aly_cfg``
     - large
     - 12,482
     - 2,699
     - 3,210
     - 2
     - 0
     - +74.9
     - 1
   * - ``aly_pm``
     - large
     - 5,805
     - 725
     - 513
     - 0
     - 1
     - +35.3
     - 2
   * - ``aly_rd``
     - large
     - 135,134
     - 18,126
     - 7,587
     - 8
     - 42
     - +74.5
     - 31
   * - ``aly_wr``
     - large
     - 31,363
     - 5,090
     - 4,493
     - 12
     - 2
     - +71.8
     - 4
   * - ``aly_llr``
     - large
     - 105,547
     - 12,833
     - 8,133
     - 0
     - 32
     - +77.5
     - 34
   * - ``aly_lin``
     - large
     - 152,167
     - 18,524
     - 6,542
     - 0
     - 72
     - +43.1
     - 28
   * - ``aly_idft``
     - large
     - 174,775
     - 43,389
     - 10,517
     - 80
     - 83
     - +110.3
     - 26
   * - ``aly_white``
     - large
     - 193,438
     - 24,705
     - 11,499
     - 11
     - 59
     - +57.5
     - 31
   * - ``aly_mmse``
     - large
     - not finished
     -
     -
     -
     -
     -
     -
   * - ``aly_qr``
     - large
     - 1,095,805
     - 140,472
     - 40,799
     - 71
     - 276
     - +49.8
     - 174
   * - ``aly_kb_dispatch``
     - large
     - 24,589
     - 4,181
     - 5,149
     - 2
     - 0
     - +125.6
     - 1
   * - ``aly_kb_collect``
     - large
     - 7,337
     - 1,069
     - 1,415
     - 0
     - 0
     - +144.2
     - 1
   * - ``aly_kb``
     - large
     - 1,132,327
     - 163,843
     - 125,930
     - 66
     - 176
     - +72.1
     - 195
   * - ``aly_cfg``
     - small
     - 12,479
     - 2,693
     - 3,210
     - 2
     - 0
     - +74.9
     - 1
   * - ``aly_pm``
     - small
     - 5,010
     - 635
     - 458
     - 0
     - 1
     - +87.2
     - 1
   * - ``aly_rd``
     - small
     - 86,395
     - 12,595
     - 6,245
     - 8
     - 26
     - +74.5
     - 20
   * - ``aly_wr``
     - small
     - 30,012
     - 4,901
     - 4,301
     - 12
     - 2
     - +70.0
     - 3
   * - ``aly_llr``
     - small
     - 60,669
     - 7,607
     - 5,507
     - 0
     - 16
     - +77.5
     - 11
   * - ``aly_lin``
     - small
     - 85,337
     - 10,563
     - 4,908
     - 0
     - 36
     - +68.7
     - 34
   * - ``aly_mmse``
     - small
     - 379,152
     - 47,798
     - 15,409
     - 14
     - 104
     - +103.9
     - 109
   * - ``aly_qr``
     - small
     - 275,611
     - 38,690
     - 16,082
     - 53
     - 62
     - +80.7
     - 42
   * - ``aly_kb_dispatch``
     - small
     - 22,150
     - 3,814
     - 4,538
     - 2
     - 0
     - +105.6
     - 1
   * - ``aly_kb_collect``
     - small
     - 6,453
     - 978
     - 1,415
     - 0
     - 0
     - +210.2
     - 1
   * - ``aly_kb``
     - small
     - 379,322
     - 55,047
     - 40,509
     - 26
     - 60
     - +52.2
     - 90


The large build's ``aly_mmse`` has no netlist of the current RTL. Its run
on commit e8ae259 was still being mapped by ABC, one kept submodule at a
time, after 3.5 hours, in its seventh submodule. A run of 7316cf3 with the
flow's area script in place of the speed script was stopped after 42
minutes in ABC on the apply stage (``aly_mmse_apply``, one module of about
441,000 generic cells), which had grown to 9.4 GB while the machine ran
out of memory. Its run on older RTL met the clock with +240 ps and the
earlier SDC. The large ``aly_qr`` of 7316cf3 was stopped after 199 minutes
in ABC on the update stage of its step 0, the twelfth of its kept
submodules, to free the cores for other work. Its run on db9bba7 finished
and gave the same figures as e8ae259. ``known_issues.rst`` lists the
large ``aly_mmse``.

Three units first missed on ports that the SDC still budgeted as
registered: the large ``aly_qr`` on ``busy`` (−172.6 ps) and on
``rd_qr_re_ready`` from a flop of its rotator (−95.0 ps), and the large
engine on ``disp_kb_ready`` from its freeze flop (−103.7 ps). Each now has
a budget pair, and the ready of ``aly_qr`` takes 150 ps from the input
delay of ``aly_rd``. Inside the units the worst paths keep a wide margin:
+351.6 ps in step 0 of the large ``aly_qr`` and +675.0 ps in level 2 of the
large engine.

Before its level chain was cut, one K-best engine of the large build
missed the clock by 1,639 ps (commit d30ff0d and earlier), on one
combinational chain through all eight levels: a level launched a slot only when the next level reported a free
store, and that report counted a store freed by a list launched in the
same cycle. Each level now runs one phase ahead of the level above it and
reports a free store from registered state only (``units/aly_kb.rst``).

The cut was checked on the large engine with Yosys. The engine was read
with ``read_slang -DALY_ASAP7 --no-implicit-memories`` and top ``aly_kb``
from the same file list as the flop count in ``units/aly_kb.rst``, then
``proc; flatten; opt_clean``. For every level ℓ the combinational input
cone of its ``launch`` (``select w:g_level?ℓ?.u_level.launch %cie*``) and
of its ``up_slot_free`` was intersected with the ``launch`` of every other
level. Every intersection is empty. The same commands on the RTL before the
change find the other levels' launches in the cones, so the check can fail.

The SDC holds two exceptions, the reset input of ``aly_top`` and the gated
clock outputs of ``aly_pm``, each with its reason (Place and route). No RTL
has been changed for timing.

The small build's ``aly_mmse`` FIFOs store only the lanes of two layers
and four antennas. Its result FIFO (9 × 619 bits) takes 14
``fakeregfile_32x46``, and its column FIFO (6 × 291 bits) is below the
4,096-bit limit and is built from flops.

Multipliers
~~~~~~~~~~~

The census of ``scripts/synth.sh`` counts 1,385 multipliers in the large
build (142 of them in ``aly_idft`` and ``aly_white``) and 335 in the small
build, after ``wreduce``
(``ALY_CENSUS_ONLY=1 scripts/synth.sh <build> <work>``). A multiplier by a
constant is folded before the count. The table lists the large build's
multipliers by use. Duty is the fraction of cycles in which a multiplier
takes new operands when its unit runs at full rate: one group per 6 cycles
in ``aly_qr`` and ``aly_mmse``, one RE per 2 cycles in the RE paths.

.. list-table::
   :header-rows: 1

   * - unit
     - count
     - operand widths
     - use
     - duty
   * - ``aly_rd``
     - 32
     - 16 × 18
     - sample normalization
     - 1 (one beat per cycle)
   * - ``aly_rd``
     - 3
     - 16 × 16 to 18 × 16
     - ``aly_rsqrt`` of the noise floor
     - once per job
   * - ``aly_rd``
     - 7
     - 9 × 2 to 11 × 3
     - address arithmetic
     - once per burst
   * - ``aly_wr``
     - 2
     - 3 × 4, 4 × 5
     - address arithmetic
     - once per record
   * - ``aly_llr``
     - 32
     - 19 × 9
     - LLR scale
     - 1
   * - ``aly_lin``
     - 72
     - 34 × 2 to 27 × 26
     - constellation scaling, slicer thresholds, distance terms
     - 1/2
   * - ``aly_mmse``
     - 64
     - 18 × 18
     - Gram inner products
     - 1
   * - ``aly_mmse``
     - 80
     - 18 × 26
     - weights B, one antenna pair per cycle
     - 4/6
   * - ``aly_mmse``
     - 64
     - 24 × 18
     - projection u = B^H ỹ, half the antennas per cycle
     - 1
   * - ``aly_mmse``
     - 40
     - 26 × 26
     - equalization x̂ = V u
     - 1/2
   * - ``aly_mmse``
     - 8
     - 25 × 18, 41 × 18
     - Cholesky steps: scaling of the pivot row and the inverse column by
       the root, one entry per cycle
     - 1/2
   * - ``aly_mmse``
     - 18
     - 26 × 25
     - Cholesky steps: Schur and inverse updates, both products of one
       result per cycle
     - 1/3 to 2/3
   * - ``aly_mmse``
     - 20
     - 26 × 26
     - squared magnitudes of V for the diagonal of G^−1
     - 1/6
   * - ``aly_mmse``
     - 20
     - 16 × 16 to 18 × 17
     - four ``aly_rsqrt`` and four ``aly_recip``
     - 1/6
   * - ``aly_mmse``
     - 40
     - 26 × 26
     - off-diagonal terms of the group inverse G^−1 (``DFTS_EN``)
     - 5/6 on DFT-spread groups, 0 otherwise
   * - ``aly_idft``
     - 83
     - 10 × 10 to 18 × 17
     - twiddle phase and butterfly products of the four lanes
     - 1 while a symbol is transformed
   * - ``aly_white``
     - 40
     - 18 × 18, 16 × 20
     - whitening of the samples, the high and low factor halves sharing one set
     - 1/2 (multi-layer) or 1 (single-layer)
   * - ``aly_white``
     - 19
     - 3 × 32 to 20 × 15
     - solver multiply-accumulate, one ``aly_rsqrt`` and one ``aly_recip``, and small index products (one more since the solver split, a 3-bit index product that Yosys no longer merges across the two modules)
     - once per symbol
   * - ``aly_qr``
     - 120
     - 24 × 24
     - Gram accumulation of the steps
     - 1 (one beat per cycle)
   * - ``aly_qr``
     - 64
     - 24 × 18
     - unit vectors q = a / ‖a‖ and the column updates a − r q
     - 1
   * - ``aly_qr``
     - 64
     - 18 × 18
     - rotation Q1^H ỹ, half the antennas per cycle
     - 1
   * - ``aly_qr``
     - 16
     - 40 × 17, 41 × 18
     - scaling of the diagonal and of the projections by 1/‖a‖
     - 1/6
   * - ``aly_qr``
     - 12
     - 16 × 16 to 18 × 16
     - four ``aly_rsqrt``
     - 1/6
   * - ``aly_kb_array``
     - 240
     - 24 × 5
     - interference terms R_off · s and child residuals
     - 1 (one slot per cycle)
   * - ``aly_kb_array``
     - 64
     - 24 × 3, 24 × 4
     - midpoints 2k · R_ii of the slicer
     - 1
   * - ``aly_kb_array``
     - 112
     - 21 × 21
     - squared residual magnitudes
     - 1
   * - ``aly_kb_array``
     - 32
     - 20 × 17
     - scaling of R by the constellation constant
     - once per vector
   * - ``aly_kb_array``
     - 16
     - 5 × 5
     - child count of a launch
     - 1

The Cholesky steps of ``aly_mmse`` share their multipliers over the 6
cycles of the group interval. Each step scales its pivot row and inverse
column one entry per cycle on two multipliers (one in the small build,
which takes the real and imaginary halves in turn). The Schur and inverse
updates run on lanes of two 26 × 25 multipliers, and a lane forms both
products of one result per cycle. A static schedule, worked out at
elaboration, places every update in the first cycle with a free lane once
its operands are rounded. The large build's steps need 4, 3, 2 and 0
lanes. Every product, rounding and saturation is the same as before, so the
results are bit-exact.

The step now takes 12 cycles instead of 9. ``STEP_LATENCY`` in
``aly_mmse_pkg`` carries the change to the marker delay line and the
column and result FIFO depths of ``aly_mmse``. No register of a step holds
a group for more than 6 cycles, so a step still holds two copies of the
matrix state, as before.

A lane's operands pass a multiplexer of up to four inputs, selected by the
step's phase register, ahead of the multiplier. Step 0 of the large build
was synthesized on its own before and after the sharing
(``scripts/synth.sh large <work> aly_mmse_step``). It meets the 3.0 ns
clock at the slow corner in both versions. The worst path after the
sharing runs from the phase register through a lane multiplier.

.. list-table::
   :header-rows: 1

   * - step 0, large build
     - cells
     - area (µm²)
     - flop bits
     - multipliers
     - worst slack (ps)
   * - before
     - 146,456
     - 17,499
     - 2,821
     - 33
     - +460
   * - after
     - 63,459
     - 7,699
     - 2,362
     - 13
     - +870

The census of ``aly_mmse`` before and after the sharing is shown below
(``ALY_CENSUS_ONLY=1 scripts/synth.sh <build> <work> aly_mmse``). The flop
bits include the longer marker delay line.

.. list-table::
   :header-rows: 1

   * - build
     - multipliers before
     - multipliers after
     - flop bits before
     - flop bits after
   * - large
     - 368
     - 314
     - 39,173
     - 37,577
   * - small
     - 108
     - 104
     - 17,724
     - 17,744

The other candidates with a duty of 1/6 are not shared: 28 in ``aly_qr``,
20 in the ``aly_rsqrt`` and ``aly_recip`` instances of ``aly_mmse`` and 20
for the squared magnitudes of V. One ``aly_rsqrt`` cannot serve two steps,
because a group reaches step k + 1 exactly ``STEP_LATENCY`` cycles after
step k, and groups may enter at any spacing of 6 cycles or more, so two
groups can ask for the root in the same cycle. Sharing the three
multipliers inside an ``aly_rsqrt`` would put an operand multiplexer into
stages that already hold a multiply and an add.

Area account
~~~~~~~~~~~~

The three largest units are the K-best engine ``aly_kb``, ``aly_mmse`` and
``aly_qr``. Their area is given per submodule from two sources:

* Generic gates before mapping come from ``syn/area.sh``. It elaborates a
  unit with the ``read_slang`` flags and build parameters of the census in
  ``scripts/synth.sh``, keeps every module, maps each module on its own to
  Yosys generic gates (``synth -noabc``) and adds the modules up the
  hierarchy. A cell is one gate (AND, OR, XOR, MUX, NOT) or one flop bit,
  and the RAM macros are counted apart. Because no module is flattened, a
  constant cannot cross a module boundary. The flow flattens modules below
  10,000 gate equivalents into their parent, so it can remove more there.
* Mapped ASAP7 cells and area come from the ``synth_stat.txt`` that
  ``scripts/synth.sh`` writes with the hierarchy kept above 10,000 gate
  equivalents. ``syn/area_mapped.py`` adds each kept module into the
  submodule of the top that holds it. A module below the threshold is
  counted in its parent.

You run the generic account from the repository root, one unit at a time
or all three:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   syn/area.sh large build_area/large aly_kb aly_mmse aly_qr
   python3 syn/area_mapped.py <work>/reports/asap7/large_aly_kb/base/synth_stat.txt

Each module is mapped in its own Yosys run, so the memory of a run is that
of the largest module rather than that of the unit. ``ALY_AREA_MODULES``
maps only the modules whose names match the pattern and lists their own
cells, which is how a change to one module is compared. The script leaves
these files in ``<work>/<top>``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``account.txt``
     - cells, flop bits and macros per submodule, per instance and inside
       the largest instance of every submodule over a tenth of the unit,
       then the cell types
   * - ``lines.txt``
     - own cells and flops of the 12 largest modules by source line, where
       the adders of multipliers and sums show as the lines of Yosys
       ``techmap.v``
   * - ``stat.txt``, ``stat_width.txt``
     - Yosys ``stat`` and ``stat -width`` of every module
   * - ``modules/``
     - the script and log of every module run

The generic figures come from ``syn/area.sh <build> <work> <unit>`` at
commit e8ae259 with the area script added, and the mapped figures
from ``scripts/synth.sh`` at commit e8ae259. The following were run:

.. list-table::
   :header-rows: 1

   * - unit
     - large build
     - small build
   * - ``aly_kb``
     - generic
     - mapped
   * - ``aly_mmse``
     - generic
     - generic and mapped
   * - ``aly_qr``
     - generic
     - generic and mapped

The large build's mapped figures were not available, because its
synthesis of e8ae259 had not finished when the account was written. The
small build's ``aly_kb`` was not run generic for lack of time on the shared
machine.

K-best engine
^^^^^^^^^^^^^

.. list-table:: ``aly_kb``, large build, generic, RTL of commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - generic cells
     - share
     - flop bits
     - macros
   * - ``aly_kb_level``
     - 8
     - 919,091
     - 89.2%
     - 119,165
     - 60
   * - ``aly_kb_prep``
     - 1
     - 97,156
     - 9.4%
     - 4,210
     - 0
   * - ``aly_kb_list``
     - 1
     - 13,591
     - 1.3%
     - 2,511
     - 6
   * - own logic
     - 1
     - 219
     - 0.0%
     - 44
     - 0
   * - total
     -
     - 1,030,057
     -
     - 125,930
     - 66

The levels grow with their row width, from 56,533 cells (level 0, one
parent) and 113,952 (level 1) to 130,417 (level 7). Inside level 7 the
level's own logic holds 82,480 cells and 13,010 flop bits, the expansion
39,227 and 3,216, the top-two tree 8,700 and 358, and its three RAM
wrappers hold its 10 macros. Over the whole engine the source modules add
up as follows:

.. list-table:: ``aly_kb``, large build, generic, by source module
   :header-rows: 1

   * - module
     - generic cells
     - flop bits
   * - level stage, own logic (parent stores and selection)
     - 598,297
     - 93,848
   * - expansion (``aly_kb_expand``)
     - 247,465
     - 20,605
   * - preparation (``aly_kb_prep``)
     - 97,156
     - 4,210
   * - top-two tree (``aly_kb_merge``)
     - 69,600
     - 2,864
   * - list stage (``aly_kb_list`` and its FIFO)
     - 13,450
     - 2,510
   * - RAM wrappers (level 0 path RAM in flops, macros)
     - 3,870
     - 1,849

.. list-table:: ``aly_kb``, small build, mapped, commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - cells
     - area (µm²)
     - share of area
   * - ``aly_kb_level``
     - 4
     - 395,116
     - 54,871.6
     - 89.0%
   * - ``aly_kb_prep``
     - 1
     - 33,285
     - 4,013.5
     - 6.5%
   * - ``aly_kb_list``
     - 1
     - 10,732
     - 2,741.4
     - 4.4%
   * - own logic
     - 1
     - 163
     - 24.6
     - 0.0%
   * - total
     -
     - 439,296
     - 61,651.0
     -

In the small build's level 3 (15,662.6 µm²), the level's own logic takes
59.0%, the expansion 24.7%, the top-two tree 7.6% and the two path RAM
macros 8.8%.

The five largest contributors of the large engine are listed below. The
expansion and the preparation are whole modules. The other rows are source
lines of the level stages in ``lines.txt``, summed over levels 1 to 7,
because level 0 with its single parent is not among the 12 largest
modules there.

.. list-table::
   :header-rows: 1

   * - contributor
     - generic cells
     - what it does and why the rate needs it
   * - expansion pipelines
     - 247,465
     - Form the residual of up to two parents per cycle from the
       interference products, find the nearest point, and square the
       residuals of the first two children. A level takes two survivors
       per turn from the level above, so it needs two lanes to keep one
       vector every K/2 cycles.
   * - refill of the parent stores
     - 200,207
     - Write the next two children of the parents that gave survivors back
       into their store entry. Both survivors of a turn can need a refill,
       and the refill must land before the slot's next turn, five cycles
       later.
   * - preparation
     - 97,156
     - Scale R by the constellation constant (16 multipliers of 20 × 17)
       and compute the seed distance of every level, once per vector.
       At K = 4 a vector arrives every 2 cycles.
   * - turn multiplexer
     - 87,360
     - Read the 16 parents of the selecting store of the slot in turn
       (``child_q[phase][active_store_q[phase]]``), 1,168 bits out of 10
       stores. The top-two tree compares all of them every cycle.
   * - parent stores
     - 84,770
     - Two stores per slot and five slots, 16 parents of 73 bits each. A
       slot's selection loop is five cycles, and the second store lets the
       next vector fill while the previous one selects.

The expansion's write into the stores (81,760 cells) and the top-two trees
(69,600) come next.

MMSE equalizer
^^^^^^^^^^^^^^

.. list-table:: ``aly_mmse``, large build, generic, RTL of commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - generic cells
     - share
     - flop bits
     - macros
   * - ``aly_mmse_apply``
     - 1
     - 441,647
     - 31.3%
     - 12,995
     - 0
   * - ``aly_mmse_finish`` (with four ``aly_recip``)
     - 1
     - 400,797
     - 28.4%
     - 7,665
     - 0
   * - ``aly_mmse_ginv``
     - 1
     - 205,716
     - 14.6%
     - 903
     - 0
   * - ``aly_mmse_step``
     - 4
     - 176,332
     - 12.5%
     - 7,614
     - 0
   * - ``aly_mmse_gram``
     - 1
     - 174,044
     - 12.3%
     - 5,748
     - 0
   * - FIFOs (``aly_fifo``, ``aly_fifo_ram``)
     - 7
     - 7,539
     - 0.5%
     - 3,896
     - 84
   * - own logic
     - 1
     - 4,608
     - 0.3%
     - 418
     - 0
   * - total
     -
     - 1,410,683
     -
     - 39,239
     - 84

The four Cholesky steps hold 63,903, 55,238, 42,225 and 14,966 generic
cells. In step 0 the shared update lanes take 38,728 of them.

.. list-table:: ``aly_mmse``, small build, generic, RTL of commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - generic cells
     - share
     - flop bits
     - macros
   * - ``aly_mmse_finish`` (with two ``aly_recip``)
     - 1
     - 125,107
     - 33.2%
     - 2,388
     - 0
   * - ``aly_mmse_apply``
     - 1
     - 121,058
     - 32.1%
     - 4,249
     - 0
   * - ``aly_mmse_gram``
     - 1
     - 85,980
     - 22.8%
     - 2,550
     - 0
   * - ``aly_mmse_step``
     - 2
     - 33,676
     - 8.9%
     - 1,350
     - 0
   * - output FIFO (``aly_fifo``)
     - 1
     - 4,890
     - 1.3%
     - 2,578
     - 0
   * - column and result FIFOs (``aly_fifo_ram``)
     - 2
     - 3,963
     - 1.1%
     - 2,060
     - 14
   * - own logic
     - 1
     - 2,366
     - 0.6%
     - 289
     - 0
   * - total
     -
     - 377,040
     -
     - 15,464
     - 14

.. list-table:: ``aly_mmse``, small build, mapped, commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - cells
     - area (µm²)
     - share of area
   * - ``aly_mmse_apply``
     - 1
     - 118,696
     - 14,617.2
     - 30.6%
   * - ``aly_mmse_finish`` (with two ``aly_recip``)
     - 1
     - 117,721
     - 14,095.2
     - 29.5%
   * - ``aly_mmse_gram``
     - 1
     - 80,908
     - 9,927.2
     - 20.8%
   * - RAM wrappers of the column and result FIFOs
     - 2
     - 9,511
     - 2,566.0
     - 5.4%
   * - output FIFO (``aly_fifo``)
     - 1
     - 12,634
     - 1,888.5
     - 4.0%
   * - ``aly_rsqrt`` of the steps
     - 2
     - 12,452
     - 1,465.5
     - 3.1%
   * - ``aly_mmse_step_scale``
     - 2
     - 11,067
     - 1,283.7
     - 2.7%
   * - ``aly_mmse_step_lanes``
     - 1
     - 9,498
     - 1,126.7
     - 2.4%
   * - own logic, with the parts of the steps below the threshold
     - 1
     - 6,665
     - 828.4
     - 1.7%
   * - total
     -
     - 379,152
     - 47,798.4
     -

In ``aly_mmse_finish``, ``aly_mmse_apply`` and ``aly_mmse_gram`` of the
small build about four fifths of the generic cells are the adders of
multipliers and sums (``lines.txt``). The unit is a multiplier datapath,
and its five largest contributors in the large build are:

.. list-table::
   :header-rows: 1

   * - contributor
     - what it does and why the rate needs it
   * - equalization (``aly_mmse_apply``)
     - Forms u = B^H ỹ over half the antennas per cycle and x̂ = V u. One
       RE arrives every 2 cycles.
   * - weights and gain (``aly_mmse_finish``)
     - Forms B = H̃ V at one antenna pair per cycle, the squared magnitudes
       of V for the diagonal of G^−1 and the gain through ``aly_recip``.
       A group arrives every 6 cycles, so B must be finished within that
       interval.
   * - group inverse (``aly_mmse_ginv``, ``DFTS_EN`` only)
     - Forms the entries of G^−1 above the diagonal for each DFT-spread
       group, which ``aly_white`` needs, within the 6-cycle group
       interval.
   * - Cholesky steps (``aly_mmse_step``)
     - One step per layer with its own ``aly_rsqrt``. Their multipliers
       are already shared over the group interval (see Multipliers).
   * - Gram matrix (``aly_mmse_gram``)
     - Two inner-product units form G = H̃^H H̃ + I from the column
       registers within the 6-cycle group interval.

QR decomposition
^^^^^^^^^^^^^^^^

.. list-table:: ``aly_qr``, large build, generic, RTL of commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - generic cells
     - share
     - flop bits
     - macros
   * - ``aly_qr_step``
     - 4
     - 936,875
     - 83.1%
     - 30,945
     - 36
   * - ``aly_qr_rotate``
     - 1
     - 182,957
     - 16.2%
     - 5,631
     - 0
   * - ``aly_qr_front``
     - 1
     - 5,183
     - 0.5%
     - 2,684
     - 0
   * - ``aly_qr_result``
     - 1
     - 2,806
     - 0.2%
     - 1,598
     - 35
   * - own logic
     - 1
     - 8
     - 0.0%
     - 1
     - 0
   * - total
     -
     - 1,127,829
     -
     - 40,859
     - 71

The four steps hold 453,239, 281,959, 148,301 and 53,376 generic cells,
because step k works on 4 − k columns and their pairs. In step 0 the
step's own logic (Gram accumulation, pivot selection and scaling) takes
340,968 cells, the update pass 101,835, ``aly_rsqrt`` 5,680 and the meta
FIFO 4,747.

.. list-table:: ``aly_qr``, small build, generic, RTL of commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - generic cells
     - share
     - flop bits
     - macros
   * - ``aly_qr_step``, step 0
     - 1
     - 147,519
     - 57.6%
     - 6,080
     - 9
   * - ``aly_qr_rotate``
     - 1
     - 53,705
     - 21.0%
     - 4,435
     - 0
   * - ``aly_qr_step``, step 1
     - 1
     - 52,603
     - 20.5%
     - 4,818
     - 9
   * - ``aly_qr_front``
     - 1
     - 1,544
     - 0.6%
     - 810
     - 0
   * - ``aly_qr_result``
     - 1
     - 767
     - 0.3%
     - 448
     - 35
   * - own logic
     - 1
     - 6
     - 0.0%
     - 1
     - 0
   * - total
     -
     - 256,144
     -
     - 16,592
     - 53

Inside step 0, the step's own logic holds 91,906 generic cells, the update
pass 45,177, ``aly_rsqrt`` 5,680 and the meta FIFO 4,747 with 2,695 flop
bits.

.. list-table:: ``aly_qr``, small build, mapped, commit e8ae259
   :header-rows: 1

   * - submodule
     - instances
     - cells
     - area (µm²)
     - share of area
   * - ``aly_qr_step``, step 0
     - 1
     - 147,283
     - 18,784.3
     - 48.6%
   * - ``aly_qr_step``, step 1
     - 1
     - 61,681
     - 8,512.4
     - 22.0%
   * - ``aly_qr_rotate``
     - 1
     - 61,105
     - 7,672.9
     - 19.8%
   * - result queue RAM
     - 1
     - 37
     - 2,884.5
     - 7.5%
   * - own logic
     - 1
     - 5,505
     - 835.6
     - 2.2%
   * - total
     -
     - 275,611
     - 38,689.7
     -

Step 0 of the small build holds its Gram products, accumulators, pivot
selection and scaling in its own logic (10,416.6 µm²), the update pass in
``aly_qr_update`` (4,923.5 µm²), its meta FIFO (1,968.8 µm²), its row RAM
macro (741.8 µm²) and its ``aly_rsqrt`` (733.5 µm²). The five largest
contributors are:

.. list-table::
   :header-rows: 1

   * - contributor
     - what it does and why the rate needs it
   * - Gram accumulation of the steps
     - Forms the squared norms of the remaining columns and the Gram entry
       of every column pair from one beat of two rows per cycle, on
       24 × 24 multipliers, and accumulates them over the beats. A
       decomposition arrives every 6 cycles and its beats arrive one per
       cycle.
   * - update pass (``aly_qr_update``)
     - Scales the pivot column into q and subtracts the projections from
       every remaining column, one beat per cycle, as the beats are
       replayed.
   * - rotator (``aly_qr_rotate``)
     - Forms Q1^H ỹ over half the antennas per cycle. One RE arrives every
       2 cycles.
   * - result queue
     - Holds finished groups until their REs are rotated, 1,573 bits per
       entry in register-file macros.
   * - meta FIFOs of the steps
     - Carry the per-decomposition state (``qr_meta_t``) past the row
       buffer, four entries deep, 1,968.8 µm² per step in the small build.

Waste
^^^^^

The account was searched for logic that the rate does not need. The
candidates and what was found are listed below. Cell counts are generic
gates of the large build from the account above.

.. list-table::
   :header-rows: 1

   * - candidate
     - finding
     - action
   * - store write by parent rank (``aly_kb_level``)
     - Every store entry compared the incoming rank with both expansion
       lanes and held a two-way multiplexer per bit (81,760 cells in levels
       1 to 7). Parents arrive in pairs from an even rank, which
       ``aly_kb_level_checker`` asserts, so parent p only ever comes from
       lane p mod 2.
     - removed, see Changes
   * - refill decision per store entry (``aly_kb_level``)
     - The choice between the new children and the entry's own second
       child was made in each of the 10 stores of a slot and rank (200,207
       cells in levels 1 to 7), although it depends only on the rank.
     - decided once per rank, see Changes
   * - squares on full multipliers
     - 56 squares of 21-bit residual magnitudes in ``aly_kb``, 40 squared
       norms of 24-bit columns in ``aly_qr`` and 20 squared magnitudes of
       26-bit entries of V in ``aly_mmse`` use an ``a * a`` multiplier. A
       squarer adds each cross product once at twice its weight and needs
       about half the adders.
     - done in ``aly_kb``, see Changes. Not done in ``aly_qr`` and
       ``aly_mmse``.
   * - turn multiplexer (``child_q[phase][active_store_q[phase]]``)
     - A 10-way read of 1,168 bits per level (87,360 cells in levels 1 to
       7). The refill of a slot is written on the cycle before its next
       turn, so a register that pre-selects the store would need the
       refill forwarded into it. That puts the distance update and the
       first stage of the top-two tree into one path.
     - kept
   * - winner's zigzag state (``child_q[merge_slot][merge_store][rank]``)
     - Two reads of 13 bits from 160 entries per level (20,293 cells in
       levels 1 to 7, by source line). Carrying the zigzag state through the top-two tree
       widens every candidate of the tree by 13 bits instead.
     - kept
   * - products by a PAM value (``row_terms``, ``child_resid``)
     - 120 products of 24 × 5 bits in the large engine. With five partial
       products they are already close to shift-and-add, which only saves
       the row of the least significant bit for odd values.
     - kept
   * - meta FIFO of every ``aly_qr`` step
     - Each step queues the full ``qr_meta_t`` (all rows of R for four
       layers, also in the small build), 14,238 cells and 1,968.8 µm² per
       step in the small build. A step needs only the rows of the steps
       before it, and the kept hierarchy stops synthesis from removing the
       others.
     - not changed, because a change to ``aly_qr`` needs its unit tests on
       both builds, which were not run
   * - second path RAM of a level
     - Two copies of the path RAM let a level read both winners' paths in
       one cycle. They are macros, not flops.
     - kept

Changes
^^^^^^^

Three changes remove the waste found in the level stages of ``aly_kb``.
None changes a product, a rounding, a comparison or the cycle of any
register load, so the lists stay bit-exact and the rate is unchanged. They
are in the RTL from commit d1f54d0, and the engine rows of the synthesis
results above are of that commit:

* The first change writes parent p of a store only from lane p mod 2 of the
  expansion, when the rank of the pair is p with its lowest bit cleared.
  It relies on the pair rule that ``aly_kb_level_checker`` asserts.
* The second change squares the residual magnitudes of the expansion, the
  selection loop and the seed path with ``magnitude_square`` of
  ``aly_kb_pkg``, a squarer that adds each cross product once at twice its
  weight, in place of ``a * a``.
* The third change decides once per parent rank whether a refilled entry
  takes the new children or its own second child, which second child it
  takes and which zigzag state, so a store entry only chooses between that
  result and its old value.

The squarer extends its operand before the shift, which Verilator lint asks
for. Its sum equals ``a * a`` for every 21-bit and 24-bit input, which a
standalone Verilator test (not in the repository) checked exhaustively.

The figures are generic gates of level 7 of the large engine, the largest
level, and of its expansion. They were made with

.. code-block:: sh

   ALY_AREA_MODULES='g_level\[7\]\.u_level$|g_level\[7\]\.u_level\.u_expand' \
     syn/area.sh large <work> aly_kb

on the RTL with the changes applied in turn, and the figures before the
first change are those of the account above.

.. list-table:: level 7 of the large engine, generic cells
   :header-rows: 1

   * - RTL
     - level, own logic
     - expansion
     - flop bits, level and expansion
   * - before
     - 82,480
     - 39,227
     - 16,226
   * - one lane per parent
     - 70,217
     - 39,227
     - 16,226
   * - and the squarer
     - 68,101
     - 34,879
     - 16,226
   * - and the refill decided per rank
     - 56,813
     - 34,879
     - 16,226

Together the three changes take level 7 and its expansion from 121,707 to
91,692 generic cells (25% less) with the same flop bits. The other levels
carry the same store logic and squarers, and the preparation has eight
more squarers, but the whole engine was not mapped again.

The unit tests of the engine were run on the RTL with all three changes,
with ``dv/tb/run_unit_tests.sh kb``. It builds the engine
with the parameters of both builds and runs its 8 tests on 17 seeds in all
on the large build and on 10 on the small build. All 27 runs passed, and
no list differed from the model. ``kb_throughput`` measured the rates below, the same as before the
changes (see ``units/aly_kb.rst``). The first two changes were not
tested on their own.

.. list-table::
   :header-rows: 1

   * - build
     - K = 4
     - K = 8
     - K = 16
   * - large, 4 layers
     - 2.000
     - 4.000
     - 8.000
   * - small, 2 layers
     - 2.000
     - 4.000
     -

The figures are cycles per list out. The checker property that the first
change relies on (pairs from an even rank with lane 0 valid) held in every
test above.

The mapped figures of the whole engine, from ``scripts/synth.sh`` before
the changes (commit e8ae259) and with them (commit d1f54d0), are below.
The flop bits and macros are unchanged, and so is the worst slack at the
ports. Inside the engine the worst path gained 104 ps (from +570.8 ps in
level 1 to +675.0 ps in level 2 of the large engine).

.. list-table:: ``aly_kb``, mapped ASAP7 cells, ``scripts/synth.sh``
   :header-rows: 1

   * - build
     - RTL
     - cells
     - area (µm²)
     - multipliers in the census
     - worst slack (ps)
   * - large
     - before (e8ae259)
     - 1,354,657
     - 188,678
     - 232
     - +72.2
   * - large
     - with the changes (d1f54d0)
     - 1,132,327
     - 163,843
     - 176
     - +72.1
   * - small
     - before (e8ae259)
     - 439,296
     - 61,651
     - 88
     - +52.2
   * - small
     - with the changes (d1f54d0)
     - 379,322
     - 55,047
     - 60
     - +52.2

The changes take 16.4% of the cells and 13.2% of the area from the large
engine, and 13.7% and 10.7% from the small one. The top-level tests of
``make test`` ran on this RTL in the ``.ci/run`` of commit a147374, where
every run matched the model except the listed known failures and seven
runs that stopped on an ``aly_wr`` checker lemma. Those seven passed on
commit 39e4739 with the lemmas set aside, and on commit 42978bf with the
corrected lemma in force (``verification.rst``, Write order without
bound).

Open issues
~~~~~~~~~~~

The following items are open:

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - runtime
     - ABC maps each kept module on its own with the flow's speed script,
       and a module that holds many wide multipliers takes 20 to 40 minutes
       (``aly_qr_rotate`` with 64 multipliers of 18 × 18 took 35 minutes on
       a loaded machine). ``make synth`` for both builds therefore runs for
       several hours on two cores.
   * - size of ``aly_qr``
     - An earlier flat run of ``aly_qr`` reached 1.18 million generic gates
       and did not finish. The census explains it: the 276 multipliers,
       each passed alone through Yosys ``synth -run :fine``, ``techmap`` and
       ``opt -fast``, come to about
       940,000 generic gates (4,145 for a 24 × 24 multiplier, 2,342 for
       18 × 18). This is the datapath itself and not an accidental
       structure, so the unit is synthesized at full size, with each step
       kept as its own module.
   * - ``aly_kb`` in the boundary check
     - One engine netlist stands for both engines, because ``ENGINE``
       reaches no logic. The check used the engine netlists of d1f54d0
       (see Boundary check).

Place and route
---------------

Each unit is placed and routed on its own by the stock OpenROAD flow, from
the same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis. A whole
build is far past 40,000 cells (``aly_qr`` alone holds over a million), and
about 60,000 cells already take 18 GB in the router on ASAP7, so neither
build is routed as one block. You run every unit of both builds from the
repository root:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make pnr

``make pnr`` calls ``scripts/pnr.sh`` once per build and fails if either
call fails. Like ``scripts/synth.sh``, the script takes the build, a work
folder and, optionally, the units to run:

.. code-block:: sh

   NUM_CORES=2 scripts/pnr.sh large build/pnr/large aly_pm aly_cfg

Without named units it runs every unit of the build, smallest first. For
each unit it runs the flow's ``route`` target (synthesis, floorplan,
placement, CTS, global and detailed route) under a virtual memory limit of
``ALY_PNR_MEMORY_KB`` (6,000,000 unless set). It then extracts the routed
wires with OpenRCX and the platform's rules, times the unit at both
corners with propagated clocks (``scripts/pnr_report.tcl``), and runs the
reset check of the unit's synthesized netlist (see Netlist reset check).
``scripts/pnr_table.py`` then reads the unit's reports and judges it. It
fails the unit if a report is missing or a line of the figures file does
not parse, and it checks the router's final violation count in
``5_2_route.log`` against the entries of ``5_route_drc.rpt``. A unit
passes when all of the following hold:

* every signal net with two or more pins is routed,
* the detailed router reports no DRC violation,
* setup and hold slack are zero or more at the slow (WC) and fast (BC)
  corners after route,
* the netlist reset check passes.

The script exits non-zero if any unit fails, and a failing unit does not
stop the others. A flow that stops (an error, or the memory limit) fails
the unit.

For a unit whose router does not fit the machine you can stop after
detailed placement, which follows the flow's placement repair
(``3_4_place_resized``):

.. code-block:: sh

   ALY_PNR_STAGE=place NUM_CORES=2 scripts/pnr.sh small build/pnr/place aly_wr

The unit is then timed at both corners with ideal clocks, on wires
estimated from the placement. It is judged on its worst setup slack and
the reset check, and its row goes to ``table_place.rst``. Hold slack is
listed but not judged, because the flow repairs hold only after CTS.

Settings
~~~~~~~~

The place-and-route settings in ``syn/config.mk`` are listed below. The
others are the ASAP7 platform's defaults, among them routing on M2 to M7.

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``CORE_UTILIZATION``
     - 40
     - room for buffers, hold cells and routing
   * - ``PLACE_DENSITY``
     - 0.55
     - spreads the cells for routing on ASAP7's tight pitch
   * - ``MACRO_PLACE_HALO``
     - 2 2 (µm)
     - keeps pin access to the macros clear
   * - ``PLACE_PINS_ARGS``
     - one track between pins
     - ``aly_pm`` has 2,481 pins, which do not fit on its die edge at the
       default spacing of two tracks
   * - ``TNS_END_PERCENT``
     - 100
     - repair every violating endpoint
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - hold is repaired on estimated wires, before extraction
   * - ``CORNERS``
     - WC, BC
     - slow (SS) and fast (FF) libraries, the macros' single Liberty view in
       both

The interface delays are those of Unit boundaries, with the per-port pairs.
``rst_n`` is timed like any other input in a unit, because it
comes from the reset synchronizer of ``aly_top``. The false path from
``rst_n`` applies only when the synchronizer is in the netlist. The gated
clocks leave ``aly_pm`` as clocks of the units they feed, so they carry no
data delay, and their skew must be balanced when ``aly_top`` is built.
After CTS the interface delays are referred to the unit's own clock tree
(see Clock reference).

OpenRCX is given one extraction model, so both corners are timed with the
same parasitics.

Each unit leaves these files in the work folder:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``pnr_<top>.log``
     - flow log through detailed route, or through placement
   * - ``reports/asap7/<build>_<top>/base/pnr_figures.txt``
     - the unit's figures, one per line
   * - ``reports/asap7/<build>_<top>/base/pnr_timing.txt``
     - extraction log and the worst setup and hold path at each corner
   * - ``reports/asap7/<build>_<top>/base/5_route_drc.rpt``
     - router DRC violations
   * - ``netlist_<top>.log``
     - reset check of the synthesized netlist
   * - ``reports/asap7/<build>_<top>/base/pnr_row.rst``, ``pnr_place_row.rst``
     - the unit's row of the results tables below
   * - ``summary.txt``
     - one line per unit: verdict, stage, cells, macros, area,
       utilization, routed and unrouted nets, DRC violations, worst slack
       and TNS of setup and hold at each corner, the largest peak memory of
       a flow step and that step, flow time, netlist check, commit and the
       failing criteria
   * - ``table.rst``, ``table_place.rst``
     - the rows of every unit judged so far, routed or placed

Clock reference
~~~~~~~~~~~~~~~

Before CTS every port delay is referred to the ideal clock edge, as in
synthesis. After CTS a unit's flops see that edge later, by the insertion
delay of the unit's tree, while a port delay referred to the ideal edge
does not move. An output budget then loses the whole insertion delay, an
input budget gains it, and input hold is checked against it. In
``aly_top`` a balanced tree gives the flops of every unit the same
insertion delay, so the flops on both sides of a boundary see the same
edge. The budget pairs of Unit boundaries are therefore kept, and after CTS
they are referred to the clock edge at the unit's own flops. Each pair
still adds up to the period, because both halves are counted from that
one edge.

``syn/clock_reference.tcl`` applies the rule. The flow sources it before
CTS (``PRE_CTS_TCL``), and it wraps ``clock_tree_synthesis``, because the
CTS step repairs timing before its ``POST_CTS_TCL`` hook runs. Once the
tree is built, the script times the clock at every register clock pin,
takes the register whose slow-corner insertion delay is the median,
removes every port delay and reads ``syn/constraint.sdc`` again with
``aly_clock_reference`` set to that pin. Every ``set_input_delay`` and
``set_output_delay`` then takes ``-reference_pin``, and OpenSTA adds the
propagated clock arrival at that pin to the port delay, at each corner with
that corner's own delays. The ``clock_reference:`` lines of ``4_1_cts.log``
give the spread of the insertion delays and the pin taken. Synthesis, the
boundary check and the power flow read the SDC without
``aly_clock_reference``, so their constraints are unchanged.

A virtual clock with ``set_clock_latency -source`` was not used, because
the SDC gives one latency for both corners, and OpenSTA picks its ``-min``
or ``-max`` value by check, not by corner. Either the fast-corner hold
checks would be counted from the slow corner's insertion delay or the
slow-corner setup checks from the fast corner's.

Two effects follow. Skew inside a unit is kept, so a flop clocked earlier
or later than the reference gains or loses that difference at its ports,
as it would in ``aly_top``. The minimum output delay of −50 ps is counted
from the unit's own edge, so at the fast corner a unit must hold its
outputs for 50 ps plus the 20 ps hold uncertainty after its own clock.
Hold repair therefore adds delay to short output paths, where before it
added delay to the input paths to make up for the insertion delay.

Netlist reset check
~~~~~~~~~~~~~~~~~~~

``dv/netlist/run.sh`` simulates a unit's synthesized netlist
(``1_2_yosys.v``) in Icarus Verilog with the platform's RVT cell models.
Every flop and every macro word starts X. The testbench, generated from the
netlist's ports by ``dv/netlist/make_tb.py``, holds every data input at 0,
asserts ``rst_n`` for four cycles and then checks every control output in
each of the eight cycles after the release. A control output is one whose
name ends in ``valid``, ``ready``, ``busy``, ``wake``, ``abort``,
``enable``, ``gate_open``, ``gate_en``, ``quiesce``, ``load_high``,
``engines_active``, ``ctx_busy`` or ``_clk``, or starts with ``irq_``. The
check fails if any of them is X or Z. ``scripts/pnr.sh`` runs it for every
unit whose synthesis finished, and you can run it on its own:

.. code-block:: sh

   dv/netlist/run.sh <work>/results/asap7/large_aly_cfg/base/1_2_yosys.v aly_cfg build/netlist/aly_cfg

A fourth argument of ``none`` leaves ``rst_n`` high, so you can see the
check fail on the X state. Data outputs are not judged, but the check
lists those still unknown after reset, so that you can see that each is a
payload qualified by a control output.

To check the unit netlists of a whole ``scripts/synth.sh`` run, you give
``scripts/netlist.sh`` the build and the work folder of that run:

.. code-block:: sh

   scripts/netlist.sh small <work> build/netlist/small
   scripts/netlist.sh large <work> build/netlist/large aly_lin aly_rd

It checks one unit after another and writes a line per unit to
``summary.txt`` in its own work folder, with the verdict, the number of
control outputs, the unknown data outputs, the wall time and the peak
resident memory. Each check runs under a virtual memory limit of
``ALY_NETLIST_LIMIT`` kB (14,000,000 by default), so a netlist too large
for the machine stops with an allocation error instead of taking memory
from other jobs. The script fails if any unit fails or has no netlist.

The register-file and SRAM macros are simulated with the behavioural
models in ``dv/netlist/aly_macro_models.v``, written for this check. The
platform ships Verilog models of these macros, but they drive X on a cycle
without a read and OR the write data into the old word, which is not what
the RAM wrappers assume (see RAM macros). The models in
``dv/netlist`` hold the read data and replace the written bits.

The netlist of ``aly_top`` is not simulated, because whole-design synthesis
does not finish on this machine. The top-level test on the netlist that the
release criteria ask for has therefore not been run.

The unit netlists of the synthesis results above (commit 7316cf3, and
d1f54d0 for the engine) were checked as their synthesis finished, by
``scripts/netlist.sh <build> <work> <check folder> <units>`` on the
``1_2_yosys.v`` of ``scripts/synth.sh``. Time is the wall time of compile
and simulation on the shared machine, with the synthesis runs beside it,
and memory is the peak resident memory of the check.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - control outputs
     - data outputs unknown after reset
     - result
     - time (s)
     - memory (GB)
   * - ``aly_pm``
     - large
     - 5,805
     - 8
     - none
     - pass
     - 4
     - 0.09
   * - ``aly_kb_collect``
     - large
     - 7,337
     - 4
     - ``array_llr_item``
     - pass
     - 4
     - 0.09
   * - ``aly_cfg``
     - large
     - 12,482
     - 11
     - ``cfg_all_job``, ``cfg_rd_start_ctx``, ``s_axil_rdata``
     - pass
     - 8
     - 0.15
   * - ``aly_kb_dispatch``
     - large
     - 24,589
     - 5
     - ``disp_coll_bypass_llr``, ``disp_coll_order``, ``disp_kb_vector``
     - pass
     - 11
     - 0.26
   * - ``aly_wr``
     - large
     - 31,363
     - 6
     - ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_wdata``, ``m_axi_wlast``, ``m_axi_wstrb``, ``wr_cfg_done``
     - pass
     - 10
     - 0.33
   * - ``aly_llr``
     - large
     - 105,547
     - 3
     - ``llr_wr_item``
     - pass
     - 31
     - 1.04
   * - ``aly_rd``
     - large
     - 135,134
     - 8
     - ``m_axi_araddr``, ``m_axi_arlen``, ``rd_cfg_credit_take_count``, ``rd_chan_item``, ``rd_re_item``
     - pass
     - 44
     - 1.32
   * - ``aly_lin``
     - large
     - 152,167
     - 3
     - ``lin_disp_item``
     - pass
     - 50
     - 1.51
   * - ``aly_idft``
     - large
     - 174,775
     - 3
     - ``idft_white_item``
     - pass
     - 64
     - 1.76
   * - ``aly_white``
     - large
     - 193,438
     - 6
     - ``white_lin_item``, ``white_qr_chan_item``, ``white_qr_re_item``
     - pass
     - 70
     - 1.92
   * - ``aly_kb``
     - large
     - 1,132,327
     - 3
     - ``kb_coll_list``
     - pass
     - 832
     - 10.89
   * - ``aly_qr``
     - large
     - 1,095,805
     - 4
     - ``qr_disp_item``
     - pass
     - 287
     - 10.88
   * - ``aly_pm``
     - small
     - 5,010
     - 8
     - none
     - pass
     - 3
     - 0.08
   * - ``aly_kb_collect``
     - small
     - 6,453
     - 4
     - ``array_llr_item``
     - pass
     - 3
     - 0.08
   * - ``aly_cfg``
     - small
     - 12,479
     - 11
     - ``cfg_all_job``, ``cfg_rd_start_ctx``, ``s_axil_rdata``
     - pass
     - 8
     - 0.15
   * - ``aly_kb_dispatch``
     - small
     - 22,150
     - 5
     - ``disp_coll_bypass_llr``, ``disp_coll_order``, ``disp_kb_vector``
     - pass
     - 9
     - 0.24
   * - ``aly_wr``
     - small
     - 30,012
     - 6
     - ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_wdata``, ``m_axi_wlast``, ``m_axi_wstrb``, ``wr_cfg_done``
     - pass
     - 12
     - 0.31
   * - ``aly_llr``
     - small
     - 60,669
     - 3
     - ``llr_wr_item``
     - pass
     - 24
     - 0.61
   * - ``aly_lin``
     - small
     - 85,337
     - 3
     - ``lin_disp_item``
     - pass
     - 34
     - 0.86
   * - ``aly_rd``
     - small
     - 86,395
     - 8
     - ``m_axi_araddr``, ``m_axi_arlen``, ``rd_cfg_credit_take_count``, ``rd_chan_item``, ``rd_re_item``
     - pass
     - 34
     - 0.85
   * - ``aly_qr``
     - small
     - 275,611
     - 4
     - ``qr_disp_item``
     - pass
     - 101
     - 2.74
   * - ``aly_mmse``
     - small
     - 379,152
     - 6
     - ``mmse_lin_item``
     - pass
     - 138
     - 3.77
   * - ``aly_kb``
     - small
     - 379,322
     - 3
     - ``kb_coll_list``
     - pass
     - 119
     - 3.67
   * - ``aly_mmse``
     - large
     - no netlist
     -
     -
     - not checked
     -
     - about 13 (estimate)

Every checked unit passed, 23 of the 24, the large engine included. The
memory of the check grows by about 10 kB per cell (9.6 kB for the large
engine, 9.7 kB for the small one, 9.9 kB for the large ``aly_qr``). The
large ``aly_qr`` was checked on its netlist of commit db9bba7 (Results),
alone on the machine apart from a ``.ci/run``, with the same command. The
large ``aly_mmse`` has no netlist of this RTL.

With ``rst_n`` held high (``dv/netlist/run.sh <netlist> <unit> <folder>
none``) the check failed on ``aly_pm``, ``aly_cfg`` and ``aly_wr`` of the
large build, with 40, 88 and 24 unknown control output samples, as it
should.

Results
~~~~~~~

The ``aly_pm`` runs below are of commit ``b686570``, whose ``syn/constraint.sdc``,
``syn/config.mk`` and ``syn/clock_reference.tcl`` refer the port delays to
the unit's own clock tree after CTS (see Clock reference). Its RTL is that
of commit ``e8ae259``. The flow synthesized each unit in the first steps
of ``scripts/pnr.sh`` and did not take the netlists of
``scripts/synth.sh``. Cells and area count standard cells (with buffers,
hold cells and tie cells, without fillers and tap cells) and macros of the
routed unit, and utilization is that area over the core area. Slack is the
worst after detailed route, on extracted wires. Peak memory is the largest
peak resident memory of one flow step, which was detailed route. The flow
time is the sum of the flow's steps from synthesis to detailed route, on
two cores, with ``nice -n 10``, on a machine shared with up to seven
synthesis runs of higher priority at a load average near 20. Every run was
started with at least 8 GB of memory available and under a limit of
7,000,000 kB (``NUM_CORES=2 ALY_PNR_MEMORY_KB=7000000``).

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - area (µm²)
     - utilization
     - routed nets
     - unrouted
     - DRC
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - flow time (min)
     - peak memory (GB)
     - netlist reset
     - commit
     - command
   * - ``aly_pm``
     - large
     - 6,243
     - 760
     - 42.1%
     - 6,488
     - 0
     - 0
     - +89
     - +24
     - +208
     - +8.9
     - 128
     - 2.4
     - pass
     - ``b686570``
     - ``scripts/pnr.sh large <work> aly_pm``
   * - ``aly_pm``
     - small
     - 5,421
     - 661
     - 41.9%
     - 5,653
     - 0
     - 0
     - +91
     - +26
     - +207
     - +7.4
     - 58
     - 3.4
     - pass
     - ``db9bba7``
     - ``scripts/pnr.sh small <work> aly_pm``
   * - ``aly_cfg``
     - small
     - 19,452
     - 3,290
     - 48.7%
     - 19,458
     - 0
     - 0
     - +3.5
     - +27
     - +56
     - +0.1
     - 170
     - 5.9
     - pass
     - ``db9bba7``
     - ``scripts/pnr.sh small <work> aly_cfg``

The large ``aly_pm`` routes every net with no DRC violation and meets
setup and hold at both corners, so it passes. It ran in one work folder in
two parts. The flow's own targets ran through placement on commit
``823f12c`` and CTS on ``b686570``, which differ only in
``syn/clock_reference.tcl``, whose first version stopped CTS because the
step erases ``SDC_FILE``. ``scripts/pnr.sh`` then found those steps done
and ran global and detailed route, the timing and the reset check.

After CTS the 513 registers of the large ``aly_pm`` see 161.4 to 176.9 ps
of insertion delay at the slow corner, and the reference register 167.6 ps
(93.1 ps at the fast corner). The repair after CTS found no setup
violation and 11 hold violations (worst −6.9 ps, on ``unit_gate_open``),
and added 9 hold buffers. The worst setup path after route is still a
``unit_gate_open`` output, now at +89.2 ps: 144.2 ps of insertion delay at
the launching flop against 147.5 ps at the reference, then 107.5 ps from
clock to output, 43.4 ps in a hold buffer and 63.1 ps in an inverter and
the output buffer. The hold buffer is there because the output must hold
for 70 ps after the unit's own edge at the fast corner, and the same
outputs give the worst hold slack (+8.9 ps). The detailed router needed
four iterations (1,479, 120, 41 and 0 violations) and 61 minutes.

The small ``aly_pm`` was run again on commit ``db9bba7``
(``NUM_CORES=2 ALY_PNR_MEMORY_KB=5000000 nice -n 10 scripts/pnr.sh small
<work> aly_pm``, from 16:16 to 17:16 UTC at a load average near 12). Its
RTL, ``syn/constraint.sdc`` and ``syn/clock_reference.tcl`` are those of
``b686570``, and ``syn/config.mk`` differs only in a setting for the large
``aly_mmse``. It routes every net with no DRC violation and meets setup
and hold at both corners, so it passes. The logs of detailed placement,
CTS and global route are those of the stopped run on ``b686570`` but for
run times and paths. The 458 registers see 181.6 to 192.0 ps of insertion
delay at the slow corner and the reference register 186.8 ps (96.9 ps at
the fast corner), and the repairs after CTS and global route found no
setup violation and added 7 and 1 hold buffers. The worst setup path is
again a ``unit_gate_open`` output (+91.2 ps), and the worst hold path at
the fast corner ends at ``pm_cfg_gate_open[4]`` (+7.4 ps).

The detailed router left 1,306, 109 and 48 violations after its three
optimization iterations, 4 after the guide-tile iterations (one M2
end-of-line and three M2 end-of-line keep-out) and none after the
stubborn-tile iteration, in 40 minutes. The large ``aly_pm`` of
``b686570`` went through the same course (1,479, 120, 41 and 0). The
736 violations seen when the earlier run was stopped were the count at
70% of the second iteration, after two of its four batches, and this run
passed the same count at the same point. That run was slow, not failing.
It spent 27 minutes between 30% and 40% of the second iteration, where
this run spent 1.5 minutes. The cause of that delay was not found, and
the load on the machine at that time was not recorded. Because the
routing did not fail, ``syn/config.mk`` and ``syn/constraint.sdc`` were
left unchanged.

The small ``aly_cfg`` was run on commit ``db9bba7`` under the same limit,
on two cores with ``nice -n 10``, while one other flow and several
simulation jobs ran beside it (load average near 12). Its ``syn/`` files
differ from those of ``b686570`` only in a setting of the large
``aly_mmse``, and its RTL is that of ``e8ae259`` (12,479 synthesized
cells, as in synthesis). It routes every net with no DRC violation and
meets setup and hold at both corners, so it passes, though by little. The
worst setup path (+3.5 ps at the slow corner) runs from the ``rst_n`` input
through the AND gate to ``s_axil_arready``, which ``aly_cfg`` gates with
reset. The worst hold path (+0.1 ps at the fast corner) ends at the data
pins of a register-file macro of the job ring, whose single Liberty view is
used at both corners.

After CTS the 3,212 registers see 218.8 to 275.2 ps of insertion delay at
the slow corner, and the reference register 253.3 ps (151.6 ps at the fast
corner). The repair after CTS found no setup violation and 2,486 hold
endpoints, and added 771 hold buffers. Global route left no overflow, and
its repair added 5 more hold buffers. Pin access took 23 minutes in global
route and 19 minutes again at the start of detailed route, out of
26 minutes and 131 minutes for the two steps. The detailed router needed
seven iterations (3,665, 332, 160, 8, 3, 3 and 0 violations). The first
two took 36 and 43 minutes, and the last three violations (two M1 and one
M3 spacing) took the guide-tile iterations and one stubborn-tile iteration
of about 12 minutes. The router's memory is in Router memory.

On commit ``e8ae259``, with the port delays referred to the ideal edge, the
large ``aly_pm`` routed with no violation and met hold, but missed setup at the
slow corner by 16.6 ps on these outputs (−39.9 ps after CTS), because the
launching flop saw 164 ps of insertion delay and the port delay none. That
run had 6,605 cells, 787 µm² and 43.6% utilization, and took 68 minutes.

Placement results
~~~~~~~~~~~~~~~~~

The small build's ``aly_wr`` and ``aly_llr`` were run to detailed
placement on commit ``db9bba7``, one at a time in one work folder, with
the command below, which also names ``aly_lin`` and ``aly_rd`` (see the
end of this section). Their RTL is that of ``e8ae259``, the
commit of their synthesis rows. Each unit is timed at both corners with
ideal clocks, on wires estimated from the placement, and before any hold
repair. Cells, area and utilization are counted as in the routed table.
The flow time is the sum of the flow's steps from synthesis to detailed
placement, and the peak memory is the largest peak resident memory of one
step.

.. code-block:: sh

   ALY_PNR_STAGE=place NUM_CORES=2 ALY_PNR_MEMORY_KB=5000000 nice -n 10 \
     scripts/pnr.sh small <work> aly_wr aly_llr aly_lin aly_rd

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - area (µm²)
     - utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - flow time (min)
     - peak memory (GB)
     - netlist reset
     - commit
     - command
   * - ``aly_wr``
     - small
     - 31,518
     - 5,222
     - 40.7%
     - −78
     - +43
     - +2.8
     - −14
     - 26
     - 0.9
     - pass
     - ``db9bba7``
     - ``ALY_PNR_STAGE=place scripts/pnr.sh small <work> aly_wr``
   * - ``aly_llr``
     - small
     - 58,951
     - 7,500
     - 39.5%
     - −51
     - +46
     - +80
     - −14
     - 46
     - 1.2
     - pass
     - ``db9bba7``
     - ``ALY_PNR_STAGE=place scripts/pnr.sh small <work> aly_llr``
   * - ``aly_lin``
     - small
     - 81,686
     - 10,297
     - 39.1%
     - −97
     - +48
     - +201
     - −6.2
     - 49
     - 1.4
     - pass
     - ``d75a6ff``
     - ``ALY_PNR_STAGE=place scripts/pnr.sh small <work> aly_lin``

``aly_wr`` misses setup at the slow corner on two outputs, so it fails.
``m_axi_bready`` misses by 78.3 ps on a path from the ``gate_open`` input
through one AND gate (``aly_wr_issue``). With 400 ps of input delay on
``gate_open`` and the default 2,400 ps of output delay on
``m_axi_bready``, the path has 100 ps after the setup uncertainty, and
the input and output buffers that the flow places on every port take
99.8 ps of it (38.4 ps and 61.4 ps). ``busy`` misses its 2,200 ps output
budget by 46.8 ps, on a path of twelve cells from ``u_packer1/mark_q``
that includes a buffer from placement (40.0 ps) and the output buffer
(31.0 ps). The synthesized netlist, which has no port buffers, met the
clock by +70.0 ps. At the fast corner the same ``m_axi_bready`` path
meets setup by 2.8 ps. The worst hold slack before repair is −14.2 ps at
the fast corner, at a read address of a ``fakeregfile_32x46`` macro, whose
Liberty model asks for 50 ps of hold.

``aly_llr`` misses setup at the slow corner by 51.2 ps on one path, so
it fails. The path runs from the ``llr_wr_ready`` input through two gates
to the ``array_llr_ready`` output, whose budget pair (900 ps in, 1,800 ps
out) leaves it 200 ps after the setup uncertainty. The port buffers take
71.2 ps of it and a buffer from placement 45.0 ps. The synthesized netlist
met the clock by +77.5 ps. The worst hold slack before repair is −14.0 ps
at the fast corner, on ``llr_wr_item`` outputs that leave a flop through
the output buffer alone and must hold for 70 ps.

In all three units the failing paths end at an output port, after a path
from an input port or a long decode, and each carries port buffers that
synthesis did not see. Paths from flop to flop keep a wide margin at the
slow corner (+1,392.8 ps in ``aly_wr`` and +974.6 ps in ``aly_llr``, from
``report_checks`` on the placed database). ``syn/constraint.sdc`` was left
unchanged, because its budgets are shared by the units on both sides of
each boundary.

``aly_lin`` misses setup at the slow corner by 97.2 ps, with a total of
−14,421.8 ps over its failing endpoints, so it fails. The worst path runs
from the read pointer of its output FIFO (``u_out_fifo/read_ptr_q``)
through the FIFO's read multiplexer to the ``lin_disp_item`` outputs, a
registered output by the SDC, so every bit of the item shares the
shortfall. Its run was started beside the others and stopped by hand in
global placement for lack of time, then resumed in the same work folder on
commit ``d75a6ff`` (the RTL and ``syn/`` files of ``db9bba7``), from the
synthesis and floorplan of the first run. Its flow time counts the steps
of both runs.

``aly_wr`` and ``aly_llr`` ran at a load average near 11, and all three
units took their peak memory in global placement. ``aly_rd`` was not
started, for lack of time.

Router memory
~~~~~~~~~~~~~

The detailed router cuts the die into workers of 7 × 7 global-route cells
(about 4 µm square on ASAP7) and routes them in four checkerboard batches
in each iteration. A finished worker keeps its nets and its own
design-rule checker until the whole batch has finished, because the
results are written back batch by batch. The router therefore grows
through the first quarter of an iteration and then levels off, and its
peak follows the number of instances in a quarter of the die. Pins and
violations add little to it.

The traces below show this. The figures are the resident memory that the
router prints at every tenth of its first iteration (``5_2_route.log``).
The ``aly_pm`` run of ``e8ae259`` was stopped by the memory guard at 50%,
and the ``aly_cfg`` run of ``d30ff0d`` at 20%. The ``aly_pm`` run of
``b686570`` has the same die. The small ``aly_cfg`` of ``db9bba7`` ran to
the end.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - commit
     - instances
     - workers (per batch)
     - before routing (GB)
     - 10%
     - 20%
     - 30%
     - 40%
     - 50%
   * - ``aly_pm``
     - large
     - ``e8ae259``
     - 6,998
     - 144 (36)
     - 0.58
     - 1.18
     - 1.64
     - 1.76
     - 1.77
     - 1.70
   * - ``aly_pm``
     - large
     - ``b686570``
     - 6,636
     - 144 (36)
     - 0.54
     - 1.17
     - 1.62
     - 1.74
     - 1.74
     - 1.67
   * - ``aly_pm``
     - small
     - ``db9bba7``
     - 5,789
     - 121 (25 to 36)
     - 0.52
     - 1.05
     - 1.43
     - 1.51
     - 1.57
     - 1.63
   * - ``aly_cfg``
     - large
     - ``d30ff0d``
     - 16,907
     - 441 (110)
     - 0.81
     - 1.78
     - 3.36
     - stopped
     - stopped
     - stopped
   * - ``aly_cfg``
     - small
     - ``db9bba7``
     - 20,435
     - 441 (110)
     - 0.88
     - 1.77
     - 3.51
     - 4.44
     - 4.46
     - 4.57

Up to 20% the router grew by 37 MB for every finished worker of ``aly_pm``
and by 29 to 30 MB for every one of ``aly_cfg``. The small ``aly_cfg`` did
not level off after the first quarter, though. It reached 4.44 GB at 30%,
then grew more slowly to 4.74 GB at 60% and 5.22 GB at the end of the
first iteration, for which the router gave a peak of 5.58 GB. The second
iteration peaked at 6.03 GB, and the step as a whole at 6,176,072 kB
resident and 6,415,732 kB virtual (``VmPeak``), 0.58 GB under the limit.
Later iterations stayed between 5.4 and 5.8 GB, the stubborn-tile
iteration with three violation boxes included.

In the ``e8ae259`` run the peak of ``aly_pm`` came later, in the
stubborn-tile iterations that repair the last four violations (M2
end-of-line). These iterations route
the box around every violation nine times, with three costs for design
rules and three for markers, and keep all nine workers until the batch
ends. The router reached 3.59 GB there, against 1.77 GB in the first
iteration, so this part grows by about 0.45 GB for every violation box
left, whatever the size of the die. This did not show in the small ``aly_cfg``, whose three boxes took its
router from 5.43 GB to 5.59 GB.
The ``b686570`` run of ``aly_pm`` left no violation for these iterations
(1,479, 120, 41 and 0 after its four iterations), and its router peaked at
2.45 GB in the second iteration, 2.51 GB for the whole step. The first
attempt at ``aly_cfg``, on an earlier commit whose logs were not kept, met a 6,000,000 kB limit in its second iteration,
which agrees with the 6.4 GB of virtual memory of the small ``aly_cfg``
there. The limit is set
with ``ulimit -v`` and so counts virtual memory, but the virtual size of
the ``aly_pm`` router stayed within 0.25 GB of its resident size. A larger
die, a lower utilization or a wider pin spacing would not lower the
first-iteration peak, because a batch holds a quarter of the instances
however they are spread, so ``syn/config.mk`` has no setting of its own
for ``aly_cfg``. To route it you need about 6.5 GB free for the router.

The small ``aly_pm`` of ``db9bba7`` peaked at 2.07 GB in its first
iteration and 2.34 GB in its second. Its stubborn-tile iteration started
at 1.83 GB with four M2 violations left and took the router to 3.46 GB,
about 0.41 GB for every violation box. The Results table gives the same
peak as 3.4 GB, because the flow counts it in units of 1,024 MB.

The first-iteration peak comes to 0.32 to 0.36 MB per cell of the synthesized netlist
in ``aly_pm`` (2.07 GB at 80% of the first iteration for its 5,805 cells
in the ``d30ff0d`` run), because placement adds tap cells, buffers and
hold cells to them. The small ``aly_cfg`` took 0.45 MB per synthesized
cell in its first iteration (5.58 GB for 12,479 cells) and 0.48 MB over
the whole step. The router estimate in the table below applies
0.35 MB per cell and leaves out the late iterations, so it is low by at
least a quarter. By that rate every unit from ``aly_wr`` up needs more
than the 7,000,000 kB that one run may take here, and every unit from the
small build's ``aly_llr`` (about 21 GB) up comes near or past the 24 GB of
the machine.

Not run
~~~~~~~

The units below have not been routed. Their best figure is the
worst setup slack of synthesis at the slow corner, with ideal clocks. The
figures of commit ``e8ae259`` come from ``scripts/synth.sh <build> <work>
<unit>`` with the current SDC, and the others from the synthesis results
table above, on the commits and SDC stated there. The small build's
``aly_wr``, ``aly_llr`` and ``aly_lin`` were also placed and timed with
``ALY_PNR_STAGE=place`` (Placement results). No other unit was placed,
because one flow run at a time was allowed on the shared machine and the
time for runs ended.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - synthesis slack (ps)
     - router estimate, first iteration (GB)
     - synthesis commit
     - reason
   * - ``aly_cfg``
     - large
     - 12,584
     - +1,444
     - 4.3
     - earlier, see the synthesis table
     - not run on ``e8ae259``, ``b686570`` or ``db9bba7``, for lack of time behind ``aly_pm`` and the small ``aly_cfg`` (170 minutes of flow time)
   * - ``aly_wr``
     - large
     - 26,633
     - +1,504
     - 9.1
     - ``d30ff0d``, 600 ps output delay
     - router expected past the 7,000,000 kB limit of a run
   * - ``aly_llr``
     - large
     - 105,547
     - +1,238
     - 36
     - ``d30ff0d``, 600 ps output delay
     - router expected past the memory of this machine
   * - ``aly_rd``
     - large
     - 135,134
     - +1,285
     - 46
     - ``d30ff0d``, 600 ps output delay
     - router expected past the memory of this machine
   * - ``aly_lin``
     - large
     - 152,167
     - +43.1
     - 52
     - ``e8ae259``
     - router expected past the memory of this machine
   * - ``aly_idft``
     - large
     - 174,775
     - +110.3
     - 60
     - ``e8ae259``
     - router expected past the memory of this machine
   * - ``aly_white``
     - large
     - 193,438
     - −340.7
     - 66
     - ``e8ae259``
     - router expected past the memory of this machine, and misses the clock in synthesis
   * - ``aly_qr``
     - large
     - 1,097,575
     - +313
     - 375
     - earlier, see the synthesis table
     - router expected past the memory of this machine, to be split into its steps
   * - ``aly_mmse``
     - large
     - 1,317,896
     - +240
     - 450
     - earlier, see the synthesis table
     - router expected past the memory of this machine, to be split into its steps
   * - ``aly_kb_array``
     - large
     - not synthesized (one ``aly_kb`` engine 1,352,451)
     - −1,639 (one engine)
     - 462 per engine
     - earlier, see the synthesis table
     - router expected past the memory of this machine, and misses the clock
   * - ``aly_wr``
     - small
     - 30,012
     - +70.0
     - 10
     - ``e8ae259``
     - router expected past the 7,000,000 kB limit of a run
   * - ``aly_llr``
     - small
     - 60,669
     - +77.5
     - 21
     - ``e8ae259``
     - router expected past the memory of this machine
   * - ``aly_lin``
     - small
     - 85,337
     - +68.7
     - 29
     - ``e8ae259``
     - router expected past the memory of this machine
   * - ``aly_rd``
     - small
     - 86,395
     - +74.5
     - 30
     - ``e8ae259``
     - router expected past the memory of this machine
   * - ``aly_qr``
     - small
     - 275,611
     - +30.0
     - 94
     - ``e8ae259``
     - router expected past the memory of this machine
   * - ``aly_mmse``
     - small
     - 387,917
     - +405
     - 133
     - earlier, see the synthesis table
     - router expected past the memory of this machine
   * - ``aly_kb_array``
     - small
     - 464,294
     - +1,249
     - 159
     - earlier, see the synthesis table
     - router expected past the memory of this machine

The glue of ``aly_top`` (reset synchronizer, stream forks and clock gates)
is not placed, and no path between units is timed end to end. The
top-level test on the netlist has not been run, because ``aly_top`` is not
synthesized as one netlist.

Power
-----

OpenSTA computes the power of each unit of the small build from the unit's
synthesized netlist and the switching activity of a replay of that netlist
at one-third load. The activity comes from the top-level test
``power_one_third``. The top-level testbench, built with ``ALY_TRACE=1``,
writes the signals at the top of every unit to a VCD
(``dv/power/units.vlt``), and ``dv/power/replay.py`` turns that trace into
one stimulus file per unit, with every change of every input port at its
own time. The clock input of a unit is recorded like its other inputs, so
the netlist is clocked by the gated clock that ``aly_pm`` gives it
(``unit_clk``) and sees no edge while its gate is closed. The clock changes
of a trace step are written first and the data changes 100 ps later, so an
edge samples the values from before it, as in the RTL run. The gate-level
replay of ``dv/power/netsim.cpp`` runs each netlist from its stimulus, and
OpenSTA reads the netlist, the Liberty files and the replay's activity as
a SAIF file and reports the power.

The K-best array is synthesized as three tops (``aly_kb_dispatch``, one
``aly_kb`` engine and ``aly_kb_collect``), so each is replayed from its own
scope inside ``u_kb_array`` and reported on its own line. The dispatcher
and collector run on the ungated clock, and the engine on its gated
``engine_clk``. When all three are covered, the script adds a line
``aly_kb_array`` with their sum, which is the whole array of the small
build because it has one engine. A last line gives the total of every
unit.

You run it from the repository root with the work folder of a small-build
``scripts/synth.sh`` run, because netlists are not committed:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make power NETLISTS=<work>

Without ``NETLISTS``, ``make power`` first synthesizes the units missing
from ``build/syn/small`` and then uses that folder. It calls
``scripts/power.sh``, which takes the netlist folder, a work folder and,
optionally, the units:

.. code-block:: sh

   ALY_POWER_JOBS=2 scripts/power.sh <work> build/power aly_wr aly_llr

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``ALY_POWER_JOBS``
     - 1
     - netlists replayed at once
   * - ``ALY_POWER_CYCLES``
     - 0 (every cycle)
     - cycles replayed from the start of the trace
   * - ``ALY_POWER_SEED``
     - 0
     - seed of ``power_one_third``
   * - ``ALY_POWER_TIMEOUT``
     - 14,400
     - seconds allowed for one netlist replay
   * - ``ALY_POWER_TRACE``
     - none
     - VCD of an earlier traced run of the same test and seed, used instead
       of a new build and RTL run, with its ``rtl.log`` beside it
   * - ``ALY_POWER_REUSE``
     - 0
     - 1 keeps the report of a unit whose netlist, stimulus and
       ``netsim.cpp`` are those of its last run in the same work folder

The script fails if a unit has no netlist, if the RTL run fails or the
given trace is not that of a passing run, or if a unit's ports are missing
from the trace. A unit fails if its replay fails, if its outputs fail the
check described under Gate-level replay, or if its power report is
incomplete. A report is incomplete when one of its six groups (Sequential,
Combinational, Clock, Macro, Pad and Total) is missing or does not parse as
four numbers, when OpenSTA reports an error, or when more than 1% of the
pins have no activity from the replay. ``make power`` names all 11 units,
so it passes only when every unit is covered. The script still prints
every unit that finished.

Activity
~~~~~~~~

``power_one_third`` runs one slot at one third of the build's PRB limit.
For the small build that is a paced CP-OFDM job of 35 PRB (420
subcarriers), 2 layers, 256-QAM, K = 8 and G = 2 with 12 data symbols. Each
symbol is credited at the start of its symbol period of 11,893 cycles, and
a slot lasts 14 periods. ENGINE_MODE is 0, GATE_EN is set, PM_IDLE is 16
and the memory model inserts 10% wait states. The test checks every LLR
byte against the model and is part of ``make test`` for the small build.

Gate-level replay
~~~~~~~~~~~~~~~~~

``dv/power/netsim.py`` reads the netlist through Yosys (``write_json``),
flattens its kept submodules and writes a table model of it:

* every combinational cell is a truth table per output, computed from the
  ``function`` of its output pins in the typical-corner Liberty files,
* a flop follows its ``ff`` group (``clocked_on``, ``next_state`` and the
  asynchronous ``clear`` and ``preset``), and a latch its ``latch`` group,
* the integrated clock gate ``ICGx1`` follows its state table and latches
  the enable while the clock is low,
* the register-file and SRAM macros behave as in
  ``dv/netlist/aly_macro_models.v``.

At every time of the stimulus, ``netsim.cpp`` applies the changed inputs
and evaluates the cells whose inputs changed, in order of logic level.
Every flop and macro whose clock rose then samples its inputs, all of them
update together, and the logic settles again. The replay has no delays, so
paths of different length cause no glitches. The inputs of a unit do change
100 ps after its clock edge, so an output that depends on an input through
logic can pulse for those 100 ps (see Results). A net counts one toggle
when it ends a time step on a new value, which is what a VCD of the same
simulation would hold, and its time at 1 gives its duty. ``netsim.py`` then
gives every pin of every cell the toggle count and time at 1 of its net and
writes the SAIF file, which OpenSTA reads with ``read_saif``. The model is
built in one step and needs no compiler run per unit. The replay itself is
compiled once per run.

The replay has two states, and every flop and macro word starts at 0.
``rst_n`` is low from time 0 of the trace until cycle 31, and the first
evaluation applies it, so every flop with asynchronous set or reset holds
its reset value from the start. A four-state simulator would differ only on
flops without reset and on macro words that are read before they are
written, which it holds at X until they are loaded. OpenSTA counts half a
toggle for a change from X, where the replay counts one toggle or none,
and it leaves the X time out of the duty. This matters only until every
such flop and word has been loaded, early in the first data symbol, and in
the 3,000-cycle check below it moved the totals by 0.01%.

The replay was checked against the Icarus Verilog path of commit
``7316cf3`` on ``aly_pm`` and ``aly_cfg`` over the first 3,000 cycles of
the same trace, with both simulations fed the same stimulus files. The
Icarus path ran the netlist on the cell models that Yosys writes from the
Liberty files and a hand-written ``ICGx1`` model, dumped every net to a
VCD and gave it to OpenSTA with ``read_vcd``. Every toggle count of the
nets at the top of each netlist agrees, except on nets that Icarus held
at X for a time, and the totals agree to 0.01%:

.. list-table::
   :header-rows: 1

   * - unit
     - nets compared
     - equal toggle counts
     - differing nets, every one X in Icarus for a time
     - total, Icarus (µW)
     - total, replay (µW)
   * - ``aly_pm``
     - 2,481
     - 2,460
     - 21
     - 202.227
     - 202.240
   * - ``aly_cfg``
     - 2,636
     - 2,296
     - 340
     - 3,373.850
     - 3,374.053

The replay of that window is

.. code-block:: sh

   ALY_POWER_CYCLES=3000 ALY_POWER_TRACE=<trace> scripts/power.sh <work> build/power aly_pm aly_cfg

The Icarus path also showed an error of its own. The trace lists the
changes of a time step in no fixed order, and its stimulus files kept that
order, so where a data change came first its testbench applied the clock
edge after it, 100 ps late, and the flops sampled the new data. Both
simulations above were given the stimulus files of the replay, which put
the clock changes first. In the first 3,000 cycles, 866 of the 3,000 rising
edges of ``aly_pm`` and 46 of those of ``aly_cfg`` came after data changes
of their own step in the old stimulus files. The size of this error in the
power figures of earlier commits was not measured.

Every replay is also checked against the RTL run. ``replay.py`` counts the
toggles of every output bit of the unit in the trace, and ``netsim.py``
compares them with the toggles of the same output in the replay. The RTL
run starts its flops and memories from random values
(``+verilator+rand+reset+2``), where the replay starts from zero, so a
counter bit or the first load of a register can differ by a toggle, and a
bit that synthesis tied to a constant toggles in the RTL run while random
storage behind it is read out. 171 unused bits of ``lin_disp_item``, for
example, toggle 15 times each in the RTL run and never in the replay. A
unit fails when the total toggles of its outputs differ from the RTL run by
more than 10%. The results below give the figures of every unit.

The replay replaces Icarus, which ran the ``aly_qr`` netlist of commit
``e8ae259`` at 0.1 to 0.2 cycles per second while a data symbol flowed
through it. Verilator was tried first on the netlist of ``aly_pm``, with
the cell models that Yosys writes from the Liberty files and SAIF tracing
of every net. It wrote 7.2 MB of C++ for the 5,010 cells, and the compiler
had not finished with it after 15 minutes on the shared machine, when it
was stopped. The netlists of ``aly_qr``, ``aly_mmse`` and ``aly_kb`` are 55
to 76 times larger, so they could not have been compiled in the time
available.

OpenSTA reads the typical-corner Liberty files (0.7 V, 25 °C) and the macro
Liberty files, takes the 3.0 ns period from the SDC and annotates every pin
from the SAIF file, the clock pins included. The figures therefore leave
out the following:

* the clock tree, because the netlists are taken before CTS and their
  clock nets are ideal (the Clock group is zero in every report),
* wire capacitance, because nothing is placed, so switching power counts
  pin capacitance only,
* glitches, because the replay has no delays,
* the glue of ``aly_top``.

The power of the register-file and SRAM macros comes from the platform's
fake macro Liberty files, which are placeholders. They charge a fixed
energy for every clock edge of a macro, whether it is read or not.

Results
~~~~~~~

The netlists come from ``scripts/synth.sh small`` on commit ``7316cf3`` for
every unit except the ``aly_kb`` engine, whose netlist comes from commit
``d1f54d0``. That commit adds the three area changes of the K-best level
and expansion stages and changes nothing outside the engine. The netlists
of the three synthesis folders were copied into one folder. The trace is
that of ``power_one_third`` with seed 0 in the testbench of commit
``7316cf3``, built with ``ALY_TRACE=1``. Its engine ports were compared
with a trace of the same test and seed in the testbench of commit
``d1f54d0`` by

.. code-block:: sh

   python3 dv/power/compare_traces.py <trace> <d1f54d0 trace> <netlist> aly_kb

Eight of the ten ports change alike throughout. ``disp_kb_vector`` differs
only in its first value and ``kb_coll_list`` in its first value and in one
value at cycle 528. Both RTL runs start their storage from random values,
drawn for different sets of variables, and these three values were not
traced further. Every other change of the engine ports agrees in time and
value, so the trace also serves the engine netlist of ``d1f54d0``. Every unit was replayed over the whole test,
166,775 cycles from time 0, which hold reset, register setup, the 12 data
symbols and the idle time up to the end of the 14th symbol period.

The table gives the power in µW. The units were measured by

.. code-block:: sh

   ALY_POWER_TRACE=build/power/top.vcd ALY_POWER_REUSE=1 scripts/power.sh <netlists> <work> <units>

in four runs, first the eight units whose netlists were ready, then
``aly_mmse``, ``aly_kb`` and ``aly_qr``, each with its own work folder. The
unit folders were then gathered into ``build/power`` and all 11 units
printed together by

.. code-block:: sh

   ALY_POWER_TRACE=build/power/top.vcd ALY_POWER_REUSE=1 make power NETLISTS=<netlists>

which kept every report, because the netlist, the stimulus and the
simulator source of each unit were those of its run. The first three runs
used the scripts of commit ``f524b45`` and the ``aly_qr`` run those of
``8e97452``, with the same ``netsim.cpp``. The output check of the units of
the first three runs was made afterwards on their kept activity by the
``netsim.py`` of ``8e97452``. Internal, switching and leakage power leave
out the macros, whose total is given on its own. Gate open is the fraction
of cycles with a rising edge on the unit's own clock.

.. list-table::
   :header-rows: 1

   * - unit
     - internal
     - switching
     - leakage
     - macros
     - total
     - gate open
   * - ``aly_cfg``
     - 1,320.0
     - 0.8
     - 2.7
     - 2,051.1
     - 3,374.6
     - 100% (ungated)
   * - ``aly_pm``
     - 199.1
     - 0.2
     - 0.8
     - 0.0
     - 200.0
     - 100% (ungated)
   * - ``aly_rd``
     - 2,044.8
     - 87.9
     - 11.5
     - 12,452.4
     - 14,596.6
     - 79.6%
   * - ``aly_qr``
     - 1,477.0
     - 546.4
     - 33.9
     - 18,562.4
     - 20,619.7
     - 12.3%
   * - ``aly_mmse``
     - 782.3
     - 17.3
     - 63.1
     - 4,873.4
     - 5,736.1
     - 12.2%
   * - ``aly_lin``
     - 257.4
     - 18.2
     - 14.0
     - 0.0
     - 289.6
     - 12.1%
   * - ``aly_kb_dispatch``
     - 1,857.7
     - 19.0
     - 4.3
     - 3,845.0
     - 5,725.9
     - 100% (ungated)
   * - ``aly_kb``
     - 3,156.9
     - 793.8
     - 58.9
     - 9,539.9
     - 13,549.5
     - 13.3%
   * - ``aly_kb_collect``
     - 582.8
     - 13.1
     - 1.2
     - 0.0
     - 597.1
     - 100% (ungated)
   * - ``aly_llr``
     - 398.5
     - 96.7
     - 8.6
     - 0.0
     - 503.8
     - 12.3%
   * - ``aly_wr``
     - 230.1
     - 10.0
     - 5.2
     - 4,226.1
     - 4,471.4
     - 12.4%
   * - ``aly_kb_array``, the three K-best tops
     - 5,597.4
     - 825.9
     - 64.4
     - 13,384.9
     - 19,872.5
     -
   * - total of the 11 units
     - 12,306.6
     - 1,603.4
     - 204.2
     - 55,550.3
     - 69,664.3
     -

The 11 units draw 69,664.3 µW, 55,550.3 µW of it in the placeholder
macro models. The register-file and SRAM macros of the platform charge a
fixed energy for every clock edge, read or not, so the macros of the
ungated ``aly_cfg`` and ``aly_kb_dispatch`` and of ``aly_rd``, which keeps
its gate open while a paced job waits for credit (79.6% of the cycles),
are charged on most cycles. The gated data-path units are open on 12.1%
to 13.3% of the cycles. ``aly_qr`` draws the most, 18,562.4 µW of its
20,619.7 µW in its 53 macros. The internal power of the flops is mostly
clock-pin power and follows the gate-open fraction. Switching power is
small because the netlists carry no wire capacitance.

The earlier figures, from netlists of commit ``e8ae259``, covered the first
3,000 cycles of the test only, in which the gated units were open on 57%
to 63% of the cycles, and ``aly_qr``, ``aly_mmse`` and ``aly_kb`` were not
covered. ``aly_lin``, for example, drew 1,315.2 µW there against
289.6 µW over the whole test.

The runs shared the machine with several synthesis runs. The eight smaller
units took 34 minutes in one job. ``aly_mmse`` took 14 minutes, ``aly_kb``
69 minutes, 50 of them in the replay with 1.9 billion cell evaluations, and
``aly_qr`` 30 minutes, 22 of them in the replay. Reading a netlist in Yosys
and OpenSTA's report took most of the time of the other units. The largest
process of these runs peaked at 3.3 GB, in the ``aly_kb`` run.

The output check of every unit is

.. list-table::
   :header-rows: 1

   * - unit
     - output bits with the RTL toggle count
     - output toggles, replay
     - output toggles, RTL run
     - difference
   * - ``aly_cfg``
     - 2,377 of 2,532
     - 44,916
     - 45,021
     - -0.23%
   * - ``aly_pm``
     - 37 of 37
     - 514,970
     - 514,970
     - +0.00%
   * - ``aly_rd``
     - 355 of 719
     - 754,798
     - 755,004
     - -0.03%
   * - ``aly_qr``
     - 325 of 597
     - 349,839
     - 350,125
     - -0.08%
   * - ``aly_mmse``
     - 904 of 1,092
     - 49,415
     - 51,057
     - -3.22%
   * - ``aly_lin``
     - 154 of 332
     - 40,588
     - 43,238
     - -6.13%
   * - ``aly_kb_dispatch``
     - 589 of 925
     - 353,078
     - 353,331
     - -0.07%
   * - ``aly_kb``
     - 285 of 1,111
     - 1,096,111
     - 1,097,699
     - -0.14%
   * - ``aly_kb_collect``
     - 1,271 of 1,418
     - 479,232
     - 479,371
     - -0.03%
   * - ``aly_llr``
     - 251 of 292
     - 318,831
     - 318,847
     - -0.01%
   * - ``aly_wr``
     - 242 of 362
     - 290,834
     - 290,798
     - +0.01%

``aly_pm`` agrees on every output bit. The differences of the others are of
the kinds described under Gate-level replay. Most differing bits are off by
one toggle over the whole test. ``aly_kb`` differs only on
``kb_coll_list``, on 826 of its 1,108 bits by one to three toggles, and
``aly_qr`` only on ``qr_disp_item``, while the control outputs of both
agree. The unused bits of ``mmse_lin_item`` and ``lin_disp_item`` differ by
up to 13 and 15 toggles. Two control outputs have one pulse more in the replay than in the RTL run:
``qr_disp_ready`` of ``aly_kb_dispatch`` (10,082 toggles against 10,080)
and ``array_llr_ready`` of ``aly_llr`` (10,086 against 10,084). Each pulse
is 100 ps wide and lies inside one trace step, at cycle 132,857 and
133,040. Both outputs depend on an input through logic, and in the replay
the unit's flops change at the clock edge while its inputs follow 100 ps
later, so the output passes through a value that the RTL run, where both
change in the same step, never shows. The replay counts such a pulse as
two toggles.

Results at G = 12
~~~~~~~~~~~~~~~~~

Odd seeds of ``power_one_third`` share each channel estimate across 12
subcarriers (G = 12) instead of 2. The seed also draws its own data, reset
length and wait states. The same netlists as above were
replayed with seed 1. The testbench, ``scripts/power.sh``,
``dv/power/replay.py``, ``netsim.py`` and ``netsim.cpp`` are those of commit
``db9bba7``, whose RTL is that of ``d1f54d0`` for the ``aly_kb`` engine and
that of ``7316cf3`` for every other unit (only checkers differ), so the trace
matches every netlist and needs no port comparison. The traced testbench ran
seed 1 with 340,187 checks in 166,765 cycles and passed. Every unit was
replayed over all of them, from time 0 through reset, register setup, the
12 data symbols and the idle time up to the end of the 14th symbol period.
As for seed 0, the figures hold no clock tree, no wire capacitance, no
glitches and no glue of ``aly_top``.

The ``aly_kb`` engine was measured by

.. code-block:: sh

   ALY_POWER_SEED=1 ALY_POWER_JOBS=2 scripts/power.sh <netlists> <work>/s1_kb aly_kb

which also built the traced testbench and wrote the trace. The other units
were measured from that trace by

.. code-block:: sh

   ALY_POWER_SEED=1 ALY_POWER_TRACE=<work>/s1_kb/top.vcd scripts/power.sh <netlists> <folder> <units>

in two runs beside the engine run, the first for the other nine units and
the second for ``aly_mmse`` alone. ``aly_mmse`` was stopped in the first
run while Yosys read its netlist, because that read and the OpenSTA run of
the engine held more than 4 GB together. The unit folders were gathered
into ``<work>/s1`` and all 11 units printed together by

.. code-block:: sh

   ALY_POWER_SEED=1 ALY_POWER_TRACE=<work>/s1_kb/top.vcd ALY_POWER_REUSE=1 ALY_POWER_JOBS=2 \
     scripts/power.sh <netlists> <work>/s1

which kept every report. The table gives the power of seed 1 in µW, with
the total and gate-open fraction of seed 0 from the table above beside it.
Gate open is the fraction of cycles with a rising edge on the unit's own
clock, which is what the clock gates let through.

.. list-table::
   :header-rows: 1

   * - unit
     - internal
     - switching
     - leakage
     - macros
     - total
     - gate open
     - total, seed 0
     - gate open, seed 0
   * - ``aly_cfg``
     - 1,319.9
     - 0.8
     - 2.7
     - 2,051.1
     - 3,374.6
     - 100% (ungated)
     - 3,374.6
     - 100% (ungated)
   * - ``aly_pm``
     - 199.1
     - 0.2
     - 0.8
     - 0.0
     - 200.1
     - 100% (ungated)
     - 200.0
     - 100% (ungated)
   * - ``aly_rd``
     - 1,997.0
     - 53.1
     - 11.5
     - 12,452.9
     - 14,514.4
     - 79.6%
     - 14,596.6
     - 79.6%
   * - ``aly_qr``
     - 1,081.6
     - 239.0
     - 34.2
     - 18,547.0
     - 19,901.7
     - 12.3%
     - 20,619.7
     - 12.3%
   * - ``aly_mmse``
     - 781.8
     - 16.9
     - 63.1
     - 4,872.8
     - 5,734.7
     - 12.2%
     - 5,736.1
     - 12.2%
   * - ``aly_lin``
     - 257.3
     - 18.2
     - 14.0
     - 0.0
     - 289.5
     - 12.1%
     - 289.6
     - 12.1%
   * - ``aly_kb_dispatch``
     - 1,857.0
     - 18.8
     - 4.3
     - 3,845.0
     - 5,725.2
     - 100% (ungated)
     - 5,725.9
     - 100% (ungated)
   * - ``aly_kb``
     - 3,091.5
     - 740.9
     - 59.2
     - 9,539.1
     - 13,430.7
     - 13.3%
     - 13,549.5
     - 13.3%
   * - ``aly_kb_collect``
     - 582.6
     - 13.1
     - 1.2
     - 0.0
     - 597.0
     - 100% (ungated)
     - 597.1
     - 100% (ungated)
   * - ``aly_llr``
     - 394.3
     - 92.9
     - 8.8
     - 0.0
     - 495.9
     - 12.3%
     - 503.8
     - 12.3%
   * - ``aly_wr``
     - 229.4
     - 9.9
     - 5.2
     - 4,222.4
     - 4,466.9
     - 12.4%
     - 4,471.4
     - 12.4%
   * - ``aly_kb_array``, the three K-best tops
     - 5,531.1
     - 772.8
     - 64.7
     - 13,384.1
     - 19,752.9
     -
     - 19,872.5
     -
   * - total of the 11 units
     - 11,791.5
     - 1,203.8
     - 205.0
     - 55,530.3
     - 68,730.7
     -
     - 69,664.3
     -

The 11 units draw 68,730.7 µW at G = 12, 933.6 µW less than at G = 2.
The gate-open fractions agree to the printed 0.1 percentage point, and the
macro power of every unit agrees to 0.1%. Most of the difference is in
``aly_qr``, whose internal and switching power fall from 2,023.4 µW to
1,320.6 µW. The switching power of ``aly_rd`` falls from 87.9 µW to
53.1 µW and that of the ``aly_kb`` engine from 793.8 µW to 740.9 µW. The
logic of ``aly_mmse`` draws almost the same at both groupings (799.6 µW and
798.7 µW of internal and switching power). Seed 1 also draws other data
than seed 0, so these differences are not due to G alone.

The output check of seed 1 is

.. list-table::
   :header-rows: 1

   * - unit
     - output bits with the RTL toggle count
     - output toggles, replay
     - output toggles, RTL run
     - difference
   * - ``aly_cfg``
     - 2,384 of 2,532
     - 44,947
     - 45,026
     - -0.18%
   * - ``aly_pm``
     - 37 of 37
     - 514,868
     - 514,868
     - +0.00%
   * - ``aly_rd``
     - 377 of 719
     - 441,278
     - 441,462
     - -0.04%
   * - ``aly_qr``
     - 286 of 597
     - 243,741
     - 244,104
     - -0.15%
   * - ``aly_mmse``
     - 925 of 1,092
     - 49,607
     - 50,509
     - -1.79%
   * - ``aly_lin``
     - 153 of 332
     - 40,780
     - 42,684
     - -4.46%
   * - ``aly_kb_dispatch``
     - 595 of 925
     - 251,539
     - 251,770
     - -0.09%
   * - ``aly_kb``
     - 522 of 1,111
     - 1,071,653
     - 1,072,245
     - -0.06%
   * - ``aly_kb_collect``
     - 1,393 of 1,418
     - 456,800
     - 456,817
     - -0.00%
   * - ``aly_llr``
     - 275 of 292
     - 313,363
     - 313,377
     - -0.00%
   * - ``aly_wr``
     - 191 of 362
     - 285,326
     - 285,301
     - +0.01%

The differences are of the same kinds as for seed 0. ``aly_kb`` differs
only on ``kb_coll_list`` (589 of its 1,108 bits, by up to three toggles)
and ``aly_qr`` only on ``qr_disp_item``. ``qr_disp_ready`` of
``aly_kb_dispatch`` and ``array_llr_ready`` of ``aly_llr`` again show one
100 ps pulse each that the RTL run does not (10,082 toggles against 10,080
and 10,086 against 10,084), and the unused bits of ``lin_disp_item`` differ
by up to 15 toggles.

Spread between seeds at G = 2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Seed 2 runs the same slot as seed 0 at G = 2 with other data, reset length
and wait states. It was traced with the testbench binary built by the
seed 1 run above, with the command line that ``scripts/power.sh`` uses,
and passed with 344,264 checks in 166,763 cycles:

.. code-block:: sh

   <work>/s1_kb/tb/Valy_top +test=power_one_third +seed=2 +trace=<work>/s2/top.vcd \
     +verilator+rand+reset+2 +verilator+seed+2 > <work>/s2/rtl.log
   ALY_POWER_SEED=2 ALY_POWER_TRACE=<work>/s2/top.vcd scripts/power.sh <netlists> <work>/s2 \
     aly_pm aly_cfg aly_kb_collect aly_kb_dispatch aly_wr aly_llr aly_lin aly_rd

Only the eight smaller units were replayed. ``aly_qr``, ``aly_mmse`` and
the ``aly_kb`` engine were not run for seed 2, for lack of time, so their
spread between seeds is not known.
The table gives the power of seed 2 in µW beside the total of seed 0.

.. list-table::
   :header-rows: 1

   * - unit
     - internal
     - switching
     - leakage
     - macros
     - total
     - gate open
     - total, seed 0
   * - ``aly_cfg``
     - 1,319.9
     - 0.8
     - 2.7
     - 2,051.1
     - 3,374.6
     - 100% (ungated)
     - 3,374.6
   * - ``aly_pm``
     - 199.1
     - 0.2
     - 0.8
     - 0.0
     - 200.0
     - 100% (ungated)
     - 200.0
   * - ``aly_rd``
     - 2,047.8
     - 89.4
     - 11.4
     - 12,453.4
     - 14,602.0
     - 79.6%
     - 14,596.6
   * - ``aly_lin``
     - 257.4
     - 18.2
     - 14.0
     - 0.0
     - 289.7
     - 12.1%
     - 289.6
   * - ``aly_kb_dispatch``
     - 1,857.6
     - 19.0
     - 4.3
     - 3,845.0
     - 5,725.8
     - 100% (ungated)
     - 5,725.9
   * - ``aly_kb_collect``
     - 582.7
     - 13.1
     - 1.2
     - 0.0
     - 597.0
     - 100% (ungated)
     - 597.1
   * - ``aly_llr``
     - 398.0
     - 96.0
     - 8.6
     - 0.0
     - 502.6
     - 12.3%
     - 503.8
   * - ``aly_wr``
     - 230.5
     - 10.0
     - 5.2
     - 4,231.7
     - 4,477.4
     - 12.5%
     - 4,471.4
   * - total of the eight units
     - 6,893.0
     - 246.7
     - 48.2
     - 22,581.2
     - 29,769.1
     -
     - 29,759.0

The eight units draw 29,769.1 µW at seed 2 against 29,759.0 µW at seed 0,
0.03% more. The largest changes are in ``aly_wr`` (+6.0 µW) and
``aly_rd`` (+5.4 µW), and no unit moves by more than 0.24% (``aly_llr``,
-1.2 µW). Every output check passed, with differences of
the kinds given for seed 0 (``aly_lin`` the largest at -4.18%), and
``qr_disp_ready`` and ``array_llr_ready`` show the same single 100 ps
pulse each.
