dv/tb/pxo_tb_pkg.sv
dv/tb/pxo_tb_clk_rst.sv
dv/tb/pxo_tb_ant_bfm.sv
dv/tb/pxo_tb_apb_bfm.sv
dv/tb/pxo_tb_fw.sv
dv/tb/pxo_tb_axi_mem.sv
dv/tb/pxo_tb_llr_sink.sv
dv/tb/pxo_tb_scoreboard.sv
dv/tb/pxo_tb_watchdog.sv
dv/tb/pxo_tb_unit_mon.sv
dv/tb/pxo_tb_top.sv
