  // DMA BURSTS
  localparam int IO_BURST = 8;
  localparam int WLAST_NEVER = 255;

  typedef ldata_t burst_data_t[IO_BURST];
  typedef lmask_t burst_strb_t[IO_BURST];

  function automatic burst_data_t io_random_data();
    burst_data_t data;
    foreach (data[i]) data[i] = random_line_data();
    return data;
  endfunction

  function automatic burst_strb_t io_strobes(bit partial);
    burst_strb_t strb;
    foreach (strb[i]) strb[i] = partial ? {$urandom, $urandom} : '1;
    return strb;
  endfunction

  function automatic int io_post_write(int p, line_t line, int lines, burst_data_t data, burst_strb_t strb,
                                       logic [ID_W-1:0] id, int wlast_beat = -1, bit illegal = 0);
    int op = 0;
    `BL2_DMA(p, post_burst_write_id(line, lines, data, strb, id, wlast_beat, illegal, op))
    return op;
  endfunction

  function automatic int io_post_read(int p, line_t line, int lines, logic [ID_W-1:0] id,
                                      bit illegal = 0, bit no_check = 0);
    int op = 0;
    `BL2_DMA(p, post_burst_read_id(line, lines, id, illegal, no_check, op))
    return op;
  endfunction

  task automatic io_wait(int p, int op, output logic [1:0] resp, output burst_data_t data);
    bit done = 0;
    logic user;
    while (!done) begin
      `BL2_DMA(p, take_result(op, done, resp, user, data))
      if (!done) @(posedge clk);
    end
  endtask

  // One burst at a time, so that the log holds the event of the first one.
  task automatic io_burst_write(string what, line_t line, int lines, logic [ID_W-1:0] id,
                                int wlast_beat, bit illegal);
    logic [1:0] resp;
    burst_data_t data;
    io_wait(0, io_post_write(0, line, lines, io_random_data(), io_strobes(0), id, wlast_beat, illegal),
            resp, data);
    expect_equal({what, " BRESP"}, resp, illegal ? 2 : 0);
  endtask

  task automatic io_burst_read(string what, line_t line, int lines, logic [ID_W-1:0] id, bit illegal);
    logic [1:0] resp;
    burst_data_t data;
    io_wait(0, io_post_read(0, line, lines, id, illegal), resp, data);
    expect_equal({what, " RRESP"}, resp, illegal ? 2 : 0);
  endtask

  task automatic expect_io_first(string when, int code, logic [7:0] id, logic [7:0] len);
    expect_log(when, BL2_UNIT_IO, code, 0);
    expect_reg({"LOG_SYND ", when}, BL2_REG_LOG_SYND, {16'h0, len, id});
  endtask

  task automatic expect_only_unit(string when, int unit, int count);
    int counts[16];
    foreach (counts[u]) counts[u] = 0;
    counts[unit] = count;
    expect_unit_counts(when, counts);
    expect_reg({"ERR_CNT ", when}, BL2_REG_ERR_CNT, 32'(count));
  endtask

  // Every line is read back by a single-line DMA read and by a core, each checked
  // against the reference model.
  task automatic io_read_back(line_t first, int lines, int core);
    ldata_t value;
    logic [1:0] resp;
    for (int i = 0; i < lines; i++) begin
      dma_read(0, first + line_t'(i), 8'd12, value, resp);
      expect_equal("read-back RRESP", resp, 0);
      core_expect(core, CMD_FETCH_RO, first + line_t'(i), ST_GRANT_RO);
    end
  endtask

  // 4 KB BOUNDARY
  task automatic test_dma_4k();
    line_t page_end = BASE_LINE + (line_t'(200) << 6) + line_t'(63);
    line_t first = page_end - 3;
    logic [1:0] resp;

    // known values on both sides, one line held exclusive and changed by a core
    for (int i = 0; i < 8; i++) dma_write(0, first + line_t'(i), random_line_data(), '1, 8'd1, resp);
    core_expect(3, CMD_FETCH_EX, page_end, ST_GRANT_EX);
    core_expect(3, CMD_STORE, page_end, ST_DONE, 1'b0, 32'h00ff_ff00, {8{$urandom}});
    wait_all_idle();
    clear_events();

    // bursts across the boundary
    io_burst_write("write of 2 lines across 4 KB", page_end, 2, 8'd3, -1, 1);
    expect_io_first("after a write across 4 KB", BL2_IO_EVT_WR_SHAPE, 8'd3, 8'd3);
    io_burst_write("write of 8 lines across 4 KB", first, 8, 8'd4, -1, 1);
    wait_all_idle();
    expect_only_unit("after two writes across 4 KB", BL2_UNIT_IO, 2);
    clear_events();
    io_burst_read("read of 2 lines across 4 KB", page_end, 2, 8'd5, 1);
    expect_io_first("after a read across 4 KB", BL2_IO_EVT_RD_SHAPE, 8'd5, 8'd3);
    io_burst_read("read of 4 lines across 4 KB", page_end - 1, 4, 8'd6, 1);
    wait_all_idle();
    expect_only_unit("after two reads across 4 KB", BL2_UNIT_IO, 2);

    // no access: the owner keeps its copy, and every line keeps its value
    expect_hold(3, page_end, HOLD_EX);
    io_burst_read("read of 4 lines up to the boundary", first, 4, 8'd7, 0);
    io_burst_read("read of 4 lines from the boundary", page_end + 1, 4, 8'd7, 0);
    io_burst_write("write of 4 lines up to the boundary", first, 4, 8'd4, -1, 0);
    io_read_back(first, 8, 9);
  endtask

  // WLAST EARLY AND LATE
  task automatic test_dma_wlast();
    line_t first = make_line(0, 40, 3);
    logic [1:0] resp;

    for (int i = 0; i < 4; i++) dma_write(0, first + line_t'(i), random_line_data(), '1, 8'd1, resp);
    core_expect(4, CMD_FETCH_EX, first + 1, ST_GRANT_EX);
    core_expect(4, CMD_STORE, first + 1, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
    wait_all_idle();
    clear_events();

    // WLAST on the last beat of the first line, then on the first beat of a one-line burst
    io_burst_write("write with WLAST on beat 1 of 4", first, 2, 8'd2, 1, 1);
    expect_io_first("after an early WLAST", BL2_IO_EVT_WR_SHAPE, 8'd2, 8'd3);
    io_burst_write("write with WLAST on beat 0 of 2", first + 2, 1, 8'd3, 0, 1);

    // WLAST missing on the last beat
    io_burst_write("write of 4 beats without WLAST", first, 2, 8'd2, WLAST_NEVER, 1);
    io_burst_write("write of 2 beats without WLAST", first + 1, 1, 8'd3, WLAST_NEVER, 1);
    wait_all_idle();
    expect_only_unit("after four WLAST errors", BL2_UNIT_IO, 4);
    expect_hold(4, first + 1, HOLD_EX);

    // the port keeps working, on the same IDs
    io_read_back(first, 4, 10);
    io_burst_write("write of 2 lines after the errors", first, 2, 8'd2, -1, 0);
    io_burst_write("write of 4 lines after the errors", first, 4, 8'd3, -1, 0);
    io_burst_read("read of 4 lines after the errors", first, 4, 8'd2, 0);
    io_read_back(first, 4, 11);
  endtask

  // ONE AWID ACROSS SLICES
  // Bursts of one AWID are posted back to back over eight consecutive lines, which span
  // the four slices, and overlap. Right after each B the burst's lines are read: each
  // must show that burst's value or a later one, never an earlier one.
  task automatic same_id_round(string when, line_t region, logic [ID_W-1:0] awid);
    localparam int BURSTS = 7;
    int start[BURSTS] = '{0, 2, 1, 3, 0, 5, 2};
    int lines[BURSTS] = '{4, 4, 2, 5, 8, 1, 2};
    bit partial[BURSTS] = '{0, 0, 1, 0, 1, 0, 1};
    ldata_t after[BURSTS][IO_BURST];
    ldata_t value[IO_BURST];
    burst_data_t data[BURSTS];
    burst_strb_t strb[BURSTS];
    int write_op[BURSTS];
    int read_op[BURSTS];
    logic [1:0] resp;
    burst_data_t seen;

    // a changed owner and a read-only copy make some lines slower than others
    core_expect(3, CMD_FETCH_EX, region + 2, ST_GRANT_EX);
    core_expect(3, CMD_STORE, region + 2, ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
    core_expect(4, CMD_FETCH_RO, region + 5, ST_GRANT_RO);
    core_expect(5, CMD_FETCH_RO, region + 6, ST_GRANT_RO);
    wait_all_idle();

    // expected value of every line after each burst, in acceptance order
    for (int l = 0; l < IO_BURST; l++) value[l] = bl2_ref_model::value_of(region + line_t'(l));
    for (int b = 0; b < BURSTS; b++) begin
      data[b] = io_random_data();
      strb[b] = io_strobes(partial[b]);
      for (int i = 0; i < lines[b]; i++)
        value[start[b] + i] = merge_line(value[start[b] + i], strb[b][i], data[b][i]);
      for (int l = 0; l < IO_BURST; l++) after[b][l] = value[l];
    end

    for (int b = 0; b < BURSTS; b++)
      write_op[b] = io_post_write(0, region + line_t'(start[b]), lines[b], data[b], strb[b], awid);
    for (int b = 0; b < BURSTS; b++) begin
      io_wait(0, write_op[b], resp, seen);
      expect_equal($sformatf("%s BRESP of burst %0d", when, b), resp, 0);
      read_op[b] = io_post_read(0, region + line_t'(start[b]), lines[b], 8'd9, 0, 1);
    end

    for (int b = 0; b < BURSTS; b++) begin
      io_wait(0, read_op[b], resp, seen);
      expect_equal($sformatf("%s RRESP after burst %0d", when, b), resp, 0);
      for (int i = 0; i < lines[b]; i++) begin
        int l = start[b] + i;
        int version = -1;
        for (int j = b; j < BURSTS; j++) if (seen[i] == after[j][l]) version = j;
        if (version < 0) begin
          int older = -1;
          for (int j = 0; j < b; j++) if (seen[i] == after[j][l]) older = j;
          tb_fail("test", $sformatf("%s: line %0d read right after the B of burst %0d shows %s",
                                    when, l, b, older >= 0 ? $sformatf("the value after burst %0d", older) :
                                    "no value of the acceptance order"));
        end
      end
    end
    wait_all_idle();

    // final values, through the reference model and against the acceptance order
    for (int l = 0; l < IO_BURST; l++)
      if (bl2_ref_model::value_of(region + line_t'(l)) != after[BURSTS-1][l])
        tb_fail("test", $sformatf("%s: reference model of line %0d differs from the acceptance order", when, l));
    expect_hold(3, region + 2, HOLD_NONE);
    expect_hold(4, region + 5, HOLD_NONE);
    expect_hold(5, region + 6, HOLD_NONE);
    io_burst_read({when, " read of the region"}, region, IO_BURST, 8'd10, 0);
    io_read_back(region, IO_BURST, 12);
  endtask

  // Line first is slow and line second, in the next slice, is fast: either the first has
  // an exclusive owner that acknowledges the XI late, or a partial write of it misses and
  // must read memory while the second hits. Once a read sees the second write, a read of
  // the first line issued after it must see the first write.
  task automatic same_id_slow_first(string when, line_t first, logic [ID_W-1:0] awid, bit miss);
    line_t second = first + 1;
    burst_data_t data[2];
    burst_data_t seen;
    logic [1:0] resp;
    longint start;
    bit second_seen = 0;
    int write_op[2];

    burst_strb_t strb = io_strobes(0);
    ldata_t expected;

    if (miss) begin
      core_expect(3, CMD_FETCH_RO, second, ST_GRANT_RO);
      core_expect(3, CMD_UNTOUCH, second, ST_DONE);
      strb[0] = 64'h0000_0000_ffff_0000;
    end else begin
      core_knobs(3, 100, 100, 400);
      core_expect(3, CMD_FETCH_EX, first, ST_GRANT_EX);
      core_expect(3, CMD_STORE, first, ST_DONE, 1'b1, 32'hffff_ffff, {8{$urandom}});
    end
    wait_all_idle();

    data[0] = io_random_data();
    data[1] = io_random_data();
    expected = merge_line(bl2_ref_model::value_of(first), strb[0], data[0][0]);
    write_op[0] = io_post_write(0, first, 1, data[0], strb, awid);
    write_op[1] = io_post_write(0, second, 1, data[1], io_strobes(0), awid);
    start = cycle;
    while (!second_seen && cycle - start < 3000) begin
      io_wait(0, io_post_read(0, second, 1, 8'd9, 0, 1), resp, seen);
      second_seen = seen[0] == data[1][0];
    end
    if (!second_seen) begin
      tb_fail("test", $sformatf("%s: the write of the fast line never became visible", when));
    end else begin
      $display("tb: %s: second write seen %0d cycles after the writes were posted", when, cycle - start);
      io_wait(0, io_post_read(0, first, 1, 8'd10, 0, 1), resp, seen);
      if (seen[0] != expected)
        tb_fail("test", $sformatf("%s: a read of the slow line issued after the fast line showed its write does not see the older write of the same AWID", when));
    end
    for (int b = 0; b < 2; b++) begin
      io_wait(0, write_op[b], resp, seen);
      expect_equal($sformatf("%s BRESP of burst %0d", when, b), resp, 0);
    end
    core_knobs(3, 100, 100, 1);
    io_read_back(first, 2, 12);
  endtask

  task automatic test_dma_same_id();
    same_id_round("unloaded", make_line(0, 44, 5), 8'd6);
    dma_knobs(0, 60, 40, 70);
    same_id_round("with B and R held", make_line(0, 46, 5), 8'd6);
    dma_knobs(0, 100, 100, 100);
    same_id_slow_first("slow XI acknowledgment", make_line(0, 48, 5), 8'd6, 0);
    same_id_slow_first("partial write that misses", make_line(0, 50, 5), 8'd6, 1);
  endtask

  // MEMORY WRITE ERROR
  // Sixteen changed lines fill one set and a seventeenth miss casts one of them out. Every
  // one of the sixteen has a write error armed, so whichever is chosen meets it.
  task automatic write_error_round(string when, int set, logic [1:0] error, int failures);
    line_t lines[WAYS + 1];
    line_t victim;
    bit found = 0;
    longint start;

    // Core numbers are taken modulo CORES, so that the round also runs on the layout build.
    for (int t = 0; t <= WAYS; t++) lines[t] = make_line(2, set, t);
    for (int t = 0; t < WAYS; t++) begin
      core_expect(5 % CORES, CMD_FETCH_EX, lines[t], ST_GRANT_EX);
      core_expect(5 % CORES, CMD_STORE, lines[t], ST_DONE, t[0], 32'hffff_ffff, {8{$urandom}});
    end
    wait_all_idle();
    for (int t = 0; t < WAYS; t++) u_mem.set_write_error(lines[t], error, failures);
    clear_events();

    core_expect(6 % CORES, CMD_FETCH_RO, lines[WAYS], ST_GRANT_RO);
    start = cycle;
    while (!found && cycle - start < 4000) begin
      for (int t = 0; t < WAYS; t++)
        if (!found && u_mem.write_error_left[lines[t]] != failures) begin
          found = 1;
          victim = lines[t];
        end
      if (!found) @(posedge clk);
    end
    if (!found) begin
      tb_fail("test", $sformatf("%s: no cast-out of the set reached memory", when));
      return;
    end
    for (int t = 0; t < WAYS; t++) if (lines[t] != victim) u_mem.write_error_left[lines[t]] = 0;

    // allow for retries
    start = cycle;
    while (!u_mem.idle() && cycle - start < 4000) @(posedge clk);
    repeat (200) @(posedge clk);
    // a retried write may log again, so the overflow bit is not compared
    expect_reg({"LOG_STATUS ", when}, BL2_REG_LOG_STATUS,
               (32'(BL2_HOME_EVT_WR_RESP) << BL2_LOG_CODE_LSB) | (32'(BL2_UNIT_HOME) << BL2_LOG_UNIT_LSB) | 32'h1,
               32'hfff3);
    expect_reg({"LOG_SYND ", when}, BL2_REG_LOG_SYND, 32'(error) << 8, 32'h300);

    if (failures == 1) begin
      if (u_mem.peek(victim) != bl2_ref_model::value_of(victim))
        tb_fail("test", $sformatf("%s: memory does not hold the changed %s after one failed write",
                                  when, bl2_ref_model::lname(victim)));
      core_expect(7 % CORES, CMD_FETCH_RO, victim, ST_GRANT_RO);
    end else begin
      logic [1:0] resp;
      ldata_t value;
      bl2_ref_model::mark_poison(victim);
      core_expect(7 % CORES, CMD_FETCH_RO, victim, ST_POISON);
      g_dma[0].u_bfm.expect_error[victim] = 1'b1;
      dma_read(0, victim, 8'd11, value, resp);
      expect_equal({when, " DMA RRESP of the lost line"}, resp, 2);
    end
    u_mem.write_error_left[victim] = 0;
  endtask

  task automatic test_mem_write_error();
    write_error_round("one failed cast-out write", 33, 2'b10, 1);
    write_error_round("cast-out write failing every time", 34, 2'b11, 1000);
  endtask

  // LATE MEMORY READ
  // TO_MEM is 800, so the first expiry falls between 600 and 800 cycles after the read and
  // the second between 1200 and 1600. Reads of the same slice follow, one at a time, until
  // one is issued with the timed-out read's ID, and each is checked by the reference model.
  task automatic late_read_round(string when, line_t line, int delay, bit after_free);
    longint start;
    longint taken;
    logic [7:0] late_id;
    bit reused = 0;

    clear_events();
    u_mem.set_read_delay(line, delay);
    bl2_ref_model::mark_poison(line);
    start = cycle;
    core_expect(2, CMD_FETCH_RO, line, ST_POISON);
    taken = cycle - start;
    if (taken < 600 || taken > 800 + 40)
      tb_fail("test", $sformatf("%s: POISON after %0d cycles, TO_MEM 800 allows 600 to 840", when, taken));
    late_id = u_mem.last_arid[line];
    expect_log(when, BL2_UNIT_HOME, BL2_HOME_EVT_RD_TIMEOUT, 0);
    expect_reg({"LOG_SYND ", when}, BL2_REG_LOG_SYND, {22'h0, 2'b00, late_id}, 32'h3ff);

    // reads start once the second expiry has passed, so that none waits past TO_MEM
    // behind the late data of its ID
    if (after_free) while (cycle - start < 1650) @(posedge clk);
    for (int n = 0; n < 64 && !reused; n++) begin
      line_t other = make_line(1, n % 60, 8 + n / 60 + (after_free ? 2 : 0));
      core_expect(8 % CORES, CMD_FETCH_RO, other, ST_GRANT_RO);
      if (u_mem.last_arid.exists(other) && u_mem.last_arid[other] == late_id &&
          u_mem.read_done_cycle.exists(line))
        reused = 1;
    end
    if (!reused)
      tb_fail("test", $sformatf("%s: no later read used ID 0x%02h after the late data", when, late_id));

    start = cycle;
    while (!u_mem.read_done_cycle.exists(line) && cycle - start < 4000) @(posedge clk);
    if (!u_mem.read_done_cycle.exists(line)) tb_fail("test", $sformatf("%s: the late data never left memory", when));
    wait_all_idle();
    repeat (100) @(posedge clk);
    expect_only_unit(when, BL2_UNIT_HOME, after_free ? 3 : 1);
  endtask

  task automatic test_mem_late_read();
    u_apb.write(BL2_REG_TO_MEM, 32'd800);
    late_read_round("data between the two expiries", make_line(1, 61, 1), 880, 0);
    late_read_round("data after the ID was freed", make_line(1, 62, 1), 1880, 1);
    u_apb.write(BL2_REG_TO_MEM, BL2_TO_MEM_RESET);
  endtask

  // DMA ADDRESS RANGE
  // The legal range is narrowed to 64 tags above BASE_LINE and a window of 16 lines is
  // placed above it, so that a DMA just outside either bound, and just outside the window,
  // can be compared with one just inside.
  task automatic range_access(string what, line_t line, bit write, logic [7:0] id, logic [1:0] expected);
    logic [1:0] resp;
    burst_data_t data;
    burst_strb_t strb = io_strobes(0);
    int unsigned reads = u_mem.n_reads;
    int unsigned writes = u_mem.n_writes;
    if (expected != 0) g_dma[0].u_bfm.expect_error[line] = 1'b1;
    data = io_random_data();
    if (write) io_wait(0, io_post_write(0, line, 1, data, strb, id), resp, data);
    else io_wait(0, io_post_read(0, line, 1, id), resp, data);
    expect_equal({what, write ? " BRESP" : " RRESP"}, resp, expected);
    if (expected != 0) begin
      wait_all_idle();
      expect_equal({what, ": memory reads"}, u_mem.n_reads - reads, 0);
      expect_equal({what, ": memory writes"}, u_mem.n_writes - writes, 0);
      if (u_mem.mem.exists(line)) tb_fail("test", $sformatf("%s: the line reached memory", what));
    end
  endtask

  task automatic test_dma_range();
    line_t low = make_line(0, 0, 64);
    line_t high = make_line(0, 0, 128);
    line_t window = make_line(0, 0, 160);

    u_apb.write(BL2_REG_CTRL, 32'h0);
    u_apb.write(BL2_REG_ADDR_LO_L, low[31:0]);
    u_apb.write(BL2_REG_ADDR_LO_H, 32'(low[41:32]));
    u_apb.write(BL2_REG_ADDR_HI_L, high[31:0]);
    u_apb.write(BL2_REG_ADDR_HI_H, 32'(high[41:32]));
    window_configure(window, 42'd16, 16'h8000);
    clear_events();

    // first refusal, checked in the log
    range_access("read below ADDR_LO", low - 1, 0, 8'd21, 2'b11);
    expect_log("after a read below ADDR_LO", BL2_UNIT_IO, BL2_IO_EVT_RANGE, 1'b0);
    expect_log_addr("after a read below ADDR_LO", {low - 1, 6'b0});
    expect_reg("LOG_SYND after a read below ADDR_LO", BL2_REG_LOG_SYND, {16'h0, 8'd1, 8'd21});  // AxLEN, AxID

    range_access("write at ADDR_HI", high, 1, 8'd22, 2'b11);
    range_access("read above ADDR_HI", high + 5, 0, 8'd23, 2'b11);
    range_access("write below the window", window - 1, 1, 8'd24, 2'b11);
    range_access("write past the window", window + 16, 1, 8'd25, 2'b11);
    wait_all_idle();
    expect_only_unit("after five accesses out of range", BL2_UNIT_IO, 5);
    expect_log("after five accesses out of range", BL2_UNIT_IO, BL2_IO_EVT_RANGE, 1'b1);

    // inside the bounds
    range_access("write at ADDR_LO", low, 1, 8'd26, 2'b00);
    range_access("read at ADDR_LO", low, 0, 8'd26, 2'b00);
    range_access("write below ADDR_HI", high - 1, 1, 8'd27, 2'b00);
    range_access("write in the window", window + 15, 1, 8'd28, 2'b00);
    range_access("read in the window", window + 15, 0, 8'd28, 2'b00);
    wait_all_idle();
    expect_only_unit("after accesses in range", BL2_UNIT_IO, 5);
  endtask

  // DMA READ OF A HOT LINE
  // Eight cores fetch and store one line at random while sixteen DMA reads of it are made.
  // Every read is checked by the reference model and must complete.
  task automatic test_dma_hot_read();
    line_t line = make_line(3, 20, 1);
    line_t pool[$] = '{line};
    longint worst = 0;
    int under_traffic = 0;
    ldata_t value;
    logic [1:0] resp;

    for (int c = 0; c < 8; c++) core_random(c, pool, 40, 0, 80);
    for (int n = 0; n < 16; n++) begin
      longint start = cycle;
      if (!all_cores_idle()) under_traffic++;
      dma_read(0, line, 8'(n % 4), value, resp);
      expect_equal($sformatf("RRESP of hot read %0d", n), resp, 0);
      if (cycle - start > worst) worst = cycle - start;
      repeat ($urandom_range(0, 12)) @(posedge clk);
    end
    $display("tb: worst DMA read of the hot line took %0d cycles", worst);
    if (under_traffic < 12)
      tb_fail("test", $sformatf("only %0d of 16 hot reads were issued while the cores were storing", under_traffic));
    wait_all_idle();
  endtask

`ifndef BL2_TB_UP
  // DMA OVER THE FABRIC
  // Every round checks the data by the reference model, the snoops the remote dies saw,
  // and whether local memory was used.
  task automatic test_dma_remote_home();
    int unsigned counts[4];
    int unsigned reads;
    ldata_t value;
    logic [1:0] resp;
    fabric_start(3'b111);
    for (int home = 1; home <= LINKS; home++) begin
      line_t line = fab_line(home, 40, 0, home);
      line_t written = fab_line(home, 41, 0, home);

      save_snoops(counts);
      reads = u_mem.n_reads;
      dma_read(0, line, 8'd1, value, resp);
      expect_equal($sformatf("RRESP of a line homed on die %0d", home), resp, 0);
      expect_snooped($sformatf("DMA read of a line homed on die %0d", home), counts, 3'b111);
      expect_equal($sformatf("local memory reads for a line homed on die %0d", home), u_mem.n_reads - reads, 0);

      save_snoops(counts);
      dma_write(0, written, random_line_data(), '1, 8'd2, resp);
      expect_equal($sformatf("BRESP of a line homed on die %0d", home), resp, 0);
      expect_snooped($sformatf("DMA write of a line homed on die %0d", home), counts, 3'b111);
      core_expect(home, CMD_FETCH_RO, written, ST_GRANT_RO);
      for (int d = 1; d <= LINKS; d++) expect_die_state(d, line, bl2_rdie_pkg::S_INV);
    end
    wait_all_idle();
    fabric_report();
  endtask

  task automatic test_dma_remote_held();
    int unsigned counts[4];
    ldata_t value;
    logic [1:0] resp;
    fabric_start(3'b111);

    // read of a line homed here that die 1 holds changed, and of one homed on die 3 that die 2 holds
    begin
      line_t lines[2] = '{fab_line(0, 42, 0, 0), fab_line(1, 42, 0, 3)};
      int holders[2] = '{1, 2};
      for (int i = 0; i < 2; i++) begin
        die_owns(holders[i], lines[i], bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
        save_snoops(counts);
        dma_read(0, lines[i], 8'd3, value, resp);
        expect_equal($sformatf("RRESP of a line held by die %0d", holders[i]), resp, 0);
        expect_snooped($sformatf("DMA read of a line held by die %0d", holders[i]), counts, 3'b111);
        expect_die_state(holders[i], lines[i], bl2_rdie_pkg::S_IM_EX_CH);
      end
    end

    // whole-line write of a line that die 3 holds with a core owner
    begin
      line_t line = fab_line(2, 42, 0, 0);
      die_owns(3, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
      dma_write(0, line, random_line_data(), '1, 8'd4, resp);
      expect_equal("BRESP of a line held by die 3", resp, 0);
      expect_die_state_soon(3, line, bl2_rdie_pkg::S_INV);
      core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    wait_all_idle();
    fabric_report();
  endtask

  // Die 2 holds the line IM_EX_CH with bytes of its own. A partial write must take the
  // line with its data, merge the strobed bytes, keep the rest, and leave the line
  // exclusive and changed here: a local fetch then sends no snoop, and die 1's read gets
  // the merged line from this die.
  task automatic test_dma_remote_partial();
    int unsigned counts[4];
    int result;
    logic [1:0] resp;
    fabric_start(3'b111);
    for (int home = 0; home < 2; home++) begin
      line_t line = fab_line(home, 43, 0, home == 0 ? 0 : 3);
      die_owns(2, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      dma_write(0, line, random_line_data(), 64'h0000_ffff_0000_00ff, 8'd5, resp);
      expect_equal("BRESP of a partial write to a line held IM_EX_CH by die 2", resp, 0);
      expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);

      save_snoops(counts);
      core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
      for (int d = 1; d <= LINKS; d++)
        expect_equal($sformatf("snoops at die %0d for a fetch of the written line", d), die_snoops(d) - counts[d], 0);
      core_expect(6, CMD_UNTOUCH, line, ST_DONE);
      wait_all_idle();
      die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
      if (result != bl2_rdie_pkg::R_IM_HIT && result != bl2_rdie_pkg::R_IM_HIT_XI)
        tb_fail("test", $sformatf("die 1's read of the written line combined as %0d, expected an IM Hit from this die", result));
    end
    wait_all_idle();
    fabric_report();
  endtask
`endif
