aly_idft
========

``aly_idft`` turns the equalized subcarriers of each DFT-spread symbol into
time samples, one layer at a time, with the mixed-radix transform and block
floating point of ``numerics.rst``. It is part of the large build only.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``, ``gate_open``, ``busy``
     - in, in, in, out
     - logic
     - gated clock and gate handshake, as for every gated unit
   * - ``cfg_all_job``
     - in
     - ``job_t [NUM_CTX-1:0]``
     - context table; the unit reads ``layers`` and ``num_prb`` (M = 12 · NUM_PRB)
   * - ``mmse_idft_valid``, ``_ready``, ``_item``
     - in, out, in
     - ``eq_item_t``
     - equalized subcarriers of DFT-spread jobs and their markers; only ``hdr``, ``subcarrier`` and ``x_eq`` are read
   * - ``idft_white_valid``, ``_ready``, ``_item``
     - out, in, out
     - ``idft_item_t``
     - time samples in natural order and the markers

Parameter ``NUM_LAYERS`` (4 in the large build).

Streams
-------

The input holds, per symbol, exactly M data items with ``subcarrier``
0 to M − 1, the first with ``symbol_first`` and the last with
``symbol_last``, and each job ends with its marker. Only an abort can cut a
symbol short.

The output holds, per symbol, M items with ``sample`` t = 0 to M − 1. Each
carries the header of the symbol's first input item, with ``symbol_first``
on t = 0 and ``symbol_last`` on t = M − 1, the mantissas of every layer of
the job (zero for layers beyond it) and the symbol's block exponent of
every layer (zero beyond the job's layers). Symbols leave in the order they
arrived, and a marker leaves after every symbol that arrived before it.

A marker whose status is ABORTED drops every symbol of its context that has
not started to drain, complete or not. A symbol that is draining drains to
the end. A marker of any other status drops only an incomplete symbol,
which no stream produces outside an abort.
