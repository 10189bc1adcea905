# Equalizer unit tests

EQ_F := rtl/common/common.f rtl/common/common_chk.f rtl/eq/eq.f rtl/eq/eq_chk.f

# The LLR output stage under a soft reset, with the first beat held and with a stalling sink
TESTS += eq_out_unit
$(eval $(call pxo_sv_test,eq_out_unit,tb_pxo_eq_out,$(EQ_F) dv/unit/eq/tb_pxo_eq_out.f,601,,-Wno-UNUSEDPARAM))
