  // FETCH HELD BEHIND THE SAME CORE'S UNTOUCH
  // The UNTOUCH and the FETCH_RO leave the core in consecutive cycles. If the fetch
  // overtook the UNTOUCH, the late UNTOUCH would clear the core's bit while it holds the
  // line, and the next exclusive fetch would send it no XI.
  task automatic test_untouch_then_fetch();
    for (int s = 0; s < SLICES; s++) begin
      line_t line = make_line(s, 40, 1);
      int ids[2];
      int xi_count0;
      core_op_t result;
      core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
      ids[0] = core_post(2, CMD_UNTOUCH, line);
      ids[1] = core_post(2, CMD_FETCH_RO, line);
      core_wait(2, ids[0], result);
      expect_equal("UNTOUCH status", result.status, ST_DONE);
      core_wait(2, ids[1], result);
      expect_equal("FETCH_RO after UNTOUCH status", result.status, ST_GRANT_RO);
      expect_hold(2, line, HOLD_RO);
      xi_count0 = core_xi_count(2, line);
      core_expect(5, CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_equal("XIs to the refetching core", core_xi_count(2, line) - xi_count0, 1);
      expect_hold(2, line, HOLD_NONE);
    end
  endtask

  // UNTOUCH BEHIND THE SAME CORE'S OWN FETCH
  // Core 2 breaks the core contract: it sends UNTOUCH of a line while its own FETCH_RO of
  // the line is outstanding. Its grant is held in the response path so that the UNTOUCH
  // passes after the grant pass. The UNTOUCH must leave core 2's bit set, so the later
  // exclusive fetch by core 5 invalidates core 2 before core 5 stores.
  task automatic test_untouch_own_fetch();
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int s = 0; s < SLICES; s++) begin
      line_t line = make_line(s, 46, 1);
      int ids[2];
      int xi_count0;
      core_op_t result;
      core_holds(2, 1'b1, 1'b0, 1'b0);
      ids[0] = core_post(2, CMD_FETCH_RO, line);
      while (!core_rsp_valid[2]) @(posedge clk);
      ids[1] = core_post(2, CMD_UNTOUCH, line);
      repeat (60) @(posedge clk);
      core_holds(2, 1'b0, 1'b0, 1'b0);
      core_wait(2, ids[0], result);
      expect_equal("held FETCH_RO status", result.status, ST_GRANT_RO);
      core_wait(2, ids[1], result);
      expect_equal("UNTOUCH status", result.status, ST_DONE);
      expect_hold(2, line, HOLD_RO);
      xi_count0 = core_xi_count(2, line);
      core_expect(5, CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_equal("XIs to the core that sent the UNTOUCH", core_xi_count(2, line) - xi_count0, 1);
      expect_hold(2, line, HOLD_NONE);
      core_expect(5, CMD_STORE, line, ST_DONE, 1'b0, 32'hffff_ffff, {8{$urandom}});
      core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  // DEMOTE BEHIND THE SAME CORE'S OWN FETCH
  // Core 2 breaks the core contract: it sends DEMOTE of a line while its own FETCH_EX of the
  // line is outstanding, with the grant held in the response path so that the DEMOTE passes
  // after the grant pass. The DEMOTE must leave the line exclusive, so core 2 may still store
  // to it, and core 5's read later demotes core 2 and sees the stored bytes.
  task automatic test_demote_own_fetch();
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int s = 0; s < SLICES; s++) begin
      line_t line = make_line(s, 47, 1);
      int ids[2];
      int xi_count0;
      core_op_t result;
      core_holds(2, 1'b1, 1'b0, 1'b0);
      ids[0] = core_post(2, CMD_FETCH_EX, line);
      while (!core_rsp_valid[2]) @(posedge clk);
      ids[1] = core_post(2, CMD_DEMOTE, line);
      repeat (60) @(posedge clk);
      core_holds(2, 1'b0, 1'b0, 1'b0);
      core_wait(2, ids[0], result);
      expect_equal("held FETCH_EX status", result.status, ST_GRANT_EX);
      core_wait(2, ids[1], result);
      expect_equal("DEMOTE status", result.status, ST_DONE);
      expect_hold(2, line, HOLD_EX);
      core_expect(2, CMD_STORE, line, ST_DONE, 1'b1, 32'h00ff_ff00, {8{$urandom}});
      xi_count0 = core_xi_count(2, line);
      core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_equal("XIs to the core that sent the DEMOTE", core_xi_count(2, line) - xi_count0, 1);
      expect_hold(2, line, HOLD_RO);
    end
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  // FETCH HELD BEHIND THE SAME CORE'S DEMOTE
  // If FETCH_EX overtook the DEMOTE, the late DEMOTE would leave the core read-only in
  // the directory while it holds the line exclusive, and its next store would be refused.
  task automatic test_demote_then_fetch();
    for (int s = 0; s < SLICES; s++) begin
      line_t line = make_line(s, 41, 1);
      int ids[2];
      int xi_count0;
      core_op_t result;
      core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(2, CMD_STORE, line, ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
      ids[0] = core_post(2, CMD_DEMOTE, line);
      ids[1] = core_post(2, CMD_FETCH_EX, line);
      core_wait(2, ids[0], result);
      expect_equal("DEMOTE status", result.status, ST_DONE);
      core_wait(2, ids[1], result);
      expect_equal("FETCH_EX after DEMOTE status", result.status, ST_GRANT_EX);
      core_expect(2, CMD_STORE, line, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
      xi_count0 = core_xi_count(2, line);
      core_expect(5, CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_equal("XIs to the old owner", core_xi_count(2, line) - xi_count0, 1);
      expect_hold(2, line, HOLD_NONE);
    end
  endtask

  // HIT TO A VICTIM DURING ITS MISS
  // Core 5 owns every way of one set, changed. A miss into the set picks one of them as
  // victim, and sixteen reads of the resident lines arrive while the miss waits for memory.
  // The read of the victim must wait for the fill and then miss, never be granted from
  // the way being replaced.
  task automatic test_victim_hit();
    localparam int SET = 42;
    int miss_id;
    core_op_t result;
    line_t lines[17];
    for (int t = 0; t <= WAYS; t++) lines[t] = make_line(1, SET, t);
    for (int t = 0; t < WAYS; t++) begin
      core_expect(5, CMD_FETCH_EX, lines[t], ST_GRANT_EX);
      core_expect(5, CMD_STORE, lines[t], ST_DONE, t[0], 32'h1 << t, {8{$urandom}});
    end
    wait_all_idle();
    miss_id = core_post(3, CMD_FETCH_RO, lines[WAYS]);
    repeat (8) @(posedge clk);
    for (int t = 0; t < WAYS; t++) void'(core_post(6 + t / 2, CMD_FETCH_RO, lines[t]));
    core_wait(3, miss_id, result);
    expect_equal("miss status", result.status, ST_GRANT_RO);
    wait_all_idle();

    // every copy still held must be in the L2: exclusive fetches by one core find and
    // invalidate them all, and the ownership checks fail on any copy that was missed
    for (int t = 0; t <= WAYS; t++) core_expect(14, CMD_FETCH_EX, lines[t], ST_GRANT_EX);
    for (int t = 0; t <= WAYS; t++)
      for (int c = 0; c < 14; c++) expect_hold(c, lines[t], HOLD_NONE);
  endtask

  // MISS INTO A SET WHOSE WAYS ARE ALL PINNED
  // Core 5 owns every way of one set and holds back its acknowledgments, so sixteen
  // exclusive fetches by other cores each pin one way while they wait. A miss into the
  // set must then wait, and complete once the ways are released.
  task automatic test_pinned_set();
    localparam int SET = 43;
    line_t lines[17];
    int miss_id;
    int xi_total;
    core_op_t result;
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int t = 0; t <= WAYS; t++) lines[t] = make_line(2, SET, t);
    for (int t = 0; t < WAYS; t++) core_expect(5, CMD_FETCH_EX, lines[t], ST_GRANT_EX);
    wait_all_idle();
    core_holds(5, 1'b0, 1'b0, 1'b1);
    for (int t = 0; t < WAYS; t++) void'(core_post(6 + t / 2, CMD_FETCH_EX, lines[t]));
    for (int wait_cycles = 0; wait_cycles < 400; wait_cycles++) begin
      xi_total = 0;
      for (int t = 0; t < WAYS; t++) xi_total += core_xi_count(5, lines[t]);
      if (xi_total == WAYS) break;
      @(posedge clk);
    end
    expect_equal("XIs taken by the owner of the set", xi_total, WAYS);
    miss_id = core_post(3, CMD_FETCH_RO, lines[WAYS]);
    repeat (300) @(posedge clk);
    if (core_idle(3))
      tb_fail("test", "the miss completed while every way of its set was pinned");
    core_holds(5, 1'b0, 1'b0, 1'b0);
    core_wait(3, miss_id, result);
    expect_equal("miss status after the ways were released", result.status, ST_GRANT_RO);
    wait_all_idle();
    for (int t = 0; t < WAYS; t++) expect_hold(5, lines[t], HOLD_NONE);
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  // XI HELD BEHIND A GRANT UNDER RESPONSE BACKPRESSURE
  // Core 2's grant waits in its response path while core 5 asks for the line exclusive.
  // The XI to core 2 must not be offered until core 2 has taken the grant.
  task automatic test_xi_behind_grant();
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(round, 44, 1);
      int ids[2];
      bit early = 0;
      core_op_t result;
      core_holds(2, 1'b1, 1'b0, 1'b0);
      ids[0] = core_post(2, CMD_FETCH_EX, line);
      while (!core_rsp_valid[2]) @(posedge clk);
      ids[1] = core_post(5, CMD_FETCH_EX, line);
      for (int i = 0; i < 300; i++) begin
        @(posedge clk);
        if (core_xi_valid[2] && core_xi_line[2*BL2_LINE_W +: BL2_LINE_W] == line) early = 1;
      end
      if (early) tb_fail("test", "XI offered to core 2 while its grant of the line waited in its response path");
      if (round == 0) core_holds(2, 1'b0, 1'b0, 1'b0);
      else begin
        core_holds(2, 1'b0, 1'b0, 1'b0);
        core_knobs(2, 15, 100, 1);
      end
      core_wait(2, ids[0], result);
      expect_equal("held grant status", result.status, ST_GRANT_EX);
      core_wait(5, ids[1], result);
      expect_equal("second requester status", result.status, ST_GRANT_EX);
      expect_hold(2, line, HOLD_NONE);
      core_knobs(2, 100, 100, 1);
    end
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask
