dv/unit/common/tb_pxo_rst_sync.sv
