# Common library builds and tests

COMMON_F := rtl/common/common.f
COMMON_CHK_F := rtl/common/common_chk.f

# Lint and elaborate each library module on its own
COMMON_MODULES := pxo_rst_sync
LINT_BUILDS += $(COMMON_MODULES)
ELAB_BUILDS += $(COMMON_MODULES)
$(foreach module,$(COMMON_MODULES),$(eval LINT_TOP_$(module) := $(module)))
$(foreach module,$(COMMON_MODULES),$(eval LINT_F_$(module) := $(COMMON_F)))
$(foreach module,$(COMMON_MODULES),$(eval ELAB_TOP_$(module) := $(module)))
$(foreach module,$(COMMON_MODULES),$(eval ELAB_F_$(module) := $(COMMON_F)))

# Library unit tests
TESTS += common_rst_sync
$(eval $(call pxo_sv_test,common_rst_sync,tb_pxo_rst_sync,$(COMMON_F) dv/unit/common/tb_pxo_rst_sync.f,101))
