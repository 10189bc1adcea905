// Ingress checker binding

bind pxo_ingress pxo_ingress_chk u_pxo_ingress_chk (.*);

bind pxo_ingress_skew pxo_ingress_skew_chk #(.DEPTH(DEPTH)) u_pxo_ingress_skew_chk (.*);

bind pxo_ingress_dsp pxo_ingress_dsp_chk u_pxo_ingress_dsp_chk (.*);
