  // UNTOUCH OR DEMOTE BEHIND THE SAME CORE'S SLOW FETCH
  // Core 0 sends FETCH_EX of a line that misses, with memory reads taking 300 cycles, and 20
  // cycles later UNTOUCH or DEMOTE of the same line. The store-class request must pass in its
  // turn while the fetch's tracker is active, so it leaves the line unchanged, answers DONE long
  // before the grant, and the core stays in the directory as exclusive owner.
  localparam int SLOW_MEMORY = 300;
  localparam int STORE_CLASS_BOUND = 100;

  task automatic own_fetch_slow(logic [3:0] cmd);
    int saved_latency = u_mem.read_latency;
    u_mem.read_latency = SLOW_MEMORY;
    for (int s = 0; s < 2; s++) begin
      line_t line = make_line(s, 49, 3);
      int fetch_id;
      int second_id;
      int xi_before;
      core_op_t fetch;
      core_op_t second;

      fetch_id = core_post(0, CMD_FETCH_EX, line);
      repeat (20) @(posedge clk);
      second_id = core_post(0, cmd, line);
      core_wait(0, second_id, second);
      core_wait(0, fetch_id, fetch);
      expect_equal($sformatf("%s status, slice %0d", cmd_name(cmd), s), second.status, ST_DONE);
      expect_equal($sformatf("FETCH_EX status, slice %0d", s), fetch.status, ST_GRANT_EX);
      if (second.t_done - second.t_sent > STORE_CLASS_BOUND)
        tb_fail("test", $sformatf("%s behind the own fetch answered %0d cycles after it was sent, bound %0d",
                                  cmd_name(cmd), second.t_done - second.t_sent, STORE_CLASS_BOUND));
      if (second.t_done > fetch.t_first)
        tb_fail("test", $sformatf("%s answered at cycle %0d, after the grant's first beat at cycle %0d",
                                  cmd_name(cmd), second.t_done, fetch.t_first));
      expect_hold(0, line, HOLD_EX);

      // the directory still names core 0 as owner
      core_expect(0, CMD_STORE, line, ST_DONE, 1'b1, 32'h0ff0_0ff0, {8{$urandom}});
      xi_before = core_xi_count(0, line);
      core_expect(5, CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_equal($sformatf("XIs to core 0 when core 5 takes the line, slice %0d", s),
                   core_xi_count(0, line) - xi_before, 1);
      expect_hold(0, line, HOLD_NONE);
      core_expect(5, CMD_STORE, line, ST_DONE, 1'b0, 32'hffff_ffff, {8{$urandom}});
      core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    u_mem.read_latency = saved_latency;
  endtask

  task automatic test_untouch_own_fetch_slow();
    own_fetch_slow(CMD_UNTOUCH);
  endtask

  task automatic test_demote_own_fetch_slow();
    own_fetch_slow(CMD_DEMOTE);
  endtask

  // DMA FILL AFTER A LINE DELETE UNDER CORE CONTENTION
  // Every core and both DMA ports hit 20 lines of one set of slice 2 while the patrol scrub
  // runs every few cycles, and ways of that set are deleted in the middle of the traffic. DMA
  // reads take the cores' lines, and the two ports write six more lines of the set, three
  // each, that no core stores to, so that the reference model orders every write. Every
  // request must be answered within REQUEST_BOUND cycles of being sent, and the traffic must
  // drain within DRAIN_BOUND cycles of the last delete. Plusargs: deletes (ways deleted, 4)
  // and scrub (the SCRUB value, 2).
  localparam int STARVE_SLICE = 2;
  localparam int STARVE_SET = 3;
  localparam int STARVE_LINES = 20;
  localparam int STARVE_DMA_LINES = 6;
  localparam int STARVE_OPS = 120;
  localparam int STARVE_DMA_OPS = 60;
  localparam longint DRAIN_BOUND = 30000;
  localparam longint REQUEST_BOUND = 10000;

  // AGE OF EVERY OUTSTANDING REQUEST
  // Checked every 256 cycles while age_watch is set. The first request found older than
  // REQUEST_BOUND fails the test and stops the watch.
  bit age_watch;
  bit age_tripped;

  for (genvar c = 0; c < CORES; c++) begin : g_core_age
    always @(posedge clk)
      if (age_watch && !age_tripped && cycle % 256 == 0)
        foreach (g_core[c].u_bfm.tag_busy[t])
          if (!age_tripped && g_core[c].u_bfm.tag_busy[t] &&
              cycle - g_core[c].u_bfm.outst[t].t_sent > REQUEST_BOUND) begin
            age_tripped = 1;
            tb_fail("test", $sformatf("core %0d %s %s sent at cycle %0d still unanswered at cycle %0d, bound %0d", c,
                                      cmd_name(g_core[c].u_bfm.outst[t].cmd),
                                      bl2_ref_model::lname(g_core[c].u_bfm.outst[t].line),
                                      g_core[c].u_bfm.outst[t].t_sent, cycle, REQUEST_BOUND));
          end
  end

  for (genvar p = 0; p < AXIS_PORTS; p++) begin : g_dma_age
    always @(posedge clk)
      if (age_watch && !age_tripped && cycle % 256 == 0) begin
        foreach (g_dma[p].u_bfm.rd_out[i])
          if (!age_tripped && cycle - g_dma[p].u_bfm.rd_out[i].t_issue > REQUEST_BOUND) begin
            age_tripped = 1;
            tb_fail("test", $sformatf("DMA port %0d read of %s issued at cycle %0d still unanswered at cycle %0d, bound %0d",
                                      p, bl2_ref_model::lname(g_dma[p].u_bfm.rd_out[i].line),
                                      g_dma[p].u_bfm.rd_out[i].t_issue, cycle, REQUEST_BOUND));
          end
        foreach (g_dma[p].u_bfm.wr_out[i])
          if (!age_tripped && cycle - g_dma[p].u_bfm.wr_out[i].t_issue > REQUEST_BOUND) begin
            age_tripped = 1;
            tb_fail("test", $sformatf("DMA port %0d write of %s issued at cycle %0d still unanswered at cycle %0d, bound %0d",
                                      p, bl2_ref_model::lname(g_dma[p].u_bfm.wr_out[i].line),
                                      g_dma[p].u_bfm.wr_out[i].t_issue, cycle, REQUEST_BOUND));
          end
      end
  end

  task automatic test_io_fill_starve_delete();
    line_t pool[$];
    line_t writes[$];
    int deletes = 4;
    int scrub = 2;
    longint started;
    bit ok;
    void'($value$plusargs("deletes=%d", deletes));
    void'($value$plusargs("scrub=%d", scrub));
    for (int t = 0; t < STARVE_LINES; t++) pool.push_back(make_line(STARVE_SLICE, STARVE_SET, t));
    for (int t = 0; t < STARVE_DMA_LINES; t++) writes.push_back(make_line(STARVE_SLICE, STARVE_SET, STARVE_LINES + t));
    u_apb.write(BL2_REG_SCRUB, 32'(scrub));
    age_watch = 1;
    all_knobs(100, 100, 1, 4);
    for (int c = 0; c < CORES; c++) core_random(c, pool, STARVE_OPS, 0, 60);
    for (int p = 0; p < AXIS_PORTS; p++) begin
      line_t own[$];
      foreach (writes[i]) if (i % AXIS_PORTS == p) own.push_back(writes[i]);
      `BL2_DMA(p, rand_ids = 4)
      dma_random(p, pool, own, STARVE_DMA_OPS);
    end

    for (int d = 0; d < deletes; d++) begin
      repeat (300 + 100 * d) @(posedge clk);
      delete_entry($sformatf("delete %0d under contention", d), STARVE_SLICE, STARVE_SET, 10 + d % 6, ok);
      if (!ok) break;
      $display("tb: way %0d of slice %0d set %0d deleted at cycle %0d", 10 + d % 6, STARVE_SLICE, STARVE_SET, cycle);
    end

    started = cycle;
    while (!(all_cores_idle() && all_dma_idle()) && !age_tripped && cycle - started < DRAIN_BOUND) @(posedge clk);
    if (!(all_cores_idle() && all_dma_idle())) begin
      for (int c = 0; c < CORES; c++) `BL2_CORE(c, dump_state())
      for (int p = 0; p < AXIS_PORTS; p++) `BL2_DMA(p, dump_state())
      if (!age_tripped)
        tb_fail("test", $sformatf("requests still outstanding %0d cycles after the last delete", DRAIN_BOUND));
      return;
    end
    age_watch = 0;
    u_apb.write(BL2_REG_SCRUB, BL2_SCRUB_RESET);
    foreach (writes[i]) pool.push_back(writes[i]);
    foreach (pool[i]) begin
      core_expect(CORES - 1, CMD_FETCH_RO, pool[i], ST_GRANT_RO);
      core_expect(CORES - 1, CMD_UNTOUCH, pool[i], ST_DONE);
    end
  endtask

`ifndef BL2_TB_UP
  // IM DATA AHEAD OF THE IM DIE'S PARTIAL RESPONSE
  // Die 1 holds a line homed here IM_CX and changed, with a core owner, and answers the FETCH_EX
  // broadcast from its state (IM Hit and XI Sent with CH) after its snoop latency. Its own data
  // message is held back, and the test sends the data tag and the data message in one cycle as
  // soon as the snoop reaches die 1, so that both are ahead of the partial response. The regions
  // are not ordered, so the data must be taken and granted.
  localparam int EARLY_DATA_BOUND = 600;

  // Tag and sequence number of die 1's open snoop of a line.
  task automatic die1_open_snoop(line_t line, output int rtag, output int seq, output bit found);
    longint started = cycle;
    found = 0;
    while (!found && cycle - started < 400) begin
      foreach (g_die[0].u_bfm.snoops[key])
        if (g_die[0].u_bfm.snoops[key].b.line == line) begin
          rtag = g_die[0].u_bfm.snoops[key].b.rtag;
          seq = g_die[0].u_bfm.snoops[key].b.seq;
          found = 1;
        end
      if (!found) @(posedge clk);
    end
  endtask

  task automatic test_fab_early_im_data();
    line_t line = fab_line(0, 58, 0, 0);
    ldata_t value;
    int rtag;
    int seq;
    int ticket;
    longint sent_at;
    bit found;
    core_op_t result;
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    fabric_start(3'b001);
    fab_short_fresp();
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_CH, 1'b1);
    value = bl2_rdie_pkg::dies[1].data[line];
    clear_events();

    how.no_data = 1;
    die_misbehave(1, how);
    ticket = core_post(0, CMD_FETCH_EX, line);
    die1_open_snoop(line, rtag, seq, found);
    if (!found) begin
      tb_fail("test", "die 1 holds no open snoop of the FETCH_EX broadcast");
      return;
    end
    g_die[0].u_bfm.send_data(rtag, seq, line, 0, value);
    sent_at = cycle;

    core_wait(0, ticket, result);
    $display("tb: data tag and data queued at die 1 at cycle %0d, FETCH_EX answered at cycle %0d", sent_at,
             result.t_done);
    expect_equal("FETCH_EX status with the IM data ahead of the partial response", result.status, ST_GRANT_EX);
    if (result.t_done - result.t_sent > EARLY_DATA_BOUND)
      tb_fail("test", $sformatf("FETCH_EX answered %0d cycles after it was sent, bound %0d",
                                result.t_done - result.t_sent, EARLY_DATA_BOUND));
    expect_equal("grant data equals die 1's changed line", result.rdata == value, 1);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    expect_no_events("after IM data ahead of its partial response");

    core_expect(0, CMD_STORE, line, ST_DONE, 1'b1, 32'hff00_00ff, {8{$urandom}});
    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // DATA MESSAGE WITH NO DATA TAG
  // Die 1 sends one region-1 data message on its own, through its raw send, and no data tag.
  // Two reads of lines homed on die 1 then follow, each sourced by die 1's memory. The stray
  // message must be dropped and logged as requester code 5 with sequence number 0 and address 0,
  // and each read must get its own line.
  task automatic test_fab_stray_data();
    line_t first = fab_line(1, 59, 0, 1);
    line_t second = fab_line(2, 59, 0, 1);
    bl2_rdie_pkg::msg_t stray = '{default: '0};
    ldata_t junk = random_line_data();
    fabric_start(3'b001);
    clear_events();

    stray.kind = bl2_rdie_pkg::T1_DATA;
    stray.beat0 = junk[255:0];
    stray.beat1 = junk[511:256];
    g_die[0].u_bfm.send(0, stray);
    repeat (200) @(posedge clk);

    core_expect(0, CMD_FETCH_RO, first, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, second, ST_GRANT_RO);
    repeat (100) @(posedge clk);
    expect_fab_event("after a data message with no data tag", BL2_UNIT_FREQ, FREQ_STRAY, 1, first, 0, 1'b0, 1'b1);
    expect_log_addr("after a data message with no data tag", 48'h0);
    expect_unit_count("after a data message with no data tag", BL2_UNIT_FREQ, 1);

    // a third read shows the pairing is still in step
    core_expect(2, CMD_FETCH_RO, fab_line(3, 59, 0, 1), ST_GRANT_RO);
    fabric_report();
  endtask

  // DUPLICATE PARTIAL RESPONSE IN THE COMBINE CYCLE
  // With die 1 the only die up, its partial response completes the set. It is sent twice,
  // back to back and one idle cycle apart, for a line homed here (Miss, final) and one homed on
  // die 1 (Miss, not final). Every second copy must be logged, as an inconsistent set (code 2)
  // or as a stray (code 5), and the request must still complete.
  task automatic test_fab_dup_presp_combine();
    int round = 0;
    fabric_start(3'b001);
    for (int home = 0; home < 2; home++)
      for (int gap = 1; gap <= 2; gap++) begin
        line_t line = fab_line(round, 60, 0, home);
        string what = $sformatf("partial response repeated %0d cycle%s later, line homed on die %0d", gap,
                                gap == 1 ? "" : "s", home);
        bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
        logic [31:0] status;
        clear_events();
        how.duplicate = 1;
        how.dup_delay = gap;
        die_misbehave(1, how);
        core_expect(round, CMD_FETCH_RO, line, ST_GRANT_RO);
        repeat (300) @(posedge clk);
        expect_log(what, BL2_UNIT_FREQ, -1, 1'b0);
        u_apb.read(BL2_REG_LOG_STATUS, status);
        if (status[BL2_LOG_CODE_LSB +: 8] != 8'(FREQ_INCONSISTENT) && status[BL2_LOG_CODE_LSB +: 8] != 8'(FREQ_STRAY))
          tb_fail("test", $sformatf("%s: requester code %0d logged, expected %0d or %0d", what,
                                    status[BL2_LOG_CODE_LSB +: 8], FREQ_INCONSISTENT, FREQ_STRAY));
        expect_unit_count(what, BL2_UNIT_FREQ, 1);
        round++;
      end
    fabric_report();
  endtask

  // UPGRADE FROM MC_RO, CH HANDED OVER OR NOT
  // This die reads a line homed on die 1 and then loses the IM role to die 2, which reads it
  // after it, so that this die holds the line MC_RO. Core 0 then upgrades it with FETCH_EX,
  // gives it up with UNTOUCH and no store, and the line is pushed out of its set by reads of
  // lines homed here. The line goes to its home only when the old master handed CH over.
  localparam int EVICT_SET = 40;

  task automatic evict_upgraded_set(int slice);
    int ids[32];
    core_op_t result;
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(1 + i % 8, CMD_FETCH_RO, fab_line(slice, EVICT_SET, 1 + i, 0));
    for (int i = 0; i < 2 * WAYS; i++) core_wait(1 + i % 8, ids[i], result);
    wait_all_idle();
    repeat (400) @(posedge clk);
  endtask

  task automatic upgrade_master_evict(int slice, bit changed);
    line_t line = fab_line(slice, EVICT_SET, 0, 1);
    string what = changed ? "changed old master" : "clean old master";
    int result;
    int unsigned castouts;
    castouts = g_die[0].u_bfm.n_castouts_in;
    fabric_start(3'b111);

    if (changed) begin
      die_owns(3, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_die_state_soon(3, line, bl2_rdie_pkg::S_MC_RO);
    end else core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);

    // die 2 takes the IM role
    die_request(2, bl2_rdie_pkg::FC_READ_RO, line, result);
    if (result != bl2_rdie_pkg::R_IM_HIT && result != bl2_rdie_pkg::R_IM_HIT_XI)
      tb_fail("test", $sformatf("%s: die 2's read combined as %s, expected an IM Hit from this die", what,
                                bl2_rdie_pkg::resp_name(result)));
    expect_die_state(2, line, changed ? bl2_rdie_pkg::S_IM_MC_CH : bl2_rdie_pkg::S_IM_MC);

    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);
    if (changed) expect_die_state_soon(3, line, bl2_rdie_pkg::S_INV);
    core_expect(0, CMD_UNTOUCH, line, ST_DONE);
    evict_upgraded_set(slice);

    expect_equal($sformatf("%s: cast-outs received by the home, die 1", what), g_die[0].u_bfm.n_castouts_in - castouts,
                 changed ? 1 : 0);
    if (changed) expect_die_state(1, line, bl2_rdie_pkg::S_IM_MC_CH);
    else begin
      expect_die_state(1, line, bl2_rdie_pkg::S_INV);
      expect_equal($sformatf("%s: home memory still holds the original line", what),
                   bl2_rdie_pkg::dies[1].read_memory(line) == bl2_ref_model::value_of(line), 1);
    end
    core_expect(12, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  task automatic test_upgrade_clean_master_evict();
    upgrade_master_evict(1, 1'b0);
  endtask

  task automatic test_upgrade_changed_master_evict();
    upgrade_master_evict(2, 1'b1);
  endtask
`endif

  `BL2_TEST("untouch_own_fetch_slow", test_untouch_own_fetch_slow())
  `BL2_TEST("demote_own_fetch_slow", test_demote_own_fetch_slow())
  `BL2_TEST("io_fill_starve_delete", test_io_fill_starve_delete())
`ifndef BL2_TB_UP
  `BL2_TEST("fab_early_im_data", test_fab_early_im_data())
  `BL2_TEST("fab_stray_data", test_fab_stray_data())
  `BL2_TEST("fab_dup_presp_combine", test_fab_dup_presp_combine())
  `BL2_TEST("upgrade_clean_master_evict", test_upgrade_clean_master_evict())
  `BL2_TEST("upgrade_changed_master_evict", test_upgrade_changed_master_evict())
`endif
