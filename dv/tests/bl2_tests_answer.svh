`ifndef BL2_TB_UP
  // READ THAT WAITS BEHIND A CAST-OUT PAST 65,536 CYCLES
  // Run in the build with two ways. The time-outs keep their order with TO_FRESP at 1,400 and
  // LIMITS at its reset value (REJECT 64). Core 0 changes a line homed on die 1, a miss pushes
  // it out, and core 1 sends FETCH_RO of the line in the cycle the cast-out command leaves on
  // link 0. Software then sets link 0's reset bit with its enable still set, and holds it. The
  // cast-out must be given up at the expiry that reaches LIMITS.REJECT, and only then may the
  // FETCH_RO be answered, POISON because its home is out of reach. Its answer must come within
  // one attempt of the give-up, so the read waits more than 65,536 enabled cycles in all.
  localparam int WAIT_TO_XI = 700;
  localparam int WAIT_TO_SNP = 1000;
  localparam int WAIT_TO_FRESP = 1400;
  localparam int WAIT_TO_PRESP = 300;
  localparam int WAIT_TO_CRESP = 150;
  localparam int WAIT_TO_MEM = 1000;

  // Reset values from the register table of the specification.
  localparam int WAIT_TO_FV = 4096;
  localparam int WAIT_TO_LINK = 256;
  localparam int WAIT_REJECT = 64;
  localparam int WAIT_BACKOFF = 16;

  localparam longint WAIT_PAST = 65536;

  task automatic test_castout_wait_past_bound();
    line_t line = fab_line(0, 47, 0, 1);
    line_t miss;
    longint sent;
    longint given_up = -1;
    longint answered_at;
    longint earliest;
    longint latest;
    longint attempt;
    logic [31:0] count = '0;
    logic [31:0] value;
    int miss_ticket;
    int ticket;
    bit answered = 0;
    bit polling;
    core_op_t op;
    if (WAYS != 2) begin
      tb_fail("test", "castout_wait_past_bound needs the build with two ways");
      return;
    end
    fab_clean_start();
    u_apb.write(BL2_REG_TO_FRESP, 32'(WAIT_TO_FRESP));
    u_apb.write(BL2_REG_TO_SNP, 32'(WAIT_TO_SNP));
    u_apb.write(BL2_REG_TO_XI, 32'(WAIT_TO_XI));
    u_apb.write(BL2_REG_TO_MEM, 32'(WAIT_TO_MEM));
    u_apb.write(BL2_REG_TO_PRESP, 32'(WAIT_TO_PRESP));
    u_apb.write(BL2_REG_TO_CRESP, 32'(WAIT_TO_CRESP));
    prepare_castout(0, 47, line, miss);

    // cast-out sent, then the link held in reset
    miss_ticket = core_post(9, CMD_FETCH_RO, miss);
    sent = cycle;
    while (!(lnk_tx_r1_valid[0] && lnk_tx_r1_hdr[2:0] == bl2_rdie_pkg::T1_CO) && cycle - sent < 2000) @(posedge clk);
    if (cycle - sent >= 2000) begin
      tb_fail("test", "this die sent no cast-out on link 0");
      return;
    end
    sent = cycle;
    bl2_ref_model::mark_poison(line);
    ticket = core_post(1, CMD_FETCH_RO, line);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h107);
    clear_events();

    // Every expiry lies between three quarters of TO_FRESP and TO_FRESP after the one before.
    attempt = WAIT_TO_FV + WAIT_TO_XI + WAIT_TO_PRESP + 4 * WAIT_TO_FRESP + 4 * WAIT_TO_LINK + WAIT_BACKOFF;
    earliest = sent + WAIT_REJECT * (3 * WAIT_TO_FRESP / 4);
    latest = sent + WAIT_REJECT * WAIT_TO_FRESP + attempt;

    // The requester counts one event per expiry, so LIMITS.REJECT events mark the give-up. The
    // polls also keep the watchdog quiet through the wait.
    polling = 1;
    fork
      begin
        while (!answered) begin
          repeat (200) @(posedge clk);
          u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), count);
          if (given_up < 0 && count >= 32'(WAIT_REJECT)) given_up = cycle;
        end
        polling = 0;
      end
    join_none
    while (!ticket_result.exists(ticket) && cycle <= latest) @(posedge clk);
    answered_at = cycle;
    answered = 1;
    wait (!polling);
    if (!ticket_result.exists(ticket)) begin
      tb_fail("test", $sformatf("FETCH_RO behind the cast-out still unanswered %0d cycles after the send", cycle - sent));
      return;
    end
    core_wait(1, ticket, op);
    u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), count);
    $display("tb: cast-out sent at %0d, %0d requester events from %0d, FETCH_RO answered %s at %0d after %0d cycles",
             sent, WAIT_REJECT, given_up, status_name(op.status), answered_at, op.t_done - op.t_sent);
    $display("tb: expected the answer between %0d and %0d", earliest, latest);

    // answer and its time
    expect_equal("status of the FETCH_RO behind the cast-out", op.status, ST_POISON);
    if (answered_at < earliest)
      tb_fail("test", $sformatf("FETCH_RO answered at %0d, before the cast-out can have reached its limit at %0d",
                                answered_at, earliest));
    if (count < 32'(WAIT_REJECT))
      tb_fail("test", $sformatf("FETCH_RO answered after %0d requester events, before the %0d expiries of the give-up",
                                count, WAIT_REJECT));
    if (op.t_done - op.t_sent <= WAIT_PAST)
      tb_fail("test", $sformatf("the FETCH_RO waited only %0d cycles", op.t_done - op.t_sent));

    // give-up state
    u_apb.read(BL2_REG_STATUS, value);
    if (!value[BL2_STATUS_PARTITION_BIT]) tb_fail("test", "STATUS.PARTITION clear after the link reset with its enable set");
    core_wait(9, miss_ticket, op);
    expect_equal("status of the miss that pushed the line out", op.status, ST_GRANT_RO);

    // the slice goes on once software has left the partition state
    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    core_expect(2, CMD_FETCH_RO, fab_line(0, 47, 30, 2), ST_GRANT_RO);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h7);
  endtask

  `BL2_TEST("castout_wait_past_bound", test_castout_wait_past_bound())
`endif
