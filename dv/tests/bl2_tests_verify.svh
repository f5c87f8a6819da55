`ifndef BL2_TB_UP
`define BL2_VDIE(D, CALL) \
  case (D) \
    1: g_die[0].u_bfm.CALL; \
    2: g_die[1].u_bfm.CALL; \
    3: g_die[2].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

  // SHARED STEPS
  // Link 0 reset with its enable set, which is an unplanned loss, then brought back and the
  // partition state cleared.
  task automatic link0_bounce(int down_cycles);
    longint taken;
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    repeat (down_cycles) @(posedge clk);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    wait_links_up(3'b111, taken);
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
  endtask

  // A macro rather than a task with a ref argument, which Verilator cannot build.
`define BL2_WAIT_FLAG(FLAG, LIMIT, WHAT) \
  begin \
    longint flag_started = cycle; \
    while (!(FLAG) && cycle - flag_started < (LIMIT)) @(posedge clk); \
    if (!(FLAG)) tb_fail("test", $sformatf("%s not done after %0d cycles", WHAT, LIMIT)); \
  end

  function automatic bit castout_answered(int answer);
    return answer == bl2_rdie_pkg::FR_CO_INSTALL || answer == bl2_rdie_pkg::FR_CO_MEMORY;
  endfunction

  // Cores 8 to 15 fill the set of a line with clean lines homed here, so that a changed line of
  // that set is pushed out.
  task automatic push_out_of_set(int slice, int set, int first_number);
    int ids[32];
    core_op_t op;
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(8 + i % 8, CMD_FETCH_RO, fab_line(slice, set, first_number + i, 0));
    for (int i = 0; i < 2 * WAYS; i++) core_wait(8 + i % 8, ids[i], op);
  endtask

  // Core 0 changes a line homed on die 1 and gives it up, and the other fifteen ways of its set
  // are filled after it, so that it is the least recently used way. The miss that pushes it out
  // is a read of a line that die 2 holds changed, because a fill sourced by an IM die is not
  // poisoned in the partition state that the loss of link 0 brings.
  task automatic prepare_castout(int slice, int set, line_t line, output line_t miss);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'hff00_ff00, {8{$urandom}});
    core_expect(0, CMD_UNTOUCH, line, ST_DONE);
    for (int i = 0; i < WAYS - 1; i++) core_expect(8 + i % 8, CMD_FETCH_RO, fab_line(slice, set, 1 + i, 0), ST_GRANT_RO);
    miss = fab_line(slice, set, 20, 2);
    die_owns(2, miss, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
  endtask

  // EVENTS OF ONE KIND IN ONE CYCLE
  // Every detected fault is logged, or counted in LOG_OVF_CNT when the log already holds one.
  // Two cores send an undefined command in the same cycle, then three dies send a stray partial
  // response that reaches the same requester slice in the same cycle.
  task automatic test_log_same_cycle();
    int tickets[2];
    longint sent[2];
    longint arrivals[3];
    core_op_t result;
    fabric_start(3'b111);
    clear_events();

    tickets[0] = core_post(4, 4'd9, fab_line(0, 52, 0, 0), 1'b0, '0, '0, ILL_CMD);
    tickets[1] = core_post(5, 4'd9, fab_line(0, 52, 1, 0), 1'b0, '0, '0, ILL_CMD);
    core_wait(4, tickets[0], result);
    sent[0] = result.t_sent;
    core_wait(5, tickets[1], result);
    sent[1] = result.t_sent;
    if (sent[0] != sent[1])
      tb_fail("test", $sformatf("the undefined commands crossed their ports in cycles %0d and %0d, not in one cycle",
                                sent[0], sent[1]));
    repeat (20) @(posedge clk);
    expect_log("after two undefined commands in one cycle", BL2_UNIT_CIF, 1, 1'b1);
    expect_reg("ERR_CNT after two undefined commands in one cycle", BL2_REG_ERR_CNT, 32'd2);
    expect_reg("LOG_OVF_CNT after two undefined commands in one cycle", BL2_REG_LOG_OVF_CNT, 32'd1);
    expect_reg("UNIT_CNT[cif] after two undefined commands in one cycle", unit_cnt_addr(BL2_UNIT_CIF), 32'd2);

    clear_events();
    wait_all_idle();
    repeat (100) @(posedge clk);
    arrivals = '{-1, -1, -1};
    fork
      begin
        longint started = cycle;
        while (cycle - started < 200) begin
          @(posedge clk);
          for (int l = 0; l < LINKS; l++)
            if (lnk_rx_r2_valid[l] && lnk_rx_r2_hdr[l*47 +: 3] == bl2_rdie_pkg::T2_PRESP && arrivals[l] < 0) arrivals[l] = cycle;
        end
      end
    join_none
    for (int d = 1; d <= LINKS; d++) `BL2_VDIE(d, send_stray(bl2_rdie_pkg::T2_PRESP, fab_line(0, 52, 2, 0)))
    repeat (200) @(posedge clk);
    if (arrivals[0] < 0 || arrivals[1] != arrivals[0] || arrivals[2] != arrivals[0])
      tb_fail("test", $sformatf("the strays reached this die in cycles %0d, %0d and %0d, not in one cycle", arrivals[0],
                                arrivals[1], arrivals[2]));
    expect_log("after three strays in one cycle", BL2_UNIT_FREQ, FREQ_STRAY, 1'b1);
    expect_reg("ERR_CNT after three strays in one cycle", BL2_REG_ERR_CNT, 32'd3);
    expect_reg("LOG_OVF_CNT after three strays in one cycle", BL2_REG_LOG_OVF_CNT, 32'd2);
    expect_reg("UNIT_CNT[freq] after three strays in one cycle", unit_cnt_addr(BL2_UNIT_FREQ), 32'd3);
    fabric_report();
  endtask

  // DMA READ IN THE PARTITION STATE
  // A DMA read served from this die's memory while the partition state is set is poisoned
  // like a core fill: SLVERR with RUSER on its beats. After the clear it reads good data.
  task automatic test_partition_dma();
    line_t dma_line = fab_line(1, 53, 0, 0);
    line_t core_line = fab_line(2, 53, 0, 0);
    logic [31:0] status;
    longint taken;
    ldata_t data;
    logic [1:0] resp;
    fabric_start(3'b111);
    clear_events();
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    repeat (100) @(posedge clk);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after the loss of link 0", status[BL2_STATUS_PARTITION_BIT], 1);

    bl2_ref_model::mark_poison(core_line);
    core_expect(2, CMD_FETCH_RO, core_line, ST_POISON);
    poison_read("DMA read of a line homed here in the partition state", dma_line, 8'd5);

    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    wait_links_up(3'b111, taken);
    g_dma[0].u_bfm.expect_error.delete(dma_line);
    dma_read(0, dma_line, 8'd6, data, resp);
    expect_equal("RRESP of the DMA read after the clear", resp, 0);
    fabric_report();
  endtask

  // CAST-OUT SENT AGAIN WHILE ITS FIRST COPY IS SLOW
  // Die 1 casts out a line homed here. Its first copy is held back past die 1's own TO_FRESP,
  // so die 1 sends it again, and the second copy is installed and answered. A core here then
  // takes the line exclusive and stores to it before the first copy arrives. The older copy
  // must never overwrite the store. In a last round the first copy arrives at once but the home
  // holds it behind its own read of the line, whose broadcast die 2 answers late, until die 1
  // has sent it again.
  localparam int CO_TO_FRESP = 400;
  localparam int CO_FIRST_LATE = 1500;

  task automatic test_castout_resend_store();
    line_t line;
    int answer;
    bit done;
    int unsigned sends;
    longint started;
    fab_clean_start();
    for (int round = 0; round < 2; round++) begin
      line = fab_line(round, 54, round, 0);
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      g_die[0].u_bfm.to_fresp = CO_TO_FRESP;
      g_die[0].u_bfm.co_resend = 2;
      g_die[0].u_bfm.co_first_delay = CO_FIRST_LATE;
      done = 0;
      answer = -1;
      sends = g_die[0].u_bfm.n_co_sends;
      started = cycle;
      fork
        begin
          die_castout(1, line, answer);
          done = 1;
        end
      join_none
      `BL2_WAIT_FLAG(done, 3 * CO_TO_FRESP, "die 1's cast-out")
      expect_equal("die 1 sends of the cast-out", g_die[0].u_bfm.n_co_sends - sends, 2);
      if (!castout_answered(answer)) tb_fail("test", $sformatf("cast-out answered %0d", answer));
      expect_die_state(1, line, bl2_rdie_pkg::S_INV);

      // the store here, before the first copy arrives (round 1 also gives the line up)
      core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(2, CMD_STORE, line, ST_DONE, 1'b0, 32'h0ff0_0ff0, {8{$urandom}});
      core_expect(2, CMD_STORE, line, ST_DONE, 1'b1, 32'hf00f_f00f, {8{$urandom}});
      if (round == 1) core_expect(2, CMD_UNTOUCH, line, ST_DONE);
      if (cycle - started > CO_FIRST_LATE)
        tb_fail("test", $sformatf("the store finished %0d cycles after the cast-out began, after the first copy was sent",
                                  cycle - started));
      while (cycle - started < CO_FIRST_LATE + 400) @(posedge clk);

      // the newest value at a core, by DMA and, after a push out of the set, from memory
      core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
      core_expect(5, CMD_UNTOUCH, line, ST_DONE);
      begin
        ldata_t data;
        logic [1:0] resp;
        dma_read(0, line, 8'd3, data, resp);
        expect_equal("RRESP of the DMA read after the late copy", resp, 0);
      end
      if (round == 0) core_expect(2, CMD_UNTOUCH, line, ST_DONE);
      push_out_of_set(round, 54, 10 + 40 * round);
      core_expect(6, CMD_FETCH_RO, line, ST_GRANT_RO);
      $display("tb: round %0d, %0d answers to earlier sends reached die 1", round,
               g_die[0].u_bfm.count_late_answers(line));
    end

    // the first copy held at the home
    begin
      bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
      int ticket;
      core_op_t op;
      line = fab_line(2, 54, 2, 0);
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      wait_all_idle();
      g_die[0].u_bfm.to_fresp = 150;
      g_die[0].u_bfm.co_resend = 4;
      how.delay = 250;
      die_misbehave(2, how);
      sends = g_die[0].u_bfm.n_co_sends;
      done = 0;
      answer = -1;
      ticket = core_post(3, CMD_FETCH_RO, line);
      repeat (10) @(posedge clk);
      fork
        begin
          die_castout(1, line, answer);
          done = 1;
        end
      join_none

      // Die 1 uses the line no more once its cast-out is sent, and the home may serve the read
      // from the first copy before die 1 has the answer to its second, so die 1's hold ends at
      // the send for the ownership checks.
      repeat (2) @(posedge clk);
      bl2_ref_model::remote_hold(1, line, HOLD_NONE);
      core_wait(3, ticket, op);
      expect_equal("status of the read that held the cast-out", op.status, ST_GRANT_RO);
      `BL2_WAIT_FLAG(done, 3000, "die 1's cast-out held at the home")
      if (g_die[0].u_bfm.n_co_sends - sends < 2) tb_fail("test", "die 1 did not send the held cast-out again");
      if (!castout_answered(answer)) tb_fail("test", $sformatf("held cast-out answered %0d", answer));
      core_expect(3, CMD_UNTOUCH, line, ST_DONE);
      core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(2, CMD_STORE, line, ST_DONE, 1'b1, 32'h0000_ff0f, {8{$urandom}});
      core_expect(2, CMD_UNTOUCH, line, ST_DONE);
      repeat (500) @(posedge clk);
      core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
      core_expect(5, CMD_UNTOUCH, line, ST_DONE);
      push_out_of_set(2, 54, 100);
      core_expect(6, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    g_die[0].u_bfm.to_fresp = 4096;
    g_die[0].u_bfm.co_resend = 0;
    fabric_report();
  endtask

  // LINK DOWN IN THE MIDDLE OF A CAST-OUT
  // At the home: die 1's cast-out command and data tag reach this die, and link 0 goes down
  // before the data message. After link init die 1 sends the cast-out again, and the next data
  // message from die 1 is IM data for a read here, which must pair with its own tag. Then the
  // home's answer is lost with the link after an install, and the resent copy must be
  // recognised. At the sender: this die's cast-out to die 1 loses its link after the data
  // reached die 1, and again before the command left the wire.
  task automatic test_castout_link_down();
    line_t line;
    line_t other;
    int answer;
    bit done;
    int unsigned castouts;
    int unsigned sends;
    longint started;
    fab_clean_start();
    fab_short_fresp();
    g_die[0].u_bfm.to_fresp = 800;
    g_die[0].u_bfm.co_resend = 3;

    // home: command and tag in, data message lost with the link
    line = fab_line(0, 55, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    g_die[0].u_bfm.co_data_hold = 400;
    sends = g_die[0].u_bfm.n_co_sends;
    done = 0;
    answer = -1;
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    repeat (80) @(posedge clk);
    link0_bounce(40);
    `BL2_WAIT_FLAG(done, 4000, "die 1's cast-out sent before the loss")
    expect_equal("die 1 sends of the cast-out that lost its data", g_die[0].u_bfm.n_co_sends - sends, 2);
    if (!castout_answered(answer)) tb_fail("test", $sformatf("cast-out after the loss answered %0d", answer));
    other = fab_line(1, 55, 0, 2);
    die_owns(1, other, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    core_expect(3, CMD_FETCH_RO, other, ST_GRANT_RO);
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);

    // home: installed, answer lost with the link
    line = fab_line(2, 55, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    done = 0;
    answer = -1;
    sends = g_die[0].u_bfm.n_co_sends;
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    started = cycle;
    while (!(lnk_rx_r1_valid[0] && lnk_rx_r1_hdr[2:0] == bl2_rdie_pkg::T1_DATA) && cycle - started < 200) @(posedge clk);
    g_die[0].u_wire.set_cut(1'b0, 1'b1);
    repeat (40) @(posedge clk);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    g_die[0].u_wire.set_cut(1'b0, 1'b0);
    repeat (40) @(posedge clk);
    link0_bounce(0);
    `BL2_WAIT_FLAG(done, 4000, "die 1's cast-out whose answer was lost")
    expect_equal("die 1 sends of the cast-out whose answer was lost", g_die[0].u_bfm.n_co_sends - sends, 2);
    if (!castout_answered(answer)) tb_fail("test", $sformatf("cast-out resent after an install answered %0d", answer));
    core_expect(5, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(5, CMD_STORE, line, ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
    core_expect(6, CMD_FETCH_RO, line, ST_GRANT_RO);
    g_die[0].u_bfm.to_fresp = 4096;
    g_die[0].u_bfm.co_resend = 0;

    // sender: the data reached die 1, its answer is lost with the link
    begin
      line_t miss;
      core_op_t op;
      int ticket;
      line = fab_line(0, 57, 0, 1);
      prepare_castout(0, 57, line, miss);
      g_die[0].u_bfm.co_answer_delay = 300;
      castouts = g_die[0].u_bfm.n_castouts_in;
      ticket = core_post(9, CMD_FETCH_RO, miss);
      started = cycle;
      while (g_die[0].u_bfm.n_castouts_in == castouts && cycle - started < 2000) @(posedge clk);
      if (g_die[0].u_bfm.n_castouts_in == castouts) tb_fail("test", "no cast-out reached die 1");
      core_wait(9, ticket, op);
      expect_equal("status of the miss that pushed the line out", op.status, ST_GRANT_RO);
      link0_bounce(40);
      g_die[0].u_bfm.co_answer_delay = 2;
      repeat (2 * TO_FRESP_TEST) @(posedge clk);
      expect_equal("cast-outs of the line that reached die 1, before the loss and sent again",
                   g_die[0].u_bfm.n_castouts_in - castouts, 2);
      core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);

      // sender: the command leaves and its data is lost in the wire
      line = fab_line(1, 57, 0, 1);
      prepare_castout(1, 57, line, miss);
      castouts = g_die[0].u_bfm.n_castouts_in;
      ticket = core_post(9, CMD_FETCH_RO, miss);
      started = cycle;
      while (!(lnk_tx_r1_valid[0] && lnk_tx_r1_hdr[2:0] == bl2_rdie_pkg::T1_CO) && cycle - started < 2000) @(posedge clk);
      if (cycle - started >= 2000) tb_fail("test", "this die sent no cast-out on link 0");
      g_die[0].u_wire.set_cut(1'b0, 1'b1);
      u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
      repeat (40) @(posedge clk);
      g_die[0].u_wire.set_cut(1'b0, 1'b0);
      core_wait(9, ticket, op);
      expect_equal("status of the second miss that pushed a line out", op.status, ST_GRANT_RO);
      link0_bounce(0);
      started = cycle;
      while (g_die[0].u_bfm.n_castouts_in == castouts && cycle - started < 3 * TO_FRESP_TEST) @(posedge clk);
      expect_equal("cast-outs of the line that reached die 1 after the loss", g_die[0].u_bfm.n_castouts_in - castouts, 1);
      core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    fabric_report();
  endtask

  // LINK DOWN UNDER A SNOOP TRACKER
  // Die 1 reads a line that a core here has changed and never sends its combined response.
  // Link 0 goes down while this die's snoop tracker waits for the combined response, and
  // again while it is querying. Each time the tracker gives up as after IM data: the copy is
  // invalidated, a poisoned copy is written to memory, and the event is logged. A Miss answered
  // as home is released with the line unchanged.
  task automatic snoop_down_round(string what, line_t line, bit after_query, bit changed);
    int result;
    int unsigned queries;
    longint started;
    if (changed) begin
      core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(3, CMD_STORE, line, ST_DONE, 1'b0, 32'h0f0f_f0f0, {8{$urandom}});
    end
    clear_events();
    queries = g_die[0].u_bfm.n_queries;
    g_die[0].u_bfm.cresp_hold = -1;
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    g_die[0].u_bfm.cresp_hold = 0;
    expect_equal($sformatf("%s: answer of this die", what), result,
                 changed ? bl2_rdie_pkg::R_IM_HIT_XI : bl2_rdie_pkg::R_MISS);
    started = cycle;
    if (after_query) begin
      while (g_die[0].u_bfm.n_queries == queries && cycle - started < TO_SNP_RESET) @(posedge clk);
      if (g_die[0].u_bfm.n_queries == queries) tb_fail("test", $sformatf("%s: no query reached die 1", what));
    end else repeat (20) @(posedge clk);
    link0_bounce(40);
    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET + 1000);
    expect_reg($sformatf("UNIT_CNT[fsnp] %s", what), unit_cnt_addr(BL2_UNIT_FSNP), 32'd1);
    if (changed) begin
      started = cycle;
      while (!(u_mem.poisoned.exists(line) && u_mem.poisoned[line]) && cycle - started < 2000) @(posedge clk);
      expect_equal($sformatf("%s: memory copy marked poisoned", what), u_mem.poisoned.exists(line) && u_mem.poisoned[line], 1);
      expect_hold(3, line, HOLD_NONE);
      bl2_ref_model::mark_poison(line);
      core_expect(5, CMD_FETCH_RO, line, ST_POISON);
    end else core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
  endtask

  task automatic test_snoop_link_down();
    fabric_start(3'b111);
    snoop_down_round("link down while waiting for the combined response", fab_line(0, 56, 0, 0), 1'b0, 1'b1);
    snoop_down_round("link down while querying", fab_line(1, 56, 0, 0), 1'b1, 1'b1);
    snoop_down_round("link down after a Miss as home", fab_line(2, 56, 0, 0), 1'b0, 1'b0);
    fabric_report();
  endtask

  // SPECULATIVE HOME READ MEETING A CAST-OUT
  // A line homed here is held changed by die 1, which casts it out while a read of the line
  // is under way, and answers that read Miss. The cast-out reaches this die between the home's
  // memory read and the combine, at several offsets. The read here is a core fill (requester is
  // the home) or die 2's request (snooper is the home, and die 2 does not ask die 1). The reader
  // must get die 1's data, never the older memory data. Die 1 reads the line no more once
  // its cast-out is sent, so its hold ends there for the ownership checks.
  task automatic test_home_read_castout();
    int offsets[12] = '{-24, -16, -8, 0, 6, 12, -56, -48, -40, -32, -24, -12};
    fab_clean_start();
    g_die[1].u_bfm.siblings = 4'b1000;
    for (int round = 0; round < 12; round++) begin
      bit remote = round >= 6;
      int offset = offsets[round];
      line_t line = fab_line(round % 4, 58 + round / 4, 0, 0);
      int answer = -1;
      bit done = 0;
      int result;
      core_op_t op;
      longint window_open;
      longint window_close;
      longint arrived;
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      `BL2_VDIE(1, force_answer(line, bl2_rdie_pkg::R_MISS))
      wait_all_idle();
      fork
        begin
          if (offset < 0) repeat (-offset) @(posedge clk);
          die_castout(1, line, answer);
          done = 1;
        end
        begin
          repeat (2) @(posedge clk);
          bl2_ref_model::remote_hold(1, line, HOLD_NONE);
        end
      join_none
      if (offset > 0) repeat (offset) @(posedge clk);

      // The window opens with the memory read here, or with die 2's broadcast at the home, and
      // closes with the core's first beat, or with die 2's combined response at the home.
      window_open = -1;
      window_close = -1;
      arrived = -1;
      fork
        begin
          longint started = cycle;
          while (cycle - started < 600) begin
            @(posedge clk);
            if (lnk_rx_r1_valid[0] && lnk_rx_r1_hdr[2:0] == bl2_rdie_pkg::T1_CO && arrived < 0) arrived = cycle;
            if (!remote && m_axi_arvalid && m_axi_arready && m_axi_araddr[47:6] == line && window_open < 0)
              window_open = cycle;
            if (remote && lnk_rx_r1_valid[1] && lnk_rx_r1_hdr[47 +: 3] == bl2_rdie_pkg::T1_BCAST && window_open < 0)
              window_open = cycle;
            if (remote && lnk_rx_r2_valid[1] && lnk_rx_r2_hdr[47 +: 3] == bl2_rdie_pkg::T2_CRESP && window_close < 0)
              window_close = cycle;
          end
        end
      join_none
      if (remote) begin
        die_request(2, bl2_rdie_pkg::FC_READ_RO, line, result);
        if (bl2_rdie_pkg::is_reject(result)) tb_fail("test", $sformatf("round %0d: die 2's read never completed", round));
        // die 2's copy is clean, and it drops it silently so that this die may read the line
        `BL2_VDIE(2, preload_state(line, bl2_rdie_pkg::S_INV, 1'b0))
      end else begin
        core_wait(round % 8, core_post(round % 8, CMD_FETCH_RO, line), op);
        expect_equal($sformatf("round %0d: status of the read", round), op.status, ST_GRANT_RO);
        window_close = op.t_first;
      end
      `BL2_WAIT_FLAG(done, 3 * TO_FRESP_RESET, $sformatf("round %0d: die 1's cast-out", round))
      $display("tb: round %0d, %s read: window from cycle %0d to %0d, cast-out command in cycle %0d", round,
               remote ? "die 2's" : "a core's", window_open, window_close, arrived);
      if (window_open < 0 || window_close < 0 || arrived <= window_open || arrived >= window_close)
        tb_fail("test", $sformatf("round %0d: the cast-out reached this die in cycle %0d, outside the race window %0d to %0d",
                                  round, arrived, window_open, window_close));
      if (!castout_answered(answer)) tb_fail("test", $sformatf("round %0d: cast-out answered %0d", round, answer));
      `BL2_VDIE(1, force_answer(line, -1))
      core_expect(8 + round % 8, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    g_die[1].u_bfm.siblings = 4'b1010;
    fabric_report();
  endtask

  // CAST-OUT AFTER THE COMBINE, BEFORE THE HOME'S DATA
  // As home_read_castout, but the cast-out reaches this die after the combine has named memory
  // and before the reader has the line. For a core here the combine follows the last partial
  // response, and every die answers Miss, so no combined response goes out. The window then
  // runs from the last partial response to the core's first beat. For die 2 it runs from die
  // 2's combined response at the home to the data tag that the home sends it.
  task automatic test_home_read_castout_late();
    int delays[8] = '{58, 66, 75, 85, 70, 85, 110, 135};
    fab_clean_start();
    g_die[1].u_bfm.siblings = 4'b1000;
    for (int round = 0; round < 8; round++) begin
      bit remote = round >= 4;
      line_t line = fab_line(round % 4, 61 + round / 4, 0, 0);
      int answer = -1;
      bit done = 0;
      int result;
      int ticket;
      core_op_t op;
      longint window_open = -1;
      longint window_close = -1;
      longint arrived = -1;
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      `BL2_VDIE(1, force_answer(line, bl2_rdie_pkg::R_MISS))
      wait_all_idle();
      fork
        begin
          repeat (delays[round]) @(posedge clk);
          die_castout(1, line, answer);
          done = 1;
        end
        begin
          repeat (delays[round] + 2) @(posedge clk);
          bl2_ref_model::remote_hold(1, line, HOLD_NONE);
        end
        begin
          longint started = cycle;
          while (cycle - started < 800) begin
            @(posedge clk);
            if (lnk_rx_r1_valid[0] && lnk_rx_r1_hdr[2:0] == bl2_rdie_pkg::T1_CO && arrived < 0) arrived = cycle;
            for (int l = 0; l < LINKS; l++)
              if (!remote && lnk_rx_r2_valid[l] && lnk_rx_r2_hdr[l*47 +: 3] == bl2_rdie_pkg::T2_PRESP && window_close < 0)
                window_open = cycle;
            if (remote && lnk_rx_r2_valid[1] && lnk_rx_r2_hdr[47 +: 3] == bl2_rdie_pkg::T2_CRESP && window_open < 0)
              window_open = cycle;
            if (remote && lnk_tx_r2_valid[1] && lnk_tx_r2_hdr[47 +: 3] == bl2_rdie_pkg::T2_DTAG && window_close < 0)
              window_close = cycle;
          end
        end
      join_none
      if (remote) begin
        die_request(2, bl2_rdie_pkg::FC_READ_RO, line, result);
        if (bl2_rdie_pkg::is_reject(result)) tb_fail("test", $sformatf("round %0d: die 2's read never completed", round));
        `BL2_VDIE(2, preload_state(line, bl2_rdie_pkg::S_INV, 1'b0))
      end else begin
        ticket = core_post(round % 8, CMD_FETCH_RO, line);
        core_wait(round % 8, ticket, op);
        expect_equal($sformatf("round %0d: status of the read", round), op.status, ST_GRANT_RO);
        window_close = op.t_first;
      end
      `BL2_WAIT_FLAG(done, 3 * TO_FRESP_RESET, $sformatf("round %0d: die 1's cast-out", round))
      $display("tb: round %0d, %s read: window from cycle %0d to %0d, cast-out command in cycle %0d", round,
               remote ? "die 2's" : "a core's", window_open, window_close, arrived);
      if (window_open < 0 || window_close < 0 || arrived <= window_open || arrived >= window_close)
        tb_fail("test", $sformatf("round %0d: the cast-out reached this die in cycle %0d, outside the window %0d to %0d",
                                  round, arrived, window_open, window_close));
      if (!castout_answered(answer)) tb_fail("test", $sformatf("round %0d: cast-out answered %0d", round, answer));
      `BL2_VDIE(1, force_answer(line, -1))
      core_expect(8 + round % 8, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    g_die[1].u_bfm.siblings = 4'b1010;
    fabric_report();
  endtask

  // COMBINED RESPONSE AHEAD OF THE XI OF AN RO HIT AT THE HOME
  // This die is the home and holds the line MC_RO for a core beside die 2, so no die is the
  // intervention master. Die 1 asks for the line exclusive while the core does not take its XI,
  // and die 1's combined response, which names this die's memory, arrives before the XI is
  // taken. The home must still read memory and send die 1 the line. Two rounds hold the XI
  // until the combined response is in, and two only slow the XI's acknowledgment.
  task automatic test_snoop_ro_home_read();
    fabric_start(3'b111);
    for (int round = 0; round < 4; round++) begin
      line_t line = fab_line(round, 44, 0, 0);
      bit held = round < 2;
      int result;
      longint combined = -1;
      longint taken = -1;
      `BL2_VDIE(2, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b0))
      core_expect(round, CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_hold(round, line, HOLD_RO);
      if (held) `BL2_CORE(round, hold_xi = 1)
      else `BL2_CORE(round, set_knobs(100, 100, 150 + 40 * round, 0, 100))
      fork
        begin
          longint started = cycle;
          while (cycle - started < 2000 && (taken < 0 || combined < 0)) begin
            @(posedge clk);
            if (lnk_rx_r2_valid[0] && lnk_rx_r2_hdr[2:0] == bl2_rdie_pkg::T2_CRESP && combined < 0) combined = cycle;
            if (held && combined >= 0 && cycle - combined == 20 + 30 * round) `BL2_CORE(round, hold_xi = 0)
            if (core_xi_valid[round] && core_xi_ready[round] && taken < 0) taken = cycle;
          end
        end
      join_none
      die_request(1, bl2_rdie_pkg::FC_READ_EX, line, result);
      $display("tb: round %0d: combined response here in cycle %0d, XI taken in cycle %0d, request done in cycle %0d",
               round, combined, taken, cycle);
      expect_equal($sformatf("round %0d: combined response", round), result, bl2_rdie_pkg::R_RO_HIT_XI);
      if (held && (combined < 0 || taken <= combined))
        tb_fail("test", $sformatf("round %0d: the combined response did not reach this die ahead of the XI", round));
      expect_hold(round, line, HOLD_NONE);
      expect_die_state(1, line, bl2_rdie_pkg::S_IM_CX);
      `BL2_CORE(round, hold_xi = 0)
      `BL2_CORE(round, set_knobs(100, 100, 1, 0, 100))
      core_expect(8 + round, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    fabric_report();
  endtask

  // FILL PATH: CHANGED VICTIMS WITH STORES IN FLIGHT
  // Cores 0 to 7 hold every way of a set changed, with slow XI acknowledgments. Cores 8 to 15
  // miss into the set while each owner sends more stores to its lines. Every line is read back.
  // A store still queued in its core when the XI for its line arrives is withdrawn by the core,
  // as the core contract allows, so the round only needs some stores to have been performed.
  task automatic test_fill_victim_stores();
    int ids[$];
    int owners[$];
    core_op_t op;
    for (int round = 0; round < 2; round++) begin
      int performed = 0;
      int withdrawn = 0;
      int slice = round;
      int set = 20 + round;
      for (int w = 0; w < WAYS; w++) begin
        line_t line = make_line(slice, set, 300 + w);
        core_expect(w % 8, CMD_FETCH_EX, line, ST_GRANT_EX);
        core_expect(w % 8, CMD_STORE, line, ST_DONE, 1'b0, 32'h0000_00ff << (w % 4) * 8, {8{$urandom}});
      end
      for (int c = 0; c < 8; c++) core_knobs(c, 100, 100, 60 + 20 * round, 30);
      for (int i = 0; i < WAYS; i++) begin
        ids.push_back(core_post(8 + i % 8, CMD_FETCH_EX, make_line(slice, set, 400 + i)));
        owners.push_back(8 + i % 8);
        for (int k = 0; k < 2; k++) begin
          ids.push_back(core_post(i % 8, CMD_STORE, make_line(slice, set, 300 + i), 1'(k), 32'hff << (8 * k + 4 * round),
                                  {8{$urandom}}));
          owners.push_back(i % 8);
        end
      end
      foreach (ids[i]) begin
        while (!ticket_result.exists(ids[i])) @(posedge clk);
        op = ticket_result[ids[i]];
        ticket_result.delete(ids[i]);
        if (op.aborted && op.cmd == CMD_STORE) withdrawn++;
        else if (op.aborted) tb_fail("tb", $sformatf("core %0d %s aborted", owners[i], cmd_name(op.cmd)));
        else if (op.cmd == CMD_STORE) performed++;
      end
      $display("tb: round %0d: %0d stores performed, %0d withdrawn at an XI", round, performed, withdrawn);
      if (performed == 0) tb_fail("test", $sformatf("round %0d: every store was withdrawn", round));
      ids.delete();
      owners.delete();
      wait_all_idle();
      all_knobs(100, 100, 1);
      for (int w = 0; w < WAYS; w++) begin
        core_expect(12, CMD_FETCH_RO, make_line(slice, set, 300 + w), ST_GRANT_RO);
        core_expect(12, CMD_UNTOUCH, make_line(slice, set, 300 + w), ST_DONE);
        core_expect(13, CMD_FETCH_RO, make_line(slice, set, 400 + w), ST_GRANT_RO);
        core_expect(13, CMD_UNTOUCH, make_line(slice, set, 400 + w), ST_DONE);
      end
    end
  endtask

  // FILL PATH: A NEW OWNER STORES AT ONCE
  // Core 1 holds every way of a set changed and acknowledges XIs slowly. Core 5 fetches a new
  // line of the set exclusive and stores to it as soon as it is granted, while the victim's
  // acknowledgment is still out. The new line, the victim and, after both leave, memory must
  // hold every store. In rounds 4 and 5 core 1 has given the changed lines up, so the lookup
  // writes the new entry and the data reaches core 5 ahead of its bank write. The plusarg
  // round_step=4 runs rounds 0 and 4 alone, one of each kind.
  task automatic test_fill_owner_store();
    int round_step = 1;
    void'($value$plusargs("round_step=%d", round_step));
    if (round_step < 1) tb_fail("test", $sformatf("round_step=%0d runs no round", round_step));
    for (int round = 0; round < 6; round += (round_step < 1) ? 6 : round_step) begin
      int slice = round % SLICES;
      int set = 24 + round;
      line_t fresh = make_line(slice, set, 500 + round);
      core_op_t op;
      int store_id;
      for (int w = 0; w < WAYS; w++) begin
        line_t line = make_line(slice, set, 300 + w);
        core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
        core_expect(1, CMD_STORE, line, ST_DONE, 1'(w % 2), 32'hffff_ffff, {8{$urandom}});
        if (round >= 4) core_expect(1, CMD_UNTOUCH, line, ST_DONE);
      end
      core_knobs(1, 100, 100, 100 + 60 * (round % 4), 0);
      core_wait(5, core_post(5, CMD_FETCH_EX, fresh), op);
      expect_equal($sformatf("round %0d: status of the new line", round), op.status, ST_GRANT_EX);
      store_id = core_post(5, CMD_STORE, fresh, 1'(round % 2), 32'h00ff_ff00, {8{$urandom}});
      void'(core_post(5, CMD_STORE, fresh, 1'(1 - round % 2), 32'hff00_00ff, {8{$urandom}}));
      core_wait(5, store_id, op);
      wait_all_idle();
      core_knobs(1, 100, 100, 1, 0);
      core_expect(9, CMD_FETCH_RO, fresh, ST_GRANT_RO);
      for (int w = 0; w < WAYS; w++) begin
        core_expect(10, CMD_FETCH_RO, make_line(slice, set, 300 + w), ST_GRANT_RO);
        core_expect(10, CMD_UNTOUCH, make_line(slice, set, 300 + w), ST_DONE);
      end
      core_expect(5, CMD_UNTOUCH, fresh, ST_DONE);
      core_expect(9, CMD_UNTOUCH, fresh, ST_DONE);
      for (int i = 0; i < 2 * WAYS; i++) core_expect(11 + i % 4, CMD_FETCH_RO, make_line(slice, set, 600 + i), ST_GRANT_RO);
      core_expect(9, CMD_FETCH_RO, fresh, ST_GRANT_RO);
    end
  endtask

  // FILL PATH: TRACKER REUSE AFTER AN INTERVENTION OF A LINE HOMED HERE
  // Die 1 sources a line homed here while this die's own memory read of it, started with the
  // broadcast, is held back. Four local misses of the same slice follow at once, while the
  // requester still waits for die 1's final response, and four more 100 cycles later, once that
  // response is in and only the held read keeps the tracker. The lowest free tracker is taken
  // first, so the later misses would take the intervention's tracker if it were released, and
  // their memory reads would return before the held one.
  task automatic test_fill_home_reuse();
    fab_clean_start();
    for (int round = 0; round < 4; round++) begin
      line_t line = fab_line(round, 62, round, 0);
      int ids[8];
      int reads;
      core_op_t op;
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      u_mem.set_read_delay(line, 300 + 100 * round);
      wait_all_idle();
      reads = 0;
      fork
        begin
          longint started = cycle;
          while (cycle - started < 300) begin
            @(posedge clk);
            if (m_axi_arvalid && m_axi_arready && m_axi_araddr[47:6] == line) reads++;
          end
        end
      join_none
      core_wait(0, core_post(0, CMD_FETCH_RO, line), op);
      expect_equal($sformatf("round %0d: status of the intervention", round), op.status, ST_GRANT_RO);
      for (int i = 0; i < 8; i++) begin
        if (i == 4) repeat (100) @(posedge clk);
        ids[i] = core_post(1 + i, CMD_FETCH_RO, fab_line(round, 63 - i % 2, 10 + 8 * round + i, 0));
      end
      for (int i = 0; i < 8; i++) core_wait(1 + i, ids[i], op);
      wait_all_idle();
      repeat (500) @(posedge clk);
      expect_equal($sformatf("round %0d: memory reads of the intervention line started with its broadcast", round), reads, 1);
      for (int i = 0; i < 8; i++) begin
        core_expect(12, CMD_FETCH_RO, fab_line(round, 63 - i % 2, 10 + 8 * round + i, 0), ST_GRANT_RO);
        core_expect(12, CMD_UNTOUCH, fab_line(round, 63 - i % 2, 10 + 8 * round + i, 0), ST_DONE);
      end
      core_expect(13, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    fabric_report();
  endtask

  // FILL PATH: MANY INTERVENTIONS TOWARD ONE DIE
  // Forty lines held changed by die 1 are fetched back to back on one slice, more than the
  // 24 snoop credits toward die 1, twice over. Between the two runs one combined response to
  // die 1 is dropped by the wire and one final response of die 1 is withheld.
  task automatic test_fill_interventions();
    int ids[40];
    core_op_t op;
    fab_clean_start();
    for (int run = 0; run < 2; run++) begin
      for (int i = 0; i < 40; i++) die_owns(1, fab_line(0, i, 1 + run, 2), bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      wait_all_idle();
      for (int i = 0; i < 40; i++) ids[i] = core_post(i % CORES, i % 3 == 0 ? CMD_FETCH_EX : CMD_FETCH_RO,
                                                     fab_line(0, i, 1 + run, 2));
      for (int i = 0; i < 40; i++) core_wait(i % CORES, ids[i], op);
      wait_all_idle();
      repeat (200) @(posedge clk);
      `BL2_VDIE(1, check_credits())
      if (run == 0) begin
        line_t line = fab_line(0, 50, 9, 2);
        bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
        int unsigned faults = g_die[0].u_wire.injected(1'b0, 2);
        int unsigned repeats = g_die[0].u_bfm.n_cresp_after_final;
        die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
        g_die[0].u_wire.inject_drop(1'b0, 2, int'(bl2_rdie_pkg::T2_CRESP));
        core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
        wait_all_idle();
        expect_equal("combined responses to die 1 dropped by the wire", g_die[0].u_wire.injected(1'b0, 2) - faults, 1);
        line = fab_line(0, 51, 9, 2);
        die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
        how.no_fresp = 1;
        die_misbehave(1, how);
        core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
        wait_all_idle();
        repeat (2 * TO_FRESP_RESET) @(posedge clk);
        if (g_die[0].u_bfm.n_cresp_after_final == repeats)
          tb_fail("test", "no combined response was sent again to die 1 after its final response was withheld");
      end
    end
    for (int i = 0; i < 40; i++) core_expect(15, CMD_FETCH_RO, fab_line(0, i, 2, 2), ST_GRANT_RO);
    fabric_report();
  endtask

  // FILL PATH: SCRUB DURING A MISS STREAM
  // SCRUB at 1 offers a scrub pass every cycle while every core streams misses that evict
  // changed and clean lines. Nothing may be logged and every line reads back.
  function automatic line_t scrub_changed_line(int c, int i);
    return make_line(c % SLICES, i % 4, 700 + 2 * (c / SLICES) + i / 4);
  endfunction

  task automatic wait_tickets(ref int ids[$], ref int owners[$]);
    core_op_t op;
    foreach (ids[i]) core_wait(owners[i], ids[i], op);
    ids.delete();
    owners.delete();
  endtask

  task automatic test_fill_scrub_stream();
    int ids[$];
    int owners[$];
    clear_events();
    u_apb.write(BL2_REG_SCRUB, 32'd1);

    // eight changed lines per core in four sets of each slice
    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < 8; i++) begin
        ids.push_back(core_post(c, CMD_FETCH_EX, scrub_changed_line(c, i)));
        owners.push_back(c);
      end
    wait_tickets(ids, owners);
    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < 8; i++) begin
        ids.push_back(core_post(c, CMD_STORE, scrub_changed_line(c, i), 1'(i % 2), 32'hf0f0_0f0f, {8{$urandom}}));
        owners.push_back(c);
        ids.push_back(core_post(c, CMD_UNTOUCH, scrub_changed_line(c, i)));
        owners.push_back(c);
      end
    wait_tickets(ids, owners);

    // 24 misses per core into the same sets push the changed lines out
    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < 24; i++) begin
        ids.push_back(core_post(c, CMD_FETCH_RO, make_line(c % SLICES, i % 4, 800 + 8 * (c / SLICES) + i / 4)));
        owners.push_back(c);
      end
    wait_tickets(ids, owners);
    wait_all_idle();

    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < 8; i++) begin
        core_expect((c + 1) % CORES, CMD_FETCH_RO, scrub_changed_line(c, i), ST_GRANT_RO);
        core_expect((c + 1) % CORES, CMD_UNTOUCH, scrub_changed_line(c, i), ST_DONE);
      end
    expect_counters("after a miss stream with SCRUB 1", 0, 0, 0, 0);
    expect_reg("LOG_STATUS after a miss stream with SCRUB 1", BL2_REG_LOG_STATUS, 32'h0);
    u_apb.write(BL2_REG_SCRUB, BL2_SCRUB_RESET);
  endtask

  `BL2_TEST("log_same_cycle", test_log_same_cycle())
  `BL2_TEST("partition_dma", test_partition_dma())
  `BL2_TEST("castout_resend_store", test_castout_resend_store())
  `BL2_TEST("castout_link_down", test_castout_link_down())
  `BL2_TEST("snoop_link_down", test_snoop_link_down())
  `BL2_TEST("home_read_castout", test_home_read_castout())
  `BL2_TEST("home_read_castout_late", test_home_read_castout_late())
  `BL2_TEST("snoop_ro_home_read", test_snoop_ro_home_read())
  `BL2_TEST("fill_victim_stores", test_fill_victim_stores())
  `BL2_TEST("fill_owner_store", test_fill_owner_store())
  `BL2_TEST("fill_home_reuse", test_fill_home_reuse())
  `BL2_TEST("fill_interventions", test_fill_interventions())
  `BL2_TEST("fill_scrub_stream", test_fill_scrub_stream())

`undef BL2_VDIE
`undef BL2_WAIT_FLAG
`endif
