# Cell search builds and unit tests

SSS_F := rtl/common/common.f rtl/sss/sss.f
SSS_CHK_F := rtl/common/common_chk.f rtl/sss/sss_chk.f
TRK_F := rtl/common/common.f rtl/trk/trk.f

# Lint and elaborate the search unit and the tracking unit alone
LINT_BUILDS += sss sss_chk trk
LINT_TOP_sss := pxo_sss
LINT_F_sss := $(SSS_F)
LINT_TOP_sss_chk := pxo_sss
LINT_F_sss_chk := $(SSS_F) $(SSS_CHK_F)
LINT_TOP_trk := pxo_trk
LINT_F_trk := $(TRK_F)
ELAB_BUILDS += sss trk
ELAB_TOP_sss := pxo_sss
ELAB_F_sss := $(SSS_F)
ELAB_TOP_trk := pxo_trk
ELAB_F_trk := $(TRK_F)

# Unit test of the burst processor against a NumPy evaluation of its page
TESTS += sss_proc_unit
$(eval $(call pxo_verilate,sss_proc_unit_tb,pxo_sss_proc_tb,$(SSS_F) dv/unit/sss/sss_proc_tb.f,-Wno-UNUSEDPARAM))
$(eval $(call pxo_py_test,sss_proc_unit,dv/unit/sss/sss_proc_test.py,--sim $(BUILD)/sss_proc_unit_tb/obj_dir/sim \
  --work $(BUILD)/sss_proc_unit --seed 23 -- $(RUN_FLAGS) +verilator+seed+23))
test-sss_proc_unit: $(BUILD)/sss_proc_unit_tb/obj_dir/sim

# Unit test of the search sequencer and its register window
TESTS += sss_unit
$(eval $(call pxo_verilate,sss_unit_tb,pxo_sss_tb,$(SSS_F) $(SSS_CHK_F) dv/unit/sss/sss_tb.f))
$(eval $(call pxo_py_test,sss_unit,dv/unit/sss/sss_test.py,--sim $(BUILD)/sss_unit_tb/obj_dir/sim \
  --work $(BUILD)/sss_unit --seed 29 -- $(RUN_FLAGS) +verilator+seed+29))
test-sss_unit: $(BUILD)/sss_unit_tb/obj_dir/sim
