rtl/reb/pxo_reb_chk.sv
rtl/reb/pxo_reb_account_chk.sv
rtl/reb/pxo_reb_own_chk.sv
rtl/reb/pxo_reb_bind.sv
