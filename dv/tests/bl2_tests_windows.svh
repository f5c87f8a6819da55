`ifndef BL2_TB_UP
`define BL2_WDIE(D, CALL) \
  case (D) \
    1: g_die[0].u_bfm.CALL; \
    2: g_die[1].u_bfm.CALL; \
    3: g_die[2].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

`define BL2_WAIT_FLAG_W(FLAG, LIMIT, WHAT) \
  begin \
    longint flag_started = cycle; \
    while (!(FLAG) && cycle - flag_started < (LIMIT)) @(posedge clk); \
    if (!(FLAG)) tb_fail("test", $sformatf("%s not done after %0d cycles", WHAT, LIMIT)); \
  end

  // SHARED STEPS
  // A request that is still unanswered at its bound has hung. The test is failed and ended
  // there, because the end-of-test checks would only wait on it until the watchdog trips.
  task automatic core_wait_bounded(int c, int ticket, longint limit, string what, output core_op_t result);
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

  // The LIMITS register with its REJECT field replaced.
  function automatic logic [31:0] limits_with_reject(int reject);
    return (BL2_LIMITS_RESET & ~32'hFF) | 32'(reject);
  endfunction

  // CAST-OUT TOWARD A HOME WHOSE LINK IS DISABLED
  // Core 0 changes a line homed on die 1, and misses push it out of its set. Its cast-out command
  // is cut on the wire, and software clears link 0's enable at once, as in a planned removal whose
  // flush missed the line. The cast-out must then end, at the latest by the time-out rules
  // (LIMITS.REJECT further sends of TO_FRESP each), and a read of the line that waits behind it
  // must be answered.
  // Die 1 is out of reach, so that read is answered POISON. The cast-out's expiries and the
  // poisoned fill are requester events, so at least one is counted.
  localparam int REMOVED_REJECT = 2;
  localparam int REMOVED_MARGIN = 3000;

  task automatic test_castout_removed_home();
    line_t line = fab_line(0, 40, 0, 1);
    line_t miss;
    longint started;
    longint bound = (REMOVED_REJECT + 2) * TO_FRESP_TEST + REMOVED_MARGIN;
    logic [31:0] count;
    int ticket;
    core_op_t op;
    fab_clean_start();
    fab_short_fresp();
    u_apb.write(BL2_REG_LIMITS, limits_with_reject(REMOVED_REJECT));
    prepare_castout(0, 40, line, miss);

    ticket = core_post(9, CMD_FETCH_RO, miss);
    started = cycle;
    while (!(lnk_tx_r1_valid[0] && lnk_tx_r1_hdr[2:0] == bl2_rdie_pkg::T1_CO) && cycle - started < 2000) @(posedge clk);
    if (cycle - started >= 2000) tb_fail("test", "this die sent no cast-out on link 0");
    g_die[0].u_wire.set_cut(1'b0, 1'b1);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h6);
    `BL2_WDIE(1, set_enable(0))
    clear_events();
    core_wait(9, ticket, op);
    expect_equal("status of the miss that pushed the line out", op.status, ST_GRANT_RO);

    bl2_ref_model::mark_poison(line);
    started = cycle;
    ticket = core_post(1, CMD_FETCH_RO, line);
    core_wait_bounded(1, ticket, bound, "read of the line whose cast-out lost its home", op);
    $display("tb: read of the line answered %s %0d cycles after the enable was cleared", status_name(op.status),
             cycle - started);
    expect_equal("status of the read of the line whose home was removed", op.status, ST_POISON);
    u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), count);
    if (count == 0) tb_fail("test", "no requester event counted for the cast-out with no answer or the poisoned fill");
    core_expect(2, CMD_FETCH_RO, fab_line(0, 40, 30, 2), ST_GRANT_RO);
  endtask

  // WRITE-BACK TOWARD A HOME WHOSE LINK IS DISABLED
  // Core 3 changes a line homed on die 3, and die 1 reads it and never sends its combined
  // response. Software clears link 2's enable while this die's snoop tracker waits. At TO_SNP the
  // tracker gives up after IM data, so its poisoned write-back is owed to die 3, which is out of
  // reach. The give-up must still finish: the event is logged, core 3 loses its copy, and a later
  // read of the line is answered POISON within the bound of castout_removed_home.
  task automatic test_writeback_removed_home();
    line_t line = fab_line(1, 41, 0, 3);
    longint started;
    longint bound = TO_SNP_RESET + (REMOVED_REJECT + 2) * TO_FRESP_TEST + REMOVED_MARGIN;
    int result;
    int ticket;
    core_op_t op;
    fabric_start(3'b111);
    fab_short_fresp();
    u_apb.write(BL2_REG_LIMITS, limits_with_reject(REMOVED_REJECT));
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b1, 32'hf0f0_0f0f, {8{$urandom}});
    clear_events();

    g_die[0].u_bfm.cresp_hold = -1;
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    g_die[0].u_bfm.cresp_hold = 0;
    expect_equal("answer of this die to die 1's read", result, bl2_rdie_pkg::R_IM_HIT_XI);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h3);
    `BL2_WDIE(3, set_enable(0))
    started = cycle;

    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET + 1000);
    expect_reg("UNIT_CNT[fsnp] after the give-up", unit_cnt_addr(BL2_UNIT_FSNP), 32'd1);
    expect_hold(3, line, HOLD_NONE);

    bl2_ref_model::mark_poison(line);
    ticket = core_post(5, CMD_FETCH_RO, line);
    core_wait_bounded(5, ticket, bound, "read of the line whose write-back lost its home", op);
    $display("tb: read of the line answered %s %0d cycles after the enable was cleared", status_name(op.status),
             cycle - started);
    expect_equal("status of the read of the line whose home was removed", op.status, ST_POISON);
    core_expect(6, CMD_FETCH_RO, fab_line(1, 41, 30, 2), ST_GRANT_RO);
  endtask

  // OWNED WRITE WITH NO WAY OF A LINE ANOTHER DIE CHANGED
  // As dma_owned_no_way, but die 1 holds the line changed when the DMA write broadcasts, so the
  // write takes die 1's data, which is the line's only current copy. Every way of the set is
  // deleted, so the write gives up: SLVERR within the bound of dma_owned_no_way, I/O code 5 with
  // the line's address, die 1 invalid, and a poisoned write-back at the home, die 2. A later DMA
  // read is answered as a read of a poisoned line. The first test writes the whole line, and
  // dma_owned_no_way_partial writes half of it, which a write that missed broadcasts all the
  // same.
  localparam int OWNED_HELD_BOUND = 3000;

  task automatic owned_held_round(string what, line_t line, lmask_t strobe);
    bit done = 0;
    logic [1:0] resp;
    ldata_t value;
    longint started;
    int unsigned writebacks_before = g_die[1].u_bfm.n_writebacks_in;
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    clear_events();
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    fork
      begin
        dma_write(0, line, random_line_data(), strobe, 8'd3, resp);
        done = 1;
      end
    join_none
    started = cycle;
    while (!done && cycle - started < OWNED_HELD_BOUND) @(posedge clk);
    if (!done) begin
      tb_fail("test", $sformatf("%s: the DMA write was not answered within %0d cycles", what, OWNED_HELD_BOUND));
      `BL2_DMA(0, dump_state())
      $display("tb: snoops received by dies 1 to 3: %0d, %0d, %0d", die_snoops(1), die_snoops(2), die_snoops(3));
      $display("TEST FAILED (%0d errors)", tb_errors);
      $finish;
    end
    expect_equal($sformatf("%s: BRESP", what), resp, 2'b10);
    wait_unit_count(BL2_UNIT_IO, 1, 200);
    expect_log($sformatf("%s, after the write gave up", what), BL2_UNIT_IO, 5, 1'b0);
    expect_log_addr($sformatf("%s, after the write gave up", what), {line, 6'b0});
    expect_die_state(1, line, bl2_rdie_pkg::S_INV);
    bl2_ref_model::mark_poison(line);

    started = cycle;
    while (g_die[1].u_bfm.n_writebacks_in == writebacks_before && cycle - started < 2000) @(posedge clk);
    expect_equal($sformatf("%s: write-backs received by die 2", what), g_die[1].u_bfm.n_writebacks_in - writebacks_before, 1);
    expect_equal($sformatf("%s: die 2 memory copy marked poisoned", what), bl2_rdie_pkg::dies[2].memory_poisoned(line), 1);
    dma_read(0, line, 8'd4, value, resp);
    expect_equal($sformatf("%s: RRESP of a read after the give-up", what), resp, 2'b10);
    g_dma[0].u_bfm.expect_error.delete(line);
  endtask

  task automatic delete_set(int slice, int set, output bit ok);
    for (int way = 0; way < WAYS; way++) begin
      delete_entry("owned write with no way", slice, set, way, ok);
      if (!ok) return;
    end
  endtask

  task automatic test_dma_owned_no_way_held();
    bit ok;
    fabric_start(3'b111);
    delete_set(2, 50, ok);
    if (ok) begin
      u_apb.write(BL2_REG_LIMITS, limits_with_reject(4));
      owned_held_round("line homed on die 2, changed on die 1", fab_line(2, 50, 0, 2), '1);
      u_apb.write(BL2_REG_LIMITS, BL2_LIMITS_RESET);
      wait_all_idle();
      fabric_report();
    end
  endtask

  task automatic test_dma_owned_no_way_partial();
    bit ok;
    fabric_start(3'b111);
    delete_set(2, 50, ok);
    if (ok) begin
      u_apb.write(BL2_REG_LIMITS, limits_with_reject(4));
      owned_held_round("line homed on die 2, changed on die 1, half written", fab_line(2, 50, 0, 2),
                       64'h0000_0000_ffff_ffff);
      u_apb.write(BL2_REG_LIMITS, BL2_LIMITS_RESET);
      wait_all_idle();
      fabric_report();
    end
  endtask

  // DMA READ BESIDE THE HOME'S SNOOP TRACKER
  // Die 2 reads a line homed here and held nowhere, and holds back its combined response. This
  // die answers Miss as home and keeps a snoop tracker, which owes memory data only after a
  // combine and holds no copy here, so it does not hold the line for a DMA line operation: a DMA
  // read of the line is served from memory while the tracker waits. As home, this die answers
  // snoops of the line MM Reject while that tracker is active, so die 1's read is rejected until
  // the tracker gives up at TO_SNP (snooper code 1, its only event) and then completes.
  task automatic test_dma_home_snoop();
    line_t line = fab_line(3, 42, 1, 0);
    int result;
    int unsigned rejects;
    logic [31:0] count;
    logic [1:0] resp;
    ldata_t value;
    longint combined;
    fabric_start(3'b111);
    clear_events();
    g_die[1].u_bfm.cresp_hold = -1;
    die_request(2, bl2_rdie_pkg::FC_READ_RO, line, result);
    g_die[1].u_bfm.cresp_hold = 0;
    combined = cycle;
    expect_equal("die 2's combine", result, bl2_rdie_pkg::R_MISS);

    dma_read(0, line, 8'd5, value, resp);
    expect_equal("RRESP of the DMA read", resp, 0);
    u_apb.read(unit_cnt_addr(BL2_UNIT_FSNP), count);
    $display("tb: DMA read answered %0d cycles after die 2's combine", cycle - combined);
    expect_equal("snooper events when the DMA read was answered", count, 0);

    rejects = die_peer_code(1, bl2_rdie_pkg::R_MM_REJECT);
    g_die[0].u_bfm.backoff = 64;
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    g_die[0].u_bfm.backoff = 16;
    $display("tb: die 1's read done %0d cycles after die 2's combine, %0d MM Rejects from this die", cycle - combined,
             die_peer_code(1, bl2_rdie_pkg::R_MM_REJECT) - rejects);
    if (bl2_rdie_pkg::is_reject(result)) tb_fail("test", "die 1's read never completed");
    if (die_peer_code(1, bl2_rdie_pkg::R_MM_REJECT) == rejects)
      tb_fail("test", "die 1's read was not MM-rejected while the home's snoop tracker was active");

    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET);
    expect_fab_event("after die 2's snoop timed out", BL2_UNIT_FSNP, FSNP_RELEASED, 2, line, 0);
    expect_unit_count("after die 2's snoop timed out", BL2_UNIT_FSNP, 1);
    wait_all_idle();
    core_expect(7, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // LATE WRITE-BACK AT THIS DIE AS HOME
  // Die 1 held a line homed here changed and gave it to another agent, which stored to it. Die 1
  // then sends the line back as a snooper's poisoned write-back, as a snooper that timed out on
  // its combined response does up to TO_SNP after the snoop. The home never installs a
  // write-back. Where the home holds the line in an IM state it answers FR_CO_INSTALL and drops
  // it, so the newer value stays. Otherwise it answers FR_CO_MEMORY and writes the line to memory
  // poisoned, also where the newer value had already reached memory: by the home's own cast-out,
  // or by another die's cast-out into a full home set. Reads are then answered POISON.
  localparam int WRITEBACK_WAIT = 4000;

  task automatic late_writeback(string what, line_t line, int expected);
    int answer = -1;
    bit done = 0;
    g_die[0].u_bfm.co_writeback = 1;
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    `BL2_WAIT_FLAG_W(done, WRITEBACK_WAIT, $sformatf("%s: die 1's write-back", what))
    expect_equal($sformatf("%s: answer to the late write-back", what), answer, expected);
  endtask

  task automatic test_giveup_writeback_late();
    line_t line;
    ldata_t value;
    logic [1:0] resp;
    fab_clean_start();

    // the home's own copy went to memory first
    line = fab_line(0, 43, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h0ff0_f00f, {8{$urandom}});
    core_expect(0, CMD_UNTOUCH, line, ST_DONE);
    push_out_of_set(0, 43, 1);
    `BL2_WAIT_FLAG_W(u_mem.peek(line) == bl2_ref_model::value_of(line), WRITEBACK_WAIT,
                     "the home's cast-out of the stored line")
    late_writeback("after the home's own cast-out", line, bl2_rdie_pkg::FR_CO_MEMORY);
    `BL2_WAIT_FLAG_W(u_mem.poisoned.exists(line) && u_mem.poisoned[line], WRITEBACK_WAIT,
                     "the poisoned memory write of the write-back")
    bl2_ref_model::mark_poison(line);
    core_expect(1, CMD_FETCH_RO, line, ST_POISON);

    // the home holds the line exclusive at a core
    line = fab_line(1, 43, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    core_expect(2, CMD_STORE, line, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
    late_writeback("while a core here owns the line", line, bl2_rdie_pkg::FR_CO_INSTALL);
    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);
    dma_read(0, line, 8'd2, value, resp);
    expect_equal("RRESP of a read after a dropped write-back", resp, 0);

    // die 2's cast-out of the line into a full home set went to memory first
    line = fab_line(2, 43, 0, 0);
    for (int w = 0; w < WAYS; w++) core_expect(8 + w % 8, CMD_FETCH_RO, fab_line(2, 43, 1 + w, 0), ST_GRANT_RO);
    die_owns(2, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    begin
      int answer = -1;
      die_castout(2, line, answer);
      expect_equal("answer to die 2's cast-out into a full home set", answer, bl2_rdie_pkg::FR_CO_MEMORY);
    end
    `BL2_WAIT_FLAG_W(u_mem.peek(line) == bl2_ref_model::value_of(line), WRITEBACK_WAIT,
                     "the memory write of die 2's cast-out")
    late_writeback("after die 2's cast-out into a full home set", line, bl2_rdie_pkg::FR_CO_MEMORY);
    `BL2_WAIT_FLAG_W(u_mem.poisoned.exists(line) && u_mem.poisoned[line], WRITEBACK_WAIT,
                     "the poisoned memory write of the second write-back")
    bl2_ref_model::mark_poison(line);
    core_expect(4, CMD_FETCH_RO, line, ST_POISON);
    fabric_report();
  endtask

  // QUERY CROSSING ITS COMBINED RESPONSE
  // Core 6 holds a line changed and die 1 reads it, so this die's snoop tracker sends IM data and
  // waits for the combined response. TO_CRESP is short, and die 1 holds its combined response
  // back by about as long, so the tracker's query and the combined response cross on the wire.
  // Die 1 answers the query by sending the combined response again. The snooper applies the first
  // copy once, and the second is a repeat, discarded or answered with a final response again and
  // logged as snooper code 3. Each of three rounds uses another hold, and at least one must cross.
  localparam int CROSS_TO_CRESP = 64;
  localparam int CROSS_HOLDS[3] = '{12, 30, 48};

  task automatic test_query_crossing();
    int crossed = 0;
    fabric_start(3'b111);
    u_apb.write(BL2_REG_TO_CRESP, 32'(CROSS_TO_CRESP));
    for (int round = 0; round < 3; round++) begin
      line_t line = fab_line(round, 44, 0, 2);
      int result;
      int unsigned queries = g_die[0].u_bfm.n_queries;
      longint query_sent = -1;
      longint first_in = -1;
      int copies_in = 0;
      logic [31:0] value;
      core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(6, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_ff00, {8{$urandom}});
      wait_all_idle();
      clear_events();
      g_die[0].u_bfm.cresp_hold = CROSS_HOLDS[round];
      fork
        begin
          longint started = cycle;
          longint presp_out = -1;
          while (cycle - started < 800) begin
            @(posedge clk);
            if (lnk_tx_r2_valid[0] && lnk_tx_r2_hdr[2:0] == bl2_rdie_pkg::T2_PRESP && presp_out < 0) presp_out = cycle;
            // Die 1 reads the hold when it sends, and its query answer needs the hold cleared.
            if (presp_out >= 0 && cycle - presp_out == 40) g_die[0].u_bfm.cresp_hold = 0;
            if (lnk_tx_r2_valid[0] && lnk_tx_r2_hdr[2:0] == bl2_rdie_pkg::T2_QUERY && query_sent < 0) query_sent = cycle;
            if (lnk_rx_r2_valid[0] && lnk_rx_r2_hdr[2:0] == bl2_rdie_pkg::T2_CRESP) begin
              if (first_in < 0) first_in = cycle;
              copies_in++;
            end
          end
        end
      join_none
      die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
      expect_equal($sformatf("round %0d: combined response of die 1's read", round), result, bl2_rdie_pkg::R_IM_HIT_XI);
      repeat (600) @(posedge clk);
      g_die[0].u_bfm.cresp_hold = 0;
      $display("tb: round %0d, hold %0d: query sent in cycle %0d, first combined response in cycle %0d, %0d copies",
               round, CROSS_HOLDS[round], query_sent, first_in, copies_in);
      expect_hold(6, line, HOLD_RO);
      expect_die_state(1, line, bl2_rdie_pkg::S_IM_MC_CH);
      if (query_sent >= 0 && first_in > query_sent && copies_in == 2) begin
        crossed++;
        expect_equal($sformatf("round %0d: queries that reached die 1", round), g_die[0].u_bfm.n_queries - queries, 1);
        expect_fab_event($sformatf("round %0d, after the crossing", round), BL2_UNIT_FSNP, FSNP_UNTRACKED, 0, line, 0,
                         1'b0, 1'b1);
        expect_unit_count($sformatf("round %0d, after the crossing", round), BL2_UNIT_FSNP, 1);
      end else if (query_sent < 0) expect_no_events($sformatf("round %0d, with no query", round));
      core_expect(7, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    if (crossed == 0) tb_fail("test", "no query crossed its combined response");
    u_apb.write(BL2_REG_TO_CRESP, 32'd256);
    fabric_report();
  endtask

  // SNOOP OF A READ-ONLY LINE WHILE A DMA READ WAITS BEHIND A LINE DELETE
  // This die holds a line homed on die 2 MC_RO beside die 2, with a copy at core 0, which holds
  // its XI channel. DEL_CTRL deletes the ways of the set one at a time until the delete of the
  // line's way offers core 0 its invalidate and holds the line. A DMA read of the line then waits
  // for the delete, and die 1 reads the line. This die would answer that snoop RO Hit from its
  // directory, but a snoop of a line that a DMA operation waits for is answered IM Reject. Core 0
  // then takes the XI, the delete ends, the DMA read is served and die 1's read completes. TO_XI
  // is raised, with TO_SNP above it, so that the held XI does not fence core 0.
  localparam int CLAIM_TO_XI = 2000;
  localparam int CLAIM_TO_SNP = 3000;

  task automatic test_dma_snoop_claim();
    line_t line = fab_line(1, 45, 0, 2);
    int held_way = -1;
    int answers;
    int unsigned rejects;
    int result = -1;
    bit dma_done = 0;
    bit die_done = 0;
    logic [1:0] resp;
    ldata_t value;
    fabric_start(3'b111);
    u_apb.write(BL2_REG_TO_SNP, 32'(CLAIM_TO_SNP));
    u_apb.write(BL2_REG_TO_XI, 32'(CLAIM_TO_XI));
    `BL2_WDIE(2, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b0))
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_die_state_soon(2, line, bl2_rdie_pkg::S_MC_RO);
    wait_all_idle();

    // the delete that meets the line
    `BL2_CORE(0, hold_xi = 1)
    for (int way = 0; way < WAYS && held_way < 0; way++) begin
      logic [31:0] status;
      logic [31:0] rdata;
      logic slverr;
      longint started;
      u_apb.access(1'b1, REG_DEL_CTRL, {1'b1, 13'b0, 2'(1), 12'(45), 4'(way)}, rdata, slverr);
      if (slverr) tb_fail("test", $sformatf("DEL_CTRL START for way %0d answered PSLVERR", way));
      started = cycle;
      status = '0;
      while (!core_xi_valid[0] && (status[STATUS_DEL_BUSY_BIT] || !status[STATUS_DEL_DONE_BIT]) && cycle - started < 200)
        u_apb.read(BL2_REG_STATUS, status);
      if (core_xi_valid[0]) held_way = way;
      else if (status[STATUS_DEL_BUSY_BIT] || !status[STATUS_DEL_DONE_BIT])
        tb_fail("test", $sformatf("delete of way %0d neither done nor at core 0 after 200 cycles", way));
    end
    if (held_way < 0) begin
      tb_fail("test", "no delete of the set offered core 0 an XI");
      `BL2_CORE(0, hold_xi = 0)
      return;
    end
    expect_equal("line of the XI offered to core 0", core_xi_line[BL2_LINE_W-1:0], line);
    $display("tb: the delete of way %0d waits for core 0", held_way);

    // the DMA read waits, and die 1's snoop meets it
    fork
      begin
        dma_read(0, line, 8'd6, value, resp);
        dma_done = 1;
      end
    join_none
    repeat (100) @(posedge clk);
    if (dma_done) tb_fail("test", "the DMA read was answered while the delete held the line");
    rejects = die_peer_code(1, bl2_rdie_pkg::R_IM_REJECT);
    answers = 0;
    for (int k = 0; k < 16; k++) answers += die_peer_code(1, k);
    g_die[0].u_bfm.backoff = 64;
    fork
      begin
        die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
        die_done = 1;
      end
    join_none
    begin
      int seen = answers;
      longint started = cycle;
      while (seen == answers && cycle - started < 400) begin
        @(posedge clk);
        seen = 0;
        for (int k = 0; k < 16; k++) seen += die_peer_code(1, k);
      end
      if (seen == answers) tb_fail("test", "die 1's read got no answer from this die");
    end
    expect_equal("IM Rejects for die 1's snoop while the DMA read waited", die_peer_code(1, bl2_rdie_pkg::R_IM_REJECT) - rejects,
                 1);
    if (dma_done) tb_fail("test", "the DMA read was answered before core 0 took its XI");

    // core 0 lets the delete end
    `BL2_CORE(0, hold_xi = 0)
    `BL2_WAIT_FLAG_W(dma_done, 2000, "the DMA read after the delete")
    expect_equal("RRESP of the DMA read", resp, 0);
    `BL2_WAIT_FLAG_W(die_done, 8000, "die 1's read")
    if (bl2_rdie_pkg::is_reject(result)) tb_fail("test", "die 1's read never completed");
    expect_hold(0, line, HOLD_NONE);
    g_die[0].u_bfm.backoff = 16;
    u_apb.write(BL2_REG_TO_XI, 32'd512);
    u_apb.write(BL2_REG_TO_SNP, 32'd1024);
    core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // QUERY CROSSING THIS DIE'S COMBINED RESPONSE
  // Core 8 reads a line that die 1 holds changed, and die 1 answers last. As soon as its IM Hit
  // reaches this die, die 1 also sends a query for the broadcast, delayed by 0 or 16 cycles, so
  // that the query reaches this die after the combine while the combined response is on its way
  // to die 1. This die must send the combined response again, since it still waits for die 1's
  // final response. Die 1 answers both copies with a final response, and the second may be logged
  // here as a stray (requester code 5), the only event allowed. A query that arrives before the
  // combine is dropped without a log. At least one round must cross.
  localparam int QUERY_DELAYS[2] = '{0, 16};

  task automatic test_query_crossing_requester();
    int crossed = 0;
    fab_clean_start();
    for (int round = 0; round < 2; round++) begin
      line_t line = fab_line(round, 46, 0, 2);
      bl2_rdie_pkg::misbehave_t late = bl2_rdie_pkg::misbehave_none();
      int unsigned repeats = g_die[0].u_bfm.n_cresp_after_final;
      int cresps = 0;
      logic [31:0] errors;
      core_op_t op;
      die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      wait_all_idle();
      clear_events();
      late.delay = 20;
      die_misbehave(1, late);
      fork
        begin
          longint started = cycle;
          bit sent = 0;
          while (cycle - started < 600) begin
            @(posedge clk);
            if (lnk_tx_r2_valid[0] && lnk_tx_r2_hdr[2:0] == bl2_rdie_pkg::T2_CRESP) cresps++;
            if (!sent && lnk_rx_r2_valid[0] && lnk_rx_r2_hdr[2:0] == bl2_rdie_pkg::T2_PRESP) begin
              sent = 1;
              fork
                begin
                  repeat (QUERY_DELAYS[round]) @(posedge clk);
                  foreach (g_die[0].u_bfm.snoops[key])
                    if (g_die[0].u_bfm.snoops[key].b.line == line)
                      g_die[0].u_bfm.send_raw(bl2_rdie_pkg::T2_QUERY, g_die[0].u_bfm.snoops[key].b.rtag,
                                              g_die[0].u_bfm.snoops[key].b.seq, line, 0);
                end
              join_none
            end
          end
        end
      join_none
      core_wait(8, core_post(8, CMD_FETCH_RO, line), op);
      expect_equal($sformatf("round %0d: status of the read", round), op.status, ST_GRANT_RO);
      repeat (400) @(posedge clk);
      expect_die_state(1, line, bl2_rdie_pkg::S_MC_RO);
      u_apb.read(BL2_REG_ERR_CNT, errors);
      $display("tb: round %0d, query %0d cycles after die 1's answer: %0d combined responses to die 1, %0d repeats at die 1, %0d events",
               round, QUERY_DELAYS[round], cresps, g_die[0].u_bfm.n_cresp_after_final - repeats, errors);
      if (cresps == 2) begin
        crossed++;
        expect_equal($sformatf("round %0d: repeated combined responses at die 1", round),
                     g_die[0].u_bfm.n_cresp_after_final - repeats, 1);
        if (errors > 1) tb_fail("test", $sformatf("round %0d: %0d events after the crossing, at most one allowed", round, errors));
        if (errors == 1) expect_log($sformatf("round %0d, after the crossing", round), BL2_UNIT_FREQ, FREQ_STRAY, 1'b0);
      end else begin
        expect_equal($sformatf("round %0d: combined responses to die 1", round), cresps, 1);
        expect_no_events($sformatf("round %0d, with the query dropped", round));
      end
      core_expect(9, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    if (crossed == 0) tb_fail("test", "no query crossed this die's combined response");
    fabric_report();
  endtask

  `BL2_TEST("castout_removed_home", test_castout_removed_home())
  `BL2_TEST("writeback_removed_home", test_writeback_removed_home())
  `BL2_TEST("dma_owned_no_way_held", test_dma_owned_no_way_held())
  `BL2_TEST("dma_owned_no_way_partial", test_dma_owned_no_way_partial())
  `BL2_TEST("dma_home_snoop", test_dma_home_snoop())
  `BL2_TEST("dma_snoop_claim", test_dma_snoop_claim())
  `BL2_TEST("giveup_writeback_late", test_giveup_writeback_late())
  `BL2_TEST("query_crossing", test_query_crossing())
  `BL2_TEST("query_crossing_requester", test_query_crossing_requester())

`undef BL2_WDIE
`undef BL2_WAIT_FLAG_W
`endif
