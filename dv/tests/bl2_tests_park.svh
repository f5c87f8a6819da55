`ifndef BL2_TB_UP
  // PARKED COPY AND A REFERENCE THAT COMES ROUND
  // TO_LINK 0x0000_4000 (ack time-out 16,384, STALL 0) gives the longest pairing bound that
  // legal register values allow.
  localparam int PARK_BOUND = 65535;
  localparam int PARK_READ_LIMIT = 600;

  // A line homed on die home in every build. The home is PA[15:14], which lies in the tag in the
  // reduced build and in the set index at full size, so it is written into the line directly.
  function automatic line_t park_line(int slice, int set, int number, int home);
    line_t line = fab_line(slice, set, number, home);
    line[9:8] = 2'(home);
    if (bl2_rdie_pkg::home_of(line) != home)
      tb_fail("test", $sformatf("%s is homed on die %0d, not %0d", bl2_ref_model::lname(line),
                                bl2_rdie_pkg::home_of(line), home));
    return line;
  endfunction

  task automatic park_setup();
    g_die[0].u_wire.set_delay(1'b0, 4);
    g_die[0].u_wire.set_delay(1'b1, 4);
    g_die[1].u_wire.set_delay(1'b0, 4);
    g_die[1].u_wire.set_delay(1'b1, 4);
    g_die[2].u_wire.set_delay(1'b0, 4);
    g_die[2].u_wire.set_delay(1'b1, 4);
    g_die[0].u_bfm.to_link = 16384;
    g_die[1].u_bfm.to_link = 16384;
    g_die[2].u_bfm.to_link = 16384;
    g_die[0].u_bfm.mem_latency = 12;
    u_mem.read_latency = 12;
    fab_clean_start();
    u_apb.write(BL2_REG_TO_LINK, 32'h0000_4000);
    u_apb.write(BL2_REG_PF_THRESH, 32'd0);
    clear_events();
  endtask

  // Core 0 reads a line homed on die 1, and die 1 then sends a second copy of the data message
  // it answered with. Returns the reference of that data message.
  task automatic park_copy_of_read(line_t line, output int rtag, output int seq);
    int unsigned sent = g_die[0].u_bfm.n_sent[0];
    core_expect(0, CMD_FETCH_RO, line, ST_GRANT_RO);
    expect_equal("data messages sent by die 1 for the first read", g_die[0].u_bfm.n_sent[0] - sent, 1);
    rtag = g_die[0].u_bfm.snoop_rtag(line, -1);
    seq = die_seq(1, line, -1);
    $display("tb: cycle %0d read of %s answered by rtag %0h seq %0d, copy sent", cycle, bl2_ref_model::lname(line),
             rtag, seq);
    g_die[0].u_bfm.send_stray_data(bl2_rdie_pkg::dies[1].read_memory(line), bl2_rdie_pkg::data_ref(rtag, seq, 0));
  endtask

  // Reads of lines of slice 1 homed on die home, one at a time from cores 0 to 15 in turn, with
  // memory answering in 8 to 16 cycles, until tracker rtag has broadcast seq - 1.
  task automatic park_wrap_reads(int rtag, int seq, int home, output int reads);
    int last = -1;
    line_t line;
    reads = 0;
    while (last != ((seq - 1) & 255) && reads < PARK_READ_LIMIT) begin
      line = park_line(1, 16 + reads % 32, 100 + reads / 32, home);
      u_mem.read_latency = 8 + reads % 9;
      g_die[0].u_bfm.mem_latency = 8 + reads % 9;
      core_expect(reads % 16, CMD_FETCH_RO, line, ST_GRANT_RO);
      if (g_die[0].u_bfm.snoop_rtag(line, 0) == rtag) last = die_seq(1, line, -1);
      reads++;
    end
    $display("tb: cycle %0d, %0d reads homed on die %0d, tracker %0h last broadcast seq %0d", cycle, reads, home,
             rtag, last);
    if (last != ((seq - 1) & 255))
      tb_fail("test", $sformatf("tracker %0h did not come round to seq %0d in %0d reads", rtag, seq, reads));
  endtask

  // Waits out the pairing bound from now, reading ERR_CNT now and then so that the watchdog
  // sees the register port move.
  task automatic park_wait_bound();
    longint started = cycle;
    logic [31:0] count;
    while (cycle - started < PARK_BOUND + 256) begin
      repeat (1024) @(posedge clk);
      u_apb.read(BL2_REG_ERR_CNT, count);
    end
  endtask

  // Requester case. The copy of a read's data message is parked, and the requester tracker that
  // sent the read then broadcasts 255 times for lines homed here, so that no data message crosses
  // link 0, until a read of another line homed on die 1 carries the copy's reference again. That
  // read must be granted its own line's data, which the reference model checks, and the copy
  // must be dropped as a stray (requester code 5, sequence number 0) with nothing else logged.
  task automatic park_wrap_round(int home);
    line_t first;
    line_t second;
    int rtag;
    int seq;
    int reads;
    int unsigned sent;
    park_setup();
    first = park_line(1, 8, 0, 1);
    second = park_line(1, 9, 1, 1);
    park_copy_of_read(first, rtag, seq);
    repeat (50) @(posedge clk);
    park_wrap_reads(rtag, seq, home, reads);
    u_mem.read_latency = 12;
    g_die[0].u_bfm.mem_latency = 12;
    sent = g_die[0].u_bfm.n_sent[0];
    core_expect(0, CMD_FETCH_RO, second, ST_GRANT_RO);
    expect_equal("data messages sent by die 1 for the later read", g_die[0].u_bfm.n_sent[0] - sent, 1);
    expect_equal("requester tag of the later read", g_die[0].u_bfm.snoop_rtag(second, 0), rtag);
    expect_equal("sequence number of the later read", die_seq(1, second, 0), seq);
    park_wait_bound();
    expect_fab_event("after the parked copy", BL2_UNIT_FREQ, FREQ_STRAY, 1, second, 0, 1'b0, 1'b1);
    expect_unit_count("after the parked copy", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask

  task automatic test_pair_park_wrap();
    park_wrap_round(0);
  endtask

  // As above, but the 255 reads are homed on die 1, whose memory data crosses link 0. The first
  // of those data messages makes the copy a stray, so the outcome is the same.
  task automatic test_pair_park_wrap_remote();
    park_wrap_round(1);
  endtask

  // Cast-out case. Die 1 casts out a changed line homed here, sends a second copy of its data
  // message, and then casts out another changed line from the same cast-out tracker with the
  // same sequence number, as if the tracker had come round. The home must take the second
  // cast-out's own data, which the reference model checks at a core read of each line, and the
  // copy must be dropped as a stray with nothing else logged.
  task automatic test_pair_park_wrap_castout();
    line_t first;
    line_t second;
    int tracker;
    int rtag;
    int seq;
    int answer;
    ldata_t value;
    park_setup();
    first = park_line(1, 40, 0, 0);
    second = park_line(1, 40, 1, 0);
    tracker = int'(first[5:2]);
    rtag = (1 << 8) | (int'(first[1:0]) << 6) | tracker;
    die_owns(1, first, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    die_owns(1, second, bl2_rdie_pkg::S_IM_EX_CH, 1'b0);
    wait_all_idle();
    clear_events();
    value = bl2_rdie_pkg::dies[1].data[first];
    die_castout(1, first, answer);
    expect_equal("home's answer to the first cast-out", answer, 1);
    seq = g_die[0].u_bfm.co_seq[tracker];
    $display("tb: cycle %0d cast-out of %s by rtag %0h seq %0d, copy sent", cycle, bl2_ref_model::lname(first),
             rtag, seq);
    g_die[0].u_bfm.send_stray_data(value, bl2_rdie_pkg::data_ref(rtag, seq, 1));
    repeat (200) @(posedge clk);

    g_die[0].u_bfm.co_seq[tracker] = (seq - 1) & 255;
    die_castout(1, second, answer);
    expect_equal("home's answer to the later cast-out", answer, 1);
    expect_equal("sequence number of the later cast-out", g_die[0].u_bfm.co_seq[tracker], seq);
    core_expect(0, CMD_FETCH_RO, second, ST_GRANT_RO);
    core_expect(1, CMD_FETCH_RO, first, ST_GRANT_RO);
    park_wait_bound();
    expect_fab_event("after the parked cast-out copy", BL2_UNIT_FREQ, FREQ_STRAY, 1, second, 0, 1'b0, 1'b1);
    expect_unit_count("after the parked cast-out copy", BL2_UNIT_FREQ, 1);
    fabric_report();
  endtask
`endif
