Proximate-OFDM
==============

.. toctree::
   :maxdepth: 1

   interface
   architecture
   units/pxo_ingress
   units/pxo_fram
   units/pxo_fft
   units/pxo_reb
   units/pxo_dmrs
   units/pxo_chest
   units/pxo_mmse
   units/pxo_eq
   units/pxo_ctl
   units/pxo_pss
   units/pxo_sss
   units/pxo_trk
   verification
   design_review
   known_issues
