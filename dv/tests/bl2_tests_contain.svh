  // REQUESTER AND SNOOPER EVENT CODES
  // Taken from the error code table of the interface specification rather than from the
  // register headers, so that a slip in the headers does not pass unseen.
  localparam int FREQ_PRESP_TIMEOUT = 1;
  localparam int FREQ_INCONSISTENT  = 2;
  localparam int FREQ_FRESP_TIMEOUT = 3;
  localparam int FREQ_DATA_TIMEOUT  = 4;
  localparam int FREQ_STRAY         = 5;
  localparam int FREQ_REJECT_LIMIT  = 6;
  localparam int FREQ_CO_REMOVED    = 12;
  localparam int FSNP_RELEASED      = 1;
  localparam int FSNP_POISONED      = 2;
  localparam int FSNP_UNTRACKED     = 3;
  localparam int LINK_BAD_MESSAGE   = 2;
  localparam int LINK_GAP           = 3;

  localparam int TO_FRESP_RESET = 4096;
  localparam int TO_FRESP_TEST  = 1536;
  localparam int TO_SNP_RESET   = 1024;
  localparam int QUERY_RESET    = 4;

`define BL2_DIE_GET(D, EXPR, RESULT) \
  case (D) \
    1: RESULT = g_die[0].u_bfm.EXPR; \
    2: RESULT = g_die[1].u_bfm.EXPR; \
    3: RESULT = g_die[2].u_bfm.EXPR; \
    default: tb_fail("tb", $sformatf("no remote die %0d", D)); \
  endcase

  // CONTAINMENT HELPERS
  // Requester and snooper events carry the link in syndrome [1:0] and the remote die in [3:2].
  // Requester events carry a sequence number in [15:8]. Snooper events list no more bits, so
  // they carry 0 there.
  function automatic logic [31:0] fab_synd(int d, int seq = 0);
    return 32'((seq & 255) << 8 | (d << 2) | (d - 1));
  endfunction

  // Sequence numbers of the broadcasts of a line as a remote die received them, counted from 0
  // in arrival order, or from the newest with a negative index.
  function automatic int die_seq(int d, line_t line, int index);
    int value = -1;
    `BL2_DIE_GET(d, snoop_seq(line, index), value)
    if (value < 0) tb_fail("test", $sformatf("die %0d received no broadcast %0d of %s", d, index, bl2_ref_model::lname(line)));
    return value;
  endfunction

  function automatic int die_seq_count(int d, line_t line);
    int value = 0;
    `BL2_DIE_GET(d, snoop_count(line), value)
    return value;
  endfunction

  task automatic fab_clean_start();
    fabric_start(3'b111);
    clear_events();
  endtask

  // A shorter TO_FRESP for the tests that wait for it, with TO_MEM below three quarters of it
  // as the time-out order requires.
  task automatic fab_short_fresp();
    u_apb.write(BL2_REG_TO_MEM, 32'd1024);
    u_apb.write(BL2_REG_TO_FRESP, 32'(TO_FRESP_TEST));
  endtask

  // The first logged event: unit and code, the line, and the die and sequence number named in
  // the syndrome. A die of 0 leaves the syndrome to the caller, and no_addr the address, for a
  // response whose line the design cannot know.
  task automatic expect_fab_event(string when, int unit, int code, int d, line_t line, int seq, bit overflow = 0,
                                  bit no_addr = 0);
    expect_log(when, unit, code, overflow);
    if (!no_addr) expect_log_addr(when, {line, 6'b0});
    if (d > 0) expect_reg($sformatf("LOG_SYND %s", when), BL2_REG_LOG_SYND, fab_synd(d, seq), 32'h0000_ffff);
  endtask

  // The syndrome names one of two dies, when the design may blame either.
  task automatic expect_synd_either(string when, int first, int second, int seq);
    logic [31:0] value;
    u_apb.read(BL2_REG_LOG_SYND, value);
    if (value[15:0] != fab_synd(first, seq) && value[15:0] != fab_synd(second, seq))
      tb_fail("test", $sformatf("LOG_SYND %s is 0x%0h, expected 0x%0h or 0x%0h", when, value, fab_synd(first, seq),
                                fab_synd(second, seq)));
  endtask

  task automatic expect_unit_count(string when, int unit, int count);
    expect_reg($sformatf("UNIT_CNT[%0d] %s", unit, when), unit_cnt_addr(unit), 32'(count));
    expect_reg($sformatf("ERR_CNT %s", when), BL2_REG_ERR_CNT, 32'(count));
  endtask

  task automatic expect_no_events(string when);
    expect_reg($sformatf("ERR_CNT %s", when), BL2_REG_ERR_CNT, 32'h0);
  endtask

  // Polls a unit counter until it reaches count or limit cycles pass.
  task automatic wait_unit_count(int unit, int count, int limit);
    logic [31:0] value = '0;
    longint started = cycle;
    while (value < 32'(count) && cycle - started < limit) begin
      repeat (32) @(posedge clk);
      u_apb.read(unit_cnt_addr(unit), value);
    end
  endtask

  task automatic die_castout(int d, line_t line, output int answer);
    case (d)
      1: g_die[0].u_bfm.castout(line, answer);
      2: g_die[1].u_bfm.castout(line, answer);
      3: g_die[2].u_bfm.castout(line, answer);
      default: tb_fail("tb", $sformatf("no remote die %0d", d));
    endcase
  endtask

  function automatic int unsigned die_peer_code(int d, int code);
    int unsigned value = 0;
    `BL2_DIE_GET(d, n_peer_codes[code], value)
    return value;
  endfunction

  function automatic void die_misbehave(int d, bl2_rdie_pkg::misbehave_t how);
    `BL2_DIE(d, misbehave_next(how))
  endfunction

  function automatic void die_force(int d, line_t line, int code);
    `BL2_DIE(d, force_answer(line, code))
  endfunction

  function automatic bl2_rdie_pkg::misbehave_t answer_with(int code);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    how.code = code;
    return how;
  endfunction

  // MISSING PARTIAL RESPONSE
  // Die 1 never answers the first broadcast. The requester times out, aborts, logs and
  // reissues with the next sequence number, which every die answers.
  task automatic test_fab_presp_missing();
    line_t line = fab_line(0, 50, 0, 0);
    int unsigned counts[4];
    int first;
    fab_clean_start();
    die_misbehave(1, answer_with(bl2_rdie_pkg::R_NONE));
    save_snoops(counts);
    first = die_seq_count(2, line);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("snoops at die 1, first attempt and reissue", die_snoops(1) - counts[1], 2);
    expect_equal("snoops at die 2, first attempt and reissue", die_snoops(2) - counts[2], 2);
    expect_fab_event("after a missing partial response", BL2_UNIT_FREQ, FREQ_PRESP_TIMEOUT, 1, line,
                     die_seq(2, line, first));
    expect_unit_count("after a missing partial response", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask

  // INCONSISTENT PARTIAL RESPONSE SETS
  // Each set combines as ABORT, is logged and reissued, and the reissue completes.
  task automatic inconsistent_round(string what, int c, logic [3:0] cmd, line_t line, logic [2:0] expected,
                                    int blamed, int other_blamed = 0);
    int unsigned counts[4];
    int first = die_seq_count(1, line);
    int seq;
    save_snoops(counts);
    core_expect(c, cmd, line, expected);
    expect_equal($sformatf("%s: snoops at die 1", what), die_snoops(1) - counts[1], 2);
    seq = die_seq(1, line, first);
    expect_fab_event(what, BL2_UNIT_FREQ, FREQ_INCONSISTENT, other_blamed == 0 ? blamed : 0, line, seq);
    if (other_blamed != 0) expect_synd_either(what, blamed, other_blamed, seq);
    expect_unit_count(what, BL2_UNIT_FREQ, 1);
  endtask

  task automatic test_fab_presp_inconsistent();
    line_t line;
    bl2_rdie_pkg::misbehave_t how;
    fabric_start(3'b111);

    // two IM Hits: die 1 holds the line changed, die 2 claims it as well
    line = fab_line(1, 51, 0, 3);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    die_misbehave(2, answer_with(bl2_rdie_pkg::R_IM_HIT));
    inconsistent_round("two IM Hits", 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1, 2);

    // IM Hit beside this die's own Local IM Hit on an upgrade
    line = fab_line(2, 51, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_MC_RO);
    clear_events();
    die_misbehave(2, answer_with(bl2_rdie_pkg::R_IM_HIT));
    inconsistent_round("IM Hit beside Local IM Hit", 2, CMD_FETCH_EX, line, ST_GRANT_EX, 2);

    // MM Reject from die 1, which is not the home
    line = fab_line(3, 51, 0, 3);
    clear_events();
    die_misbehave(1, answer_with(bl2_rdie_pkg::R_MM_REJECT));
    inconsistent_round("MM Reject from a die that is not the home", 3, CMD_FETCH_RO, line, ST_GRANT_RO, 1);

    // Two answers from die 1, both in before the others answer.
    line = fab_line(0, 52, 0, 0);
    clear_events();
    how = bl2_rdie_pkg::misbehave_none();
    how.duplicate = 1;
    how.dup_delay = 4;
    die_misbehave(1, how);
    how = bl2_rdie_pkg::misbehave_none();
    how.delay = 60;
    die_misbehave(2, how);
    die_misbehave(3, how);
    inconsistent_round("two answers from one die", 4, CMD_FETCH_RO, line, ST_GRANT_RO, 1);

    // Local IM Hit, which only the requester's own entry may carry, from die 3
    line = fab_line(1, 52, 0, 0);
    clear_events();
    die_misbehave(3, answer_with(bl2_rdie_pkg::R_LOCAL_IM));
    inconsistent_round("Local IM Hit from another die", 5, CMD_FETCH_RO, line, ST_GRANT_RO, 3);
    fabric_report();
  endtask

  // MISSING FINAL RESPONSE
  // Die 1 sources the line and never sends its final response, nor answers the resent
  // combined responses. The requester resends twice, then completes and logs.
  task automatic test_fab_fresp_missing();
    line_t line = fab_line(0, 53, 0, 2);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    int unsigned muted_before;
    int unsigned muted_after;
    fabric_start(3'b111);
    fab_short_fresp();
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    how.mute = 1;
    die_misbehave(1, how);
    `BL2_DIE_GET(1, n_muted_cresps, muted_before)
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_unit_count(BL2_UNIT_FREQ, 1, 4 * TO_FRESP_TEST + 1000);
    repeat (CRESP_FLIGHT) @(posedge clk);
    expect_fab_event("after a missing final response", BL2_UNIT_FREQ, FREQ_FRESP_TIMEOUT, 1, line, die_seq(1, line, -1));
    expect_unit_count("after a missing final response", BL2_UNIT_FREQ, 1);
    `BL2_DIE_GET(1, n_muted_cresps, muted_after)
    expect_equal("combined responses resent to die 1", muted_after - muted_before, 2);
    fabric_report();
  endtask

  // MISSING DATA AFTER THE COMBINE
  // An IM die sends no data, so the fill is answered POISON and nothing is installed. The
  // home sends no memory data, so the requester reissues.
  task automatic test_fab_data_missing();
    line_t line;
    int unsigned counts[4];
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    how.no_data = 1;
    fabric_start(3'b111);
    fab_short_fresp();

    line = fab_line(2, 53, 0, 2);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    die_misbehave(1, how);
    bl2_ref_model::mark_poison(line);
    core_expect(2, CMD_FETCH_RO, line, ST_POISON);
    expect_hold(2, line, HOLD_NONE);
    expect_fab_event("after missing IM data", BL2_UNIT_FREQ, FREQ_DATA_TIMEOUT, 1, line, die_seq(1, line, -1));
    expect_unit_count("after missing IM data", BL2_UNIT_FREQ, 1);

    line = fab_line(1, 53, 0, 1);
    clear_events();
    die_misbehave(1, how);
    save_snoops(counts);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("snoops at the home, first attempt and reissue", die_snoops(1) - counts[1], 2);
    expect_fab_event("after missing memory data", BL2_UNIT_FREQ, FREQ_DATA_TIMEOUT, 1, line, die_seq(1, line, -2));
    expect_unit_count("after missing memory data", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask

  // LATE, DUPLICATE AND STRAY RESPONSES
  // Each is discarded by tag, sequence number and line, or answered with the final response
  // again, and logged. None changes the outcome of the request it resembles.
  task automatic test_fab_stray_responses();
    line_t line;
    int result;
    int unsigned finals_before;
    int unsigned finals_after;
    bl2_rdie_pkg::misbehave_t how;
    fabric_start(3'b111);

    // partial response after TO_PRESP: abort and reissue, then the late copy is stray
    line = fab_line(0, 54, 0, 0);
    clear_events();
    how = bl2_rdie_pkg::misbehave_none();
    how.delay = 800;
    die_misbehave(1, how);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    repeat (1000) @(posedge clk);
    expect_fab_event("after a late partial response", BL2_UNIT_FREQ, FREQ_PRESP_TIMEOUT, 1, line, die_seq(1, line, 0),
                     1'b1);
    expect_unit_count("after a late partial response", BL2_UNIT_FREQ, 2);

    // partial response repeated after the request completed
    line = fab_line(1, 54, 0, 0);
    clear_events();
    how = bl2_rdie_pkg::misbehave_none();
    how.duplicate = 1;
    how.dup_delay = 400;
    die_misbehave(1, how);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    repeat (600) @(posedge clk);
    expect_fab_event("after a duplicate partial response", BL2_UNIT_FREQ, FREQ_STRAY, 1, line, die_seq(1, line, -1),
                     1'b0, 1'b1);
    expect_unit_count("after a duplicate partial response", BL2_UNIT_FREQ, 1);

    // partial response for a tracker that does not exist (tracker 60)
    line = fab_line(2, 54, 0, 0);
    clear_events();
    `BL2_DIE(1, send_raw(bl2_rdie_pkg::T2_PRESP, 60, 7, line, bl2_rdie_pkg::R_MISS, bl2_rdie_pkg::FL_FINAL))
    repeat (200) @(posedge clk);
    expect_fab_event("after a stray partial response", BL2_UNIT_FREQ, FREQ_STRAY, 1, line, 7, 1'b0, 1'b1);
    expect_unit_count("after a stray partial response", BL2_UNIT_FREQ, 1);

    // combined response for a snoop this die never saw: final response again
    clear_events();
    `BL2_DIE_GET(1, n_late_finals, finals_before)
    `BL2_DIE(1, send_raw(bl2_rdie_pkg::T2_CRESP, (1 << 8) | 40, 9, line, bl2_rdie_pkg::R_MISS))
    repeat (200) @(posedge clk);
    `BL2_DIE_GET(1, n_late_finals, finals_after)
    expect_equal("final responses to a stray combined response", finals_after - finals_before, 1);
    expect_fab_event("after a stray combined response", BL2_UNIT_FSNP, FSNP_UNTRACKED, 1, line, 0, 1'b0, 1'b1);
    expect_unit_count("after a stray combined response", BL2_UNIT_FSNP, 1);

    // combined response sent twice by die 1
    line = fab_line(3, 54, 0, 0);
    clear_events();
    `BL2_DIE_GET(1, n_late_finals, finals_before)
    `BL2_DIE(1, cresp_copy_delay = 300)
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    `BL2_DIE(1, cresp_copy_delay = 0)
    expect_equal("combined response of an untouched line homed here", result, bl2_rdie_pkg::R_MISS);
    repeat (500) @(posedge clk);
    `BL2_DIE_GET(1, n_late_finals, finals_after)
    expect_equal("final responses to the second copy", finals_after - finals_before, 1);
    expect_fab_event("after a duplicate combined response", BL2_UNIT_FSNP, FSNP_UNTRACKED, 1, line, 0, 1'b0, 1'b1);
    expect_unit_count("after a duplicate combined response", BL2_UNIT_FSNP, 1);

    // final response sent twice, the copy after the request completed
    line = fab_line(0, 55, 0, 2);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    how = bl2_rdie_pkg::misbehave_none();
    how.fresp_copy = 300;
    die_misbehave(1, how);
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    repeat (500) @(posedge clk);
    expect_fab_event("after a duplicate final response", BL2_UNIT_FREQ, FREQ_STRAY, 1, line, die_seq(1, line, -1),
                     1'b0, 1'b1);
    expect_unit_count("after a duplicate final response", BL2_UNIT_FREQ, 1);

    // final response for a tracker that does not exist (tracker 61)
    clear_events();
    `BL2_DIE(2, send_raw(bl2_rdie_pkg::T2_FRESP, 61, 3, line, bl2_rdie_pkg::FR_DONE))
    repeat (200) @(posedge clk);
    expect_fab_event("after a stray final response", BL2_UNIT_FREQ, FREQ_STRAY, 2, line, 3, 1'b0, 1'b1);
    expect_unit_count("after a stray final response", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask

  // MISSING COMBINED RESPONSE AT THIS DIE'S SNOOPER
  // Die 1 never sends its combined response. This die queries, then gives up: after IM data
  // it invalidates its copy and writes the changed line to memory poisoned, and after a Miss
  // as home it releases with the line unchanged.
  task automatic test_fab_cresp_missing();
    line_t line;
    int result;
    int unsigned queries_before;
    int unsigned queries_after;
    longint started;
    fabric_start(3'b111);

    line = fab_line(0, 56, 0, 0);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b0, 32'h00ff_ff00, {8{$urandom}});
    clear_events();
    `BL2_DIE_GET(1, n_queries, queries_before)
    `BL2_DIE(1, cresp_hold = -1)
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    `BL2_DIE(1, cresp_hold = 0)
    expect_equal("partial response of this die for a changed line", result, bl2_rdie_pkg::R_IM_HIT_XI);
    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET + 1000);
    `BL2_DIE_GET(1, n_queries, queries_after)
    if (queries_after - queries_before < 1 || queries_after - queries_before > QUERY_RESET)
      tb_fail("test", $sformatf("die 1 got %0d queries, expected 1 to %0d", queries_after - queries_before, QUERY_RESET));
    expect_fab_event("after a missing combined response and IM data", BL2_UNIT_FSNP, FSNP_POISONED, 1, line, 0);
    expect_unit_count("after a missing combined response and IM data", BL2_UNIT_FSNP, 1);
    started = cycle;
    while (!(u_mem.poisoned.exists(line) && u_mem.poisoned[line]) && cycle - started < 2000) @(posedge clk);
    expect_equal("memory copy marked poisoned", u_mem.poisoned.exists(line) && u_mem.poisoned[line], 1);
    expect_hold(3, line, HOLD_NONE);
    bl2_ref_model::mark_poison(line);
    core_expect(5, CMD_FETCH_RO, line, ST_POISON);

    line = fab_line(1, 56, 0, 0);
    clear_events();
    `BL2_DIE(1, cresp_hold = -1)
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    `BL2_DIE(1, cresp_hold = 0)
    expect_equal("partial response of the home for an untouched line", result, bl2_rdie_pkg::R_MISS);
    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET + 1000);
    expect_fab_event("after a missing combined response and a Miss", BL2_UNIT_FSNP, FSNP_RELEASED, 1, line, 0);
    expect_unit_count("after a missing combined response and a Miss", BL2_UNIT_FSNP, 1);
    core_expect(6, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // GIVE-UP AFTER IM DATA OF A LINE HOMED ON ANOTHER DIE
  // This die holds a changed line homed on die 2. Die 1 reads it and never sends its combined
  // response, so this die gives up after its IM data. Die 1 installed nothing, so die 2's memory
  // must not keep the older value unpoisoned: this die sends die 2 a cast-out marked as a
  // write-back with a poisoned data tag, die 2 writes it to memory, and a later read here is
  // answered POISON from that memory.
  task automatic test_fab_giveup_remote_home();
    line_t line;
    int result;
    int unsigned writebacks_before;
    int unsigned clean_before;
    int unsigned writebacks = 0;
    int unsigned clean = 0;
    longint started;
    fabric_start(3'b111);

    line = fab_line(1, 57, 0, 2);
    core_expect(3, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(3, CMD_STORE, line, ST_DONE, 1'b0, 32'h0ff0_0ff0, {8{$urandom}});
    clear_events();
    writebacks_before = g_die[1].u_bfm.n_writebacks_in;
    clean_before = g_die[1].u_bfm.n_writebacks_clean;
    `BL2_DIE(1, cresp_hold = -1)
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    `BL2_DIE(1, cresp_hold = 0)
    expect_equal("partial response of this die for a changed remote line", result, bl2_rdie_pkg::R_IM_HIT_XI);
    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET + 1000);
    expect_fab_event("after a missing combined response and IM data of a remote line", BL2_UNIT_FSNP, FSNP_POISONED, 1,
                     line, 0);
    expect_unit_count("after a missing combined response and IM data of a remote line", BL2_UNIT_FSNP, 1);
    expect_hold(3, line, HOLD_NONE);

    started = cycle;
    while (writebacks == 0 && cycle - started < 2000) begin
      @(posedge clk);
      writebacks = g_die[1].u_bfm.n_writebacks_in - writebacks_before;
    end
    clean = g_die[1].u_bfm.n_writebacks_clean - clean_before;
    expect_equal("write-back cast-outs received by the home, die 2", writebacks, 1);
    expect_equal("write-backs whose data tag lacked poison", clean, 0);
    expect_equal("die 2 memory copy marked poisoned", bl2_rdie_pkg::dies[2].memory_poisoned(line), 1);
    expect_equal("write-backs received by die 1, which is not the home", g_die[0].u_bfm.n_writebacks_in, 0);
    expect_equal("write-backs received by die 3, which is not the home", g_die[2].u_bfm.n_writebacks_in, 0);

    bl2_ref_model::mark_poison(line);
    core_expect(5, CMD_FETCH_RO, line, ST_POISON);
    fabric_report();
  endtask

  // GIVE-UP AFTER IM DATA OF A CLEAN LINE
  // This die holds a line homed on die 2 IM_RO, equal to die 2's memory, with a core copy. Die 1
  // reads it and never sends its combined response, so this die gives up after its IM data,
  // invalidates its core and its copy, and logs the give-up. Memory already holds the line, so
  // no write-back goes to die 2, and a later read here gets die 2's memory data unpoisoned.
  task automatic test_fab_giveup_clean_line();
    line_t line;
    int result;
    int unsigned writebacks_before;
    fabric_start(3'b111);

    line = fab_line(2, 57, 0, 2);
    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);
    clear_events();
    writebacks_before = g_die[1].u_bfm.n_writebacks_in;
    `BL2_DIE(1, cresp_hold = -1)
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    `BL2_DIE(1, cresp_hold = 0)
    expect_equal("partial response of this die for a clean remote line", result, bl2_rdie_pkg::R_IM_HIT);
    wait_unit_count(BL2_UNIT_FSNP, 1, 2 * TO_SNP_RESET + 1000);
    expect_fab_event("after a missing combined response and IM data of a clean line", BL2_UNIT_FSNP, FSNP_POISONED, 1,
                     line, 0);
    expect_unit_count("after a missing combined response and IM data of a clean line", BL2_UNIT_FSNP, 1);
    expect_hold(3, line, HOLD_NONE);

    repeat (2000) @(posedge clk);
    expect_equal("write-back cast-outs received by the home, die 2", g_die[1].u_bfm.n_writebacks_in - writebacks_before, 0);
    expect_equal("die 2 memory copy marked poisoned", bl2_rdie_pkg::dies[2].memory_poisoned(line), 0);
    core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // BAD DATA BEAT
  // A data message whose beat 1 carries a double-bit error is discarded by the link and
  // resent, once from the BFM and once from the wire's injector.
  task automatic bad_beat_round(string what, line_t line, bit by_wire);
    logic [31:0] value;
    int unsigned resends_before;
    int unsigned resends_after;
    int mseq = -1;
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    `BL2_DIE_GET(1, n_resends, resends_before)
    if (by_wire) g_die[0].u_wire.inject_double(1'b1, 1, int'(bl2_rdie_pkg::T1_DATA));
    else begin
      how.bad_ecc = 1;
      die_misbehave(1, how);
    end
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    repeat (100) @(posedge clk);
    `BL2_DIE_GET(1, n_resends, resends_after)
    if (resends_after == resends_before) tb_fail("test", $sformatf("%s: die 1 resent nothing", what));
    u_apb.read(BL2_REG_LOG_STATUS, value);
    if (!value[BL2_LOG_VALID_BIT] || value[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_LINK ||
        value[BL2_LOG_CODE_LSB +: 8] != 8'(LINK_BAD_MESSAGE))
      tb_fail("test", $sformatf("%s: LOG_STATUS 0x%08h, expected the link's bad-message event first", what, value));
    // The link names the discarded message's number in [15:8].
    if (by_wire) mseq = g_die[0].u_wire.double_mseq[1][0];
    else `BL2_DIE_GET(1, bad_beat_mseq, mseq)
    if (mseq < 0) tb_fail("test", $sformatf("%s: no message was sent with a bad beat", what));
    expect_reg($sformatf("LOG_SYND %s", what), BL2_REG_LOG_SYND, 32'(mseq & 255) << 8 | 32'h04, 32'hff1f);
    u_apb.read(unit_cnt_addr(BL2_UNIT_LINK), value);
    // The discarded message can also be logged as a gap when the next one arrives.
    if (value < 1 || value > 2) tb_fail("test", $sformatf("%s: UNIT_CNT[link] is %0d, expected 1 or 2", what, value));
    expect_reg($sformatf("ERR_CNT %s", what), BL2_REG_ERR_CNT, value);
  endtask

  task automatic test_fab_bad_beat();
    fabric_start(3'b111);
    bad_beat_round("bad beat from the BFM", fab_line(2, 56, 0, 2), 1'b0);
    bad_beat_round("bad beat from the wire", fab_line(3, 56, 0, 2), 1'b1);
    fabric_report();
  endtask

  // LOST DATA BEAT
  // Exactly one beat of a data message from die 1 is lost on the wire, beat 1 in the first round
  // and beat 0 in the second, while the data message of a second fetch follows on the same link.
  // The link must discard what arrived and have the message resent whole, so that each data
  // message pairs with its own data tag and each core gets its own line.
  task automatic drop_beat_round(string what, int beat, line_t first, line_t second);
    logic [31:0] value;
    int unsigned resends_before;
    int unsigned resends_after;
    int unsigned lost_before;
    logic [2:0] status[2];
    ldata_t data[2];
    line_t lines[2];
    lines[0] = first;
    lines[1] = second;
    die_owns(1, first, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    die_owns(1, second, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    `BL2_DIE_GET(1, n_resends, resends_before)
    lost_before = g_die[0].u_wire.n_beat_drops[1];
    g_die[0].u_wire.inject_beat_drop(1'b1, beat);
    fork
      core_op(4, CMD_FETCH_RO, first, status[0], data[0]);
      core_op(5, CMD_FETCH_RO, second, status[1], data[1]);
    join
    repeat (100) @(posedge clk);

    for (int i = 0; i < 2; i++) begin
      expect_equal($sformatf("%s: status of fetch %0d", what, i), status[i], ST_GRANT_RO);
      if (data[i] !== bl2_ref_model::value_of(lines[i]))
        tb_fail("test", $sformatf("%s: fetch %0d of %s returned other data than the line's", what, i,
                                  bl2_ref_model::lname(lines[i])));
    end
    expect_equal($sformatf("%s: data beats lost on the wire", what), g_die[0].u_wire.n_beat_drops[1] - lost_before, 1);
    `BL2_DIE_GET(1, n_resends, resends_after)
    if (resends_after == resends_before) tb_fail("test", $sformatf("%s: die 1 resent nothing", what));
    u_apb.read(BL2_REG_LOG_STATUS, value);
    if (!value[BL2_LOG_VALID_BIT] || value[BL2_LOG_UNIT_LSB +: 4] != BL2_UNIT_LINK ||
        (value[BL2_LOG_CODE_LSB +: 8] != 8'(LINK_BAD_MESSAGE) && value[BL2_LOG_CODE_LSB +: 8] != 8'(LINK_GAP)))
      tb_fail("test", $sformatf("%s: LOG_STATUS 0x%08h, expected a bad message or a gap from the link first", what, value));
  endtask

  task automatic test_fab_drop_beat();
    fabric_start(3'b111);
    drop_beat_round("beat 1 lost", 1, fab_line(2, 58, 0, 2), fab_line(3, 58, 0, 2));
    drop_beat_round("beat 0 lost", 0, fab_line(2, 59, 0, 2), fab_line(3, 59, 0, 2));
    fabric_report();
  endtask

  // REJECT LIMIT
  // A DMA read rejected on every attempt, by an IM Reject and by the home's MM Reject, ends
  // with SLVERR and RUSER once LIMITS.REJECT is passed. The requester logs the line first
  // (code 6), and the burst logs it again as I/O code 5, so the log keeps the requester's
  // event with OVERFLOW set and the burst's event is only counted. The core path needs the
  // reference model to allow ERROR for a legal fetch, which it does not, so only DMA is run.
  localparam int REJECT_LIMIT_TEST = 4;
  localparam logic [7:0] REJECT_LIMIT_ID = 8'd5;

  task automatic reject_limit_round(string what, line_t line, int d, int code);
    ldata_t data[8];
    logic [1:0] resp;
    logic user;
    bit done = 0;
    int op;
    int unsigned snoops[4];
    int counts[16];
    clear_events();
    die_force(d, line, code);
    save_snoops(snoops);
    g_dma[0].u_bfm.expect_error[line] = 1'b1;
    op = g_dma[0].u_bfm.post_read(line, REJECT_LIMIT_ID);
    while (!done) begin
      @(posedge clk);
      g_dma[0].u_bfm.take_result(op, done, resp, user, data);
    end
    die_force(d, line, -1);
    g_dma[0].u_bfm.expect_error.delete(line);
    expect_equal($sformatf("%s: DMA read response", what), resp, 2'b10);
    expect_equal($sformatf("%s: DMA read RUSER", what), user, 1);
    expect_equal($sformatf("%s: attempts seen by die %0d", what, d), die_snoops(d) - snoops[d], REJECT_LIMIT_TEST + 1);

    // requester event kept, burst event counted
    expect_fab_event(what, BL2_UNIT_FREQ, FREQ_REJECT_LIMIT, d, line, die_seq(d, line, -1), 1'b1);
    foreach (counts[u]) counts[u] = 0;
    counts[BL2_UNIT_FREQ] = 1;
    counts[BL2_UNIT_IO] = 1;
    expect_unit_counts(what, counts);
    expect_reg($sformatf("ERR_CNT %s", what), BL2_REG_ERR_CNT, 2);
    expect_reg($sformatf("LOG_OVF_CNT %s", what), BL2_REG_LOG_OVF_CNT, 1);
    expect_reg($sformatf("FATAL_CNT %s", what), BL2_REG_FATAL_CNT, 0);
  endtask

  task automatic test_fab_reject_limit();
    fabric_start(3'b111);
    u_apb.write(BL2_REG_LIMITS, {8'd4, 8'd16, 8'd16, 8'(REJECT_LIMIT_TEST)});
    reject_limit_round("IM Reject on every attempt", fab_line(0, 57, 0, 0), 1, bl2_rdie_pkg::R_IM_REJECT);
    reject_limit_round("MM Reject from the home on every attempt", fab_line(1, 57, 0, 2), 2, bl2_rdie_pkg::R_MM_REJECT);
    fabric_report();
  endtask

  // CAST-OUT RACING A REMOTE SNOOP
  // At the sender: this die casts out a changed line to die 1, which holds its answer, while
  // die 2 reads the line. This die must IM-reject until the home answers. At the home: die 1
  // casts out a line homed here while die 2 reads it, with die 2's combined response slowed
  // so that the cast-out arrives while an answered snoop is uncombined.
  task automatic test_fab_castout_race();
    line_t line;
    int ids[32];
    int result;
    int answer;
    int unsigned rejects;
    int unsigned castouts;
    bit done;
    longint started;
    core_op_t op;
    fabric_start(3'b111);

    line = fab_line(0, 58, 0, 1);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'hf0f0_f0f0, {8{$urandom}});
    core_expect(0, CMD_UNTOUCH, line, ST_DONE);
    g_die[0].u_bfm.co_answer_delay = 400;
    castouts = g_die[0].u_bfm.n_castouts_in;
    rejects = die_peer_code(2, bl2_rdie_pkg::R_IM_REJECT);
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(1 + i % 8, CMD_FETCH_RO, fab_line(0, 58, 1 + i, 0));
    started = cycle;
    while (g_die[0].u_bfm.n_castouts_in == castouts && cycle - started < 20000) @(posedge clk);
    if (g_die[0].u_bfm.n_castouts_in == castouts) tb_fail("test", "no cast-out reached die 1");
    die_request(2, bl2_rdie_pkg::FC_READ_RO, line, result);
    if (bl2_rdie_pkg::is_reject(result)) tb_fail("test", "die 2's read of the cast-out line never completed");
    if (die_peer_code(2, bl2_rdie_pkg::R_IM_REJECT) == rejects)
      tb_fail("test", "this die did not IM-reject a snoop of its line while the cast-out was unanswered");
    for (int i = 0; i < 2 * WAYS; i++) core_wait(1 + i % 8, ids[i], op);
    g_die[0].u_bfm.co_answer_delay = 2;

    line = fab_line(1, 58, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
    `BL2_DIE(2, cresp_hold = 150)
    done = 0;
    answer = -1;
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    @(posedge clk);
    die_request(2, bl2_rdie_pkg::FC_READ_RO, line, result);
    `BL2_DIE(2, cresp_hold = 0)
    started = cycle;
    while (!done && cycle - started < 3 * TO_FRESP_RESET) @(posedge clk);
    if (answer != bl2_rdie_pkg::FR_CO_INSTALL && answer != bl2_rdie_pkg::FR_CO_MEMORY)
      tb_fail("test", $sformatf("cast-out to this die answered %0d", answer));
    expect_die_state(1, line, bl2_rdie_pkg::S_INV);
    if (bl2_rdie_pkg::is_reject(result)) tb_fail("test", "die 2's read at the home never completed");
    fabric_report();
  endtask

  // REJECT AFTER LOCAL XIS
  // An upgrade cross-interrogates the other local reader and is then rejected by die 3.
  // The reader stays invalidated and the retry completes.
  task automatic test_fab_reject_after_xi();
    line_t line = fab_line(2, 58, 0, 0);
    int unsigned counts[4];
    int xi_before;
    fabric_start(3'b111);
    `BL2_DIE(2, preload(line, bl2_rdie_pkg::S_MC_RO, 1'b1))
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    clear_events();
    die_misbehave(3, answer_with(bl2_rdie_pkg::R_IM_REJECT));
    save_snoops(counts);
    xi_before = core_xi_count(1, line);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal("snoops at die 3, rejected attempt and retry", die_snoops(3) - counts[3], 2);
    if (core_xi_count(1, line) == xi_before) tb_fail("test", "the other local reader got no XI");
    expect_hold(1, line, HOLD_NONE);
    expect_die_state_soon(2, line, bl2_rdie_pkg::S_INV);
    expect_no_events("after a reject following local XIs");
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b1, 32'h0f0f_0f0f, {8{$urandom}});
    core_expect(5, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // REMOTE CAST-OUT INTO A FULL HOME SET
  // Every way of the set is valid here, so die 1's cast-out goes to memory and is answered
  // FR_CO_MEMORY. A later read gets die 1's data from memory.
  task automatic test_fab_castout_full_home();
    line_t line = fab_line(3, 59, 0, 0);
    int ids[16];
    int answer;
    int unsigned writes;
    longint started;
    core_op_t op;
    fabric_start(3'b111);
    for (int i = 0; i < WAYS; i++) ids[i] = core_post(i, CMD_FETCH_RO, fab_line(3, 59, 1 + i, 0));
    for (int i = 0; i < WAYS; i++) core_wait(i, ids[i], op);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    writes = u_mem.n_writes;
    die_castout(1, line, answer);
    expect_equal("answer to a cast-out into a full set", answer, bl2_rdie_pkg::FR_CO_MEMORY);
    expect_die_state(1, line, bl2_rdie_pkg::S_INV);
    started = cycle;
    while (u_mem.n_writes == writes && cycle - started < 2000) @(posedge clk);
    expect_equal("memory writes of the cast-out", u_mem.n_writes - writes, 1);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    fabric_report();
  endtask

  // TWO MASTER HITS, THEN A MISSING FINAL RESPONSE
  // Dies 1 and 2 both answer IM Hit, so the set aborts and is reissued. On the reissue die 1
  // sources the line and never sends its final response.
  task automatic test_fab_two_masters_fresp();
    line_t line = fab_line(0, 60, 0, 3);
    bl2_rdie_pkg::misbehave_t how = bl2_rdie_pkg::misbehave_none();
    int unsigned muted_before;
    int unsigned muted_after;
    int first;
    fabric_start(3'b111);
    fab_short_fresp();
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    clear_events();
    first = die_seq_count(1, line);
    die_misbehave(1, how);
    how.mute = 1;
    die_misbehave(1, how);
    die_misbehave(2, answer_with(bl2_rdie_pkg::R_IM_HIT));
    `BL2_DIE_GET(1, n_muted_cresps, muted_before)
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_unit_count(BL2_UNIT_FREQ, 2, 4 * TO_FRESP_TEST + 1000);
    repeat (CRESP_FLIGHT) @(posedge clk);
    expect_fab_event("after two IM Hits and a missing final response", BL2_UNIT_FREQ, FREQ_INCONSISTENT, 0, line, 0,
                     1'b1);
    expect_synd_either("after two IM Hits and a missing final response", 1, 2, die_seq(1, line, first));
    expect_reg("UNIT_CNT[freq] after two IM Hits and a missing final response", unit_cnt_addr(BL2_UNIT_FREQ), 2);
    `BL2_DIE_GET(1, n_muted_cresps, muted_after)
    expect_equal("combined responses resent to die 1", muted_after - muted_before, 2);
    fabric_report();
  endtask

  // IM HIT BESIDE A REJECT (case model_combine_rank)
  // Die 1 answers IM Hit with its changed data while another die rejects. The set combines
  // as the reject, die 1 keeps the line, the early data is discarded, and the retry takes the
  // line from die 1.
  task automatic combine_rank_round(string what, line_t line, int rejecter, int code, int c);
    int unsigned counts[4];
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    die_misbehave(rejecter, answer_with(code));
    save_snoops(counts);
    core_expect(c, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_equal($sformatf("%s: attempts seen by die 1", what), die_snoops(1) - counts[1], 2);
    expect_die_state_soon(1, line, bl2_rdie_pkg::S_INV);
    expect_no_events(what);
    core_expect(c, CMD_STORE, line, ST_DONE, 1'b0, 32'h3c3c_3c3c, {8{$urandom}});
    core_expect(c + 1, CMD_FETCH_RO, line, ST_GRANT_RO);
  endtask

  task automatic test_fab_model_combine_rank();
    fab_clean_start();
    combine_rank_round("IM Hit beside IM Reject", fab_line(1, 60, 0, 3), 2, bl2_rdie_pkg::R_IM_REJECT, 4);
    combine_rank_round("IM Hit beside the home's MM Reject", fab_line(2, 60, 0, 2), 2, bl2_rdie_pkg::R_MM_REJECT, 6);
    fabric_report();
  endtask

  // CAST-OUT PAST A REQUEST NOT YET COMBINED (case model_castout_install)
  // Die 1 casts out a changed line homed here in the cycle a core here asks for it. The
  // cast-out arrives while this die's broadcast is out, so it is held, die 1 IM-rejects, and
  // the retry hits the installed line.
  task automatic test_fab_model_castout_install();
    line_t line = fab_line(0, 61, 0, 0);
    int answer;
    bit done;
    longint started;
    int unsigned reads;
    fab_clean_start();
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
    done = 0;
    answer = -1;
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    started = cycle;
    while (!done && cycle - started < 2 * TO_FRESP_RESET) @(posedge clk);
    expect_equal("answer to the cast-out", answer, bl2_rdie_pkg::FR_CO_INSTALL);
    expect_die_state(1, line, bl2_rdie_pkg::S_INV);
    reads = u_mem.n_reads;
    core_expect(1, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("memory reads for the installed line", u_mem.n_reads - reads, 0);
    expect_no_events("after a cast-out past a broadcast");
    fabric_report();
  endtask

  // UPGRADE WITH NO LIVE DIE
  // Die 1 casts out a changed line homed here, which this die installs IM_MC_RO_CH, and core 0
  // reads it. Link 0, the only enabled link, is then reset with its enable bit set. A FETCH_EX
  // from core 1 combines on its own entry as Local IM Hit: core 0 is invalidated, core 1 is
  // granted the line with die 1's store, and the local fetch unit logs nothing.
  task automatic test_fab_no_live_die();
    line_t line = fab_line(2, 62, 0, 0);
    int answer;
    longint taken;
    logic [31:0] status;
    fabric_start(3'b001);
    die_owns(1, line, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    die_castout(1, line, answer);
    expect_equal("answer to the cast-out", answer, bl2_rdie_pkg::FR_CO_INSTALL);
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    clear_events();

    u_apb.write(BL2_REG_LINK_CTRL, 32'h101);
    repeat (100) @(posedge clk);
    u_apb.read(BL2_REG_STATUS, status);
    expect_equal("STATUS link 0 up during its reset", status[BL2_STATUS_LINK_UP_LSB], 0);
    core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
    expect_hold(0, line, HOLD_NONE);
    expect_reg("UNIT_CNT of the local fetch unit after the upgrade", unit_cnt_addr(BL2_UNIT_LFC), 32'd0);
    core_expect(1, CMD_STORE, line, ST_DONE, 1'b1, 32'h00ff_0000, {8{$urandom}});
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);

    u_apb.write(BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    u_apb.write(BL2_REG_LINK_CTRL, 32'h1);
    wait_links_up(3'b001, taken);
    fabric_report();
  endtask

  // CAST-OUT TOWARD A REMOVED HOME
  // A changed line whose home die has been removed (its link enable cleared) cannot reach it.
  // The cast-out is given up and logged as requester code 12, and a later read of the line, with
  // its home unreachable, is answered POISON instead of waiting behind the cast-out. Die 2 is
  // removed before the line is evicted, and die 1 while its answer to the cast-out is held back.
  task automatic changed_no_core(line_t line);
    core_expect(0, CMD_FETCH_EX, line, ST_GRANT_EX);
    core_expect(0, CMD_STORE, line, ST_DONE, 1'b0, 32'hf0f0_f0f0, {8{$urandom}});
    core_expect(0, CMD_UNTOUCH, line, ST_DONE);
  endtask

  task automatic evict_set(int slice, int set);
    int ids[32];
    core_op_t op;
    for (int i = 0; i < 2 * WAYS; i++) ids[i] = core_post(1 + i % 8, CMD_FETCH_RO, fab_line(slice, set, 1 + i, 0));
    for (int i = 0; i < 2 * WAYS; i++) core_wait(1 + i % 8, ids[i], op);
  endtask

  task automatic test_fab_castout_removed_home();
    line_t line = fab_line(0, 56, 0, 2);
    int unsigned castouts;
    longint started;
    logic [31:0] value;
    fabric_start(3'b111);

    // home removed before the eviction
    changed_no_core(line);
    u_apb.write(BL2_REG_LINK_CTRL, 32'h5);
    repeat (100) @(posedge clk);
    clear_events();
    evict_set(0, 56);
    wait_unit_count(BL2_UNIT_FREQ, 1, 2000);
    expect_fab_event("after a cast-out toward die 2 with its link disabled", BL2_UNIT_FREQ, FREQ_CO_REMOVED, 0, line, 0);
    expect_reg("LOG_SYND after a cast-out toward die 2 with its link disabled", BL2_REG_LOG_SYND, fab_synd(2), 32'h0000_00ff);
    expect_unit_count("after a cast-out toward die 2 with its link disabled", BL2_UNIT_FREQ, 1);
    bl2_ref_model::mark_poison(line);
    core_expect(12, CMD_FETCH_RO, line, ST_POISON);

    // home removed while its answer is held back
    line = fab_line(1, 56, 0, 1);
    castouts = g_die[0].u_bfm.n_castouts_in;
    g_die[0].u_bfm.co_answer_delay = 1 << 20;
    changed_no_core(line);
    fork
      evict_set(1, 56);
    join_none
    started = cycle;
    while (g_die[0].u_bfm.n_castouts_in == castouts && cycle - started < 20000) @(posedge clk);
    if (g_die[0].u_bfm.n_castouts_in == castouts) tb_fail("test", "no cast-out reached die 1");
    wait fork;
    clear_events();
    u_apb.write(BL2_REG_LINK_CTRL, 32'h4);
    wait_unit_count(BL2_UNIT_FREQ, 1, 1000);
    u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), value);
    if (value != 1) tb_fail("test", $sformatf("UNIT_CNT of the requester is %0d after die 1 was removed during a cast-out, expected 1", value));
    repeat (TO_FRESP_RESET + 200) @(posedge clk);
    u_apb.read(unit_cnt_addr(BL2_UNIT_FREQ), value);
    if (value != 1) tb_fail("test", $sformatf("UNIT_CNT of the requester is %0d a TO_FRESP after the give-up, expected 1", value));
    bl2_ref_model::mark_poison(line);
    core_expect(13, CMD_FETCH_RO, line, ST_POISON);
    g_die[0].u_bfm.co_answer_delay = 2;
    fabric_report();
  endtask

  // SNOOPER TIME-OUT AFTER RO HIT (case model_snoop_timeout)
  // Die 1 holds the master copy and upgrades. This die answers RO Hit and XI Sent, or RO Hit
  // with no core copy, and die 1's combined response comes after TO_SNP. This die must
  // invalidate its copy before it releases, so the next local read goes to die 1.
  task automatic snoop_timeout_round(string what, line_t line, bit core_copy);
    int result;
    int unsigned counts[4];
    `BL2_DIE(1, preload(line, bl2_rdie_pkg::S_IM_EX, 1'b0))
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    die_request(1, bl2_rdie_pkg::FC_READ_RO, line, result);
    expect_die_state(1, line, bl2_rdie_pkg::S_IM_MC);
    if (!core_copy) core_expect(0, CMD_UNTOUCH, line, ST_DONE);
    clear_events();
    `BL2_DIE(1, cresp_hold = 2 * TO_SNP_RESET)
    die_request(1, bl2_rdie_pkg::FC_READ_EX, line, result);
    `BL2_DIE(1, cresp_hold = 0)
    expect_equal($sformatf("%s: combined response", what), result,
                 core_copy ? bl2_rdie_pkg::R_RO_HIT_XI : bl2_rdie_pkg::R_RO_HIT);
    expect_hold(0, line, HOLD_NONE);
    wait_unit_count(BL2_UNIT_FSNP, 2, 1000);
    expect_fab_event(what, BL2_UNIT_FSNP, FSNP_RELEASED, 1, line, 0, 1'b1);
    expect_reg($sformatf("UNIT_CNT[fsnp] %s", what), unit_cnt_addr(BL2_UNIT_FSNP), 2);
    `BL2_DIE(1, store(line, 64'hff00, random_line_data()))
    save_snoops(counts);
    core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal($sformatf("%s: snoops at die 1 for the next local read", what), die_snoops(1) - counts[1], 1);
  endtask

  task automatic test_fab_model_snoop_timeout();
    fabric_start(3'b111);
    snoop_timeout_round("RO Hit and XI Sent, then TO_SNP", fab_line(3, 61, 0, 2), 1'b1);
    snoop_timeout_round("RO Hit, then TO_SNP", fab_line(0, 62, 0, 2), 1'b0);
    fabric_report();
  endtask

  // MISSES THAT CHOSE EACH OTHER'S LINE (case model_victim_swap)
  // Every way of a set here holds a changed line homed on die 1, owned by a core of its own.
  // A core here misses on Y, and die 1 answers the snoop of Y late, so the miss waits
  // uncombined with a victim chosen. The victim XI at its owner tells the test which line the
  // miss chose. Die 1 reads that line, which must be answered from the directory, never IM
  // Reject. Die 1 holds back the combined response of its read, so that the snoop tracker still
  // holds the line when the miss fills, and the miss must choose another victim and leave the
  // line here.
  localparam int VICTIM_ANSWER_DELAY = 250;
  localparam int VICTIM_CRESP_HOLD = 500;

  task automatic test_fab_model_victim_swap();
    line_t lines[16];
    line_t other = fab_line(1, 63, 20, 1);
    line_t victim;
    int xis[16];
    int chosen;
    int second;
    int reader;
    int ticket;
    int result;
    int unsigned counts[4];
    int unsigned rejects;
    longint started;
    core_op_t op;
    bl2_rdie_pkg::misbehave_t late;
    fabric_start(3'b111);
    for (int i = 0; i < WAYS; i++) begin
      lines[i] = fab_line(1, 63, i, 1);
      core_expect(i % CORES, CMD_FETCH_EX, lines[i], ST_GRANT_EX);
      core_expect(i % CORES, CMD_STORE, lines[i], ST_DONE, 1'b0, 32'h0000_00ff, {8{$urandom}});
    end
    for (int i = 0; i < WAYS; i++) xis[i] = core_xi_count(i % CORES, lines[i]);
    die_owns(1, other, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    late = bl2_rdie_pkg::misbehave_none();
    late.delay = VICTIM_ANSWER_DELAY;
    die_misbehave(1, late);

    // victim of the miss, from its owner's XI
    ticket = core_post(0, CMD_FETCH_RO, other);
    chosen = -1;
    started = cycle;
    while (chosen < 0 && cycle - started < 1000) begin
      @(posedge clk);
      for (int i = 0; i < WAYS; i++) if (core_xi_count(i % CORES, lines[i]) != xis[i]) chosen = i;
    end
    if (chosen < 0) begin
      tb_fail("test", "no owner in the full set got a victim XI for the miss");
      return;
    end
    victim = lines[chosen];
    $display("tb: the miss chose %s, owned by core %0d", bl2_ref_model::lname(victim), chosen % CORES);

    // die 1 reads the victim while the miss is uncombined
    rejects = die_peer_code(1, bl2_rdie_pkg::R_IM_REJECT);
    `BL2_DIE(1, cresp_hold = VICTIM_CRESP_HOLD)
    die_request(1, bl2_rdie_pkg::FC_READ_RO, victim, result);
    `BL2_DIE(1, cresp_hold = 0)
    if (result != bl2_rdie_pkg::R_IM_HIT && result != bl2_rdie_pkg::R_IM_HIT_XI)
      tb_fail("test", $sformatf("die 1's read of the victim combined %s", bl2_rdie_pkg::resp_name(result)));
    expect_equal("IM Rejects from this die for the read of the victim", die_peer_code(1, bl2_rdie_pkg::R_IM_REJECT) - rejects,
                 0);
    core_wait(0, ticket, op);
    expect_equal("status of the miss", op.status, ST_GRANT_RO);

    // another victim, and the line read by die 1 still here
    second = -1;
    for (int i = 0; i < WAYS; i++)
      if (i != chosen && core_xi_count(i % CORES, lines[i]) != xis[i]) second = i;
    if (second < 0) tb_fail("test", "the miss filled without choosing another victim");
    expect_die_state(1, victim, bl2_rdie_pkg::S_IM_MC_CH);
    reader = (chosen + 1) % CORES;
    save_snoops(counts);
    core_expect(reader, CMD_FETCH_RO, victim, ST_GRANT_RO);
    expect_equal("snoops at die 1 for a local read of the first victim", die_snoops(1) - counts[1], 0);
    fabric_report();
  endtask

  // SPECULATIVE HOME READ
  // A miss on a line homed here starts its memory read with the broadcast, before any
  // partial response can be back, and a cast-out of the line that meets the read leaves the
  // core with the cast-out data.
  task automatic test_fab_home_read();
    line_t line = fab_line(2, 62, 0, 0);
    longint read_at;
    longint snoop_at;
    int unsigned counts[4];
    int answer;
    bit done;
    longint started;
    int earliest_combine;
    fab_clean_start();
    read_at = -1;
    snoop_at = -1;
    save_snoops(counts);
    fork
      while (read_at < 0) begin
        @(posedge clk);
        if (m_axi_arvalid && m_axi_arready && m_axi_araddr[47:6] == line) read_at = cycle;
      end
      while (snoop_at < 0) begin
        @(posedge clk);
        if (die_snoops(1) != counts[1]) snoop_at = cycle;
      end
    join_none
    core_expect(3, CMD_FETCH_RO, line, ST_GRANT_RO);
    if (read_at < 0 || snoop_at < 0) tb_fail("test", "memory read or snoop of the line not seen");
    // No combined response can exist before die 1's answer has crossed back.
    earliest_combine = g_die[0].u_bfm.snoop_latency + 24;
    $display("tb: memory read %0d cycles after the snoop reached die 1", read_at - snoop_at);
    if (read_at >= snoop_at + earliest_combine)
      tb_fail("test", $sformatf("memory read %0d cycles after the snoop reached die 1, after the earliest combine (%0d)",
                                read_at - snoop_at, earliest_combine));

    line = fab_line(3, 62, 0, 0);
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
    done = 0;
    answer = -1;
    fork
      begin
        die_castout(1, line, answer);
        done = 1;
      end
    join_none
    core_expect(4, CMD_FETCH_RO, line, ST_GRANT_RO);
    started = cycle;
    while (!done && cycle - started < 2 * TO_FRESP_RESET) @(posedge clk);
    if (answer != bl2_rdie_pkg::FR_CO_INSTALL && answer != bl2_rdie_pkg::FR_CO_MEMORY)
      tb_fail("test", $sformatf("cast-out to this die answered %0d", answer));
    fabric_report();
  endtask

  // FV REQUEST THAT COMPLETES ON A LOCAL PASS (case model_fv_local_clear)
  // A core here asks for a line that die 1 holds changed. Die 1 rejects until this die has
  // rebroadcast with FV, then casts the line out to this die, the home. The request then
  // completes on a local pass, and the other dies must still see their FV entries cleared.
  // The specification clears an entry only by a combined response, so the test expects a
  // combined response copy with NOTICE at every die.
  task automatic test_fab_model_fv_local_clear();
    line_t line = fab_line(1, 62, 0, 0);
    int ticket;
    int answer;
    int unsigned fv_before;
    int unsigned notices[4];
    int unsigned now;
    longint started;
    core_op_t op;
    fab_clean_start();
    die_owns(1, line, bl2_rdie_pkg::S_IM_CX_LC, 1'b1);
    die_force(1, line, bl2_rdie_pkg::R_IM_REJECT);
    fv_before = g_die[0].u_bfm.n_fv_snoops;
    for (int d = 1; d <= LINKS; d++) `BL2_DIE_GET(d, n_notices, notices[d])
    ticket = core_post(0, CMD_FETCH_EX, line);
    started = cycle;
    while (g_die[0].u_bfm.n_fv_snoops == fv_before && cycle - started < 4000) @(posedge clk);
    if (g_die[0].u_bfm.n_fv_snoops == fv_before) tb_fail("test", "no FV broadcast reached die 1");
    die_castout(1, line, answer);
    die_force(1, line, -1);
    core_wait(0, ticket, op);
    expect_equal("status of the FV request", op.status, ST_GRANT_EX);
    repeat (CRESP_FLIGHT) @(posedge clk);
    for (int d = 1; d <= LINKS; d++) begin
      `BL2_DIE_GET(d, n_notices, now)
      if (now == notices[d]) tb_fail("test", $sformatf("die %0d got no FV clear after a local completion", d));
    end
    expect_no_events("after an FV request completed locally");
    fabric_report();
  endtask

  // SNOOP TRACKERS EXHAUSTED (review row DR-20)
  // Die 1 holds the combined responses of thirteen reads of lines homed here, each of which
  // takes a snoop tracker at this die. Of the sixteen trackers three are reserved, one for the
  // FV request of each other die, so a fourteenth read is IM-rejected, while an FV read from
  // die 1 still gets a tracker and is answered from the directory.
  localparam int SNOOP_TRACKERS_FREE = 13;

  task automatic test_fab_snoop_trackers();
    int results[16];
    int fv_result;
    int unsigned rejects;
    int unsigned misses;
    int unsigned done_count;
    fabric_start(3'b111);
    clear_events();
    // The hold stays under three quarters of TO_SNP at reset (768 cycles) less the round trip,
    // so that no tracker may give up while the reads wait.
    g_die[0].u_bfm.cresp_hold = 500;
    done_count = 0;
    for (int i = 0; i < SNOOP_TRACKERS_FREE; i++)
      fork
        automatic int k = i;
        begin
          g_die[0].u_bfm.request(bl2_rdie_pkg::FC_READ_RO, fab_line(0, 46, k, 0), results[k]);
          done_count++;
        end
      join_none
    repeat (150) @(posedge clk);
    expect_equal("Miss answers to the reads that take a tracker",
                 die_peer_code(1, bl2_rdie_pkg::R_MISS), SNOOP_TRACKERS_FREE);
    rejects = die_peer_code(1, bl2_rdie_pkg::R_IM_REJECT);
    fork
      begin
        g_die[0].u_bfm.request(bl2_rdie_pkg::FC_READ_RO, fab_line(0, 46, 13, 0), results[13]);
        done_count++;
      end
    join_none
    repeat (150) @(posedge clk);
    if (die_peer_code(1, bl2_rdie_pkg::R_IM_REJECT) == rejects)
      tb_fail("test", "a read past the free snoop trackers was not IM-rejected");
    misses = die_peer_code(1, bl2_rdie_pkg::R_MISS);
    fork
      begin
        g_die[0].u_bfm.request(bl2_rdie_pkg::FC_READ_RO, fab_line(0, 46, 14, 0), fv_result, 1'b1);
        done_count++;
      end
    join_none
    repeat (150) @(posedge clk);
    if (die_peer_code(1, bl2_rdie_pkg::R_MISS) == misses)
      tb_fail("test", "an FV read found no reserved snoop tracker");
    while (done_count < SNOOP_TRACKERS_FREE + 2) @(posedge clk);
    g_die[0].u_bfm.cresp_hold = 0;
    for (int i = 0; i < SNOOP_TRACKERS_FREE + 1; i++)
      expect_equal($sformatf("combined response of read %0d", i), results[i], bl2_rdie_pkg::R_MISS);
    expect_equal("combined response of the FV read", fv_result, bl2_rdie_pkg::R_MISS);
    expect_no_events("after the snoop trackers ran out");
    fabric_report();
  endtask

  // LIST TAIL COMPLETING (case model_list_tail)
  // Core 0 asks for the line core 1 is filling, at every offset around the fill, so that one
  // of them meets the fill between its compare and its link. Every fetch must complete, and
  // core 0 within the hit latency of the later of its request and core 1's data.
  task automatic test_model_list_tail();
    for (int k = 0; k < 48; k++) begin
      line_t line = make_line(0, 41, 100 + k);
      core_op_t filled;
      core_op_t linked;
      int first;
      int second;
      longint bound;
      first = core_post(1, CMD_FETCH_RO, line);
      repeat (96 + k) @(posedge clk);
      second = core_post(0, CMD_FETCH_RO, line);
      core_wait(1, first, filled);
      core_wait(0, second, linked);
      expect_equal("status of the filling fetch", filled.status, ST_GRANT_RO);
      expect_equal("status of the linked fetch", linked.status, ST_GRANT_RO);
      bound = (linked.t_valid > filled.t_first ? linked.t_valid : filled.t_first) + 14;
      if (linked.t_first > bound)
        tb_fail("test", $sformatf("offset %0d: core 0's first beat at %0d, %0d cycles past core 1's data at %0d",
                                  96 + k, linked.t_first, linked.t_first - filled.t_first, filled.t_first));
      core_expect(0, CMD_UNTOUCH, line, ST_DONE);
      core_expect(1, CMD_UNTOUCH, line, ST_DONE);
    end
  endtask

  // DATA BANK SHARED BY A FILL AND A HIT (case model_data_bank)
  // Sets 8, 16 and 24 of one slice share data bank 0. A miss fills set 8 while hits read lines
  // of sets 16 and 24, at every offset around the fill. The reference model checks the data.
  task automatic test_model_data_bank();
    line_t hit_lines[2];
    hit_lines[0] = make_line(2, 16, 1);
    hit_lines[1] = make_line(2, 24, 1);
    core_expect(2, CMD_FETCH_RO, hit_lines[0], ST_GRANT_RO);
    core_expect(3, CMD_FETCH_RO, hit_lines[1], ST_GRANT_RO);
    core_expect(2, CMD_UNTOUCH, hit_lines[0], ST_DONE);
    core_expect(3, CMD_UNTOUCH, hit_lines[1], ST_DONE);
    for (int k = 0; k < 48; k++) begin
      int miss;
      int hits[2];
      core_op_t op;
      miss = core_post(1, CMD_FETCH_RO, make_line(2, 8, 10 + k));
      repeat (96 + k) @(posedge clk);
      hits[0] = core_post(4, CMD_FETCH_RO, hit_lines[0]);
      @(posedge clk);
      hits[1] = core_post(5, CMD_FETCH_RO, hit_lines[1]);
      core_wait(1, miss, op);
      core_wait(4, hits[0], op);
      core_wait(5, hits[1], op);
      core_expect(1, CMD_UNTOUCH, make_line(2, 8, 10 + k), ST_DONE);
      core_expect(4, CMD_UNTOUCH, hit_lines[0], ST_DONE);
      core_expect(5, CMD_UNTOUCH, hit_lines[1], ST_DONE);
    end
  endtask

