  // START
  // Every test starts the system with 24-cycle wires unless it sets its own delays.
  // The cycle bound keeps a system run that stalls in retries from running for minutes;
  // +max_cycles raises it for long runs.
  task automatic sys_start(int base = 24, int skew = 0);
    int max_cycles = 30000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    u_watchdog.set_limits(20000, max_cycles);
    set_wire_delays(base, skew);
    reset_system();
  endtask

  // A home that requests a line itself starts its memory read with each broadcast and
  // drops the data when another die sources the line, so those reads are allowed on top.
  function automatic void expect_reads(line_t line, int expected);
    int seen = bl2_sys_model::mem_reads_total(line);
    int home = bl2_sys_model::home_of(line);
    int spare = bl2_sys_model::bcasts_of(line, home);
    if (seen < expected || seen > expected + spare)
      tb_fail("test", $sformatf("%s read from memory %0d times, expected %0d and at most %0d more for the home's own broadcasts",
                                bl2_ref_model::lname(line), seen, expected, spare));
  endfunction

  function automatic void expect_copy(int g, line_t line, int expected);
    int seen = bl2_sys_model::hold_of(g, line);
    if (seen != expected)
      tb_fail("test", $sformatf("%s holds %s in state %0d at its port, expected %0d", bl2_sys_model::who(g),
                                bl2_ref_model::lname(line), seen, expected));
  endfunction

  // LINK INIT
  // Every enabled link comes up and stays up with no traffic, and the link checks see
  // the init and idle flits of every die.
  task automatic test_sys_links();
    sys_start();
    repeat (2000) @(posedge clk);
    u_watchdog.kick();
    wait_links_up(cycle);
  endtask

  // MISSES AT A LOCAL AND A REMOTE HOME
  // Die 0 misses with each fetch command on lines homed on die 0 and on die 1. The home
  // alone reads its memory. Die 1 then reads each line from die 0, the master, with no
  // further memory read.
  task automatic test_sys_fetch();
    logic [3:0] cmds[3] = '{CMD_FETCH_RO, CMD_FETCH_EX, CMD_FETCH_CEX};
    sys_start();
    for (int k = 0; k < 6; k++) begin
      int home = k % 2;
      logic [3:0] cmd = cmds[k / 2];
      line_t line = sys_line(home, k % SLICES, 1, k);
      logic [2:0] expected;
      case (cmd)
        CMD_FETCH_RO: expected = ST_GRANT_RO;
        CMD_FETCH_EX: expected = ST_GRANT_EX;
        default: expected = bl2_ref_model::cex_expect(core_of(0, k % CORES), line);
      endcase
      core_expect(core_of(0, k % CORES), cmd, line, expected);
      expect_equal($sformatf("memory reads of %s at its home", bl2_ref_model::lname(line)),
                   bl2_sys_model::mem_reads_of(line, home), 1);
      expect_reads(line, 1);
      core_expect(core_of(1, k % CORES), CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_reads(line, 1);
      expect_copy(core_of(0, k % CORES), line, HOLD_RO);
    end
  endtask

  // REMOTE INTERVENTION WITH A CORE OWNER
  // A core of die 0 owns the line changed. Die 1 reads it (the owner is demoted), upgrades
  // it (the read-only copies of both dies go), and die 0 takes it back exclusive from die 1's
  // owner. A conditional-exclusive fetch of a line whose owner stored is granted exclusive.
  task automatic test_sys_intervene();
    sys_start();
    for (int home = 0; home < 2; home++) begin
      line_t line = sys_line(home, 2, 5, 10);
      core_expect(core_of(0, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
      core_store(core_of(0, 0), line, 1'b1);
      expect_reads(line, 1);

      core_expect(core_of(1, 0), CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_copy(core_of(0, 0), line, HOLD_RO);
      expect_reads(line, 1);

      core_expect(core_of(0, 1), CMD_FETCH_RO, line, ST_GRANT_RO);
      core_expect(core_of(1, 1), CMD_FETCH_EX, line, ST_GRANT_EX);
      for (int g = 0; g < SYS_CORES; g++) if (g != core_of(1, 1)) expect_copy(g, line, HOLD_NONE);
      core_store(core_of(1, 1), line);

      core_expect(core_of(0, 2), CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_copy(core_of(1, 1), line, HOLD_NONE);
      core_store(core_of(0, 2), line, 1'b1);

      core_expect(core_of(1, 3), CMD_FETCH_CEX, line, bl2_ref_model::cex_expect(core_of(1, 3), line));
      expect_copy(core_of(0, 2), line, HOLD_NONE);
      expect_reads(line, 1);
    end
  endtask

  // EXCLUSIVE UPGRADE OF A LINE SHARED BY TWO DIES
  // First a clean line, then a changed one whose master is IM_MC_RO_CH on the upgrading die.
  // The second must keep the stored data and read no memory, whatever rank the other die's
  // RO Hit and XI Sent has.
  task automatic test_sys_upgrade();
    line_t clean = sys_line(1, 3, 7, 20);
    line_t changed = sys_line(0, 3, 7, 21);
    sys_start();

    core_expect(core_of(0, 0), CMD_FETCH_RO, clean, ST_GRANT_RO);
    core_expect(core_of(1, 0), CMD_FETCH_RO, clean, ST_GRANT_RO);
    core_expect(core_of(0, 1), CMD_FETCH_EX, clean, ST_GRANT_EX);
    expect_copy(core_of(0, 0), clean, HOLD_NONE);
    expect_copy(core_of(1, 0), clean, HOLD_NONE);
    core_store(core_of(0, 1), clean);
    core_expect(core_of(1, 2), CMD_FETCH_RO, clean, ST_GRANT_RO);
    expect_reads(clean, 1);

    core_expect(core_of(0, 0), CMD_FETCH_EX, changed, ST_GRANT_EX);
    core_store(core_of(0, 0), changed);
    core_expect(core_of(1, 0), CMD_FETCH_RO, changed, ST_GRANT_RO);
    expect_copy(core_of(0, 0), changed, HOLD_RO);
    core_expect(core_of(1, 1), CMD_FETCH_EX, changed, ST_GRANT_EX);
    expect_copy(core_of(0, 0), changed, HOLD_NONE);
    expect_copy(core_of(1, 0), changed, HOLD_NONE);
    core_store(core_of(1, 1), changed, 1'b1);
    core_expect(core_of(0, 2), CMD_FETCH_RO, changed, ST_GRANT_RO);
    expect_reads(changed, 1);

    // the upgrade of a read-only copy against a changed master on the other die
    core_expect(core_of(0, 3), CMD_FETCH_EX, changed, ST_GRANT_EX);
    expect_copy(core_of(1, 1), changed, HOLD_NONE);
    expect_copy(core_of(0, 2), changed, HOLD_NONE);
    expect_reads(changed, 1);
  endtask

  // CAST-OUT TO A REMOTE HOME
  // Die 0 evicts a changed line homed on die 1 by filling its set with lines of its own.
  // The home has room and installs it, so a read on the home neither misses nor reads
  // memory. A second line goes to a home whose set is full of its own lines, so the home
  // writes it to memory, which must then hold the stored value.
  task automatic evict_from_die(int d, int victim_core, line_t victim, int slice, int set, int first_tag);
    int filled = 0;
    while (bl2_sys_model::hold_of(victim_core, victim) != HOLD_NONE && filled < 3 * WAYS) begin
      core_expect(core_of(d, 1), CMD_FETCH_RO, sys_line(d, slice, set, first_tag + filled), ST_GRANT_RO);
      filled++;
    end
    if (bl2_sys_model::hold_of(victim_core, victim) != HOLD_NONE)
      tb_fail("test", $sformatf("%s not evicted from die %0d after %0d fills of its set",
                                bl2_ref_model::lname(victim), d, filled));
    $display("tb: %s evicted from die %0d after %0d fills", bl2_ref_model::lname(victim), d, filled);
  endtask

  task automatic wait_castout(int d, int unsigned sent_earlier, int limit = 3000);
    longint start = cycle;
    while (u_sys_checker.castouts_from(d) == sent_earlier && cycle - start < limit) @(posedge clk);
    if (u_sys_checker.castouts_from(d) == sent_earlier)
      tb_fail("test", $sformatf("die %0d sent no cast-out within %0d cycles", d, limit));
  endtask

  task automatic test_sys_castout();
    line_t installed = sys_line(1, 1, 9, 0);
    line_t written = sys_line(1, 2, 11, 0);
    int unsigned sent_earlier;
    sys_start();

    // home with an empty set
    core_expect(core_of(0, 0), CMD_FETCH_EX, installed, ST_GRANT_EX);
    core_store(core_of(0, 0), installed);
    sent_earlier = u_sys_checker.castouts_from(0);
    evict_from_die(0, core_of(0, 0), installed, 1, 9, 1);
    wait_castout(0, sent_earlier);
    wait_all_idle();
    wait_memory_idle();
    expect_equal($sformatf("memory writes of %s at its home", bl2_ref_model::lname(installed)),
                 bl2_sys_model::mem_writes_of(installed, 1), 0);
    core_expect(core_of(1, 0), CMD_FETCH_RO, installed, ST_GRANT_RO);
    expect_reads(installed, 1);

    // home with a full set
    for (int t = 1; t <= WAYS; t++) core_expect(core_of(1, 1), CMD_FETCH_RO, sys_line(1, 2, 11, t), ST_GRANT_RO);
    core_expect(core_of(0, 0), CMD_FETCH_EX, written, ST_GRANT_EX);
    core_store(core_of(0, 0), written, 1'b1);
    sent_earlier = u_sys_checker.castouts_from(0);
    evict_from_die(0, core_of(0, 0), written, 2, 11, 1);
    wait_castout(0, sent_earlier);
    wait_all_idle();
    wait_memory_idle();
    expect_equal($sformatf("memory writes of %s at its home", bl2_ref_model::lname(written)),
                 bl2_sys_model::mem_writes_of(written, 1), 1);
    if (memory_peek(1, written) != bl2_ref_model::get(written).value)
      tb_fail("test", $sformatf("home memory of %s does not hold the stored value\n  memory   %h\n  expected %h",
                                bl2_ref_model::lname(written), memory_peek(1, written),
                                bl2_ref_model::get(written).value));
    core_expect(core_of(1, 2), CMD_FETCH_RO, written, ST_GRANT_RO);
  endtask

  // READ MIGRATION, THEN A THIRD DIE TAKES THE LINE EXCLUSIVE
  // Die 1 reads a line that a core of die 0 owns changed, so the master role moves to die 1.
  // Die 2 then fetches exclusive, which must invalidate both dies' copies and keep the data.
  task automatic test_sys_migrate();
    if (DIES < 3) begin
      tb_fail("test", "sys_migrate needs four dies");
      return;
    end
    sys_start();
    for (int home = 0; home < DIES; home++) begin
      line_t line = sys_line(home, home % SLICES, 13, 30);
      core_expect(core_of(0, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
      core_store(core_of(0, 0), line);
      core_expect(core_of(1, 0), CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_copy(core_of(0, 0), line, HOLD_RO);
      core_expect(core_of(2, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_copy(core_of(0, 0), line, HOLD_NONE);
      expect_copy(core_of(1, 0), line, HOLD_NONE);
      core_store(core_of(2, 0), line, 1'b1);
      core_expect(core_of(DIES - 1, 1), CMD_FETCH_CEX, line,
                  bl2_ref_model::cex_expect(core_of(DIES - 1, 1), line));
      core_expect(core_of(1, 2), CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_reads(line, 1);
    end
  endtask

  // REMOTE INTERVENTION LATENCY
  // First beat at the requesting core after request valid, with 24-cycle wires and an
  // unloaded system: once with the line IM in the remote L2 and no core copy, once with a
  // remote core owning it. The target is the requirements' 80 cycles for both.
  task automatic test_sys_latency();
    line_t plain = sys_line(1, 0, 15, 40);
    line_t owned = sys_line(1, 1, 15, 41);
    core_op_t result;
    longint latency[2];
    sys_start(24, 0);

    core_expect(core_of(1, 0), CMD_FETCH_EX, plain, ST_GRANT_EX);
    core_store(core_of(1, 0), plain);
    core_expect(core_of(1, 0), CMD_UNTOUCH, plain, ST_DONE);
    core_expect(core_of(1, 1), CMD_FETCH_EX, owned, ST_GRANT_EX);
    core_store(core_of(1, 1), owned);
    wait_all_idle();

    foreach (latency[i]) begin
      line_t line = i == 0 ? plain : owned;
      repeat (200) @(posedge clk);
      core_wait(core_post(core_of(0, 0), CMD_FETCH_RO, line), result);
      expect_equal("intervention status", result.status, ST_GRANT_RO);
      latency[i] = result.t_first - result.t_valid;
      $display("tb: remote intervention %s, first beat %0d cycles after request valid",
               i == 0 ? "from the remote L2" : "from a remote core owner", latency[i]);
      expect_reads(line, 1);
    end
    $display("figure remote_intervention: measured %0d cycles, target 80", latency[0]);
    $display("figure remote_intervention_owner: measured %0d cycles, target 80", latency[1]);
    foreach (latency[i])
      if (latency[i] > 80) tb_fail("test", $sformatf("remote intervention took %0d cycles to its first beat, target 80", latency[i]));
  endtask

  // RANDOM TRAFFIC ACROSS DIES
  // Plusargs: ops (requests per core), tags (lines per slice), slices (slices the pool
  // covers), bp (ready percentage of the
  // core response and XI channels and of memory, 100 for none), base and skew (wire delay of
  // each pair and direction, base plus up to skew), flip, drop and dup (link faults of the wire
  // model, one in N flits or messages, 0 for none). The pool spreads over every home and
  // two sets per slice with more lines than ways, so remote cast-outs happen. Every line is
  // read back at the end and must hold its last stored value.
  task automatic test_sys_random();
    int ops = 80;
    int tags = 40;
    int pool_slices = 2;
    int bp = 100;
    int base = 16;
    int skew = 16;
    line_t pool[$];
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("tags=%d", tags));
    void'($value$plusargs("slices=%d", pool_slices));
    void'($value$plusargs("bp=%d", bp));
    void'($value$plusargs("base=%d", base));
    void'($value$plusargs("skew=%d", skew));
    void'($value$plusargs("flip=%d", wire_flip_one_in));
    void'($value$plusargs("drop=%d", wire_drop_one_in));
    void'($value$plusargs("dup=%d", wire_dup_one_in));
    sys_start(base, skew);
    for (int d = 0; d < DIES; d++)
      for (int l = 0; l < LINKS; l++)
        if (link_present(d, l) && peer_die(d, l) > d)
          $display("tb: wire die %0d link %0d: %0d cycles out, %0d back", d, l, wire_delay_ab[d][l], wire_delay_ba[d][l]);

    for (int s = 0; s < pool_slices; s++)
      for (int t = 0; t < tags; t++) pool.push_back(sys_line(t % DIES, s, 20 + (t / DIES) % 2, t / DIES));
    if (bp < 100) begin
      all_knobs(bp, bp, 2, 30, bp);
      for (int d = 0; d < DIES; d++) begin
        `BL2_SYS_DIE(d, u_mem, r_valid_pct = bp)
        `BL2_SYS_DIE(d, u_mem, b_valid_pct = bp)
      end
    end else begin
      all_knobs(100, 100, 1, 4);
    end
    for (int g = 0; g < SYS_CORES; g++) `BL2_SYS_CORE(g, start_random(pool, ops, 0, 50))
    wait_all_idle();
    all_knobs(100, 100, 1, 0);

    // read back, spread over every core
    for (int i = 0; i < pool.size(); i++) void'(core_post(i % SYS_CORES, CMD_FETCH_RO, pool[i]));
    wait_all_idle();
  endtask

  // RESET OF ONE DIE
  // The last die is reset alone while its links are up and its neighbours keep sending link
  // init. The checker holds it quiet until its ports open again, and every link must come
  // back up through link init. No line is in flight, so the models lose nothing.
  task automatic test_sys_die_reset();
    int d = DIES - 1;
    longint since;
    sys_start();
    repeat (200) @(posedge clk);
    @(negedge clk);
    rst_n[d] = 1'b0;
    bl2_sys_model::die_reset(d);
    repeat (50) @(posedge clk);
    @(negedge clk);
    rst_n[d] = 1'b1;
    since = cycle;
    repeat (4) @(posedge clk);
    configure_die(d);
    while (!(&core_req_ready[d*CORES +: CORES])) begin
      @(posedge clk);
      if (cycle - since > 2 * SETS + 64) begin
        tb_fail("test", $sformatf("die %0d ports still closed %0d cycles after its reset", d, cycle - since));
        break;
      end
    end
    // die 0 must see its link to the reset die go through link init
    begin
      int l = d - 1;
      bit seen_down = 0;
      while (!seen_down && cycle - since < 2 * SETS + 1000) begin
        logic [31:0] status;
        apb_read(0, BL2_REG_STATUS, status);
        seen_down = !status[BL2_STATUS_LINK_UP_LSB + l];
      end
      if (!seen_down) tb_fail("test", $sformatf("die 0 never saw link %0d down after die %0d was reset", l, d));
    end
    wait_links_up(since);
    repeat (500) @(posedge clk);
    wait_links_up(cycle);
  endtask

  // TEST SELECTION
  bit test_started;
  bit test_found;
  bit test_done;

`define BL2_SYS_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_found = 1; \
      CALL; \
      test_done = 1; \
    end \
  end

  `BL2_SYS_TEST("sys_links", test_sys_links())
  `BL2_SYS_TEST("sys_fetch", test_sys_fetch())
  `BL2_SYS_TEST("sys_intervene", test_sys_intervene())
  `BL2_SYS_TEST("sys_upgrade", test_sys_upgrade())
  `BL2_SYS_TEST("sys_castout", test_sys_castout())
  `BL2_SYS_TEST("sys_migrate", test_sys_migrate())
  `BL2_SYS_TEST("sys_latency", test_sys_latency())
  `BL2_SYS_TEST("sys_random", test_sys_random())
  `BL2_SYS_TEST("sys_die_reset", test_sys_die_reset())

  task automatic run_sys_test();
    test_started = 1;
    repeat (2) @(posedge clk);
    if (!test_found) begin
      tb_fail("tb", $sformatf("no test named %s", test_name));
      return;
    end
    wait (test_done);
  endtask
