Aylsham-LSD
===========

.. toctree::
   :maxdepth: 1

   interface
   numerics
   microarchitecture
   units/aly_cfg
   units/aly_pm
   units/aly_rd
   units/aly_qr
   units/aly_mmse
   units/aly_idft
   units/aly_white
   units/aly_lin
   units/aly_kb
   units/aly_llr
   units/aly_wr
   verification
   implementation
   design_review
   known_issues
