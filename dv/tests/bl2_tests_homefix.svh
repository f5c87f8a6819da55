  // LOST MEMORY READ
  // A memory read that memory never answers blocks its ID. TO_MEM is 800, so the second expiry
  // falls at most 1,600 cycles after the read; the late data comes 14,000 cycles after it.
  // Later misses of the same slice must each be answered within the bound below and must
  // never issue a read with a blocked ID.
  localparam int LOST_DELAY = 14000;
  localparam int LOST_BOUND = 1500;

  task automatic lost_wait_cores(string when, int tickets[$], int cores[$], line_t lines[$]);
    longint start = cycle;
    bit all_done = 0;
    while (!all_done && cycle - start < LOST_BOUND) begin
      all_done = 1;
      foreach (tickets[k]) if (!ticket_result.exists(tickets[k])) all_done = 0;
      if (!all_done) @(posedge clk);
    end
    foreach (tickets[k]) begin
      core_op_t result;
      if (!ticket_result.exists(tickets[k])) begin
        tb_fail("test", $sformatf("%s: core %0d FETCH_RO %s unanswered after %0d cycles", when,
                                  cores[k], bl2_ref_model::lname(lines[k]), LOST_BOUND));
        continue;
      end
      core_wait(cores[k], tickets[k], result);
      if (result.status != ST_GRANT_RO)
        tb_fail("test", $sformatf("%s: core %0d FETCH_RO %s answered %s", when, cores[k],
                                  bl2_ref_model::lname(lines[k]), status_name(result.status)));
    end
  endtask

  task automatic lost_check_ids(string when, line_t lines[$], logic [7:0] blocked[$]);
    foreach (lines[k]) begin
      if (!u_mem.last_arid.exists(lines[k])) begin
        tb_fail("test", $sformatf("%s: %s was never read from memory", when, bl2_ref_model::lname(lines[k])));
        continue;
      end
      foreach (blocked[b])
        if (u_mem.last_arid[lines[k]] == blocked[b])
          tb_fail("test", $sformatf("%s: %s was read with the blocked ID 0x%02h", when,
                                    bl2_ref_model::lname(lines[k]), blocked[b]));
    end
  endtask

  task automatic test_mem_lost_read_trackers();
    line_t lost_core = make_line(1, 40, 1);
    line_t lost_dma = make_line(1, 41, 1);
    logic [7:0] blocked[$];
    line_t later[$];
    line_t group[$];
    int tickets[$];
    int cores[$];
    longint start;
    logic [1:0] resp;
    ldata_t value;
    bit dma_done;
    int counts[16];

    foreach (counts[u]) counts[u] = 0;

    u_apb.write(BL2_REG_TO_MEM, 32'd800);
    clear_events();

    // core miss whose read is lost
    u_mem.set_read_delay(lost_core, LOST_DELAY);
    bl2_ref_model::mark_poison(lost_core);
    start = cycle;
    core_expect(2, CMD_FETCH_RO, lost_core, ST_POISON);
    blocked.push_back(u_mem.last_arid[lost_core]);
    while (cycle - start < 1700) @(posedge clk);

    // one miss, then four together, all on slice 1
    later.push_back(make_line(1, 42, 1));
    cores.push_back(3 % CORES);
    tickets.push_back(core_post(cores[0], CMD_FETCH_RO, later[0]));
    lost_wait_cores("first miss after the lost read", tickets, cores, later);
    tickets.delete();
    cores.delete();
    group.delete();
    for (int k = 0; k < 4; k++) begin
      line_t line = make_line(1, 43 + k, 1);
      later.push_back(line);
      group.push_back(line);
      cores.push_back(k % CORES);
      tickets.push_back(core_post(k % CORES, CMD_FETCH_RO, line));
    end
    lost_wait_cores("four misses after the lost read", tickets, cores, group);
    lost_check_ids("core misses", later, blocked);

    // DMA read whose read is lost, then more DMA reads of the slice than there are I/O trackers
    u_mem.set_read_delay(lost_dma, LOST_DELAY);
    bl2_ref_model::mark_poison(lost_dma);
    g_dma[0].u_bfm.expect_error[lost_dma] = 1'b1;
    start = cycle;
    dma_read(0, lost_dma, 8'd5, value, resp);
    expect_equal("DMA RRESP of the lost read", resp, 2);
    blocked.push_back(u_mem.last_arid[lost_dma]);
    while (cycle - start < 1700) @(posedge clk);
    later.delete();
    for (int k = 0; k < 10; k++) begin
      line_t line = make_line(1, 48 + k, 1);
      later.push_back(line);
      dma_done = 0;
      start = cycle;
      fork
        begin
          dma_read(0, line, 8'd6, value, resp);
          dma_done = 1;
        end
      join_none
      while (!dma_done && cycle - start < LOST_BOUND) @(posedge clk);
      if (!dma_done) begin
        tb_fail("test", $sformatf("DMA read %0d of %s unanswered after %0d cycles", k,
                                  bl2_ref_model::lname(line), LOST_BOUND));
        return;
      end
      expect_equal($sformatf("DMA RRESP of read %0d", k), resp, 0);
    end
    lost_check_ids("DMA reads", later, blocked);

    // late data frees both IDs
    start = cycle;
    while (!(u_mem.read_done_cycle.exists(lost_core) && u_mem.read_done_cycle.exists(lost_dma)) &&
           cycle - start < 2 * LOST_DELAY)
      @(posedge clk);
    if (!u_mem.read_done_cycle.exists(lost_core) || !u_mem.read_done_cycle.exists(lost_dma))
      tb_fail("test", "the late data never left memory");
    wait_all_idle();
    repeat (100) @(posedge clk);
    core_expect(2, CMD_FETCH_RO, make_line(1, 58, 1), ST_GRANT_RO);
    // home codes 2, 3 and 4 for each lost read, and I/O code 5 for the poisoned DMA read
    counts[BL2_UNIT_HOME] = 6;
    counts[BL2_UNIT_IO] = 1;
    expect_unit_counts("lost reads", counts);
    expect_reg("ERR_CNT lost reads", BL2_REG_ERR_CNT, 32'd7);
    u_apb.write(BL2_REG_TO_MEM, BL2_TO_MEM_RESET);
  endtask
