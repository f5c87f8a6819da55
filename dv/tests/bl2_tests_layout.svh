  // LAYOUT BUILD END TO END
  // Two slices, four cores and one link to die 1. Every grant's data is checked by the core
  // BFMs against the reference model, and the cast-out against the memory model.
  localparam int CASTOUT_WRITE_LIMIT = 4000;

  task automatic test_layout_e2e();
    line_t fetched = fab_line(1, 4, 0, 0);
    line_t stored = fab_line(0, 5, 0, 0);
    line_t remote = fab_line(1, 6, 1, 0);
    line_t remote_lines[2] = '{remote, fab_line(0, 6, 2, 1)};
    int ids[2*WAYS];
    core_op_t op;
    int unsigned reads;
    longint started;

    fabric_start(3'b001);

    // fetch
    reads = u_mem.n_reads;
    core_expect(0, CMD_FETCH_RO, fetched, ST_GRANT_RO);
    expect_equal("memory reads for a fetch that missed", u_mem.n_reads - reads, 1);
    expect_die_state(1, fetched, bl2_rdie_pkg::S_INV);

    // store
    core_expect(1, CMD_FETCH_EX, stored, ST_GRANT_EX);
    core_expect(1, CMD_STORE, stored, ST_DONE, 1'b0, 32'hffff_ffff, {8{$urandom}});
    core_expect(1, CMD_STORE, stored, ST_DONE, 1'b1, 32'h0f0f_0f0f, {8{$urandom}});
    core_expect(0, CMD_FETCH_RO, stored, ST_GRANT_RO);

    // miss with a changed victim
    // Twice the ways of clean lines in the stored line's set push the changed line out, and its
    // cast-out must reach memory with the stores.
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(2 + i % 2, CMD_FETCH_RO, fab_line(0, 5, 1 + i, 0));
    for (int i = 0; i < 2 * WAYS; i++) core_wait(2 + i % 2, ids[i], op);
    started = cycle;
    while (!(u_mem.mem.exists(stored) && u_mem.mem[stored] == bl2_ref_model::value_of(stored)) &&
           cycle - started < CASTOUT_WRITE_LIMIT)
      @(posedge clk);
    if (!(u_mem.mem.exists(stored) && u_mem.mem[stored] == bl2_ref_model::value_of(stored)))
      tb_fail("test", $sformatf("changed victim %s not in memory %0d cycles after its set was refilled",
                                bl2_ref_model::lname(stored), CASTOUT_WRITE_LIMIT));
    expect_hold(0, stored, HOLD_NONE);
    expect_hold(1, stored, HOLD_NONE);
    reads = u_mem.n_reads;
    core_expect(3, CMD_FETCH_RO, stored, ST_GRANT_RO);
    expect_equal("memory reads for the victim fetched again", u_mem.n_reads - reads, 1);

    // remote intervention
    // Die 1 holds changed a line homed here and one homed on itself, and sources each over the
    // link. The latency figure is measured by fab_intervention, so it is only printed here.
    foreach (remote_lines[k]) begin
      die_owns(1, remote_lines[k], bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
      wait_all_idle();
      core_wait(2, core_post(2, CMD_FETCH_RO, remote_lines[k]), op);
      expect_equal("intervention status", op.status, ST_GRANT_RO);
      $display("tb: remote intervention of a line homed on die %0d, first beat after %0d cycles", k,
               op.t_first - op.t_valid);
      wait_all_idle();
      expect_die_state_soon(1, remote_lines[k], bl2_rdie_pkg::S_MC_RO);
    end
    core_expect(0, CMD_FETCH_EX, remote, ST_GRANT_EX);
    expect_die_state_soon(1, remote, bl2_rdie_pkg::S_INV);
    core_expect(0, CMD_STORE, remote, ST_DONE, 1'b1, 32'hff00_ff00, {8{$urandom}});
    core_expect(1, CMD_FETCH_RO, remote, ST_GRANT_RO);
    fabric_report();
  endtask

  // LAYOUT BUILD FABRIC
  // Die 1 snoops this die in each answering state of the specification's snooper table, the two
  // dies cast out to each other's home, and die 1 rejects or leaves unanswered one broadcast of
  // a local miss, which must then retry and complete. Cores 0 to 3 and slices 0 and 1 only.
  task automatic layout_snooped(string what, int cmd, line_t line, int expected_result, int expected_state);
    int result;
    die_request(1, cmd, line, result);
    expect_equal($sformatf("combined response for die 1's %s", what), result, expected_result);
    expect_die_state_soon(1, line, expected_state);
  endtask

  task automatic layout_evict(int slice, int set);
    int ids[2*WAYS];
    core_op_t op;
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(2 + i % 2, CMD_FETCH_RO, fab_line(slice, set, 1 + i, 0));
    for (int i = 0; i < 2 * WAYS; i++) core_wait(2 + i % 2, ids[i], op);
    wait_all_idle();
    repeat (400) @(posedge clk);
  endtask

  task automatic test_layout_fabric();
    line_t line;
    int xi_before;
    int answer;
    int unsigned snoops;
    int unsigned castouts;
    int bad_answers[3] = '{bl2_rdie_pkg::R_IM_REJECT, bl2_rdie_pkg::R_MM_REJECT, bl2_rdie_pkg::R_NONE};

    fabric_start(3'b001);

    // SNOOPS THAT ONLY ANSWER
    layout_snooped("read of an untouched line", bl2_rdie_pkg::FC_READ_RO, fab_line(0, 20, 0, 0),
                   bl2_rdie_pkg::R_MISS, bl2_rdie_pkg::S_IM_RO);
    layout_snooped("prefetch of an untouched line", bl2_rdie_pkg::FC_PREFETCH, fab_line(1, 20, 1, 0),
                   bl2_rdie_pkg::R_MISS, bl2_rdie_pkg::S_IM_EX);

    // IM HIT, NO XI
    line = fab_line(0, 21, 0, 0);
    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(3, CMD_UNTOUCH, line, ST_DONE);
    layout_snooped("exclusive read of a line no core holds", bl2_rdie_pkg::FC_READ_EX, line,
                   bl2_rdie_pkg::R_IM_HIT, bl2_rdie_pkg::S_IM_CX);

    // IM HIT AFTER A DEMOTE OF THE OWNER
    line = fab_line(1, 21, 1, 0);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h0000_ffff, {8{$urandom}});
    xi_before = core_xi_count(0, line);
    layout_snooped("read of a line a core owns changed", bl2_rdie_pkg::FC_READ_RO, line,
                   bl2_rdie_pkg::R_IM_HIT_XI, bl2_rdie_pkg::S_IM_MC_CH);
    expect_equal("XIs to the demoted owner", core_xi_count(0, line) - xi_before, 1);
    expect_hold(0, line, HOLD_RO);

    // IM HIT AFTER AN INVALIDATE OF THE OWNER
    line = fab_line(0, 22, 0, 1);
    core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(1, CMD_STORE, line, ST_DONE, 1'b1, 32'hff00_0000, {8{$urandom}});
    layout_snooped("exclusive read of a line a core owns changed", bl2_rdie_pkg::FC_READ_EX, line,
                   bl2_rdie_pkg::R_IM_HIT_XI, bl2_rdie_pkg::S_IM_CX_CH);
    expect_hold(1, line, HOLD_NONE);
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);

    // CONDITIONAL EXCLUSIVE ON A LOCALLY CHANGED LINE
    line = fab_line(1, 22, 1, 0);
    core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(2, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_00ff, {8{$urandom}});
    layout_snooped("conditional exclusive read of a locally changed line", bl2_rdie_pkg::FC_READ_CEX, line,
                   bl2_rdie_pkg::R_IM_HIT_XI, bl2_rdie_pkg::S_IM_CX_CH);
    expect_hold(2, line, HOLD_NONE);

    // I/O READ OF AN OWNED LINE
    // The owner keeps its exclusive copy, because an I/O read needs no XI.
    line = fab_line(0, 23, 0, 0);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    xi_before = core_xi_count(3, line);
    layout_snooped("I/O read of a line a core owns", bl2_rdie_pkg::FC_IO_READ, line,
                   bl2_rdie_pkg::R_IM_HIT, bl2_rdie_pkg::S_INV);
    expect_equal("XIs to the owner for an I/O read", core_xi_count(3, line) - xi_before, 0);
    expect_hold(3, line, HOLD_EX);

    // CAST-OUT TO DIE 1
    // A changed line homed on die 1 is pushed out of its set, first into die 1's empty slot
    // and then, with die 1's set full, to memory.
    for (int round = 0; round < 2; round++) begin
      line = fab_line(round, 24, 0, 1);
      castouts = g_die[0].u_bfm.n_castouts_in;
      bl2_rdie_pkg::dies[1].set_full = round;
      core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(1, CMD_STORE, line, ST_DONE, 1'b0, 32'hf0f0_f0f0, {8{$urandom}});
      core_expect(1, CMD_UNTOUCH, line, ST_DONE);
      layout_evict(round, 24);
      expect_equal($sformatf("cast-outs received by die 1 in round %0d", round),
                   g_die[0].u_bfm.n_castouts_in - castouts, 1);
      expect_die_state(1, line, round == 0 ? bl2_rdie_pkg::S_IM_MC_CH : bl2_rdie_pkg::S_INV);
      core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    end
    bl2_rdie_pkg::dies[1].set_full = 0;

    // CAST-OUT FROM DIE 1
    line = fab_line(0, 25, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    die_castout(1, line, answer);
    expect_equal("answer to a cast-out into an empty slot", answer, bl2_rdie_pkg::FR_CO_INSTALL);
    expect_die_state(1, line, bl2_rdie_pkg::S_INV);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);

    // ONE BROADCAST REJECTED OR UNANSWERED
    foreach (bad_answers[k]) begin
      line = fab_line(k % 2, 26, k, 1);
      snoops = die_snoops(1);
      die_misbehave(1, answer_with(bad_answers[k]));
      core_expect(k % CORES, CMD_FETCH_RO, line, ST_GRANT_RO);
      expect_equal($sformatf("broadcasts seen by die 1 after answer %0d", bad_answers[k]),
                   die_snoops(1) - snoops, 2);
    end
    fabric_report();
  endtask

  // RO HIT WITH AN INVALIDATE
  // This die holds a line read-only beside die 1's multicopy, and die 1 then reads it
  // exclusive, which must invalidate the local reader.
  task automatic test_layout_ro_hit_xi();
    line_t line = fab_line(1, 23, 1, 1);
    fabric_start(3'b001);
    g_die[0].u_bfm.preload(line, bl2_rdie_pkg::S_MC_RO, 1'b0);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    layout_snooped("exclusive read of a multicopy line a core holds", bl2_rdie_pkg::FC_READ_EX, line,
                   bl2_rdie_pkg::R_RO_HIT_XI, bl2_rdie_pkg::S_IM_CX);
    expect_hold(0, line, HOLD_NONE);
    fabric_report();
  endtask

  // LAYOUT BUILD LOCAL COMMANDS
  // The specification's local cases whose MP tests use more than four cores: poison from
  // memory, conditional exclusive fetches, demotes, stores without ownership and a line delete
  // that meets a miss. Cores 0 to 3 and slices 0 and 1 only.
  task automatic test_layout_local();
    line_t line;
    int xi_before;
    int ticket;
    core_op_t result;
    bit ok;
    ldata_t data;
    logic [1:0] resp;
    logic [1:0] read_errors[3] = '{2'b10, 2'b11, 2'b00};  // SLVERR, DECERR, OKAY with poison

    // POISON FROM MEMORY
    foreach (read_errors[k]) begin
      line = make_line(k % 2, 30, 1 + k);
      if (read_errors[k] == 2'b00) u_mem.poisoned[line] = 1'b1;
      else u_mem.set_error(line, read_errors[k]);
      bl2_ref_model::mark_poison(line);
      core_expect(k, CMD_FETCH_RO, line, ST_POISON);
      expect_hold(k, line, HOLD_NONE);
    end
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    dma_read(0, line, 8'd9, data, resp);
    expect_equal("DMA read response of a poisoned line", resp, 2'b10);
    core_expect(3, CMD_FETCH_RO, make_line(0, 30, 8), ST_GRANT_RO);

    // CONDITIONAL EXCLUSIVE
    line = make_line(1, 31, 1);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h3, {8{$urandom}});
    core_expect(1, CMD_FETCH_CEX, line, ST_GRANT_EX);
    expect_hold(0, line, HOLD_NONE);
    core_expect(2, CMD_FETCH_CEX, line, ST_GRANT_RO);
    expect_hold(1, line, HOLD_RO);
    core_expect(3, CMD_FETCH_CEX, make_line(1, 31, 2), ST_GRANT_RO);
    line = make_line(0, 31, 3);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(3, CMD_FETCH_CEX, line, ST_GRANT_EX);
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b1, 32'h1, {8{$urandom}});

    // DEMOTE
    line = make_line(1, 32, 1);
    core_expect(2, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(2, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_00ff, {8{$urandom}});
    core_expect(2, CMD_DEMOTE, line, ST_DONE);
    expect_hold(2, line, HOLD_RO);
    xi_before = core_xi_count(2, line);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("XIs to a demoted core for a reader", core_xi_count(2, line) - xi_before, 0);
    core_expect(2, CMD_STORE, line, ST_ERROR, 1'b0, 32'h1, '1);
    core_expect(0, CMD_DEMOTE, line, ST_DONE);
    core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_hold(0, line, HOLD_NONE);
    expect_hold(2, line, HOLD_NONE);
    core_expect(1, CMD_STORE, line, ST_DONE, 1'b1, 32'h0f0f_0f0f, {8{$urandom}});
    core_expect(3, CMD_DEMOTE, line, ST_DONE);
    core_expect(1, CMD_STORE, line, ST_DONE, 1'b1, 32'hf0f0_f0f0, {8{$urandom}});
    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);

    // STORE WITHOUT OWNERSHIP
    line = make_line(0, 33, 1);
    core_expect(0, CMD_STORE, line, ST_ERROR, 1'b0, 32'hffff_ffff, '1);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(0, CMD_STORE, line, ST_ERROR, 1'b1, 32'hffff_ffff, '1);
    core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(1, CMD_STORE, line, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});

    // LINE DELETE DURING A MISS
    line = make_line(1, 34, 1);
    xi_before = core_xi_count(2, line);
    u_mem.set_read_delay(line, 600);
    ticket = core_post(2, CMD_FETCH_RO, line);
    repeat (60) @(posedge clk);
    for (int way = 0; way < WAYS; way++) begin
      delete_entry("delete during a miss", 1, 34, way, ok);
      if (!ok) break;
    end
    core_wait(2, ticket, result);
    expect_equal("status of the miss met by deletes", result.status, ST_GRANT_RO);
    if (!ok) return;
    wait_all_idle();
    expect_equal("XIs after the miss's line was deleted", core_xi_count(2, line) - xi_before, 1);
    expect_hold(2, line, HOLD_NONE);
  endtask

  // LAYOUT BUILD UPGRADES AND REJECT LIMIT
  // Upgrades of a local read-only copy beside die 1's copy, and a DMA read that die 1 rejects on
  // every attempt until the reject limit ends it with SLVERR. Die 1 and cores 0 to 3 only.
  task automatic test_layout_upgrade();
    line_t line;
    int xi_before;

    fabric_start(3'b001);
    u_apb.write(BL2_REG_LIMITS, {8'd4, 8'd16, 8'd16, 8'(REJECT_LIMIT_TEST)});
    reject_limit_round("IM Reject on every attempt", fab_line(0, 40, 0, 0), 1, bl2_rdie_pkg::R_IM_REJECT);
    reject_limit_round("MM Reject from the home on every attempt", fab_line(1, 40, 0, 1), 1,
                       bl2_rdie_pkg::R_MM_REJECT);

    // MC_RO HERE BESIDE DIE 1
    line = fab_line(1, 41, 1, 0);
    g_die[0].u_bfm.preload(line, bl2_rdie_pkg::S_MC_RO, 1'b1);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    xi_before = core_xi_count(1, line);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal("XIs to the other local reader", core_xi_count(1, line) - xi_before, 1);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_00ff, {8{$urandom}});

    // IM_MC_RO_CH HERE AFTER AN INTERVENTION
    line = fab_line(0, 41, 2, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_MC_RO);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    expect_hold(2, line, HOLD_NONE);
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b1, 32'hffff_0000, {8{$urandom}});
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // LAYOUT BUILD DMA WRITES
  // Byte-strobed DMA writes over lines in each local state: missing, held read-only by two
  // cores, owned changed by a core that keeps it, and changed with no core copy; then two
  // writes to one line, eight in flight, and a full write next to a partial one. Every line is
  // read back by a core against the reference model.
  task automatic test_layout_dma();
    lmask_t strobes[4] = '{64'h0000_0000_0000_00ff, 64'h8000_0000_0000_0001, 64'h00ff_00ff_00ff_00ff,
                           64'hffff_ffff_0000_0000};
    logic [1:0] resp;
    line_t line;
    int xi_before;

    for (int i = 0; i < 4; i++) begin
      // missing
      line = make_line(i % 2, 50, 1 + i);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      expect_equal($sformatf("partial write %0d to a missing line", i), resp, 0);
      core_expect(i, CMD_FETCH_RO, line, ST_GRANT_RO);

      // read-only at two cores
      line = make_line(i % 2, 51, 1 + i);
      core_expect(i, CMD_FETCH_RO, line, ST_GRANT_RO);
      core_expect((i + 1) % 4, CMD_FETCH_RO, line, ST_GRANT_RO);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      expect_equal($sformatf("partial write %0d to a shared line", i), resp, 0);
      expect_hold(i, line, HOLD_NONE);
      expect_hold((i + 1) % 4, line, HOLD_NONE);
      core_expect((i + 2) % 4, CMD_FETCH_RO, line, ST_GRANT_RO);

      // owned and changed by a core
      line = make_line(i % 2, 52, 1 + i);
      core_expect(i, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(i, CMD_STORE, line, ST_DONE, 1'(i), 32'hffff_ffff, {8{$urandom}});
      xi_before = core_xi_count(i, line);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      expect_equal($sformatf("partial write %0d to an owned line", i), resp, 0);
      expect_equal("XIs to the owner of a line written by DMA", core_xi_count(i, line) - xi_before, 1);
      expect_hold(i, line, HOLD_NONE);
      core_expect((i + 3) % 4, CMD_FETCH_RO, line, ST_GRANT_RO);

      // changed with no core copy
      line = make_line(i % 2, 53, 1 + i);
      core_expect(i, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(i, CMD_STORE, line, ST_DONE, 1'(i), 32'hffff_ffff, {8{$urandom}});
      core_expect(i, CMD_UNTOUCH, line, ST_DONE);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      expect_equal($sformatf("partial write %0d to a changed line", i), resp, 0);
      core_expect((i + 1) % 4, CMD_FETCH_RO, line, ST_GRANT_RO);

      // two writes to one line, and a full write beside a partial one
      line = make_line(i % 2, 54, 1 + i);
      dma_write(0, line, random_line_data(), strobes[i], 8'(i), resp);
      dma_write(0, line, random_line_data(), strobes[(i + 1) % 4], 8'(i + 1), resp);
      core_expect(i, CMD_FETCH_RO, line, ST_GRANT_RO);
      line = make_line(i % 2, 55, 1 + i);
      dma_write(0, line, random_line_data(), i[0] ? strobes[i] : '1, 8'(i), resp);
      dma_write(0, line, random_line_data(), i[0] ? '1 : strobes[i], 8'(i), resp);
      core_expect(i, CMD_FETCH_RO, line, ST_GRANT_RO);
    end

    // eight in flight to one set
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 8; i++)
        void'(dma_post_write(0, make_line(round, 56, 1 + i), random_line_data(), {$urandom, $urandom},
                             round == 0 ? 8'(i) : 8'(i % 2)));
      wait_all_idle();
      for (int i = 0; i < 8; i++) core_expect(i % 4, CMD_FETCH_RO, make_line(round, 56, 1 + i), ST_GRANT_RO);
    end
  endtask

  // DMA BURSTS OF SEVERAL LINES
  // Bursts of two, four and eight lines inside one 4 KB page are written whole and in part, with
  // one line of the page held exclusive and changed by a core, and read back by bursts, each line
  // checked against the reference model. A burst that crosses the page edge is refused with
  // SLVERR, logged as I/O code 2 (write) or 1 (read) with its AxID and AxLEN, and changes no line.
  task automatic test_layout_dma_bursts();
    line_t page_end = BASE_LINE + (line_t'(300) << 6) + line_t'(63);
    line_t first = page_end - 7;
    logic [1:0] resp;
    burst_data_t data;

    core_expect(1, CMD_FETCH_EX, first + 2, ST_GRANT_EX);
    core_expect(1, CMD_STORE, first + 2, ST_DONE, 1'b0, 32'h0ff0_0ff0, {8{$urandom}});
    io_burst_write("write of 8 lines", first, 8, 8'd1, -1, 0);
    expect_hold(1, first + 2, HOLD_NONE);

    io_wait(0, io_post_write(0, first, 4, io_random_data(), io_strobes(1), 8'd2), resp, data);
    expect_equal("BRESP of a partial write of 4 lines", resp, 0);
    io_wait(0, io_post_write(0, first + 6, 2, io_random_data(), io_strobes(1), 8'd2), resp, data);
    expect_equal("BRESP of a partial write of 2 lines", resp, 0);
    io_burst_read("read of 2 lines", first + 4, 2, 8'd3, 0);
    io_burst_read("read of 8 lines", first, 8, 8'd3, 0);
    wait_all_idle();

    // across the page edge
    clear_events();
    io_burst_write("write of 2 lines across 4 KB", page_end, 2, 8'd4, -1, 1);
    expect_io_first("after a write across 4 KB", BL2_IO_EVT_WR_SHAPE, 8'd4, 8'd3);
    clear_events();
    io_burst_read("read of 4 lines across 4 KB", page_end - 1, 4, 8'd5, 1);
    expect_io_first("after a read across 4 KB", BL2_IO_EVT_RD_SHAPE, 8'd5, 8'd7);
    wait_all_idle();
    expect_only_unit("after a read across 4 KB", BL2_UNIT_IO, 1);

    io_read_back(first, 8, 0);
  endtask

  // REQUESTS WITHOUT A CREDIT OR WITH A BUSY TAG
  // With the block disabled, core 3 sends two fetches to one slice, which use its credits, and a
  // third with none. The third is answered ERROR and logged as cif code 6, and the other two are
  // served once the block is enabled. Core 0 then sends a fetch with the tag of its own
  // outstanding fetch, which is answered ERROR and logged as cif code 10, while the first is
  // served. Each event is counted once, and no state changes.
  task automatic test_layout_illegal();
    line_t line = make_line(1, 24, 1);
    int tickets[3];
    core_op_t result;
    core_op_t reuse;
    int counts[16];

    clear_events();
    foreach (counts[u]) counts[u] = 0;
    u_apb.write(BL2_REG_CTRL, 32'h0);
    tickets[0] = core_post(3, CMD_FETCH_RO, make_line(1, 24, 3));
    tickets[1] = core_post(3, CMD_FETCH_RO, make_line(1, 24, 4));
    tickets[2] = core_post(3, CMD_FETCH_RO, make_line(1, 24, 5), 1'b0, '0, '0, ILL_CREDIT);
    repeat (20) @(posedge clk);
    u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
    for (int i = 0; i < 3; i++) begin
      core_wait(3, tickets[i], result);
      expect_equal($sformatf("no-credit sequence request %0d status", i), result.status,
                   i == 2 ? ST_ERROR : ST_GRANT_RO);
    end
    expect_log("after a request without a credit", BL2_UNIT_CIF, BL2_CIF_EVT_NO_CREDIT, 1'b0);
    counts[BL2_UNIT_CIF] = 1;
    expect_unit_counts("after a request without a credit", counts);

    clear_events();
    tickets[0] = core_post(0, CMD_FETCH_RO, line);
    tickets[1] = core_post(0, CMD_FETCH_EX, make_line(1, 24, 2), 1'b0, '0, '0, ILL_TAG);
    core_wait(0, tickets[1], reuse);
    core_wait(0, tickets[0], result);
    expect_equal("status of a fetch with a busy tag", reuse.status, ST_ERROR);
    expect_equal("status of the outstanding fetch", result.status, ST_GRANT_RO);
    expect_equal("busy tag is the outstanding fetch's tag", reuse.tag, result.tag);
    expect_log("after a busy tag", BL2_UNIT_CIF, BL2_CIF_EVT_TAG_BUSY, 1'b0);
    expect_cif_synd("after a busy tag", CMD_FETCH_EX, reuse.tag, 0, 1'b0);
    expect_unit_counts("after a busy tag", counts);
    expect_hold(0, line, HOLD_RO);
    expect_hold(0, make_line(1, 24, 2), HOLD_NONE);
    wait_all_idle();
  endtask
