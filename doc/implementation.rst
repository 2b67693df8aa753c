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
``aly_wr``, ``aly_llr``, ``aly_lin``, ``aly_mmse``, ``aly_qr`` and
``aly_kb_array`` in turn, and a unit that fails does not stop the others.
Every unit is synthesized from the same ``syn/config.mk`` and timed with
the same SDC, so its ports carry the chip's port delays: 600 ps of input
delay and 600 ps of output delay. A unit's input paths are therefore timed
as if the driving unit used 600 ps of the cycle, and its output paths as if
the receiving unit used 600 ps. Whether the other side keeps to that is not
checked, so a path that crosses between units is not timed end to end. The
glue of ``aly_top`` (reset synchronizer, stream forks, clock gates) is not
synthesized on its own.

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

The table gives every unit run so far, with cells, area and macros from
``synth_stat.txt``, flop bits as the flop cells of the netlist, multipliers
from the census and the worst setup slack at the slow corner. The units
marked with the first command were run from the previous version of
``scripts/synth.sh``, which synthesized the unit flat with its default
parameters. Those equal the large build's, except that ``aly_cfg`` was run
with ``DFTS_EN`` = 1.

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
     - command
   * - ``aly_cfg``
     - large
     - 12,584
     - 2,695
     - 3,210
     - 2
     - 0
     - +1,444
     - ``scripts/synth.sh large <work> aly_cfg aly_rd aly_wr aly_llr aly_lin``
   * - ``aly_rd``
     - large
     - 133,528
     - 17,847
     - 7,582
     - 8
     - 42
     - +937
     - as above
   * - ``aly_wr``
     - large
     - 26,257
     - 4,338
     - 3,584
     - 12
     - 2
     - +1,578
     - as above
   * - ``aly_llr``
     - large
     - 108,014
     - 13,056
     - 8,133
     - 0
     - 32
     - +1,247
     - as above
   * - ``aly_lin``
     - large
     - 148,570
     - 17,970
     - 6,043
     - 0
     - 72
     - +861
     - as above
   * - ``aly_pm``
     - large
     - 1,841
     - 217
     - 137
     - 0
     - 0
     - +760
     - ``scripts/synth.sh large build/syn/large aly_pm``, on an earlier version; the synthesis step of ``scripts/pnr.sh`` gives 5,805 cells and 725 µm² on the current RTL
   * - ``aly_qr``
     - large
     - 1,097,575
     - 140,736
     - 40,669
     - 71
     - 276
     - +313
     - ``scripts/synth.sh large build/syn/large aly_qr``, before the column-pair isolation, the DFT-spread group end and the abort drop rule were added
   * - ``aly_cfg``
     - small
     - 12,501
     - 2,697
     - 3,210
     - 2
     - 0
     - +1,452
     - ``scripts/synth.sh small build/syn/small aly_pm aly_cfg aly_wr aly_rd aly_llr aly_lin``
   * - ``aly_pm``
     - small
     - 1,642
     - 193
     - 119
     - 0
     - 0
     - +760
     - as above
   * - ``aly_wr``
     - small
     - 25,570
     - 4,258
     - 3,425
     - 12
     - 2
     - +1,508
     - as above
   * - ``aly_rd``
     - small
     - 86,395
     - 12,595
     - 6,245
     - 8
     - 26
     - +1,167
     - as above
   * - ``aly_llr``
     - small
     - 62,498
     - 7,795
     - 5,587
     - 0
     - 16
     - +1,212
     - as above
   * - ``aly_lin``
     - small
     - 80,853
     - 10,054
     - 4,493
     - 0
     - 36
     - +882
     - as above
   * - ``aly_qr``
     - small
     - 273,131
     - 38,417
     - 15,953
     - 53
     - 62
     - +618
     - ``scripts/synth.sh small <work> aly_qr aly_mmse aly_kb_array``, before the abort drop rule was added
   * - ``aly_mmse``
     - small
     - 387,917
     - 53,219
     - 13,180
     - 74
     - 108
     - +405
     - as above, before the Cholesky steps were shared and the abort drop rule was added
   * - ``aly_kb_array``
     - small
     - 464,294
     - 66,460
     - 46,453
     - 28
     - 88
     - +1,249
     - as above, on the current RTL
   * - ``aly_idft``
     - large
     - 163,493
     - 42,210
     - 12,072
     - 80
     - 83
     - +947
     - ``scripts/synth.sh large <work> aly_idft``
   * - ``aly_white``
     - large
     - 191,015
     - 24,080
     - 10,830
     - 11
     - 58
     - +858
     - the flow's ``synth`` target with ``ALY_TOP=aly_white``, then OpenSTA (``units/aly_white.rst``)
   * - ``aly_mmse``
     - large
     - 1,317,896
     - 168,069
     - 39,216
     - 84
     - 354
     - +240
     - ``scripts/synth.sh large build/syn/large aly_mmse``, with the shared Cholesky steps, before their absent-layer hold, the FIFO packing and the split of the step
   * - ``aly_kb``, one engine
     - large
     - 1,352,451
     - 188,809
     - 125,909
     - 66
     - 232
     - −1,639
     - ``scripts/synth.sh large build/syn/large aly_kb``

One K-best engine of the large build misses the clock by 1,639 ps. The
failing paths, 1,164 endpoints in levels 0 to 4, all run along one
combinational chain that starts at the engine's phase register, enters
level 7 and passes through every level down to the selection pointer of
level 0. A level launches a slot only when the next level reports a free
store (``down_slot_free``), and a level's own report (``up_slot_free``)
counts a store as free early when the slot's list is ending, which
includes a list launched in the same cycle. The decision therefore ripples
back through all eight levels of a 4-layer engine at about 400 ps per
level. The small build's engine has four levels and meets the clock
(+1,249 ps). The chain must be cut in the RTL, so that each level decides
from registered state of the next one, and this has not been done yet. The
run took 158 minutes on 2 cores.

The large build's ``aly_mmse`` meets the clock with +240 ps. Its worst path
ends at the input of the result FIFO's register files, and the run took 185
minutes on 2 cores. It was run on the version with the shared Cholesky
steps, before their absent-layer hold, the FIFO packing and the split of
the step, which the census shows leave its multipliers unchanged.

The ``aly_idft`` flop bits are the Yosys ``stat -width`` count of
``units/aly_idft.rst``, and the ``aly_white`` flop bits the count of
``units/aly_white.rst``, not flop cells of the netlist. Every unit in the table except ``aly_kb`` of the large build meets the
3.0 ns clock at the slow corner, and no RTL has been changed for timing. The SDC holds two exceptions, the reset
input of ``aly_top`` and the gated clock outputs of ``aly_pm``, each with
its reason (Place and route). The worst path of ``aly_qr`` lies in step 0, and the run took
136 minutes, most of it in ABC on the rotator and the four steps.

The units below have not finished synthesis. Their flop bits come from the
census, before the flow's optimization, and their macros from the
elaborated RAM wrappers (``ALY_CENSUS_ONLY=1 scripts/synth.sh <build>
<work> <unit>``).

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - flop bits
     - macros
     - multipliers
     - state
   * - ``aly_mmse``
     - small
     - 17,795
     - 14
     - 104
     - census only, not synthesized
   * - ``aly_kb_array``
     - large
     - 261,778
     - 134
     - 464
     - not finished after three and a half hours; its two engines are synthesized one at a time as ``aly_kb`` (above), and its dispatcher and collector are not synthesized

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
   * - ``aly_top`` glue
     - The reset synchronizer, stream forks and clock gates of ``aly_top``
       are not synthesized, and no path between units is timed end to end.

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

The interface delays of ``syn/constraint.sdc`` apply to every port except
``clk`` and the gated clock outputs of ``aly_pm`` (``unit_clk``):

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
     - 600
   * - output delay, minimum
     - −50

A minimum output delay of −50 ps requires a unit to hold its outputs for
50 ps after the clock edge, which is the minimum input delay the receiving
unit assumes. ``rst_n`` is timed like any other input in a unit, because it
comes from the reset synchronizer of ``aly_top``. The false path from
``rst_n`` applies only when the synchronizer is in the netlist. The gated
clocks leave ``aly_pm`` as clocks of the units they feed, so they carry no
data delay, and their skew must be balanced when ``aly_top`` is built. Note
that
the input delays are referred to the ideal clock, while the unit's own flops
see the propagated clock, so input hold is checked with the full clock
insertion delay against it. The flow repairs this with hold buffers on the
input paths.

OpenRCX is given one extraction model, so both corners are timed with the
same parasitics.

Each unit leaves these files in the work folder:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``pnr_<top>.log``
     - flow log through detailed route
   * - ``reports/asap7/<build>_<top>/base/pnr_figures.txt``
     - the unit's figures, one per line
   * - ``reports/asap7/<build>_<top>/base/pnr_timing.txt``
     - extraction log and the worst setup and hold path at each corner
   * - ``reports/asap7/<build>_<top>/base/5_route_drc.rpt``
     - router DRC violations
   * - ``netlist_<top>.log``
     - reset check of the synthesized netlist
   * - ``reports/asap7/<build>_<top>/base/pnr_row.rst``
     - the unit's row of the results table below
   * - ``summary.txt``
     - one line per unit: verdict, cells, macros, area, utilization,
       routed and unrouted nets, DRC violations, worst slack and TNS of
       setup and hold at each corner, peak memory of detailed route, flow
       time, netlist check, commit and the failing criteria
   * - ``table.rst``
     - the rows of every unit judged so far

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

The register-file and SRAM macros are simulated with the behavioural
models in ``dv/netlist/aly_macro_models.v``, written for this check. The
platform ships Verilog models of these macros, but they drive X on a cycle
without a read and OR the write data into the old word, which is not what
the RAM wrappers assume (see RAM macros). The models in
``dv/netlist`` hold the read data and replace the written bits.

The netlist of ``aly_top`` is not simulated, because whole-design synthesis
does not finish on this machine. The top-level test on the netlist that the
release criteria ask for has therefore not been run.

Every unit netlist of commit ``d30ff0d`` that finished synthesis has been
checked (``dv/netlist/run.sh <netlist> <unit> <work>``, on the
``1_2_yosys.v`` of ``scripts/synth.sh``). Memory is the peak resident
memory of the check, which grows by about 10 kB per cell.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - control outputs
     - data outputs unknown after reset
     - result
     - memory (GB)
   * - ``aly_pm``
     - large
     - 8
     - none
     - pass
     - 0.09
   * - ``aly_cfg``
     - large
     - 11
     - ``s_axil_rdata``, ``cfg_all_job``, ``cfg_rd_start_ctx``
     - pass
     - 0.15
   * - ``aly_wr``
     - large
     - 6
     - ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``wr_cfg_done``
     - pass
     - 0.29
   * - ``aly_llr``
     - large
     - 3
     - ``llr_wr_item``
     - pass
     - 1.04
   * - ``aly_rd``
     - large
     - 8
     - ``rd_cfg_credit_take_count``, ``m_axi_araddr``, ``m_axi_arlen``, ``rd_chan_item``, ``rd_re_item``
     - pass
     - 1.32
   * - ``aly_lin``
     - large
     - 3
     - ``lin_disp_item``
     - pass
     - 1.51
   * - ``aly_idft``
     - large
     - 3
     - ``idft_white_item``
     - pass
     - 1.76
   * - ``aly_pm``
     - small
     - 8
     - none
     - pass
     - 0.08
   * - ``aly_cfg``
     - small
     - 11
     - ``s_axil_rdata``, ``cfg_all_job``, ``cfg_rd_start_ctx``
     - pass
     - 0.15
   * - ``aly_wr``
     - small
     - 6
     - ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``wr_cfg_done``
     - pass
     - 0.27
   * - ``aly_llr``
     - small
     - 3
     - ``llr_wr_item``
     - pass
     - 0.61
   * - ``aly_rd``
     - small
     - 8
     - ``rd_cfg_credit_take_count``, ``m_axi_araddr``, ``m_axi_arlen``, ``rd_chan_item``, ``rd_re_item``
     - pass
     - 0.85
   * - ``aly_lin``
     - small
     - 3
     - ``lin_disp_item``
     - pass
     - 0.86
   * - ``aly_qr``
     - small
     - 4
     - ``qr_disp_item``
     - pass
     - 2.75
   * - ``aly_qr``, ``aly_mmse``, ``aly_kb``
     - large
     - not run
     -
     - not reached
     - about 11 to 14 (estimate)

With ``rst_n`` held high the check failed on ``aly_pm``, ``aly_cfg`` and
``aly_wr`` of the large build, as it should.

Results
~~~~~~~

The table gives every unit run so far. Cells and area count standard cells
(with buffers, hold cells and tie cells, without fillers and tap cells) and
macros of the routed unit, and utilization is that area over the core
area. Slack is the worst after detailed route, on extracted wires, and TNS
was 0 wherever the slack is positive. Route memory is the peak resident
memory of the detailed-route step. Every run used ``syn/config.mk`` and
``syn/constraint.sdc`` of the commit in its row, with 600 ps of maximum
input and output delay.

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
     - route memory (GB)
     - netlist reset
     - commit
     - command
   * - ``aly_pm``
     - large
     - 6,566
     - 783
     - 43.4%
     - 6,811
     - 0
     - 0
     - +1,582
     - +49
     - +1,985
     - +11.0
     - 20
     - not recorded
     - pass
     - not recorded, figures committed in ``fbdee06``
     - ``scripts/pnr.sh large build/pnr/large aly_pm``
   * - ``aly_cfg``
     - large
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - stopped
     - 3.4 at the stop
     - pass
     - ``d30ff0d``
     - ``scripts/pnr.sh large <work> aly_cfg``, stopped in detailed route

The flow time is the sum of the flow's steps from synthesis to detailed
route, on two cores of a shared machine.

The large build's ``aly_pm`` was not repeated on ``d30ff0d``. The first
attempt was stopped in placement when the free memory of the shared
machine fell under 4 GB, and the second, which went on from the finished
placement steps, was stopped for lack of time at 80% of the first
iteration of detailed route, with 717 violations open and the router at
2.07 GB.

``aly_cfg`` of the large build has not been routed in two attempts. The
first, on an earlier commit, stopped at the 6,000,000 kB limit in the
second iteration of detailed route, after 3,261 violations in the first
(mostly end-of-line and spacing on M2). The second, on ``d30ff0d`` with an
8,000,000 kB limit, was stopped in the first iteration of detailed route
after 81 minutes, because the free memory of the shared machine fell under
4 GB. The figures of the second attempt are:

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - die
     - 84.4 × 84.4 µm, from 40% utilization
   * - pins
     - 2,638 on M4 and M5, in 6,908 slots one track apart (526 left,
       779 right, 381 bottom, 952 top)
   * - macros
     - two ``fakeram7_256x32`` (8.4 × 42 µm) side by side in the lower left
       corner, 3 µm from the left edge
   * - cells after CTS
     - 16,907 with taps, 919 of them hold buffers, 45.4% utilization
       (39.1% standard cells)
   * - placement density
     - 0.55 target, 50 to 60% in most 6 µm bins, 64 to 77% beside the
       macros, empty corners at the lower and upper right
   * - global route
     - 15.8% of the resources used, no overflow on any layer, 113,526 µm
       of wire
   * - pin access
     - most of the 27 minutes of global route, and 28 minutes again in
       detailed route
   * - detailed route, first iteration
     - no violations at 10% and 20% of the iteration, with the router at
       1.78 GB and 3.36 GB

The cause of the memory growth has not been found. Global route shows no
congestion, and the router grows by about 0.16 GB per percent of its first
iteration while it reports no violation, so the growth does not come from
the violation list. Nor are the cells crowded at the edges. Of the 2,532
cells that launch an output, 29% lie within 6 µm of an edge, against 24%
of all cells. What stands out is the pin count for the die size. At 40%
utilization the die edge carries a pin every 128 nm on average, and the
pins are one track apart, the spacing that ``aly_pm`` needs. A larger die or a
wider pin spacing has not been tried. The router of ``aly_pm`` grows
early in its first iteration and then levels off (1.17, 1.64, 1.76 and
2.07 GB at 10, 20, 30 and 80%), and whether that of ``aly_cfg`` would have levelled
off under 8 GB is not known.

Not run
~~~~~~~

The units below have not been placed and routed. About 60,000 cells take
18 GB in the router on ASAP7, and ``aly_cfg`` already took 3.4 GB at a
fifth of its first iteration, so every unit past ``aly_cfg`` in size is
expected to pass the 8 GB that one flow run may take here. Their best
figure is the worst setup slack of synthesis at the slow corner. The
cells and slack of commit ``d30ff0d`` come from
``scripts/synth.sh <build> <work> <unit>``, and the others from the
synthesis results table above, on the commits stated there. No
placement-stage timing was run for any of them.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - synthesis slack (ps)
     - commit
     - reason
   * - ``aly_pm``
     - small
     - 5,010
     - +1,667
     - ``d30ff0d``
     - two attempts stopped in placement and in CTS, because the free
       memory of the shared machine fell under 4 GB
   * - ``aly_wr``
     - large
     - 26,633
     - +1,504
     - ``d30ff0d``
     - not run for lack of time, behind ``aly_cfg``
   * - ``aly_wr``
     - small
     - 25,570
     - +1,508
     - ``d30ff0d``
     - not run for lack of time
   * - ``aly_cfg``
     - small
     - 12,479
     - +1,283
     - ``d30ff0d``
     - not run for lack of time, and expected to stop like the large one
   * - ``aly_llr``
     - large
     - 105,547
     - +1,238
     - ``d30ff0d``
     - past the router memory of this machine
   * - ``aly_rd``
     - large
     - 135,134
     - +1,285
     - ``d30ff0d``
     - past the router memory of this machine
   * - ``aly_lin``
     - large
     - 152,167
     - +675
     - ``d30ff0d``
     - past the router memory of this machine
   * - ``aly_idft``
     - large
     - 163,493
     - +947
     - earlier, see the synthesis table
     - past the router memory of this machine
   * - ``aly_white``
     - large
     - 191,015
     - +858
     - earlier, see the synthesis table
     - past the router memory of this machine
   * - ``aly_qr``
     - large
     - 1,097,575
     - +313
     - earlier, see the synthesis table
     - past the router memory of this machine, to be split into its steps
   * - ``aly_mmse``
     - large
     - 1,317,896
     - +240
     - earlier, see the synthesis table
     - past the router memory of this machine, to be split into its steps
   * - ``aly_kb_array``
     - large
     - not synthesized (one ``aly_kb`` engine 1,352,451)
     - −1,639 (one engine)
     - earlier, see the synthesis table
     - past the router memory of this machine, and misses the clock
   * - ``aly_llr``
     - small
     - 60,669
     - +1,297
     - ``d30ff0d``
     - past the router memory of this machine
   * - ``aly_lin``
     - small
     - 85,337
     - +899
     - ``d30ff0d``
     - past the router memory of this machine
   * - ``aly_rd``
     - small
     - 86,395
     - +1,167
     - ``d30ff0d``
     - past the router memory of this machine
   * - ``aly_qr``
     - small
     - 273,131
     - +618
     - earlier, see the synthesis table
     - past the router memory of this machine
   * - ``aly_mmse``
     - small
     - 387,917
     - +405
     - earlier, see the synthesis table
     - past the router memory of this machine
   * - ``aly_kb_array``
     - small
     - 464,294
     - +1,249
     - earlier, see the synthesis table
     - past the router memory of this machine

The glue of ``aly_top`` (reset synchronizer, stream forks and clock gates)
is not placed, and no path between units is timed end to end. The
top-level test on the netlist has not been run, because ``aly_top`` is not
synthesized as one netlist.
