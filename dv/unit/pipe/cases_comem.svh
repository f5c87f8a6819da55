  // WRITE-BACK CAST-OUT FROM ANOTHER DIE
  // A snooper's poisoned write-back is never installed. A master copy here keeps the line
  // (RC_FILLED, no write), a read-only copy or a miss sends it to memory (RC_NO_WAY) even with
  // an invalid way in the set, and a tracker on the line or IOLOCK refuses it.
  task automatic pass_cin(int trk, line_t line, bit writeback, output int grant);
    @(negedge clk);
    fsnp_cin_valid = 1'b1;
    fsnp_cin_trk = 6'(trk);
    fsnp_cin_line = line;
    fsnp_cin_writeback = writeback;
    #1;
    while (!pipe_cin_ready) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 fsnp_cin_valid = 1'b0;
    fsnp_cin_writeback = 1'b0;
  endtask

  function automatic int free_ways(int set);
    int free = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (!way_used[set][way] && !way_deleted[set][way] && !ras_rsv_ways[way]) free++;
    end
    return free;
  endfunction

  task automatic writeback_case();
    int set = -1;
    line_t master;
    line_t shared;
    line_t absent;
    line_t locked;
    int grant;

    // an empty set, so that one way stays invalid
    for (int s = SETS - 1; s >= 0 && set < 0; s--) begin
      if (free_ways(s) == WAYS) set = s;
    end
    checks++;
    if (set < 0) begin
      fail("write-back case: no empty set");
      return;
    end
    master = make_line(600, set);
    shared = make_line(601, set);
    absent = make_line(602, set);
    locked = make_line(603, set);

    op_fetch(1, 1, CMD_FETCH_RO, master, 0);
    op_fetch(2, 2, CMD_FETCH_RO, shared, 0);
    op_fetch(3, 3, CMD_FETCH_RO, locked, 0);
    set_entry(master, DS_IM_MC_RO_CH, CORES'(1 << 1));
    set_entry(shared, DS_MC_RO, CORES'(1 << 2));
    set_entry(locked, DS_IOLOCK, '0);

    // kept or sent to memory
    pass_cin(0, master, 1'b1, grant);
    expect_code("write-back of a line held IM_MC_RO_CH", PC_CO * 64 + 0, grant, RC_FILLED);
    pass_cin(1, shared, 1'b1, grant);
    expect_code("write-back of a line held MC_RO", PC_CO * 64 + 1, grant, RC_NO_WAY);
    checks++;
    if (lines.exists(absent) || free_ways(set) != 1) fail("write-back case: expected one invalid way");
    pass_cin(0, absent, 1'b1, grant);
    expect_code("write-back of a line not held, set with an invalid way", PC_CO * 64 + 0, grant, RC_NO_WAY);

    // refused
    pass_cin(1, locked, 1'b1, grant);
    expect_code("write-back of a line under IOLOCK", PC_CO * 64 + 1, grant, RC_CONFLICT);
    set_act(5, 1'b1, shared);
    pass_cin(0, shared, 1'b1, grant);
    expect_code("write-back of a line held by a fetch tracker", PC_CO * 64 + 0, grant, RC_CONFLICT);
    set_act(5, 1'b0, '0);

    // The entries are as they were, and the absent line still misses.
    set_entry(locked, DS_MC_RO, '0);
    op_fetch(4, 0, CMD_FETCH_RO, master, 0);
    op_fetch(6, 0, CMD_FETCH_RO, shared, 0);
    op_fetch(7, 0, CMD_FETCH_RO, absent, 0);
    $display("tb_pipe: write-back cast-out case done at cycle %0d", cycle);
  endtask
