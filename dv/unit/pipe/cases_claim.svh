  // DMA START HOLD
  // A line claimed by a waiting DMA line operation turns away core lookups and new snoops. The
  // owner's stores, the lookup that follows a combined response, DMA passes and the other lines
  // of the set go on.
  task automatic pass_snoop(int trk, line_t line, output int grant);
    @(negedge clk);
    fsnp_pass_valid = 1'b1;
    fsnp_pass_trk = 6'(trk);
    fsnp_pass_type = PT_SNOOP;
    fsnp_pass_line = line;
    fsnp_pass_status = '0;
    #1;
    while (!pipe_snp_ready) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 fsnp_pass_valid = 1'b0;
  endtask

  task automatic expect_code(string what, int key, int grant, logic [3:0] code);
    result_t r;
    wait_result(key, grant, r);
    checks++;
    if (r.code !== code) fail($sformatf("%s: code %0d, expected %0d", what, r.code, code));
  endtask

  task automatic claim_case();
    line_t held = make_line(70, 4);
    line_t other = make_line(71, 4);
    int grant;

    op_fetch(6, 2, CMD_FETCH_EX, held, 0);
    op_fetch(7, 3, CMD_FETCH_RO, other, 0);
    io_claim_valid[3] = 1'b1;
    io_act_line[3*42+:42] = held;

    // held off
    op_fetch_expect(4, 1, CMD_FETCH_RO, held, RC_CONFLICT);
    pass_rep(4, PT_FETCH, CMD_FETCH_RO, 1, held, 0, '0, XI_INV, 1'b0, FK_ALONE, grant);
    expect_code("core lookup of a claimed line after a retry", PC_REPASS * 64 + 4, grant, RC_CONFLICT);
    pass_snoop(3, held, grant);
    expect_code("new snoop of a claimed line", PC_SNOOP * 64 + 3, grant, RC_CONFLICT);

    // let through
    op_store(2, PT_STORE, held, 1'b0, 32'h0000_00ff, {8{32'h5a5a_a5a5}});
    pass_rep(5, PT_FETCH, CMD_FETCH_RO, 1, held, 0, '0, XI_INV, 1'b0, FK_UPGRADE, grant);
    expect_code("lookup after a combine on a claimed line", PC_REPASS * 64 + 5, grant, RC_XI);
    op_io_read(1, held);
    op_fetch(3, 0, CMD_FETCH_RO, other, 0);

    io_claim_valid[3] = 1'b0;
    io_act_line[3*42+:42] = '0;
    op_fetch(4, 1, CMD_FETCH_RO, held, 0);
    $display("tb_pipe: DMA start hold case done at cycle %0d", cycle);
  endtask
