  // SMOKE
  task automatic test_smoke();
    line_t line = make_line(0, 1, 1);
    int unsigned reads;
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    reads = u_mem.n_reads;
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("memory reads for a hit", u_mem.n_reads - reads, 0);
    expect_hold(0, line, HOLD_RO);
    expect_hold(1, line, HOLD_RO);
  endtask

  // HIT LATENCY
  // Each line is brought in by one core, and a second core then reads it with nothing
  // else in flight. The first beat must be valid within 14 cycles of the request valid.
  task automatic test_hit_latency();
    longint worst = 0;
    for (int s = 0; s < SLICES; s++) begin
      line_t line = make_line(s, 3 + s, 2);
      core_op_t result;
      longint latency;
      core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
      wait_all_idle();
      repeat (20) @(posedge clk);
      core_wait(4 + s, core_post(4 + s, CMD_FETCH_RO, line), result);
      expect_equal("hit status", result.status, ST_GRANT_RO);
      latency = result.t_first - result.t_valid;
      $display("tb: slice %0d FETCH_RO hit, first beat %0d cycles after request valid", s, latency);
      if (latency > worst) worst = latency;

      // exclusive hit on a line held by no core
      line = make_line(s, 5 + s, 2);
      core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(1, CMD_UNTOUCH, line, ST_DONE);
      wait_all_idle();
      repeat (20) @(posedge clk);
      core_wait(8 + s, core_post(8 + s, CMD_FETCH_EX, line), result);
      expect_equal("exclusive hit status", result.status, ST_GRANT_EX);
      latency = result.t_first - result.t_valid;
      $display("tb: slice %0d FETCH_EX hit, first beat %0d cycles after request valid", s, latency);
      if (latency > worst) worst = latency;
    end
    $display("figure hit_latency: measured %0d cycles, target 14", worst);
    if (worst > 14) tb_fail("test", $sformatf("local hit took %0d cycles to its first beat, target 14", worst));
  endtask

  // MISSES FROM MEMORY
  task automatic test_miss_memory();
    int ids[CORES];
    line_t lines[CORES];
    logic [3:0] cmds[3] = '{CMD_FETCH_RO, CMD_FETCH_EX, CMD_FETCH_CEX};
    longint worst = 0;
    int unsigned reads = u_mem.n_reads;
    for (int c = 0; c < CORES; c++) begin
      lines[c] = make_line(c % SLICES, 7, 10 + c);
      ids[c] = core_post(c, cmds[c % 3], lines[c]);
    end
    for (int c = 0; c < CORES; c++) begin
      core_op_t result;
      core_wait(c, ids[c], result);
      if (result.status != (cmds[c % 3] == CMD_FETCH_EX ? ST_GRANT_EX : ST_GRANT_RO))
        tb_fail("test", $sformatf("core %0d miss answered %s", c, status_name(result.status)));
      if (result.t_first - result.t_valid > worst) worst = result.t_first - result.t_valid;
    end
    expect_equal("memory reads for 16 misses", u_mem.n_reads - reads, CORES);
    $display("tb: slowest of 16 concurrent misses, first beat after %0d cycles", worst);

    // the same lines read again by other cores hit
    reads = u_mem.n_reads;
    for (int c = 0; c < CORES; c++) core_expect((c + 1) % CORES, CMD_FETCH_RO, lines[c], ST_GRANT_RO);
    expect_equal("memory reads for hits", u_mem.n_reads - reads, 0);
  endtask

  // STORES AND BYTE MERGE
  task automatic test_store_merge();
    line_t line = make_line(2, 9, 3);
    bmask_t masks[6] = '{32'h0000_00ff, 32'hf0f0_f0f0, 32'hffff_ffff, 32'h8000_0001, 32'h0001_0000, 32'h7fff_fffe};
    int ids[6];
    int xi_before;
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    for (int i = 0; i < 6; i++)
      ids[i] = core_post(3, CMD_STORE, line, i[0], masks[i], {8{$urandom}});
    for (int i = 0; i < 6; i++) begin
      core_op_t result;
      core_wait(3, ids[i], result);
      expect_equal($sformatf("store %0d status", i), result.status, ST_DONE);
    end

    // a reader demotes the owner and sees every merged byte
    xi_before = core_xi_count(3, line);
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("XIs to the owner", core_xi_count(3, line) - xi_before, 1);
    expect_hold(3, line, HOLD_RO);

    // the demoted core may no longer store
    core_expect(3, CMD_STORE, line, ST_ERROR, 1'b0, 32'h1, '1);

    // upgrade by the reader invalidates the other copy
    core_expect(4, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_hold(3, line, HOLD_NONE);
    core_expect(4, CMD_STORE, line, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
    core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);

    // stores in flight while another core's fetch waits for the owner's acknowledgment
    line = make_line(3, 9, 4);
    core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_knobs(6, 100, 100, 40);
    for (int i = 0; i < 6; i++) ids[i] = core_post(6, CMD_STORE, line, i[1], masks[i], {8{$urandom}});
    core_expect(7, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_knobs(6, 100, 100, 1);
    wait_all_idle();
  endtask

  // XI FOR EXCLUSIVE AND READ-ONLY COPIES
  task automatic test_xi();
    line_t line = make_line(1, 11, 5);
    int xi_count0[CORES];

    // exclusive owner invalidated by another core's exclusive fetch
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h0000_ff00, {8{$urandom}});
    xi_count0[0] = core_xi_count(0, line);
    core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal("XIs to the old owner", core_xi_count(0, line) - xi_count0[0], 1);
    expect_hold(0, line, HOLD_NONE);

    // read-only copies on six cores invalidated by one exclusive fetch
    line = make_line(2, 11, 5);
    for (int c = 0; c < 6; c++) core_expect(c, CMD_FETCH_RO, line, ST_GRANT_RO);
    for (int c = 0; c < 6; c++) xi_count0[c] = core_xi_count(c, line);
    core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
    for (int c = 0; c < 6; c++) begin
      expect_equal($sformatf("XIs to reader %0d", c), core_xi_count(c, line) - xi_count0[c], 1);
      expect_hold(c, line, HOLD_NONE);
    end
    core_expect(6, CMD_STORE, line, ST_DONE, 1'b1, '1, {8{$urandom}});

    // two readers of an exclusive line: the owner is demoted once
    xi_count0[6] = core_xi_count(6, line);
    core_expect(7, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(8, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("XIs to the owner for two readers", core_xi_count(6, line) - xi_count0[6], 1);
    expect_hold(6, line, HOLD_RO);

    // acknowledgments delayed and out of step across cores
    line = make_line(3, 12, 5);
    for (int c = 0; c < 8; c++) begin
      core_expect(c, CMD_FETCH_RO, line, ST_GRANT_RO);
      core_knobs(c, 100, 60, 5 + 7 * c, 9);
    end
    core_expect(9, CMD_FETCH_EX, line, ST_GRANT_EX);
    for (int c = 0; c < 8; c++) begin
      expect_hold(c, line, HOLD_NONE);
      core_knobs(c, 100, 100, 1);
    end
  endtask

  // DEMOTE
  task automatic test_demote();
    line_t line = make_line(0, 13, 6);
    int xi_count0;
    core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(2, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_00ff, {8{$urandom}});
    core_expect(2, CMD_DEMOTE, line, ST_DONE);
    expect_hold(2, line, HOLD_RO);

    // a reader needs no XI now, and the demoted core may not store
    xi_count0 = core_xi_count(2, line);
    core_expect(7, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("XIs after DEMOTE", core_xi_count(2, line) - xi_count0, 0);
    core_expect(2, CMD_STORE, line, ST_ERROR, 1'b0, 32'h1, '1);

    // DEMOTE from a core that is not the owner changes nothing
    core_expect(7, CMD_DEMOTE, line, ST_DONE);
    core_expect(9, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_hold(2, line, HOLD_NONE);
    expect_hold(7, line, HOLD_NONE);
    core_expect(9, CMD_STORE, line, ST_DONE, 1'b1, 32'h0f0f_0f0f, {8{$urandom}});
    core_expect(10, CMD_DEMOTE, line, ST_DONE);
    core_expect(9, CMD_STORE, line, ST_DONE, 1'b1, 32'hf0f0_f0f0, {8{$urandom}});
    core_expect(11, CMD_FETCH_RO, line, ST_GRANT_RO);
  endtask

  // UNTOUCH
  task automatic test_untouch();
    line_t line = make_line(1, 14, 7);
    int xi_count0;
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(2, CMD_UNTOUCH, line, ST_DONE);
    xi_count0 = core_xi_count(2, line);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal("XIs to a core after its UNTOUCH", core_xi_count(2, line) - xi_count0, 0);

    // the exclusive owner gives the line up with its changes kept
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b0, '1, {8{$urandom}});
    core_expect(3, CMD_UNTOUCH, line, ST_DONE);
    xi_count0 = core_xi_count(3, line);
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("XIs to the owner after its UNTOUCH", core_xi_count(3, line) - xi_count0, 0);
    core_expect(3, CMD_STORE, line, ST_ERROR, 1'b0, 32'h1, '1);

    // UNTOUCH of a line the core never held
    core_expect(5, CMD_UNTOUCH, line, ST_DONE);
    core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_hold(4, line, HOLD_NONE);
  endtask

  // PREFETCH
  task automatic test_prefetch();
    line_t line = make_line(2, 15, 8);
    int unsigned reads;
    core_op_t result;

    // kept: the line is in the L2 afterwards and the next fetch is a hit
    core_expect(0, CMD_PREFETCH, line, ST_DONE);
    wait_all_idle();
    reads = u_mem.n_reads;
    core_wait(1, core_post(1, CMD_FETCH_RO, line), result);
    expect_equal("fetch after prefetch status", result.status, ST_GRANT_RO);
    expect_equal("memory reads after a prefetch", u_mem.n_reads - reads, 0);
    $display("tb: fetch after PREFETCH, first beat %0d cycles after request valid", result.t_first - result.t_valid);

    // prefetch of a line already held is done at once
    core_expect(2, CMD_PREFETCH, line, ST_DONE);

    // dropped: the threshold asks for more free trackers than a slice has
    u_apb.write(BL2_REG_PF_THRESH, 32'd63);
    line = make_line(2, 15, 9);
    reads = u_mem.n_reads;
    core_expect(0, CMD_PREFETCH, line, ST_DROPPED);
    wait_all_idle();
    expect_equal("memory reads for a dropped prefetch", u_mem.n_reads - reads, 0);
    u_apb.write(BL2_REG_PF_THRESH, 32'd8);
    core_expect(0, CMD_PREFETCH, line, ST_DONE);
    reads = u_mem.n_reads;
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal("memory reads after the second prefetch", u_mem.n_reads - reads, 0);
  endtask

  // FETCH_CEX
  task automatic test_cex();
    line_t line = make_line(3, 16, 9);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h3, {8{$urandom}});
    expect_equal("model CEX prediction after a store", bl2_ref_model::cex_expect(1, line), ST_GRANT_EX);
    core_expect(1, CMD_FETCH_CEX, line, ST_GRANT_EX);
    expect_hold(0, line, HOLD_NONE);

    // the new owner has not stored, so the next CEX is served as FETCH_RO
    expect_equal("model CEX prediction without a store", bl2_ref_model::cex_expect(2, line), ST_GRANT_RO);
    core_expect(2, CMD_FETCH_CEX, line, ST_GRANT_RO);
    expect_hold(1, line, HOLD_RO);

    // a miss is served as FETCH_RO
    core_expect(3, CMD_FETCH_CEX, make_line(3, 16, 10), ST_GRANT_RO);

    // the owner's own CEX keeps its exclusive copy
    line = make_line(3, 16, 11);
    core_expect(4, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(4, CMD_FETCH_CEX, line, ST_GRANT_EX);
    core_expect(4, CMD_STORE, line, ST_DONE, 1'b1, 32'h1, {8{$urandom}});
  endtask

  // DMA
  task automatic test_dma();
    line_t line = make_line(0, 20, 1);
    ldata_t data;
    logic [1:0] resp;
    int xi_count0;

    // full line write and read back, then a partial write
    dma_write(0, line, random_line_data(), '1, 8'd1, resp);
    expect_equal("full write response", resp, 0);
    dma_read(0, line, 8'd1, data, resp);
    expect_equal("read response", resp, 0);
    dma_write(0, line, random_line_data(), 64'h00ff_0000_f0f0_0001, 8'd2, resp);
    dma_read(0, line, 8'd3, data, resp);

    // eight reads and eight writes in flight on different lines and IDs
    for (int i = 0; i < 8; i++) begin
      void'(dma_post_write(0, make_line(i % SLICES, 21, 2 + i), random_line_data(),
                           i[0] ? '1 : {$urandom, $urandom}, 8'(i % 3)));
      void'(dma_post_read(0, make_line(i % SLICES, 22, 2 + i), 8'(i % 4)));
    end
    wait_all_idle();

    // two writes of one AWID to one line take effect in order
    line = make_line(1, 20, 3);
    void'(dma_post_write(0, line, random_line_data(), '1, 8'd7));
    void'(dma_post_write(0, line, random_line_data(), 64'h0000_ffff_0000_ffff, 8'd7));
    wait_all_idle();
    dma_read(0, line, 8'd7, data, resp);

    // a read of a core-owned line sees its stores and sends no XI
    line = make_line(2, 20, 4);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b1, 32'h00ff_ff00, {8{$urandom}});
    xi_count0 = core_xi_count(0, line);
    dma_read(0, line, 8'd4, data, resp);
    expect_equal("XIs for a DMA read", core_xi_count(0, line) - xi_count0, 0);
    expect_hold(0, line, HOLD_EX);

    // a write invalidates the cores that hold the line
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    dma_write(0, line, random_line_data(), 64'hffff_0000_0000_ffff, 8'd5, resp);
    expect_hold(0, line, HOLD_NONE);
    expect_hold(1, line, HOLD_NONE);
    core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(2, CMD_STORE, line, ST_DONE, 1'b0, 32'hffff_ffff, {8{$urandom}});
    core_expect(2, CMD_UNTOUCH, line, ST_DONE);
    dma_read(0, line, 8'd5, data, resp);
  endtask

  // ILLEGAL COMMANDS
  // Every illegal request is answered ERROR, counted in the error log, and leaves the
  // owner, the data and the credits as they were.
  task automatic test_illegal();
    line_t line = make_line(1, 24, 1);
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] value;
    int ids[3];
    core_op_t result;
    int events = 0;

    u_apb.read(BL2_REG_ERR_CNT, count_before);
    u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'hff, {8{$urandom}});

    // undefined commands
    core_expect(1, 4'd7, line, ST_ERROR, 1'b0, '0, '0, ILL_CMD);
    events++;
    u_apb.read(BL2_REG_LOG_STATUS, value);
    expect_equal("log valid", value[BL2_LOG_VALID_BIT], 1);
    expect_equal("log unit", value[BL2_LOG_UNIT_LSB +: 4], 0);
    expect_equal("log code", value[BL2_LOG_CODE_LSB +: 8], 1);
    u_apb.read(BL2_REG_LOG_SYND, value);
    expect_equal("log syndrome command", value[3:0], 7);
    expect_equal("log syndrome core", value[13:10], 1);
    // further codes go to other slices, so that a credit lost on one slice does not
    // stall the rest of the test
    core_expect(1, 4'd9, make_line(2, 24, 1), ST_ERROR, 1'b0, '0, '0, ILL_CMD);
    core_expect(1, 4'd15, make_line(3, 24, 1), ST_ERROR, 1'b0, '0, '0, ILL_CMD);
    events += 2;

    // address outside the legal range
    core_illegal_addr(1, {ADDR_HI_LINE + 42'd5, 6'b0});
    core_expect(1, CMD_FETCH_RO, line, ST_ERROR, 1'b0, '0, '0, ILL_RANGE);
    core_expect(1, CMD_STORE, line, ST_ERROR, 1'b0, 32'h1, '1, ILL_RANGE);
    events += 2;

    // store with an empty mask from the owner
    core_expect(0, CMD_STORE, line, ST_ERROR, 1'b1, 32'h0, '1, ILL_MASK);
    events++;

    // store from a core that is not the owner
    core_expect(1, CMD_STORE, line, ST_ERROR, 1'b0, 32'hffff_ffff, '1);
    core_expect(2, CMD_FETCH_RO, make_line(1, 24, 2), ST_GRANT_RO);
    core_expect(2, CMD_STORE, make_line(1, 24, 2), ST_ERROR, 1'b0, 32'h1, '1);
    events += 2;

    // acknowledgment with no outstanding XI
    `BL2_CORE(3, send_stray_ack(6'd17))
    repeat (4) @(posedge clk);
    events++;

    // request without a credit: the block is disabled so that the two legal requests
    // keep their credits, and the third goes out with none
    u_apb.write(BL2_REG_CTRL, 32'h0);
    ids[0] = core_post(4, CMD_FETCH_RO, make_line(2, 24, 3));
    ids[1] = core_post(4, CMD_FETCH_RO, make_line(2, 24, 4));
    ids[2] = core_post(4, CMD_FETCH_RO, make_line(2, 24, 5), 1'b0, '0, '0, ILL_CREDIT);
    repeat (20) @(posedge clk);
    u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
    for (int i = 0; i < 3; i++) begin
      core_wait(4, ids[i], result);
      expect_equal($sformatf("no-credit sequence request %0d status", i), result.status,
                   i == 2 ? ST_ERROR : ST_GRANT_RO);
    end
    events++;

    // nothing changed: the owner still stores, and a reader sees only its stores
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b1, 32'hff00_0000, {8{$urandom}});
    core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
    u_apb.read(BL2_REG_ERR_CNT, count_after);
    expect_equal("error count increase", count_after - count_before, events);
  endtask

  // MEMORY ERRORS
  task automatic test_mem_error();
    line_t line = make_line(0, 26, 1);
    logic [31:0] value;
    u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    u_mem.set_error(line, 2'b10);
    bl2_ref_model::mark_poison(line);
    core_expect(0, CMD_FETCH_RO, line, ST_POISON);
    expect_hold(0, line, HOLD_NONE);
    u_apb.read(BL2_REG_LOG_STATUS, value);
    expect_equal("log unit", value[BL2_LOG_UNIT_LSB +: 4], BL2_UNIT_HOME);
    expect_equal("log code", value[BL2_LOG_CODE_LSB +: 8], BL2_HOME_EVT_RD_RESP);
    core_expect(1, CMD_FETCH_EX, line, ST_POISON);

    line = make_line(1, 26, 2);
    u_mem.set_error(line, 2'b11);
    bl2_ref_model::mark_poison(line);
    core_expect(2, CMD_FETCH_EX, line, ST_POISON);

    // poison carried in RUSER
    line = make_line(2, 26, 3);
    u_mem.poisoned[line] = 1'b1;
    bl2_ref_model::mark_poison(line);
    core_expect(3, CMD_FETCH_RO, line, ST_POISON);
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    begin
      ldata_t data;
      logic [1:0] resp;
      dma_read(0, line, 8'd9, data, resp);
      expect_equal("DMA read response of a poisoned line", resp, 2'b10);
    end

    // a clean line next to them is unaffected
    core_expect(4, CMD_FETCH_RO, make_line(2, 26, 4), ST_GRANT_RO);
  endtask

  // REGISTER RESET VALUES
  // Expected values are the reset column of the register table in the interface
  // specification. The block is not configured before this test.
  task automatic test_regs_reset();
    logic [31:0] value;
    logic [31:0] rdata;
    logic slverr;
    u_apb.expect_value(BL2_REG_ID, 32'h424C_3200);
    u_apb.expect_value(BL2_REG_VERSION, 32'h0001_0000);
    u_apb.expect_value(BL2_REG_STATUS, 32'h1, 32'h7);
    u_apb.expect_value(BL2_REG_CTRL, 32'h0);
    u_apb.expect_value(BL2_REG_HOME, 32'h0000_001e);
    u_apb.expect_value(BL2_REG_ADDR_LO_L, 32'h0);
    u_apb.expect_value(BL2_REG_ADDR_LO_H, 32'h0);
    u_apb.expect_value(BL2_REG_ADDR_HI_L, 32'h0);
    u_apb.expect_value(BL2_REG_ADDR_HI_H, 32'h400);
    u_apb.expect_value(BL2_REG_RSV_BASE_L, 32'h0);
    u_apb.expect_value(BL2_REG_RSV_SIZE_L, 32'h0);
    u_apb.expect_value(BL2_REG_RSV_WAYS, 32'h0);
    u_apb.expect_value(BL2_REG_TO_XI, 32'd512);
    u_apb.expect_value(BL2_REG_TO_MEM, 32'd2048);
    u_apb.expect_value(BL2_REG_TO_PRESP, 32'd512);
    u_apb.expect_value(BL2_REG_TO_CRESP, 32'd256);
    u_apb.expect_value(BL2_REG_TO_FRESP, 32'd4096);
    u_apb.expect_value(BL2_REG_TO_SNP, 32'd1024);
    u_apb.expect_value(BL2_REG_TO_LINK, 32'h4000_0100);
    u_apb.expect_value(BL2_REG_TO_FV, 32'd4096);
    u_apb.expect_value(BL2_REG_LIMITS, 32'h0410_1040);
    u_apb.expect_value(BL2_REG_SNP_CRD, 32'd24);
    u_apb.expect_value(BL2_REG_CORE_CAP, 32'd8);
    u_apb.expect_value(BL2_REG_PF_THRESH, 32'd8);
    u_apb.expect_value(BL2_REG_LINK_CTRL, 32'h0);
    u_apb.expect_value(BL2_REG_FENCE, 32'h0);
    u_apb.expect_value(BL2_REG_LOG_STATUS, 32'h0);
    u_apb.expect_value(BL2_REG_INT_STATUS, 32'h0);
    u_apb.expect_value(BL2_REG_INT_ENABLE, 32'h0);
    u_apb.expect_value(BL2_REG_ERR_CNT, 32'h0);

    // a write to a read-only register is ignored, an undefined address answers PSLVERR
    u_apb.access(1'b1, BL2_REG_ID, 32'h1234_5678, rdata, slverr);
    expect_equal("PSLVERR on a write to ID", slverr, 0);
    u_apb.expect_value(BL2_REG_ID, 32'h424C_3200);
    u_apb.access(1'b0, 12'h3fc, 32'h0, rdata, slverr);
    expect_equal("PSLVERR on an undefined read", slverr, 1);
    expect_equal("undefined read data", rdata, 0);

    // writable fields hold their values
    u_apb.write(BL2_REG_CORE_CAP, 32'd5);
    u_apb.expect_value(BL2_REG_CORE_CAP, 32'd5, 32'h3f);
    u_apb.write(BL2_REG_CORE_CAP, 32'd8);
    u_apb.read(BL2_REG_STATUS, value);
    expect_equal("STATUS.ENABLE xi_count0 enable", value[BL2_STATUS_ENABLE_BIT], 0);
    configure_block();
    u_apb.read(BL2_REG_STATUS, value);
    expect_equal("STATUS.ENABLE after enable", value[BL2_STATUS_ENABLE_BIT], 1);

    // registers that are written only while disabled refuse a write while enabled
    u_apb.access(1'b1, BL2_REG_HOME, 32'h0000_0015, rdata, slverr);
    expect_equal("PSLVERR on a HOME write while enabled", slverr, 1);
    u_apb.expect_value(BL2_REG_HOME, {16'b0, 8'(die_id * 8'h55), 8'd30});
    test_smoke();
  endtask

  // BACKPRESSURE ON EVERY PORT
  task automatic test_backpressure();
    line_t pool[$];
    line_t dma_writes[$];
    for (int s = 0; s < SLICES; s++)
      for (int t = 0; t < 12; t++) pool.push_back(make_line(s, 30 + t % 2, t));
    for (int s = 0; s < SLICES; s++)
      for (int t = 0; t < 4; t++) dma_writes.push_back(make_line(s, 33, t));
    u_mem.ar_ready_pct = 40;
    u_mem.aw_ready_pct = 40;
    u_mem.w_ready_pct = 50;
    u_mem.r_valid_pct = 60;
    u_mem.b_valid_pct = 50;
    for (int p = 0; p < AXIS_PORTS; p++) dma_knobs(p, 40, 40, 70);
    all_knobs(40, 50, 3, 20, 70);
    for (int c = 0; c < CORES; c++) core_random(c, pool, 120);
    for (int p = 0; p < AXIS_PORTS; p++) dma_random(p, pool, dma_writes, 60);
    wait_all_idle();
  endtask

  // DMA READ MEETING CORE FETCHES ON ONE LINE
  // The DMA read arrives while a core miss of the line waits for memory, alone or with a
  // second core's fetch queued behind the miss, and in the other order.
  task automatic test_dma_meets_miss();
    for (int round = 0; round < 6; round++) begin
      line_t line = make_line(round % SLICES, 28, 1 + round);
      int tickets[2];
      core_op_t result;
      if (round < 4) begin
        tickets[0] = core_post(1, round[0] ? CMD_FETCH_EX : CMD_FETCH_RO, line);
        repeat (8) @(posedge clk);
        tickets[1] = round >= 2 ? core_post(2, CMD_FETCH_RO, line) : 0;
        repeat (20) @(posedge clk);
        void'(dma_post_read(0, line, 8'(round)));
      end else begin
        void'(dma_post_read(0, line, 8'(round)));
        repeat (10) @(posedge clk);
        tickets[0] = core_post(1, round[0] ? CMD_FETCH_EX : CMD_FETCH_RO, line);
        tickets[1] = core_post(2, CMD_FETCH_RO, line);
      end
      core_wait(1, tickets[0], result);
      if (tickets[1] != 0) core_wait(2, tickets[1], result);
      wait_all_idle();
    end

    // the same with an exclusive fetch queued behind the miss, and further DMA reads of
    // other lines with the same ID behind the one that meets the miss
    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(round, 29, 1);
      int tickets[2];
      core_op_t result;
      tickets[0] = core_post(1, CMD_FETCH_EX, line);
      repeat (8) @(posedge clk);
      tickets[1] = core_post(2, CMD_FETCH_EX, line);
      repeat (20) @(posedge clk);
      void'(dma_post_read(0, line, 8'd0));
      if (round == 1)
        for (int i = 0; i < 6; i++) void'(dma_post_read(0, make_line(i % SLICES, 29, 2 + i), 8'd0));
      core_wait(1, tickets[0], result);
      core_wait(2, tickets[1], result);
      wait_all_idle();
    end
  endtask

  // MEMORY READ ADDRESS HELD OFF
  // Every core misses at once, on lines spread over the slices, together with DMA reads, while
  // the memory takes an address only one cycle in five. The slices' reads queue for the one
  // address channel, so a slice's read stage stays full while its LFC and its I/O trackers offer
  // more reads. Every fetch and DMA read must still be answered.
  task automatic test_mem_read_stall();
    int tickets[CORES];
    core_op_t result;
    u_mem.ar_ready_pct = 20;
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < CORES; c++)
        tickets[c] = core_post(c, round[0] ? CMD_FETCH_EX : CMD_FETCH_RO,
                               make_line(c % SLICES, 26, 1 + 32 * round + c));
      for (int i = 0; i < 8; i++)
        void'(dma_post_read(i % AXIS_PORTS, make_line(i % SLICES, 26, 17 + 32 * round + i), 8'(i)));
      for (int c = 0; c < CORES; c++) core_wait(c, tickets[c], result);
      wait_all_idle();
    end
    u_mem.ar_ready_pct = 100;
  endtask

  // STORE SENT BEFORE ITS GRANT
  // A core sends FETCH_EX and then a STORE to the same line before the grant has come
  // back. The store reaches the slice while the miss waits for memory, when the core is
  // not yet the owner, so it must be answered ERROR and change nothing.
  task automatic test_store_before_grant();
    for (int s = 0; s < SLICES; s++) begin
      line_t line = make_line(s, 27, 1);
      int tickets[2];
      core_op_t result;
      tickets[0] = core_post(3, CMD_FETCH_EX, line);
      tickets[1] = core_post(3, CMD_STORE, line, 1'b0, 32'hffff_ffff, {8{32'hbad0_0000 + 32'(s)}});
      core_wait(3, tickets[0], result);
      expect_equal("FETCH_EX status", result.status, ST_GRANT_EX);
      core_wait(3, tickets[1], result);
      expect_equal("early STORE status", result.status, ST_ERROR);
      core_expect(3, CMD_UNTOUCH, line, ST_DONE);
      core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
  endtask

  // DMA PARTIAL WRITES
  // Known strobe patterns into lines that miss, read back by a core, then into a line that
  // a core has changed and given up.
  task automatic test_dma_partial();
    lmask_t strobes[6] = '{64'h0000_0000_0000_00ff, 64'h0000_00ff_0000_0000, 64'h8000_0000_0000_0001,
                           64'h00ff_00ff_00ff_00ff, 64'hffff_ffff_0000_0000, 64'h0f0f_0f0f_0f0f_0f0f};
    logic [1:0] resp;
    for (int i = 0; i < 6; i++) begin
      line_t line = make_line(i % SLICES, 31, 1 + i);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      expect_equal($sformatf("partial write %0d response", i), resp, 0);
      core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    for (int i = 0; i < 6; i++) begin
      line_t line = make_line(i % SLICES, 32, 1 + i);
      core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(6, CMD_STORE, line, ST_DONE, 1'(i), 32'hffff_ffff, {8{$urandom}});
      core_expect(6, CMD_UNTOUCH, line, ST_DONE);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      expect_equal($sformatf("partial write %0d over a changed line response", i), resp, 0);
      core_expect(7, CMD_FETCH_RO, line, ST_GRANT_RO);
    end

    // two partial writes to one line, one after the other, before any core reads it
    for (int i = 0; i < 6; i++) begin
      line_t line = make_line(i % SLICES, 33, 1 + i);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      dma_write(0, line, random_line_data(), strobes[(i + 1) % 6], 8'(i + 1), resp);
      core_expect(8, CMD_FETCH_RO, line, ST_GRANT_RO);
    end

    // eight partial writes in flight at once to lines of one set, then read back
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 8; i++)
        void'(dma_post_write(0, make_line(round, 34, 1 + i), random_line_data(),
                             {$urandom, $urandom}, round == 0 ? 8'(i) : 8'(i % 2)));
      wait_all_idle();
      for (int i = 0; i < 8; i++) core_expect(9, CMD_FETCH_RO, make_line(round, 34, 1 + i), ST_GRANT_RO);
    end

    // a full write of a missing line, which may go straight to memory, then a partial one,
    // and the reverse
    for (int i = 0; i < 4; i++) begin
      line_t line = make_line(i, 35, 1);
      dma_write(0, line, random_line_data(), i[0] ? strobes[i] : '1, 8'(i), resp);
      dma_write(0, line, random_line_data(), i[0] ? '1 : strobes[i], 8'(i), resp);
      core_expect(10, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
  endtask

  // ILLEGAL REQUESTS BACK TO BACK
  // Undefined commands need no credit, so a core can send them in consecutive cycles. With
  // its response path held, every one of them must still get its own ERROR.
  task automatic test_illegal_burst();
    int tickets[6];
    core_op_t result;
    core_holds(6, 1'b1, 1'b0, 1'b0);
    for (int i = 0; i < 6; i++)
      tickets[i] = core_post(6, 4'(7 + i), make_line(i % SLICES, 25, 1), 1'b0, '0, '0, ILL_CMD);
    repeat (60) @(posedge clk);
    core_holds(6, 1'b0, 1'b0, 1'b0);
    for (int i = 0; i < 6; i++) begin
      core_wait(6, tickets[i], result);
      expect_equal($sformatf("undefined command %0d status", 7 + i), result.status, ST_ERROR);
    end
    core_expect(6, CMD_FETCH_RO, make_line(0, 25, 1), ST_GRANT_RO);
  endtask
