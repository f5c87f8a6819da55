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
  // further memory read, and die 0's answer must match the state its fetch left.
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
      // An exclusive grant leaves die 0 IM_CX, whose answer demotes the owner and carries CH.
      if (expected == ST_GRANT_EX) expect_presp(0, line, 0, 4'b0010);
      else expect_presp(0, line, 1, 4'b0000);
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

  // The home answers a cast-out with a final response once it has installed the line, or once
  // its cast-out path holds it for memory. The answer, not the sending of the cast-out, ends it.
  localparam int FR_CO_INSTALL = 1;
  localparam int FR_CO_MEMORY  = 2;
  localparam int FR_CO_REJECT  = 3;

  task automatic wait_castout_answer(line_t line, int expected, int limit = 4000);
    longint start = cycle;
    while (cycle - start < limit &&
           !(u_sys_checker.castout_answer.exists(line) && u_sys_checker.castout_answer[line] != FR_CO_REJECT))
      @(posedge clk);
    if (!u_sys_checker.castout_answer.exists(line))
      tb_fail("test", $sformatf("the home did not answer the cast-out of %s within %0d cycles",
                                bl2_ref_model::lname(line), limit));
    else if (u_sys_checker.castout_answer[line] != expected)
      tb_fail("test", $sformatf("the home answered the cast-out of %s with code %0d, expected %0d",
                                bl2_ref_model::lname(line), u_sys_checker.castout_answer[line], expected));
    else
      $display("tb: home answered the cast-out of %s with code %0d at cycle %0d", bl2_ref_model::lname(line),
               expected, cycle);
  endtask

  // A line handed to the home's cast-out path is written like a local victim, which the
  // specification does not bound in time, so the wait is long.
  task automatic wait_memory_write(int d, line_t line, int expected, int limit = 4000);
    longint start = cycle;
    while (bl2_sys_model::mem_writes_of(line, d) < expected && cycle - start < limit) @(posedge clk);
    expect_equal($sformatf("memory writes of %s at die %0d", bl2_ref_model::lname(line), d),
                 bl2_sys_model::mem_writes_of(line, d), expected);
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
    wait_castout_answer(installed, FR_CO_INSTALL);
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
    wait_castout_answer(written, FR_CO_MEMORY);
    wait_memory_write(1, written, 1);
    wait_all_idle();
    wait_memory_idle();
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

  // The last partial response of die d for a line, code and flags (bit 0 LC, bit 1 CH).
  task automatic expect_presp(int d, line_t line, int code, logic [3:0] flags);
    logic [7:0] seen = 8'hff;
    if (u_sys_checker.last_presp.exists(line)) seen = u_sys_checker.last_presp[line][d];
    if (seen[7:4] != 4'(code) || seen[1:0] != flags[1:0])
      tb_fail("test", $sformatf("die %0d answered %s with code %0d and flags %b, expected code %0d with LC and CH %b",
                                d, bl2_ref_model::lname(line), seen[7:4], seen[3:0], code, flags[1:0]));
  endtask

  // REMOTE INTERVENTION LATENCY
  // First beat at the requesting core after request valid, with 24-cycle wires and an
  // unloaded system: with the line IM in the remote L2 and no core copy, with a remote core
  // owning it, and with the line IM in the remote L2 but homed on the requesting die, whose own
  // memory read then starts with the broadcast. The target is the requirements' 80 cycles for
  // all three. The first and third lines are IM_EX_CH on die 1 and are answered IM Hit with CH,
  // the second IM_CX_LC and is answered IM Hit and XI Sent with CH (LC goes with a CEX request
  // only).
  task automatic test_sys_latency();
    line_t plain = sys_line(1, 0, 15, 40);
    line_t owned = sys_line(1, 1, 15, 41);
    line_t home_here = sys_line(0, 2, 15, 42);
    string names[3] = '{"remote_intervention", "remote_intervention_owner", "remote_intervention_home_here"};
    core_op_t result;
    longint latency[3];
    sys_start(24, 0);

    core_expect(core_of(1, 0), CMD_FETCH_EX, plain, ST_GRANT_EX);
    core_store(core_of(1, 0), plain);
    core_expect(core_of(1, 0), CMD_UNTOUCH, plain, ST_DONE);
    core_expect(core_of(1, 1), CMD_FETCH_EX, owned, ST_GRANT_EX);
    core_store(core_of(1, 1), owned);
    core_expect(core_of(1, 2), CMD_FETCH_EX, home_here, ST_GRANT_EX);
    core_store(core_of(1, 2), home_here);
    core_expect(core_of(1, 2), CMD_UNTOUCH, home_here, ST_DONE);
    wait_all_idle();

    foreach (latency[i]) begin
      line_t line = i == 0 ? plain : i == 1 ? owned : home_here;
      repeat (200) @(posedge clk);
      core_wait(core_post(core_of(0, 0), CMD_FETCH_RO, line), result);
      expect_equal("intervention status", result.status, ST_GRANT_RO);
      latency[i] = result.t_first - result.t_valid;
      expect_reads(line, 1);
      expect_presp(1, line, i == 1 ? 0 : 1, 4'b0010);
    end
    foreach (latency[i]) begin
      $display("figure %s: measured %0d cycles, target 80", names[i], latency[i]);
      if (latency[i] > 80) tb_fail("test", $sformatf("%s took %0d cycles to its first beat, target 80", names[i], latency[i]));
    end
  endtask

  // RANDOM TRAFFIC ACROSS DIES
  // Plusargs: ops (requests per core), tags (lines per slice), slices (slices the pool
  // covers), bp (ready percentage of the
  // core response and XI channels and of memory, 100 for none), base and skew (wire delay of
  // each pair and direction, base plus up to skew), flip, drop and dup (link faults of the wire
  // model, one in N flits or messages, 0 for none), responses_only (drops and duplicates on
  // the numbered messages of region 2 only), warm (requests per core on clean wires before the
  // faults start) and replay_figure (the run must measure a replay). The pool spreads over every
  // home and two sets per slice with more lines than ways, so remote cast-outs happen. Every
  // line is read back at the end and must hold its last stored value.
  task automatic test_sys_random();
    int ops = 80;
    int tags = 40;
    int pool_slices = 2;
    int bp = 100;
    int base = 16;
    int skew = 16;
    int flip = 0;
    int drop = 0;
    int dup = 0;
    int warm = 0;
    line_t pool[$];
    void'($value$plusargs("tags=%d", tags));
    void'($value$plusargs("slices=%d", pool_slices));
    void'($value$plusargs("bp=%d", bp));
    void'($value$plusargs("base=%d", base));
    void'($value$plusargs("skew=%d", skew));
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("flip=%d", flip));
    void'($value$plusargs("drop=%d", drop));
    void'($value$plusargs("dup=%d", dup));
    void'($value$plusargs("warm=%d", warm));
    wire_responses_only = $test$plusargs("responses_only");
    replay_figure_wanted = $test$plusargs("replay_figure");

    // Faults start with the first traffic unless a warm-up fills the caches first.
    if (warm == 0) begin
      wire_flip_one_in = flip;
      wire_drop_one_in = drop;
      wire_dup_one_in = dup;
    end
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
    // warm-up on clean wires, so that the faulty phase starts with lines spread over the dies
    if (warm > 0) begin
      for (int g = 0; g < SYS_CORES; g++) `BL2_SYS_CORE(g, start_random(pool, warm, 0, 50))
      wait_all_idle();
      $display("tb: warm-up of %0d requests per core done at cycle %0d", warm, cycle);
      wire_flip_one_in = flip;
      wire_drop_one_in = drop;
      wire_dup_one_in = dup;
      -> wire_rates_set;
      @(posedge clk);
    end

    for (int g = 0; g < SYS_CORES; g++) `BL2_SYS_CORE(g, start_random(pool, ops, 0, 50))
    wait_all_idle();
    all_knobs(100, 100, 1, 0);

    // read back, spread over every core
    for (int i = 0; i < pool.size(); i++) void'(core_post(i % SYS_CORES, CMD_FETCH_RO, pool[i]));
    wait_all_idle();
    if (flip > 0 || drop > 0 || dup > 0) replay_check($test$plusargs("replay_figure"));
  endtask

  // REPLAY TIME
  // Faults stop, the links get time to settle, and every message discarded or dropped on a
  // wire must have arrived good by then. The figure counts from the arrival of the bad copy,
  // or of the flit after a dropped message, to the arrival of the good copy, with a resend hit
  // by a second fault timed as a replay of its own. It is taken on wires of 24 cycles each way,
  // the links of the requirements, so the cycles by which a skewed wire and its way back differ
  // from 24 are taken off each replay. Every run that measures a replay checks it against 64.
  task automatic replay_check(bit figure);
    wire_flip_one_in = 0;
    wire_drop_one_in = 0;
    wire_dup_one_in = 0;
    -> wire_rates_set;
    repeat (3000) @(posedge clk);
    u_watchdog.kick();
    replay_count = 0;
    replay_worst = 0;
    replay_sum = 0;
    replay_open_total = 0;
    replay_worst_at = "";
    replay_worst_raw = 0;
    replay_refaults = 0;
    -> wire_stats_take;
    @(posedge clk);
    $display("tb: %0d replays (%0d of them ended by a fault on the resend), mean %0d cycles, longest %0d cycles on 24-cycle wires (%s), longest %0d cycles on the wires as run",
             replay_count, replay_refaults, replay_count != 0 ? replay_sum / replay_count : 0, replay_worst,
             replay_worst_at, replay_worst_raw);
    if (replay_open_total != 0)
      tb_fail("test", $sformatf("%0d discarded or dropped messages never arrived good", replay_open_total));
    replay_figure_done = 1;
    if (figure && replay_count == 0) tb_fail("test", "no replay happened, so the replay time was not measured");
    if (replay_count != 0) begin
      $display("figure replay_cycles: measured %0d cycles, target 64", replay_worst);
      if (replay_worst > 64)
        tb_fail("test", $sformatf("a replay took %0d cycles from detection to the good copy, target 64", replay_worst));
    end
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

  // CONTENTION ON ONE LINE
  // Every core of every die takes one line exclusive and stores to it, round after round, so
  // that the requesters of all dies meet on the fabric. LIMITS.BACKOFF is 200, as for the
  // specification's contention bound. The rejects of each request are the attempts its die
  // broadcast for it less one (system model). Plusarg rounds sets the fetches per core.
  int unsigned contend_answers;
  int unsigned contend_refused;

  task automatic contend_core(int g, line_t line, int rounds, int read_pct = 0);
    core_op_t result;
    for (int i = 0; i < rounds; i++) begin
      beat_t data;
      repeat ($urandom_range(8)) @(posedge clk);
      if ($urandom_range(99) < read_pct) begin
        core_wait(core_post(g, CMD_FETCH_RO, line), result);
        contend_answers++;
        if (result.status != ST_GRANT_RO) contend_refused++;
        continue;
      end
      core_wait(core_post(g, CMD_FETCH_EX, line), result);
      contend_answers++;
      if (result.status != ST_GRANT_EX) contend_refused++;
      if (result.status != ST_GRANT_EX || core_hold(g, line) != HOLD_EX) continue;
      for (int w = 0; w < 8; w++) data[w*32 +: 32] = $urandom;
      core_wait(core_post(g, CMD_STORE, line, 1'(i % 2), 32'hffff_ffff, data), result);
    end
  endtask

  task automatic test_sys_contend();
    int rounds = 10;
    int max_cycles = 400000;
    line_t line = sys_line(1, 2, 33, 60);
    logic [31:0] limits = BL2_LIMITS_RESET;
    void'($value$plusargs("rounds=%d", rounds));
    sys_start();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    u_watchdog.set_limits(20000, max_cycles);
    limits[BL2_LIMITS_BACKOFF_LSB +: BL2_LIMITS_FIELD_W] = 8'd200;
    for (int d = 0; d < DIES; d++) apb_write(d, BL2_REG_LIMITS, limits);
    all_knobs(100, 100, 1, 4);

    for (int g = 0; g < SYS_CORES; g++)
      fork
        automatic int core = g;
        contend_core(core, line, rounds);
      join_none
    wait fork;
    wait_all_idle();

    $display("tb: %0d requesters, %0d exclusive fetches each, on %s", SYS_CORES, rounds, bl2_ref_model::lname(line));
    if (bl2_sys_model::n_fabric_fetches == 0) tb_fail("test", "no fetch went to the fabric, so no reject count was taken");
    $display("figure reject_bound_%0d: measured %0d rejects, target 8", SYS_CORES, bl2_sys_model::reject_worst);
    if (bl2_sys_model::reject_worst > 8)
      tb_fail("test", $sformatf("a request was rejected %0d times on a line contended by %0d requesters, target at most 8 (%s)",
                                bl2_sys_model::reject_worst, SYS_CORES, bl2_sys_model::reject_worst_of));
  endtask

  // CONTENTION OF 64 REQUESTERS
  // The requirements' bound: all sixteen cores of each of the four dies on one line homed on
  // die 1, with LIMITS.BACKOFF at 200 as for the specification's bound. A third of the rounds
  // are reads, the rest an exclusive fetch and a store. Every fetch must be granted, and no
  // request may be rejected more than 8 times (counted by the system model from the broadcasts).
  task automatic test_sys_contend64();
    int rounds = 4;
    int max_cycles = 600000;
    line_t line = sys_line(1, 2, 33, 60);
    logic [31:0] limits = BL2_LIMITS_RESET;
    if (SYS_CORES != 64) begin
      tb_fail("test", $sformatf("sys_contend64 needs 64 cores, this harness has %0d", SYS_CORES));
      return;
    end
    void'($value$plusargs("rounds=%d", rounds));
    sys_start();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    u_watchdog.set_limits(20000, max_cycles);
    limits[BL2_LIMITS_BACKOFF_LSB +: BL2_LIMITS_FIELD_W] = 8'd200;
    for (int d = 0; d < DIES; d++) apb_write(d, BL2_REG_LIMITS, limits);
    all_knobs(100, 100, 1, 4);
    contend_answers = 0;
    contend_refused = 0;

    for (int g = 0; g < SYS_CORES; g++)
      fork
        automatic int core = g;
        contend_core(core, line, rounds, 33);
      join_none
    wait fork;
    wait_all_idle();

    $display("tb: %0d requesters, %0d rounds each, %0d fetches answered, %0d of them went to the fabric, on %s",
             SYS_CORES, rounds, contend_answers, bl2_sys_model::n_fabric_fetches, bl2_ref_model::lname(line));
    expect_equal("fetches answered", contend_answers, SYS_CORES * rounds);
    if (contend_refused != 0)
      tb_fail("test", $sformatf("%0d contending fetches were not granted", contend_refused));
    if (bl2_sys_model::n_fabric_fetches == 0) tb_fail("test", "no fetch went to the fabric, so no reject count was taken");
    $display("figure reject-bound: measured %0d rejects, target 8", bl2_sys_model::reject_worst);
    if (bl2_sys_model::reject_worst > 8)
      tb_fail("test", $sformatf("a request was rejected %0d times on a line contended by %0d requesters, target at most 8 (%s)",
                                bl2_sys_model::reject_worst, SYS_CORES, bl2_sys_model::reject_worst_of));
  endtask

  // PARTITION STATE
  // STATUS.PARTITION holds from the cycle after a loss until it is cleared, so polling it
  // cannot miss a link that went down and came back between two reads.
  task automatic wait_partition(int d, string why, int limit = 6000);
    longint start = cycle;
    forever begin
      logic [31:0] status;
      apb_read(d, BL2_REG_STATUS, status);
      if (status[BL2_STATUS_PARTITION_BIT]) break;
      if (cycle - start > limit) begin
        tb_fail("test", $sformatf("die %0d STATUS.PARTITION still 0 %0d cycles %s", d, limit, why));
        break;
      end
    end
  endtask

  task automatic expect_partition(int d, bit expected, string why);
    logic [31:0] status;
    apb_read(d, BL2_REG_STATUS, status);
    if (status[BL2_STATUS_PARTITION_BIT] != expected)
      tb_fail("test", $sformatf("die %0d STATUS.PARTITION is %0d %s, expected %0d", d, status[BL2_STATUS_PARTITION_BIT],
                                why, expected));
  endtask

  task automatic clear_partition(int d);
    apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
  endtask

  task automatic wait_link_state(int d, int l, bit up, int limit = 6000);
    longint start = cycle;
    forever begin
      logic [31:0] status;
      apb_read(d, BL2_REG_STATUS, status);
      if (status[BL2_STATUS_LINK_UP_LSB + l] == up) break;
      if (cycle - start > limit) begin
        tb_fail("test", $sformatf("die %0d link %0d not %s %0d cycles later", d, l, up ? "up" : "down", limit));
        break;
      end
    end
  endtask

  function automatic int link_toward(int d, int e);
    for (int l = 0; l < LINKS; l++) if (peer_die(d, l) == e) return l;
    return -1;
  endfunction

  // Random traffic of the given dies' cores over a pool of lines homed on those dies.
  function automatic void start_die_traffic(int dies_mask, int ops, int set, output line_t pool[$]);
    pool.delete();
    for (int t = 0; t < 24; t++)
      for (int h = 0; h < DIES; h++)
        if (dies_mask[h] && pool.size() < 24) pool.push_back(sys_line(h, t % SLICES, set + (t / SLICES) % 2, 80 + t));
    for (int g = 0; g < SYS_CORES; g++)
      if (dies_mask[g / CORES]) `BL2_SYS_CORE(g, start_random(pool, ops, 0, 50))
  endfunction

  // Waits until both ends of a link are due up, then has core g present a request that must
  // cross its port in the first cycle after link init has ended at both ends.
  task automatic access_after_link_init(int g, int d, int e, line_t line, output int ticket);
    int f = d * LINKS + link_toward(d, e);
    int far = e * LINKS + link_toward(e, d);
    longint due;
    longint start = watch_cycle;
    forever begin
      @(negedge clk);
      if (link_end_due(f) >= 0 && link_end_due(far) >= 0) break;
      if (watch_cycle - start > 8000) begin
        tb_fail("test", $sformatf("link between dies %0d and %0d not back in link init 8000 cycles later", d, e));
        ticket = core_post(g, CMD_FETCH_RO, line);
        return;
      end
    end
    due = link_end_due(f) > link_end_due(far) ? link_end_due(f) : link_end_due(far);
    while (watch_cycle < due - 1) @(negedge clk);
    if (watch_cycle != due - 1)
      tb_fail("tb", $sformatf("link due up in cycle %0d, too soon to present a request for the cycle after", due));
    ticket = core_post_now(g, CMD_FETCH_RO, line);
    while (watch_cycle < due + 2) @(negedge clk);
    $display("tb: link between dies %0d and %0d due up in cycle %0d, seen up in cycles %0d and %0d, request of %s taken in cycle %0d",
             d, e, due, link_end_up(f), link_end_up(far), bl2_sys_model::who(g), port_taken[g]);
    if (link_end_up(f) != link_end_due(f) || link_end_up(far) != link_end_due(far))
      tb_fail("tb", "link init did not end in the cycle the wires foretold");
    if (port_taken[g] != due + 1)
      tb_fail("test", $sformatf("%s request taken in cycle %0d, not in cycle %0d, the first after link init",
                                bl2_sys_model::who(g), port_taken[g], due + 1));
  endtask

  // SINGLE-LINK RESET UNDER TRAFFIC
  // Dies 0 and 1 run random traffic on their own lines, which snoops dies 2 and 3, while die 2
  // holds the reset of its link to die 3. Both ends lose the link with its enable set, so both
  // must enter the partition state, which the test then clears. The moment both ends are up
  // again, each die reads a line homed on the other over the link.
  task automatic test_sys_link_reset();
    int d = 2;
    int e = 3;
    int l;
    int el;
    line_t pool[$];
    line_t to_far = sys_line(3, 1, 44, 90);
    line_t to_near = sys_line(2, 2, 44, 91);
    int ticket[2];
    core_op_t result;
    if (DIES < 4) begin
      tb_fail("test", "sys_link_reset needs four dies");
      return;
    end
    l = link_toward(d, e);
    el = link_toward(e, d);
    sys_start();
    all_knobs(100, 100, 1, 4);
    start_die_traffic(4'b0011, 60, 42, pool);
    repeat (300) @(posedge clk);

    // hold the reset, then release it while the traffic goes on
    $display("tb: link reset at cycle %0d with %0d requests in flight", cycle,
             bl2_sys_model::requests_in_flight(0) + bl2_sys_model::requests_in_flight(1));
    if (bl2_sys_model::requests_in_flight(0) + bl2_sys_model::requests_in_flight(1) == 0)
      tb_fail("test", "no request was in flight at the link reset");
    apb_write(d, BL2_REG_LINK_CTRL, 32'(link_enables(d)) | (32'h1 << (BL2_LINK_CTRL_RST_LSB + l)));
    wait_link_state(d, l, 1'b0);
    repeat (200) @(posedge clk);
    wait_partition(d, "after a per-link reset with the enable set");
    clear_partition(d);
    watch_link_init();
    apb_write(d, BL2_REG_LINK_CTRL, 32'(link_enables(d)));
    wait_partition(e, "after its neighbour restarted link init while the link was up");
    clear_partition(e);

    // the first cycle after link init has ended at both ends
    fork
      access_after_link_init(core_of(d, 0), d, e, to_far, ticket[0]);
      access_after_link_init(core_of(e, 0), e, d, to_near, ticket[1]);
    join
    foreach (ticket[i]) begin
      core_wait(ticket[i], result);
      if (result.status != ST_GRANT_RO)
        tb_fail("test", $sformatf("read over the reset link right after link init answered %s, expected GRANT_RO",
                                  status_name(result.status)));
    end
    wait_all_idle();
    for (int dd = 0; dd < DIES; dd++) expect_partition(dd, 1'b0, "at the end");
  endtask

  // LINK ENABLE CLEARED UNDER TRAFFIC
  // Dies 0 to 2 run random traffic on their own lines while every die clears its link to die
  // 3, which holds no line. Broadcasts that wait for die 3 must abort and go again without it,
  // every request must complete, no later broadcast may go toward die 3, and a planned removal
  // must not enter the partition state.
  task automatic test_sys_link_off();
    int off = 3;
    line_t pool[$];
    int unsigned toward_off;
    if (DIES < 4) begin
      tb_fail("test", "sys_link_off needs four dies");
      return;
    end
    sys_start();
    all_knobs(100, 100, 1, 4);
    start_die_traffic(4'b0111, 40, 46, pool);
    repeat (400) @(posedge clk);
    begin
      int busy = 0;
      for (int dd = 0; dd < off; dd++) busy += bl2_sys_model::requests_in_flight(dd);
      $display("tb: links to die %0d disabled at cycle %0d with %0d requests in flight", off, cycle, busy);
      if (busy == 0) tb_fail("test", "no request was in flight when the links were disabled");
    end

    for (int dd = 0; dd < DIES; dd++)
      fork
        automatic int die = dd;
        apb_write(die, BL2_REG_LINK_CTRL, die == off ? 32'h0 : 32'(link_enables(die) & ~(3'b1 << link_toward(die, off))));
      join_none
    wait fork;
    for (int dd = 0; dd < off; dd++) wait_link_state(dd, link_toward(dd, off), 1'b0);
    repeat (4) @(posedge clk);
    toward_off = 0;
    for (int dd = 0; dd < off; dd++) toward_off += u_sys_checker.n_bcast[dd * LINKS + link_toward(dd, off)];
    $display("tb: links to die %0d down at cycle %0d after %0d broadcasts toward it", off, cycle, toward_off);

    wait_all_idle();
    begin
      int unsigned later = 0;
      for (int dd = 0; dd < off; dd++) later += u_sys_checker.n_bcast[dd * LINKS + link_toward(dd, off)];
      if (later != toward_off)
        tb_fail("test", $sformatf("%0d broadcasts went toward die %0d after its links were disabled", later - toward_off, off));
    end
    for (int dd = 0; dd < DIES; dd++) expect_partition(dd, 1'b0, "after a planned removal");

    // read back every line from the dies that stay
    for (int i = 0; i < pool.size(); i++) void'(core_post(i % (off * CORES), CMD_FETCH_RO, pool[i]));
    wait_all_idle();
    for (int dd = 0; dd < off; dd++) begin
      u_sys_checker.release_credits(dd, off);
      u_sys_checker.release_credits(off, dd);
    end
  endtask

  // DIE RESET UNDER TRAFFIC
  // The cores of the last die run random traffic on lines homed on that die when it is reset.
  // Those lines lose the stores the die held, so their values are no longer checked. A request
  // presented during the reset must cross the port in the first cycle it opens. The other
  // dies lose their links with the enables set and enter the partition state, which the test
  // clears, and then read a line homed on the reset die in the first cycle after link init.
  task automatic test_sys_die_reset_busy();
    int d = DIES - 1;
    line_t pool[$];
    line_t first = sys_line(d, 3, 50, 95);
    line_t remote = sys_line(d, 0, 50, 96);
    longint open_at = -1;
    longint taken = -1;
    int ticket;
    int remote_ticket;
    core_op_t result;
    sys_start();
    all_knobs(100, 100, 1, 4);
    start_die_traffic(1 << d, 200, 48, pool);
    repeat (600) @(posedge clk);

    @(negedge clk);
    rst_n[d] = 1'b0;
    $display("tb: die %0d reset at cycle %0d with %0d requests of its cores in flight", d, cycle,
             bl2_sys_model::requests_in_flight(d));
    if (bl2_sys_model::requests_in_flight(d) == 0) tb_fail("test", "no request was in flight at the reset");
    bl2_sys_model::die_reset(d);
    foreach (pool[i]) begin
      bl2_ref_model::line_rec rec = bl2_ref_model::get(pool[i]);
      rec.known = 0;
      rec.pending.delete();
      rec.ro_vec = '0;
      rec.ex_vec = '0;
      rec.lc_core = -1;
    end
    repeat (50) @(posedge clk);
    @(negedge clk);
    rst_n[d] = 1'b1;
    watch_link_init();
    ticket = core_post(core_of(d, 0), CMD_FETCH_RO, first);
    fork
      begin
        repeat (4) @(posedge clk);
        configure_die(d);
      end
      while (open_at < 0) begin
        @(posedge clk);
        if (core_req_ready[core_of(d, 0)]) begin
          open_at = cycle;
          if (core_req_valid[core_of(d, 0)]) taken = cycle;
        end
      end
    join
    if (taken != open_at)
      tb_fail("test", $sformatf("die %0d port opened in cycle %0d, but the request waiting for it was not taken then", d, open_at));

    // The other dies see their links to the reset die go down and come back. Die 0 leaves the
    // partition state first, well before its read combines.
    fork
      for (int dd = 0; dd < d; dd++) begin
        wait_partition(dd, $sformatf("after die %0d was reset", d));
        clear_partition(dd);
      end
      access_after_link_init(core_of(0, 1), 0, d, remote, remote_ticket);
    join
    core_wait(ticket, result);
    if (result.status != ST_GRANT_RO)
      tb_fail("test", $sformatf("read in the first cycle after the reset answered %s, expected GRANT_RO", status_name(result.status)));
    ticket = remote_ticket;
    core_wait(ticket, result);
    if (result.status != ST_GRANT_RO)
      tb_fail("test", $sformatf("read of a line homed on the reset die right after link init answered %s, expected GRANT_RO",
                                status_name(result.status)));
    wait_links_up(cycle);
    wait_all_idle();
  endtask

  // DMA ON DIE 0 AGAINST A LINE OWNED ON DIE 1
  // A core of die 1 takes the line exclusive and stores. Die 0's DMA read gets die 1's bytes
  // and leaves die 1's owner in place (FC_IO_READ on IM_CX needs no XI). Die 0's partial write
  // then strobes the low 16 bytes of each half while the cores of die 1 take the line back and
  // store to the high 16 bytes, so the reference model checks every grant, the write and the
  // final reads against one serial order. Die 1 reads the line back at the end.
  localparam int DMA_RACE_ROUNDS = 6;
  localparam lmask_t DMA_RACE_STROBES = 64'h0000_ffff_0000_ffff;
  localparam bmask_t CORE_RACE_MASK = 32'hffff_0000;

  int unsigned dma_race_stores;

  task automatic dma_race_core(int g, line_t line, int rounds);
    core_op_t result;
    for (int i = 0; i < rounds; i++) begin
      beat_t data;
      repeat ($urandom_range(8)) @(posedge clk);
      core_wait(core_post(g, CMD_FETCH_EX, line), result);
      if (result.status != ST_GRANT_EX || core_hold(g, line) != HOLD_EX) continue;
      for (int w = 0; w < 8; w++) data[w*32 +: 32] = $urandom;
      core_wait(core_post(g, CMD_STORE, line, 1'(i % 2), CORE_RACE_MASK, data), result);
      if (result.status == ST_DONE) dma_race_stores++;
    end
  endtask

  task automatic test_sys_dma();
    ldata_t value;
    ldata_t written;
    logic [1:0] resp;
    int stores_before;
    int stores_during;
    line_t line = sys_line(0, 1, 9, 30);
    sys_start();

    core_expect(core_of(1, 0), CMD_FETCH_EX, line, ST_GRANT_EX);
    core_store(core_of(1, 0), line);
    core_store(core_of(1, 0), line, 1'b1);
    expect_equal("memory reads before the DMA read", bl2_sys_model::mem_reads_total(line), 1);

    // read: die 1's bytes, die 1's owner kept
    g_die[0].g_dma.u_bfm.read(line, 8'd1, value, resp);
    expect_equal("RRESP of the DMA read", resp, 0);
    expect_equal("DMA read equals die 1's stored line", value == bl2_ref_model::value_of(line), 1);
    expect_copy(core_of(1, 0), line, HOLD_EX);
    expect_equal("memory reads after the DMA read", bl2_sys_model::mem_reads_total(line), 1);

    // partial write racing die 1's stores
    dma_race_stores = 0;
    for (int c = 0; c < CORES; c++)
      fork
        automatic int core = core_of(1, c);
        dma_race_core(core, line, DMA_RACE_ROUNDS);
      join_none
    while (dma_race_stores == 0) @(posedge clk);
    stores_before = dma_race_stores;
    for (int w = 0; w < 16; w++) written[w*32 +: 32] = $urandom;
    g_die[0].g_dma.u_bfm.write(line, written, DMA_RACE_STROBES, 8'd2, resp);
    stores_during = dma_race_stores - stores_before;
    expect_equal("BRESP of the racing partial write", resp, 0);
    wait fork;
    wait_all_idle();
    $display("tb: %0d stores on die 1, %0d of them answered while the DMA write was out", dma_race_stores,
             stores_during);
    if (dma_race_stores == stores_before)
      tb_fail("test", "no store of die 1 followed the DMA write, so the two did not race");

    // read back on die 1 and by DMA
    core_expect(core_of(1, 3), CMD_FETCH_RO, line, ST_GRANT_RO);
    g_die[0].g_dma.u_bfm.read(line, 8'd3, value, resp);
    expect_equal("RRESP of the last DMA read", resp, 0);
    expect_equal("last DMA read equals the newest value", value == bl2_ref_model::value_of(line), 1);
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
  `BL2_SYS_TEST("sys_contend", test_sys_contend())
  `BL2_SYS_TEST("sys_contend64", test_sys_contend64())
  `BL2_SYS_TEST("sys_link_reset", test_sys_link_reset())
  `BL2_SYS_TEST("sys_link_off", test_sys_link_off())
  `BL2_SYS_TEST("sys_die_reset_busy", test_sys_die_reset_busy())
  `BL2_SYS_TEST("sys_dma", test_sys_dma())
`include "bl2_tests_sys_verify.svh"

  task automatic run_sys_test();
    test_started = 1;
    repeat (2) @(posedge clk);
    if (!test_found) begin
      tb_fail("tb", $sformatf("no test named %s", test_name));
      return;
    end
    wait (test_done);
  endtask
