Aylsham-LSD
===========

The documents of the block, in reading order:

* ``interface.rst``, the interface specification
* ``numerics.rst``, the numerical specification
* ``microarchitecture.rst``, the streams between the units
* ``units/aly_cfg.rst``, ``units/aly_pm.rst``, ``units/aly_rd.rst``,
  ``units/aly_qr.rst``, ``units/aly_mmse.rst``, ``units/aly_idft.rst``,
  ``units/aly_white.rst``, ``units/aly_lin.rst``, ``units/aly_kb.rst``,
  ``units/aly_llr.rst`` and ``units/aly_wr.rst``, one page per unit
* ``verification.rst``, the test plan and its results
* ``implementation.rst``, synthesis, place and route and power
* ``design_review.rst``, the review findings and the tests that cover them
* ``known_issues.rst``, every open item with its reason
