dv/unit/common/tb_pxo_skid.sv
