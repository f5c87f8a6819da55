  // PORT COUNTS
  // Every request transferred on a core port gets exactly one answer: the last beats taken on a
  // port must equal its transfers once the port is idle.
  int unsigned port_sent[CORES];
  int unsigned port_answered[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_port_count
    always @(posedge clk) begin
      if (rst_n && core_req_valid[c] && core_req_ready[c]) port_sent[c]++;
      if (rst_n && core_rsp_valid[c] && core_rsp_ready[c] &&
          (core_rsp_beat[c] || !two_beats(core_rsp_status[c*BL2_STAT_W +: BL2_STAT_W])))
        port_answered[c]++;
    end
  end

  function automatic void port_counts_clear();
    foreach (port_sent[c]) begin
      port_sent[c] = 0;
      port_answered[c] = 0;
    end
  endfunction

  function automatic void expect_port_counts(string what);
    foreach (port_sent[c])
      if (port_sent[c] != port_answered[c])
        tb_fail("test", $sformatf("%s: core %0d transferred %0d requests and took %0d answers", what, c,
                                  port_sent[c], port_answered[c]));
  endfunction

  // Cycles from a core BFM's own count, which starts when reset ends, to the testbench count.
  task automatic core_clock_shift(output longint shift);
    @(negedge clk);
    shift = cycle - g_core[0].u_bfm.cycle;
  endtask

  // Answers of one core's store-class requests to one slice must end in transfer order.
  function automatic void expect_store_order(string what, int c, core_op_t ops[$]);
    for (int i = 1; i < ops.size(); i++)
      if (ops[i].t_sent <= ops[i-1].t_sent || ops[i].t_done <= ops[i-1].t_done)
        tb_fail("test", $sformatf("%s: core %0d store %0d sent %0d answered %0d, store %0d sent %0d answered %0d", what, c,
                                  i - 1, ops[i-1].t_sent, ops[i-1].t_done, i, ops[i].t_sent, ops[i].t_done));
  endfunction

  // STORE OFFER UNDER LOAD
  // Every core stores to a line of its own in slice 0, with fetches of other slice-0 lines and
  // runs of three undefined commands between the stores, while its response port takes three
  // beats in ten. The undefined commands fill the ingress's two ERROR places, so core_req_ready
  // falls. A store's pass is seen at the port as its credit return, and a fetch's admission
  // likewise.
  //
  // The wait bound is the test's own: between a request's transfer and its pass (or admission)
  // at most 2 x (CORES - 1) requests of the same class from other cores pass in slice 0. That is
  // what a round robin over the 16 ingress queues gives with two credits per core and class.
  localparam int SO_STORES = 10;
  localparam int SO_SLICE = 0;

  bit     so_on;
  longint so_passes[2];             // store passes and fetch admissions in the slice
  longint so_own[2][CORES];
  longint so_mark[2][CORES][$];     // per core: class total and own count at each transfer
  longint so_mark_own[2][CORES][$];
  longint so_worst[2];
  int     so_ready_low;

  always @(posedge clk) begin
    if (so_on) begin
      for (int c = 0; c < CORES; c++) begin
        automatic logic [3:0] cmd = core_req_cmd[c*BL2_CMD_W +: BL2_CMD_W];
        automatic bit to_slice = int'(core_req_addr[c*BL2_PA_W + 6 +: SLICE_W]) == SO_SLICE;
        if (core_req_valid[c] && !core_req_ready[c]) so_ready_low++;
        if (core_req_valid[c] && core_req_ready[c] && to_slice && cmd <= CMD_UNTOUCH) begin
          automatic int k = is_fetch_class(cmd) ? 1 : 0;
          so_mark[k][c].push_back(so_passes[k]);
          so_mark_own[k][c].push_back(so_own[k][c]);
        end
      end
      for (int k = 0; k < 2; k++)
        for (int c = 0; c < CORES; c++) begin
          automatic bit pulse = k == 0 ? core_crd_store[c*SLICES + SO_SLICE] : core_crd_fetch[c*SLICES + SO_SLICE];
          if (!pulse) continue;
          if (so_mark[k][c].size() == 0) begin
            tb_fail("test", $sformatf("core %0d got a %s credit of slice %0d with none in use", c,
                                      k == 0 ? "store" : "fetch", SO_SLICE));
            continue;
          end
          begin
            automatic longint others = (so_passes[k] - so_mark[k][c].pop_front()) - (so_own[k][c] - so_mark_own[k][c].pop_front());
            if (others > so_worst[k]) so_worst[k] = others;
            if (others > 2 * (CORES - 1))
              tb_fail("test", $sformatf("core %0d %s waited behind %0d %s of other cores, the test allows %0d", c,
                                        k == 0 ? "store" : "fetch", others, k == 0 ? "store passes" : "admissions",
                                        2 * (CORES - 1)));
          end
        end
      // counted after the waits, so that a pass in the cycle of a transfer is not counted ahead
      for (int k = 0; k < 2; k++)
        for (int c = 0; c < CORES; c++)
          if (k == 0 ? core_crd_store[c*SLICES + SO_SLICE] : core_crd_fetch[c*SLICES + SO_SLICE]) begin
            so_passes[k]++;
            so_own[k][c]++;
          end
    end
  end

  task automatic test_store_offer_fair();
    line_t own[CORES];
    int store_tickets[CORES][$];
    int fetch_tickets[CORES][$];
    int last_fetch[CORES];
    int errors = 0;

    for (int c = 0; c < CORES; c++) begin
      own[c] = make_line(SO_SLICE, 8 + c, 1);
      void'(core_post(c, CMD_FETCH_EX, own[c]));
    end
    wait_all_idle();
    for (int c = 0; c < CORES; c++) expect_hold(c, own[c], HOLD_EX);

    // the load
    all_knobs(30, 100, 1, 0, 100);
    port_counts_clear();
    so_on = 1;
    for (int i = 0; i < SO_STORES; i++)
      for (int c = 0; c < CORES; c++) begin
        store_tickets[c].push_back(core_post(c, CMD_STORE, own[c], 1'(i), bmask_t'({$urandom}) | 32'h1, {8{$urandom}}));
        if (i % 3 == 1)
          for (int k = 0; k < 3; k++) begin
            void'(core_post(c, 4'(7 + (c + i + k) % 9), own[c], 1'b0, '0, '0, ILL_CMD));
            errors++;
          end
        if (i % 4 == 2) fetch_tickets[c].push_back(core_post(c, CMD_FETCH_RO, make_line(SO_SLICE, 40 + (c + i) % 8, 2 + i / 4)));
      end
    for (int c = 0; c < CORES; c++) last_fetch[c] = core_post(c, CMD_FETCH_EX, own[c]);

    // answers, order and data
    for (int c = 0; c < CORES; c++) begin
      core_op_t stores[$];
      core_op_t op;
      foreach (store_tickets[c][i]) begin
        core_wait(c, store_tickets[c][i], op);
        expect_equal($sformatf("core %0d store %0d status", c, i), op.status, ST_DONE);
        stores.push_back(op);
      end
      expect_store_order("store offer", c, stores);
      foreach (fetch_tickets[c][i]) begin
        core_wait(c, fetch_tickets[c][i], op);
        expect_equal($sformatf("core %0d fetch %0d status", c, i), op.status, ST_GRANT_RO);
      end
      core_wait(c, last_fetch[c], op);
      expect_equal($sformatf("core %0d FETCH_EX of its own line after its stores", c), op.status, ST_GRANT_EX);
      if (op.t_first <= stores[stores.size()-1].t_done)
        tb_fail("test", $sformatf("core %0d FETCH_EX of its stored line answered from cycle %0d, before its last store's DONE in cycle %0d",
                                  c, op.t_first, stores[stores.size()-1].t_done));
    end
    wait_all_idle();
    so_on = 0;
    all_knobs(100, 100, 1, 0, 100);
    expect_port_counts("store offer");
    for (int k = 0; k < 2; k++)
      for (int c = 0; c < CORES; c++)
        if (so_mark[k][c].size() != 0)
          tb_fail("test", $sformatf("core %0d has %0d %s credits of slice %0d not returned", c, so_mark[k][c].size(),
                                    k == 0 ? "store" : "fetch", SO_SLICE));
    expect_equal("store passes in the slice", so_passes[0], CORES * SO_STORES);
    $display("tb: store offer: %0d store passes, %0d fetch admissions, worst wait behind other cores %0d stores and %0d fetches, %0d cycles of core_req_ready low with a request valid, %0d undefined commands",
             so_passes[0], so_passes[1], so_worst[0], so_worst[1], so_ready_low, errors);
    if (so_ready_low == 0) tb_fail("test", "core_req_ready never fell under the undefined commands");
    for (int c = 0; c < CORES; c++) core_expect(c, CMD_FETCH_RO, own[(c + 1) % CORES], ST_GRANT_RO);
    wait_all_idle();
  endtask

  `BL2_TEST("store_offer_fair", test_store_offer_fair())

  // ONE CORE'S RESPONSE PORT UNDER CONTENTION
  // Core A misses on line M of slice 1. Around the fill, A sends two stores to line S, which it
  // owns, a hit on line H and a FETCH_EX of S, and core C sends a FETCH_EX of M, whose XI to A
  // must wait for A's grant. In the free mode the others are sent at a swept cycle, so that
  // their answers meet the fill at A's port; in the held mode A's response port is held until a
  // swept cycle around the fill's arrival, with every answer waiting there. The stores end in order,
  // the FETCH_EX of S is answered after both stores, and every grant carries the reference
  // model's data.
  localparam int RA_CORE = 2;
  localparam int RA_OTHER = 6;
  localparam int RA_SLICE = 1;
  localparam int RA_SPREAD = 6;
  localparam int RA_HELD = 6;

  task automatic rsp_arb_round(bit held, int offset, int lead, int n, output longint rel,
                               output longint fill_time, output longint store_time);
    line_t m = make_line(RA_SLICE, 10 + n % 40, 20 + n / 40);
    line_t s = make_line(RA_SLICE, 10 + n % 40, 24 + n / 40);
    line_t h = make_line(RA_SLICE, 10 + n % 40, 28 + n / 40);
    int a = RA_CORE;
    int miss_ticket;
    int tickets[4];
    int other_ticket;
    core_op_t fill;
    core_op_t ops[4];
    core_op_t other;
    core_op_t stores[$];
    longint posted;
    longint others_posted;
    longint released = -1;
    longint shift;
    string what = $sformatf("%s response port, offset %0d", held ? "held" : "free", offset);

    core_clock_shift(shift);
    core_expect(a, CMD_FETCH_EX, s, ST_GRANT_EX);
    core_expect(14, CMD_FETCH_EX, h, ST_GRANT_EX);
    core_expect(14, CMD_UNTOUCH, h, ST_DONE);
    wait_all_idle();

    watch_add(0, a, m);
    watch_add(1, RA_OTHER, m);
    watch_add(2, -1, m);
    watch_on = 1;
    if (held) core_holds(a, 1'b1, 1'b0, 1'b0);
    posted = cycle;
    miss_ticket = core_post(a, CMD_FETCH_RO, m);
    if (lead < 0) core_wait(a, miss_ticket, fill);
    else if (held) repeat (10) @(posedge clk);
    else repeat (lead + offset) @(posedge clk);

    others_posted = cycle;
    tickets[0] = core_post(a, CMD_STORE, s, 1'b0, 32'h00ff_ff00, {8{$urandom}});
    tickets[1] = core_post(a, CMD_STORE, s, 1'b1, 32'hf00f_0ff0, {8{$urandom}});
    tickets[2] = core_post(a, CMD_FETCH_RO, h);
    tickets[3] = core_post(a, CMD_FETCH_EX, s);
    other_ticket = lead < 0 ? -1 : core_post(RA_OTHER, CMD_FETCH_EX, m);
    if (held) begin
      while (cycle < posted + lead - 2 + offset) @(posedge clk);
      released = cycle;
      core_holds(a, 1'b0, 1'b0, 1'b0);
    end
    if (lead >= 0) core_wait(a, miss_ticket, fill);
    for (int i = 0; i < 4; i++) core_wait(a, tickets[i], ops[i]);
    if (other_ticket >= 0) core_wait(RA_OTHER, other_ticket, other);
    wait_all_idle();
    `BL2_CORE(a, check_copies())
    `BL2_CORE(RA_OTHER, check_copies())
    watch_on = 0;

    expect_equal($sformatf("%s: status of the fill", what), fill.status, ST_GRANT_RO);
    expect_equal($sformatf("%s: status of store 0", what), ops[0].status, ST_DONE);
    expect_equal($sformatf("%s: status of store 1", what), ops[1].status, ST_DONE);
    expect_equal($sformatf("%s: status of the hit", what), ops[2].status, ST_GRANT_RO);
    expect_equal($sformatf("%s: status of the FETCH_EX of the stored line", what), ops[3].status, ST_GRANT_EX);
    stores.push_back(ops[0]);
    stores.push_back(ops[1]);
    expect_store_order(what, a, stores);
    if (ops[3].t_first <= ops[1].t_done)
      tb_fail("test", $sformatf("%s: FETCH_EX of the stored line answered from cycle %0d, before the second store's DONE in cycle %0d",
                                what, ops[3].t_first, ops[1].t_done));
    expect_hold(a, s, HOLD_EX);
    expect_hold(a, h, HOLD_RO);
    if (other_ticket >= 0) begin
      expect_equal($sformatf("%s: status of the other core's FETCH_EX", what), other.status, ST_GRANT_EX);
      expect_hold(a, m, HOLD_NONE);
      expect_hold(RA_OTHER, m, HOLD_EX);
      if (watch_xi[0] < 0 || watch_xi[0] <= watch_last[0])
        tb_fail("test", $sformatf("%s: A's XI for the filled line taken in cycle %0d, its grant's last beat in cycle %0d",
                                  what, watch_xi[0], watch_last[0]));
    end else expect_hold(a, m, HOLD_RO);
    if (held)
      for (int i = 0; i < 4; i++)
        if (ops[i].t_done + shift <= released)
          tb_fail("test", $sformatf("%s: answer %0d taken in cycle %0d, before the port was released in cycle %0d", what, i,
                                    ops[i].t_done + shift, released));
    fill_time = watch_first[0] - posted;
    store_time = ops[0].t_first + shift - others_posted;
    rel = ops[0].t_first + shift - watch_first[0];
    $display("tb: %s: port released %0d, fill offered %0d and taken %0d, store DONEs %0d and %0d, hit %0d, FETCH_EX %0d (taken), XI to A taken %0d",
             what, released, watch_first[0], watch_last[0], ops[0].t_done + shift, ops[1].t_done + shift, ops[2].t_done + shift,
             ops[3].t_done + shift, watch_xi[0]);
    // lines S and H given up before the next round
    core_expect(a, CMD_UNTOUCH, s, ST_DONE);
    core_expect(a, CMD_UNTOUCH, h, ST_DONE);
    wait_all_idle();
  endtask

  task automatic test_rsp_arb_sweep();
    longint rel;
    longint measured;
    longint fill_time;
    longint store_time;
    int lead;
    int n = 0;
    int spread = RA_SPREAD;
    bit done_early = 0;
    bit done_late = 0;
    void'($value$plusargs("spread=%d", spread));
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    port_counts_clear();

    // a measuring round: the miss alone, then the others once it is answered
    rsp_arb_round(1'b0, 0, -1, n++, rel, fill_time, store_time);
    measured = fill_time;
    lead = int'(fill_time - store_time) - RA_SPREAD;
    $display("tb: the miss takes %0d cycles to its first beat and a store %0d to its DONE, the others follow from %0d cycles",
             fill_time, store_time, lead);
    if (lead < 0) tb_fail("test", "a store answer takes longer than the miss");

    for (int offset = RA_SPREAD - spread; offset <= RA_SPREAD + spread; offset++) begin
      rsp_arb_round(1'b0, offset, lead, n++, rel, fill_time, store_time);
      if (rel < 0) done_early = 1;
      if (rel > 0) done_late = 1;
    end
    if (!done_early || !done_late)
      tb_fail("test", "the free sweep did not put the first store's DONE both before and after the fill's first beat");
    for (int offset = 0; offset < RA_HELD; offset++)
      rsp_arb_round(1'b1, offset, int'(measured), n++, rel, fill_time, store_time);

    expect_port_counts("response port");
    expect_equal("XIs offered ahead of a grant", watch_overtaken, 0);
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  `BL2_TEST("rsp_arb_sweep", test_rsp_arb_sweep())

  // DMA BUFFER WINDOW AROUND THE ENABLE
  // Each round disables the block, writes RSV_BASE and RSV_SIZE for one of two windows, reads
  // them back and enables the block, with a window write, a window read, a read and a partial
  // write just outside each edge of the window and a burst across its upper edge posted from
  // RW_SPREAD cycles before the enable write to RW_SPREAD + 2 after. The ways stay reserved
  // throughout, so the data of window line n stays in place when the base moves. The test keeps
  // its own copy of the window by n and checks window reads with it; the coherent lines are
  // checked by the reference model. The burst across the edge is answered DECERR, the only event
  // of the round, logged as I/O code 4 with its address, AxLEN and AxID.
  localparam int RW_SPREAD = 3;
  localparam int RW_SIZE = 60;
  localparam int RW_GAP = 128;

  bit     rw_armed;
  longint rw_enable_at;
  longint rw_ar_at[$];
  longint rw_aw_at[$];

  always @(posedge clk) begin
    if (rw_armed) begin
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == BL2_REG_CTRL &&
          apb_pwdata[BL2_CTRL_ENABLE_BIT] && rw_enable_at < 0)
        rw_enable_at = cycle;
      if (s_axi_arvalid[0] && s_axi_arready[0]) rw_ar_at.push_back(cycle);
      if (s_axi_awvalid[0] && s_axi_awready[0]) rw_aw_at.push_back(cycle);
    end
  end

  task automatic test_rsv_enable_sweep();
    line_t first = make_line(0, 0, 1200);
    ldata_t window[RW_SIZE];
    bit written[RW_SIZE];
    int next_slot = 0;
    int unsigned mem_reads;
    int unsigned mem_writes;
    bit seen_before = 0;
    bit seen_after = 0;
    int counts[16];
    logic [31:0] status;

    foreach (written[i]) written[i] = 0;
    foreach (counts[u]) counts[u] = 0;
    window_configure(first, line_t'(RW_SIZE), 16'hC000);

    for (int round = 0; round <= 2 * RW_SPREAD + 2; round++) begin
      int offset = round - RW_SPREAD;
      line_t base = first + line_t'((round % 2) * RW_GAP);
      line_t below = base - 1;
      line_t above = base + line_t'(RW_SIZE);
      int slot = next_slot++;
      int old_slot = slot > 0 ? slot - 1 : -1;
      ldata_t value = random_line_data();
      lmask_t partial = {$urandom, $urandom};
      int ops[5];
      logic [1:0] resp;
      burst_data_t data;
      string what = $sformatf("round %0d, window at %s, posted %0d cycles from the enable", round,
                              bl2_ref_model::lname(base), offset);

      // registers while disabled
      wait_all_idle();
      u_apb.write(BL2_REG_CTRL, 32'h0);
      u_apb.write(BL2_REG_RSV_BASE_L, base[31:0]);
      u_apb.write(BL2_REG_RSV_BASE_H, 32'(base[41:32]));
      u_apb.write(BL2_REG_RSV_SIZE_L, RW_SIZE);
      u_apb.write(BL2_REG_RSV_SIZE_H, 32'h0);
      expect_reg($sformatf("%s: RSV_BASE_L", what), BL2_REG_RSV_BASE_L, base[31:0]);
      expect_reg($sformatf("%s: RSV_SIZE_L", what), BL2_REG_RSV_SIZE_L, RW_SIZE);
      clear_events();
      mem_reads = u_mem.n_reads;
      mem_writes = u_mem.n_writes;
      rw_enable_at = -1;
      rw_ar_at.delete();
      rw_aw_at.delete();
      rw_armed = 1;

      // the accesses at the swept cycle, the enable at RW_SPREAD
      fork
        begin
          repeat (RW_SPREAD) @(posedge clk);
          u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
        end
        begin
          repeat (offset + RW_SPREAD) @(posedge clk);
          ops[0] = io_post_write(0, base + line_t'(slot), 1, '{default: value}, '{default: '1}, 8'd1);
          ops[1] = old_slot >= 0 ? io_post_read(0, base + line_t'(old_slot), 1, 8'd2, 1'b0, 1'b1) : -1;
          ops[2] = io_post_read(0, round % 2 ? above : below, 1, 8'd3);
          ops[3] = io_post_write(0, round % 2 ? below : above, 1, io_random_data(), '{default: partial}, 8'd4);
          ops[4] = io_post_read(0, base + line_t'(RW_SIZE - 1), 2, 8'd5, 1'b0, 1'b1);
        end
      join
      io_wait(0, ops[0], resp, data);
      expect_equal($sformatf("%s: BRESP of the window write", what), resp, 0);
      window[slot] = value;
      written[slot] = 1;
      if (ops[1] >= 0) begin
        io_wait(0, ops[1], resp, data);
        expect_equal($sformatf("%s: RRESP of the window read", what), resp, 0);
        if (data[0] != window[old_slot])
          tb_fail("test", $sformatf("%s: window line %0d reads %h, expected %h", what, old_slot, data[0], window[old_slot]));
      end
      io_wait(0, ops[2], resp, data);
      expect_equal($sformatf("%s: RRESP of the read outside the window", what), resp, 0);
      io_wait(0, ops[3], resp, data);
      expect_equal($sformatf("%s: BRESP of the partial write outside the window", what), resp, 0);
      io_wait(0, ops[4], resp, data);
      expect_equal($sformatf("%s: RRESP of the burst across the window's edge", what), resp, 3);
      wait_all_idle();
      rw_armed = 0;

      // the event of the refused burst, and memory untouched by the window
      expect_log($sformatf("%s: after the burst across the edge", what), BL2_UNIT_IO, BL2_IO_EVT_RANGE, 1'b0);
      expect_log_addr($sformatf("%s: after the burst across the edge", what), {base + line_t'(RW_SIZE - 1), 6'b0});
      expect_reg($sformatf("%s: LOG_SYND after the burst across the edge", what), BL2_REG_LOG_SYND, {16'h0, 8'd3, 8'd5});
      expect_only_unit($sformatf("%s: events", what), BL2_UNIT_IO, 1);
      for (int i = 0; i < RW_SIZE; i++)
        if (u_mem.mem.exists(first + line_t'(i)) || u_mem.mem.exists(first + line_t'(RW_GAP + i)))
          tb_fail("test", $sformatf("%s: window line %0d reached memory", what, i));
      if (u_mem.n_reads - mem_reads > 2 || u_mem.n_writes - mem_writes > 1)
        tb_fail("test", $sformatf("%s: %0d memory reads and %0d writes, at most the two lines outside the window expected",
                                  what, u_mem.n_reads - mem_reads, u_mem.n_writes - mem_writes));
      if (rw_enable_at < 0 || rw_ar_at.size() == 0 || rw_aw_at.size() == 0)
        tb_fail("test", $sformatf("%s: enable at %0d, %0d reads and %0d writes accepted", what, rw_enable_at,
                                  rw_ar_at.size(), rw_aw_at.size()));
      else begin
        if (rw_aw_at[0] <= rw_enable_at) seen_before = 1;
        if (rw_aw_at[0] > rw_enable_at && rw_aw_at[0] <= rw_enable_at + 2) seen_after = 1;
        $display("tb: %s: enable in cycle %0d, first write accepted %0d, first read %0d", what, rw_enable_at,
                 rw_aw_at[0] - rw_enable_at, rw_ar_at[0] - rw_enable_at);
      end

      // the coherent lines read back by a core, and a core fetch into the window refused
      core_expect(3, CMD_FETCH_RO, below, ST_GRANT_RO);
      core_expect(3, CMD_FETCH_RO, above, ST_GRANT_RO);
      `BL2_CORE(3, reserved_addr = {base + line_t'(slot), 6'b0})
      core_expect(3, CMD_FETCH_RO, base + line_t'(slot), ST_ERROR, 1'b0, '0, '0, ILL_RSV);
      counts[BL2_UNIT_IO] = 1;
      counts[BL2_UNIT_CIF] = 1;
      expect_unit_counts($sformatf("%s: after a core fetch in the window", what), counts);
      counts[BL2_UNIT_CIF] = 0;
      core_expect(3, CMD_UNTOUCH, below, ST_DONE);
      core_expect(3, CMD_UNTOUCH, above, ST_DONE);
    end
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.ENABLE at the end", status[1], 1);
    // The AW handshake is the one every round makes; a port that holds AWREADY low while the
    // block is disabled puts every acceptance after the enable, which the specification allows.
    $display("tb: window sweep: a write accepted at or before the enable %0d, within two cycles after it %0d",
             seen_before, seen_after);
    if (!seen_before && !seen_after) tb_fail("test", "no window write was accepted within two cycles of the enable");
  endtask

  `BL2_TEST("rsv_enable_sweep", test_rsv_enable_sweep())

`ifndef BL2_TB_UP
  // The fabric test files undefine their die dispatch macros at their ends, and the simulator
  // drops a call to an undefined macro with only a warning, so the macros are defined again here.
`define BL2_DIE(D, CALL) \
  case (D) \
    1: g_die[0].u_bfm.CALL; \
    2: g_die[1].u_bfm.CALL; \
    3: g_die[2].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

`define BL2_DIE_GET(D, EXPR, RESULT) \
  case (D) \
    1: RESULT = g_die[0].u_bfm.EXPR; \
    2: RESULT = g_die[1].u_bfm.EXPR; \
    3: RESULT = g_die[2].u_bfm.EXPR; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

  // ABORT AND COMBINED RESPONSE AT THE PASS RESULT, ON EVERY LINK
  // As abort_in_pass, on each link in turn: die d's FC_READ_EX of a line held changed by a core
  // here is aborted a swept number of cycles after its broadcast, with every wire at 8 cycles.
  // The sweep must cross the pass result on each link: some cases ended untracked (the final
  // response alone, code 3 logged) and some tracked (a partial response, then the final one).
  // Then, on each link, die d reads line P held by a core here, which takes a snoop tracker, and
  // a swept number of cycles later line Q held by another core, so that the combined response
  // for P arrives in the cycles around Q's pass. Both reads must be served from this die's
  // copy and nothing may be logged.
  localparam int AL_WIRE = 8;

  function automatic void die_seen(int d, output bl2_rdie_pkg::seen_t record[$]);
    case (d)
      1: record = g_die[0].u_bfm.seen_record;
      2: record = g_die[1].u_bfm.seen_record;
      3: record = g_die[2].u_bfm.seen_record;
      default: tb_fail("tb", $sformatf("no remote die %0d", d));
    endcase
  endfunction

  task automatic die_wires(int d, int cycles);
    case (d)
      1: begin
        g_die[0].u_wire.set_delay(1'b0, cycles);
        g_die[0].u_wire.set_delay(1'b1, cycles);
      end
      2: begin
        g_die[1].u_wire.set_delay(1'b0, cycles);
        g_die[1].u_wire.set_delay(1'b1, cycles);
      end
      3: begin
        g_die[2].u_wire.set_delay(1'b0, cycles);
        g_die[2].u_wire.set_delay(1'b1, cycles);
      end
      default: tb_fail("tb", $sformatf("no remote die %0d", d));
    endcase
  endtask

  // One aborted read on die d's link; tracked is set when this die sent a partial response for
  // the aborted attempt.
  task automatic abort_link_case(int d, int owner, int set, int delay, output bit tracked);
    string what = $sformatf("link %0d, ABORT %0d cycles after the broadcast", d - 1, delay);
    line_t line = fab_line(1, set, d, 0);
    ldata_t expected;
    int result;
    int rtag;
    int seq;
    int finals = 0;
    int partials = 0;
    longint fresp_at = -1;
    bl2_rdie_pkg::seen_t record[$];
    logic [31:0] events;
    logic [31:0] status;

    core_expect(owner, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(owner, CMD_STORE, line, ST_DONE, 1'b0, 32'h0f0f_00ff, {8{$urandom}});
    expected = bl2_ref_model::value_of(line);
    repeat (20) @(posedge clk);
    clear_events();
    `BL2_DIE(d, seen_record.delete())
    `BL2_DIE(d, abort_after = delay)
    die_request(d, bl2_rdie_pkg::FC_READ_EX, line, result);
    `BL2_DIE_GET(d, aborted_rtag, rtag)
    `BL2_DIE_GET(d, aborted_seq, seq)
    if (result != bl2_rdie_pkg::R_IM_HIT && result != bl2_rdie_pkg::R_IM_HIT_XI)
      tb_fail("test", $sformatf("%s: the retry combined %s, expected IM Hit from this die", what,
                                bl2_rdie_pkg::resp_name(result)));
    expect_equal($sformatf("%s: die %0d's fill equals the line's newest value", what, d),
                 bl2_rdie_pkg::dies[d].data.exists(line) && bl2_rdie_pkg::dies[d].data[line] == expected, 1);
    expect_hold(owner, line, HOLD_NONE);

    repeat (ABORT_SETTLE) @(posedge clk);
    die_seen(d, record);
    foreach (record[i]) begin
      if (record[i].rtag != rtag || record[i].seq != seq) continue;
      if (record[i].region == 1 && record[i].kind == bl2_rdie_pkg::T2_FRESP) begin
        finals++;
        if (finals == 1) fresp_at = record[i].at;
      end else if (finals > 0)
        tb_fail("test", $sformatf("%s: a message of region %0d kind %0d for the aborted attempt at cycle %0d, after its final response at %0d",
                                  what, record[i].region, record[i].kind, record[i].at, fresp_at));
      else if (record[i].region == 1 && record[i].kind == bl2_rdie_pkg::T2_PRESP) partials++;
    end
    expect_equal($sformatf("%s: final responses for the aborted attempt", what), finals, 1);
    tracked = partials > 0;
    u_apb.read(BL2_REG_ERR_CNT, events);
    u_apb.read(BL2_REG_LOG_STATUS, status);
    if (tracked) expect_equal($sformatf("%s: events after a tracked snoop's ABORT", what), events, 0);
    else begin
      expect_equal($sformatf("%s: events after the ABORT of a snoop not tracked", what), events, 1);
      expect_log($sformatf("%s: after the ABORT of a snoop not tracked", what), BL2_UNIT_FSNP, BL2_FSNP_EVT_CRESP_STRAY, 1'b0);
    end
    expect_equal($sformatf("%s: memory copy poisoned", what), u_mem.poisoned.exists(line) && u_mem.poisoned[line], 0);
    $display("tb: %s: %s, %0d events", what, tracked ? "tracked" : "untracked", events);
    core_expect(owner, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
  endtask

  // Combined response of P on link d - 1 against the pass of Q: P's combined response arriving
  // here and Q's partial response leaving, counted from the round's start.
  bit     ac_armed;
  int     ac_link;
  int     ac_rtag_p;
  longint ac_cresp_p;
  longint ac_presp[$];

  always @(posedge clk) begin
    if (ac_armed) begin
      if (lnk_rx_r2_valid[ac_link] && lnk_rx_r2_hdr[ac_link*47 +: 3] == bl2_rdie_pkg::T2_CRESP && ac_cresp_p < 0)
        ac_cresp_p = cycle;
      if (lnk_tx_r2_valid[ac_link] && lnk_tx_r2_hdr[ac_link*47 +: 3] == bl2_rdie_pkg::T2_PRESP)
        ac_presp.push_back(cycle);
    end
  end

  // Returns the cycles from the round's start to P's combined response here (cresp_at) and from
  // Q's broadcast to its partial response leaving (presp_at).
  task automatic cresp_pass_case(int d, int set, int gap, output longint cresp_at, output longint presp_at);
    string what = $sformatf("link %0d, second read %0d cycles after the first", d - 1, gap);
    line_t p = fab_line(2, set, 4 + d, 0);
    line_t q = fab_line(2, set, 8 + d, 0);
    int results[2];
    longint started;
    longint q_started;
    logic [31:0] events;

    core_expect(10, CMD_FETCH_EX, p, ST_GRANT_EX);
    core_expect(10, CMD_STORE, p, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
    core_expect(11, CMD_FETCH_EX, q, ST_GRANT_EX);
    core_expect(11, CMD_STORE, q, ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
    wait_all_idle();
    repeat (20) @(posedge clk);
    clear_events();
    ac_link = d - 1;
    ac_cresp_p = -1;
    ac_presp.delete();
    ac_armed = 1;
    started = cycle;
    q_started = cycle + gap;
    fork
      die_request(d, bl2_rdie_pkg::FC_READ_RO, p, results[0]);
      begin
        repeat (gap) @(posedge clk);
        die_request(d, bl2_rdie_pkg::FC_READ_RO, q, results[1]);
      end
    join
    repeat (CRESP_FLIGHT) @(posedge clk);
    ac_armed = 0;
    for (int i = 0; i < 2; i++)
      if (results[i] != bl2_rdie_pkg::R_IM_HIT && results[i] != bl2_rdie_pkg::R_IM_HIT_XI)
        tb_fail("test", $sformatf("%s: read %0d combined %s, expected IM Hit from this die", what, i,
                                  bl2_rdie_pkg::resp_name(results[i])));
    expect_equal($sformatf("%s: die %0d's copy of P", what, d),
                 bl2_rdie_pkg::dies[d].data.exists(p) && bl2_rdie_pkg::dies[d].data[p] == bl2_ref_model::value_of(p), 1);
    expect_equal($sformatf("%s: die %0d's copy of Q", what, d),
                 bl2_rdie_pkg::dies[d].data.exists(q) && bl2_rdie_pkg::dies[d].data[q] == bl2_ref_model::value_of(q), 1);
    u_apb.read(BL2_REG_ERR_CNT, events);
    expect_equal($sformatf("%s: events", what), events, 0);
    cresp_at = -1;
    presp_at = -1;
    if (ac_cresp_p < 0 || ac_presp.size() < 2)
      tb_fail("test", $sformatf("%s: P's combined response at %0d, %0d partial responses sent", what, ac_cresp_p, ac_presp.size()));
    else begin
      cresp_at = ac_cresp_p - started;
      presp_at = ac_presp[1] - q_started;
    end
    $display("tb: %s: P's combined response here %0d cycles after the start, Q's partial response %0d after Q's start (%0d apart)",
             what, cresp_at, presp_at, q_started + presp_at - started - cresp_at);
    core_expect(10, CMD_FETCH_RO, p, ST_GRANT_RO);
    core_expect(11, CMD_FETCH_RO, q, ST_GRANT_RO);
    wait_all_idle();
  endtask

  task automatic test_abort_links();
    int links = 7;
    int first = 3;
    int last = 8;
    int spread = 3;
    int n = 0;
    void'($value$plusargs("links=%d", links));
    void'($value$plusargs("abort_first=%d", first));
    void'($value$plusargs("abort_last=%d", last));
    void'($value$plusargs("spread=%d", spread));
    for (int d = 1; d <= 3; d++) die_wires(d, AL_WIRE);
    u_apb.write(BL2_REG_TO_XI, 32'd392);
    u_apb.write(BL2_REG_TO_PRESP, 32'd392);
    u_apb.write(BL2_REG_TO_CRESP, 32'd140);
    u_apb.write(BL2_REG_TO_MEM, 32'd560);
    u_apb.write(BL2_REG_TO_SNP, 32'(ABORT_TO_SNP));
    u_apb.write(BL2_REG_TO_FRESP, 32'(ABORT_TO_FRESP));
    fabric_start(3'b111);
    for (int d = 1; d <= 3; d++) begin
      `BL2_DIE(d, to_fresp = ABORT_TO_FRESP)
      `BL2_DIE(d, to_presp = 392)
      `BL2_DIE(d, keep_record = 1)
    end

    for (int l = 0; l < LINKS; l++) begin
      bit tracked_seen = 0;
      bit untracked_seen = 0;
      bit q_first = 0;
      bit cresp_first = 0;
      longint cresp_at;
      longint presp_at;
      int near;
      if (!links[l]) continue;

      // ABORTs across the pass result
      for (int delay = first; delay <= last; delay++) begin
        bit tracked;
        abort_link_case(l + 1, l, 8 + n++, delay, tracked);
        if (tracked) tracked_seen = 1;
        else untracked_seen = 1;
      end
      if (!tracked_seen || !untracked_seen)
        tb_fail("test", $sformatf("link %0d: the ABORT sweep did not cross the pass result (tracked %0d, untracked %0d)",
                                  l, tracked_seen, untracked_seen));

      // A first round with Q well behind P measures both paths. Q's start then moves so that its
      // partial response leaves from spread cycles before P's combined response arrives to
      // spread cycles after.
      cresp_pass_case(l + 1, 8 + n++, 300, cresp_at, presp_at);
      near = int'(cresp_at - presp_at);
      if (near < spread) tb_fail("test", $sformatf("link %0d: Q's pass cannot be brought %0d cycles ahead of P's combined response", l, spread));
      for (int gap = near - spread; gap <= near + spread; gap++) begin
        longint apart;
        cresp_pass_case(l + 1, 8 + n++, gap, cresp_at, presp_at);
        apart = gap + presp_at - cresp_at;
        if (apart < 0) q_first = 1;
        if (apart > 0) cresp_first = 1;
      end
      if (!q_first || !cresp_first)
        tb_fail("test", $sformatf("link %0d: Q's partial response did not leave both before and after P's combined response arrived", l));
    end
    fabric_report();
  endtask

  `BL2_TEST("abort_links", test_abort_links())
`undef BL2_DIE
`undef BL2_DIE_GET
`endif
