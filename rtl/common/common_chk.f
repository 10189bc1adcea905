rtl/common/pxo_reset_edge_chk.sv
rtl/common/pxo_handshake_chk.sv
rtl/common/pxo_ram_collision_chk.sv
rtl/common/pxo_ram_sp_chk.sv
rtl/common/pxo_rf_1r1w_chk.sv
rtl/common/pxo_fifo_chk.sv
rtl/common/pxo_fifo_flow_chk.sv
rtl/common/pxo_rst_sync_chk.sv
rtl/common/pxo_common_bind.sv
