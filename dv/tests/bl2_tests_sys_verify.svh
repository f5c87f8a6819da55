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
