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
