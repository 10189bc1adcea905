dv/tests/pxo_test_scene.sv
dv/tests/pxo_test_regs.sv
dv/tests/pxo_test_desc_checks.sv
dv/tests/pxo_test_queue.sv
dv/tests/pxo_test_dispatch.sv
dv/tests/pxo_test_inflight.sv
dv/tests/pxo_test_axi_err.sv
dv/tests/pxo_test_ring_full.sv
dv/tests/pxo_test_irq.sv
dv/tests/pxo_test_soft_reset.sv
dv/tests/pxo_test_hard_reset.sv
dv/tests/pxo_test_llr_count.sv
dv/tests/pxo_test_meet.sv
dv/tests/pxo_test_overrun.sv
dv/tests/pxo_test_hold_beats.sv
dv/tests/pxo_test_renumber.sv
dv/tests/pxo_test_claim.sv
dv/tests/pxo_test_disable.sv
dv/tests/pxo_test_lock_meet.sv
dv/tests/pxo_test_carrier_lock.sv
dv/tests/pxo_test_config_settle.sv
dv/tests/pxo_test_abort_beat.sv
dv/tests/pxo_test_dmrs_release.sv
dv/tests/pxo_test_lead.sv
dv/tests/pxo_test_case.sv
dv/tests/pxo_test_search.sv
dv/tests/pxo_test_search_meet.sv
dv/tests/pxo_test_track_half.sv
dv/tests/pxo_top_tests.sv
