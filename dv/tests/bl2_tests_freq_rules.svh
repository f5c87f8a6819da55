  // TWO EVENTS OF ONE KIND IN ONE CYCLE
  // Dies 1 and 2 send a stray partial response in the same cycle, over wires of equal delay, so
  // both reach slice 0's requester together. The log keeps one and the other is counted only:
  // ERR_CNT and UNIT_CNT[freq] count two, and LOG_OVF_CNT one. Stray queries from both dies
  // in one cycle are counted the same way under the snooper's unit.
  localparam int FSNP_QUERY_UNTRACKED = 4;

  task automatic same_cycle_round(string what, logic [2:0] kind, int code, int flags, int unit, int event_code);
    line_t line = fab_line(0, 62, 0, 0);
    clear_events();
    `BL2_DIE(1, send_raw(kind, 60, 7, line, code, flags))
    `BL2_DIE(2, send_raw(kind, 61, 8, line, code, flags))
    repeat (200) @(posedge clk);
    expect_log(what, unit, event_code, 1'b1);
    expect_unit_count(what, unit, 2);
    expect_reg($sformatf("LOG_OVF_CNT %s", what), BL2_REG_LOG_OVF_CNT, 1);
    expect_reg($sformatf("FATAL_CNT %s", what), BL2_REG_FATAL_CNT, 0);
  endtask

  task automatic test_fab_log_same_cycle();
    fabric_start(3'b111);
    same_cycle_round("after two stray partial responses in one cycle", bl2_rdie_pkg::T2_PRESP,
                     bl2_rdie_pkg::R_MISS, bl2_rdie_pkg::FL_FINAL, BL2_UNIT_FREQ, FREQ_STRAY);
    same_cycle_round("after two stray queries in one cycle", bl2_rdie_pkg::T2_QUERY, 0, 0, BL2_UNIT_FSNP,
                     FSNP_QUERY_UNTRACKED);
    fabric_report();
  endtask

  // FV REQUEST FAILED AT THE REJECT LIMIT
  // With LIMITS.REJECT at 1 a DMA read is rejected twice: its first attempt carries no FV and its
  // retry holds the FV token. Dies 2 and 3 answer IM Reject, which is final, and die 1, the home,
  // answers Miss and gets the reject combined response. After the failure every die must get
  // one NOTICE copy, so that its FV entry clears before TO_FV.
  task automatic test_fab_fv_limit_notice();
    line_t line = fab_line(1, 62, 1, 1);
    ldata_t data[8];
    logic [1:0] resp;
    logic user;
    bit done = 0;
    int op;
    int unsigned notices[4];
    int unsigned fv_snoops[4];
    int unsigned snoops[4];
    fabric_start(3'b111);
    u_apb.write(BL2_REG_LIMITS, {8'd4, 8'd16, 8'd16, 8'd1});
    clear_events();
    die_force(2, line, bl2_rdie_pkg::R_IM_REJECT);
    die_force(3, line, bl2_rdie_pkg::R_IM_REJECT);
    save_snoops(snoops);
    for (int d = 1; d <= LINKS; d++) begin
      `BL2_DIE_GET(d, n_notices, notices[d])
      `BL2_DIE_GET(d, n_fv_snoops, fv_snoops[d])
    end
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    op = g_dma[0].u_bfm.post_read(line, 8'd6);
    while (!done) begin
      @(posedge clk);
      g_dma[0].u_bfm.take_result(op, done, resp, user, data);
    end
    repeat (CRESP_FLIGHT) @(posedge clk);
    die_force(2, line, -1);
    die_force(3, line, -1);
    g_dma[0].u_bfm.expect_error.delete(line);
    expect_equal("DMA read response at the reject limit", resp, 2'b10);
    for (int d = 1; d <= LINKS; d++) begin
      int unsigned value;
      expect_equal($sformatf("attempts seen by die %0d", d), die_snoops(d) - snoops[d], 2);
      `BL2_DIE_GET(d, n_fv_snoops, value)
      expect_equal($sformatf("FV attempts seen by die %0d", d), value - fv_snoops[d], 1);
      `BL2_DIE_GET(d, n_notices, value)
      expect_equal($sformatf("NOTICE copies at die %0d after the failed FV request", d), value - notices[d], 1);
    end
    expect_fab_event("after the failed FV request", BL2_UNIT_FREQ, FREQ_REJECT_LIMIT, 0, line, 0, 1'b1);
    fabric_report();
  endtask

  // UPGRADE WITH ITS DATA STILL ON THE WAY
  // This die holds a line MC_RO beside a read-only copy on die 2, and die 1, the home, answers
  // the upgrade with Miss. The combined response names die 1's memory, which die 1 sends only
  // after UPGRADE_MEM_DELAY cycles. The upgrade keeps its own copy, but its grant must wait for
  // that data, so the first beat comes no earlier than the delay after the request.
  localparam int UPGRADE_MEM_DELAY = 600;

  task automatic test_fab_upgrade_data_wait();
    line_t line = fab_line(2, 62, 2, 1);
    core_op_t result;
    int latency;
    fabric_start(3'b111);
    `BL2_DIE(2, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b0))
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    `BL2_DIE(1, mem_latency = UPGRADE_MEM_DELAY)
    core_wait(0, core_post(0, CMD_FETCH_EX, line), result);
    `BL2_DIE(1, mem_latency = 120)
    latency = int'(result.t_first - result.t_sent);
    $display("tb: upgrade granted %0d cycles after its request, home data delayed %0d", latency,
             UPGRADE_MEM_DELAY);
    expect_equal("status of the upgrade", result.status, ST_GRANT_EX);
    if (latency < UPGRADE_MEM_DELAY)
      tb_fail("test", $sformatf("upgrade granted %0d cycles after its request, before the home's data sent after %0d",
                                latency, UPGRADE_MEM_DELAY));
    expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h0ff0_0ff0, {8{$urandom}});
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_no_events("after the upgrade");
    fabric_report();
  endtask

  // LOST MARK IN THE COMBINE CYCLE OF CONFLICT RULE 3
  // A read here waits for die 1's partial response, which die 1 holds back by RULE3_HOLD
  // cycles, while die 1 sends an exclusive request of its own with FV, which outranks this die.
  // Die 1 starts its request k cycles after this die's snoop reached it, one round per k, so
  // that its snoop reaches this die's snooper in every cycle around the combine of the read.
  // Whichever wins, the reference model must never see the read's copy beside die 1's
  // exclusive copy.
  localparam int RULE3_HOLD = 40;
  localparam int RULE3_FIRST = 10;
  localparam int RULE3_LAST = 90;

  task automatic test_fab_rule3_combine_cycle();
    int unsigned rejects = 0;
    int unsigned lost = 0;
    fabric_start(3'b111);
    for (int k = RULE3_FIRST; k <= RULE3_LAST; k++) begin
      line_t line = fab_line(k % SLICES, 63, k, 2);
      int seen;
      int ticket;
      int result;
      core_op_t op;
      bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
      how.delay = RULE3_HOLD;
      die_misbehave(1, how);
      seen = die_seq_count(1, line);
      ticket = core_post(k % 8, CMD_FETCH_RO, line);
      while (die_seq_count(1, line) == seen) @(posedge clk);
      repeat (k) @(posedge clk);
      `BL2_DIE(1, request(bl2_rdie_pkg::FC_READ_EX, line, result, 1'b1))
      core_wait(k % 8, ticket, op);
      expect_equal($sformatf("status of the read in round %0d", k), op.status, ST_GRANT_RO);
      if (bl2_rdie_pkg::is_reject(result)) rejects++;
      if (die_seq_count(1, line) > seen + 1) lost++;
      core_expect(k % 8, CMD_UNTOUCH, line, ST_DONE);
    end
    $display("tb: %0d rounds, %0d reads retried, %0d requests of die 1 failed", RULE3_LAST - RULE3_FIRST + 1, lost,
             rejects);
    fabric_report();
  endtask

`undef BL2_DIE_GET
