// Top-level test bench

module pxo_top_tests;

  pxo_tb_top tb ();

  pxo_test_scene scene ();

  pxo_test_regs test_regs ();
  pxo_test_desc_checks test_desc_checks ();
  pxo_test_queue test_queue ();
  pxo_test_dispatch test_dispatch ();
  pxo_test_inflight test_inflight ();
  pxo_test_axi_err test_axi_err ();
  pxo_test_ring_full test_ring_full ();
  pxo_test_irq test_irq ();
  pxo_test_soft_reset test_soft_reset ();
  pxo_test_hard_reset test_hard_reset ();
  pxo_test_llr_count test_llr_count ();
  pxo_test_meet test_meet ();
  pxo_test_overrun test_overrun ();
  pxo_test_hold_beats test_hold_beats ();
  pxo_test_renumber test_renumber ();
  pxo_test_claim test_claim ();
  pxo_test_disable test_disable ();
  pxo_test_lock_meet test_lock_meet ();
  pxo_test_carrier_lock test_carrier_lock ();
  pxo_test_config_settle test_config_settle ();
  pxo_test_abort_beat test_abort_beat ();
  pxo_test_dmrs_release test_dmrs_release ();
  pxo_test_case test_case ();
  pxo_test_lead test_lead ();
  pxo_test_search test_search ();
  pxo_test_search_meet test_search_meet ();
  pxo_test_track_half test_track_half ();

endmodule
