`include "bl2_tests_core.svh"
`include "bl2_tests_io.svh"
`include "bl2_tests_ras.svh"

  // UP BUILD END TO END
  task automatic test_up_e2e();
    ldata_t data;
    logic [1:0] resp;
    test_smoke();
    test_store_merge();
    for (int p = 0; p < AXIS_PORTS; p++) begin
      line_t line = make_line(p, 50, 1);
      dma_write(p, line, random_line_data(), '1, 8'(p), resp);
      dma_read(1 - p, line, 8'd3, data, resp);
      core_expect(p, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(p, CMD_STORE, line, ST_DONE, 1'b1, 32'hff, {8{$urandom}});
      core_expect(p, CMD_UNTOUCH, line, ST_DONE);
      dma_read(p, line, 8'd4, data, resp);
    end
    start_random_traffic(52);
    wait_all_idle();
    read_back_dma_lines();
  endtask

  // TEST SELECTION
  // Each test runs from its own process, started when its name matches, so that no single
  // process holds every test body once the tasks are inlined.
  bit test_started;
  bit test_found;
  bit test_done;

`define BL2_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_found = 1; \
      CALL; \
      test_done = 1; \
    end \
  end

  `BL2_TEST("smoke", test_smoke())
  `BL2_TEST("hit_latency", test_hit_latency())
  `BL2_TEST("miss_memory", test_miss_memory())
  `BL2_TEST("store_merge", test_store_merge())
  `BL2_TEST("xi", test_xi())
  `BL2_TEST("demote", test_demote())
  `BL2_TEST("untouch", test_untouch())
  `BL2_TEST("prefetch", test_prefetch())
  `BL2_TEST("cex", test_cex())
  `BL2_TEST("dma", test_dma())
  `BL2_TEST("dma_meets_miss", test_dma_meets_miss())
  `BL2_TEST("mem_read_stall", test_mem_read_stall())
  `BL2_TEST("dma_partial", test_dma_partial())
  `BL2_TEST("illegal", test_illegal())
  `BL2_TEST("store_before_grant", test_store_before_grant())
  `BL2_TEST("illegal_burst", test_illegal_burst())
  `BL2_TEST("mem_error", test_mem_error())
  `BL2_TEST("regs_reset", test_regs_reset())
  `BL2_TEST("backpressure", test_backpressure())
  `BL2_TEST("untouch_then_fetch", test_untouch_then_fetch())
  `BL2_TEST("untouch_own_fetch", test_untouch_own_fetch())
  `BL2_TEST("demote_own_fetch", test_demote_own_fetch())
  `BL2_TEST("demote_then_fetch", test_demote_then_fetch())
  `BL2_TEST("victim_hit", test_victim_hit())
  `BL2_TEST("pinned_set", test_pinned_set())
  `BL2_TEST("xi_behind_grant", test_xi_behind_grant())
  `BL2_TEST("random", test_random())
  `BL2_TEST("reset_mid", test_reset_mid())
  `BL2_TEST("stream", test_stream())
  `BL2_TEST("up_e2e", test_up_e2e())
`ifndef BL2_TB_UP
  `BL2_TEST("fab_link_init", test_fab_link_init())
  `BL2_TEST("fab_miss", test_fab_miss())
  `BL2_TEST("fab_intervention", test_fab_intervention())
  `BL2_TEST("stream_fabric", test_stream_fabric())
  `BL2_TEST("fab_upgrade", test_fab_upgrade())
  `BL2_TEST("fab_castout", test_fab_castout())
  `BL2_TEST("fab_snooped", test_fab_snooped())
  `BL2_TEST("fab_link_reset", test_fab_link_reset())
  `BL2_TEST("fab_link_stall", test_fab_link_stall())
  `BL2_TEST("fab_presp_missing", test_fab_presp_missing())
  `BL2_TEST("fab_presp_inconsistent", test_fab_presp_inconsistent())
  `BL2_TEST("fab_fresp_missing", test_fab_fresp_missing())
  `BL2_TEST("fab_data_missing", test_fab_data_missing())
  `BL2_TEST("fab_stray_responses", test_fab_stray_responses())
  `BL2_TEST("fab_cresp_missing", test_fab_cresp_missing())
  `BL2_TEST("fab_giveup_remote_home", test_fab_giveup_remote_home())
  `BL2_TEST("fab_giveup_clean_line", test_fab_giveup_clean_line())
  `BL2_TEST("fab_no_live_die", test_fab_no_live_die())
  `BL2_TEST("fab_bad_beat", test_fab_bad_beat())
  `BL2_TEST("fab_drop_beat", test_fab_drop_beat())
  `BL2_TEST("fab_reject_limit", test_fab_reject_limit())
  `BL2_TEST("fab_castout_race", test_fab_castout_race())
  `BL2_TEST("fab_reject_after_xi", test_fab_reject_after_xi())
  `BL2_TEST("fab_castout_full_home", test_fab_castout_full_home())
  `BL2_TEST("fab_castout_removed_home", test_fab_castout_removed_home())
  `BL2_TEST("fab_two_masters_fresp", test_fab_two_masters_fresp())
  `BL2_TEST("fab_model_combine_rank", test_fab_model_combine_rank())
  `BL2_TEST("fab_model_castout_install", test_fab_model_castout_install())
  `BL2_TEST("fab_model_snoop_timeout", test_fab_model_snoop_timeout())
  `BL2_TEST("fab_model_victim_swap", test_fab_model_victim_swap())
  `BL2_TEST("fab_model_fv_local_clear", test_fab_model_fv_local_clear())
  `BL2_TEST("fab_home_read", test_fab_home_read())
  `BL2_TEST("fab_snoop_trackers", test_fab_snoop_trackers())
  `BL2_TEST("fab_log_same_cycle", test_fab_log_same_cycle())
  `BL2_TEST("fab_fv_limit_notice", test_fab_fv_limit_notice())
  `BL2_TEST("fab_upgrade_data_wait", test_fab_upgrade_data_wait())
  `BL2_TEST("fab_rule3_combine_cycle", test_fab_rule3_combine_cycle())
  `BL2_TEST("model_list_tail", test_model_list_tail())
  `BL2_TEST("model_data_bank", test_model_data_bank())
`endif
  `BL2_TEST("regs_map", test_regs_map())
  `BL2_TEST("regs_offset", test_regs_offset())
  `BL2_TEST("counters", test_counters())
  `BL2_TEST("fetch_ex_then_ro", test_fetch_ex_then_ro())
  `BL2_TEST("ack_log", test_ack_log())
  `BL2_TEST("tag_reuse", test_tag_reuse())
  `BL2_TEST("xi_blame", test_xi_blame())
  `BL2_TEST("reset_open", test_reset_open())
  `BL2_TEST("dma_4k", test_dma_4k())
  `BL2_TEST("dma_wlast", test_dma_wlast())
  `BL2_TEST("dma_same_id", test_dma_same_id())
  `BL2_TEST("mem_write_error", test_mem_write_error())
  `BL2_TEST("mem_late_read", test_mem_late_read())
  `BL2_TEST("mem_lost_read_trackers", test_mem_lost_read_trackers())
  `BL2_TEST("dma_window", test_dma_window())
  `BL2_TEST("dma_poison", test_dma_poison())
  `BL2_TEST("dma_range", test_dma_range())
  `BL2_TEST("dma_hot_read", test_dma_hot_read())
  `BL2_TEST("line_delete", test_line_delete())
  `BL2_TEST("line_delete_miss", test_line_delete_miss())
`ifndef BL2_TB_UP
  `BL2_TEST("dma_remote_home", test_dma_remote_home())
  `BL2_TEST("pair_early_im_data", test_pair_early_im_data())
  `BL2_TEST("pair_stray_data", test_pair_stray_data())
  `BL2_TEST("pair_stray_castout_data", test_pair_stray_castout_data())
  `BL2_TEST("pair_skip_dup_tag", test_pair_skip_dup_tag())
  `BL2_TEST("pair_skip_lost_data", test_pair_skip_lost_data())
  `BL2_TEST("pair_skip_castout_tag", test_pair_skip_castout_tag())
  `BL2_TEST("pair_park_wrap", test_pair_park_wrap())
  `BL2_TEST("pair_park_wrap_remote", test_pair_park_wrap_remote())
  `BL2_TEST("pair_park_wrap_castout", test_pair_park_wrap_castout())
  `BL2_TEST("dma_remote_held", test_dma_remote_held())
  `BL2_TEST("dma_remote_partial", test_dma_remote_partial())
  `BL2_TEST("layout_e2e", test_layout_e2e())
  `BL2_TEST("layout_fabric", test_layout_fabric())
  `BL2_TEST("layout_ro_hit_xi", test_layout_ro_hit_xi())
  `BL2_TEST("layout_local", test_layout_local())
  `BL2_TEST("layout_upgrade", test_layout_upgrade())
  `BL2_TEST("layout_dma", test_layout_dma())
  `BL2_TEST("layout_dma_bursts", test_layout_dma_bursts())
  `BL2_TEST("layout_illegal", test_layout_illegal())
`endif

  task automatic run_test();
    test_started = 1;
    repeat (2) @(posedge clk);
    if (!test_found) begin
      tb_fail("tb", $sformatf("no test named %s", test_name));
      return;
    end
    wait (test_done);
  endtask
`include "bl2_tests_regs.svh"
`include "bl2_tests_dmafab.svh"
`include "bl2_tests_edge_rules.svh"
`include "bl2_tests_verify.svh"
`include "bl2_tests_windows.svh"
`include "bl2_tests_fsnp_rules.svh"
`include "bl2_tests_portfix_a.svh"
`include "bl2_tests_miscfix.svh"
`include "bl2_tests_homefix.svh"
`include "bl2_tests_pairing.svh"
`include "bl2_tests_park.svh"
`ifndef BL2_TB_UP
`include "bl2_tests_layout.svh"
`endif
`include "bl2_tests_portfix_b.svh"
`include "bl2_tests_remhome.svh"
`include "bl2_tests_tagloss.svh"
`include "bl2_tests_answer.svh"
`include "bl2_tests_abort_pass.svh"
`include "bl2_tests_cuts.svh"
`include "bl2_tests_ports.svh"
