`ifndef BL2_TB_UP
`define BL2_DIE(D, CALL) \
  case (D) \
    1: g_die[0].u_bfm.CALL; \
    2: g_die[1].u_bfm.CALL; \
    3: g_die[2].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

  // DMA OVER THE FABRIC
  // Remote dies are BFMs. Read data and every remote fill are checked by the reference model
  // against the line's serial store order, and a DMA write commits its strobed bytes there
  // when B is taken.
  localparam int RACE_STORES = 40;
  localparam int RACE_GAP    = 6;

  function automatic lmask_t word_mask(int word);
    return 64'hff << (8 * word);
  endfunction

  // A remote read after a DMA write here must be served by this die, which holds the line
  // IM_EX_CH with no core copy, so it combines as IM Hit and the reader ends IM_MC_RO_CH.
  task automatic expect_remote_hit(string what, int d, line_t line);
    int result;
    die_request(d, bl2_rdie_pkg::FC_READ_RO, line, result);
    if (result != bl2_rdie_pkg::R_IM_HIT)
      tb_fail("test", $sformatf("%s: die %0d's read combined as %s, expected IM Hit from this die", what, d,
                                bl2_rdie_pkg::resp_name(result)));
    expect_die_state(d, line, bl2_rdie_pkg::S_IM_MC_CH);
  endtask

  // A local fetch of a line this die holds IM_EX_CH is served here with no snoop.
  task automatic expect_local_hit(string what, int c, line_t line);
    int unsigned counts[4];
    save_snoops(counts);
    core_expect(c, CMD_FETCH_RO, line, ST_GRANT_RO);
    for (int d = 1; d <= LINKS; d++)
      expect_equal($sformatf("%s: snoops at die %0d for a local fetch", what, d), die_snoops(d) - counts[d], 0);
    core_expect(c, CMD_UNTOUCH, line, ST_DONE);
  endtask

  // READ HOMED HERE, NO HOLDER
  // The read broadcasts FC_IO_READ, every die answers Miss, and this die reads its own memory
  // once, after the combine. Nothing is allocated, so a core fetch afterwards broadcasts too.
  task automatic test_dma_fab_read_home();
    int unsigned counts[4];
    int unsigned reads;
    ldata_t value;
    logic [1:0] resp;
    line_t line = fab_line(1, 44, 0, 0);
    fabric_start(3'b111);

    save_snoops(counts);
    reads = u_mem.n_reads;
    dma_read(0, line, 8'd1, value, resp);
    expect_equal("RRESP of a line homed here", resp, 0);
    expect_snooped("DMA read of a line homed here", counts, 3'b111);
    expect_equal("local memory reads for the DMA read", u_mem.n_reads - reads, 1);
    for (int d = 1; d <= LINKS; d++) expect_die_state(d, line, bl2_rdie_pkg::S_INV);

    save_snoops(counts);
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_snooped("core fetch after the DMA read", counts, 3'b111);
    wait_all_idle();
    fabric_report();
  endtask

  // PARTIAL WRITE HOMED HERE, SHARED ON TWO DIES
  // Die 1 holds the line IM_MC_RO_CH with bytes of its own and die 3 holds it MC_RO. The write
  // takes die 1's data (IM Hit, no memory read here), merges the strobed bytes, and both copies
  // end INV.
  task automatic test_dma_fab_partial_mc();
    int unsigned counts[4];
    int unsigned reads;
    logic [1:0] resp;
    line_t line = fab_line(2, 44, 0, 0);
    fabric_start(3'b111);
    die_owns(1, line, bl2_rdie_pkg::S_IM_MC_CH, 1'b1);
    `BL2_DIE(3, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b1))

    save_snoops(counts);
    reads = u_mem.n_reads;
    dma_write(0, line, random_line_data(), 64'h00ff_0000_f0f0_0f00, 8'd2, resp);
    expect_equal("BRESP of a partial write of a shared line", resp, 0);
    expect_snooped("partial write of a shared line", counts, 3'b111);
    expect_equal("local memory reads for the partial write", u_mem.n_reads - reads, 0);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    expect_die_state_soon(3, line, bl2_rdie_pkg::S_INV);

    expect_local_hit("after the partial write", 5, line);
    wait_all_idle();
    expect_remote_hit("after the partial write", 2, line);
    wait_all_idle();
    fabric_report();
  endtask

  // PARTIAL WRITE HOMED ON DIE 1, THEN DIE 2 READS
  // No die holds the line, so the write takes die 1's memory data, merges and allocates here.
  // Die 2's read must then combine as IM Hit from this die and get the merged bytes.
  task automatic test_dma_fab_partial_read();
    int unsigned counts[4];
    logic [1:0] resp;
    line_t line = fab_line(3, 45, 0, 1);
    fabric_start(3'b111);

    save_snoops(counts);
    dma_write(0, line, random_line_data(), 64'hffff_0000_0000_ff0f, 8'd3, resp);
    expect_equal("BRESP of a partial write homed on die 1", resp, 0);
    expect_snooped("partial write homed on die 1", counts, 3'b111);
    for (int d = 1; d <= LINKS; d++) expect_die_state(d, line, bl2_rdie_pkg::S_INV);

    expect_remote_hit("after a partial write homed on die 1", 2, line);
    wait_all_idle();
    fabric_report();
  endtask

  // WHOLE-LINE WRITE OF A LINE DIE 2 HOLDS IM_EX_CH
  // Homed on die 1. Die 2 gives its copy up, and die 1's read afterwards is served by this die.
  task automatic test_dma_fab_whole_held();
    int unsigned counts[4];
    logic [1:0] resp;
    line_t line = fab_line(0, 46, 0, 1);
    fabric_start(3'b111);
    die_owns(2, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);

    save_snoops(counts);
    dma_write(0, line, random_line_data(), '1, 8'd4, resp);
    expect_equal("BRESP of a whole-line write of a line held IM_EX_CH", resp, 0);
    expect_snooped("whole-line write of a line held IM_EX_CH", counts, 3'b111);
    expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);

    expect_local_hit("after the whole-line write", 7, line);
    wait_all_idle();
    expect_remote_hit("after the whole-line write", 1, line);
    wait_all_idle();
    fabric_report();
  endtask

  // PARTIAL WRITE OF A LINE DIE 1 HOLDS IM_CX_LC
  // Homed on die 2. Die 1's core owner is cross-interrogated, the line moves here with die 1's
  // stored bytes under the unstrobed ones, and die 3's read is served by this die.
  task automatic test_dma_fab_partial_owned();
    int unsigned counts[4];
    logic [1:0] resp;
    line_t line = fab_line(1, 46, 0, 2);
    fabric_start(3'b111);
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);

    save_snoops(counts);
    dma_write(0, line, random_line_data(), 64'h0f0f_0f0f_0000_00f0, 8'd5, resp);
    expect_equal("BRESP of a partial write of a line held IM_CX_LC", resp, 0);
    expect_snooped("partial write of a line held IM_CX_LC", counts, 3'b111);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);

    expect_local_hit("after the partial write", 9, line);
    wait_all_idle();
    expect_remote_hit("after the partial write", 3, line);
    wait_all_idle();
    fabric_report();
  endtask

  // DMA WRITE OF A LINE HELD HERE MC_RO WHILE DIE 1 IS IM
  // Core 3 misses on a line homed on die 2 and fills IM_RO. Die 1 then reads it, takes IM
  // from this die and leaves it MC_RO here with core 3's copy. A DMA write is then answered as
  // any other: FC_IO_WRITE, die 1 gives up its copy, core 3 is cross-interrogated, the line
  // ends IM_EX_CH here with the merged bytes.
  task automatic test_dma_remote_multicopy();
    int unsigned counts[4];
    int result;
    logic [1:0] resp;
    line_t line = fab_line(2, 47, 0, 2);
    fabric_start(3'b111);

    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    expect_equal("die 1's read of the line held IM_RO here", result, bl2_rdie_pkg::R_IM_HIT);
    expect_die_state(1, line, bl2_rdie_pkg::S_IM_MC);
    wait_all_idle();

    save_snoops(counts);
    dma_write(0, line, random_line_data(), 64'hff00_ff00_ff00_ff00, 8'd6, resp);
    expect_equal("BRESP of a partial write of a line held MC_RO here", resp, 0);
    expect_snooped("partial write of a line held MC_RO here", counts, 3'b111);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    expect_hold(3, line, HOLD_NONE);

    expect_local_hit("after the write", 3, line);
    wait_all_idle();
    expect_remote_hit("after the write", 2, line);
    wait_all_idle();
    fabric_report();
  endtask

  // DMA READ RACING STORES ON DIE 1
  // Die 1 holds the line IM_CX_LC and its core stores one word every few cycles from before
  // the read is posted until well after its answer. The BFM takes its data when the snoop
  // arrives, so stores before that are seen and later ones are not. The read must return one
  // version of the serial order, die 1 keeps its copy and owner (IO_READ needs no XI), and a
  // second read after the stores must return the newest value.
  task automatic test_dma_fab_read_race();
    int unsigned counts[4];
    ldata_t data[8];
    ldata_t value;
    logic [1:0] resp;
    logic user;
    bit done = 0;
    int op;
    int stores = 0;
    int stores_before = -1;
    line_t line = fab_line(3, 47, 0, 0);
    fabric_start(3'b111);
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);

    save_snoops(counts);
    op = g_dma[0].u_bfm.post_read(line, 8'd7);
    while (!done || stores < RACE_STORES) begin
      repeat (RACE_GAP) @(posedge clk);
      if (stores < RACE_STORES) begin
        `BL2_DIE(1, store(line, word_mask($urandom_range(7)), random_line_data()))
        stores++;
      end
      if (!done) begin
        g_dma[0].u_bfm.take_result(op, done, resp, user, data);
        if (done) stores_before = stores;
      end
    end
    $display("tb: racing read answered after %0d of %0d stores", stores_before, RACE_STORES);
    if (stores_before < 1 || stores_before >= RACE_STORES)
      tb_fail("test", $sformatf("racing read answered after %0d of %0d stores, so it did not race them",
                                stores_before, RACE_STORES));
    expect_equal("RRESP of the racing read", resp, 0);
    expect_equal("RUSER of the racing read", user, 0);
    expect_snooped("racing read", counts, 3'b111);
    expect_die_state(1, line, bl2_rdie_pkg::S_IM_CX_LC);

    dma_read(0, line, 8'd7, value, resp);
    expect_equal("RRESP of the read after the stores", resp, 0);
    expect_equal("read after the stores equals the newest value", value == bl2_ref_model::value_of(line), 1);
    expect_die_state(1, line, bl2_rdie_pkg::S_IM_CX_LC);
    wait_all_idle();
    fabric_report();
  endtask

  // OWNED WRITE WITH NO WAY
  // Every way of one set is deleted, and whole-line DMA writes to lines of that set take their
  // line over the fabric and then find no way to install it. Each such lookup is 16 cycles after
  // the last, and the lookup that finds no way for the (LIMITS.REJECT + 1)-th time gives the
  // line up. A line homed on die 2 is answered SLVERR, I/O code 5 is logged with its address, a
  // poisoned copy goes to die 2 as a write-back cast-out, and a DMA read of the line is then
  // answered SLVERR with poison. A line homed here is written to memory with its merged data and
  // answered OKAY, whole or partial, also when die 1 held it changed. Two lines homed on die 2 run
  // with LIMITS.REJECT at 4 and 12, so the second takes eight more lookups than the first. A
  // partial write finds no way at its first lookup too, and broadcasts as a miss.
  localparam int NO_WAY_BACKOFF = 16;
  localparam int NO_WAY_PASS_MAX = 40;  // one lookup through the pipeline, with its arbitration
  localparam int NO_WAY_FABRIC_MAX = 800;  // broadcast, combine and memory data from die 2

  task automatic owned_no_way_round(string what, line_t line, int limit, output longint taken,
                                    input lmask_t strb = '1);
    logic [1:0] resp;
    ldata_t value;
    longint started;
    int unsigned writebacks_before = g_die[1].u_bfm.n_writebacks_in;
    bit home_here = (bl2_rdie_pkg::home_of(line) == 0);
    u_apb.write(BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'hFF) | 32'(limit));
    clear_events();
    if (!home_here) g_dma[0].u_bfm.expect_error[line] = 1'b1;
    started = cycle;
    dma_write(0, line, random_line_data(), strb, 8'd3, resp);
    taken = cycle - started;
    if (taken > (limit + 1) * (NO_WAY_BACKOFF + NO_WAY_PASS_MAX) + NO_WAY_FABRIC_MAX)
      tb_fail("test", $sformatf("%s: the write was answered %0d cycles after it was posted, over the bound of %0d lookups",
                                what, taken, limit + 1));
    if (home_here) begin
      expect_equal($sformatf("%s: BRESP", what), resp, 2'b00);
      repeat (200) @(posedge clk);
      expect_reg($sformatf("UNIT_CNT of the I/O unit %s", what), unit_cnt_addr(BL2_UNIT_IO), 32'd0);
      expect_equal($sformatf("%s: local memory copy marked poisoned", what),
                   u_mem.poisoned.exists(line) && u_mem.poisoned[line], 0);
      dma_read(0, line, 8'd4, value, resp);
      expect_equal($sformatf("%s: RRESP of a read after the write", what), resp, 2'b00);
      expect_equal($sformatf("%s: read after the write equals the newest value", what),
                   value == bl2_ref_model::value_of(line), 1);
      return;
    end
    expect_equal($sformatf("%s: BRESP", what), resp, 2'b10);
    // The event is logged once the B response has left the port.
    wait_unit_count(BL2_UNIT_IO, 1, 200);
    expect_unit_count($sformatf("%s, after the write gave up", what), BL2_UNIT_IO, 1);
    expect_log($sformatf("%s, after the write gave up", what), BL2_UNIT_IO, 5, 1'b0);
    expect_log_addr($sformatf("%s, after the write gave up", what), {line, 6'b0});
    bl2_ref_model::mark_poison(line);

    started = cycle;
    while (g_die[1].u_bfm.n_writebacks_in == writebacks_before && cycle - started < 2000) @(posedge clk);
    expect_equal($sformatf("%s: write-backs received by die 2", what),
                 g_die[1].u_bfm.n_writebacks_in - writebacks_before, 1);
    expect_equal($sformatf("%s: die 2 memory copy marked poisoned", what),
                 bl2_rdie_pkg::dies[2].memory_poisoned(line), 1);
    dma_read(0, line, 8'd4, value, resp);
    expect_equal($sformatf("%s: RRESP of a read after the give-up", what), resp, 2'b10);
    g_dma[0].u_bfm.expect_error.delete(line);
  endtask

  task automatic test_dma_owned_no_way();
    int slice = 1;
    int set = 50;
    longint taken[6];
    bit ok;
    line_t held = fab_line(slice, set, 3, 0);
    fabric_start(3'b111);
    for (int way = 0; way < WAYS; way++) begin
      delete_entry("owned write with no way", slice, set, way, ok);
      if (!ok) return;
    end
    owned_no_way_round("line homed on die 2, LIMITS.REJECT 4", fab_line(slice, set, 0, 2), 4, taken[0]);
    owned_no_way_round("line homed on die 2, LIMITS.REJECT 12", fab_line(slice, set, 1, 2), 12, taken[1]);
    owned_no_way_round("line homed here, LIMITS.REJECT 4", fab_line(slice, set, 2, 0), 4, taken[2]);
    owned_no_way_round("partial write of a line homed here", fab_line(slice, set, 4, 0), 4, taken[4],
                       64'h0000_ffff_0000_00ff);
    die_owns(1, held, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    owned_no_way_round("partial write of a line homed here held changed by die 1", held, 4, taken[3],
                       64'hff00_0000_ffff_0000);
    expect_die_state_soon(1, held, bl2_rdie_pkg::S_INV);
    held = fab_line(slice, set, 5, 2);
    die_owns(1, held, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    owned_no_way_round("partial write of a line homed on die 2 held changed by die 1", held, 4, taken[5],
                       64'h0000_0000_ffff_ffff);
    expect_die_state_soon(1, held, bl2_rdie_pkg::S_INV);
    $display("tb: owned writes with no way answered after %0d, %0d, %0d, %0d, %0d and %0d cycles", taken[0], taken[1],
             taken[2], taken[3], taken[4], taken[5]);
    if (taken[1] - taken[0] < 8 * NO_WAY_BACKOFF || taken[1] - taken[0] > 8 * (NO_WAY_BACKOFF + NO_WAY_PASS_MAX))
      tb_fail("test", $sformatf("eight more lookups with no way took %0d cycles, expected %0d to %0d",
                                taken[1] - taken[0], 8 * NO_WAY_BACKOFF, 8 * (NO_WAY_BACKOFF + NO_WAY_PASS_MAX)));
    u_apb.write(BL2_REG_LIMITS, BL2_LIMITS_RESET);
    wait_all_idle();
    fabric_report();
  endtask

  `BL2_TEST("dma_fab_read_home", test_dma_fab_read_home())
  `BL2_TEST("dma_fab_partial_mc", test_dma_fab_partial_mc())
  `BL2_TEST("dma_fab_partial_read", test_dma_fab_partial_read())
  `BL2_TEST("dma_fab_whole_held", test_dma_fab_whole_held())
  `BL2_TEST("dma_fab_partial_owned", test_dma_fab_partial_owned())
  `BL2_TEST("dma_remote_multicopy", test_dma_remote_multicopy())
  `BL2_TEST("dma_fab_read_race", test_dma_fab_read_race())
  `BL2_TEST("dma_owned_no_way", test_dma_owned_no_way())

`undef BL2_DIE
`endif
