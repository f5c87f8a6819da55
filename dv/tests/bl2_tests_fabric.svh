  // REMOTE-DIE DISPATCH
  // Die d sits behind link d - 1.
`define BL2_DIE(D, CALL) \
  case (D) \
    1: g_die[0].u_bfm.CALL; \
    2: g_die[1].u_bfm.CALL; \
    3: g_die[2].u_bfm.CALL; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

  // FABRIC SET-UP
  // Lines are homed by PA[15:14], which is the low two bits of the tag of make_line, and
  // entry i of the home map names die i. A line with tag 4k is homed here, 4k + d on die d.
  localparam int FAB_HOME_SHIFT = 14;
  localparam int LINK_UP_LIMIT = 2000;

  function automatic line_t fab_line(int slice, int set, int number, int home);
    return make_line(slice, set, 4 * number + home);
  endfunction

  function automatic bit die_link_up(int d);
    bit value = 0;
    case (d)
      1: value = g_die[0].u_bfm.link_up();
      2: value = g_die[1].u_bfm.link_up();
      3: value = g_die[2].u_bfm.link_up();
      default: ;
    endcase
    return value;
  endfunction

  function automatic int unsigned die_snoops(int d);
    int unsigned value = 0;
    case (d)
      1: value = g_die[0].u_bfm.n_snoops;
      2: value = g_die[1].u_bfm.n_snoops;
      3: value = g_die[2].u_bfm.n_snoops;
      default: ;
    endcase
    return value;
  endfunction

  function automatic int die_state(int d, line_t line);
    return bl2_rdie_pkg::dies[d].get_state(line);
  endfunction

  task automatic die_request(int d, int cmd, line_t line, output int result);
    case (d)
      1: g_die[0].u_bfm.request(cmd, line, result);
      2: g_die[1].u_bfm.request(cmd, line, result);
      3: g_die[2].u_bfm.request(cmd, line, result);
      default: tb_fail("tb", $sformatf("no remote die %0d", d));
    endcase
  endtask

  // Waits until both ends of every link in the mask are up, and returns the cycles taken.
  task automatic wait_links_up(logic [2:0] mask, output longint taken);
    longint started = cycle;
    logic [31:0] status;
    bit up = 0;
    while (!up && cycle - started < LINK_UP_LIMIT) begin
      u_apb.read(BL2_REG_STATUS, status);
      up = 1;
      for (int l = 0; l < LINKS; l++)
        if (mask[l] && !(status[BL2_STATUS_LINK_UP_LSB + l] && die_link_up(l + 1))) up = 0;
    end
    taken = cycle - started;
    if (!up)
      tb_fail("test", $sformatf("links %b not up after %0d cycles (STATUS 0x%0h)", mask, taken, status));
  endtask

  task automatic fabric_start(logic [2:0] mask);
    longint taken;
    bl2_rdie_pkg::home_shift = FAB_HOME_SHIFT;
    bl2_rdie_pkg::home_map = '{0, 1, 2, 3};
    u_apb.write(BL2_REG_CTRL, 32'h0);
    u_apb.write(BL2_REG_HOME, {16'b0, 8'b11_10_01_00, 8'(FAB_HOME_SHIFT)});
    u_apb.write(BL2_REG_LINK_CTRL, 32'(mask));
    u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
    for (int d = 1; d <= LINKS; d++) begin
      `BL2_DIE(d, siblings = 4'(mask) << 1 & ~(4'b1 << d))
      if (mask[d-1]) `BL2_DIE(d, set_enable(1))
    end
    wait_links_up(mask, taken);
    $display("tb: links %b up %0d cycles after enable", mask, taken);
  endtask

  task automatic fabric_report();
    for (int d = 1; d <= LINKS; d++) begin
      `BL2_DIE(d, report())
      `BL2_DIE(d, check_credits())
      case (d)
        1: g_die[0].u_wire.report();
        2: g_die[1].u_wire.report();
        3: g_die[2].u_wire.report();
        default: ;
      endcase
    end
  endtask

  // Every enabled die must have seen exactly one more snoop.
  function automatic void expect_snooped(string what, int unsigned earlier[4], logic [2:0] mask);
    for (int d = 1; d <= LINKS; d++)
      if (mask[d-1]) expect_equal($sformatf("%s: snoops at die %0d", what, d), die_snoops(d) - earlier[d], 1);
  endfunction

  function automatic void save_snoops(output int unsigned counts[4]);
    counts[0] = 0;
    for (int d = 1; d <= LINKS; d++) counts[d] = die_snoops(d);
  endfunction

  function automatic void expect_die_state(int d, line_t line, int expected);
    int seen = die_state(d, line);
    if (seen != expected)
      tb_fail("test", $sformatf("die %0d holds %s in %s, expected %s", d, bl2_ref_model::lname(line),
                                bl2_rdie_pkg::st_name(seen), bl2_rdie_pkg::st_name(expected)));
  endfunction

  // A remote die applies the combined response when it arrives, which can be after the core
  // grant, because the requester sends data to its core once the combined response is issued.
  // The wait covers one wire crossing and the link layer on both ends.
  localparam int CRESP_FLIGHT = 200;

  task automatic expect_die_state_soon(int d, line_t line, int expected);
    longint started = cycle;
    while (die_state(d, line) != expected && cycle - started < CRESP_FLIGHT) @(posedge clk);
    expect_die_state(d, line, expected);
  endtask

  // A line held by a remote die with a store of its own, so that its data differs from memory.
  function automatic void die_owns(int d, line_t line, int st, bit core_owner);
    lmask_t mask = 64'hff << (8 * (int'(line[2:0])));
    ldata_t value = random_line_data();
    `BL2_DIE(d, preload(line, bl2_rdie_pkg::S_IM_EX, 1'b0))
    `BL2_DIE(d, store(line, mask, value))
    `BL2_DIE(d, preload_state(line, st, core_owner))
  endfunction

  // LINK INIT
  // Every link comes up with its BFM, and a per-link reset brings one link through link
  // init again while the others stay up.
  task automatic test_fab_link_init();
    longint taken;
    logic [31:0] status;
    fabric_start(3'b111);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    repeat (40) @(posedge clk);
    u_apb.read(BL2_REG_STATUS, status);
    if (status[BL2_STATUS_LINK_UP_LSB])
      tb_fail("test", "link 0 still reported up while its reset bit is set");
    if (status[BL2_STATUS_LINK_UP_LSB + 1 +: 2] != 2'b11)
      tb_fail("test", "links 1 and 2 went down during a reset of link 0");
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    wait_links_up(3'b111, taken);
    $display("tb: link 0 up again %0d cycles after its reset bit was cleared", taken);
    expect_equal("link inits seen by die 1", g_die[0].u_bfm.n_inits, 2);
    expect_equal("link inits seen by die 2", g_die[1].u_bfm.n_inits, 1);
    fabric_report();
  endtask

  // MISSES ANSWERED MISS BY EVERY REMOTE DIE
  // Each command misses on a line homed here and on a line homed on each remote die. The
  // data comes from the home's memory, checked by the reference model.
  task automatic test_fab_miss();
    logic [3:0] cmds[3] = '{CMD_FETCH_RO, CMD_FETCH_EX, CMD_FETCH_CEX};
    logic [2:0] expected[3] = '{ST_GRANT_RO, ST_GRANT_EX, ST_GRANT_RO};
    int unsigned counts[4];
    fabric_start(3'b111);
    for (int home = 0; home < 4; home++)
      for (int i = 0; i < 3; i++) begin
        line_t line = fab_line(i, 20 + home, i, home);
        int unsigned reads = u_mem.n_reads;
        save_snoops(counts);
        core_expect(i, cmds[i], line, expected[i]);
        expect_snooped($sformatf("%s homed on die %0d", cmd_name(cmds[i]), home), counts, 3'b111);
        expect_equal($sformatf("local memory reads for a line homed on die %0d", home), u_mem.n_reads - reads,
                     home == 0 ? 1 : 0);
        for (int d = 1; d <= LINKS; d++) expect_die_state(d, line, bl2_rdie_pkg::S_INV);
      end
    fabric_report();
  endtask

  // STREAMING WITH THE FABRIC UP
  // Every miss broadcasts to three remote dies that hold none of the lines, so each snoop is
  // answered Miss from the snoop queue. The lines are homed here, and the memory read starts
  // with the broadcast.
  task automatic test_stream_fabric();
    int percent;
    fabric_start(3'b111);
    if (stream_half("clean")) stream_rate(2, 100, "stream_fabric_one_slice", percent);
    if (stream_half("changed")) stream_changed(2, "stream_fabric_changed_victims", percent);
    fabric_report();
  endtask

  // REMOTE INTERVENTION
  // Die 1 holds the line changed, with or without a core owner, and sources it. The first
  // beat is measured from request valid with 24-cycle wires. The lines are homed on die 2, and
  // the last one on this die, whose own memory read then starts with the broadcast.
  task automatic test_fab_intervention();
    string names[5] = '{"remote_intervention_ro", "remote_intervention_ex", "remote_intervention_ro_core",
                        "remote_intervention_ex_core", "remote_intervention_ro_home"};
    fabric_start(3'b111);
    for (int k = 0; k < 5; k++) begin
      bit exclusive = k[0];
      bit core_owner = k[1];
      line_t line = k < 4 ? fab_line(k, 30, k, 2) : fab_line(0, 30, k, 0);
      core_op_t result;
      longint latency;
      die_owns(1, line, core_owner ? bl2_rdie_pkg::S_IM_CX_LC : bl2_rdie_pkg::S_IM_EX_CH, core_owner);
      wait_all_idle();
      repeat (20) @(posedge clk);
      core_wait(4 + k, core_post(4 + k, exclusive ? CMD_FETCH_EX : CMD_FETCH_RO, line), result);
      expect_equal($sformatf("%s status", names[k]), result.status, exclusive ? ST_GRANT_EX : ST_GRANT_RO);
      latency = result.t_first - result.t_valid;
      $display("figure %s: measured %0d cycles, target 80", names[k], latency);
      if (latency > 80) tb_fail("test", $sformatf("%s took %0d cycles to its first beat, target 80", names[k], latency));
      wait_all_idle();
      expect_die_state_soon(1, line, exclusive ? bl2_rdie_pkg::S_INV : bl2_rdie_pkg::S_MC_RO);
    end

    // FETCH_CEX of a line that a remote core holds locally changed is granted exclusive
    begin
      line_t line = fab_line(0, 31, 9, 0);
      die_owns(2, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
      core_expect(9, CMD_FETCH_CEX, line, ST_GRANT_EX);
      expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);
    end
    fabric_report();
  endtask

  // EXCLUSIVE UPGRADE
  // A multicopy line, and the master copy of a changed line shared with a remote die, are
  // upgraded. The remote copies are invalidated and the changed data survives.
  task automatic test_fab_upgrade();
    line_t line = fab_line(1, 33, 1, 0);
    int xi_before;
    fabric_start(3'b111);

    // MC_RO here, read-only copies with core holders on dies 2 and 3
    `BL2_DIE(2, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b1))
    `BL2_DIE(3, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b1))
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    xi_before = core_xi_count(1, line);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal("XIs to the other local reader", core_xi_count(1, line) - xi_before, 1);
    expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);
    expect_die_state_soon(3, line, bl2_rdie_pkg::S_INV);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_00ff, {8{$urandom}});

    // IM_MC_RO_CH here after reading a changed line from die 1, then the upgrade
    line = fab_line(2, 33, 2, 3);
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_MC_RO);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    expect_hold(2, line, HOLD_NONE);
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // CAST-OUT TO A REMOTE HOME
  // A changed line homed on die 1 is pushed out of its set by misses to local lines. Die 1
  // installs it, then, with its set full, takes the next one into memory. Both are read
  // back and checked. A third line is changed only by the CH of an IM_CX answer.
  task automatic test_fab_castout();
    fabric_start(3'b111);
    for (int round = 0; round < 2; round++) begin
      int slice = round;
      int set = 36;
      line_t line = fab_line(slice, set, 0, 1);
      int unsigned castouts;
      int ids[32];
      castouts = g_die[0].u_bfm.n_castouts_in;
      if (round == 1) bl2_rdie_pkg::dies[1].set_full = 1;
      core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'hf0f0_f0f0, {8{$urandom}});
      core_expect(0, CMD_UNTOUCH, line, ST_DONE);
      for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(1 + i % 8, CMD_FETCH_RO, fab_line(slice, set, 1 + i, 0));
      for (int i = 0; i < 2 * WAYS; i++) begin
        core_op_t result;
        core_wait(1 + i % 8, ids[i], result);
      end
      wait_all_idle();
      repeat (400) @(posedge clk);
      expect_equal($sformatf("cast-outs received by die 1 in round %0d", round),
                   g_die[0].u_bfm.n_castouts_in - castouts, 1);
      expect_die_state(1, line, round == 0 ? bl2_rdie_pkg::S_IM_MC_CH : bl2_rdie_pkg::S_INV);
      core_expect(12, CMD_FETCH_RO, line, ST_GRANT_RO);
    end

    // A line that die 2 holds IM_CX is read here. Its answer carries CH, because the owning
    // core may store until it acknowledges the XI, so the copy here is changed and must go
    // to its home, die 1, when it is evicted.
    begin
      line_t line = fab_line(2, 36, 0, 1);
      int unsigned castouts = g_die[0].u_bfm.n_castouts_in;
      int ids[32];
      bl2_rdie_pkg::dies[1].set_full = 0;
      `BL2_DIE(2, preload(line, bl2_rdie_pkg::S_IM_CX, 1'b1))
      core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_die_state_soon(2, line, bl2_rdie_pkg::S_MC_RO);
      for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(1 + i % 8, CMD_FETCH_RO, fab_line(2, 36, 1 + i, 0));
      for (int i = 0; i < 2 * WAYS; i++) begin
        core_op_t result;
        core_wait(1 + i % 8, ids[i], result);
      end
      wait_all_idle();
      repeat (400) @(posedge clk);
      expect_equal("cast-outs received by die 1 of a line read from IM_CX", g_die[0].u_bfm.n_castouts_in - castouts, 1);
      expect_die_state(1, line, bl2_rdie_pkg::S_IM_MC_CH);
      core_expect(12, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    fabric_report();
  endtask

  // SNOOPS FROM A REMOTE DIE
  // Die 1 requests lines that this die holds: not at all, read-only, and exclusive with a
  // changed copy at a local core, which must be invalidated or demoted first.
  task automatic test_fab_snooped();
    int result;
    line_t line;
    int xi_before;
    fabric_start(3'b111);

    // Miss: the line is homed here, so memory sources it
    line = fab_line(0, 40, 0, 0);
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    expect_equal("combined response for an untouched line", result, bl2_rdie_pkg::R_MISS);
    expect_die_state(1, line, bl2_rdie_pkg::S_IM_RO);

    // RO Hit: this die holds MC_RO next to die 2
    line = fab_line(1, 40, 1, 2);
    `BL2_DIE(2, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b0))
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    expect_equal("combined response for a multicopy line", result, bl2_rdie_pkg::R_RO_HIT);
    expect_hold(0, line, HOLD_RO);

    // IM Hit with a demote of the local owner, then IM Hit with its invalidation
    line = fab_line(2, 40, 2, 0);
    core_expect(5, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(5, CMD_STORE, line, ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
    xi_before = core_xi_count(5, line);
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    expect_equal("combined response for a line owned by a local core", result, bl2_rdie_pkg::R_IM_HIT_XI);
    expect_equal("XIs to the local owner", core_xi_count(5, line) - xi_before, 1);
    expect_hold(5, line, HOLD_RO);

    line = fab_line(3, 40, 3, 1);
    core_expect(6, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(6, CMD_STORE, line, ST_DONE, 1'b1, 32'hff00_0000, {8{$urandom}});
    core_expect(7, CMD_FETCH_RO, line, ST_GRANT_RO);
    die_request(1, bl2_rdie_pkg::FC_READ_EX, line, result);
    expect_equal("combined response for an exclusive snoop", result, bl2_rdie_pkg::R_IM_HIT_XI);
    expect_hold(6, line, HOLD_NONE);
    expect_hold(7, line, HOLD_NONE);
    // This die's copy was changed by core 6, so its IM Hit carries CH and die 1 keeps it.
    expect_die_state(1, line, bl2_rdie_pkg::S_IM_CX_CH);
    `BL2_DIE(1, store(line, 64'hff, random_line_data()))

    // and back to a local core, which must see die 1's store
    core_expect(8, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // ONE LINK RESET IN MID-TRAFFIC
  // Link 0 is reset with its enable bit set, which is an unplanned loss, while misses are in
  // flight. The die enters the fabric partition state and logs the fatal link-down event, and
  // the misses, all sourced from memory, are answered POISON. Software clears the state, and a
  // request presented as soon as STATUS shows link 0 up again is served with die 1 taking part.
  task automatic test_fab_link_reset();
    int ids[16];
    int unsigned counts[4];
    core_op_t result;
    longint taken;
    logic [31:0] status;
    line_t line;
    fabric_start(3'b111);
    clear_events();
    for (int i = 0; i < 16; i++) begin
      line = fab_line(i % 4, 44, i, i % 4);
      bl2_ref_model::mark_poison(line);
      ids[i] = core_post(i, (i % 2) != 0 ? CMD_FETCH_EX : CMD_FETCH_RO, line);
    end
    repeat (60) @(posedge clk);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    repeat (100) @(posedge clk);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after a per-link reset with the link enabled", status[BL2_STATUS_PARTITION_BIT], 1);
    expect_equal("STATUS link 0 up during its reset", status[BL2_STATUS_LINK_UP_LSB], 0);
    // Fills that meet the loss can log after it, so the overflow bit is not checked.
    u_apb.read(BL2_REG_LOG_STATUS, status);
    if (!status[BL2_LOG_VALID_BIT] || !status[BL2_LOG_FATAL_BIT] || status[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_LINK ||
        status[BL2_LOG_CODE_LSB +: 8] != 8'd6)
      tb_fail("test", $sformatf("LOG_STATUS after the unplanned link loss is 0x%08h, expected the fatal link-down event", status));
    expect_reg("LOG_SYND after the unplanned link loss", BL2_REG_LOG_SYND, 32'h0304, 32'hff0f);
    expect_reg("FATAL_CNT after the unplanned link loss", BL2_REG_FATAL_CNT, 1);
    for (int i = 0; i < 16; i++) core_wait(i, ids[i], result);

    // leave the partition state while link 0 is still down
    for (int i = 0; i < 16; i++) bl2_ref_model::get(fab_line(i % 4, 44, i, i % 4)).poison = 0;
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after CTRL.PART_CLR", status[BL2_STATUS_PARTITION_BIT], 0);

    // The request goes out on the APB read that first shows link 0 up. An APB read takes two
    // cycles, and one run with prints at the link saw the request three cycles after the link
    // came up.
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    taken = cycle;
    status = '0;
    while (!status[BL2_STATUS_LINK_UP_LSB] && cycle - taken < LINK_UP_LIMIT) u_apb.read(BL2_REG_STATUS, status);
    if (!status[BL2_STATUS_LINK_UP_LSB]) tb_fail("test", "link 0 not up again after its reset bit was cleared");
    save_snoops(counts);
    core_wait(15, core_post(15, CMD_FETCH_RO, fab_line(0, 45, 0, 1)), result);
    expect_equal("status of the request in the first cycles after link init", result.status, ST_GRANT_RO);
    expect_snooped("request after link init", counts, 3'b111);
    wait_links_up(3'b111, taken);
    fabric_report();
  endtask

  // SLICE THAT STOPS TAKING DELIVERIES
  // Slice 1's requester stops taking region 2 deliveries from link 0 while its miss waits for die
  // 1's partial response. The test holds the requester's valid and ready low, which no design
  // state does on its own. With TO_LINK.STALL at 200 cycles, below TO_PRESP and TO_LINK, the link
  // goes down once with cause 5: the fatal link-down event is the log's first and the link's only
  // event, the die enters the partition state, and the miss, sourced from memory, is answered
  // POISON. The link stays down with its enable set until software clears and sets the enable.
  localparam int STALL_TEST = 200;

  task automatic test_fab_link_stall();
    core_op_t result;
    longint taken;
    logic [31:0] status;
    line_t line;
    int id;
    fabric_start(3'b111);
    clear_events();
    u_apb.write(BL2_REG_TO_LINK, {16'(STALL_TEST), 16'd256});
    line = fab_line(1, 47, 0, 2);
    bl2_ref_model::mark_poison(line);
`ifdef BL2_TB_NETLIST
    tb_fail("test", "the delivery stall is forced inside the RTL hierarchy, which a netlist does not keep");
`else
    force tb_top.u_dut.u_die.g_slice[1].u_slice.g_fabric.mux_frq_r2_dlv_valid[0] = 1'b0;
    force tb_top.u_dut.u_die.g_slice[1].u_slice.g_fabric.frq_r2_dlv_ready[0] = 1'b0;
`endif
    id = core_post(2, CMD_FETCH_RO, line);
    taken = cycle;
    status = 32'h1 << BL2_STATUS_LINK_UP_LSB;
    while (status[BL2_STATUS_LINK_UP_LSB] && cycle - taken < 2000) u_apb.read(BL2_REG_STATUS, status);
    @(negedge clk);
`ifndef BL2_TB_NETLIST
    release tb_top.u_dut.u_die.g_slice[1].u_slice.g_fabric.mux_frq_r2_dlv_valid[0];
    release tb_top.u_dut.u_die.g_slice[1].u_slice.g_fabric.frq_r2_dlv_ready[0];
`endif
    if (status[BL2_STATUS_LINK_UP_LSB]) tb_fail("test", "link 0 still up 2000 cycles after its slice stopped taking deliveries");
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS.PARTITION after the delivery stall", status[BL2_STATUS_PARTITION_BIT], 1);
    core_wait(2, id, result);
    expect_equal("status of the miss that met the stall", result.status, ST_POISON);

    // held down with the enable set, and logged once
    repeat (1000) @(posedge clk);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS link 0 up after a delivery stall with its enable set", status[BL2_STATUS_LINK_UP_LSB], 0);
    u_apb.read(BL2_REG_LOG_STATUS, status);
    if (!status[BL2_LOG_VALID_BIT] || !status[BL2_LOG_FATAL_BIT] || status[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_LINK ||
        status[BL2_LOG_CODE_LSB +: 8] != 8'd6)
      tb_fail("test", $sformatf("LOG_STATUS after the delivery stall is 0x%08h, expected the fatal link-down event", status));
    expect_reg("LOG_SYND after the delivery stall", BL2_REG_LOG_SYND, 32'h0504, 32'hff0f);
    expect_reg("FATAL_CNT after the delivery stall", BL2_REG_FATAL_CNT, 1);
    expect_reg("UNIT_CNT[link] after the delivery stall", unit_cnt_addr(BL2_UNIT_LINK), 1);

    // software restarts the link and clears the partition state
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    u_apb.write(BL2_REG_LINK_CTRL, 32'h6);
    repeat (10) @(posedge clk);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
    wait_links_up(3'b111, taken);
    core_expect(2, CMD_FETCH_RO, fab_line(1, 47, 1, 1), ST_GRANT_RO);
    expect_reg("FATAL_CNT at the end", BL2_REG_FATAL_CNT, 1);
    fabric_report();
  endtask

`include "bl2_tests_contain.svh"
`include "bl2_tests_freq_rules.svh"

`undef BL2_DIE
