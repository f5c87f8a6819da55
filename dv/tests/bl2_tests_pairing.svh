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
