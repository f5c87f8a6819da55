`ifndef BL2_TB_UP
  // CAST-OUT INTO A FULL HOME SET AGAINST A LOCAL MISS
  // Die 1 holds a line homed here changed and casts it out while a core here misses on it. The
  // home set is full, so the home writes the cast-out to memory. The core fetch starts at every
  // offset from the cast-out's send across the cycles in which the home takes the line, so that
  // some offsets make the miss's memory read, started with its lookup, meet the hand-off of the
  // cast-out to memory. The wire drops the miss's broadcast once, so its replay reaches die 1
  // after the home's answer to the cast-out, and die 1 answers from its state. Whatever the
  // order, the core must get the cast-out data, which the reference model checks at the grant.
  localparam int HOME_RACE_FIRST = 24;
  localparam int HOME_RACE_LAST = 48;

  task automatic test_fab_home_read_castout();
    line_t line;
    int answer;
    int answers[4];
    bit done;
    longint started;
    int slice = 2;
    int set = 40;
    fab_clean_start();
    for (int i = 0; i < WAYS; i++) core_expect(i % CORES, CMD_FETCH_RO, fab_line(slice, set, 200 + i, 0), ST_GRANT_RO);
    answers = '{default: 0};

    for (int offset = HOME_RACE_FIRST; offset <= HOME_RACE_LAST; offset++) begin
      line = fab_line(slice, set, offset, 0);
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      done = 0;
      answer = -1;
      fork
        begin
          die_castout(1, line, answer);
          done = 1;
        end
      join_none
      repeat (offset) @(posedge clk);
      g_die[0].u_wire.inject_drop(1'b0, 1, int'(bl2_rdie_pkg::T1_BCAST));
      core_expect(offset % CORES, CMD_FETCH_RO, line, ST_GRANT_RO);
      started = cycle;
      while (!done && cycle - started < 2 * TO_FRESP_RESET) @(posedge clk);
      if (!done) begin
        tb_fail("test", $sformatf("cast-out of %s at offset %0d never answered", bl2_ref_model::lname(line), offset));
        return;
      end
      if (answer >= 0 && answer < 4) answers[answer]++;
      expect_die_state(1, line, bl2_rdie_pkg::S_INV);
    end
    $display("tb: cast-outs answered installed %0d, written to memory %0d, last refused %0d", answers[1], answers[2],
             answers[3]);
    if (answers[2] == 0) tb_fail("test", "no cast-out went to memory, so the full home set was not reached");
    fabric_report();
  endtask

  `BL2_TEST("fab_home_read_castout", test_fab_home_read_castout())
`endif
