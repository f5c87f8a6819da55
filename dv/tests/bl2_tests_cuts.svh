  // TIMING SWEEPS
  // Each sweep moves one request, release or link reset a cycle at a time across the window in
  // which two events meet at the ports, so that a design change of one cycle still lands on a
  // case. Each sweep also checks at the ports that its offsets crossed the meeting.

  // XI WATCH
  // A core that sends a fetch of a line while holding no copy of it can only get an XI for that
  // line from a pass after its own, so any such XI offered before the core has taken the last
  // beat of its answer overtook the grant.
  localparam int WATCHED = 3;

  bit     watch_on;
  int     watch_core[WATCHED];
  line_t  watch_line[WATCHED];
  bit     watch_open[WATCHED];
  int     watch_tag[WATCHED];
  longint watch_sent[WATCHED];     // transfer of the watched fetch
  longint watch_first[WATCHED];    // first beat of its answer offered
  longint watch_last[WATCHED];     // last beat of its answer taken
  longint watch_offer[WATCHED];    // first XI for the line offered
  longint watch_xi[WATCHED];       // first XI for the line accepted
  longint watch_ack[WATCHED];      // first acknowledgment after it
  int     watch_overtaken;

  function automatic void watch_add(int i, int c, line_t line);
    watch_core[i] = c;
    watch_line[i] = line;
    watch_open[i] = 0;
    watch_tag[i] = -1;
    watch_sent[i] = -1;
    watch_first[i] = -1;
    watch_last[i] = -1;
    watch_offer[i] = -1;
    watch_xi[i] = -1;
    watch_ack[i] = -1;
  endfunction

  // An entry whose core does not fetch its line during the round only times the XIs for it.
  function automatic void watch_start(int first, int second, line_t line);
    watch_add(0, first, line);
    watch_add(1, second, line);
    watch_add(2, -1, line);
    watch_on = 1;
  endfunction

  always @(posedge clk) begin
    if (watch_on) begin
      for (int i = 0; i < WATCHED; i++) begin
        int c = watch_core[i];
        logic [2:0] status;
        bit xi_here;
        if (c < 0) continue;
        status = core_rsp_status[c*BL2_STAT_W +: BL2_STAT_W];
        xi_here = core_xi_valid[c] && core_xi_line[c*BL2_LINE_W +: BL2_LINE_W] == watch_line[i];

        if (watch_sent[i] < 0 && core_req_valid[c] && core_req_ready[c] &&
            is_fetch_class(core_req_cmd[c*BL2_CMD_W +: BL2_CMD_W]) &&
            core_req_addr[c*BL2_PA_W + 6 +: BL2_LINE_W] == watch_line[i]) begin
          watch_open[i] = 1;
          watch_tag[i] = int'(core_req_tag[c*BL2_TAG_W +: BL2_TAG_W]);
          watch_sent[i] = cycle;
        end

        if (watch_open[i] && xi_here) begin
          watch_overtaken++;
          tb_fail("test", $sformatf("XI for %s offered to core %0d while its fetch of the line (tag %0d, sent in cycle %0d) was not answered",
                                    bl2_ref_model::lname(watch_line[i]), c, watch_tag[i], watch_sent[i]));
        end
        if (xi_here && watch_offer[i] < 0) watch_offer[i] = cycle;
        if (xi_here && core_xi_ready[c] && watch_xi[i] < 0) watch_xi[i] = cycle;
        if (watch_xi[i] >= 0 && watch_xi[i] < cycle && core_xia_valid[c] && watch_ack[i] < 0) watch_ack[i] = cycle;

        if (watch_open[i] && core_rsp_valid[c] && int'(core_rsp_tag[c*BL2_TAG_W +: BL2_TAG_W]) == watch_tag[i]) begin
          if (watch_first[i] < 0) watch_first[i] = cycle;
          if (core_rsp_ready[c] && (core_rsp_beat[c] || !two_beats(status))) begin
            watch_open[i] = 0;
            watch_last[i] = cycle;
          end
        end
      end
    end
  end

  // Each core returns every credit and every copy it holds equals the L2 value.
  task automatic settle_cores(int first, int second);
    wait_all_idle();
    `BL2_CORE(first, check_copies())
    `BL2_CORE(second, check_copies())
  endtask

  // Ends of two fetches of one line by two cores, from the order of their grants. The fetch
  // answered last was served last, and its pass took from the other what the local results
  // give. Returns the hold each core must be left with.
  function automatic void pair_holds(logic [3:0] cmds[2], int last, output int holds[2]);
    int other = 1 - last;
    bit last_ex = cmds[last] == CMD_FETCH_EX;
    holds[last] = last_ex ? HOLD_EX : HOLD_RO;
    holds[other] = last_ex ? HOLD_NONE : HOLD_RO;
  endfunction

  // XI AND GRANT OF ONE LINE TO ONE CORE
  // Core A fetches a line and core B fetches it a swept number of cycles later, so that B's XI
  // to A reaches A's port in the cycles around A's grant. The line is held by the L2 alone
  // (hits), or missing (misses, which fill from memory with no die up and leave the grant in
  // the core's fill slot). In the held modes A's response port is held low until a swept cycle
  // after B was sent, so that B's XI waits for a grant that A takes in that cycle.
  localparam int XS_EX_EX       = 0;   // FETCH_EX then FETCH_EX, invalidate of an exclusive copy
  localparam int XS_RO_EX       = 1;   // FETCH_RO then FETCH_EX, invalidate of a read-only copy
  localparam int XS_EX_RO       = 2;   // FETCH_EX and a store, then FETCH_RO, demote
  localparam int XS_MISS_EX_EX  = 3;
  localparam int XS_HELD_EX_EX  = 4;
  localparam int XS_HELD_MISS   = 5;
  localparam int XS_MODES       = 6;
  localparam int XS_OFFSETS     = 24;

  function automatic string xs_name(int mode);
    case (mode)
      XS_EX_EX:      return "hit, FETCH_EX after FETCH_EX";
      XS_RO_EX:      return "hit, FETCH_EX after FETCH_RO";
      XS_EX_RO:      return "hit, FETCH_RO after FETCH_EX and a store";
      XS_MISS_EX_EX: return "miss, FETCH_EX after FETCH_EX";
      XS_HELD_EX_EX: return "hit with A's response held, FETCH_EX after FETCH_EX";
      default:       return "miss with A's response held, FETCH_EX after FETCH_EX";
    endcase
  endfunction

  task automatic xi_sweep_round(int mode, int offset, int miss_lead, output longint gap, output longint latency);
    int n = mode * XS_OFFSETS + offset;
    line_t line = make_line(n % 4, (n / 4) % SETS, 3 + n / (4 * SETS));
    int cores[2];
    logic [3:0] cmds[2];
    int tickets[2];
    core_op_t ops[2];
    core_op_t store_op;
    int store_ticket = -1;
    int holds[2];
    int last;
    bit miss = mode == XS_MISS_EX_EX || mode == XS_HELD_MISS;
    bit held = mode == XS_HELD_EX_EX || mode == XS_HELD_MISS;
    longint posted;
    string what = $sformatf("%s, offset %0d", xs_name(mode), offset);

    cores[0] = 2 * (n % 4);
    cores[1] = cores[0] + 1;
    cmds[0] = mode == XS_RO_EX ? CMD_FETCH_RO : CMD_FETCH_EX;
    cmds[1] = mode == XS_EX_RO ? CMD_FETCH_RO : CMD_FETCH_EX;
    if (!miss) begin
      core_expect(12, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(12, CMD_UNTOUCH, line, ST_DONE);
    end
    wait_all_idle();

    watch_start(cores[0], cores[1], line);
    if (held) core_holds(cores[0], 1'b1, 1'b0, 1'b0);
    posted = cycle;
    tickets[0] = core_post(cores[0], cmds[0], line);
    if (held) begin
      if (miss) repeat (10) @(posedge clk);
      else while (!core_rsp_valid[cores[0]]) @(posedge clk);
      tickets[1] = core_post(cores[1], cmds[1], line);
      if (miss) while (!core_rsp_valid[cores[0]]) @(posedge clk);
      repeat (offset) @(posedge clk);
      core_holds(cores[0], 1'b0, 1'b0, 1'b0);
    end else begin
      repeat (miss ? miss_lead + offset : offset) @(posedge clk);
      tickets[1] = core_post(cores[1], cmds[1], line);
    end

    core_wait(cores[0], tickets[0], ops[0]);
    if (mode == XS_EX_RO && ops[0].status == ST_GRANT_EX)
      store_ticket = core_post(cores[0], CMD_STORE, line, 1'b0, 32'h0ff0_0ff0, {8{$urandom}});
    core_wait(cores[1], tickets[1], ops[1]);
    if (store_ticket >= 0) core_wait(cores[0], store_ticket, store_op);
    settle_cores(cores[0], cores[1]);
    watch_on = 0;

    // statuses and the holds that the order of the two passes gives
    expect_equal($sformatf("%s: status of A", what), ops[0].status, cmds[0] == CMD_FETCH_EX ? ST_GRANT_EX : ST_GRANT_RO);
    expect_equal($sformatf("%s: status of B", what), ops[1].status, cmds[1] == CMD_FETCH_EX ? ST_GRANT_EX : ST_GRANT_RO);
    if (watch_first[0] < 0 || watch_first[1] < 0 || watch_first[0] == watch_first[1])
      tb_fail("test", $sformatf("%s: first beats in cycles %0d and %0d, expected two different cycles", what,
                                watch_first[0], watch_first[1]));
    last = watch_first[1] > watch_first[0] ? 1 : 0;
    pair_holds(cmds, last, holds);
    expect_hold(cores[0], line, holds[0]);
    expect_hold(cores[1], line, holds[1]);

    // A grant may leave before the acknowledgment only where every XI invalidates a read-only
    // copy, and never before that XI is accepted.
    gap = -1;
    if (last == 1 && watch_xi[0] >= 0) begin
      gap = watch_offer[0] - watch_last[0];
      if (watch_first[1] <= watch_xi[0])
        tb_fail("test", $sformatf("%s: B's first beat in cycle %0d, not after A accepted the XI in cycle %0d", what,
                                  watch_first[1], watch_xi[0]));
      if (cmds[0] == CMD_FETCH_EX && !(watch_ack[0] >= 0 && watch_first[1] > watch_ack[0]))
        tb_fail("test", $sformatf("%s: B's first beat in cycle %0d, before A acknowledged its XI (cycle %0d)", what,
                                  watch_first[1], watch_ack[0]));
    end
    if (last == 1 && watch_xi[0] < 0 && !(cmds[0] == CMD_FETCH_RO && cmds[1] == CMD_FETCH_RO))
      tb_fail("test", $sformatf("%s: B was served after A and A got no XI", what));
    latency = watch_first[0] - posted;
    $display("tb: %s: A first beat %0d, last %0d, B first beat %0d, XI to A offered %0d, taken %0d, acknowledged %0d",
             what, watch_first[0], watch_last[0], watch_first[1], watch_offer[0], watch_xi[0], watch_ack[0]);
  endtask

  // The miss modes post B so that it reaches its pass in the cycles before A's grant: a first
  // round measures A's miss from its post to its first beat, and the sweep then posts B from
  // XS_OFFSETS cycles before that point.
  // The plusargs +modes (a mask of the modes), +sweep_first and +sweep_last cut the sweep down
  // for the quick list. A hit is served after the earlier tracker of its line completes, which
  // is at the core's last beat, so only the misses, whose grant can wait in the core's fill
  // slot with the tracker free, can put B's XI at A's port while the grant waits there. The
  // held miss must therefore cross that point: some rounds with the XI offered in the two cycles
  // after the last beat, and some with the XI later.
  task automatic sweep_range(int last_default, output int first, output int last);
    first = 0;
    last = last_default;
    void'($value$plusargs("sweep_first=%d", first));
    void'($value$plusargs("sweep_last=%d", last));
  endtask

  task automatic test_xi_grant_sweep();
    int modes = (1 << XS_MODES) - 1;
    int first;
    int last;
    int near = 0;
    int far = 0;
    void'($value$plusargs("modes=%d", modes));
    sweep_range(XS_OFFSETS - 1, first, last);
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int mode = 0; mode < XS_MODES; mode++) begin
      int miss_lead = 0;
      if (!modes[mode]) continue;
      if (mode == XS_MISS_EX_EX) begin
        line_t line = make_line(3, SETS - 1, 60);
        core_op_t op;
        longint posted = cycle;
        watch_start(0, -1, line);
        core_wait(0, core_post(0, CMD_FETCH_EX, line), op);
        watch_on = 0;
        miss_lead = int'(watch_first[0] - posted) - XS_OFFSETS;
        $display("tb: a miss takes %0d cycles from its post to its first beat, B is posted from %0d cycles", watch_first[0] - posted, miss_lead);
        if (miss_lead < 0) tb_fail("test", "miss latency shorter than the sweep");
        wait_all_idle();
      end
      for (int offset = first; offset <= last; offset++) begin
        longint gap;
        longint latency;
        xi_sweep_round(mode, offset, miss_lead, gap, latency);
        if (mode == XS_HELD_MISS && gap >= 0 && gap <= 2) near++;
        if (mode == XS_HELD_MISS && gap > 2) far++;
      end
    end
    if (modes[XS_HELD_MISS]) begin
      $display("tb: held miss: %0d rounds with the XI offered within two cycles of the grant's last beat, %0d later", near, far);
      if (near == 0 || far == 0) tb_fail("test", "the held miss sweep did not cross the grant's last beat");
    end
    expect_equal("XIs offered ahead of a grant", watch_overtaken, 0);
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  `BL2_TEST("xi_grant_sweep", test_xi_grant_sweep())

  // ADMISSION OF REQUESTS OF ONE LINE
  // Two cores send fetches of one line with their transfers from three cycles apart one way to
  // three the other, on a line that hits and on one that misses. Whichever pass comes first, the
  // two are served one after the other, each is answered exactly once, no XI overtakes a grant
  // and every credit comes back. One core then sends two fetches of one line in adjacent or
  // nearly adjacent cycles, which must be answered in request order, and a request that reuses
  // the tag of the core's outstanding miss from zero to eight cycles after it, which must be
  // answered ERROR while the miss completes.
  localparam int AP_SPREAD = 3;

  task automatic admit_pair_round(int kind, bit miss, int offset, int n, output int seen);
    line_t line = make_line(n % 4, 40 + (n / 4) % (SETS - 40), 5 + n / (4 * (SETS - 40)));
    int cores[2];
    logic [3:0] cmds[2];
    int tickets[2];
    core_op_t ops[2];
    int holds[2];
    int last;
    string what;

    cores[0] = 4 + 2 * (n % 4);
    cores[1] = cores[0] + 1;
    cmds[0] = kind == 1 ? CMD_FETCH_RO : CMD_FETCH_EX;
    cmds[1] = kind == 2 ? CMD_FETCH_RO : CMD_FETCH_EX;
    what = $sformatf("%s %s and %s %s, B %0d cycles after A", miss ? "miss" : "hit", cmd_name(cmds[0]),
                     cmd_name(cmds[1]), bl2_ref_model::lname(line), offset);
    if (!miss) begin
      core_expect(13, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(13, CMD_UNTOUCH, line, ST_DONE);
    end
    wait_all_idle();

    watch_start(cores[0], cores[1], line);
    if (offset >= 0) begin
      tickets[0] = core_post(cores[0], cmds[0], line);
      repeat (offset) @(posedge clk);
      tickets[1] = core_post(cores[1], cmds[1], line);
    end else begin
      tickets[1] = core_post(cores[1], cmds[1], line);
      repeat (-offset) @(posedge clk);
      tickets[0] = core_post(cores[0], cmds[0], line);
    end
    core_wait(cores[0], tickets[0], ops[0]);
    core_wait(cores[1], tickets[1], ops[1]);
    settle_cores(cores[0], cores[1]);
    watch_on = 0;

    seen = int'(watch_sent[1] - watch_sent[0]);
    expect_equal($sformatf("%s: status of A", what), ops[0].status, cmds[0] == CMD_FETCH_EX ? ST_GRANT_EX : ST_GRANT_RO);
    expect_equal($sformatf("%s: status of B", what), ops[1].status, cmds[1] == CMD_FETCH_EX ? ST_GRANT_EX : ST_GRANT_RO);
    if (watch_first[0] == watch_first[1])
      tb_fail("test", $sformatf("%s: both first beats in cycle %0d", what, watch_first[0]));
    last = watch_first[1] > watch_first[0] ? 1 : 0;
    pair_holds(cmds, last, holds);
    expect_hold(cores[0], line, holds[0]);
    expect_hold(cores[1], line, holds[1]);
    if (cmds[0] == CMD_FETCH_EX || cmds[1] == CMD_FETCH_EX) begin
      int first = 1 - last;
      if (watch_xi[first] < 0)
        tb_fail("test", $sformatf("%s: the core served first got no XI", what));
      else if (watch_first[last] <= watch_xi[first])
        tb_fail("test", $sformatf("%s: the later grant's first beat in cycle %0d, not after the XI was taken in cycle %0d",
                                  what, watch_first[last], watch_xi[first]));
    end
  endtask

  task automatic own_pair_round(bit miss, int gap, int n);
    line_t line = make_line(n % 4, 40 + (n / 4) % (SETS - 40), 9 + n / (4 * (SETS - 40)));
    int c = 12 + n % 4;
    int tickets[2];
    core_op_t ops[2];
    string what = $sformatf("core %0d %s FETCH_RO and FETCH_EX %0d cycles apart", c, miss ? "miss" : "hit", gap);
    if (!miss) begin
      core_expect(13, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(13, CMD_UNTOUCH, line, ST_DONE);
    end
    wait_all_idle();
    tickets[0] = core_post(c, CMD_FETCH_RO, line);
    repeat (gap) @(posedge clk);
    tickets[1] = core_post(c, CMD_FETCH_EX, line);
    core_wait(c, tickets[0], ops[0]);
    core_wait(c, tickets[1], ops[1]);
    wait_all_idle();
    `BL2_CORE(c, check_copies())
    expect_equal($sformatf("%s: transfer gap", what), ops[1].t_sent - ops[0].t_sent, gap == 0 ? 1 : gap);
    expect_equal($sformatf("%s: status of the first", what), ops[0].status, ST_GRANT_RO);
    expect_equal($sformatf("%s: status of the second", what), ops[1].status, ST_GRANT_EX);
    if (ops[1].t_first <= ops[0].t_done)
      tb_fail("test", $sformatf("%s: the second answered from cycle %0d, before the first ended in cycle %0d", what,
                                ops[1].t_first, ops[0].t_done));
    expect_hold(c, line, HOLD_EX);
  endtask

  task automatic reuse_round(int gap, int n);
    line_t line = make_line(n % 4, 40 + (n / 4) % (SETS - 40), 13 + n / (4 * (SETS - 40)));
    line_t other = make_line(n % 4, 40 + (n / 4) % (SETS - 40), 17 + n / (4 * (SETS - 40)));
    int c = 8 + n % 4;
    int tickets[2];
    core_op_t first;
    core_op_t reuse;
    logic [31:0] errors;
    int unsigned reads;
    string what = $sformatf("core %0d tag reused %0d cycles after a miss", c, gap);
    wait_all_idle();
    u_apb.read(BL2_REG_ERR_CNT, errors);
    reads = u_mem.n_reads;
    tickets[0] = core_post(c, CMD_FETCH_RO, line);
    repeat (gap) @(posedge clk);
    tickets[1] = core_post(c, CMD_FETCH_EX, other, 1'b0, '0, '0, ILL_TAG);
    core_wait(c, tickets[1], reuse);
    core_wait(c, tickets[0], first);
    wait_all_idle();
    `BL2_CORE(c, check_copies())
    if (reuse.tag != first.tag || reuse.t_sent >= first.t_done)
      tb_fail("test", $sformatf("%s: the request (tag %0d, sent %0d) did not reuse the tag of the outstanding miss (tag %0d, %0d to %0d)",
                                what, reuse.tag, reuse.t_sent, first.tag, first.t_sent, first.t_done));
    expect_equal($sformatf("%s: transfer gap", what), reuse.t_sent - first.t_sent, gap == 0 ? 1 : gap);
    expect_equal($sformatf("%s: status of the reuse", what), reuse.status, ST_ERROR);
    expect_equal($sformatf("%s: status of the miss", what), first.status, ST_GRANT_RO);
    expect_equal($sformatf("%s: memory reads", what), u_mem.n_reads - reads, 1);
    expect_reg($sformatf("%s: ERR_CNT", what), BL2_REG_ERR_CNT, errors + 1);
    expect_hold(c, line, HOLD_RO);
    expect_hold(c, other, HOLD_NONE);
  endtask

  // +modes is a mask of the three pairs of commands (bits 0 to 2), the fetches of one core
  // (bit 3) and the reused tag (bit 4); +spread narrows the offsets of the pairs.
  task automatic test_admit_pair_sweep();
    int n = 0;
    int modes = 31;
    int spread = AP_SPREAD;
    void'($value$plusargs("modes=%d", modes));
    void'($value$plusargs("spread=%d", spread));
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int kind = 0; kind < 3; kind++)
      for (int miss = 0; miss < 2; miss++) begin
        bit hit_offset[2 * AP_SPREAD + 1];
        if (!modes[kind]) continue;
        foreach (hit_offset[i]) hit_offset[i] = 0;
        for (int offset = -spread; offset <= spread; offset++) begin
          int seen;
          admit_pair_round(kind, miss[0], offset, n++, seen);
          if (seen >= -spread && seen <= spread) hit_offset[seen + AP_SPREAD] = 1;
        end
        // the transfers at the ports must have met at every offset of the sweep
        for (int i = -spread; i <= spread; i++)
          if (!hit_offset[i + AP_SPREAD])
            tb_fail("test", $sformatf("kind %0d, %s: no round transferred B %0d cycles after A", kind, miss ? "miss" : "hit", i));
      end
    if (modes[3])
      for (int miss = 0; miss < 2; miss++)
        for (int gap = 0; gap < 4; gap++) own_pair_round(miss[0], gap, n++);
    if (modes[4])
      for (int gap = 0; gap <= 8; gap++) reuse_round(gap, n++);
    expect_equal("XIs offered ahead of a grant", watch_overtaken, 0);
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  `BL2_TEST("admit_pair_sweep", test_admit_pair_sweep())

`ifndef BL2_TB_UP
  // FILL FROM THE LINK AND AN XI AT ONE CORE
  // Core A reads line X, which die 1 holds changed and sends as IM data, or which die 1 is home
  // of with its memory copy poisoned. Core B takes line Y exclusive, which A holds read-only, so
  // that B's XI to A for Y reaches A's port in the cycles around A's first beat of X. In a third
  // mode A takes X exclusive from die 1 with its response port held, B fetches X exclusive
  // behind it, and A's port is released a swept number of cycles after the grant is offered, so
  // that B's XI waits for a grant from the link that A takes in that cycle.
  localparam int FX_SPREAD = 6;
  localparam int FX_SAME = 12;
  localparam int FX_IM = 0;
  localparam int FX_POISON = 1;
  localparam int FX_SAME_LINE = 2;

  function automatic string fx_name(int mode);
    case (mode)
      FX_IM:     return "IM data from die 1 and an XI for another line";
      FX_POISON: return "poisoned memory data from die 1 and an XI for another line";
      default:   return "IM data from die 1, held at A, and B's fetch of the same line";
    endcase
  endfunction

  // With lead below zero the round measures: B is posted once A is answered, and the round
  // returns A's time from post to first beat and B's time from post to its XI at A.
  task automatic fill_xi_round(int mode, int offset, int lead, int n, output longint rel,
                               output longint fill_time, output longint xi_time);
    line_t x = mode == FX_POISON ? fab_line(n % 4, 20 + n / 4, 7, 1) : fab_line(n % 4, 20 + n / 4, 7, 2);
    line_t y = fab_line(n % 4, 20 + n / 4, 8, 0);
    int a = n % 4;
    int b = 4 + n % 4;
    int tickets[2];
    core_op_t ops[2];
    logic [2:0] expected;
    longint posted;
    longint b_posted;
    string what = $sformatf("%s, offset %0d", fx_name(mode), offset);

    if (mode == FX_POISON) begin
      bl2_rdie_pkg::dies[1].memory_poison[x] = 1;
      bl2_ref_model::mark_poison(x);
    end else die_owns(1, x, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    if (mode != FX_SAME_LINE) core_expect(a, CMD_FETCH_RO, y, ST_GRANT_RO);
    wait_all_idle();
    repeat (20) @(posedge clk);

    watch_add(0, a, x);
    watch_add(1, b, mode == FX_SAME_LINE ? x : y);
    watch_add(2, a, y);
    watch_on = 1;
    if (mode == FX_SAME_LINE && lead >= 0) core_holds(a, 1'b1, 1'b0, 1'b0);
    posted = cycle;
    tickets[0] = core_post(a, mode == FX_SAME_LINE ? CMD_FETCH_EX : CMD_FETCH_RO, x);
    if (lead < 0) core_wait(a, tickets[0], ops[0]);
    else if (mode == FX_SAME_LINE) repeat (20) @(posedge clk);
    else repeat (lead + offset) @(posedge clk);
    b_posted = cycle;
    tickets[1] = core_post(b, CMD_FETCH_EX, mode == FX_SAME_LINE ? x : y);
    if (mode == FX_SAME_LINE && lead >= 0) begin
      while (!core_rsp_valid[a]) @(posedge clk);
      repeat (offset) @(posedge clk);
      core_holds(a, 1'b0, 1'b0, 1'b0);
    end
    if (lead >= 0) core_wait(a, tickets[0], ops[0]);
    core_wait(b, tickets[1], ops[1]);
    settle_cores(a, b);
    watch_on = 0;

    expected = mode == FX_POISON ? ST_POISON : mode == FX_SAME_LINE ? ST_GRANT_EX : ST_GRANT_RO;
    expect_equal($sformatf("%s: status of A's fill", what), ops[0].status, expected);
    expect_equal($sformatf("%s: status of B", what), ops[1].status, ST_GRANT_EX);
    fill_time = watch_first[0] - posted;
    if (mode == FX_SAME_LINE) begin
      xi_time = watch_offer[0] - b_posted;
      rel = watch_offer[0] - watch_last[0];
      expect_hold(a, x, HOLD_NONE);
      expect_hold(b, x, HOLD_EX);
      if (watch_ack[0] < 0 || watch_first[1] <= watch_ack[0])
        tb_fail("test", $sformatf("%s: B's first beat in cycle %0d, A's XI acknowledged in cycle %0d", what, watch_first[1],
                                  watch_ack[0]));
      expect_die_state_soon(1, x, bl2_rdie_pkg::S_INV);
    end else begin
      xi_time = watch_offer[2] - b_posted;
      rel = watch_offer[2] - watch_first[0];
      expect_hold(a, x, mode == FX_POISON ? HOLD_NONE : HOLD_RO);
      expect_hold(a, y, HOLD_NONE);
      expect_hold(b, y, HOLD_EX);
      // an invalidate of a read-only copy lets B's grant go once A has taken the XI
      if (watch_xi[2] < 0 || watch_first[1] <= watch_xi[2])
        tb_fail("test", $sformatf("%s: B's first beat in cycle %0d, A's XI for the other line taken in cycle %0d", what,
                                  watch_first[1], watch_xi[2]));
      if (mode == FX_IM) expect_die_state_soon(1, x, bl2_rdie_pkg::S_MC_RO);
    end
    $display("tb: %s: A first beat %0d, last %0d, XI to A offered %0d (%0d after the %s), B first beat %0d",
             what, watch_first[0], watch_last[0], mode == FX_SAME_LINE ? watch_offer[0] : watch_offer[2], rel,
             mode == FX_SAME_LINE ? "grant's last beat" : "fill's first beat", watch_first[1]);
  endtask

  task automatic test_fill_xi_sweep();
    int n = 0;
    int modes = 7;
    int spread = FX_SPREAD;
    int same = FX_SAME;
    void'($value$plusargs("modes=%d", modes));
    void'($value$plusargs("spread=%d", spread));
    void'($value$plusargs("same=%d", same));
    fabric_start(3'b111);
    u_apb.write(BL2_REG_TO_XI, 32'hffff);
    for (int mode = 0; mode < 3; mode++) begin
      longint rel;
      longint fill_time;
      longint xi_time;
      int lead;
      int first;
      int count;
      bit xi_first = 0;
      bit fill_first = 0;
      if (!modes[mode]) continue;
      fill_xi_round(mode, 0, -1, n++, rel, fill_time, xi_time);
      $display("tb: %s: fill %0d cycles from post to first beat, XI %0d cycles after B's post", fx_name(mode),
               fill_time, xi_time);
      if (mode == FX_SAME_LINE) begin
        lead = 0;
        first = 0;
        count = same;
      end else begin
        lead = int'(fill_time - xi_time) - FX_SPREAD;
        first = FX_SPREAD - spread;
        count = 2 * spread + 1;
      end
      if (lead < 0) tb_fail("test", $sformatf("%s: the XI path is longer than the fill", fx_name(mode)));
      for (int offset = first; offset < first + count; offset++) begin
        fill_xi_round(mode, offset, lead, n++, rel, fill_time, xi_time);
        if (mode == FX_SAME_LINE ? rel <= 2 : rel <= 0) xi_first = 1;
        if (mode == FX_SAME_LINE ? rel > 2 : rel >= 0) fill_first = 1;
      end
      // The sweep must cross the fill: for another line some XIs offered before the fill's first
      // beat and some after, because no order is specified between them and the design may hold
      // either one back; for the same line some within two cycles of the grant's last beat and
      // some later.
      if (!xi_first || !fill_first) tb_fail("test", $sformatf("%s: the XIs of the sweep did not cross the fill", fx_name(mode)));
    end
    expect_equal("XIs offered ahead of a grant", watch_overtaken, 0);
    fabric_report();
  endtask

  `BL2_TEST("fill_xi_sweep", test_fill_xi_sweep())
  // SNOOPS AS A LINK GOES DOWN AND COMES UP
  // Die 1 sends a burst of reads, two of lines homed on die 2, which this die answers Miss at
  // once, and two of lines homed here, which take a snoop tracker and a memory read. Link 0 is
  // reset with its enable set so that the first broadcast reaches this die from SD_SPREAD cycles
  // before the register write that takes the link down to SD_SPREAD cycles after. Die 1 holds back its combined responses,
  // so a tracker left over waits for one. After link init die 1 sends two more reads zero to three
  // cycles after its end is up, which reach this die in the first cycles of its own end being up.
  // Nothing may reach die 1 for a broadcast of the old link-up period once the link is up again:
  // the queued snoops were discarded and their trackers send nothing more. Every read must end
  // Miss, and the lines must read back unchanged.
  localparam int SD_SPREAD = 6;
  localparam int SD_LINES = 4;
  localparam int SD_DOWN = 40;
  localparam int SD_TO_SNP = 560;

  bit     sd_armed;
  longint sd_down;                // the register write that resets link 0
  longint sd_last_init;           // last INIT flit sent on link 0
  longint sd_arrival[$];          // broadcasts reaching this die on link 0
  int     sd_rtag[$];
  int     sd_seq[$];
  line_t  sd_line[$];

  always @(posedge clk) begin
    if (sd_armed) begin
      if (lnk_rx_r1_valid[0] && lnk_rx_r1_hdr[2:0] == bl2_rdie_pkg::T1_BCAST) begin
        bl2_rdie_pkg::bcast_t b;
        b = bl2_rdie_pkg::unpack_bcast(lnk_rx_r1_data[255:0]);
        sd_arrival.push_back(cycle);
        sd_rtag.push_back(b.rtag);
        sd_seq.push_back(b.seq);
        sd_line.push_back(b.line);
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == BL2_REG_LINK_CTRL &&
          apb_pwdata == 32'h107 && sd_down < 0)
        sd_down = cycle;
      if (lnk_tx_r1_valid[0] && lnk_tx_r1_hdr[2:0] == bl2_rdie_pkg::T1_INIT) sd_last_init = cycle;
    end
  end

`define BL2_WAIT_FLAG_CUT(FLAG, LIMIT, WHAT) \
  begin \
    longint flag_started = cycle; \
    while (!(FLAG) && cycle - flag_started < (LIMIT)) @(posedge clk); \
    if (!(FLAG)) tb_fail("test", $sformatf("%s not done after %0d cycles", WHAT, LIMIT)); \
  end

  task automatic link_cut_round(int offset, int lead, int n, output longint rel, output longint rel_up,
                                output longint bcast_time, output longint down_time);
    line_t lines[SD_LINES + 2];
    int results[SD_LINES + 2];
    bit done[SD_LINES + 2];
    int stale_rtag[$];
    int stale_seq[$];
    longint started;
    longint bfm_up;
    longint write_at;
    longint taken;
    int up_wait = (offset + SD_SPREAD) % 4;
    string what = $sformatf("link cut, offset %0d", offset);

    for (int i = 0; i < SD_LINES + 2; i++) begin
      lines[i] = fab_line(1, 8 + n, i, i < SD_LINES && i % 2 != 0 ? 0 : 2);
      done[i] = 0;
      results[i] = -1;
    end
    wait_all_idle();
    sd_arrival.delete();
    sd_rtag.delete();
    sd_seq.delete();
    sd_line.delete();
    sd_down = -1;
    sd_last_init = -1;
    sd_armed = 1;
    g_die[0].u_bfm.cresp_hold = -1;

    // the burst, and the link reset at the swept cycle
    started = cycle;
    for (int i = 0; i < SD_LINES; i++)
      fork
        automatic int k = i;
        begin
          die_request(1, bl2_rdie_pkg::FC_READ_RO, lines[k], results[k]);
          done[k] = 1;
        end
      join_none
    if (lead >= 0) begin
      repeat (lead + offset) @(posedge clk);
      write_at = cycle;
      u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
      repeat (SD_DOWN) @(posedge clk);
      u_apb.write(BL2_REG_LINK_CTRL, 32'h7);

      // reads from die 1 in the first cycles of the link being up again
      while (die_link_up(1)) @(posedge clk);
      while (!die_link_up(1)) @(posedge clk);
      bfm_up = g_die[0].u_bfm.cycle;
      repeat (up_wait) @(posedge clk);
      for (int i = SD_LINES; i < SD_LINES + 2; i++)
        fork
          automatic int k = i;
          begin
            die_request(1, bl2_rdie_pkg::FC_READ_RO, lines[k], results[k]);
            done[k] = 1;
          end
        join_none
      wait_links_up(3'b111, taken);
      u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    end else begin
      done[SD_LINES] = 1;
      done[SD_LINES + 1] = 1;
    end
    for (int i = 0; i < SD_LINES + 2; i++)
      `BL2_WAIT_FLAG_CUT(done[i], 4 * TO_FRESP_RESET, $sformatf("%s: die 1's read %0d", what, i))
    repeat (SD_TO_SNP + 400) @(posedge clk);
    sd_armed = 0;
    g_die[0].u_bfm.cresp_hold = 0;

    // the broadcasts that reached this die before link init
    for (int i = 0; i < sd_arrival.size(); i++) begin
      bit known = 0;
      for (int j = 0; j < SD_LINES + 2; j++) if (sd_line[i] == lines[j]) known = 1;
      if (!known) tb_fail("test", $sformatf("%s: broadcast decoded as %s, not one of die 1's reads", what,
                                           bl2_ref_model::lname(sd_line[i])));
      if (lead >= 0 && sd_arrival[i] <= sd_last_init) begin
        stale_rtag.push_back(sd_rtag[i]);
        stale_seq.push_back(sd_seq[i]);
      end
    end
    bcast_time = sd_arrival.size() > 0 ? sd_arrival[0] - started : -1;
    down_time = sd_down >= 0 ? sd_down - write_at : -1;
    if (lead < 0) begin
      rel = 0;
      rel_up = 0;
    end else begin
      longint first_new = -1;
      if (sd_down < 0 || sd_last_init < 0)
        tb_fail("test", $sformatf("%s: no reset of link 0 seen on the register port (%0d) or no INIT flit after it (%0d)",
                                  what, sd_down, sd_last_init));
      rel = sd_arrival[0] - sd_down;
      foreach (sd_arrival[i]) if (first_new < 0 && sd_arrival[i] > sd_last_init) first_new = sd_arrival[i];
      rel_up = first_new - sd_last_init;
      foreach (g_die[0].u_bfm.seen_record[i]) begin
        bl2_rdie_pkg::seen_t entry = g_die[0].u_bfm.seen_record[i];
        if (entry.at >= bfm_up)
          foreach (stale_rtag[j])
            if (entry.rtag == stale_rtag[j] && entry.seq == stale_seq[j])
              tb_fail("test", $sformatf("%s: region %0d message of kind %0d for rtag %0h seq %0d, a broadcast of the old link-up period, reached die 1 after link init",
                                        what, entry.region, entry.kind, entry.rtag, entry.seq));
      end
    end
    for (int i = 0; i < SD_LINES + 2; i++)
      if (lead < 0 ? i < SD_LINES : 1)
        expect_equal($sformatf("%s: die 1's read %0d", what, i), results[i], bl2_rdie_pkg::R_MISS);
    for (int i = 0; i < SD_LINES + 2; i++)
      if (lead < 0 ? i < SD_LINES : 1) core_expect(8 + i, CMD_FETCH_RO, lines[i], ST_GRANT_RO);
    $display("tb: %s: first broadcast %0d cycles from the burst, link down %0d cycles after the write, first broadcast %0d after the down, first new broadcast %0d after the last INIT flit, %0d stale numbers",
             what, bcast_time, down_time, rel, rel_up, stale_rtag.size());
  endtask

  // A first round without the reset measures die 1's burst to its first broadcast here, and a
  // bounce of link 0 measures the call of the register write to its access cycle.
  task automatic test_link_cut_sweep();
    longint rel;
    longint rel_up;
    longint bcast_time;
    longint down_time;
    int lead;
    bit down_seen[2 * SD_SPREAD + 1];
    bit up_seen[4];
    int n = 0;
    int spread = SD_SPREAD;
    void'($value$plusargs("spread=%d", spread));
    fabric_start(3'b111);
    u_apb.write(BL2_REG_TO_XI, 32'd392);
    u_apb.write(BL2_REG_TO_PRESP, 32'd392);
    u_apb.write(BL2_REG_TO_CRESP, 32'd140);
    u_apb.write(BL2_REG_TO_MEM, 32'd560);
    u_apb.write(BL2_REG_TO_SNP, 32'(SD_TO_SNP));
    u_apb.write(BL2_REG_TO_FRESP, 32'd800);
    g_die[0].u_bfm.keep_record = 1;
    link_cut_round(0, -1, n++, rel, rel_up, bcast_time, down_time);
    begin
      longint write_at = cycle;
      sd_down = -1;
      sd_armed = 1;
      link0_bounce(SD_DOWN);
      sd_armed = 0;
      down_time = sd_down - write_at;
    end
    lead = int'(bcast_time - down_time) - SD_SPREAD;
    $display("tb: first broadcast %0d cycles after the burst, reset written %0d cycles after the call", bcast_time, down_time);
    if (lead < 0) tb_fail("test", "the reset is written later than the burst arrives");
    foreach (down_seen[i]) down_seen[i] = 0;
    foreach (up_seen[i]) up_seen[i] = 0;
    for (int offset = SD_SPREAD - spread; offset <= SD_SPREAD + spread; offset++) begin
      link_cut_round(offset, lead, n++, rel, rel_up, bcast_time, down_time);
      if (rel >= -SD_SPREAD && rel <= SD_SPREAD) down_seen[rel + SD_SPREAD] = 1;
      if (rel_up >= 1 && rel_up <= 4) up_seen[rel_up - 1] = 1;
    end
    $display("tb: first broadcast after link init 1, 2, 3 and 4 cycles after the last INIT flit: %0d %0d %0d %0d",
             up_seen[0], up_seen[1], up_seen[2], up_seen[3]);
    // the sweep must have put a broadcast on every cycle from three before the loss to three after
    for (int i = SD_SPREAD - (spread < 3 ? spread : 3); i <= SD_SPREAD + (spread < 3 ? spread : 3); i++)
      if (!down_seen[i]) tb_fail("test", $sformatf("no round brought a broadcast %0d cycles from the loss", i - SD_SPREAD));
    fabric_report();
  endtask

  `BL2_TEST("link_cut_sweep", test_link_cut_sweep())
`undef BL2_WAIT_FLAG_CUT
`endif
