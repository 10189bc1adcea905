# Common library builds and tests

COMMON_F := rtl/common/common.f
COMMON_CHK_F := rtl/common/common_chk.f

# Lint each library module with its checkers, and elaborate it alone, in its
# flop and its macro form, and the FIFO also with flops forced above the macro size and
# with forwarding into macros forced below it
COMMON_BUILDS := pxo_rst_sync pxo_ram_sp pxo_ram_sp_flops pxo_rf_1r1w pxo_rf_1r1w_macros
COMMON_BUILDS += pxo_fifo pxo_fifo_rf pxo_fifo_flops pxo_fifo_forward pxo_sat_count
COMMON_TOP_pxo_rst_sync := pxo_rst_sync
COMMON_TOP_pxo_ram_sp := pxo_ram_sp
COMMON_TOP_pxo_ram_sp_flops := pxo_ram_sp
COMMON_PARAMS_pxo_ram_sp_flops := DEPTH=100 WIDTH=40
COMMON_TOP_pxo_rf_1r1w := pxo_rf_1r1w
COMMON_TOP_pxo_rf_1r1w_macros := pxo_rf_1r1w
COMMON_PARAMS_pxo_rf_1r1w_macros := DEPTH=300 WIDTH=70
COMMON_TOP_pxo_fifo := pxo_fifo
COMMON_TOP_pxo_fifo_rf := pxo_fifo
COMMON_PARAMS_pxo_fifo_rf := DEPTH=200 WIDTH=48
COMMON_TOP_pxo_fifo_flops := pxo_fifo
COMMON_PARAMS_pxo_fifo_flops := DEPTH=9 WIDTH=581 FLOPS=1
COMMON_TOP_pxo_fifo_forward := pxo_fifo
COMMON_TOP_pxo_sat_count := pxo_sat_count
COMMON_PARAMS_pxo_fifo_forward := DEPTH=16 WIDTH=254 MACROS=1 FORWARD=1

LINT_BUILDS += $(COMMON_BUILDS)
ELAB_BUILDS += $(COMMON_BUILDS)
$(foreach build,$(COMMON_BUILDS),$(eval LINT_TOP_$(build) := $(COMMON_TOP_$(build))))
$(foreach build,$(COMMON_BUILDS),$(eval LINT_F_$(build) := $(COMMON_F) $(COMMON_CHK_F)))
$(foreach build,$(COMMON_BUILDS),$(eval LINT_PARAMS_$(build) := $(COMMON_PARAMS_$(build))))
$(foreach build,$(COMMON_BUILDS),$(eval ELAB_TOP_$(build) := $(COMMON_TOP_$(build))))
$(foreach build,$(COMMON_BUILDS),$(eval ELAB_F_$(build) := $(COMMON_F)))
$(foreach build,$(COMMON_BUILDS),$(eval ELAB_PARAMS_$(build) := $(COMMON_PARAMS_$(build))))

# Library unit tests
TESTS += common_rst_sync
$(eval $(call pxo_sv_test,common_rst_sync,tb_pxo_rst_sync,$(COMMON_F) $(COMMON_CHK_F) dv/unit/common/tb_pxo_rst_sync.f,101))

TESTS += common_fifo
$(eval $(call pxo_sv_test,common_fifo,tb_pxo_fifo,$(COMMON_F) $(COMMON_CHK_F) dv/unit/common/tb_pxo_fifo.f,202))

TESTS += common_ram_sp
$(eval $(call pxo_sv_test,common_ram_sp,tb_pxo_ram_sp,$(COMMON_F) $(COMMON_CHK_F) dv/unit/common/tb_pxo_ram_sp.f,404))

TESTS += common_rf_1r1w
$(eval $(call pxo_sv_test,common_rf_1r1w,tb_pxo_rf_1r1w,$(COMMON_F) $(COMMON_CHK_F) dv/unit/common/tb_pxo_rf_1r1w.f,505))

TESTS += common_sat_count
$(eval $(call pxo_sv_test,common_sat_count,tb_pxo_sat_count,$(COMMON_F) $(COMMON_CHK_F) dv/unit/common/tb_pxo_sat_count.f,606))

# Every word of the shared cosine and sine table against the model's table
TESTS += common_sincos_rom
$(eval $(call pxo_verilate,common_sincos_rom_tb,tb_pxo_sincos_rom,dv/unit/common/tb_pxo_sincos_rom.f))
$(eval $(call pxo_py_test,common_sincos_rom,dv/unit/common/sincos_rom_test.py,--sim $(BUILD)/common_sincos_rom_tb/obj_dir/sim \
  --work $(BUILD)/common_sincos_rom -- $(RUN_FLAGS) +verilator+seed+33))
test-common_sincos_rom: $(BUILD)/common_sincos_rom_tb/obj_dir/sim
