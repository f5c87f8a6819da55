  // LINK DOWN IN THE MIDDLE OF A CAST-OUT
  // Die 0 casts a changed line out to its home, die 1, and the link between them is reset
  // as soon as the cast-out command leaves die 0: in the first round from die 0's end, in the
  // second from die 1's. The miss that pushes the line out reads a line that die 2 holds
  // changed, because a fill sourced by an IM die is not poisoned in the partition state that
  // the loss brings to both ends. Once both ends are up and cleared, the home must hold the
  // cast-out's bytes, read by a core of die 1 and one of die 0.
  task automatic test_sys_castout_link_down();
    if (DIES < 4) begin
      tb_fail("test", "sys_castout_link_down needs four dies");
      return;
    end
    sys_start();
    for (int d = 0; d < DIES; d++) begin
      apb_write(d, BL2_REG_TO_MEM, 32'd1024);
      apb_write(d, BL2_REG_TO_FRESP, 32'd1536);
    end
    for (int round = 0; round < 2; round++) begin
      int slice = round;
      int set = 20 + round;
      line_t line = sys_line(1, slice, set, 0);
      line_t miss = sys_line(0, slice, set, 40);
      int reset_die = round;
      int l = link_toward(reset_die, 1 - reset_die);
      int unsigned sent;
      int ticket;
      core_op_t result;

      // die 2 holds the pushing line changed, die 0 the cast-out line, and the set of die 0
      // fills up behind it
      core_expect(core_of(2, 0), CMD_FETCH_EX, miss, ST_GRANT_EX);
      core_store(core_of(2, 0), miss);
      core_expect(core_of(2, 0), CMD_UNTOUCH, miss, ST_DONE);
      core_expect(core_of(0, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
      core_store(core_of(0, 0), line, 1'(round));
      core_expect(core_of(0, 0), CMD_UNTOUCH, line, ST_DONE);
      for (int t = 1; t < WAYS; t++) core_expect(core_of(0, 1), CMD_FETCH_RO, sys_line(0, slice, set, t), ST_GRANT_RO);
      wait_all_idle();

      sent = u_sys_checker.castouts_from(0);
      ticket = core_post(core_of(0, 2), CMD_FETCH_RO, miss);
      wait_castout(0, sent);
      apb_write(reset_die, BL2_REG_LINK_CTRL, 32'(link_enables(reset_die)) | (32'h1 << (BL2_LINK_CTRL_RST_LSB + l)));
      $display("tb: round %0d, cast-out sent, link of die %0d toward die %0d reset at cycle %0d", round, reset_die,
               1 - reset_die, cycle);
      wait_link_state(reset_die, l, 1'b0);
      repeat (100) @(posedge clk);
      apb_write(reset_die, BL2_REG_LINK_CTRL, 32'(link_enables(reset_die)));
      wait_partition(0, "after the loss of its link to die 1");
      wait_partition(1, "after the loss of its link to die 0");
      wait_link_state(0, link_toward(0, 1), 1'b1);
      wait_link_state(1, link_toward(1, 0), 1'b1);
      clear_partition(0);
      clear_partition(1);

      core_wait(ticket, result);
      if (result.status != ST_GRANT_RO)
        tb_fail("test", $sformatf("round %0d: the miss that pushed the line out answered %s", round,
                                  status_name(result.status)));
      wait_castout_answer(line, FR_CO_INSTALL, 4 * 1536);
      core_expect(core_of(1, 0), CMD_FETCH_RO, line, ST_GRANT_RO);
      core_expect(core_of(0, 3), CMD_FETCH_RO, line, ST_GRANT_RO);
      wait_all_idle();
    end
    for (int d = 0; d < DIES; d++) expect_partition(d, 1'b0, "at the end");
  endtask

  `BL2_SYS_TEST("sys_castout_link_down", test_sys_castout_link_down())

  // MANY INTERVENTIONS TOWARD ONE DIE
  // The cores of die 1 take forty lines of one slice exclusive and store to them, and keep half
  // of them, so that those interventions cross-interrogate first. The cores of die 0 then fetch
  // all forty at once, more than the 24 snoop credits toward die 1, and die 1 takes them back
  // the same way. Every grant is checked by the reference model, and the checker's credit count
  // must be back at the end.
  task automatic test_sys_interventions();
    int tickets[40];
    core_op_t result;
    sys_start();
    for (int round = 0; round < 2; round++) begin
      int owner = round == 0 ? 1 : 0;
      int reader = 1 - owner;
      for (int i = 0; i < 40; i++)
        tickets[i] = core_post(core_of(owner, i % CORES), CMD_FETCH_EX, sys_line(i % 2, 0, i % 32, 60 + 2 * round + i / 32));
      for (int i = 0; i < 40; i++) begin
        core_wait(tickets[i], result);
        if (result.status != ST_GRANT_EX)
          tb_fail("test", $sformatf("round %0d: owner's fetch %0d answered %s", round, i, status_name(result.status)));
      end
      for (int i = 0; i < 40; i++) begin
        line_t line = sys_line(i % 2, 0, i % 32, 60 + 2 * round + i / 32);
        beat_t data;
        for (int k = 0; k < 8; k++) data[k*32 +: 32] = $urandom;
        void'(core_post(core_of(owner, i % CORES), CMD_STORE, line, 1'(i % 2), 32'hffff_ffff, data));
        if (i % 2 == 0) void'(core_post(core_of(owner, i % CORES), CMD_UNTOUCH, line));
      end
      wait_all_idle();
      for (int i = 0; i < 40; i++)
        tickets[i] = core_post(core_of(reader, i % CORES), i % 3 == 0 ? CMD_FETCH_EX : CMD_FETCH_RO,
                               sys_line(i % 2, 0, i % 32, 60 + 2 * round + i / 32));
      for (int i = 0; i < 40; i++) begin
        core_wait(tickets[i], result);
        if (result.status != (i % 3 == 0 ? ST_GRANT_EX : ST_GRANT_RO))
          tb_fail("test", $sformatf("round %0d: intervention %0d answered %s", round, i, status_name(result.status)));
      end
      wait_all_idle();
    end
  endtask

  `BL2_SYS_TEST("sys_interventions", test_sys_interventions())

  // A BURST OF SNOOP-PASS READS
  // The cores of die 1 take forty-eight lines of one slice exclusive, store to each and give it
  // up, so that die 1 holds them changed with no core copy and answers each snoop with IM Hit
  // and the data that its own snoop pass read. The cores of die 0 then fetch all of them at
  // once, which keeps more lines in flight at die 1 than it has read slots and snoop trackers.
  // Every grant is checked by the reference model.
  task automatic test_sys_snoop_reads();
    int tickets[48];
    core_op_t result;
    sys_start();
    for (int i = 0; i < 48; i++)
      tickets[i] = core_post(core_of(1, i % CORES), CMD_FETCH_EX, sys_line(i % 2, 0, i % 32, 70 + i / 32));
    for (int i = 0; i < 48; i++) begin
      core_wait(tickets[i], result);
      if (result.status != ST_GRANT_EX)
        tb_fail("test", $sformatf("owner's fetch %0d answered %s", i, status_name(result.status)));
    end
    for (int i = 0; i < 48; i++) begin
      line_t line = sys_line(i % 2, 0, i % 32, 70 + i / 32);
      beat_t data;
      for (int k = 0; k < 8; k++) data[k*32 +: 32] = $urandom;
      void'(core_post(core_of(1, i % CORES), CMD_STORE, line, 1'(i % 2), 32'hffff_ffff, data));
      void'(core_post(core_of(1, i % CORES), CMD_UNTOUCH, line));
    end
    wait_all_idle();
    for (int i = 0; i < 48; i++)
      tickets[i] = core_post(core_of(0, i % CORES), i % 4 == 0 ? CMD_FETCH_EX : CMD_FETCH_RO,
                             sys_line(i % 2, 0, i % 32, 70 + i / 32));
    for (int i = 0; i < 48; i++) begin
      core_wait(tickets[i], result);
      if (result.status != (i % 4 == 0 ? ST_GRANT_EX : ST_GRANT_RO))
        tb_fail("test", $sformatf("intervention %0d answered %s", i, status_name(result.status)));
    end
    wait_all_idle();
  endtask

  `BL2_SYS_TEST("sys_snoop_reads", test_sys_snoop_reads())

  // SNOOP TAKEN AFTER ITS ABORT
  // Die 1 holds a line changed with no core copy. Die 0 reads it with TO_PRESP at 32 cycles
  // while region 1 from die 0 to die 1 lags region 2 by 64 cycles, so the set combines as
  // ABORT and the ABORT reaches die 1 ahead of the broadcast. Die 1 answers it as a combined
  // response for a snoop it does not track, logs it and remembers the broadcast, then drops the
  // snoop when it comes out of the queue. The line stays at die 1, the reissue reads die 1's
  // stores, and die 1 logs nothing more, give-up included, for a whole TO_SNP after that. The
  // line is homed on die 0 in the first round and on die 1 in the second. TO_PRESP and the wire
  // return to normal once the time-out is counted, and a backoff of 200 cycles leaves room for
  // that before the reissue.
  task automatic test_sys_snoop_after_abort();
    logic [31:0] limits = (BL2_LIMITS_RESET & ~(32'hff << BL2_LIMITS_BACKOFF_LSB)) | (32'd200 << BL2_LIMITS_BACKOFF_LSB);
    sys_start();
    apb_write(0, BL2_REG_LIMITS, limits);
    for (int round = 0; round < 2; round++) begin
      line_t line = sys_line(round, 1, 30 + round, 5);
      ldata_t stored;
      logic [31:0] freq_before;
      logic [31:0] fsnp_before;
      logic [31:0] fsnp_after_abort;
      logic [31:0] count;
      logic [31:0] status;
      int ticket;
      core_op_t result;
      longint since;
      int served_before = bl2_sys_model::n_aborts_served;

      core_expect(core_of(1, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
      core_store(core_of(1, 0), line);
      core_store(core_of(1, 0), line, 1'b1);
      core_expect(core_of(1, 0), CMD_UNTOUCH, line, ST_DONE);
      wait_all_idle();
      stored = bl2_ref_model::value_of(line);

      apb_read(0, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FREQ), freq_before);
      apb_read(1, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FSNP), fsnp_before);
      apb_write(1, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
      apb_write(0, BL2_REG_TO_PRESP, 32'd32);
      wire_r1_lag_ab[0][link_toward(0, 1)] = 64;
      -> wire_lags_set;
      ticket = core_post(core_of(0, 1), CMD_FETCH_RO, line);

      // the partial response time-out, then die 1's answer to the ABORT
      since = cycle;
      do begin
        apb_read(0, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FREQ), count);
        if (cycle - since > 2000) tb_fail("test", $sformatf("round %0d: die 0 counted no partial response time-out", round));
      end while (count == freq_before && cycle - since <= 2000);
      apb_write(0, BL2_REG_TO_PRESP, BL2_TO_PRESP_RESET);
      wire_r1_lag_ab[0][link_toward(0, 1)] = 0;
      -> wire_lags_set;
      since = cycle;
      do begin
        apb_read(1, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FSNP), count);
        if (cycle - since > 2000) tb_fail("test", $sformatf("round %0d: die 1 logged nothing for the ABORT", round));
      end while (count == fsnp_before && cycle - since <= 2000);
      apb_read(1, BL2_REG_LOG_STATUS, status);
      expect_equal($sformatf("round %0d: die 1 log unit after the ABORT", round), status[BL2_LOG_UNIT_LSB +: 4], BL2_UNIT_FSNP);
      expect_equal($sformatf("round %0d: die 1 log code after the ABORT", round), status[BL2_LOG_CODE_LSB +: 8],
                   BL2_FSNP_EVT_CRESP_STRAY);
      apb_read(1, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FSNP), fsnp_after_abort);
      expect_equal($sformatf("round %0d: die 1 snooper events for the ABORT", round), fsnp_after_abort - fsnp_before, 1);
      apb_write(1, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);

      // the reissue reads die 1's stores
      core_wait(ticket, result);
      expect_equal($sformatf("round %0d: die 0 read status", round), result.status, ST_GRANT_RO);
      expect_equal($sformatf("round %0d: die 0 read returns die 1's stores", round), result.rdata == stored, 1);
      expect_equal($sformatf("round %0d: partial responses of die 1 after its ABORT answer", round),
                   bl2_sys_model::n_aborts_served - served_before, 0);

      // no give-up and no other snooper event at die 1 for a whole TO_SNP
      repeat (2 * BL2_TO_SNP_RESET) @(posedge clk);
      apb_read(1, BL2_REG_LOG_STATUS, status);
      apb_read(1, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FSNP), count);
      if (status[BL2_LOG_VALID_BIT] && status[BL2_LOG_UNIT_LSB +: 4] == BL2_UNIT_FSNP &&
          status[BL2_LOG_CODE_LSB +: 8] == BL2_FSNP_EVT_CRESP_POISON)
        tb_fail("test", $sformatf("round %0d: die 1 gave the line up after the dropped snoop", round));
      expect_equal($sformatf("round %0d: die 1 log valid after the read", round), status[BL2_LOG_VALID_BIT], 0);
      expect_equal($sformatf("round %0d: die 1 snooper events after the read", round), count - fsnp_after_abort, 0);

      core_expect(core_of(1, 2), CMD_FETCH_RO, line, ST_GRANT_RO);
      core_wait(core_post(core_of(0, 3), CMD_FETCH_EX, line), result);
      expect_equal($sformatf("round %0d: die 0 exclusive fetch status", round), result.status, ST_GRANT_EX);
      expect_equal($sformatf("round %0d: die 0 exclusive fetch returns die 1's stores", round), result.rdata == stored, 1);
      wait_all_idle();
    end
  endtask

  `BL2_SYS_TEST("sys_snoop_after_abort", test_sys_snoop_after_abort())

  // SNOOPS OF TWO ATTEMPTS AFTER THEIR ABORTS
  // As above, with region 1 toward die 1 lagging by 200 cycles and the default backoff, so that
  // die 0 aborts two or more attempts of the read before the first snoop reaches die 1. Die 1
  // remembers only the newest ABORT of the tag and must drop the older snoops as well. TO_PRESP
  // and the wire return to normal after the second time-out, and a later attempt reads die 1's
  // stores.
  task automatic test_sys_snoop_after_two_aborts();
    line_t line = sys_line(0, 1, 32, 5);
    ldata_t stored;
    logic [31:0] freq_before;
    logic [31:0] fsnp_before;
    logic [31:0] count;
    logic [31:0] status;
    int served_before;
    int ticket;
    core_op_t result;
    longint since;
    sys_start();

    core_expect(core_of(1, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
    core_store(core_of(1, 0), line);
    core_expect(core_of(1, 0), CMD_UNTOUCH, line, ST_DONE);
    wait_all_idle();
    stored = bl2_ref_model::value_of(line);
    served_before = bl2_sys_model::n_aborts_served;

    apb_read(0, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FREQ), freq_before);
    apb_read(1, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FSNP), fsnp_before);
    apb_write(1, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    apb_write(0, BL2_REG_TO_PRESP, 32'd32);
    wire_r1_lag_ab[0][link_toward(0, 1)] = 200;
    -> wire_lags_set;
    ticket = core_post(core_of(0, 1), CMD_FETCH_RO, line);

    // two partial response time-outs at die 0
    since = cycle;
    do begin
      apb_read(0, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FREQ), count);
      if (cycle - since > 2000) tb_fail("test", "die 0 counted fewer than two partial response time-outs");
    end while (count - freq_before < 2 && cycle - since <= 2000);
    apb_write(0, BL2_REG_TO_PRESP, BL2_TO_PRESP_RESET);
    wire_r1_lag_ab[0][link_toward(0, 1)] = 0;
    -> wire_lags_set;

    // a later attempt reads die 1's stores
    core_wait(ticket, result);
    expect_equal("die 0 read status", result.status, ST_GRANT_RO);
    expect_equal("die 0 read returns die 1's stores", result.rdata == stored, 1);
    expect_equal("partial responses of die 1 after its ABORT answers", bl2_sys_model::n_aborts_served - served_before, 0);

    // every ABORT logged as code 3, and no give-up for a whole TO_SNP
    repeat (2 * BL2_TO_SNP_RESET) @(posedge clk);
    apb_read(1, BL2_REG_LOG_STATUS, status);
    apb_read(1, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FSNP), count);
    expect_equal("die 1 log valid", status[BL2_LOG_VALID_BIT], 1);
    expect_equal("die 1 log unit", status[BL2_LOG_UNIT_LSB +: 4], BL2_UNIT_FSNP);
    expect_equal("die 1 first log code", status[BL2_LOG_CODE_LSB +: 8], BL2_FSNP_EVT_CRESP_STRAY);
    if (count - fsnp_before < 2)
      tb_fail("test", $sformatf("die 1 logged %0d snooper events, fewer than the two ABORTs", count - fsnp_before));
    expect_equal("die 1 snooper events, one per ABORT answered ahead of its snoop", count - fsnp_before,
                 bl2_sys_model::n_aborts_ahead);

    core_expect(core_of(1, 2), CMD_FETCH_RO, line, ST_GRANT_RO);
    core_wait(core_post(core_of(0, 3), CMD_FETCH_EX, line), result);
    expect_equal("die 0 exclusive fetch status", result.status, ST_GRANT_EX);
    expect_equal("die 0 exclusive fetch returns die 1's stores", result.rdata == stored, 1);
    wait_all_idle();
  endtask

  `BL2_SYS_TEST("sys_snoop_after_two_aborts", test_sys_snoop_after_two_aborts())

  // ABORT IN THE SNOOP'S PASS AT A REAL DIE
  // Core 0 of die 1 holds a line changed and keeps it. Die 0 reads it exclusive over 8-cycle
  // wires with TO_PRESP at 2, which puts its ABORT on the wire 6 cycles after the broadcast.
  // Region 1 from die 0 to die 1 lags region 2 by +lag_first to +lag_last cycles, so the ABORT
  // reaches die 1 from 6 cycles after the snoop to a few cycles ahead of it, meeting the snoop
  // tracked, in every cycle of its pass and in the queue. TO_PRESP and the wire return to normal
  // once die 0 has counted the time-out, and a backoff of 200 cycles leaves room for that before
  // the reissue. The read must get die 1's stores, die 1 must log nothing but the ABORT of a
  // snoop it did not track, and neither die may write the line to memory. The system checker
  // fails a partial response, data tag or query sent after the final response to the ABORT.
  task automatic test_sys_abort_in_pass();
    logic [31:0] limits = (BL2_LIMITS_RESET & ~(32'hff << BL2_LIMITS_BACKOFF_LSB)) | (32'd200 << BL2_LIMITS_BACKOFF_LSB);
    int first = 0;
    int last = 8;
    void'($value$plusargs("lag_first=%d", first));
    void'($value$plusargs("lag_last=%d", last));
    if (first < 0 || last < first || last - first > 31)
      tb_fail("test", $sformatf("region 1 lag from %0d to %0d, at most 32 rounds from 0 up", first, last));
    sys_start(8);
    apb_write(0, BL2_REG_LIMITS, limits);
    for (int lag = first; lag <= last && lag - first < 32; lag++) begin
      string what = $sformatf("region 1 lag %0d", lag);
      line_t line = sys_line(lag % 2, 1, 40 + lag - first, 6);
      ldata_t stored;
      logic [31:0] freq_before;
      logic [31:0] count;
      logic [31:0] events;
      logic [31:0] status;
      int writes_before;
      int served_before = bl2_sys_model::n_aborts_served;
      int ahead_before = bl2_sys_model::n_aborts_ahead;
      int ticket;
      core_op_t result;
      longint since;

      core_expect(core_of(1, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
      core_store(core_of(1, 0), line);
      wait_all_idle();
      stored = bl2_ref_model::value_of(line);
      writes_before = bl2_sys_model::mem_writes_of(line, 0) + bl2_sys_model::mem_writes_of(line, 1);

      apb_read(0, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FREQ), freq_before);
      apb_write(1, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
      apb_write(1, BL2_REG_ERR_CNT, 32'h0);
      apb_write(0, BL2_REG_TO_PRESP, 32'd2);
      wire_r1_lag_ab[0][link_toward(0, 1)] = lag;
      -> wire_lags_set;
      ticket = core_post(core_of(0, 1), CMD_FETCH_EX, line);

      // die 0's time-out, then TO_PRESP and the wire back
      since = cycle;
      do begin
        apb_read(0, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_FREQ), count);
        if (cycle - since > 2000) tb_fail("test", $sformatf("%s: die 0 counted no partial response time-out", what));
      end while (count == freq_before && cycle - since <= 2000);
      apb_write(0, BL2_REG_TO_PRESP, BL2_TO_PRESP_RESET);
      wire_r1_lag_ab[0][link_toward(0, 1)] = 0;
      -> wire_lags_set;

      // the read gets die 1's stores
      core_wait(ticket, result);
      expect_equal($sformatf("%s: die 0 exclusive read status", what), result.status, ST_GRANT_EX);
      expect_equal($sformatf("%s: die 0 exclusive read returns die 1's stores", what), result.rdata == stored, 1);

      // nothing given up at die 1 for a whole TO_SNP after it
      repeat (2 * BL2_TO_SNP_RESET) @(posedge clk);
      apb_read(1, BL2_REG_ERR_CNT, events);
      apb_read(1, BL2_REG_LOG_STATUS, status);
      $display("tb: %s: die 0 read answered after %0d cycles, ABORTs answered ahead of their snoop %0d, die 1 events %0d, LOG_STATUS 0x%08h",
               what, result.t_done - result.t_sent, bl2_sys_model::n_aborts_ahead - ahead_before, events, status);
      if (events > 1) tb_fail("test", $sformatf("%s: die 1 logged %0d events, at most the ABORT of a snoop it did not track", what, events));
      if (status[BL2_LOG_VALID_BIT] && (status[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_FSNP ||
                                        status[BL2_LOG_CODE_LSB +: 8] != BL2_FSNP_EVT_CRESP_STRAY))
        tb_fail("test", $sformatf("%s: die 1 log holds unit %0d code %0d, expected none or the stray combined response",
                                  what, status[BL2_LOG_UNIT_LSB +: 4], status[BL2_LOG_CODE_LSB +: 8]));
      expect_equal($sformatf("%s: partial responses and data tags of die 1 after its ABORT answer", what),
                   bl2_sys_model::n_aborts_served - served_before, 0);
      expect_equal($sformatf("%s: memory writes of the line", what),
                   bl2_sys_model::mem_writes_of(line, 0) + bl2_sys_model::mem_writes_of(line, 1) - writes_before, 0);

      core_expect(core_of(1, 2), CMD_FETCH_RO, line, ST_GRANT_RO);
      wait_all_idle();
    end
  endtask

  `BL2_SYS_TEST("sys_abort_in_pass", test_sys_abort_in_pass())
