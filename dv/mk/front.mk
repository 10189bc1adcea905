# Front-end unit tests

FRONT_F := rtl/common/common.f rtl/common/common_chk.f rtl/ingress/ingress.f rtl/ingress/ingress_chk.f
FRONT_F += rtl/fram/fram.f rtl/fram/fram_chk.f

# Tracking loads, a grid restart and a tracking slip through the ingress and the framer
TESTS += front_trk_unit
$(eval $(call pxo_sv_test,front_trk_unit,tb_pxo_front_trk,$(FRONT_F) dv/unit/front/tb_pxo_front_trk.f,505))

# A grid restart in the vector after a window, with the restart window starting at once and
# two vectors later, and once with the back-off settled at the last edge before the enable
FRAM_F := rtl/common/common.f rtl/common/common_chk.f rtl/fram/fram.f rtl/fram/fram_chk.f
TESTS += fram_restart_unit fram_restart_gap_unit fram_restart_late_unit
$(eval $(call pxo_sv_test,fram_restart_unit,tb_pxo_fram_restart,$(FRAM_F) dv/unit/front/tb_pxo_fram_restart.f,506,+gap=0))
$(eval $(call pxo_sv_test,fram_restart_gap_unit,tb_pxo_fram_restart,$(FRAM_F) dv/unit/front/tb_pxo_fram_restart.f,507,+gap=2))
$(eval $(call pxo_sv_test,fram_restart_late_unit,tb_pxo_fram_restart,$(FRAM_F) dv/unit/front/tb_pxo_fram_restart.f,508,+gap=0 +late=1))
