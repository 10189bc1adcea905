dv/unit/dmrs/tb_pxo_dmrs_release.sv
