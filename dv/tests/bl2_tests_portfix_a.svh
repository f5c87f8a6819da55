  // ERROR CODES
  // Taken from the error code table of the interface specification.
  localparam int PORTFIX_HOME_RD_TIMEOUT = 2;
  localparam int PORTFIX_HOME_WR_TIMEOUT = 10;
  localparam int PORTFIX_HOME_RD_LOST    = 3;
  localparam int PORTFIX_FREQ_POISON     = 8;
  localparam int PORTFIX_FREQ_CO_LIMIT   = 11;

  localparam int PORTFIX_MISS_BOUND = 1000;  // one miss to a memory of 120 cycles, unloaded

  // A request still unanswered at its bound has hung. The test ends there, because the
  // end-of-test checks would only wait on it until the watchdog trips.
  task automatic portfix_wait(int c, int ticket, longint limit, string what, output core_op_t result);
    longint started = cycle;
    while (!ticket_result.exists(ticket) && cycle - started < limit) @(posedge clk);
    if (!ticket_result.exists(ticket)) begin
      tb_fail("test", $sformatf("%s: core %0d still unanswered after %0d cycles", what, c, limit));
      for (int k = 0; k < CORES; k++) `BL2_CORE(k, dump_state())
      $display("TEST FAILED (%0d errors)", tb_errors);
      $finish;
    end
    core_wait(c, ticket, result);
  endtask

  task automatic portfix_expect(int c, logic [3:0] cmd, line_t line, logic [2:0] expected, longint limit,
                                string what);
    core_op_t op;
    portfix_wait(c, core_post(c, cmd, line), limit, what, op);
    if (op.status != expected)
      tb_fail("test", $sformatf("%s: core %0d answered %s, expected %s", what, c, status_name(op.status),
                                status_name(expected)));
  endtask

  // MEMORY READ THAT NEVER RETURNS
  // TO_MEM is 100. Memory takes the read of core 0's miss and never answers it, so the fill is
  // answered POISON after the first expiry and home code 3 follows the second. Only that read's
  // ID and its tracker stay blocked: later misses of the same slice must issue their own reads
  // and complete within the bound of an unloaded miss.
  task automatic test_mem_read_lost_id();
    line_t lost = make_line(1, 20, 1);
    line_t later[5];
    int tickets[5];
    longint started;
    logic [31:0] count;
    core_op_t op;
    // Memory answers in 40 cycles here, well inside TO_MEM, because its usual 120 cycles would
    // time out every read.
    u_mem.read_latency = 40;
    u_apb.write(BL2_REG_TO_MEM, 32'd100);
    clear_events();

    // lost read
    u_mem.read_delay_once[lost] = 1 << 30;
    bl2_ref_model::mark_poison(lost);
    started = cycle;
    portfix_expect(0, CMD_FETCH_RO, lost, ST_POISON, 400, "miss whose read is never answered");
    $display("tb: lost read answered after %0d cycles", cycle - started);
    if (!u_mem.last_arid.exists(lost)) tb_fail("test", "the lost miss issued no memory read");
    expect_log("after the first TO_MEM", BL2_UNIT_HOME, PORTFIX_HOME_RD_TIMEOUT, 1'b0);
    while (cycle - started < 300) @(posedge clk);
    u_apb.read(unit_cnt_addr(BL2_UNIT_HOME), count);
    expect_equal("home events after the second TO_MEM", count, 2);

    // one miss of the slice, then four more 3,000 cycles later
    for (int i = 0; i < 5; i++) later[i] = make_line(1, 21 + i, 1);
    portfix_expect(1, CMD_FETCH_RO, later[0], ST_GRANT_RO, PORTFIX_MISS_BOUND, "first miss after the lost read");
    repeat (3000) @(posedge clk);
    for (int i = 1; i < 5; i++) tickets[i] = core_post(1 + i, CMD_FETCH_RO, later[i]);
    for (int i = 1; i < 5; i++) begin
      portfix_wait(1 + i, tickets[i], PORTFIX_MISS_BOUND, "later miss of the slice", op);
      expect_equal($sformatf("status of later miss %0d", i), op.status, ST_GRANT_RO);
    end
    for (int i = 0; i < 5; i++)
      if (!u_mem.last_arid.exists(later[i]))
        tb_fail("test", $sformatf("later miss %0d issued no memory read", i));
      else if (u_mem.last_arid[later[i]] == u_mem.last_arid[lost])
        tb_fail("test", $sformatf("later miss %0d reused the blocked ID 0x%02h", i, u_mem.last_arid[lost]));
    u_apb.read(unit_cnt_addr(BL2_UNIT_HOME), count);
    expect_equal("home events at the end", count, 2);
  endtask

  // MEMORY WRITE WHOSE RESPONSE NEVER COMES
  // TO_MEM is 300 and INT_ENABLE.ERROR is set. Core 0 changes a line homed here, and clean
  // misses push it out of its set. Memory takes AW and W of the cast-out and holds B back. The
  // expiry must be logged by the home about TO_MEM after the write, and reads of the line must
  // still return the stored data. The specification gives this event no home code yet, so any
  // home code is taken here.
  task automatic test_mem_write_lost_b();
    line_t line = make_line(2, 40, 1);
    int unsigned writes;
    longint started;
    longint written;
    logic [31:0] count;
    logic [31:0] status;
    ldata_t value;
    logic [1:0] resp;
    int ids[32];
    core_op_t op;
    u_apb.write(BL2_REG_TO_MEM, 32'd300);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h1);
    clear_events();

    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h0ff0_f00f, {8{$urandom}});
    core_expect(0, CMD_UNTOUCH, line, ST_DONE);

    // eviction with B held back
    u_mem.b_valid_pct = 0;
    writes = u_mem.n_writes;
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(8 + i % 8, CMD_FETCH_RO, make_line(2, 40, 2 + i));
    for (int i = 0; i < 2 * WAYS; i++) portfix_wait(8 + i % 8, ids[i], 4 * PORTFIX_MISS_BOUND, "clean miss of the set", op);
    started = cycle;
    while (u_mem.n_writes == writes && cycle - started < 2000) @(posedge clk);
    if (u_mem.n_writes == writes) tb_fail("test", "the changed line was not written to memory");
    written = cycle;
    expect_equal("memory writes of the eviction", u_mem.n_writes - writes, 1);

    // one home event within two TO_MEM
    count = 0;
    while (count == 0 && cycle - written < 600) u_apb.read(unit_cnt_addr(BL2_UNIT_HOME), count);
    $display("tb: home events %0d, %0d cycles after the write", count, cycle - written);
    expect_equal("home events within 2 x TO_MEM of the write without B", count, 1);
    if (count != 0) begin
      expect_log("after the write without B", BL2_UNIT_HOME, PORTFIX_HOME_WR_TIMEOUT, 1'b0);
      expect_log_addr("after the write without B", {line, 6'b0});
      u_apb.read(BL2_REG_INT_STATUS, status);
      if (!status[0]) tb_fail("test", "INT_STATUS.ERROR clear after the write without B");
    end

    // reads take the written data
    portfix_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO, PORTFIX_MISS_BOUND, "read of the line without B");
    dma_read(0, line, 8'd7, value, resp);
    expect_equal("DMA RRESP of the line without B", resp, 0);
    repeat (2000) @(posedge clk);
    u_apb.read(unit_cnt_addr(BL2_UNIT_HOME), count);
    expect_equal("home events 2,000 cycles later", count, 1);
    u_mem.b_valid_pct = 100;
    repeat (200) @(posedge clk);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h0);
  endtask

`ifndef BL2_TB_UP
  // MISS OF A LINE HOMED ON A REMOVED DIE
  // Only die 1 is up, and software then clears link 0's enable, a planned removal of die 1, so
  // that no die is live. A read of a line that the home map gives to die 1 must not read this
  // die's memory: its home is out of reach, so it is answered POISON and logged as requester
  // code 8.
  task automatic test_removed_home_miss();
    line_t line = fab_line(0, 44, 0, 1);
    int unsigned reads;
    fabric_start(3'b001);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h0);
    g_die[0].u_bfm.set_enable(0);
    repeat (100) @(posedge clk);
    clear_events();

    reads = u_mem.n_reads;
    bl2_ref_model::mark_poison(line);
    portfix_expect(0, CMD_FETCH_RO, line, ST_POISON, 3000, "read homed on the removed die");
    expect_equal("memory reads for the line homed on the removed die", u_mem.n_reads - reads, 0);
    if (u_mem.last_arid.exists(line)) tb_fail("test", "the line homed on die 1 was read from this die's memory");
    expect_log("after the read homed on the removed die", BL2_UNIT_FREQ, PORTFIX_FREQ_POISON, 1'b0);
    expect_log_addr("after the read homed on the removed die", {line, 6'b0});
    core_expect(2, CMD_FETCH_RO, fab_line(0, 44, 1, 0), ST_GRANT_RO);
  endtask

  // COMBINED RESPONSE IN THE CYCLE THE XI JOB COMPLETES
  // Cores 0 and 1 hold a line read-only, die 1 holds it MC_RO too, and die 1 then sends
  // FC_READ_EX of it. This die answers RO Hit and XI Sent and invalidates both cores. The cores
  // acknowledge 60 and 66 cycles after the XI and die 1 holds its combined response back by a
  // swept delay, so that over the sweep it arrives before, in and after the cycle in which the
  // XI job completes. Die 1 fails itself when the data or the final response is missing. For a
  // line homed here the combined response names this die's memory; for a line homed on die 1,
  // die 1 also holds the master copy and keeps its own data. After each round a core read and a
  // DMA write of the line must complete.
  localparam int XI_ACK_FIRST = 60;
  localparam int XI_ACK_SECOND = 66;
  localparam int CRESP_SWEEP = 90;

  task automatic cresp_round(string what, line_t line, int hold, bit upgrade);
    int result;
    int ticket;
    logic [1:0] resp;
    core_op_t op;
    bit done = 0;
    longint started;
    int errors = tb_errors;

    g_die[0].u_bfm.preload(line, bl2_rdie_pkg::S_MC_RO, 1'b0);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    if (upgrade) g_die[0].u_bfm.preload_state(line, bl2_rdie_pkg::S_IM_MC, 1'b0);
    core_knobs(0, 100, 100, XI_ACK_FIRST);
    core_knobs(1, 100, 100, XI_ACK_SECOND);

    g_die[0].u_bfm.cresp_hold = hold;
    started = cycle;
    fork
      begin
        die_request(1, bl2_rdie_pkg::FC_READ_EX, line, result);
        done = 1;
      end
    join_none
    while (!done && cycle - started < 12000) @(posedge clk);
    g_die[0].u_bfm.cresp_hold = 0;
    core_knobs(0, 100, 100, 0);
    core_knobs(1, 100, 100, 0);
    if (!done) begin
      tb_fail("test", $sformatf("%s, hold %0d: die 1's FC_READ_EX not finished after 12000 cycles", what, hold));
      return;
    end
    if (result != bl2_rdie_pkg::R_RO_HIT_XI)
      tb_fail("test", $sformatf("%s, hold %0d: die 1's FC_READ_EX combined %0d, expected RO Hit and XI Sent", what,
                                hold, result));
    if (tb_errors != errors) $display("tb: %s failed with the combined response held %0d cycles", what, hold);

    ticket = core_post(1, upgrade ? CMD_FETCH_EX : CMD_FETCH_RO, line);
    portfix_wait(1, ticket, 3000, $sformatf("%s, hold %0d: core read after die 1's FC_READ_EX", what, hold), op);
    expect_equal($sformatf("%s, hold %0d: status of the core read", what, hold), op.status,
                 upgrade ? ST_GRANT_EX : ST_GRANT_RO);
    done = 0;
    fork
      begin
        dma_write(0, line, random_line_data(), '1, 8'd3, resp);
        done = 1;
      end
    join_none
    started = cycle;
    while (!done && cycle - started < 4000) @(posedge clk);
    if (!done) begin
      tb_fail("test", $sformatf("%s, hold %0d: DMA write not answered after 4000 cycles", what, hold));
      $display("TEST FAILED (%0d errors)", tb_errors);
      $finish;
    end
    expect_equal($sformatf("%s, hold %0d: DMA BRESP", what, hold), resp, 0);
    wait_all_idle();
  endtask

  // The sweep stops at its first failing round, so each case runs as a test of its own, the
  // upgrade with +cresp_upgrade.
  task automatic test_snoop_cresp_at_xi_done();
    fab_clean_start();
    if ($test$plusargs("cresp_upgrade"))
      for (int hold = 0; hold <= CRESP_SWEEP && tb_errors == 0; hold++)
        cresp_round("line homed on die 1", fab_line(hold % SLICES, 46, hold, 1), hold, 1'b1);
    else
      for (int hold = 0; hold <= CRESP_SWEEP && tb_errors == 0; hold++)
        cresp_round("line homed here", fab_line(hold % SLICES, 45, hold, 0), hold, 1'b0);
    fabric_report();
  endtask

  // CAST-OUT TOWARD A LINK HELD IN RESET
  // Core 0 changes a line homed on die 1 and misses push it out. Once the cast-out command has
  // left on link 0, software sets link 0's reset bit with its enable still set, and holds it. The
  // cast-out cannot be answered, so it must be resent on TO_FRESP and given up by the send limit
  // (requester code 11), with the die in the partition state. Core 1's FETCH_CEX of the line, 40
  // cycles after the reset, must be answered within that bound, and POISON is expected because
  // the home is out of reach.
  localparam int LINK_RESET_REJECT = 2;
  localparam int LINK_RESET_MARGIN = 3000;

  task automatic test_castout_link_reset();
    line_t line = fab_line(0, 47, 0, 1);
    line_t miss;
    longint started;
    longint bound = (LINK_RESET_REJECT + 2) * TO_FRESP_TEST + LINK_RESET_MARGIN;
    logic [31:0] value;
    int ticket;
    core_op_t op;
    fab_clean_start();
    fab_short_fresp();
    u_apb.write(BL2_REG_LIMITS, limits_with_reject(LINK_RESET_REJECT));
    prepare_castout(0, 47, line, miss);

    ticket = core_post(9, CMD_FETCH_RO, miss);
    started = cycle;
    while (!(lnk_tx_r1_valid[0] && lnk_tx_r1_hdr[2:0] == bl2_rdie_pkg::T1_CO) && cycle - started < 2000) @(posedge clk);
    if (cycle - started >= 2000) tb_fail("test", "this die sent no cast-out on link 0");
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    clear_events();
    repeat (40) @(posedge clk);

    bl2_ref_model::mark_poison(line);
    started = cycle;
    portfix_wait(1, core_post(1, CMD_FETCH_CEX, line), bound, "FETCH_CEX of the line whose cast-out lost its link", op);
    $display("tb: FETCH_CEX answered %s %0d cycles after the reset bit was set", status_name(op.status), cycle - started);
    expect_equal("status of the FETCH_CEX of the line", op.status, ST_POISON);
    core_wait(9, ticket, op);
    expect_equal("status of the miss that pushed the line out", op.status, ST_GRANT_RO);

    u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), value);
    if (value == 0) tb_fail("test", "no requester event counted for the cast-out held by the link reset");
    u_apb.read(BL2_REG_STATUS, value);
    if (!value[BL2_STATUS_PARTITION_BIT]) tb_fail("test", "STATUS.PARTITION clear after the link reset with its enable set");
    u_apb.read(BL2_REG_ERR_CNT, value);
    $display("tb: ERR_CNT %0d after the give-up", value);

    // the slice goes on once software has left the partition state
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    core_expect(2, CMD_FETCH_RO, fab_line(0, 47, 30, 2), ST_GRANT_RO);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
  endtask
  // REMOTE CAST-OUT INTO A FULL HOME SET WITH THE SMALLEST POOLS
  // Run in the build with two ways, three cast-out trackers and two posted-write-buffer lines. Cores
  // read two lines homed here, filling both ways of a set. Die 1 takes a third line of that set
  // by FC_READ_EX, stores to it and casts it out. The home has no copy and no INV way, so it must
  // answer FR_CO_MEMORY and write the line to memory. Die 1 fails itself when no answer comes
  // within its TO_FRESP of 4,000 cycles.
  // With +castout_race, both ways of a set hold other lines homed here, die 1 holds a changed
  // line of that set homed here and casts it out 20 cycles after core 0's FETCH_EX of the line
  // has broadcast. The cast-out must be answered, and the FETCH_EX and a later FETCH_RO must
  // complete.
  localparam int SMALL_HOME_BOUND = 6000;

  task automatic small_home_full_set();
    line_t line = fab_line(1, 12, 2, 0);
    int unsigned writes = u_mem.n_writes;
    int result;
    int answer;
    longint started;
    core_expect(0, CMD_FETCH_RO, fab_line(1, 12, 0, 0), ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, fab_line(1, 12, 1, 0), ST_GRANT_RO);

    die_request(1, bl2_rdie_pkg::FC_READ_EX, line, result);
    expect_equal("die 1's FC_READ_EX of the third line", result, bl2_rdie_pkg::R_MISS);
    g_die[0].u_bfm.store(line, 64'hffff_0000_ffff_0000, random_line_data());
    started = cycle;
    die_castout(1, line, answer);
    $display("tb: cast-out into the full set answered %0d after %0d cycles", answer, cycle - started);
    expect_equal("answer to the cast-out into the full home set", answer, bl2_rdie_pkg::FR_CO_MEMORY);

    started = cycle;
    while (u_mem.n_writes == writes && cycle - started < 2000) @(posedge clk);
    expect_equal("memory writes after FR_CO_MEMORY", u_mem.n_writes - writes, 1);
    if (u_mem.peek(line) != bl2_ref_model::value_of(line))
      tb_fail("test", "memory does not hold die 1's stores after FR_CO_MEMORY");
    portfix_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO, SMALL_HOME_BOUND, "read of the line cast out to memory");
  endtask

  task automatic small_home_race();
    line_t line = fab_line(2, 13, 0, 0);
    int ticket;
    int answer = -1;
    bit done = 0;
    longint started;
    core_op_t op;
    core_expect(2, CMD_FETCH_RO, fab_line(2, 13, 1, 0), ST_GRANT_RO);
    core_expect(3, CMD_FETCH_RO, fab_line(2, 13, 2, 0), ST_GRANT_RO);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    ticket = core_post(0, CMD_FETCH_EX, line);
    started = cycle;
    while (!(lnk_tx_r1_valid[0] && lnk_tx_r1_hdr[2:0] == bl2_rdie_pkg::T1_BCAST) && cycle - started < 2000) @(posedge clk);
    if (cycle - started >= 2000) tb_fail("test", "core 0's FETCH_EX did not broadcast");
    repeat (20) @(posedge clk);
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    portfix_wait(0, ticket, SMALL_HOME_BOUND, "FETCH_EX met by die 1's cast-out", op);
    $display("tb: FETCH_EX answered %s %0d cycles after its broadcast", status_name(op.status), cycle - started);
    expect_equal("status of the FETCH_EX met by the cast-out", op.status, ST_GRANT_EX);
    started = cycle;
    while (!done && cycle - started < SMALL_HOME_BOUND) @(posedge clk);
    if (!done) tb_fail("test", "die 1's cast-out not finished");
    else if (!castout_answered(answer)) tb_fail("test", $sformatf("die 1's cast-out answered %0d", answer));
    portfix_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO, SMALL_HOME_BOUND, "FETCH_RO after the race");
  endtask

  task automatic test_castout_small_home();
    if (WAYS != 2) begin
      tb_fail("test", "castout_small_home needs the build with two ways");
      return;
    end
    fabric_start(3'b001);
    g_die[0].u_bfm.to_fresp = 4000;
    if ($test$plusargs("castout_race")) small_home_race();
    else small_home_full_set();
    fabric_report();
  endtask
`endif

  `BL2_TEST("mem_read_lost_id", test_mem_read_lost_id())
  `BL2_TEST("mem_write_lost_b", test_mem_write_lost_b())
`ifndef BL2_TB_UP
  `BL2_TEST("removed_home_miss", test_removed_home_miss())
  `BL2_TEST("snoop_cresp_at_xi_done", test_snoop_cresp_at_xi_done())
  `BL2_TEST("castout_link_reset", test_castout_link_reset())
  `BL2_TEST("castout_small_home", test_castout_small_home())
`endif
