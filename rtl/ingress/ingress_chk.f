rtl/ingress/pxo_ingress_chk.sv
rtl/ingress/pxo_ingress_skew_chk.sv
rtl/ingress/pxo_ingress_dsp_chk.sv
rtl/ingress/pxo_ingress_bind.sv
