// Ingress checker binding

bind pxo_ingress pxo_ingress_chk u_pxo_ingress_chk (.*);
