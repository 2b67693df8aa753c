Implementation
==============

The block is implemented unit by unit on the ASAP7 PDK with the stock
OpenROAD flow. Each unit is synthesized, placed and routed on its own from
one configuration (``syn/config.mk``) and one set of constraints
(``syn/constraint.sdc``), and the connections between units are timed in
OpenSTA with a timing model of every unit linked into the glue netlist. A
whole build is not synthesized or routed as one netlist, because both
builds are far past 40,000 cells (``aly_qr`` and each K-best engine of the large build hold over
a million).

Every figure in this document names the command that measured it and the
commit it came from, and it holds for the RTL of that commit. A row whose
commit is older than the current RTL of its unit gives figures of that
older RTL. The current RTL of ``aly_rd`` is that of 6ee7e67, of ``aly_qr``
that of 0097651, and of ``aly_wr``, ``aly_llr``, ``aly_lin`` and the K-best
dispatcher and collector that of 4354a8d.

Synthesis
---------

You run every unit of both builds from the repository root:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make synth

``make synth`` calls ``scripts/synth.sh <build> <work> [units]`` once per
build. Without named units it runs ``aly_cfg``, ``aly_pm``, ``aly_rd``,
``aly_wr``, ``aly_llr``, ``aly_lin``, ``aly_idft`` and ``aly_white`` (large
build only), ``aly_mmse``, ``aly_qr``, and the K-best array as its
dispatcher (``aly_kb_dispatch``), collector (``aly_kb_collect``) and one
engine (``aly_kb``). One engine netlist stands for every engine, because
the ``ENGINE`` parameter reaches no logic. A unit that fails does not stop
the others. The script then synthesizes the glue of the top and runs the
boundary check and the output check, and it fails if either check fails.
``make synth`` takes several hours on two cores.

To repeat one unit, name it:

.. code-block:: sh

   NUM_CORES=2 scripts/synth.sh large build/syn/large aly_qr

``ALY_NETLISTS="<run> ..."`` times the netlists of earlier work folders
with the current SDC instead of running the flow, a later folder winning
where two hold the same unit. ``ALY_CENSUS_ONLY=1`` stops after the census
of multipliers and flop groups, which takes seconds per unit.

The census comes from ``syn/area.py <build> <top> <out> [generic]``, which
runs one Yosys ``stat`` over the elaborated unit and lists its multipliers
by output width and its largest flop groups. With ``generic`` it also maps
the unit to generic gates and reports their count, which takes minutes.

Each unit leaves these files in the work folder:

.. csv-table::
   :header: "file", "contents"

   "``synth_<top>.log``", "flow log"
   "``reports/asap7/<build>_<top>/base/census.txt``", "multipliers with operand widths, largest flop groups"
   "``reports/asap7/<build>_<top>/base/synth_stat.txt``", "cells, area and macros"
   "``reports/asap7/<build>_<top>/base/timing_wc.txt``", "worst slack, worst slack per endpoint group, worst path of each group"
   "``summary.txt``", "one line per unit: cells, area, flop bits, macros, multipliers, worst slack and run time"
   "``models/<top>.lib``", "timing model of the unit at the slow corner, for the boundary check"
   "``boundary.txt``, ``boundary/``", "output of the boundary check"
   "``outputs.txt``, ``outputs/``", "output of the output check"

Configuration
~~~~~~~~~~~~~

``syn/config.mk`` reads the file list of the build, packages first, and
defines ``ALY_ASAP7``, which selects the library clock gate and the RAM
macros in the wrappers. The build's parameters reach the synthesized top
through ``VERILOG_TOP_PARAMS``, and a unit takes those it declares:

.. csv-table::
   :header: "build", "NUM_LAYERS", "NUM_ANTENNAS", "NUM_ENGINES", "KBEST_MAX", "PRB_LIMIT", "DFTS_EN"

   "large", 4, 8, 2, 16, 273, 1
   "small", 2, 4, 1, 8, 106, 0

The slang frontend is given ``--no-implicit-memories``, so unpacked arrays
become registers, never inferred memories. Note that this also hides a
flop array that should have been a RAM, which is why the census lists the
largest flop groups of every unit. Modules of more than 10,000 gate
equivalents are kept as hierarchy (``SYNTH_HIERARCHICAL``), so ABC maps one
module at a time. Before placement the reset tree is not buffered, so the
timing script disables recovery and removal checks.

Every ``aly_ram_1p`` and ``aly_ram_1r1w`` instance over 4,096 bits is built
from ASAP7 fake macros. A 1R1W wrapper uses the shallowest register file
that holds its depth (``fakeregfile_32x46``, ``fakeregfile_64x64`` or
stacked ``fakeregfile_128x64``), and a one-port wrapper uses
``fakeram7_256x32``. Every FIFO over 4,096 bits is an ``aly_fifo_ram``,
whose head entry sits in the RAM's output register. Smaller instances
become flops. The macros of the K-best engines are listed in
``units/aly_kb.rst``.

The wrappers assume that a macro holds its read data while it is not read,
that a one-port macro holds it through a write, and that a register file
returns the old data when one address is read and written in one cycle.
The platform's Verilog models of these macros do not, because they are
placeholders. Before tape-out the real macros must be checked against
these assumptions. The netlist checks use ``dv/netlist/aly_macro_models.v``,
which follow them.

Constraints
~~~~~~~~~~~

Each unit is timed on its own, so ``syn/constraint.sdc`` splits every cycle
that crosses a unit boundary between the two units. Unit outputs are
registered. A unit may spend 500 ps from its last flop to an output port
and 2,300 ps from an input port to its first flop, and 100 ps are left for
the wire. Every port except ``clk`` and the gated clock outputs of
``aly_pm`` (``unit_clk``) takes these delays:

.. csv-table::
   :header: "constraint", "value (ps)"

   "clock period", "3,000"
   "clock uncertainty, setup", 100
   "clock uncertainty, hold", 20
   "input delay, maximum", 600
   "input delay, minimum", 50
   "output delay, maximum", "2,400"
   "output delay, minimum", −50
   "wire allowance (``wire_max``)", 100

A port that cannot be registered takes a budget pair instead: an output
delay in the driving unit and an input delay in the receiving unit that add
up to the period. The pairs are listed once, in ``port_budgets`` of the
SDC. They cover readies decoded from the offered item or from several
flops, the gate open signals of ``aly_pm`` for the units that AND them into
their readies, and busy outputs decoded from many flops. Every other ready
and busy output of ``aly_wr``, ``aly_llr``, ``aly_lin`` and the K-best
array comes from a flop or a skid buffer, or is decoded in two gates from
the collector's own flops (``kb_coll_ready``, ``disp_coll_bypass_ready``),
and takes the default delays.

.. csv-table::
   :header: "driver output", "receiver", "output delay (ps)", "input delay (ps)"

   "``aly_kb`` ``disp_kb_ready``", "``aly_kb_dispatch``", "2,200", 800
   "``aly_qr`` ``rd_qr_re_ready``", "``aly_rd``, ``aly_white``", "1,450", "1,550"
   "``aly_qr`` ``rd_qr_chan_ready``", "``aly_rd``, ``aly_white``", "1,900", "1,100"
   "``aly_mmse`` ``rd_mmse_re_ready``", "``aly_rd`` (through the fork)", "1,600", "1,550"
   "``aly_mmse`` ``rd_mmse_chan_ready``", "``aly_rd`` (through the fork)", "1,900", "1,100"
   "``aly_idft`` ``mmse_idft_ready``", "``aly_mmse``", "1,900", "1,100"
   "``aly_white`` ``idft_white_ready``", "``aly_idft``", "1,800", "1,200"
   "``aly_white`` ``mmse_white_ready``", "``aly_mmse``", "1,800", "1,200"
   "``aly_rd`` ``cfg_rd_start_ready``", "``aly_cfg``", "2,200", 800
   "``aly_pm`` ``unit_gate_open``", "``aly_rd``, ``aly_qr``, ``aly_mmse``, ``aly_idft``, ``aly_white``, ``aly_kb``, the K-best array", "2,600", 400
   "``aly_rd``, ``aly_mmse``, ``aly_qr``, ``aly_white`` ``busy``", "``aly_pm``", "1,900", "1,100"
   "``aly_rd`` ``rd_cfg_credit_take_valid``", "``aly_cfg``", "1,900", "1,100"
   "reset synchronizer of ``aly_top``", "``aly_cfg`` ``rst_n``", "none", 400

The ``unit_busy`` bits of ``aly_pm`` follow the unit numbers of
``aly_pkg``, and a pair must move with them. The SDC has no multicycle
path. Its exceptions are the false path from the ``rst_n`` input of
``aly_top`` to the reset synchronizer, and the gated clock outputs of
``aly_pm``, which are clocks of the units they feed and take no output
delay. Their skew against the ungated clock must be balanced when
``aly_top`` is built.

Boundary check
~~~~~~~~~~~~~~

``scripts/synth.sh`` writes a timing model of every unit netlist at the slow
corner (``write_timing_model``, ``models/<unit>.lib``). ``scripts/boundary.py``,
run by ``make synth``, times the glue netlist of ``aly_top`` (or
``aly_top_small``) in OpenSTA with those models linked in, so every path
between units is timed from the driving flop to the receiving flop. Each
unit is clocked from the root clock, and the clocks are ideal. Paths
through the ``rst_n`` pins of the units are left out, because the reset
tree is built at placement and each unit holds those paths with the
``rst_n`` budget. The script reads a report of four named sections and
fails on any of these:

* a missing glue netlist or unit model
* an OpenSTA error or a ``check_setup`` warning
* a missing section or a line that does not parse
* an unconstrained endpoint that is not driven by a constant
* a negative slack at a top-level port
* any other path with less slack than the 100 ps wire allowance of the SDC

You can run it on the netlists of earlier folders:

.. code-block:: sh

   scripts/boundary.py small build/syn/small/boundary build/syn/small

.. csv-table:: Boundary check (``scripts/boundary.py``), unit netlists of 94657bb
   :header: "build", "endpoints", "worst slack (ps)", "worst path", "top inputs (ps)", "top outputs (ps)", "result"

   "small", "7,964 (454 driven by constants)", "+725.7", "``aly_rd`` ``rd_re_item[306]`` to ``aly_qr`` ``rd_qr_re_item[306]`` (373.0 ps in ``aly_rd``, 1,801.3 ps in ``aly_qr``)", "+1,282.9", "+341.7", "pass"
   "large", "not run", , , , , "no large unit netlists of this RTL"

The glue of ``aly_top`` is 3,526 cells (367 µm²) and that of
``aly_top_small`` 49 cells (5 µm²), both of 94657bb. The glue of
``aly_top`` is not timed, because the boundary check of the large build
needs every unit's netlist.

Output check
~~~~~~~~~~~~

``scripts/output_flops.py``, run by ``make synth`` and on its own by
``make outputs``, reads every unit netlist in Yosys and lists each output
of the top that passes logic after its last flop. Buffers, inverters and
tie cells do not count as logic. The ``s_axil`` READY outputs may pass one
gate with ``rst_n``, as ``interface.rst`` states. You can point it at
earlier netlists:

.. code-block:: sh

   make outputs-small NETLISTS=build/syn/small

On the small build the check passes: all 36 outputs of ``aly_top_small``
come from flops or constants, and the three ``s_axil`` READY outputs pass
one AND with ``rst_n``, in the unit netlists of 94657bb. The large build
was not checked.

.. code-block:: sh

   scripts/output_flops.py small <out> <work>

Synthesis results
~~~~~~~~~~~~~~~~~

Cells, area and macros come from ``synth_stat.txt``, flop bits are the
flop cells of the netlist, multipliers come from the census, and the slack
is the worst setup slack at the slow corner with the current SDC. Every
unit that has a netlist meets 333 MHz, and in each the worst path ends at a
port, as the budgets intend. Inside the units the margin is wider
(+351.6 ps in step 0 of the large ``aly_qr``, +675.0 ps in level 2 of the
large engine).

.. csv-table:: ``make synth`` (``scripts/synth.sh <build> <work> <unit>``), slow corner
   :header: "unit", "build", "cells", "area (µm²)", "flop bits", "macros", "multipliers", "worst slack (ps)", "worst path", "commit"

   "``aly_cfg``", "large", "12,482", "2,699", "3,210", 2, 0, "+74.9", "``rst_n`` to ``s_axil_arready``", "7316cf3"
   "``aly_pm``", "large", "5,805", 725, 513, 0, 1, "+35.3", "``unit_gate_open``", "7316cf3"
   "``aly_rd``", "large", "135,134", "18,126", "7,587", 8, 42, "+74.5", "``gate_open`` to ``m_axi_rready``", "7316cf3"
   "``aly_wr``", "large", "31,363", "5,090", "4,493", 12, 2, "+71.8", "``gate_open`` to ``m_axi_bready``", "7316cf3"
   "``aly_llr``", "large", "105,547", "12,833", "8,133", 0, 32, "+77.5", "``llr_wr_ready`` to ``array_llr_ready``", "7316cf3"
   "``aly_lin``", "large", "152,167", "18,524", "6,542", 0, 72, "+43.1", "``busy``", "7316cf3"
   "``aly_idft``", "large", "174,775", "43,389", "10,517", 80, 83, "+110.3", "``idft_white_item``", "7316cf3"
   "``aly_white``", "large", "193,438", "24,705", "11,499", 11, 59, "+57.5", "``white_qr_chan_item``", "7316cf3"
   "``aly_mmse``", "large", "1,117,534", "144,217", "37,716", 84, 296, "+24.7", "``rd_mmse_re_item`` to the result FIFO read enable", "2a1873c"
   "``aly_qr``", "large", "1,023,829", "130,654", "32,032", 80, 236, "+74.4", "``u_rotate`` stage register to ``rd_qr_re_ready``", "0097651"
   "``aly_kb_dispatch``", "large", "24,589", "4,181", "5,149", 2, 0, "+125.6", "``disp_coll_bypass_llr``", "7316cf3"
   "``aly_kb``", "large", "1,132,327", "163,843", "125,930", 66, 176, "+72.1", "``occupancy_q`` to ``busy``", "d1f54d0"
   "``aly_cfg``", "small", "12,479", "2,693", "3,210", 2, 0, "+74.9", "``rst_n`` to ``s_axil_arready``", "94657bb"
   "``aly_pm``", "small", "5,010", 635, 458, 0, 1, "+87.2", "``unit_gate_open``", "94657bb"
   "``aly_rd``", "small", "86,421", "12,602", "6,246", 8, 26, "+111.9", "``u_re.u_out`` read pointer to ``rd_re_item``", "94657bb"
   "``aly_wr``", "small", "31,740", "5,124", "4,593", 12, 2, "+373.6", "``wr_cfg_done_valid``", "94657bb"
   "``aly_llr``", "small", "70,973", "9,020", "7,651", 0, 16, "+387.8", "``llr_wr_valid``", "94657bb"
   "``aly_lin``", "small", "88,960", "11,053", "5,569", 0, 36, "+398.5", "``lin_disp_valid``", "94657bb"
   "``aly_mmse``", "small", "355,513", "45,011", "14,988", 14, 96, "+85.6", "``u_out_fifo`` read pointer to ``mmse_lin_valid``", "94657bb"
   "``aly_qr``", "small", "205,050", "29,429", "10,254", 53, 46, "+71.4", "``u_head_fifo`` read pointer to ``qr_disp_item``", "94657bb"
   "``aly_kb_dispatch``", "small", "30,218", "4,844", "5,727", 2, 0, "+125.6", "``u_bypass`` read pointer to ``disp_coll_bypass_llr``", "94657bb"
   "``aly_kb``", "small", "379,322", "55,047", "40,509", 26, 60, "+52.2", "``occupancy_q`` to ``busy``", "94657bb"

The large ``aly_qr`` took 71 minutes on three cores and the small one
11 minutes. The 12-entry rotation output keeps its triangles in the RAM
wrapper, which places 9 register-file macros in the large build.

The large ``aly_mmse`` keeps each product array of the apply, finish,
Gram and group inverse stages as its own module (``aly_mmse_products``),
so ABC maps no module above 78,000 generic cells. Its synthesis took
73 minutes on three cores.

The generic-cell account of ``aly_mmse`` (``syn/area.py``) gives
1,158,512 cells in the large build and 347,859 in the small build on
53fde11. The diagonal squares of G^−1 are formed on the weight
multipliers in the cycle in which they are idle, one ``aly_recip`` serves
every layer of the finish stage one layer per cycle, and the group inverse
keeps 8 multipliers.

The census counts 296 multipliers in the large ``aly_mmse`` and 96 in the
small one, after ``wreduce`` and with multipliers by a constant folded.
The Cholesky steps share their multipliers over the 6-cycle group
interval, and the ``aly_white`` apply stage shares one set between the
factor halves. Still at a duty of 1/6 are the 12 multipliers of the four
``aly_rsqrt`` instances of ``aly_mmse`` and 28 in ``aly_qr``. One
``aly_rsqrt`` cannot serve two steps, because two groups can ask for a
root in the same cycle.

Place and route
---------------

You run every unit of both builds from the repository root:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make pnr

``make pnr`` calls ``scripts/pnr.sh <build> <work> [units]`` once per
build, smallest unit first, and fails if either call fails. For each unit
the script runs the flow's ``route`` target (synthesis, floorplan,
placement, CTS, global and detailed route) under a virtual memory limit of
``ALY_PNR_MEMORY_KB`` (6,000,000 unless set). It then extracts the wires
with OpenRCX, times the unit at the slow (WC) and fast (BC) corners with
propagated clocks (``scripts/pnr_report.tcl``) and runs the netlist reset
check. ``scripts/pnr_table.py`` judges the unit. A unit passes when every
signal net with two or more pins is routed, the detailed router reports no
DRC violation, setup and hold slack are zero or more at both corners, and
the reset check passes. A missing report, an unparsed line or a flow that
stops fails the unit.

For a unit whose router does not fit in memory, you can stop after detailed
placement:

.. code-block:: sh

   ALY_PNR_STAGE=place NUM_CORES=2 scripts/pnr.sh small build/pnr/place aly_wr

The unit is then timed with ideal clocks on wires estimated from the
placement and judged on its worst setup slack and the reset check. Hold
is listed but not judged, because the flow repairs hold only after CTS.

Settings
~~~~~~~~

.. csv-table::
   :header: "setting in ``syn/config.mk``", "value", "reason"

   "``CORE_UTILIZATION``", 40, "room for buffers, hold cells and routing"
   "``PLACE_DENSITY``", 0.55, "spreads the cells for routing on ASAP7's tight pitch"
   "``MACRO_PLACE_HALO``", "2 2 (µm)", "keeps pin access to the macros clear"
   "``PLACE_PINS_ARGS``", "one track between pins", "``aly_pm`` has 2,481 pins, which do not fit its die edge at two tracks"
   "``TNS_END_PERCENT``", 100, "repair every violating endpoint"
   "``HOLD_SLACK_MARGIN``", "10 ps", "hold is repaired on estimated wires"
   "``CORNERS``", "WC, BC", "slow and fast libraries, the macros' single Liberty view at both"

Routing uses M2 to M7, the platform default. OpenRCX is given one
extraction model, so both corners are timed with the same parasitics.

Clock reference
~~~~~~~~~~~~~~~

After CTS a unit's flops see the clock edge later by the insertion delay of
its tree, while a port delay referred to the ideal edge does not move. In
``aly_top`` a balanced tree gives the flops of every unit the same
insertion delay, so ``syn/clock_reference.tcl`` refers every port delay to
the clock at the unit's own median register after CTS (``-reference_pin``),
at each corner with that corner's delays. Each budget pair then still adds
up to the period between the two units' flops. The ``clock_reference:``
lines of ``4_1_cts.log`` give the spread of the insertion delays and the
pin taken. Synthesis, the boundary check and the power flow read the SDC
without a reference pin.

Two effects follow. Skew inside a unit is kept and timed. The minimum
output delay of −50 ps is counted from the unit's own edge, so at the fast
corner a unit must hold its outputs for 70 ps after its own clock, and hold
repair adds buffers to short output paths. The assumption of equal
insertion delay in every unit is not checked until the tree of ``aly_top``
is built.

Netlist reset check
~~~~~~~~~~~~~~~~~~~

``dv/netlist/run.sh <netlist> <unit> <folder>`` simulates a unit's
synthesized netlist (``1_2_yosys.v``) in Icarus Verilog with every flop and
macro word starting at X. It holds every data input at 0, asserts
``rst_n`` for four cycles and checks every control output in each of the
eight cycles after the release. A control output is one whose name ends in
``valid``, ``ready``, ``busy``, ``wake``, ``abort``, ``enable``,
``gate_open``, ``gate_en``, ``quiesce``, ``load_high``,
``engines_active``, ``ctx_busy`` or ``_clk``, or starts with ``irq_``. A
fourth argument of ``none`` leaves ``rst_n`` high, so you can see the check
fail. ``scripts/netlist.sh <build> <work> <folder> [units]`` checks every
unit netlist of a synthesis run, each under a virtual memory limit of
``ALY_NETLIST_LIMIT`` kB (14,000,000 by default). It needs about 10 kB of
memory per cell.

.. csv-table:: ``scripts/netlist.sh <build> <work>`` on the netlists of the synthesis results
   :header: "build", "units passed", "not checked", "largest check"

   "large", "13 of 13", "none", "``aly_mmse``, 1,117,534 cells, 140 s, 11.20 GB (2a1873c); ``aly_kb``, 1,132,327 cells, 832 s, 10.89 GB"
   "small", "11 of 11", "none", "``aly_kb``, 379,322 cells, 50 s, 3.68 GB (94657bb)"

With ``rst_n`` held high the check fails on the large ``aly_pm``,
``aly_cfg`` and ``aly_wr``, as it must. The netlist of ``aly_top`` is not
simulated, because the build is not synthesized as one netlist, so no
top-level test has run on a netlist.

Routed units
~~~~~~~~~~~~

Cells and area count standard cells (with buffers, hold and tie cells,
without fillers and taps) and macros. Slack is the worst after detailed
route on extracted wires. Peak memory is the largest peak resident memory
of one flow step, and flow time the sum of the flow's steps on two cores.
The runs used ``NUM_CORES=2`` (one core for the small ``aly_pm``) and
``ALY_PNR_MEMORY_KB=7000000``. The commit is that of the scripts, and the
RTL of ``aly_pm`` and ``aly_cfg`` is the same on all of them.

.. csv-table:: ``make pnr`` (``scripts/pnr.sh <build> <work> <unit>``)
   :header: "unit", "build", "cells", "area (µm²)", "utilization", "unrouted", "DRC", "WC setup (ps)", "WC hold (ps)", "BC setup (ps)", "BC hold (ps)", "flow time (min)", "peak memory (GB)", "reset check", "commit"

   "``aly_pm``", "large", "6,243", 760, "42.1%", 0, 0, "+89.2", "+24.5", "+208.2", "+8.9", 17, 2.1, "pass", "0d1b60a"
   "``aly_pm``", "small", "5,421", 661, "41.9%", 0, 0, "+91.2", "+26.5", "+207.0", "+7.4", 16, 3.0, "pass", "d8dd71c"
   "``aly_cfg``", "large", "19,721", "3,315", "49.1%", 0, 0, "+5.1", "+28.5", "+56.5", "+0.2", 65, 5.9, "pass", "eb34009"
   "``aly_cfg``", "small", "19,452", "3,290", "48.7%", 0, 0, "+3.5", "+26.9", "+56.1", "+0.1", 65, 5.3, "pass", "0d1b60a"
   "``aly_kb_collect``", "large", "21,364", "2,683", "49.2%", 0, 0, "+147.8", "+11.6", "+346.3", "+5.2", 51, 5.42, "pass", "bf3308f"
   "``aly_kb_collect``", "small", "18,126", "2,454", "48.3%", 0, 0, "+119.3", "+39.5", "+314.4", "+5.0", 44, 4.95, "pass", "bf3308f"

Each of the six passes. The large ``aly_cfg`` ran on glibc, the others on
jemalloc (Router memory). The collectors' peaks, 4.95 and 5.42 GB for
about 6,500 and 7,300 synthesized cells, are above the 0.45 MB per cell of
the larger units. The worst setup path of ``aly_pm`` is a
``unit_gate_open`` output, which carries a hold buffer so that it holds for
70 ps after the unit's own edge. The worst setup path of
``aly_cfg`` runs from ``rst_n`` through the AND gate to ``s_axil_arready``,
and its worst hold path ends at a register-file macro of the job ring,
whose single Liberty view is used at both corners.

Placed units
~~~~~~~~~~~~

.. csv-table:: ``ALY_PNR_STAGE=place scripts/pnr.sh small <work> <unit>``, ideal clocks, before hold repair
   :header: "unit", "build", "cells", "area (µm²)", "utilization", "WC setup (ps)", "WC hold (ps)", "BC setup (ps)", "BC hold (ps)", "commit"

   "``aly_wr``", "small", "32,980", "5,419", "40.5%", "+281.3", "+45.6", "+400.3", "−14.1", "4354a8d"
   "``aly_llr``", "small", "68,830", "8,891", "39.5%", "+242.5", "+46.0", "+384.9", "−13.9", "4354a8d"
   "``aly_lin``", "small", "84,883", "10,738", "38.9%", "+311.7", "+45.8", "+410.8", "−14.0", "4354a8d"
   "``aly_rd``", "small", "85,309", "12,560", "39.8%", "−24.7", "+39.9", "+172.7", "−14.1", "bf3308f"

``aly_wr``, ``aly_llr`` and ``aly_lin`` meet setup at the slow corner after
placement. ``aly_rd`` misses it by 24.7 ps on the path from the read
pointer of its RE output FIFO to ``rd_re_item``, the path that a skid
buffer after the output FIFO removed from ``aly_lin``. The negative hold slack at the fast
corner is expected before hold repair, which the flow runs after CTS.

Router memory
~~~~~~~~~~~~~

The detailed router cuts the die into workers of 7 × 7 global-route cells
(about 4 µm square on ASAP7) and routes them in four batches per
iteration. It keeps every worker of a batch, with its design-rule checker
and routing grid, until the batch ends. Each worker checks a box widened
by a fixed 2 µm margin, four times its own area, which holds the V1 via
arrays of the power rails and the M1 pins of the cells. The peak is
therefore set by the workers of one batch, about 30 to 40 MB each, or
0.45 MB per synthesized cell. In a heap profile of the large ``aly_cfg``
15% into its first iteration, 2.75 GB were live, 1.7 GB of them the rule
checkers of finished workers and 0.40 GB their grids.

``scripts/pnr.sh`` runs the flow on jemalloc (``libjemalloc.so.2``, Debian
package ``libjemalloc2``) with ``MALLOC_CONF=retain:false``, so the router
gives the memory of a finished batch back and ``ulimit -v`` sees about the
resident size. The script fails if the library is missing, and
``ALY_PNR_ALLOCATOR=`` (empty) runs the flow on glibc. The allocator does
not change the routing.

.. csv-table:: Small ``aly_cfg`` (12,479 synthesized cells), the same inputs on both allocators
   :header: "figure", "glibc (db9bba7)", "jemalloc (0d1b60a)"

   "detailed-route step peak, resident", "6,176,072 kB", "5,580,128 kB"
   "first-iteration router peak", "5.58 GB", "5.20 GB"
   "memory between batches", "stays at the peak", "about 1.1 GB"
   "detailed route time", "131 min", "35.5 min"
   "violations per iteration, DRC, slack", "3,665, 332, 160, 8, 3, 3, 0; 0 DRC; the same slack", "the same"

A denser die lowers the peak only a little. The small ``aly_cfg`` at 65%
utilization (``CORE_UTILIZATION=65 PLACE_DENSITY=0.75``, die 66.5 µm
against 84.3 µm) routed with no DRC violation and met timing, with a step
peak of 5,046,840 kB, 10% below the same run at 40%, but it left 6,731
violations after the first iteration against 3,665 and took 45.6 minutes
of detailed route against 35.5. The config keeps 40%. Virtual memory
exceeded resident memory by only 0.24 GB on glibc, so ``ulimit -v`` is not
the cause, and the router already takes M2 to M7 from the global router.
Fewer threads were not measured.

At 0.45 MB per synthesized cell every unit from ``aly_wr`` up needs more
than 7 GB, and from the small ``aly_llr`` up more than a 24 GB machine
gives one run. No unit was routed at reduced size.

.. csv-table:: Units not routed, best figure from synthesis (slow corner, ideal clocks), router estimate at 0.45 MB per cell
   :header: "unit", "build", "cells", "synthesis slack (ps)", "router estimate (GB)", "reason"

   "``aly_kb_dispatch``", "small", "30,218", "+125.6", 13.6, "router past the 7,000,000 kB of one run"
   "``aly_kb_dispatch``", "large", "24,589", "+125.6", 11.1, "router past the 7,000,000 kB of one run"
   "``aly_wr``", "large", "31,363", "+71.8", 14.1, "router past the 7,000,000 kB of one run"
   "``aly_wr``", "small", "31,740", "+373.6 (placed: +281.3)", 14.3, "router past the 7,000,000 kB of one run"
   "``aly_llr``", "small", "70,973", "+387.8 (placed: +242.5)", 31.9, "router past 24 GB"
   "``aly_lin``", "small", "88,960", "+398.5 (placed: +311.7)", 40.0, "router past 24 GB"
   "``aly_rd``", "small", "86,421", "+111.9", 38.9, "router past 24 GB"
   "``aly_llr``", "large", "105,547", "+77.5", 47.5, "router past 24 GB"
   "``aly_rd``", "large", "135,134", "+74.5", 60.8, "router past 24 GB"
   "``aly_lin``", "large", "152,167", "+43.1", 68.5, "router past 24 GB"
   "``aly_idft``", "large", "174,775", "+110.3", 78.6, "router past 24 GB"
   "``aly_white``", "large", "193,438", "+57.5", 87.0, "router past 24 GB"
   "``aly_qr``", "small", "205,050", "+71.4", 92.3, "router past 24 GB"
   "``aly_mmse``", "small", "355,513", "+85.6", 160.0, "router past 24 GB"
   "``aly_kb``", "small", "379,322", "+52.2", 170.7, "router past 24 GB"
   "``aly_qr``", "large", "1,023,829", "+74.4", 460.7, "router past 24 GB"
   "``aly_kb``", "large", "1,132,327", "+72.1", 509.5, "router past 24 GB"
   "``aly_mmse``", "large", "1,117,534", "+24.7", 502.9, "router past 24 GB"

The cells and slack of each row are those of its synthesis row, and the
placed slack that of the placed units above.

The glue of ``aly_top`` (reset synchronizer, stream forks and merges,
clock gates) is not placed, and no path between units is timed end to end
after placement.

Power
-----

OpenSTA computes the power of each unit of the small build from its
synthesized netlist and the switching activity of a gate-level replay of
that netlist at one-third load. You run it with the work folder of a
small-build ``scripts/synth.sh`` run, because netlists are not committed:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make power NETLISTS=<work>

Without ``NETLISTS``, ``make power`` first synthesizes the units missing
from ``build/syn/small``. It calls ``scripts/power.sh <netlists> <work>
[units]``, which takes these settings:

.. csv-table::
   :header: "variable", "default", "meaning"

   "``ALY_POWER_JOBS``", 1, "netlists replayed at once"
   "``ALY_POWER_CYCLES``", "0 (every cycle)", "cycles replayed from the start of the trace"
   "``ALY_POWER_SEED``", 0, "seed of ``power_one_third``"
   "``ALY_POWER_TIMEOUT``", "14,400", "seconds allowed for one netlist replay"
   "``ALY_POWER_TRACE``", "none", "VCD of an earlier traced run of the same test and seed"

The activity comes from the top-level test ``power_one_third``: a paced
CP-OFDM job of 35 PRB, 2 layers, 256-QAM, K = 8 with 12 data symbols,
each credited at the start of its 11,893-cycle symbol period,
ENGINE_MODE 0, GATE_EN set, PM_IDLE 16 and 10% wait states. Even seeds run
G = 2 and odd seeds G = 12. The testbench, built with ``ALY_TRACE=1``,
traces the ports of every unit, and ``dv/power/replay.py`` turns the trace
into one stimulus per unit, clock changes first and data changes 100 ps
later. A unit's clock input is its gated clock, so the netlist sees no edge
while its gate is closed. ``dv/power/netsim.cpp`` replays the netlist, a
two-state zero-delay simulator whose cells are truth tables from the
Liberty functions, and OpenSTA reads the activity as SAIF with the
typical-corner Liberty files (0.7 V, 25 °C).

The script fails if a unit has no netlist, if the RTL run fails, if a
unit's ports are missing from the trace, if a replay fails, if a power
report lacks a group or reports an error, if more than 1% of the pins have
no activity, or if the toggles of a unit's outputs differ from the RTL run
by more than 10%. ``make power`` names all 11 units, so it passes only when
every unit is covered.

The figures leave out the clock tree (the netlists are taken before CTS),
wire capacitance, glitches and the glue of ``aly_top``. The macro power
comes from the platform's fake macro Liberty files, which are placeholders
and charge a fixed energy on every clock edge of a macro, read or not.

.. csv-table:: ``make power NETLISTS=<work>`` (``ALY_POWER_SEED=1`` for seed 1), power in µW over the whole test, netlists of 7316cf3 and engine of d1f54d0, trace of 7316cf3 (seed 0) and db9bba7 (seed 1)
   :header: "unit", "logic, seed 0", "macros, seed 0", "total, seed 0", "total, seed 1", "gate open"

   "``aly_cfg``", "1,323.5", "2,051.1", "3,374.6", "3,374.6", "ungated"
   "``aly_pm``", 200.0, 0.0, 200.0, 200.1, "ungated"
   "``aly_rd``", "2,144.2", "12,452.4", "14,596.6", "14,514.4", "79.6%"
   "``aly_qr``", "2,057.3", "18,562.4", "20,619.7", "19,901.7", "12.3%"
   "``aly_mmse``", 862.7, "4,873.4", "5,736.1", "5,734.7", "12.2%"
   "``aly_lin``", 289.6, 0.0, 289.6, 289.5, "12.1%"
   "``aly_kb_dispatch``", "1,880.9", "3,845.0", "5,725.9", "5,725.2", "ungated"
   "``aly_kb``", "4,009.6", "9,539.9", "13,549.5", "13,430.7", "13.3%"
   "``aly_kb_collect``", 597.1, 0.0, 597.1, 597.0, "ungated"
   "``aly_llr``", 503.8, 0.0, 503.8, 495.9, "12.3%"
   "``aly_wr``", 245.3, "4,226.1", "4,471.4", "4,466.9", "12.4%"
   "total of the 11 units", "14,114.0", "55,550.3", "69,664.3", "68,730.7", 

Logic is internal, switching and leakage power without the macros. Gate
open is the fraction of cycles with a rising edge on the unit's own clock,
the same at both seeds to 0.1 percentage point. Seed 0 ran 166,775 cycles
and seed 1 166,765. Seed 2 (G = 2, other data) was measured on the eight
units other than ``aly_qr``, ``aly_mmse`` and ``aly_kb``, which draw
29,769.1 µW there against 29,759.0 µW at seed 0.

Of the 69.7 mW, 55.6 mW are charged in the placeholder macro models, most
of it in units whose macros are clocked on most cycles: the ungated
``aly_cfg`` and ``aly_kb_dispatch``, and ``aly_rd``, which keeps its gate
open while a paced job waits for credit. The gated datapath units are open
on 12.1% to 13.3% of the cycles. Switching power is small because the
netlists carry no wire capacitance.

The replay was checked against an Icarus Verilog simulation of the same
netlists on ``aly_pm`` and ``aly_cfg`` over the first 3,000 cycles, where
the totals agree to 0.01%. Every unit passes the output check at both
seeds, with differences of at most 6.13% (``aly_lin`` at seed 0, unused
bits of ``lin_disp_item``). Because a unit's inputs change 100 ps after its
clock edge, ``qr_disp_ready`` of ``aly_kb_dispatch`` and ``array_llr_ready``
of ``aly_llr``, which depend on an input through logic, show one 100 ps
pulse each over the test that the RTL run does not.

The flop-weighted enable activity of target 4 is measured in simulation by
``perf_target4`` (``verification.rst``, Results).
