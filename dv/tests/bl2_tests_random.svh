  // RANDOM TRAFFIC
  // Plusargs: ops (requests per core), tags (lines per set), bp (ready percentage on every
  // port, 100 for none), illegal (percentage of illegal requests), dma (operations per port),
  // stray (acknowledgments with no outstanding XI, per mille of cycles), dma_no_writes and
  // dma_no_reads (leave one DMA direction out), dma_ids (AXI IDs used by DMA).
  // Two sets per slice hold more lines than ways, so victims and cast-outs are frequent.
  function automatic void random_pools(int tags, int set_base, output line_t pool[$], output line_t dma_writes[$]);
    pool.delete();
    dma_writes.delete();
    for (int s = 0; s < SLICES; s++)
      for (int t = 0; t < tags; t++) pool.push_back(make_line(s, set_base + t % 2, t));
    for (int s = 0; s < SLICES; s++)
      for (int t = 0; t < 6; t++) dma_writes.push_back(make_line(s, set_base + 2, t));
  endfunction

  line_t random_dma_lines[$];

  task automatic start_random_traffic(int set_base);
    int ops = 200;
    int tags = 40;
    int bp = 100;
    int illegal = 0;
    int dma_ops = 80;
    int stray = 0;
    int dma_ids = 4;
    bit dma_reads_off = 0;
    line_t no_lines[$];
    line_t pool[$];
    line_t dma_writes[$];
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("tags=%d", tags));
    void'($value$plusargs("bp=%d", bp));
    void'($value$plusargs("illegal=%d", illegal));
    void'($value$plusargs("dma=%d", dma_ops));
    void'($value$plusargs("stray=%d", stray));
    void'($value$plusargs("dma_ids=%d", dma_ids));
    random_pools(tags, set_base, pool, dma_writes);
    if ($test$plusargs("dma_no_writes")) dma_writes.delete();
    if ($test$plusargs("dma_no_reads")) dma_reads_off = 1;
    if (bp < 100) begin
      u_mem.ar_ready_pct = bp;
      u_mem.aw_ready_pct = bp;
      u_mem.w_ready_pct = bp;
      u_mem.r_valid_pct = bp;
      u_mem.b_valid_pct = bp;
      for (int p = 0; p < AXIS_PORTS; p++) dma_knobs(p, bp, bp, bp);
      all_knobs(bp, bp, 2, 30, bp);
    end else begin
      all_knobs(100, 100, 1, 4);
    end
    for (int c = 0; c < CORES; c++) begin
      core_random(c, pool, ops, illegal);
      `BL2_CORE(c, set_stray_rate(stray))
    end
    // each DMA port writes its own lines, so that the order of two writes to one line is
    // the order of their responses
    random_dma_lines = dma_writes;
    for (int p = 0; p < AXIS_PORTS; p++) begin
      line_t own_writes[$];
      foreach (dma_writes[i]) if (i % AXIS_PORTS == p) own_writes.push_back(dma_writes[i]);
      `BL2_DMA(p, rand_ids = dma_ids)
      if (dma_reads_off) dma_random(p, no_lines, own_writes, dma_ops);
      else dma_random(p, pool, own_writes, dma_ops);
    end
  endtask

  // The lines written by DMA are read back by one core at the end, against the model.
  task automatic read_back_dma_lines();
    foreach (random_dma_lines[i]) begin
      core_expect(CORES - 1, CMD_FETCH_RO, random_dma_lines[i], ST_GRANT_RO);
      core_expect(CORES - 1, CMD_UNTOUCH, random_dma_lines[i], ST_DONE);
    end
  endtask

  task automatic test_random();
    start_random_traffic(48);
    wait_all_idle();
    read_back_dma_lines();
  endtask

  // BLOCK RESET IN MID-TRAFFIC
  // Traffic is cut by a reset. A request is already presented when the ports open and
  // must be taken in that very cycle. Traffic then restarts on lines not touched before.
  task automatic test_reset_mid();
    line_t first_line = make_line(0, 60, 1);
    int first_id;
    core_op_t result;
    logic [31:0] value;
    bit taken_at_open = 0;

    start_random_traffic(48);
    repeat (1500) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    bl2_ref_model::block_reset();
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    u_mem.b_valid_pct = 100;
    first_id = core_post(0, CMD_FETCH_EX, first_line);
    fork
      begin
        while (!core_req_ready[0]) @(posedge clk);
        taken_at_open = core_req_valid[0];
      end
      begin
        repeat (4) @(posedge clk);
        configure_block();
      end
    join
    if (!taken_at_open)
      tb_fail("test", "no request was taken in the first cycle the core port was open");
    u_apb.read(BL2_REG_STATUS, value);
    expect_equal("STATUS.INIT_DONE", value[BL2_STATUS_INIT_DONE_BIT], 1);
    core_wait(0, first_id, result);
    expect_equal("first request after reset", result.status, ST_GRANT_EX);
    core_expect(0, CMD_STORE, first_line, ST_DONE, 1'b0, '1, {8{$urandom}});
    core_expect(1, CMD_FETCH_RO, first_line, ST_GRANT_RO);
    start_random_traffic(56);
    wait_all_idle();
    read_back_dma_lines();
  endtask

  // STREAMING MISSES
  // Sixteen cores read distinct lines as fast as their credits allow. The rate is taken in steady
  // state, over the middle half of the read data beats, so that the first memory latency and the
  // drain at the end are left out. Mode 0 reads on slice 0, mode 1 over four slices, and mode 2
  // on slice 0 with lines homed on this die under the home map of the fabric tests.
  function automatic line_t stream_line(int mode, int n, int base);
    case (mode)
      1: return make_line(n % SLICES, (n / SLICES) % SETS, base + n / (SLICES * SETS));
      2: return make_line(0, n % SETS, 4 * (base + n / SETS));
      default: return make_line(0, n % SETS, base + n / SETS);
    endcase
  endfunction

  task automatic stream_rate(input int mode, input int base, input string figure, output int percent);
    int per_core = 32;
    int tickets[$];
    int cores[$];
    int total;
    longint span;
    longint latency_sum = 0;
    wait_all_idle();
    u_mem.beat_cycles.delete();
    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < per_core; i++) begin
        tickets.push_back(core_post(c, CMD_FETCH_RO, stream_line(mode, c * per_core + i, base)));
        cores.push_back(c);
      end
    foreach (tickets[i]) begin
      core_op_t result;
      core_wait(cores[i], tickets[i], result);
      latency_sum += result.t_first - result.t_sent;
    end
    wait_all_idle();
    $display("tb: stream %s, mean %0d cycles from request taken to first beat", figure,
             latency_sum / tickets.size());
    total = u_mem.beat_cycles.size();
    expect_equal($sformatf("read beats of %s", figure), total, 2 * CORES * per_core);
    span = u_mem.beat_cycles[3 * total / 4] - u_mem.beat_cycles[total / 4];
    percent = int'((longint'(total / 2) * 100) / span);
    $display("figure %s: measured %0d %%, target 70", figure, percent);
    if (percent < 70)
      tb_fail("test", $sformatf("%s used %0d%% of the 32-byte port, target 70%%", figure, percent));
  endtask

  // Every way of slice 0 is filled changed and held by no core, so each miss of the stream that
  // follows casts out a changed, locally homed victim.
  task automatic stream_changed(input int mode, input string figure, output int percent);
    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < SETS * WAYS / CORES; i++)
        void'(core_post(c, CMD_FETCH_EX, stream_line(mode, c * (SETS * WAYS / CORES) + i, 200)));
    wait_all_idle();
    for (int c = 0; c < CORES; c++)
      for (int i = 0; i < SETS * WAYS / CORES; i++) begin
        int n = c * (SETS * WAYS / CORES) + i;
        line_t line = stream_line(mode, n, 200);
        void'(core_post(c, CMD_STORE, line, 1'b0, 32'h1, {8{32'(n)}}));
        void'(core_post(c, CMD_UNTOUCH, line));
      end
    wait_all_idle();
    stream_rate(mode, 400, figure, percent);
  endtask

  // The plusarg victims=clean or victims=changed runs one half of a stream test, so that CI can
  // leave the long changed-victim fill to make test-long.
  function automatic bit stream_half(string half);
    string chosen;
    if (!$value$plusargs("victims=%s", chosen)) return 1'b1;
    if (chosen != "clean" && chosen != "changed")
      tb_fail("test", $sformatf("victims=%s names neither half of the stream test", chosen));
    return chosen == half;
  endfunction

  task automatic test_stream();
    int percent;
    if (stream_half("clean")) begin
      stream_rate(0, 100, "stream_one_slice", percent);
      stream_rate(1, 120, "stream_four_slices", percent);
    end
    if (stream_half("changed")) stream_changed(0, "stream_changed_victims", percent);
  endtask
