`ifndef BL2_TB_UP
  // DMA OF A LINE HOMED ON A REMOVED DIE
  // Only die 1 is up, and software then clears link 0's enable, so that no die is live. A DMA
  // read and a DMA write of a line that the home map gives to die 1 must neither read nor write
  // this die's memory. Each fails as a line with no reachable home: SLVERR with RUSER on the
  // read's beats and SLVERR on the write's B, logged as I/O code 5.
  localparam int REMHOME_IO_FAILED = 5;
  localparam int REMHOME_SETTLE = 2000;  // posted writes drained, unloaded

  task automatic remhome_io_log(string when, line_t line);
    expect_log(when, BL2_UNIT_IO, REMHOME_IO_FAILED, 1'b0);
    expect_log_addr(when, {line, 6'b0});
    expect_reg($sformatf("UNIT_CNT[io] %s", when), unit_cnt_addr(BL2_UNIT_IO), 32'd1);
    expect_reg($sformatf("UNIT_CNT[lfc] %s", when), unit_cnt_addr(BL2_UNIT_LFC), 32'd0);
  endtask

  task automatic test_removed_home_dma();
    line_t read_line = fab_line(1, 45, 0, 1);
    line_t write_line = fab_line(2, 45, 0, 1);
    line_t local_line = fab_line(1, 45, 1, 0);
    ldata_t written = random_line_data();
    ldata_t data;
    logic [1:0] resp;
    bit had_line;
    ldata_t kept;
    int unsigned reads;
    int unsigned writes;

    fabric_start(3'b001);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h0);
    g_die[0].u_bfm.set_enable(0);
    repeat (100) @(posedge clk);

    // read
    clear_events();
    reads = u_mem.n_reads;
    poison_read("DMA read of a line homed on the removed die", read_line, 8'd3);
    expect_equal("memory reads after the DMA read homed on the removed die", u_mem.n_reads - reads, 0);
    if (u_mem.last_arid.exists(read_line))
      tb_fail("test", "the DMA read of a line homed on die 1 read this die's memory");
    remhome_io_log("after the DMA read homed on the removed die", read_line);

    // write
    clear_events();
    had_line = u_mem.mem.exists(write_line);
    if (had_line) kept = u_mem.mem[write_line];
    reads = u_mem.n_reads;
    writes = u_mem.n_writes;
    g_dma[0].u_bfm.expect_error[write_line] = 1'b1;
    dma_write(0, write_line, written, {64{1'b1}}, 8'd4, resp);
    expect_equal("BRESP of the DMA write homed on the removed die", resp, 2);
    repeat (REMHOME_SETTLE) @(posedge clk);
    expect_equal("memory reads after the DMA write homed on the removed die", u_mem.n_reads - reads, 0);
    expect_equal("memory writes after the DMA write homed on the removed die", u_mem.n_writes - writes, 0);
    if (u_mem.mem.exists(write_line) != had_line || (had_line && u_mem.mem[write_line] != kept))
      tb_fail("test", "the DMA write of a line homed on die 1 changed this die's memory");
    remhome_io_log("after the DMA write homed on the removed die", write_line);

    // a line homed here is still served
    dma_read(0, local_line, 8'd5, data, resp);
    expect_equal("RRESP of a DMA read of a line homed here", resp, 0);
  endtask
`endif

`ifndef BL2_TB_UP
  `BL2_TEST("removed_home_dma", test_removed_home_dma())
`endif
