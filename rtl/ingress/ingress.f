rtl/ingress/pxo_ingress_skew.sv
rtl/ingress/pxo_ingress_align.sv
rtl/ingress/pxo_ingress_dsp.sv
rtl/ingress/pxo_ingress.sv
