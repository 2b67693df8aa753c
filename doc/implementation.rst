Implementation
==============

Synthesis
---------

The large build is synthesized by the stock OpenROAD flow on the ASAP7 PDK
and then timed at the slow corner (WC) with OpenSTA against the 3.0 ns clock
of ``syn/constraint.sdc``. You run it from the repository root:

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make synth

``make synth`` calls ``scripts/synth.sh``, which runs
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk synth`` in a work
folder under ``build/`` and then times the netlist. The script takes the
build, the work folder and, optionally, a list of top modules, so a single
unit can be synthesized from the same configuration and constraints:

.. code-block:: sh

   NUM_CORES=2 scripts/synth.sh large build/syn aly_qr

Every output (netlists, logs, reports) stays in the work folder. The flow
log is ``synth_<top>.log``, the cell and area report is
``reports/asap7/<build>_<top>/base/synth_stat.txt`` and the timing report is
``timing_wc.txt`` next to it.

Configuration
~~~~~~~~~~~~~

``syn/config.mk`` reads the file list of the build, so packages come first,
as the slang frontend needs them. It defines ``ALY_ASAP7``, which selects the
library clock gate and the RAM macros in the wrappers. Synthesis runs with
``-noabc`` in the generic script, and the flow then maps the netlist with its
own ABC script.

The slang frontend is given ``--no-implicit-memories``. Unpacked arrays inside
the units (the K-best level and list registers, the flop FIFOs) are therefore
synthesized as registers and not as inferred memories, which the flow would
refuse above 4,096 bits. Note that this also hides a flop array over 4,096
bits that should have been a RAM, so such arrays are listed under
`Open issues`_.

Large modules are kept as hierarchy (``SYNTH_HIERARCHICAL`` with a minimum of
10,000 gate equivalents), so area and paths can be read per unit. Smaller
units are flattened into the top level.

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
   * - ``u_kb_array.u_dispatch.u_order.u_ram``
     - 1R1W
     - 256 × 55
     - 2 ``fakeregfile_128x64`` (two banks)
   * - ``u_wr.u_packer0.u_beat_ram``, ``u_wr.u_packer1.u_beat_ram``
     - 1R1W
     - 32 × 288
     - 7 ``fakeregfile_32x46`` each
   * - ``u_cfg.u_ring.g_bank[0..1].u_ram``
     - one port
     - 256 × 32
     - 1 ``fakeram7_256x32`` each

The platform provides LEF and Liberty views of these macros but no
simulation model, and the flow needs none. The wrappers assume that a macro
holds its read data while it is not read, that a one-port macro holds it
through a write, and that a register file returns the old data when one
address is read and written in the same cycle. The behavioural model in the
wrappers does the same.

Results
~~~~~~~

No synthesis run has completed yet, so no cell count, area or slack is
reported here. The table gives the state of each run of ``make synth`` and
of ``scripts/synth.sh`` with one unit named.

.. list-table::
   :header-rows: 1

   * - top
     - command
     - state
   * - ``aly_top`` (large build)
     - ``make synth``
     - stopped after 30 minutes in the first coarse Yosys pass, before memory
       mapping and technology mapping
   * - ``aly_qr``
     - ``scripts/synth.sh large build/syn aly_qr``
     - passed the memory check and reached 1.18 million generic gates in
       25 minutes, then was stopped after 34 minutes in the ABC mapping
   * - ``aly_cfg``, ``aly_rd``, ``aly_mmse``, ``aly_lin``, ``aly_kb``,
       ``aly_kb_array``, ``aly_llr``, ``aly_wr``, ``aly_pm``
     - ``scripts/synth.sh large build/syn <unit>``
     - not run

The runtime follows from the size of the elaborated design. Yosys reads the
large build as 223,556 coarse cells and 1,055,630 bits of unpacked arrays, of
which most are the K-best level registers. The first coarse pass alone
takes over 30 minutes, and the hierarchical mode repeats it, so you should
start a whole-build run on a machine of its own and expect it to take well
over an hour.

Open issues
~~~~~~~~~~~

The following arrays are over 4,096 bits and are built as flops outside the
RAM wrappers. Sizes are taken from the elaborated design before
optimization.

.. list-table::
   :header-rows: 1

   * - instance
     - array
     - depth × width
     - fix
   * - ``u_mmse.u_result_fifo``
     - ``aly_fifo`` storage
     - 11 × 2,204
     - build the FIFO on ``aly_ram_1r1w``, as the QR result queue does
   * - ``u_mmse.u_columns_fifo``
     - ``aly_fifo`` storage
     - 8 × 1,155
     - the same
   * - ``u_kb_array.g_engine[0..1].u_kb.u_list.u_out_fifo``
     - ``aly_fifo`` storage
     - 4 × 1,108
     - the same, or a shallower FIFO
   * - ``u_kb_array.g_engine[0..1].u_kb.g_level[1..7].u_level``
     - ``load_q``, ``select_q``, ``work_q``
     - 5 × 5,408, 5 × 2,704, 5 × 1,250
     - read in parallel, so they stay registers, but they hold about 650,000
       flop bits over both engines and dominate the synthesis runtime
   * - ``u_kb_array.g_engine[0..1].u_kb.u_list``
     - ``entry_q``
     - 5 × 2,048
     - as above
