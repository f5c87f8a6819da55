  // CLASS FAIRNESS
  // DMA fill passes are offered a free cast-out tracker only in cycles that follow a scrub grant
  // and in which a snoop lookup of another set is not held either, so their holds clear only
  // beside a class that the round robin, wrapped by the scrub, puts first. The snoop and the fills
  // keep requesting, each fill to a line of its own. A class that is not held and not granted is
  // passed over, and every fill must be granted by its seventh cycle without holds.
  localparam int FAIR_OFFERS = 7;
  localparam int FAIR_GRANTS = 30;

  function automatic line_t fair_fill_line(int n);
    return make_line(81 + n, 2 + n % 14);
  endfunction

  task automatic class_fairness_case();
    int grants = 0;
    int offers = 0;
    int worst = 0;
    int passed = 0;
    int waited = 0;
    bit scrub_last = 0;
    bit offer;
    bit granted;

    // fill data
    for (int w = 0; w < 16; w++) begin
      tbuf_data[PC_IO][3][w/8][(w%8)*32+:32] = $urandom();
    end
    tbuf_poison[PC_IO][3] = 1'b0;
    tbuf_strb[PC_IO][3][0] = '1;
    tbuf_strb[PC_IO][3][1] = '1;

    @(negedge clk);
    ras_scrub_gap = 16'd1;
    force home_co_free = 1'b0;
    fsnp_pass_valid = 1'b1;
    fsnp_pass_trk = 6'd2;
    fsnp_pass_type = PT_SNOOP;
    fsnp_pass_line = make_line(80, 1);
    fsnp_pass_status = '0;
    io_pass_valid = 1'b1;
    io_pass_trk = 3'd3;
    io_pass_type = PT_FILL;
    io_pass_line = fair_fill_line(0);
    io_pass_xi_vec = '0;
    io_pass_merge = 1'b0;
    io_pass_way = 4'd0;

    // offer pattern
    while (grants < FAIR_GRANTS && offers <= FAIR_OFFERS && waited < 8000) begin
      offer = scrub_last && u_dut.u_arb.eligible[PC_SNOOP];
      if (offer) force home_co_free = 1'b1;
      else force home_co_free = 1'b0;
      #1;
      granted = pipe_io_ready;
      if (u_dut.u_arb.eligible[PC_IO]) begin
        offers++;
        if (!granted) passed++;
      end
      if (u_dut.u_arb.grant_valid) scrub_last = u_dut.u_arb.scrub_taken;
      @(posedge clk);
      #1;
      if (granted) begin
        grants++;
        if (offers > worst) worst = offers;
        offers = 0;
        io_pass_line = fair_fill_line(grants);
      end
      @(negedge clk);
      waited++;
    end
    io_pass_valid = 1'b0;
    fsnp_pass_valid = 1'b0;
    release home_co_free;
    ras_scrub_gap = 16'(SCRUB_GAP);

    checks++;
    if (offers > worst) worst = offers;
    if (worst > FAIR_OFFERS)
      fail($sformatf("class fairness: fill %0d not granted in %0d cycles without holds", grants, worst));
    else if (grants < FAIR_GRANTS)
      fail($sformatf("class fairness: %0d fills granted in %0d cycles", grants, waited));
    repeat (20) @(posedge clk);
    $display("tb_pipe: class fairness case done at cycle %0d, %0d fills, %0d passed over, at most %0d cycles without holds each",
             cycle, grants, passed, worst);
  endtask

  // UNTOUCH AND DEMOTE BESIDE THE CORE'S OWN FILL
  // Core 1's fetch tracker has written the entry of its line and waits for its bank write. A
  // STORE of the line waits for that write, while an UNTOUCH or DEMOTE of core 1 passes at once,
  // meets its own fetch and leaves the line alone.
  localparam int OWN_FILL_LIMIT = 8;

  task automatic store_in_time(int core, int cmd, line_t line, output int grant);
    int waited = 0;
    st_port.get(1);
    @(negedge clk);
    cif_st_valid = 1'b1;
    cif_st_core  = 4'(core);
    cif_st_cmd   = 4'(cmd);
    cif_st_tag   = 6'(32 + core);
    cif_st_line  = line;
    cif_st_half  = 1'b0;
    cif_st_mask  = '1;
    cif_st_data  = {8{32'hc3c3_3c3c}};
    #1;
    while (!pipe_st_pop && waited < OWN_FILL_LIMIT) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (pipe_st_pop) begin
      grant = cycle;
      @(posedge clk);
      #1;
    end else begin
      grant = -1;
    end
    cif_st_valid = 1'b0;
    st_port.put(1);
  endtask

  task automatic own_fetch_fill_case();
    line_t line = make_line(82, 7);
    int cmds[2] = '{CMD_UNTOUCH, CMD_DEMOTE};
    int grant;
    result_t r;

    op_fetch(6, 1, CMD_FETCH_EX, line, 0);
    set_act(6, 1, line, 1);
    lfc_fill_hold[6] = 1'b1;

    foreach (cmds[i]) begin
      store_in_time(1, cmds[i], line, grant);
      checks++;
      if (grant < 0) begin
        fail($sformatf("own fill: command %0d of core 1 not granted in %0d cycles", cmds[i],
                       OWN_FILL_LIMIT));
      end else begin
        wait_result(PC_STORE * 64 + 0, grant, r);
        checks++;
        if (r.code !== RC_DONE) fail($sformatf("own fill: command %0d code %0d", cmds[i], r.code));
        check_entry("own fill", r, line);
        check_one_rsp(1, 33, grant + 8, ST_DONE);
      end
    end

    store_in_time(1, CMD_STORE, line, grant);
    checks++;
    if (grant >= 0) fail($sformatf("own fill: STORE granted at %0d ahead of the bank write", grant));

    lfc_fill_hold[6] = 1'b0;
    set_act(6, 0, 0);
    op_store(1, PT_STORE, line, 1'b0, 32'h0000_ffff, {8{32'h1234_5678}});
    op_store(1, PT_UNTOUCH, line, 1'b0, '0, '0);
    $display("tb_pipe: own fill case done at cycle %0d", cycle);
  endtask

  // FILLS A CYCLE APART
  // A DMA fill and a core entry pass, offered together to two sets of different banks, each over
  // a changed victim. The entry pass reads no tracker buffer, so only the cast-out port keeps
  // them apart, and both victims must leave on it whole.
  task automatic fill_pair_case();
    line_t vic_io = make_line(90, 2);
    line_t vic_entry = make_line(91, 3);
    int io_grant = -1;
    int entry_grant = -1;
    int waited = 0;

    op_fetch(1, 2, CMD_FETCH_EX, vic_io, 0);
    op_store(2, PT_STORE, vic_io, 1'b0, '1, {8{32'h0f0f_1e1e}});
    op_store(2, PT_UNTOUCH, vic_io, 1'b0, '0, '0);
    op_fetch(2, 3, CMD_FETCH_EX, vic_entry, 0);
    op_store(3, PT_STORE, vic_entry, 1'b1, '1, {8{32'h7878_e1e1}});
    op_store(3, PT_UNTOUCH, vic_entry, 1'b0, '0, '0);

    for (int w = 0; w < 16; w++) begin
      tbuf_data[PC_IO][3][w/8][(w%8)*32+:32] = $urandom();
    end
    tbuf_poison[PC_IO][3] = 1'b0;
    tbuf_strb[PC_IO][3][0] = '1;
    tbuf_strb[PC_IO][3][1] = '1;
    repeat (10) @(posedge clk);

    io_port.get(1);
    rep_port.get(1);
    @(negedge clk);
    io_pass_valid = 1'b1;
    io_pass_trk = 3'd3;
    io_pass_type = PT_FILL;
    io_pass_line = make_line(92, 2);
    io_pass_xi_vec = '0;
    io_pass_merge = 1'b0;
    io_pass_way = 4'(lines[vic_io].way);
    lfc_rep_valid = 1'b1;
    lfc_rep_trk = 6'd5;
    lfc_rep_type = PT_FILL;
    lfc_rep_cmd = CMD_FETCH_EX;
    lfc_rep_core = 4'd1;
    lfc_rep_tag = 6'd5;
    lfc_rep_line = make_line(93, 3);
    lfc_rep_way = 4'(lines[vic_entry].way);
    lfc_rep_xi_vec = '0;
    lfc_rep_xi_kind = 1'b0;
    lfc_rep_poison = 1'b0;
    lfc_rep_status = FK_ALONE;
    lfc_rep_entry = 1'b1;
    lfc_rep_vic_rd = 1'b1;
    while ((io_grant < 0 || entry_grant < 0) && waited < 50) begin
      #1;
      if (pipe_io_ready) io_grant = cycle;
      if (pipe_rep_ready) entry_grant = cycle;
      @(posedge clk);
      #1;
      if (io_grant >= 0) io_pass_valid = 1'b0;
      if (entry_grant >= 0) lfc_rep_valid = 1'b0;
      @(negedge clk);
      waited++;
    end
    io_pass_valid = 1'b0;
    lfc_rep_valid = 1'b0;
    lfc_rep_entry = 1'b0;
    io_port.put(1);
    rep_port.put(1);

    checks++;
    if (io_grant < 0 || entry_grant < 0)
      fail($sformatf("fill pair: grants at %0d and %0d", io_grant, entry_grant));
    expect_castout(vic_io, lines[vic_io].data, lines[vic_io].poison);
    expect_castout(vic_entry, lines[vic_entry].data, lines[vic_entry].poison);
    $display("tb_pipe: fill pair case done at cycle %0d, fill granted at %0d, entry pass at %0d", cycle,
             io_grant, entry_grant);
  endtask
