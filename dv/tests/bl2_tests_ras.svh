  // DMA BUFFER WINDOW
  // Two reserved ways, 14 and 15, hold a window of two ways' worth of lines. Window line n
  // is at line address base + n, and the base is aligned to SLICES x SETS lines, so a window
  // line sits in the slice and set of its own address.
  localparam logic [15:0] WINDOW_WAYS = 16'hC000;
  localparam int WINDOW_WAY_COUNT = 2;
  localparam int WINDOW_SET = 9;

  task automatic window_configure(line_t base, line_t size, logic [15:0] ways);
    logic [31:0] status;
    u_apb.write(BL2_REG_CTRL, 32'h0);
    u_apb.write(BL2_REG_RSV_BASE_L, base[31:0]);
    u_apb.write(BL2_REG_RSV_BASE_H, 32'(base[41:32]));
    u_apb.write(BL2_REG_RSV_SIZE_L, size[31:0]);
    u_apb.write(BL2_REG_RSV_SIZE_H, 32'(size[41:32]));
    u_apb.write(BL2_REG_RSV_WAYS, 32'(ways));
    expect_reg("RSV_BASE_L", BL2_REG_RSV_BASE_L, base[31:0]);
    expect_reg("RSV_BASE_H", BL2_REG_RSV_BASE_H, 32'(base[41:32]));
    expect_reg("RSV_SIZE_L", BL2_REG_RSV_SIZE_L, size[31:0]);
    expect_reg("RSV_SIZE_H", BL2_REG_RSV_SIZE_H, 32'(size[41:32]));
    expect_reg("RSV_WAYS", BL2_REG_RSV_WAYS, 32'(ways));
    u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);

    // The walk over added ways is reported in STATUS bit 11 (RSV_BUSY), which the register
    // header does not name yet. It reads 0 where no walk is built.
    for (int n = 0; n < 20000; n++) begin
      u_apb.read(BL2_REG_STATUS, status);
      if (!status[11]) break;
    end
    if (status[11]) tb_fail("test", "STATUS.RSV_BUSY still high 20000 reads after RSV_WAYS was written");
  endtask

  task automatic test_dma_window();
    int per_way = SLICES * SETS;
    line_t base = make_line(0, 0, 1000);
    int picks[$] = '{0, 1, 2, 3, 4 * WINDOW_SET, per_way + 4 * WINDOW_SET, per_way - 1, 2 * per_way - 1};
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned reads_refetch;
    int counts[16] = '{default: 0};
    logic [1:0] resp;
    ldata_t value;
    burst_data_t burst;
    logic [47:0] window_addr;

    window_configure(base, line_t'(WINDOW_WAY_COUNT * per_way), WINDOW_WAYS);
    wait_all_idle();
    reads_before = u_mem.n_reads;
    writes_before = u_mem.n_writes;

    // whole lines, then partial writes over them
    foreach (picks[i]) begin
      dma_write(0, base + line_t'(picks[i]), random_line_data(), '1, 8'd1, resp);
      expect_equal($sformatf("BRESP of window line %0d", picks[i]), resp, 0);
    end
    for (int i = 0; i < 3; i++) begin
      dma_write(0, base + line_t'(picks[i]), random_line_data(), {$urandom, $urandom}, 8'd2, resp);
      expect_equal($sformatf("BRESP of a partial write to window line %0d", picks[i]), resp, 0);
    end

    // reads are checked by the DMA master against the written values
    foreach (picks[i]) begin
      dma_read(0, base + line_t'(picks[i]), 8'd3, value, resp);
      expect_equal($sformatf("RRESP of window line %0d", picks[i]), resp, 0);
    end

    // a burst of four lines across the four slices
    io_wait(0, io_post_write(0, base + 8, 4, io_random_data(), io_strobes(0), 8'd4), resp, burst);
    expect_equal("BRESP of a four-line window burst", resp, 0);
    io_wait(0, io_post_read(0, base + 8, 4, 8'd5), resp, burst);
    expect_equal("RRESP of a four-line window burst", resp, 0);

    // the window never reaches memory
    expect_equal("memory reads for window accesses", u_mem.n_reads - reads_before, 0);
    expect_equal("memory writes for window accesses", u_mem.n_writes - writes_before, 0);
    foreach (picks[i])
      if (u_mem.mem.exists(base + line_t'(picks[i])))
        tb_fail("test", $sformatf("window line %0d was written to memory", picks[i]));

    // core requests into the window are refused and logged
    clear_events();
    window_addr = {base + line_t'(4 * WINDOW_SET), 6'b0};
    `BL2_CORE(5, reserved_addr = window_addr)
    core_expect(5, CMD_FETCH_RO, base, ST_ERROR, 1'b0, '0, '0, ILL_RSV);
    expect_log("after a core fetch in the window", BL2_UNIT_CIF, BL2_CIF_EVT_RSV, 1'b0);
    expect_log_addr("after a core fetch in the window", {base + line_t'(4 * WINDOW_SET), 6'b0});
    core_expect(5, CMD_FETCH_EX, base, ST_ERROR, 1'b1, '0, '0, ILL_RSV);
    counts[BL2_UNIT_CIF] = 2;
    expect_unit_counts("after two core fetches in the window", counts);
    expect_reg("ERR_CNT after two core fetches in the window", BL2_REG_ERR_CNT, 32'd2);

    // Sixteen lines into a set with fourteen usable ways: at least two are pushed out, so a
    // second pass over them must read memory again, and the window lines of the set survive.
    for (int t = 1; t <= WAYS; t++) core_expect(6, CMD_FETCH_RO, make_line(0, WINDOW_SET, t), ST_GRANT_RO);
    wait_all_idle();
    reads_refetch = u_mem.n_reads;
    for (int t = 1; t <= WAYS; t++) core_expect(7, CMD_FETCH_RO, make_line(0, WINDOW_SET, t), ST_GRANT_RO);
    if (u_mem.n_reads - reads_refetch < WAYS - 14)
      tb_fail("test", $sformatf("%0d memory reads for 16 lines of a set with 2 reserved ways, at least %0d expected",
                                u_mem.n_reads - reads_refetch, WAYS - 14));
    dma_read(0, base + line_t'(4 * WINDOW_SET), 8'd6, value, resp);
    expect_equal("RRESP of window way 0 after core misses in its set", resp, 0);
    dma_read(0, base + line_t'(per_way + 4 * WINDOW_SET), 8'd6, value, resp);
    expect_equal("RRESP of window way 1 after core misses in its set", resp, 0);
    foreach (picks[i])
      if (u_mem.mem.exists(base + line_t'(picks[i])))
        tb_fail("test", $sformatf("window line %0d was written to memory after core misses", picks[i]));
  endtask

  // POISON CARRIED THROUGH THE CACHE
  // A fill poisoned by RUSER is read by DMA, merged into by a partial DMA write, cast out
  // with WUSER, read poisoned again from memory, and cleared by a whole-line write.
  task automatic poison_read(string when, line_t line, logic [7:0] id);
    int op;
    bit done = 0;
    logic [1:0] resp;
    logic user;
    burst_data_t data;
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    op = io_post_read(0, line, 1, id);
    while (!done) begin
      g_dma[0].u_bfm.take_result(op, done, resp, user, data);
      if (!done) @(posedge clk);
    end
    expect_equal({when, ": RRESP"}, resp, 2);
    expect_equal({when, ": RUSER"}, user, 1);
  endtask

  task automatic test_dma_poison();
    line_t line = make_line(1, 12, 1);
    lmask_t strobes = 64'h00ff_0000_ffff_0f00;
    ldata_t written = random_line_data();
    ldata_t stored;
    burst_data_t data;
    burst_strb_t strb;
    logic [1:0] resp;
    longint start;

    // poisoned fill
    u_mem.poisoned[line] = 1'b1;
    bl2_ref_model::mark_poison(line);
    core_expect(2, CMD_FETCH_RO, line, ST_POISON);
    wait_all_idle();

    // DMA read, logged once as a failed line
    clear_events();
    poison_read("DMA read of a poisoned line", line, 8'd5);
    expect_log("after a DMA read of a poisoned line", BL2_UNIT_IO, BL2_IO_EVT_LINE_FAIL, 1'b0);
    expect_reg("LOG_SYND after a DMA read of a poisoned line", BL2_REG_LOG_SYND, {16'h0, 8'd1, 8'd5});  // AxLEN, AxID
    expect_only_unit("after a DMA read of a poisoned line", BL2_UNIT_IO, 1);

    // partial write: merged, still poisoned, SLVERR
    data[0] = written;
    strb[0] = strobes;
    io_wait(0, io_post_write(0, line, 1, data, strb, 8'd6), resp, data);
    expect_equal("BRESP of a partial write into a poisoned line", resp, 2);
    bl2_ref_model::dma_write_done(line, strobes, written);
    core_expect(3, CMD_FETCH_RO, line, ST_POISON);
    wait_all_idle();

    // Memory's own poison flag is dropped first, so that only a write with WUSER set
    // marks the line again. The line is changed, so pushing it out of its set writes it.
    u_mem.poisoned[line] = 1'b0;
    for (int t = 2; t < WAYS + 6; t++) begin
      core_expect(4, CMD_FETCH_RO, make_line(1, 12, t), ST_GRANT_RO);
    end
    start = cycle;
    while (!u_mem.mem.exists(line) && cycle - start < 4000) @(posedge clk);
    if (!u_mem.mem.exists(line)) begin
      tb_fail("test", "the changed poisoned line was never written to memory");
    end else begin
      wait_all_idle();
      stored = u_mem.peek(line);
      if (!u_mem.poisoned[line]) tb_fail("test", "the cast-out of a poisoned line was written without WUSER");
      if (merge_line(stored, strobes, written) != stored)
        tb_fail("test", "the cast-out of a poisoned line lost the bytes of the partial DMA write");
    end

    // poisoned again from memory
    core_expect(5, CMD_FETCH_RO, line, ST_POISON);
    poison_read("DMA read after the cast-out", line, 8'd7);

    // a whole-line write clears the poison
    g_dma[0].u_bfm.expect_error.delete(line);
    data[0] = random_line_data();
    strb[0] = '1;
    io_wait(0, io_post_write(0, line, 1, data, strb, 8'd8), resp, data);
    expect_equal("BRESP of a whole-line write into a poisoned line", resp, 0);
    bl2_ref_model::clear_poison(line);
    core_expect(6, CMD_FETCH_RO, line, ST_GRANT_RO);
    dma_read(0, line, 8'd9, stored, resp);
    expect_equal("RRESP after the poison was cleared", resp, 0);
  endtask

  // LINE DELETE
  // Named here from the register table of the Line delete section rather than from the
  // register header, so that a slip in the header does not pass unseen.
  localparam logic [11:0] REG_DEL_CTRL = 12'h07C;
  localparam int STATUS_DEL_BUSY_BIT = 3;
  localparam int STATUS_DEL_DONE_BIT = 10;
  localparam int DELETE_LIMIT = 3000;

  // One delete, started and waited for. Returns 0 when the block refused it or never finished.
  task automatic delete_entry(string when, int slice, int set, int way, output bit ok);
    logic [31:0] status;
    logic [31:0] rdata;
    logic slverr;
    longint start;
    ok = 0;
    u_apb.access(1'b1, REG_DEL_CTRL, {1'b1, 13'b0, 2'(slice), 12'(set), 4'(way)}, rdata, slverr);
    if (slverr) begin
      tb_fail("test", $sformatf("%s: DEL_CTRL START for slice %0d set %0d way %0d answered PSLVERR", when, slice, set, way));
      return;
    end
    start = cycle;
    do u_apb.read(BL2_REG_STATUS, status);
    while ((status[STATUS_DEL_BUSY_BIT] || !status[STATUS_DEL_DONE_BIT]) && cycle - start < DELETE_LIMIT);
    if (status[STATUS_DEL_BUSY_BIT] || !status[STATUS_DEL_DONE_BIT]) begin
      tb_fail("test", $sformatf("%s: delete of slice %0d set %0d way %0d not done after %0d cycles (STATUS 0x%0h)",
                                when, slice, set, way, DELETE_LIMIT, status));
      return;
    end
    ok = 1;
  endtask

  // The way of a line cannot be seen at the ports, so the ways of its set are deleted one at
  // a time until the line is seen to leave: its cast-out reaches memory, or a DMA read, which
  // allocates nothing, reads memory. Returns the number of deletes made, or 0 when a delete
  // failed. A read of a line still in the posted write buffer is served from the buffer, which
  // is why a cast-out is looked for first.
  task automatic delete_line(string when, line_t line, output int deletes);
    int slice = int'(line[SLICE_W-1:0]);
    int set = int'(line[SLICE_W +: SET_W]);
    ldata_t value;
    logic [1:0] resp;
    bit ok;
    int unsigned writes = u_mem.n_writes;
    deletes = 0;
    for (int way = 0; way < WAYS; way++) begin
      int unsigned reads;
      delete_entry(when, slice, set, way, ok);
      if (!ok) begin
        deletes = 0;
        return;
      end
      deletes++;
      wait_all_idle();
      repeat (100) @(posedge clk);
      if (u_mem.n_writes != writes) return;
      reads = u_mem.n_reads;
      dma_read(0, line, 8'd14, value, resp);
      expect_equal({when, ": RRESP"}, resp, 0);
      if (u_mem.n_reads != reads) return;
    end
    tb_fail("test", $sformatf("%s: %s still answered from the cache after all 16 ways of its set were deleted",
                              when, bl2_ref_model::lname(line)));
  endtask

  task automatic test_line_delete();
    line_t clean = make_line(0, 14, 1);
    line_t changed = make_line(1, 14, 1);
    line_t held = make_line(2, 14, 1);
    int deletes;
    int xi_before;
    int unsigned writes;

    // clean, no core copy: leaves silently
    core_expect(0, CMD_FETCH_RO, clean, ST_GRANT_RO);
    core_expect(0, CMD_UNTOUCH, clean, ST_DONE);
    wait_all_idle();
    writes = u_mem.n_writes;
    delete_line("clean line", clean, deletes);
    if (deletes == 0) return;
    expect_equal("memory writes for a deleted clean line", u_mem.n_writes - writes, 0);
    core_expect(1, CMD_FETCH_RO, clean, ST_GRANT_RO);

    // changed, no core copy: cast out
    core_expect(2, CMD_FETCH_EX, changed, ST_GRANT_EX);
    core_expect(2, CMD_STORE, changed, ST_DONE, 1'b1, 32'h0f0f_ff00, {8{$urandom}});
    core_expect(2, CMD_UNTOUCH, changed, ST_DONE);
    wait_all_idle();
    delete_line("changed line", changed, deletes);
    if (deletes == 0) return;
    if (u_mem.peek(changed) != bl2_ref_model::value_of(changed))
      tb_fail("test", "memory does not hold the stored bytes of a deleted changed line");
    core_expect(3, CMD_FETCH_RO, changed, ST_GRANT_RO);

    // changed and held exclusive by a core: invalidated, then cast out
    core_expect(4, CMD_FETCH_EX, held, ST_GRANT_EX);
    core_expect(4, CMD_STORE, held, ST_DONE, 1'b0, 32'hffff_0000, {8{$urandom}});
    wait_all_idle();
    xi_before = core_xi_count(4, held);
    delete_line("core-held line", held, deletes);
    if (deletes == 0) return;
    expect_equal("XIs to the owner of a deleted line", core_xi_count(4, held) - xi_before, 1);
    expect_hold(4, held, HOLD_NONE);
    if (u_mem.peek(held) != bl2_ref_model::value_of(held))
      tb_fail("test", "memory does not hold the stored bytes of a deleted core-held line");
    core_expect(5, CMD_FETCH_RO, held, ST_GRANT_RO);
  endtask

  // Every way of a fresh set is deleted while a miss into it waits 600 cycles for memory.
  // The miss must complete with its data, and the line it installed must then be flushed
  // from its core as well. Nothing else uses the set afterwards, since no way of it is left.
  task automatic test_line_delete_miss();
    line_t line = make_line(3, 15, 1);
    int ticket;
    int xi_before = core_xi_count(6, line);
    core_op_t result;
    bit ok;

    u_mem.set_read_delay(line, 600);
    ticket = core_post(6, CMD_FETCH_RO, line);
    repeat (60) @(posedge clk);
    for (int way = 0; way < WAYS; way++) begin
      delete_entry("delete during a miss", 3, 15, way, ok);
      if (!ok) break;
    end
    core_wait(6, ticket, result);
    expect_equal("status of the miss met by deletes", result.status, ST_GRANT_RO);
    if (!ok) return;
    wait_all_idle();
    expect_equal("XIs after the miss's line was deleted", core_xi_count(6, line) - xi_before, 1);
    expect_hold(6, line, HOLD_NONE);
  endtask
