`ifndef BL2_TB_UP
  // DMA IN THE FABRIC PARTITION STATE
  // Link 0 is reset with its enable set, an unplanned loss. A DMA read of a line homed here, and
  // one homed on die 2, whose link is still up, are both served from memory and must come back
  // poisoned. A partial write merged into memory data is answered SLVERR and leaves the line
  // poisoned after the clear. Once software clears the state, a read of an untouched line is
  // served clean and checked against the reference model.
  task automatic test_dma_partition();
    line_t local_line = fab_line(1, 46, 0, 0);
    line_t remote_line = fab_line(2, 46, 1, 2);
    line_t write_line = fab_line(3, 46, 2, 0);
    line_t clean_line = fab_line(1, 46, 3, 0);
    lmask_t strobes = 64'h0000_ffff_0000_00ff;
    ldata_t written = random_line_data();
    ldata_t value;
    burst_data_t data;
    burst_strb_t strb;
    logic [1:0] resp;
    logic [31:0] status;
    fabric_start(3'b111);

    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    repeat (100) @(posedge clk);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after a per-link reset with the link enabled", status[BL2_STATUS_PARTITION_BIT], 1);

    bl2_ref_model::mark_poison(local_line);
    poison_read("DMA read from this die's memory in the partition state", local_line, 8'd3);
    bl2_ref_model::mark_poison(remote_line);
    poison_read("DMA read from die 2's memory in the partition state", remote_line, 8'd4);

    data[0] = written;
    strb[0] = strobes;
    g_dma[0].u_bfm.expect_error[write_line] = 1'b1;
    io_wait(0, io_post_write(0, write_line, 1, data, strb, 8'd5), resp, data);
    expect_equal("BRESP of a partial write merged into memory data in the partition state", resp, 2);
    bl2_ref_model::dma_write_done(write_line, strobes, written);
    bl2_ref_model::mark_poison(write_line);

    // the clear, with link 0 still held in reset
    bl2_ref_model::clear_poison(local_line);
    bl2_ref_model::clear_poison(remote_line);
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after CTRL.PART_CLR", status[BL2_STATUS_PARTITION_BIT], 0);
    poison_read("DMA read after the clear of a line a partial write left poisoned", write_line, 8'd6);
    dma_read(0, clean_line, 8'd7, value, resp);
    expect_equal("RRESP of a DMA read after the clear", resp, 0);
    expect_equal("DMA read after the clear equals the reference value", value == bl2_ref_model::value_of(clean_line), 1);
    g_dma[0].u_bfm.expect_error.delete(local_line);
    dma_read(0, local_line, 8'd8, value, resp);
    expect_equal("RRESP of a second read of the line read poisoned before the clear", resp, 0);
    expect_equal("second read equals the reference value", value == bl2_ref_model::value_of(local_line), 1);

    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    wait_all_idle();
    fabric_report();
  endtask

  `BL2_TEST("dma_partition", test_dma_partition())
`endif
