`ifndef BL2_TB_UP
  // IM DATA AHEAD OF THE PARTIAL RESPONSE
  // Die 1 holds a line homed here as IM and sends its data tag and data message four cycles
  // before its IM Hit partial response. The fetch must be granted with die 1's data, which the
  // reference model checks at the grant, and nothing is logged.
  task automatic early_im_round(string what, int c, logic [3:0] cmd, line_t line, int st, bit core_owner,
                                logic [2:0] expected, int after);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    die_owns(1, line, st, core_owner);
    wait_all_idle();
    clear_events();
    how.data_first = 1;
    die_misbehave(1, how);
    core_expect(c, cmd, line, expected);
    expect_die_state_soon(1, line, after);
    expect_unit_count(what, BL2_UNIT_FREQ, 0);
  endtask

  task automatic test_pair_early_im_data();
    fabric_start(3'b111);
    early_im_round("FETCH_EX, IM_CX_LC with a core owner", 0, CMD_FETCH_EX, fab_line(0, 54, 0, 0),
                   bl2_rdie_pkg::S_IM_CX_LC, 1'b1, ST_GRANT_EX, bl2_rdie_pkg::S_INV);
    early_im_round("FETCH_EX, IM_EX_CH", 1, CMD_FETCH_EX, fab_line(1, 54, 1, 0), bl2_rdie_pkg::S_IM_EX_CH, 1'b0,
                   ST_GRANT_EX, bl2_rdie_pkg::S_INV);
    early_im_round("FETCH_RO, IM_EX_CH homed on die 1", 2, CMD_FETCH_RO, fab_line(2, 54, 2, 1),
                   bl2_rdie_pkg::S_IM_EX_CH, 1'b0, ST_GRANT_RO, bl2_rdie_pkg::S_MC_RO);
    core_expect(0, CMD_STORE, fab_line(0, 54, 0, 0), ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
    core_expect(3, CMD_FETCH_RO, fab_line(0, 54, 0, 0), ST_GRANT_RO);
    fabric_report();
  endtask
`endif

`ifndef BL2_TB_UP
  // DATA MESSAGE WITH NO DATA TAG
  // Die 1 sends one data message with no data tag. It must be dropped and logged as a stray
  // (requester code 5, sequence number 0), and the three reads of lines homed on die 1 that
  // follow must each be granted their own data, which the reference model checks at the grant.
  // Then an IM die sends its data tag well after its data message, which must wait for it.
  task automatic test_pair_stray_data();
    line_t first = fab_line(0, 55, 0, 1);
    line_t second = fab_line(1, 55, 1, 1);
    ldata_t stray;
    fab_clean_start();
    for (int word = 0; word < 16; word++) stray[word*32+:32] = 32'hdead_0000 | 32'(word);
    g_die[0].u_bfm.send_stray_data(stray);
    repeat (200) @(posedge clk);
    core_expect(0, CMD_FETCH_RO, first, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, second, ST_GRANT_RO);
    core_expect(2, CMD_FETCH_RO, fab_line(2, 55, 2, 1), ST_GRANT_RO);
    wait_all_idle();
    expect_fab_event("after a stray data message", BL2_UNIT_FREQ, FREQ_STRAY, 1, first, 0, 1'b0, 1'b1);
    expect_unit_count("after a stray data message", BL2_UNIT_FREQ, 1);

    // IM data whose tag comes 40 cycles after the data message still finds it
    begin
      line_t line = fab_line(3, 55, 3, 0);
      bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      wait_all_idle();
      clear_events();
      how.tag_delay = 40;
      die_misbehave(1, how);
      core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
      expect_unit_count("after a late data tag", BL2_UNIT_FREQ, 0);
    end
    fabric_report();
  endtask
`endif

`ifndef BL2_TB_UP
  // CAST-OUT DATA AFTER A STRAY
  // Die 1 sends a data message that names a cast-out tracker of its own with code 1 but has no
  // data tag, and then casts out a changed line homed here. The home must install the cast-out's
  // own data, and the stray must be logged as for the requester.
  task automatic test_pair_stray_castout_data();
    line_t line = fab_line(1, 56, 0, 0);
    ldata_t stray;
    int answer;
    fab_clean_start();
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    clear_events();
    for (int word = 0; word < 16; word++) stray[word*32+:32] = 32'hbad0_0000 | 32'(word);
    g_die[0].u_bfm.send_stray_data(stray, bl2_rdie_pkg::data_ref((1 << 8) | 10'h00f, 200, 1));
    repeat (100) @(posedge clk);
    die_castout(1, line, answer);
    expect_equal("home's answer to the cast-out", answer, 1);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
    expect_fab_event("after a stray cast-out data message", BL2_UNIT_FREQ, FREQ_STRAY, 1, line, 0, 1'b0, 1'b1);
    expect_unit_count("after a stray cast-out data message", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask
`endif

`ifndef BL2_TB_UP
  // The rtag and sequence number of the one broadcast that die 1 answered between two copies of
  // its answered list, -1 in both when there is not exactly one.
  function automatic void new_answer(bit earlier[longint], bit later[longint], output int rtag, output int seq);
    longint key;
    int found = 0;
    rtag = -1;
    seq = -1;
    if (later.first(key)) begin
      do begin
        if (!earlier.exists(key)) begin
          found++;
          rtag = int'(key >> 8);
          seq = int'(key & 255);
        end
      end while (later.next(key));
    end
    if (found != 1) begin
      tb_fail("test", $sformatf("%0d new broadcasts answered by die 1, expected one", found));
      rtag = -1;
      seq = -1;
    end
  endfunction

  // SECOND COPY OF A DATA TAG
  // Die 1 sends the data tag of a read it has already served once more, as a new region-2
  // message. The copy is logged on arrival (requester code 5, its sequence number) and dropped
  // when the next data message names a younger tag, which logs code 5 once more and so sets the
  // log's overflow bit. That next data message, IM data that die 1 gives up with its line, must
  // be granted, and so must a later read homed on die 1. The reference model checks both.
  task automatic test_pair_skip_dup_tag();
    line_t first = fab_line(0, 57, 0, 1);
    line_t owned = fab_line(1, 57, 1, 0);
    bit earlier[longint];
    bit later[longint];
    int rtag;
    int seq;
    fab_clean_start();
    earlier = g_die[0].u_bfm.answered;
    core_expect(0, CMD_FETCH_RO, first, ST_GRANT_RO);
    wait_all_idle();
    later = g_die[0].u_bfm.answered;
    new_answer(earlier, later, rtag, seq);
    expect_equal("sequence number of the read", seq, die_seq(1, first, -1));
    die_owns(1, owned, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    clear_events();
    g_die[0].u_bfm.send_raw(bl2_rdie_pkg::T2_DTAG, rtag, seq, first, 0);
    repeat (100) @(posedge clk);
    core_expect(1, CMD_FETCH_EX, owned, ST_GRANT_EX);
    expect_die_state_soon(1, owned, bl2_rdie_pkg::S_INV);
    core_expect(2, CMD_FETCH_RO, fab_line(2, 57, 2, 1), ST_GRANT_RO);
    wait_all_idle();
    expect_fab_event("after a second copy of a data tag", BL2_UNIT_FREQ, FREQ_STRAY, 1, first, seq, 1'b1, 1'b1);
    expect_unit_count("after a second copy of a data tag", BL2_UNIT_FREQ, 2);
    fabric_report();
  endtask

  // DATA TAG WHOSE DATA MESSAGE NEVER COMES
  // Die 1 answers IM Hit for a line homed on die 2 and sends the data tag but never the data
  // message. Only that read fails: it is answered POISON at the data time-out (requester code 4).
  // The next IM data from die 1 drops the tag (code 5, the tag's sequence number) and is granted.
  task automatic test_pair_skip_lost_data();
    line_t lost = fab_line(2, 58, 0, 2);
    line_t owned = fab_line(1, 58, 1, 0);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    int seq = -1;
    fabric_start(3'b111);
    fab_short_fresp();
    die_owns(1, lost, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    die_owns(1, owned, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    clear_events();
    how.no_data = 1;
    die_misbehave(1, how);
    bl2_ref_model::mark_poison(lost);
    fork
      core_expect(2, CMD_FETCH_RO, lost, ST_POISON);
      begin
        longint start = cycle;
        int rtag = -1;
        while (rtag < 0 && cycle - start < 2000) begin
          longint key;
          if (g_die[0].u_bfm.snoops.first(key)) begin
            do begin
              if (g_die[0].u_bfm.snoops[key].b.line == lost) begin
                rtag = int'(key >> 8);
                seq = int'(key & 255);
              end
            end while (g_die[0].u_bfm.snoops.next(key));
          end
          if (rtag < 0) @(posedge clk);
        end
        if (rtag < 0) tb_fail("test", "die 1 never held the snoop of the read");
        else g_die[0].u_bfm.send_raw(bl2_rdie_pkg::T2_DTAG, rtag, seq, lost, 0);
      end
    join
    expect_fab_event("after a data tag with no data message", BL2_UNIT_FREQ, FREQ_DATA_TIMEOUT, 1, lost, seq);
    core_expect(1, CMD_FETCH_EX, owned, ST_GRANT_EX);
    expect_die_state_soon(1, owned, bl2_rdie_pkg::S_INV);
    wait_all_idle();
    expect_unit_count("after a data tag with no data message", BL2_UNIT_FREQ, 2);
    fabric_report();
  endtask

  // CAST-OUT DATA TAG WHOSE DATA MESSAGE NEVER COMES
  // Die 1 sends a code-1 data tag for the line's slice with no data message, and then casts out a
  // changed line homed here. The cast-out's data drops the older tag (code 5, its sequence number)
  // and is installed, and a read gets die 1's data, which the reference model checks.
  task automatic test_pair_skip_castout_tag();
    line_t line = fab_line(1, 59, 0, 0);
    int answer;
    fab_clean_start();
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    clear_events();
    g_die[0].u_bfm.send_raw(bl2_rdie_pkg::T2_DTAG, (1 << 8) | (1 << 6) | 10'h00e, 201, line, 1);
    repeat (100) @(posedge clk);
    die_castout(1, line, answer);
    expect_equal("home's answer to the cast-out", answer, 1);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
    expect_fab_event("after a cast-out tag with no data message", BL2_UNIT_FREQ, FREQ_STRAY, 1, line, 201, 1'b0, 1'b1);
    expect_unit_count("after a cast-out tag with no data message", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask
`endif
