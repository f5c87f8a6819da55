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

  // LINE DELETE OF A LINE IN CONSTANT USE
  // Six cores take one line exclusive and store to it in turn, each sending its next request as
  // soon as the last is answered, and each acknowledging an XI only 400 cycles after taking it.
  // So a request that holds the line is always in flight, and the line is free only for the few
  // cycles of each hand-over. Meanwhile the first three ways of its set are deleted one after
  // another, so that most deletes find the line in their way, either its first copy or the one
  // refilled after the delete before. Each delete must end within the bound of the line-delete
  // tests, and the traffic is checked by the reference model as usual.
  localparam int HOT_CORES = 6;
  localparam int HOT_ROUNDS = 10;

  task automatic test_delete_hot();
    line_t line = make_line(2, 17, 1);
    bit ok;
    int running = HOT_CORES;
    int answered = 0;
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    for (int c = 1; c <= HOT_CORES; c++) core_knobs(c, 100, 100, 400);
    for (int c = 1; c <= HOT_CORES; c++) begin
      automatic int core = c;
      fork
        begin
          core_op_t result;
          for (int round = 0; round < HOT_ROUNDS; round++) begin
            core_wait(core, core_post(core, CMD_FETCH_EX, line), result);
            answered++;
            if (core_hold_state(core, line) == HOLD_EX) begin
              core_wait(core, core_post(core, CMD_STORE, line, 1'(round), 32'hff << (round % 25),
                                        {8{32'(core << 16) | 32'(round)}}), result);
              answered++;
            end
          end
          running--;
        end
      join_none
    end
    repeat (1000) @(posedge clk);
    for (int way = 0; way < 3; way++) begin
      longint start = cycle;
      int answered_at_start = answered;
      delete_entry("delete of a line in constant use", 2, 17, way, ok);
      $display("tb: delete of way %0d took %0d cycles, %0d requests answered meanwhile", way, cycle - start,
               answered - answered_at_start);
      if (!ok) break;
    end
`ifdef VERILATOR
    // Poll on the clock here. In Verilator a wait's condition is evaluated among the global
    // triggers, through the frame of this task's locals that the forked rounds share, and that
    // frame does not exist before the task starts, so every test of the binary aborted at time 0.
    while (running != 0) @(posedge clk);
`else
    wait (running == 0);
`endif
    for (int c = 1; c <= HOT_CORES; c++) core_knobs(c, 100, 100, 1);
    wait_all_idle();
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
  endtask

  `BL2_TEST("dma_partition", test_dma_partition())
  `BL2_TEST("delete_hot", test_delete_hot())
`endif
