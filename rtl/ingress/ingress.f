rtl/ingress/pxo_ingress.sv
