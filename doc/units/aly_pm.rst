aly_pm
======

``aly_pm`` owns the clock gate of every gated unit and the engine enables of
the K-best array. Each unit of the build has one ``aly_pm_gate``, which holds
the registered open state of the unit's gate, counts idle cycles and drives
one ``aly_clock_gate``. The engine mode from PM_CTRL sets
``pm_array_engine_enable``. ``aly_pm`` runs on the ungated clock.

This release is minimal. The load-driven engine count, the quiesce handshake
and the isolation controls are not built (see Known limitations).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - ungated clock, synchronized reset
   * - ``test_en``
     - in
     - 1
     - passed to every ``aly_clock_gate``; forces its clock through
   * - ``cfg_pm_engine_mode``
     - in
     - 2
     - PM_CTRL.ENGINE_MODE
   * - ``cfg_pm_gate_en``
     - in
     - 1
     - PM_CTRL.GATE_EN
   * - ``cfg_pm_idle``
     - in
     - 16
     - PM_IDLE
   * - ``unit_wake``
     - in
     - ``NUM_GATED``
     - per unit, the OR of the unit's input valids
   * - ``unit_busy``
     - in
     - ``NUM_GATED``
     - per unit, its ``busy`` output
   * - ``unit_clk``
     - out
     - ``NUM_GATED``
     - per unit, the gated clock
   * - ``unit_gate_open``
     - out
     - ``NUM_GATED``
     - per unit, the registered open state (the unit's ``gate_open``)
   * - ``pm_array_engine_enable``
     - out
     - ``ENGINES_MAX``
     - engines the dispatcher may feed
   * - ``pm_cfg_gate_open``
     - out
     - ``NUM_GATED``
     - PM_STATUS[9:0], equal to ``unit_gate_open``
   * - ``pm_cfg_engines_active``
     - out
     - 2
     - PM_STATUS[17:16], the number of enabled engines
   * - ``pm_cfg_quiesce``
     - out
     - 1
     - PM_STATUS[20], always 0 in this release

Every per-unit vector is indexed by ``unit_e``. The parameters are
``NUM_ENGINES`` (1 or 2) and ``DFTS_EN``. A unit that the build lacks
(engine 1 with one engine, aly_idft and aly_white without DFT-spread) has no
gate. Its ``unit_clk`` and ``unit_gate_open`` are tied low, its wake and busy
inputs are ignored, and its PM_STATUS bit reads zero.

Clock gates
-----------

Every gate is open after reset. A gate closes on the edge that ends the
PM_IDLE-th consecutive cycle in which the unit's wake and busy are both low
and GATE_EN is set. A PM_IDLE of 0 behaves as 1. Any cycle with wake or busy
high restarts the count. A closed gate opens on the edge that ends the first
cycle with wake or busy high. ``unit_gate_open`` is high from that edge, and
the gated clock gives its first edge one cycle later, which is the first
edge on which the unit can complete a handshake.

.. list-table::
   :header-rows: 1

   * - situation
     - ``unit_gate_open``
   * - wake or busy high in cycle n
     - high in cycle n + 1
   * - wake or busy high in cycle n − 1, both low in cycles n to
       n + PM_IDLE − 1, GATE_EN set
     - low from cycle n + PM_IDLE
   * - GATE_EN clear in cycle n
     - high in cycle n + 1, and held high while GATE_EN stays clear

The clock of a closed gate has no edges. The unit must AND each of its input
readies with ``gate_open``, so no handshake completes on an edge that the
unit does not see. With ``test_en`` high every gated clock runs, but
``unit_gate_open`` still follows the rules above, so the handshakes are the
same as in mission mode.

Engine mode
-----------

``pm_array_engine_enable`` is a flop loaded every cycle from ENGINE_MODE, so
it follows a PM_CTRL write one edge later. It is all engines of the build
after reset.

.. list-table::
   :header-rows: 1

   * - ENGINE_MODE
     - engines enabled
   * - 0 (load-driven)
     - every engine of the build, as mode 2
   * - 1 (one engine)
     - engine 0
   * - 2 (all engines)
     - every engine of the build
   * - 3
     - every engine of the build, as mode 2

An engine that is disabled while it holds work is no longer fed by the
dispatcher, but its gate stays open while its busy is high. It then closes by
the idle rule like any other gate.

Known limitations
-----------------

* Load-driven engine selection is not built. ENGINE_MODE 0 enables every
  engine, and PM_THRESH is stored by ``aly_cfg`` but has no effect.
* The quiesce handshake is not built, so PM_STATUS[20] reads 0. A mode
  change reaches the dispatcher at once, and the engine being disabled
  drains the vectors it already holds.
* Operand isolation controls for absent layers are not driven by
  ``aly_pm``. Each unit holds the operands of its unused lanes itself.

Checker
-------

``aly_pm_checker`` is bound to every ``aly_pm`` instance. For every unit of
the build it asserts that the gate does not close in a cycle after one in
which it was open and the unit's busy or wake was high, that a wake opens the
gate on the next edge, and that GATE_EN clear opens it on the next edge. For
units the build lacks it asserts that the gate is never open. It also
asserts that engine 0 is always enabled, that mode 1 enables engine 0 only
and every other mode every engine of the build, that
``pm_cfg_engines_active`` equals the number of enabled engines, and that
``pm_cfg_quiesce`` stays low.
