`ifndef BL2_TB_UP
  // ABORT DURING THE SNOOP'S PASS
  // A line homed here is held by a local core. Die 1 sends FC_READ_EX of it and its own ABORT a
  // chosen number of cycles after the broadcast, having no partial response from this die, then
  // retries until it is served. Both wire directions take 8 cycles and both regions alike, so
  // the ABORT reaches this die that many cycles after the snoop. The sweep meets the snoop in the
  // queue, in every cycle of its pass and after it has a tracker. In every case the ABORT ends
  // that attempt here: one final response, nothing more for that sequence number, and the line
  // stays here unchanged until the retry takes it with IM Hit.
  localparam int ABORT_WIRE_DELAY = 8;
  localparam int ABORT_TO_SNP = 560;
  localparam int ABORT_TO_FRESP = 800;

  // A give-up at TO_SNP, its XIs and its write-back all fall well inside this wait.
  localparam int ABORT_SETTLE = ABORT_TO_SNP + ABORT_TO_FRESP;

  localparam int ABORT_CHANGED = 0;
  localparam int ABORT_CLEAN = 1;

  task automatic abort_pass_start();
    g_die[0].u_wire.set_delay(1'b0, ABORT_WIRE_DELAY);
    g_die[0].u_wire.set_delay(1'b1, ABORT_WIRE_DELAY);
    fabric_start(3'b001);
    u_apb.write(BL2_REG_TO_XI, 32'd392);
    u_apb.write(BL2_REG_TO_PRESP, 32'd392);
    u_apb.write(BL2_REG_TO_CRESP, 32'd140);
    u_apb.write(BL2_REG_TO_MEM, 32'd560);
    u_apb.write(BL2_REG_TO_SNP, 32'(ABORT_TO_SNP));
    u_apb.write(BL2_REG_TO_FRESP, 32'(ABORT_TO_FRESP));
    expect_reg("LIMITS.QUERY", BL2_REG_LIMITS, 32'd4 << BL2_LIMITS_QUERY_LSB, 32'hff << BL2_LIMITS_QUERY_LSB);
    g_die[0].u_bfm.to_fresp = ABORT_TO_FRESP;
    g_die[0].u_bfm.to_presp = 392;
    g_die[0].u_bfm.keep_record = 1;
  endtask

  function automatic string abort_kind_name(int kind);
    case (kind)
      bl2_rdie_pkg::T2_PRESP: return "partial response";
      bl2_rdie_pkg::T2_CRESP: return "combined response";
      bl2_rdie_pkg::T2_FRESP: return "final response";
      bl2_rdie_pkg::T2_DTAG: return "data tag";
      bl2_rdie_pkg::T2_QUERY: return "query";
      default: return $sformatf("type %0d", kind);
    endcase
  endfunction

  // What this die sent for the aborted attempt, as die 1 took it off the wire: exactly one final
  // response, and no partial response, data tag, data message or query after it.
  function automatic void abort_check_wire(string what, int rtag, int seq, output longint fresp_at);
    int finals = 0;
    int after = 0;
    fresp_at = -1;
    foreach (g_die[0].u_bfm.seen_record[i]) begin
      automatic bl2_rdie_pkg::seen_t entry = g_die[0].u_bfm.seen_record[i];
      string name;
      if (entry.rtag != rtag || entry.seq != seq) continue;
      name = entry.region == 0 ? "data message" : abort_kind_name(entry.kind);
      $display("tb: %s: die 1 took a %s for the aborted attempt at cycle %0d (code %0d, flags %b, poison %0d)",
               what, name, entry.at, entry.code, 4'(entry.flags), entry.poison);
      if (entry.region == 1 && entry.kind == bl2_rdie_pkg::T2_FRESP) begin
        finals++;
        if (finals == 1) fresp_at = entry.at;
      end else if (finals > 0) begin
        after++;
        tb_fail("test", $sformatf("%s: this die sent a %s for the aborted attempt (rtag %0h seq %0d) at cycle %0d, after its final response at %0d",
                                  what, name, rtag, seq, entry.at, fresp_at));
      end
    end
    expect_equal($sformatf("%s: final responses for the aborted attempt", what), finals, 1);
  endfunction

  // One case: the line is held by core owner, changed or clean, and die 1's ABORT comes delay
  // cycles after its broadcast.
  task automatic abort_pass_case(int kind, int owner, int slice, int set, int delay);
    string what = $sformatf("%s line, core %0d, slice %0d, ABORT %0d cycles after the broadcast",
                            kind == ABORT_CLEAN ? "clean" : "changed", owner, slice, delay);
    line_t line = fab_line(slice, set, 0, 0);
    ldata_t expected;
    int result;
    int rtag;
    int seq;
    longint started;
    longint fresp_at;
    logic [31:0] status;
    logic [31:0] events;
    logic [31:0] snooper_events;

    // the line held here by the owner
    if (kind == ABORT_CLEAN) core_expect(owner, CMD_FETCH_RO, line, ST_GRANT_RO);
    else begin
      core_expect(owner, CMD_FETCH_EX, line, ST_GRANT_EX);
      core_expect(owner, CMD_STORE, line, ST_DONE, 1'b0, 32'h0f0f_00ff, {8{$urandom}});
    end
    expected = bl2_ref_model::value_of(line);
    repeat (20) @(posedge clk);
    clear_events();
    g_die[0].u_bfm.seen_record.delete();

    // die 1's exclusive read, aborted once, then retried until served
    g_die[0].u_bfm.abort_after = delay;
    started = cycle;
    die_request(1, bl2_rdie_pkg::FC_READ_EX, line, result);
    rtag = g_die[0].u_bfm.aborted_rtag;
    seq = g_die[0].u_bfm.aborted_seq;
    $display("tb: %s: die 1 served after %0d cycles with %s", what, cycle - started, bl2_rdie_pkg::resp_name(result));
    if (result != bl2_rdie_pkg::R_IM_HIT && result != bl2_rdie_pkg::R_IM_HIT_XI)
      tb_fail("test", $sformatf("%s: die 1's retry combined %s, expected IM Hit from this die", what,
                                bl2_rdie_pkg::resp_name(result)));
    expect_equal($sformatf("%s: poison on the data tag of die 1's fill", what),
                 g_die[0].u_bfm.fill_poisoned.exists(line) && g_die[0].u_bfm.fill_poisoned[line], 0);
    expect_equal($sformatf("%s: die 1's fill equals the line's newest value", what),
                 bl2_rdie_pkg::dies[1].data.exists(line) && bl2_rdie_pkg::dies[1].data[line] == expected, 1);
    expect_die_state(1, line, kind == ABORT_CLEAN ? bl2_rdie_pkg::S_IM_CX : bl2_rdie_pkg::S_IM_CX_CH);
    expect_hold(owner, line, HOLD_NONE);

    // nothing given up
    repeat (ABORT_SETTLE) @(posedge clk);
    abort_check_wire(what, rtag, seq, fresp_at);
    u_apb.read(BL2_REG_ERR_CNT, events);
    u_apb.read(unit_cnt_addr(BL2_UNIT_FSNP), snooper_events);
    u_apb.read(BL2_REG_LOG_STATUS, status);
    $display("tb: %s: ERR_CNT %0d, snooper events %0d, LOG_STATUS 0x%08h", what, events, snooper_events, status);
    if (events > 1)
      tb_fail("test", $sformatf("%s: %0d events logged, at most the ABORT answered for a snoop not tracked was expected",
                                what, events));
    expect_equal($sformatf("%s: events outside the snooper", what), events - snooper_events, 0);
    if (status[BL2_LOG_VALID_BIT] && (status[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_FSNP ||
                                      status[BL2_LOG_CODE_LSB +: 8] != BL2_FSNP_EVT_CRESP_STRAY))
      tb_fail("test", $sformatf("%s: log holds unit %0d code %0d, expected none or the stray combined response",
                                what, status[BL2_LOG_UNIT_LSB +: 4], status[BL2_LOG_CODE_LSB +: 8]));
    expect_equal($sformatf("%s: memory copy poisoned", what), u_mem.poisoned.exists(line) && u_mem.poisoned[line], 0);

    // and back to the owner, from die 1
    core_expect(owner, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
  endtask

  // Delays from +abort_first to +abort_last, one line and set each.
  task automatic abort_pass_sweep(int kind, int owner, int slice);
    int first = 0;
    int last = 12;
    void'($value$plusargs("abort_first=%d", first));
    void'($value$plusargs("abort_last=%d", last));
    if (first < 0 || last < first || last - first > 47)
      tb_fail("test", $sformatf("ABORT delays %0d to %0d, at most 48 cases from 0 up", first, last));
    abort_pass_start();
    for (int delay = first; delay <= last && delay - first < 48; delay++)
      abort_pass_case(kind, owner, slice, 8 + delay - first, delay);
    fabric_report();
  endtask

  `BL2_TEST("abort_in_pass", abort_pass_sweep(ABORT_CHANGED, 0, 1))
  `BL2_TEST("abort_in_pass_clean", abort_pass_sweep(ABORT_CLEAN, 0, 1))
  `BL2_TEST("abort_in_pass_other_slice", abort_pass_sweep(ABORT_CHANGED, 9, 2))
`endif
