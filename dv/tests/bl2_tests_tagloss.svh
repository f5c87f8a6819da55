`ifndef BL2_TB_UP
  // DATA TAGS WITHOUT THEIR DATA
  // Die 1, on link 0, is the only die up. It repeats a data tag of a finished fill as a new
  // region-2 message, or sends a data tag and never its data message. Only the transaction that
  // the tag belongs to may be affected: every later data message on the link is paired with its
  // own tag, and the link stays up.
  localparam int TAGLOSS_TO_FRESP = 800;

  // A fill that took a data time-out cannot be answered before three quarters of TO_FRESP.
  localparam int TAGLOSS_FILL_BOUND = TAGLOSS_TO_FRESP * 3 / 4;
  localparam int TAGLOSS_HANG_BOUND = 4 * TAGLOSS_TO_FRESP + 2000;
  localparam int TAGLOSS_TAG_FLIGHT = 400;

  // Timers at legal values of the time-out order, shorter than at reset.
  task automatic tagloss_start();
    fabric_start(3'b001);
    u_apb.write(BL2_REG_TO_XI, 32'd392);
    u_apb.write(BL2_REG_TO_PRESP, 32'd392);
    u_apb.write(BL2_REG_TO_CRESP, 32'd140);
    u_apb.write(BL2_REG_TO_MEM, 32'd560);
    u_apb.write(BL2_REG_TO_SNP, 32'd560);
    u_apb.write(BL2_REG_TO_FRESP, 32'(TAGLOSS_TO_FRESP));
    g_die[0].u_bfm.to_fresp = TAGLOSS_TO_FRESP;
    clear_events();
  endtask

  task automatic tagloss_note(string what);
    logic [31:0] count;
    logic [31:0] log;
    logic [31:0] status;
    u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), count);
    u_apb.read(BL2_REG_LOG_STATUS, log);
    u_apb.read(BL2_REG_STATUS, status);
    $display("tb: cycle %0d %s: requester events %0d, LOG_STATUS 0x%08h, STATUS 0x%08h, die 1 ack time-outs %0d",
             cycle, what, count, log, status, g_die[0].u_bfm.n_ack_timeouts);
  endtask

  // A request still unanswered at the hang bound ends the test, after a note of the log.
  task automatic tagloss_wait(int c, int ticket, longint limit, string what, output core_op_t result);
    longint started = cycle;
    while (!ticket_result.exists(ticket) && cycle - started < limit) @(posedge clk);
    if (!ticket_result.exists(ticket)) begin
      tagloss_note($sformatf("%s still unanswered", what));
      tb_fail("test", $sformatf("%s: core %0d still unanswered after %0d cycles", what, c, limit));
      for (int k = 0; k < CORES; k++) `BL2_CORE(k, dump_state())
      $display("TEST FAILED (%0d errors)", tb_errors);
      $finish;
    end
    core_wait(c, ticket, result);
  endtask

  // Waits for a core answer up to the hang bound, then checks its status and that it came
  // within the bound the caller gives for it.
  task automatic tagloss_fetch(int c, logic [3:0] cmd, line_t line, logic [2:0] expected, longint bound,
                               string what, output core_op_t result);
    tagloss_wait(c, core_post(c, cmd, line), TAGLOSS_HANG_BOUND, what, result);
    $display("tb: %s answered %s %0d cycles after it was sent (cycle %0d)", what, status_name(result.status),
             result.t_done - result.t_sent, result.t_done);
    if (result.status != expected)
      tb_fail("test", $sformatf("%s answered %s, expected %s", what, status_name(result.status),
                                status_name(expected)));
    if (result.t_done - result.t_sent > bound)
      tb_fail("test", $sformatf("%s answered %0d cycles after it was sent, bound %0d", what,
                                result.t_done - result.t_sent, bound));
  endtask

  // A read of a line homed on die 1 that no die holds, granted die 1's memory line.
  task automatic tagloss_remote_read(int c, line_t line, string what);
    core_op_t result;
    tagloss_fetch(c, CMD_FETCH_RO, line, ST_GRANT_RO, TAGLOSS_FILL_BOUND, what, result);
    if (result.status == ST_GRANT_RO)
      expect_equal($sformatf("%s: grant data equals die 1's memory line", what),
                   result.rdata == bl2_rdie_pkg::dies[1].read_memory(line), 1);
  endtask

  // Link 0 up at both ends, never re-initialised, no fatal event and no partition state.
  task automatic tagloss_link_kept(string what, int unsigned inits, int unsigned ack_timeouts);
    logic [31:0] status;
    u_apb.read(BL2_REG_STATUS, status);
    if (!status[BL2_STATUS_LINK_UP_LSB] || status[BL2_STATUS_PARTITION_BIT])
      tb_fail("test", $sformatf("%s: STATUS 0x%08h, expected link 0 up and no partition state", what, status));
    if (!g_die[0].u_bfm.link_up()) tb_fail("test", $sformatf("%s: die 1 sees link 0 down", what));
    expect_equal($sformatf("%s: link inits seen by die 1", what), g_die[0].u_bfm.n_inits - inits, 0);
    expect_equal($sformatf("%s: ack time-outs of die 1", what), g_die[0].u_bfm.n_ack_timeouts - ack_timeouts, 0);
    expect_reg($sformatf("FATAL_CNT %s", what), BL2_REG_FATAL_CNT, 32'h0);
  endtask

  // A fill of a line homed on die 1, then a copy of die 1's data tag for it.
  task automatic tagloss_repeat_tag(line_t line, output int seq);
    tagloss_remote_read(0, line, "FETCH_RO before the repeated data tag");
    repeat (60) @(posedge clk);
    seq = g_die[0].u_bfm.send_tag_copy(line);
    if (seq < 0) tb_fail("test", $sformatf("die 1 sent no data tag for %s", bl2_ref_model::lname(line)));
    repeat (TAGLOSS_TAG_FLIGHT) @(posedge clk);
    tagloss_note("after the repeated data tag");
  endtask

  // The copy is logged on arrival, and again when the next data message drops it from the
  // pairing, both as code 5 with the copy's sequence number and address 0.
  task automatic tagloss_copy_logged(string what, line_t line, int seq);
    expect_fab_event(what, BL2_UNIT_FREQ, FREQ_STRAY, 1, line, seq, 1'b1, 1'b1);
    expect_log_addr(what, 48'h0);
    expect_unit_count(what, BL2_UNIT_FREQ, 2);
  endtask

  // REPEATED DATA TAG, THEN IM DATA
  // Die 1 repeats the data tag of a fill it sourced as home. It then takes a line homed here,
  // stores to it, and gives it up to core 1's FETCH_EX with IM Hit and XI Sent, sending its data
  // tag and data message. The grant must carry die 1's store, and a later fill from die 1 must be
  // granted its own line in the time of a fill without a time-out.
  task automatic test_dup_tag_im_data();
    line_t remote = fab_line(0, 61, 0, 1);
    line_t owned = fab_line(1, 61, 0, 0);
    line_t later = fab_line(2, 61, 1, 1);
    lmask_t mask = 64'h0000_00ff_0000_ff00;
    ldata_t stored;
    core_op_t result;
    int seq;
    int answer;
    int unsigned inits;
    int unsigned ack_timeouts;
    tagloss_start();
    inits = g_die[0].u_bfm.n_inits;
    ack_timeouts = g_die[0].u_bfm.n_ack_timeouts;
    tagloss_repeat_tag(remote, seq);

    // die 1 takes the line and stores
    die_request(1, bl2_rdie_pkg::FC_READ_EX, owned, answer);
    if (bl2_rdie_pkg::is_reject(answer))
      tb_fail("test", $sformatf("die 1's FC_READ_EX combined as %s", bl2_rdie_pkg::resp_name(answer)));
    g_die[0].u_bfm.store(owned, mask, random_line_data());
    stored = bl2_rdie_pkg::dies[1].data[owned];
    expect_die_state(1, owned, bl2_rdie_pkg::S_IM_CX_LC);
    tagloss_note("after die 1's store");

    // core 1 takes it back
    tagloss_fetch(1, CMD_FETCH_EX, owned, ST_GRANT_EX, TAGLOSS_FILL_BOUND, "FETCH_EX of die 1's stored line",
                  result);
    if (result.status == ST_GRANT_EX)
      expect_equal("FETCH_EX grant data equals die 1's stored line", result.rdata == stored, 1);
    expect_die_state_soon(1, owned, bl2_rdie_pkg::S_INV);
    tagloss_note("after the FETCH_EX");

    tagloss_remote_read(2, later, "FETCH_RO after the FETCH_EX");
    wait_all_idle();
    repeat (200) @(posedge clk);
    tagloss_copy_logged("after a repeated data tag", remote, seq);
    tagloss_link_kept("after a repeated data tag", inits, ack_timeouts);
    fabric_report();
  endtask

  // DATA TAG WITHOUT ITS DATA MESSAGE
  // Die 1, home of the line, sends the data tag of its memory data and never the data message.
  // Memory is the data source, so the fill is reissued at the data time-out and the reissue is
  // granted die 1's line. Three later fills from die 1 must each be granted their own line in the
  // time of a fill without a time-out.
  // The data time-out is logged, and the reissue's data message then drops the first tag from the
  // pairing, which is logged as code 5 with that tag's sequence number and address 0.
  task automatic test_missing_data_msg();
    line_t first = fab_line(0, 62, 0, 1);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    int unsigned snoops;
    int first_seq = -1;
    int ticket;
    bit seen = 0;
    longint started;
    logic [31:0] value;
    core_op_t result;
    int unsigned inits;
    int unsigned ack_timeouts;
    tagloss_start();
    inits = g_die[0].u_bfm.n_inits;
    ack_timeouts = g_die[0].u_bfm.n_ack_timeouts;

    how.tag_only = 1;
    die_misbehave(1, how);
    snoops = die_snoops(1);
    ticket = core_post(0, CMD_FETCH_RO, first);

    // the data time-out, read and cleared as soon as it is logged
    started = cycle;
    while (!seen && cycle - started < TAGLOSS_HANG_BOUND) begin
      repeat (16) @(posedge clk);
      u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), value);
      seen = value != 0;
    end
    if (seen) begin
      first_seq = die_seq(1, first, 0);
      expect_fab_event("at the data time-out", BL2_UNIT_FREQ, FREQ_DATA_TIMEOUT, 1, first, first_seq);
      expect_unit_count("at the data time-out", BL2_UNIT_FREQ, 1);
      tagloss_note("at the data time-out");
      u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    end
    tagloss_wait(0, ticket, TAGLOSS_HANG_BOUND, "FETCH_RO whose data message is missing", result);
    $display("tb: FETCH_RO whose data message is missing answered %s %0d cycles after it was sent",
             status_name(result.status), result.t_done - result.t_sent);
    expect_equal("FETCH_RO whose data message is missing: status", result.status, ST_GRANT_RO);
    if (result.status == ST_GRANT_RO)
      expect_equal("reissued FETCH_RO: grant data equals die 1's memory line",
                   result.rdata == bl2_rdie_pkg::dies[1].read_memory(first), 1);
    if (result.t_done - result.t_sent > TAGLOSS_TO_FRESP + TAGLOSS_FILL_BOUND)
      tb_fail("test", $sformatf("reissued FETCH_RO answered %0d cycles after it was sent, bound %0d",
                                result.t_done - result.t_sent, TAGLOSS_TO_FRESP + TAGLOSS_FILL_BOUND));
    expect_equal("snoops at die 1, first attempt and reissue", die_snoops(1) - snoops, 2);
    if (!seen) tb_fail("test", "no requester event logged for the missing data message");

    for (int k = 1; k <= 3; k++)
      tagloss_remote_read(k, fab_line(k, 62, k, 1), $sformatf("FETCH_RO %0d after the missing data message", k));
    wait_all_idle();
    repeat (200) @(posedge clk);

    // the tag dropped by the reissue's data message
    expect_fab_event("after the data time-out", BL2_UNIT_FREQ, FREQ_STRAY, 1, first, first_seq, 1'b0, 1'b1);
    expect_log_addr("after the data time-out", 48'h0);
    expect_unit_count("after a missing data message", BL2_UNIT_FREQ, 2);
    tagloss_link_kept("after a missing data message", inits, ack_timeouts);
    fabric_report();
  endtask

  // REPEATED DATA TAG, THEN CAST-OUT DATA
  // The stale copy waits ahead of the tag of a cast-out into this die. The home must install the
  // cast-out with die 1's data, which a core then reads back.
  task automatic test_dup_tag_castout();
    line_t remote = fab_line(0, 63, 0, 1);
    line_t line = fab_line(1, 63, 0, 0);
    ldata_t value;
    core_op_t result;
    int seq;
    int answer;
    int unsigned inits;
    int unsigned ack_timeouts;
    tagloss_start();
    g_die[0].u_bfm.co_resend = 2;
    inits = g_die[0].u_bfm.n_inits;
    ack_timeouts = g_die[0].u_bfm.n_ack_timeouts;
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    value = bl2_rdie_pkg::dies[1].data[line];
    tagloss_repeat_tag(remote, seq);

    die_castout(1, line, answer);
    expect_equal("home's answer to the cast-out (FR_CO_INSTALL)", answer, bl2_rdie_pkg::FR_CO_INSTALL);
    expect_equal("cast-out sends", g_die[0].u_bfm.n_co_sends, 1);
    tagloss_note("after the cast-out");

    tagloss_fetch(0, CMD_FETCH_RO, line, ST_GRANT_RO, TAGLOSS_FILL_BOUND, "FETCH_RO of the cast-out line", result);
    if (result.status == ST_GRANT_RO)
      expect_equal("FETCH_RO of the cast-out line: data equals die 1's line", result.rdata == value, 1);
    wait_all_idle();
    repeat (200) @(posedge clk);
    tagloss_copy_logged("after a repeated data tag and a cast-out", remote, seq);
    tagloss_link_kept("after a repeated data tag and a cast-out", inits, ack_timeouts);
    fabric_report();
  endtask

  // REPEATED DATA TAG, THEN DATA AHEAD OF ITS OWN TAG
  // The stale copy waits when die 1's IM data message arrives 40 cycles ahead of its own tag.
  // The data message names no waiting tag, so it is held for its tag well within the pairing
  // bound, and when the tag arrives the copy ahead of it is dropped (Identity and snoop credits).
  // The FETCH_EX must be granted die 1's line, and later fills from die 1 their own lines.
  task automatic test_early_data_stale_tag();
    line_t remote = fab_line(0, 60, 0, 1);
    line_t held = fab_line(1, 60, 0, 0);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    core_op_t result;
    ldata_t value;
    int seq;
    int unsigned inits;
    int unsigned ack_timeouts;
    tagloss_start();
    inits = g_die[0].u_bfm.n_inits;
    ack_timeouts = g_die[0].u_bfm.n_ack_timeouts;
    die_owns(1, held, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    value = bl2_rdie_pkg::dies[1].data[held];
    tagloss_repeat_tag(remote, seq);

    how.tag_delay = 40;
    die_misbehave(1, how);
    tagloss_fetch(1, CMD_FETCH_EX, held, ST_GRANT_EX, TAGLOSS_FILL_BOUND, "FETCH_EX with IM data ahead of its tag",
                  result);
    if (result.status == ST_GRANT_EX)
      expect_equal("FETCH_EX grant data equals die 1's line", result.rdata == value, 1);
    expect_die_state_soon(1, held, bl2_rdie_pkg::S_INV);
    tagloss_note("after the FETCH_EX");

    tagloss_remote_read(2, fab_line(2, 60, 1, 1), "first FETCH_RO after the early data message");
    tagloss_remote_read(3, fab_line(3, 60, 1, 1), "second FETCH_RO after the early data message");
    wait_all_idle();
    repeat (200) @(posedge clk);
    tagloss_copy_logged("after a stale tag and early data", remote, seq);
    tagloss_link_kept("after a stale tag and early data", inits, ack_timeouts);
    fabric_report();
  endtask

  // SECOND COPY OF A DATA MESSAGE, THEN IM DATA
  // Die 1 sends the data message of a fill it served once more, as a new region-1 message, and
  // at once gives up a line it stored to, answering core 1's FETCH_EX with IM Hit and its data.
  // The copy names no tag and must be dropped as a stray without holding up the IM data behind
  // it, so the grant carries die 1's store and only the stray is logged.
  task automatic test_dup_data_im_fill();
    line_t remote = fab_line(0, 53, 0, 1);
    line_t owned = fab_line(1, 53, 0, 0);
    lmask_t mask = 64'h00ff_0000_0000_00ff;
    bit earlier[longint];
    bit later[longint];
    ldata_t stored;
    core_op_t result;
    int rtag;
    int seq;
    int answer;
    int unsigned inits;
    int unsigned ack_timeouts;
    tagloss_start();
    inits = g_die[0].u_bfm.n_inits;
    ack_timeouts = g_die[0].u_bfm.n_ack_timeouts;

    // a fill served by die 1, and die 1 holding a stored line homed here
    earlier = g_die[0].u_bfm.answered;
    tagloss_remote_read(0, remote, "FETCH_RO before the repeated data message");
    wait_all_idle();
    later = g_die[0].u_bfm.answered;
    new_answer(earlier, later, rtag, seq);
    die_request(1, bl2_rdie_pkg::FC_READ_EX, owned, answer);
    if (bl2_rdie_pkg::is_reject(answer))
      tb_fail("test", $sformatf("die 1's FC_READ_EX combined as %s", bl2_rdie_pkg::resp_name(answer)));
    g_die[0].u_bfm.store(owned, mask, random_line_data());
    stored = bl2_rdie_pkg::dies[1].data[owned];
    wait_all_idle();
    clear_events();

    // the copy, then the FETCH_EX
    g_die[0].u_bfm.send_stray_data(bl2_rdie_pkg::dies[1].read_memory(remote), bl2_rdie_pkg::data_ref(rtag, seq, 0));
    tagloss_fetch(1, CMD_FETCH_EX, owned, ST_GRANT_EX, TAGLOSS_FILL_BOUND, "FETCH_EX behind a repeated data message",
                  result);
    if (result.status == ST_GRANT_EX)
      expect_equal("FETCH_EX grant data equals die 1's stored line", result.rdata == stored, 1);
    expect_die_state_soon(1, owned, bl2_rdie_pkg::S_INV);
    tagloss_note("after the FETCH_EX");

    tagloss_remote_read(2, fab_line(2, 53, 1, 1), "FETCH_RO after the repeated data message");
    wait_all_idle();
    repeat (200) @(posedge clk);
    expect_fab_event("after a repeated data message", BL2_UNIT_FREQ, FREQ_STRAY, 1, remote, 0, 1'b0, 1'b1);
    expect_unit_count("after a repeated data message", BL2_UNIT_FREQ, 1);
    tagloss_link_kept("after a repeated data message", inits, ack_timeouts);
    fabric_report();
  endtask
`endif

`ifndef BL2_TB_UP
  `BL2_TEST("dup_tag_im_data", test_dup_tag_im_data())
  `BL2_TEST("missing_data_msg", test_missing_data_msg())
  `BL2_TEST("dup_tag_castout", test_dup_tag_castout())
  `BL2_TEST("early_data_stale_tag", test_early_data_stale_tag())
  `BL2_TEST("dup_data_im_fill", test_dup_data_im_fill())
`endif
