  // SHARED CHECKS
  // INT_STATUS and both interrupt pins under each of the four INT_ENABLE values. The pins
  // follow the status bits that are set, each gated by its own enable.
  task automatic expect_irq_masks(string when, bit error, bit fatal);
    for (int enable = 0; enable < 4; enable++) begin
      u_apb.write(BL2_REG_INT_ENABLE, 32'(enable));
      expect_irq($sformatf("%s, INT_ENABLE %0d", when, enable), error && enable[BL2_INT_ERROR_BIT],
                 fatal && enable[BL2_INT_FATAL_BIT]);
    end
    expect_reg($sformatf("INT_STATUS %s", when), BL2_REG_INT_STATUS,
               (32'(error) << BL2_INT_ERROR_BIT) | (32'(fatal) << BL2_INT_FATAL_BIT));
  endtask

  task automatic expect_counters(string when, int errors, int fatals, int overflows, longint corrected);
    expect_reg($sformatf("ERR_CNT %s", when), BL2_REG_ERR_CNT, 32'(errors));
    expect_reg($sformatf("FATAL_CNT %s", when), BL2_REG_FATAL_CNT, 32'(fatals));
    expect_reg($sformatf("LOG_OVF_CNT %s", when), BL2_REG_LOG_OVF_CNT, 32'(overflows));
    expect_reg($sformatf("CE_CNT %s", when), BL2_REG_CE_CNT, 32'(corrected));
  endtask

  // POISON LIST OVERFLOW
  // Nine sets are filled with sixteen changed lines each, every one of them armed to have
  // its memory writes refused for good, and one more miss in each set casts a line out.
  // Each cast-out is refused twice: the first refusal logs home code 5, the second enters
  // the line in the poison list with home code 8, and the ninth finds the list of eight full
  // and logs the fatal home code 9.
  localparam int LIST_LINES = 8;

  task automatic test_poison_list_fatal();
    int sets = LIST_LINES + 1;
    line_t victims[$];
    int tickets[$];
    core_op_t result;
    logic [31:0] value;
    longint start;
    int counts[16] = '{default: 0};

    for (int s = 0; s < sets; s++)
      for (int t = 0; t < WAYS; t++) tickets.push_back(core_post(s, CMD_FETCH_EX, make_line(s % SLICES, 40 + s, t)));
    foreach (tickets[i]) core_wait(i / WAYS, tickets[i], result);
    tickets.delete();
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < WAYS; t++)
        tickets.push_back(core_post(s, CMD_STORE, make_line(s % SLICES, 40 + s, t), t[0], 32'hffff_0ff0, {8{$urandom}}));
    foreach (tickets[i]) core_wait(i / WAYS, tickets[i], result);
    tickets.delete();
    wait_all_idle();

    for (int s = 0; s < sets; s++)
      for (int t = 0; t < WAYS; t++) u_mem.set_write_error(make_line(s % SLICES, 40 + s, t), 2'b10, 1000);
    clear_events();
    u_apb.write(BL2_REG_INT_CLEAR, 32'h3);
    for (int s = 0; s < sets; s++) tickets.push_back(core_post(9 + s % 7, CMD_FETCH_RO, make_line(s % SLICES, 40 + s, WAYS)));
    foreach (tickets[i]) core_wait(9 + i % 7, tickets[i], result);

    // one victim per set, the other lines disarmed
    start = cycle;
    while (victims.size() < sets && cycle - start < 4000) begin
      victims.delete();
      for (int s = 0; s < sets; s++)
        for (int t = 0; t < WAYS; t++)
          if (u_mem.write_error_left[make_line(s % SLICES, 40 + s, t)] != 1000) victims.push_back(make_line(s % SLICES, 40 + s, t));
      @(posedge clk);
    end
    if (victims.size() != sets) begin
      tb_fail("test", $sformatf("%0d cast-outs reached memory, expected one from each of the %0d sets", victims.size(), sets));
      return;
    end
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < WAYS; t++) begin
        line_t line = make_line(s % SLICES, 40 + s, t);
        bit victim = 0;
        foreach (victims[i]) if (victims[i] == line) victim = 1;
        if (!victim) u_mem.write_error_left[line] = 0;
      end
    start = cycle;
    while (!u_mem.idle() && cycle - start < 4000) @(posedge clk);
    repeat (300) @(posedge clk);
    foreach (victims[i])
      expect_equal($sformatf("memory writes of %s refused", bl2_ref_model::lname(victims[i])),
                   1000 - u_mem.write_error_left[victims[i]], 2);

    // the first refusal stays in the log, and every later event overflows it
    u_apb.read(BL2_REG_LOG_STATUS, value);
    if (!value[BL2_LOG_VALID_BIT] || value[BL2_LOG_FATAL_BIT] || !value[BL2_LOG_OVERFLOW_BIT] ||
        value[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_HOME || value[BL2_LOG_CODE_LSB +: 8] != BL2_HOME_EVT_WR_RESP)
      tb_fail("test", $sformatf("LOG_STATUS after the refused cast-outs is 0x%08h, expected home code 5 with OVERFLOW", value));
    expect_reg("LOG_SYND after the refused cast-outs", BL2_REG_LOG_SYND, 32'h0000_0200, 32'h0000_FF00);
    u_apb.read(BL2_REG_LOG_ADDR_L, value);
    begin
      bit named = 0;
      foreach (victims[i]) if (value == 32'({victims[i], 6'b0})) named = 1;
      if (!named) tb_fail("test", $sformatf("LOG_ADDR_L 0x%08h names none of the refused lines", value));
    end
    counts[BL2_UNIT_HOME] = 2 * sets;
    expect_unit_counts("after the refused cast-outs", counts);
    expect_counters("after the refused cast-outs", 2 * sets, 1, 2 * sets - 1, 0);
    expect_irq_masks("after the poison list overflowed", 1'b1, 1'b1);

    // each interrupt is cleared alone
    u_apb.write(BL2_REG_INT_ENABLE, 32'h3);
    u_apb.write(BL2_REG_INT_CLEAR, 32'h1 << BL2_INT_FATAL_BIT);
    expect_reg("INT_STATUS after clearing FATAL", BL2_REG_INT_STATUS, 32'h1 << BL2_INT_ERROR_BIT);
    expect_irq("after clearing FATAL", 1'b1, 1'b0);
    u_apb.write(BL2_REG_INT_CLEAR, 32'h1 << BL2_INT_ERROR_BIT);
    expect_reg("INT_STATUS after clearing ERROR", BL2_REG_INT_STATUS, 32'h0);
    expect_irq("after clearing ERROR", 1'b0, 1'b0);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h0);
    foreach (victims[i]) u_mem.write_error_left[victims[i]] = 0;
  endtask

`ifndef BL2_TB_UP
  // UNPLANNED AND PLANNED LINK LOSS
  // A per-link reset of link 0 with its enable still set is an unplanned loss: the fatal
  // link-down event with cause 3, the partition state and the fatal interrupt. Clearing the
  // enable of link 2 afterwards is a planned removal, logged as the same code but not fatal.
  task automatic test_fatal_link_down();
    longint taken;
    logic [31:0] status;

    fabric_start(3'b111);
    clear_events();
    u_apb.write(BL2_REG_INT_CLEAR, 32'h3);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h0);

    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    repeat (100) @(posedge clk);
    expect_log("after the unplanned loss of link 0", BL2_UNIT_LINK, BL2_LINK_EVT_DOWN, 1'b0, 1);
    expect_log_addr("after the unplanned loss of link 0", 48'h0);
    // bit 4 (region) is not compared, since the table does not say which region a link-down names
    expect_reg("LOG_SYND after the unplanned loss of link 0", BL2_REG_LOG_SYND,
               {16'h0, BL2_LINK_DOWN_CTRL, 8'h04}, 32'hFFFF_FFEF);
    expect_counters("after the unplanned loss of link 0", 1, 1, 0, 0);
    expect_reg("UNIT_CNT[link] after the unplanned loss of link 0", unit_cnt_addr(BL2_UNIT_LINK), 32'd1);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after the unplanned loss", status[BL2_STATUS_PARTITION_BIT], 1);
    expect_irq_masks("after the unplanned loss of link 0", 1'b0, 1'b1);

    // INT_CLEAR of ERROR leaves FATAL standing
    u_apb.write(BL2_REG_INT_ENABLE, 32'h3);
    u_apb.write(BL2_REG_INT_CLEAR, 32'h1 << BL2_INT_ERROR_BIT);
    expect_irq("after INT_CLEAR of ERROR only", 1'b0, 1'b1);
    u_apb.write(BL2_REG_INT_CLEAR, 32'h1 << BL2_INT_FATAL_BIT);
    expect_reg("INT_STATUS after INT_CLEAR of FATAL", BL2_REG_INT_STATUS, 32'h0);
    expect_irq("after INT_CLEAR of FATAL", 1'b0, 1'b0);

    // back up, out of the partition state
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    wait_links_up(3'b111, taken);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after the clear and link init", status[BL2_STATUS_PARTITION_BIT], 0);
    expect_reg("FATAL_CNT after link 0 came back", BL2_REG_FATAL_CNT, 32'd1);
    expect_reg("ERR_CNT after link 0 came back", BL2_REG_ERR_CNT, 32'd1);

    // planned removal of die 3: the design's enable goes first, so that its end sees no loss
    u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h3);
    g_die[2].u_bfm.set_enable(0);
    repeat (100) @(posedge clk);
    expect_log("after the planned removal of link 2", BL2_UNIT_LINK, BL2_LINK_EVT_DOWN, 1'b0, 0);
    expect_reg("LOG_SYND after the planned removal of link 2", BL2_REG_LOG_SYND,
               {16'h0, BL2_LINK_DOWN_CTRL, 8'h0E}, 32'hFFFF_FFEF);
    expect_counters("after the planned removal of link 2", 2, 1, 0, 0);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after the planned removal", status[BL2_STATUS_PARTITION_BIT], 0);
    expect_irq_masks("after the planned removal of link 2", 1'b1, 1'b0);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h0);

    // the remaining dies still serve a miss
    core_expect(3, CMD_FETCH_RO, fab_line(1, 46, 0, 1), ST_GRANT_RO);
    expect_counters("at the end", 2, 1, 0, 0);
  endtask

  // CORRECTED LINK BEATS
  // One payload bit of a data flit from die 1 is flipped by the wire, twice. The link
  // corrects each and logs link code 1, which CE_CNT counts. A flip in region 2, which has
  // no ECC, is a bad message and not a corrected event.
  task automatic ce_link_round(string when, line_t line, int bit_index, int events, int overflows, longint corrected);
    int unsigned flips = g_die[0].u_wire.injected(1'b1, 1);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    g_die[0].u_wire.inject_flip(1'b1, 1, bit_index, int'(bl2_rdie_pkg::T1_DATA));
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    repeat (100) @(posedge clk);
    expect_equal($sformatf("%s: flips made by the wire", when), g_die[0].u_wire.injected(1'b1, 1) - flips, 1);
    expect_counters(when, events, 0, overflows, corrected);
    expect_reg($sformatf("UNIT_CNT[link] %s", when), unit_cnt_addr(BL2_UNIT_LINK), 32'(events));
  endtask

  task automatic test_ce_link();
    logic [31:0] value;
    fabric_start(3'b111);
    clear_events();
    ce_link_round("one corrected data bit", fab_line(2, 47, 0, 2), 47 + 64 + 5, 1, 0, 1);
    expect_log("after a corrected link beat", BL2_UNIT_LINK, BL2_LINK_EVT_CORRECTED, 1'b0);
    expect_log_addr("after a corrected link beat", 48'h0);
    // [15:8] is not compared, see the known issue of the message number
    expect_reg("LOG_SYND after a corrected link beat", BL2_REG_LOG_SYND, 32'h04, 32'hFFFF_00FF);
    expect_reg("INT_STATUS after a corrected link beat", BL2_REG_INT_STATUS, 32'h1 << BL2_INT_ERROR_BIT);
    ce_link_round("a second corrected data bit", fab_line(3, 47, 0, 2), 47 + 3 * 64 + 60, 2, 1, 2);

    // a corrected event counts on from a written CE_CNT and saturates
    u_apb.write(BL2_REG_CE_CNT, 32'hFFFF_FFFE);
    ce_link_round("a corrected bit below saturation", fab_line(0, 47, 1, 2), 47 + 2 * 64 + 17, 3, 2, 32'hFFFF_FFFF);
    ce_link_round("a corrected bit at saturation", fab_line(1, 47, 1, 2), 47 + 31, 4, 3, 32'hFFFF_FFFF);

    // region 2 has CRC only, so a flip there is no corrected event
    u_apb.write(BL2_REG_CE_CNT, 32'h0);
    u_apb.read(BL2_REG_ERR_CNT, value);
    g_die[0].u_wire.inject_flip(1'b1, 2, 47 + 9);
    core_expect(5, CMD_FETCH_RO, fab_line(2, 47, 1, 1), ST_GRANT_RO);
    repeat (100) @(posedge clk);
    expect_reg("CE_CNT after a region 2 flip", BL2_REG_CE_CNT, 32'h0);
    u_apb.read(unit_cnt_addr(BL2_UNIT_LINK), value);
    if (value < 5) tb_fail("test", $sformatf("UNIT_CNT[link] is %0d after a region 2 flip, expected the bad message logged", value));
    fabric_report();
  endtask
`endif

  // LOG SYNDROMES
  // The pipe, local fetch and XI events against the event and syndrome tables: a store from
  // a core that is not the owner, an XI time-out of one silent core and, in the UP build, a
  // request for a line homed on another die.
  localparam int SYND_TO_XI = 300;

  task automatic test_log_syndromes();
    line_t owned = make_line(1, 52, 1);
    line_t shared = make_line(2, 52, 2);
    line_t others[3] = '{make_line(2, 52, 3), make_line(2, 52, 4), make_line(2, 52, 5)};
    core_op_t result;
    longint start;
    int tickets[3];
    int miss_ticket;

    // pipe 0x12: address of the line, syndrome 0
    clear_events();
    core_expect(5, CMD_FETCH_EX, owned, ST_GRANT_EX);
    core_wait(4, core_post(4, CMD_STORE, owned, 1'b1, 32'hf0f0_0000, '1), result);
    expect_equal("status of a store from a core that is not the owner", result.status, ST_ERROR);
    expect_log("after a store from a core that is not the owner", BL2_UNIT_PIPE, BL2_PIPE_EVT_STORE_OWNER, 1'b0);
    expect_log_addr("after a store from a core that is not the owner", {owned, 6'b0});
    expect_reg("LOG_SYND after a store from a core that is not the owner", BL2_REG_LOG_SYND, 32'h0);

    // xi 1: the slot of the silent core's XI and the core, the line address. XI jobs of two
    // other lines of the slice are kept open by slow acknowledgments first, so that the
    // silent core's XI is not given the only free slot.
    clear_events();
    u_apb.write(BL2_REG_TO_XI, 32'(SYND_TO_XI));
    for (int c = 10; c < 13; c++) core_expect(c, CMD_FETCH_RO, shared, ST_GRANT_RO);
    for (int k = 0; k < 3; k++) core_expect(7 + k, CMD_FETCH_RO, others[k], ST_GRANT_RO);
    wait_all_idle();
    for (int k = 0; k < 3; k++) begin
      core_knobs(7 + k, 100, 100, 150);
      tickets[k] = core_post(14 + k % 2, CMD_FETCH_EX, others[k]);
    end
    start = cycle;
    while ((xi_taken_line[7] != others[0] || xi_taken_line[8] != others[1] || xi_taken_line[9] != others[2]) &&
           cycle - start < 100)
      @(posedge clk);
    if (xi_taken_line[7] != others[0] || xi_taken_line[8] != others[1] || xi_taken_line[9] != others[2])
      tb_fail("test", "cores 7 to 9 took no XI for the lines that cores 14 and 15 fetched exclusive");
    core_holds(11, 1'b0, 1'b0, 1'b1);
    u_mem.set_read_delay(make_line(2, 52, 9), 500);
    miss_ticket = core_post(6, CMD_FETCH_RO, make_line(2, 52, 9));
    repeat (20) @(posedge clk);
    start = cycle;
    core_wait(13, core_post(13, CMD_FETCH_EX, shared), result);
    expect_equal("exclusive fetch past a silent core", result.status, ST_GRANT_EX);
    for (int a = 7; a < 12; a++)
      for (int b = a + 1; b < 12; b++)
        if (a != 10 && b != 10 && xi_taken_id[a] == xi_taken_id[b])
          tb_fail("test", $sformatf("open XI jobs of slice 2 at cores %0d and %0d share XI id 0x%02h", a, b, xi_taken_id[a]));
    for (int k = 0; k < 3; k++) begin
      core_wait(14 + k % 2, tickets[k], result);
      expect_equal("exclusive fetch behind a slow acknowledgment", result.status, ST_GRANT_EX);
      core_knobs(7 + k, 100, 100, 1);
    end
    core_wait(6, miss_ticket, result);
    expect_equal("slow miss beside the XI jobs", result.status, ST_GRANT_RO);

    // read-only copies let the grant go before the acknowledgments, so the time-out comes later
    while (cycle - start < SYND_TO_XI + 100) @(posedge clk);
    expect_log("after an XI time-out", BL2_UNIT_XI, BL2_XI_EVT_TIMEOUT, 1'b0);
    expect_log_addr("after an XI time-out", {shared, 6'b0});
    if (xi_taken_line[11] != shared)
      tb_fail("test", $sformatf("the last XI core 11 took was for %s", bl2_ref_model::lname(xi_taken_line[11])));
    $display("tb: XI time-out of core 11 on XI id 0x%02h, the slow jobs on 0x%02h, 0x%02h and 0x%02h", xi_taken_id[11],
             xi_taken_id[7], xi_taken_id[8], xi_taken_id[9]);
    expect_reg("LOG_SYND after an XI time-out", BL2_REG_LOG_SYND, {16'h0, 4'd11, 8'h0, xi_taken_id[11][3:0]});
    expect_reg("FENCE after an XI time-out", BL2_REG_FENCE, 32'h1 << 11);
    core_holds(11, 1'b0, 1'b0, 1'b0);
    wait_all_idle();
    u_apb.write(BL2_REG_FENCE, 32'h0);
    u_apb.write(BL2_REG_TO_XI, BL2_TO_XI_RESET);

`ifdef BL2_TB_UP
    // The UP build homes every line locally, so a HOME map naming die 1 for PA[15:14] of 1
    // changes nothing: the miss is served from memory and logs no local fetch event.
    begin
      line_t remote = make_line(3, 53, 1);
      int unsigned reads = u_mem.n_reads;
      clear_events();
      u_apb.write(BL2_REG_CTRL, 32'h0);
      u_apb.write(BL2_REG_HOME, {16'b0, 8'b00_00_01_00, 8'd14});
      u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
      core_expect(7, CMD_FETCH_RO, remote, ST_GRANT_RO);
      expect_equal("memory reads of a line the HOME map names die 1 for", u_mem.n_reads - reads, 1);
      expect_counters("after a miss the HOME map names die 1 for", 0, 0, 0, 0);
      u_apb.write(BL2_REG_CTRL, 32'h0);
      u_apb.write(BL2_REG_HOME, {16'b0, 8'h00, 8'd30});
      u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
    end
`endif
  endtask

  // PATROL SCRUB UNDER TRAFFIC
  // SCRUB of 1 offers a scrub pass every cycle, so scrub passes meet stores, fills, victims
  // and DMA writes on every set in use. Every read is checked by the model, and with no
  // error injected the scrub must log nothing. A second round runs with the scrub stopped.
  // DMA only writes its own lines, because DMA reads of lines that cores keep storing to
  // can fail under the meeting bound, which is not what these tests look at.
  line_t regs_dma_lines[$];

  task automatic regs_traffic(int set_base, int first_core, int ops);
    line_t pool[$];
    line_t dma_writes[$];
    line_t no_lines[$];
    random_pools(24, set_base, pool, dma_writes);
    all_knobs(100, 100, 1, 4);
    for (int c = first_core; c < CORES; c++) core_random(c, pool, ops, 0);
    foreach (dma_writes[i]) regs_dma_lines.push_back(dma_writes[i]);
    for (int p = 0; p < AXIS_PORTS; p++) begin
      line_t own_writes[$];
      foreach (dma_writes[i]) if (i % AXIS_PORTS == p) own_writes.push_back(dma_writes[i]);
      dma_random(p, no_lines, own_writes, ops / 2);
    end
  endtask

  // Core 7 on the MP build, and core 3 on the four cores of the layout build.
  task automatic regs_read_back();
    foreach (regs_dma_lines[i]) begin
      core_expect(7 % CORES, CMD_FETCH_RO, regs_dma_lines[i], ST_GRANT_RO);
      core_expect(7 % CORES, CMD_UNTOUCH, regs_dma_lines[i], ST_DONE);
    end
    regs_dma_lines.delete();
  endtask

  task automatic test_scrub();
    int scrub_values[2] = '{1, 0};
    clear_events();
    foreach (scrub_values[i]) begin
      u_apb.write(BL2_REG_SCRUB, 32'(scrub_values[i]));
      expect_reg("SCRUB", BL2_REG_SCRUB, 32'(scrub_values[i]));
      regs_traffic(20 + 4 * i, 8, 60);
      wait_all_idle();
      regs_read_back();
      expect_counters($sformatf("after traffic with SCRUB %0d", scrub_values[i]), 0, 0, 0, 0);
      expect_reg($sformatf("LOG_STATUS after traffic with SCRUB %0d", scrub_values[i]), BL2_REG_LOG_STATUS, 32'h0);
    end
    u_apb.write(BL2_REG_SCRUB, BL2_SCRUB_RESET);
  endtask

  // RESERVED-WAY WALK UNDER TRAFFIC
  // Core 2 holds sixteen lines of one set exclusive, half of them changed, while cores 8 to
  // 15 and DMA run traffic on other sets. Reserving fifteen ways must flush all but at most
  // one of the sixteen, with the changed data in memory, and leave one way for misses in
  // that set. Releasing the ways lets two lines of the set stay resident again.
  localparam int WALK_SLICE = 1;
  localparam int WALK_SET = 30;

  // Two lines of the walk set fetched in turn three times each, returning the memory reads
  task automatic walk_alternate(int first_tag, output int reads);
    int unsigned reads_before = u_mem.n_reads;
    for (int round = 0; round < 3; round++) begin
      core_expect(4, CMD_FETCH_RO, make_line(WALK_SLICE, WALK_SET, first_tag), ST_GRANT_RO);
      core_expect(5, CMD_FETCH_RO, make_line(WALK_SLICE, WALK_SET, first_tag + 1), ST_GRANT_RO);
    end
    reads = int'(u_mem.n_reads - reads_before);
  endtask

  task automatic test_rsv_walk();
    line_t lines[WAYS];
    int xi_before[WAYS];
    int tickets[WAYS];
    int kept = 0;
    int reads;
    int unsigned reads_before;
    core_op_t result;

    for (int t = 0; t < WAYS; t++) begin
      lines[t] = make_line(WALK_SLICE, WALK_SET, t);
      tickets[t] = core_post(2, CMD_FETCH_EX, lines[t]);
    end
    foreach (tickets[t]) core_wait(2, tickets[t], result);
    for (int t = 0; t < WAYS; t += 2)
      core_expect(2, CMD_STORE, lines[t], ST_DONE, t[1], 32'h00ff_ff00, {8{$urandom}});
    wait_all_idle();
    foreach (lines[t]) xi_before[t] = core_xi_count(2, lines[t]);
    clear_events();

    regs_traffic(40, 8, 60);
    repeat (200) @(posedge clk);
    rsv_ways_write("reserving ways 0 to 14 under traffic", 16'h7FFF, 1'b1);
    foreach (lines[t]) begin
      int xis = core_xi_count(2, lines[t]) - xi_before[t];
      if (xis == 0) begin
        kept++;
        expect_hold(2, lines[t], HOLD_EX);
      end else begin
        expect_equal($sformatf("XIs for %s", bl2_ref_model::lname(lines[t])), xis, 1);
        expect_hold(2, lines[t], HOLD_NONE);
      end
    end
    if (kept > 1) tb_fail("test", $sformatf("%0d lines of the set stayed at core 2 after 15 of 16 ways were reserved", kept));

    // flushed lines are in memory, and one usable way makes two lines in turn miss every time
    wait_all_idle();
    regs_read_back();
    while (!u_mem.idle()) @(posedge clk);
    foreach (lines[t])
      if (core_hold(2, lines[t]) == HOLD_NONE && u_mem.peek(lines[t]) != bl2_ref_model::value_of(lines[t]))
        tb_fail("test", $sformatf("memory does not hold the newest value of flushed %s", bl2_ref_model::lname(lines[t])));
    walk_alternate(WAYS, reads);
    expect_equal("memory reads for six fetches of two lines through one usable way", reads, 6);

    // every way back, under traffic again
    regs_traffic(44, 8, 60);
    repeat (200) @(posedge clk);
    rsv_ways_write("releasing every way under traffic", 16'h0000, 1'b1);
    wait_all_idle();
    regs_read_back();
    walk_alternate(WAYS + 2, reads);
    expect_equal("memory reads for six fetches of two lines after the ways were released", reads, 2);

    // The specification leaves the pseudo-LRU open, so sixteen new lines of the set are only
    // counted here, not checked.
    for (int t = 0; t < WAYS; t++) core_expect(6, CMD_FETCH_RO, make_line(WALK_SLICE, WALK_SET, 32 + t), ST_GRANT_RO);
    wait_all_idle();
    reads_before = u_mem.n_reads;
    for (int t = 0; t < WAYS; t++) core_expect(6, CMD_FETCH_RO, make_line(WALK_SLICE, WALK_SET, 32 + t), ST_GRANT_RO);
    $display("tb: %0d of sixteen new lines of the walk set read from memory again after the ways were released",
             u_mem.n_reads - reads_before);
    expect_counters("after the walks", 0, 0, 0, 0);
  endtask

  // DEL_CTRL AND THE DELETE STATUS
  // A delete that waits for an XI acknowledgment holds DEL_BUSY, refuses a second START and
  // keeps DEL_DONE low. DEL_DONE then stays high until the next START. A delete of an entry
  // that is already DEL ends at once. Set bits above the configured set count are ignored.
  // Deletes log no event.
  localparam int DELETE_QUICK = 60;

  function automatic logic [31:0] del_word(int slice, int set, int way, bit start);
    return (32'(start) << BL2_DEL_START_BIT) | (32'(slice) << BL2_DEL_SLICE_LSB) |
           (32'(set) << BL2_DEL_SET_LSB) | (32'(way) << BL2_DEL_WAY_LSB);
  endfunction

  // Starts a delete and polls STATUS until DEL_DONE or the limit. Returns the cycles taken,
  // or -1 when the delete did not finish.
  task automatic delete_poll(string when, logic [31:0] word, int limit, output int taken);
    logic [31:0] status;
    logic [31:0] rdata;
    logic slverr;
    longint start;
    u_apb.access(1'b1, BL2_REG_DEL_CTRL, word, rdata, slverr);
    start = cycle;
    taken = -1;
    if (slverr) begin
      tb_fail("test", $sformatf("%s: DEL_CTRL START 0x%08h answered PSLVERR", when, word));
      return;
    end
    do u_apb.read(BL2_REG_STATUS, status);
    while (!status[BL2_STATUS_DEL_DONE_BIT] && cycle - start < limit);
    if (status[BL2_STATUS_DEL_DONE_BIT]) begin
      taken = int'(cycle - start);
      if (status[BL2_STATUS_DEL_BUSY_BIT]) tb_fail("test", $sformatf("%s: DEL_BUSY and DEL_DONE both high", when));
    end else if (!status[BL2_STATUS_DEL_BUSY_BIT]) begin
      tb_fail("test", $sformatf("%s: neither DEL_BUSY nor DEL_DONE %0d cycles after START", when, cycle - start));
    end
  endtask

  task automatic test_delete_ctrl();
    line_t held = make_line(2, 24, 1);
    line_t aliased = make_line(3, 25, 1);
    int held_way = -1;
    int taken;
    logic [31:0] status;
    int xi_before;

    clear_events();

    // the core never acknowledges, so the delete of the way holding its line waits
    core_expect(6, CMD_FETCH_RO, held, ST_GRANT_RO);
    wait_all_idle();
    xi_before = core_xi_count(6, held);
    core_holds(6, 1'b0, 1'b0, 1'b1);
    for (int way = 0; way < WAYS && held_way < 0; way++) begin
      delete_poll($sformatf("way %0d of the held line's set", way), del_word(2, 24, way, 1'b1), 400, taken);
      if (taken < 0) held_way = way;
    end
    if (held_way < 0) begin
      tb_fail("test", "every delete of the held line's set finished while the core held back its acknowledgment");
      core_holds(6, 1'b0, 1'b0, 1'b0);
      return;
    end
    expect_equal("XIs to the core holding a line under delete", core_xi_count(6, held) - xi_before, 1);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.DEL_BUSY while the delete waits", status[BL2_STATUS_DEL_BUSY_BIT], 1);
    expect_equal("STATUS.DEL_DONE while the delete waits", status[BL2_STATUS_DEL_DONE_BIT], 0);
    expect_access("START while DEL_BUSY", 1'b1, BL2_REG_DEL_CTRL, del_word(0, 3, 3, 1'b1), 1'b1);
    expect_reg("DEL_CTRL after the refused START", BL2_REG_DEL_CTRL, del_word(2, 24, held_way, 1'b0), 32'h8003_FFFF);

    // the acknowledgment ends it, and DEL_DONE holds until the next START
    core_holds(6, 1'b0, 1'b0, 1'b0);
    repeat (200) @(posedge clk);
    for (int i = 0; i < 3; i++) begin
      u_apb.read(BL2_REG_STATUS, status);
      expect_equal("STATUS.DEL_DONE after the acknowledgment", status[BL2_STATUS_DEL_DONE_BIT], 1);
      expect_equal("STATUS.DEL_BUSY after the acknowledgment", status[BL2_STATUS_DEL_BUSY_BIT], 0);
      repeat (50) @(posedge clk);
    end
    expect_hold(6, held, HOLD_NONE);

    // an entry already deleted ends at once
    delete_poll("an entry already deleted", del_word(2, 24, held_way, 1'b1), DELETE_QUICK, taken);
    if (taken < 0) tb_fail("test", $sformatf("the delete of an entry already DEL took more than %0d cycles", DELETE_QUICK));

    // set bits above the configured set count are ignored
    core_expect(7, CMD_FETCH_RO, aliased, ST_GRANT_RO);
    wait_all_idle();
    xi_before = core_xi_count(7, aliased);
    for (int way = 0; way < WAYS && core_xi_count(7, aliased) == xi_before; way++) begin
      delete_poll($sformatf("way %0d named with set bits above SETS", way),
                  del_word(3, 25 + SETS * (1 + way % 3), way, 1'b1), 2000, taken);
      if (taken < 0) tb_fail("test", $sformatf("the delete of way %0d named with set bits above SETS did not finish", way));
      repeat (20) @(posedge clk);
    end
    expect_equal("XIs for a line whose set was named with set bits above SETS", core_xi_count(7, aliased) - xi_before, 1);
    expect_hold(7, aliased, HOLD_NONE);

    expect_counters("after the deletes", 0, 0, 0, 0);
    expect_reg("LOG_STATUS after the deletes", BL2_REG_LOG_STATUS, 32'h0);
  endtask

  // DELETE OF A POISONED CHANGED LINE
  // A fill poisoned by RUSER is made changed by a partial DMA write. Deleting the ways of
  // its set casts it out, and the memory write must carry WUSER with the merged bytes.
  task automatic test_delete_poison();
    line_t line = make_line(0, 26, 1);
    lmask_t strobes = 64'h0ff0_0000_00ff_f000;
    ldata_t written = random_line_data();
    burst_data_t data;
    burst_strb_t strb;
    logic [1:0] resp;
    int taken;
    int unsigned writes;

    u_mem.poisoned[line] = 1'b1;
    bl2_ref_model::mark_poison(line);
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    core_expect(2, CMD_FETCH_RO, line, ST_POISON);
    data[0] = written;
    strb[0] = strobes;
    io_wait(0, io_post_write(0, line, 1, data, strb, 8'd6), resp, data);
    expect_equal("BRESP of a partial write into a poisoned line", resp, 2);
    bl2_ref_model::dma_write_done(line, strobes, written);
    wait_all_idle();

    // memory's own flag is dropped, so only a write with WUSER marks the line again
    u_mem.poisoned[line] = 1'b0;
    writes = u_mem.n_writes;
    for (int way = 0; way < WAYS && !u_mem.mem.exists(line); way++) begin
      delete_poll($sformatf("way %0d of the poisoned line's set", way), del_word(0, 26, way, 1'b1), 2000, taken);
      if (taken < 0) tb_fail("test", $sformatf("the delete of way %0d of the poisoned line's set did not finish", way));
      wait_all_idle();
      repeat (100) @(posedge clk);
    end
    if (!u_mem.mem.exists(line)) begin
      tb_fail("test", "the changed poisoned line was not written to memory when its set was deleted");
      return;
    end
    g_dma[0].u_bfm.expect_error.delete(line);
    expect_equal("memory writes for the deleted set", u_mem.n_writes - writes, 1);
    if (!u_mem.poisoned[line]) tb_fail("test", "the cast-out of a deleted poisoned line was written without WUSER");
    if (merge_line(u_mem.peek(line), strobes, written) != u_mem.peek(line))
      tb_fail("test", "the cast-out of a deleted poisoned line lost the bytes of the partial DMA write");
  endtask

  // DELETE OF A MISS'S VICTIM
  // A miss into a fresh set waits 800 cycles for memory while the ways of the set are
  // deleted in turn. Every INV way ends at once, except the way the miss chose as its
  // victim: that delete waits until the miss has filled it and answered its core, and then
  // flushes the installed line from the core.
  task automatic test_delete_victim();
    line_t line = make_line(1, 27, 1);
    int victim = -1;
    int taken;
    int ticket;
    int xi_before = core_xi_count(3, line);
    int unsigned reads = u_mem.n_reads;
    logic [31:0] status;
    longint start;
    longint done_cycle;
    core_op_t result;

    clear_events();
    u_mem.set_read_delay(line, 800);
    ticket = core_post(3, CMD_FETCH_RO, line);
    repeat (60) @(posedge clk);
    // from way 15 down, so that the INV ways come before the victim of a fresh set
    for (int way = WAYS - 1; way >= 0 && victim < 0; way--) begin
      delete_poll($sformatf("way %0d of a set with a miss outstanding", way), del_word(1, 27, way, 1'b1), DELETE_QUICK,
                  taken);
      if (taken < 0) victim = way;
    end
    if (victim < 0) begin
      tb_fail("test", "every way of the set was deleted at once while a miss into it waited for memory");
      core_wait(3, ticket, result);
      return;
    end

    start = cycle;
    do u_apb.read(BL2_REG_STATUS, status);
    while (!status[BL2_STATUS_DEL_DONE_BIT] && cycle - start < 3000);
    done_cycle = cycle;
    core_wait(3, ticket, result);
    expect_equal("status of the miss whose victim way was deleted", result.status, ST_GRANT_RO);
    if (!status[BL2_STATUS_DEL_DONE_BIT]) tb_fail("test", $sformatf("the delete of victim way %0d never ended", victim));
    else if (done_cycle < result.t_done)
      tb_fail("test", $sformatf("the delete of victim way %0d ended at cycle %0d, before the miss answered its core at %0d",
                                victim, done_cycle, result.t_done));
    wait_all_idle();
    expect_equal("XIs for the line installed in the deleted way", core_xi_count(3, line) - xi_before, 1);
    expect_hold(3, line, HOLD_NONE);
    expect_equal("memory reads of the miss", u_mem.n_reads - reads, 1);
    expect_counters("after the delete of a miss's victim", 0, 0, 0, 0);
    $display("tb: the miss chose way %0d, whose delete ended %0d cycles after the miss answered", victim,
             done_cycle - result.t_done);
  endtask

  `BL2_TEST("delete_victim", test_delete_victim())
  `BL2_TEST("poison_list_fatal", test_poison_list_fatal())
  `BL2_TEST("log_syndromes", test_log_syndromes())
  `BL2_TEST("scrub", test_scrub())
  `BL2_TEST("rsv_walk", test_rsv_walk())
  `BL2_TEST("delete_ctrl", test_delete_ctrl())
  `BL2_TEST("delete_poison", test_delete_poison())
`ifndef BL2_TB_UP
  `BL2_TEST("fatal_link_down", test_fatal_link_down())
  `BL2_TEST("ce_link", test_ce_link())
`endif
