  // CORE DISPATCH
  // Generate-block instances take only constant indices, so a call for core c goes
  // through a case over the BFMs of the build.
`define BL2_CORE(C, CALL) \
  case (C) \
    0: g_core[0].u_bfm.CALL; \
    1: g_core[1].u_bfm.CALL; \
    2: g_core[2].u_bfm.CALL; \
    3: g_core[3].u_bfm.CALL; \
    4: g_core[4].u_bfm.CALL; \
    5: g_core[5].u_bfm.CALL; \
    6: g_core[6].u_bfm.CALL; \
    7: g_core[7].u_bfm.CALL; \
    8: g_core[8].u_bfm.CALL; \
    9: g_core[9].u_bfm.CALL; \
    10: g_core[10].u_bfm.CALL; \
    11: g_core[11].u_bfm.CALL; \
    12: g_core[12].u_bfm.CALL; \
    13: g_core[13].u_bfm.CALL; \
    14: g_core[14].u_bfm.CALL; \
    15: g_core[15].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no core %0d", C)); \
  endcase

`ifdef BL2_TB_LAYOUT
`undef BL2_CORE
`define BL2_CORE(C, CALL) \
  case (C) \
    0: g_core[0].u_bfm.CALL; \
    1: g_core[1].u_bfm.CALL; \
    2: g_core[2].u_bfm.CALL; \
    3: g_core[3].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no core %0d in this build", C)); \
  endcase
`endif

`define BL2_DMA(P, CALL) \
  case (P) \
    0: g_dma[0].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no DMA port %0d in this build", P)); \
  endcase

`ifdef BL2_TB_UP
`undef BL2_DMA
`define BL2_DMA(P, CALL) \
  case (P) \
    0: g_dma[0].u_bfm.CALL; \
    1: g_dma[1].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no DMA port %0d in this build", P)); \
  endcase
`endif

  // LINES
  function automatic line_t make_line(int slice, int set, int tag);
    return BASE_LINE + (line_t'(tag) << (SLICE_W + SET_W)) + (line_t'(set) << SLICE_W) + line_t'(slice);
  endfunction

  function automatic ldata_t random_line_data();
    ldata_t value;
    for (int i = 0; i < 16; i++) value[i*32 +: 32] = $urandom;
    return value;
  endfunction

  // CORE REQUESTS
  // Tests hand requests to one process that passes them to the BFMs and collects their
  // answers, so that each test call site does not expand into sixteen copies of the
  // BFM code, which made the C++ model of another simulator grow past 100 MB.
  typedef struct {
    int         core;
    int         ticket;
    logic [3:0] cmd;
    line_t      line;
    logic       half;
    bmask_t     mask;
    beat_t      data;
    int         ill;
  } core_call_t;

  core_call_t call_queue[$];
  int         ticket_core[int];
  int         ticket_op[int];
  core_op_t   ticket_result[int];
  int         next_ticket = 1;

  function automatic int core_post(int c, logic [3:0] cmd, line_t line, logic half = 1'b0,
                                   bmask_t mask = '0, beat_t data = '0, int ill = ILL_NONE);
    core_call_t call;
    call.core = c;
    call.ticket = next_ticket++;
    call.cmd = cmd;
    call.line = line;
    call.half = half;
    call.mask = mask;
    call.data = data;
    call.ill = ill;
    call_queue.push_back(call);
    return call.ticket;
  endfunction

  task automatic core_wait(int c, int ticket, output core_op_t result);
    while (!ticket_result.exists(ticket)) @(posedge clk);
    result = ticket_result[ticket];
    ticket_result.delete(ticket);
    if (result.aborted) tb_fail("tb", $sformatf("core %0d %s aborted by a reset", c, cmd_name(result.cmd)));
  endtask

  always @(posedge clk) begin
    int finished[$];
    while (call_queue.size() > 0) begin
      core_call_t call;
      int id;
      call = call_queue.pop_front();
      id = 0;
      `BL2_CORE(call.core, post_id(call.cmd, call.line, call.half, call.mask, call.data, call.ill, id))
      ticket_core[call.ticket] = call.core;
      ticket_op[call.ticket] = id;
    end
    foreach (ticket_op[ticket]) begin
      bit done;
      core_op_t result;
      done = 0;
      `BL2_CORE(ticket_core[ticket], take_done(ticket_op[ticket], done, result))
      if (done) begin
        ticket_result[ticket] = result;
        finished.push_back(ticket);
      end
    end
    foreach (finished[i]) begin
      ticket_op.delete(finished[i]);
      ticket_core.delete(finished[i]);
    end
  end

  task automatic core_op(int c, logic [3:0] cmd, line_t line, output logic [2:0] status,
                         output ldata_t data, input logic half = 1'b0, input bmask_t mask = '0,
                         input beat_t wdata = '0, input int ill = ILL_NONE);
    core_op_t result;
    core_wait(c, core_post(c, cmd, line, half, mask, wdata, ill), result);
    status = result.status;
    data = result.rdata;
  endtask

  // Runs one request and compares its status with the one the test expects.
  task automatic core_expect(int c, logic [3:0] cmd, line_t line, logic [2:0] expected,
                             input logic half = 1'b0, input bmask_t mask = '0,
                             input beat_t wdata = '0, input int ill = ILL_NONE);
    logic [2:0] status;
    ldata_t data;
    core_op(c, cmd, line, status, data, half, mask, wdata, ill);
    if (status != expected)
      tb_fail("test", $sformatf("core %0d %s %s answered %s, expected %s", c, cmd_name(cmd),
                                bl2_ref_model::lname(line), status_name(status), status_name(expected)));
  endtask

  function automatic int core_hold_state(int c, line_t line);
    return core_hold(c, line);
  endfunction

  function automatic int core_xi_count(int c, line_t line);
    int count = 0;
    `BL2_CORE(c, xi_count(line, count))
    return count;
  endfunction

  function automatic bit core_idle(int c);
    bit value = 0;
    `BL2_CORE(c, is_idle(value))
    return value;
  endfunction

  function automatic void core_knobs(int c, int rsp_pct, int xi_pct, int ack_delay, int ack_jitter = 0,
                                     int req_pct = 100);
    `BL2_CORE(c, set_knobs(rsp_pct, xi_pct, ack_delay, ack_jitter, req_pct))
  endfunction

  function automatic void core_holds(int c, bit rsp, bit xi, bit ack);
    `BL2_CORE(c, set_holds(rsp, xi, ack))
  endfunction

  function automatic void core_random(int c, line_t pool[$], int count, int illegal_pct = 0,
                                      int issue_pct = 50);
    `BL2_CORE(c, start_random(pool, count, illegal_pct, issue_pct))
  endfunction

  function automatic void core_illegal_addr(int c, logic [47:0] addr);
    `BL2_CORE(c, set_illegal_addr(addr))
  endfunction

  function automatic void all_knobs(int rsp_pct, int xi_pct, int ack_delay, int ack_jitter = 0,
                                    int req_pct = 100);
    for (int c = 0; c < CORES; c++) core_knobs(c, rsp_pct, xi_pct, ack_delay, ack_jitter, req_pct);
  endfunction

  function automatic bit all_cores_idle();
    if (call_queue.size() != 0 || ticket_op.size() != 0) return 0;
    for (int c = 0; c < CORES; c++) if (!core_idle(c)) return 0;
    return 1;
  endfunction

  function automatic bit all_dma_idle();
    for (int p = 0; p < AXIS_PORTS; p++) begin
      bit value = 0;
      `BL2_DMA(p, is_idle(value))
      if (!value) return 0;
    end
    return 1;
  endfunction

  task automatic wait_all_idle();
    while (!(all_cores_idle() && all_dma_idle())) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // DMA REQUESTS
  task automatic dma_read(int p, line_t line, logic [ID_W-1:0] id, output ldata_t data, output logic [1:0] resp);
    `BL2_DMA(p, read(line, id, data, resp))
  endtask

  task automatic dma_write(int p, line_t line, ldata_t data, lmask_t strb, logic [ID_W-1:0] id,
                           output logic [1:0] resp);
    `BL2_DMA(p, write(line, data, strb, id, resp))
  endtask

  function automatic int dma_post_read(int p, line_t line, logic [ID_W-1:0] id);
    int op = 0;
    `BL2_DMA(p, post_read_id(line, id, op))
    return op;
  endfunction

  function automatic int dma_post_write(int p, line_t line, ldata_t data, lmask_t strb, logic [ID_W-1:0] id);
    int op = 0;
    `BL2_DMA(p, post_write_id(line, data, strb, id, op))
    return op;
  endfunction

  function automatic void dma_knobs(int p, int r_ready_pct, int b_ready_pct, int valid_pct);
    `BL2_DMA(p, set_knobs(r_ready_pct, b_ready_pct, valid_pct))
  endfunction

  function automatic void dma_random(int p, line_t reads[$], line_t writes[$], int count);
    `BL2_DMA(p, start_random(reads, writes, count))
  endfunction

  // CHECKS
  function automatic void expect_equal(string what, longint seen, longint expected);
    if (seen != expected)
      tb_fail("test", $sformatf("%s is %0d, expected %0d", what, seen, expected));
  endfunction

  function automatic void expect_hold(int c, line_t line, int expected);
    int seen = core_hold(c, line);
    if (seen != expected)
      tb_fail("test", $sformatf("core %0d holds %s in state %0d, expected %0d", c,
                                bl2_ref_model::lname(line), seen, expected));
  endfunction

  function automatic void report_figure(string what, longint measured, longint target, string unit);
    $display("figure: %s measured %0d %s, target %0d", what, measured, unit, target);
  endfunction

  // RESET AND CONFIGURATION
  // The block leaves reset disabled. The registers are written during the init sweep,
  // which the specification allows, and the ports open when the sweep ends.
  task automatic configure_block();
    u_apb.write(BL2_REG_ADDR_LO_L, 32'h0);
    u_apb.write(BL2_REG_ADDR_LO_H, 32'h0);
    u_apb.write(BL2_REG_ADDR_HI_L, ADDR_HI_LINE[31:0]);
    u_apb.write(BL2_REG_ADDR_HI_H, 32'(ADDR_HI_LINE[41:32]));
    u_apb.write(BL2_REG_HOME, {16'b0, 8'(die_id * 8'h55), 8'd30});
    u_apb.write(BL2_REG_LINK_CTRL, 32'h0);
    u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
  endtask

  task automatic reset_block(bit configure);
    longint rise;
    if ($time == 0) #1;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    rise = cycle;

    // The release of reset is synchronised inside the block, so the register port is
    // first used a few cycles after rst_n rises.
    repeat (4) @(posedge clk);
    if (configure) configure_block();
    while (!(&core_req_ready)) begin
      @(posedge clk);
      if (cycle - rise > 2 * SETS + 64) begin
        tb_fail("tb", $sformatf("core ports still not ready %0d cycles after reset", cycle - rise));
        break;
      end
    end
    if (cycle - rise > 2 * SETS + 1)
      tb_fail("tb", $sformatf("init sweep took %0d cycles, the specification allows %0d", cycle - rise, 2 * SETS));
    $display("tb: ports open %0d cycles after reset (cycle %0d)", cycle - rise, cycle);
  endtask

  // END OF TEST
  task automatic finish_test();
    wait_all_idle();
    for (int c = 0; c < CORES; c++) `BL2_CORE(c, check_copies())
    bl2_ref_model::final_report();
    $display("tb: %0d cycles, %0d memory reads, %0d memory writes", cycle, u_mem.n_reads, u_mem.n_writes);
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", tb_errors);
    $finish;
  endtask
