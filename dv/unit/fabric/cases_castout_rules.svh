// CAST-OUT RULES
// Run with +corules in place of the plain sequence and +corules_part=N for one case:
// 1 a link reset at the home while a cast-out's data is owed, 2 a link reset at the sender while
// the home holds the whole line before its install pass, 3 a second copy after link init that
// meets a line the home has changed since the first copy reached it. In case 3 the home set is
// full, so the first copy goes to memory, and the home takes the line from memory and stores to
// it while the link is down. Case 4 fills the home's four cast-out buffers so that a fifth
// cast-out is refused, case 5 makes an install pass meet a miss of the home that chose the
// line's way as its victim, and case 6 leaves a cast-out unanswered until it is given up. Die 0
// sends, die 1 is the home, and the cast-out is started by a line delete on die 0, so no other
// traffic shares the link. Expected values come from the bench's store image and from the
// specification's count of sends and answers: one send before the loss and one after link init,
// and an answer only to a send that the home took before the loss had finished.
if ($test$plusargs("corules")) begin : corules
`define CORU_HOME g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.u_co
`define CORU_SEND g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq
  // The home's install passes are held at the pipeline's arbiter, which then never grants one.
`define CORU_INSTALL g_die[1].u_dut.u_die.g_slice[0].u_slice.u_pipe.u_arb.fsnp_cin_valid
  localparam logic [2:0] R1_CO_TYPE = 3'd2;
  localparam int CO_SET = 10;
  int part;
  int unsigned co_sent;
  int unsigned co_mark;
  int unsigned co_answers;
  int unsigned co_refusals;
  bit count_co;
  bit hold_data;
  line_t line;
  logic [31:0] word;
  int waited;
  int open_slots;

  part = 1;
  void'($value$plusargs("corules_part=%d", part));
  co_sent = 0;
  co_answers = 0;
  co_refusals = 0;
  count_co = 1'b1;
  hold_data = 1'b0;

  // SEND COUNT
  fork
    forever begin
      @(posedge clk);
      if (count_co && tx_r1_valid[0][LINK_OF[0]] && (tx_r1_hdr[0][LINK_OF[0]*FH+:3] == R1_CO_TYPE)) co_sent++;
      if (count_co && g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_valid[0] === 1'b1 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_type[2:0] == 3'd3 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[31:28] != 4'd0)
        co_answers++;
      if (count_co && g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_valid[0] === 1'b1 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_type[2:0] == 3'd3 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[31:28] == 4'd3)
        co_refusals++;
    end
  join_none

  // DATA HOLD AT THE HOME
  // While hold_data is set, the home's cast-out intake takes commands only, so a data message
  // waits at the link delivery. Only the cast-out uses die 1's slice 0 meanwhile.
  fork
    forever begin
      @(negedge clk);
      if (hold_data) begin
        force `CORU_HOME.co_r1_valid = g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r1_dlv_valid &
            ~g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.r1_bcast &
            {(g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r1_dlv_type[8:6] == R1_CO_TYPE),
             (g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r1_dlv_type[5:3] == R1_CO_TYPE),
             (g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r1_dlv_type[2:0] == R1_CO_TYPE)};
        wait (!hold_data);
        @(negedge clk);
        release `CORU_HOME.co_r1_valid;
      end
    end
  join_none

  if (part <= 3) begin : link_cases
  // A changed line of die 0 homed on die 1, alone in its set
  line = line_in_set(1, 0, CO_SET, 900 + part);
  mem_poke(line);
  fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
  store(0, 0, line, 1'b1, 32'h0FF0_00FF, {8{32'hC0DE_0000 | 32'(part)}});
  if (part == 3) begin
    for (int i = 0; i < WAYS; i++) begin
      line_t other;
      other = line_in_set(1, 0, CO_SET, 920 + i);
      mem_poke(other);
      fetch(1, i % CORES, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
    end
  end
  apb_write(0, BL2_REG_TO_FRESP, 32'd3000);
  if (part == 2) begin
    @(negedge clk);
    force `CORU_INSTALL = 1'b0;
  end
  if (part == 1) hold_data = 1'b1;
  if (part == 3) drop_fresp = 1;
  co_mark = co_sent;

  // the delete of the line's way starts the cast-out
  for (int way = 0; way < WAYS; way++) begin
    apb_write(0, BL2_REG_DEL_CTRL, (32'h1 << BL2_DEL_START_BIT) | (32'(CO_SET) << BL2_DEL_SET_LSB) | 32'(way));
    waited = 0;
    do begin
      repeat (10) @(posedge clk);
      waited += 10;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_DEL_DONE_BIT] && waited < 4000);
    if (co_sent != co_mark) break;
  end
  checks++;
  if (co_sent == co_mark) begin
    failures++;
    $display("FAIL no line delete of set %0d on die 0 sent the cast-out of line 0x%0h", CO_SET, line);
  end

  // the point of the loss
  waited = 0;
  // slot state 1 is a command waiting for its data, 3 a whole line waiting for its install pass
  case (part)
    1: while (!(`CORU_HOME.st_q[0] == 3'd1 || `CORU_HOME.st_q[1] == 3'd1 || `CORU_HOME.st_q[2] == 3'd1 ||
                `CORU_HOME.st_q[3] == 3'd1) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    2: while (!(`CORU_HOME.st_q[0] == 3'd3 || `CORU_HOME.st_q[1] == 3'd3 || `CORU_HOME.st_q[2] == 3'd3 ||
                `CORU_HOME.st_q[3] == 3'd3) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    default: while (dropped_fresp == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
  endcase
  checks++;
  if (waited >= 2000) begin
    failures++;
    $display("FAIL the cast-out of line 0x%0h never reached the point of the link loss in case %0d", line, part);
  end
  repeat (20) @(posedge clk);

  // Unplanned loss at the home in cases 1 and 3, at the sender in case 2. An end held in reset
  // is silent, so the other end only goes down when the first end starts link init again.
  if (part != 2) apb_write(1, BL2_REG_LINK_CTRL, 32'h404);
  else apb_write(0, BL2_REG_LINK_CTRL, 32'h101);
  repeat (100) @(posedge clk);
  hold_data = 1'b0;

  // While the link is down the home leaves the partition state, fills the line from memory,
  // which holds the first copy, and changes it.
  if (part == 3) begin
    apb_write(1, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(1, 0, line, 1'b0, 32'hF000_000F, {8{32'h0BAD_5EED}});
  end

  if (part != 2) apb_write(1, BL2_REG_LINK_CTRL, 32'h4);
  else apb_write(0, BL2_REG_LINK_CTRL, 32'h1);
  waited = 0;
  do begin
    repeat (20) @(posedge clk);
    waited += 20;
    apb_read(0, BL2_REG_STATUS, word);
  end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
  checks++;
  if (!word[BL2_STATUS_LINK_UP_LSB]) begin
    failures++;
    $display("FAIL link 0 of die 0 not up again after the loss");
  end

  // The line buffered before the loss may only be installed now, after link init.
  repeat (50) @(posedge clk);
  if (part == 2) begin
    @(negedge clk);
    release `CORU_INSTALL;
  end

  // Two TO_FRESP periods would show a resend that the home left unanswered.
  repeat (6500) @(posedge clk);
  count_co = 1'b0;

  checks++;
  if (co_sent - co_mark != 2) begin
    failures++;
    $display("FAIL die 0 sent the cast-out of line 0x%0h %0d times, expected once before the loss and once after link init",
             line, co_sent - co_mark);
  end
  checks++;
  if (co_answers != ((part == 3) ? 2 : 1)) begin
    failures++;
    $display("FAIL die 0 received %0d answers to the cast-out of line 0x%0h, expected %0d", co_answers, line,
             (part == 3) ? 2 : 1);
  end
  open_slots = $countones(`CORU_HOME.co_hold_valid);
  checks++;
  if (open_slots != 0 || `CORU_HOME.tag_empty !== 3'b111) begin
    failures++;
    $display("FAIL the home still holds %0d cast-out buffers (data tags queued per link empty %b) after link init",
             open_slots, `CORU_HOME.tag_empty);
  end
  checks++;
  if (`CORU_SEND.co_busy != '0) begin
    failures++;
    $display("FAIL die 0 still has a cast-out open (%b) after link init", `CORU_SEND.co_busy);
  end

  // leave the partition state on both dies, then read the line on both
  for (int d = 0; d < DIES; d++)
    apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
  fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  end

  // BUFFERS FULL
  // Five changed lines of die 0, each alone in its set, are cast out by deletes of their ways
  // while the home's install passes are held, so the fifth finds every buffer taken and is
  // refused until the hold ends. Every refused cast-out must be sent again and installed, and
  // both dies must read the stored bytes.
  if (part == 4) begin : buffers_full
    localparam int LINES = 5;
    line_t lines[LINES];
    apb_write(0, BL2_REG_TO_FRESP, 32'd3000);
    @(negedge clk);
    force `CORU_INSTALL = 1'b0;
    for (int k = 0; k < LINES; k++) begin
      lines[k] = line_in_set(1, 0, 2 + k, 960 + k);
      mem_poke(lines[k]);
      fetch(0, 0, CMD_FETCH_EX, lines[k], ST_GRANT_EX, 1'b1);
      store(0, 0, lines[k], 1'(k), 32'hF0F0_0F0F, {8{32'hCA57_0000 | 32'(k)}});
    end
    for (int k = 0; k < LINES; k++) begin
      co_mark = co_sent;
      for (int way = 0; way < WAYS; way++) begin
        apb_write(0, BL2_REG_DEL_CTRL, (32'h1 << BL2_DEL_START_BIT) | (32'(2 + k) << BL2_DEL_SET_LSB) | 32'(way));
        waited = 0;
        do begin
          repeat (10) @(posedge clk);
          waited += 10;
          apb_read(0, BL2_REG_STATUS, word);
        end while (!word[BL2_STATUS_DEL_DONE_BIT] && waited < 4000);
        if (co_sent != co_mark) break;
      end
      checks++;
      if (co_sent == co_mark) begin
        failures++;
        $display("FAIL no line delete on die 0 sent the cast-out of line 0x%0h", lines[k]);
      end
    end
    waited = 0;
    while (co_refusals == 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    repeat (500) @(posedge clk);
    @(negedge clk);
    release `CORU_INSTALL;
    waited = 0;
    while ((`CORU_SEND.co_busy != '0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    count_co = 1'b0;
    checks++;
    if (`CORU_SEND.co_busy != '0) begin
      failures++;
      $display("FAIL die 0 still has cast-outs open (%b) %0d cycles after the home's hold ended",
               `CORU_SEND.co_busy, waited);
    end
    checks++;
    if (co_refusals == 0) begin
      failures++;
      $display("FAIL the home refused none of the cast-outs with its buffers full");
    end
    $display("tb_fabric: %0d cast-outs sent, %0d refused, %0d answers", co_sent, co_refusals, co_answers);
    for (int k = 0; k < LINES; k++) begin
      fetch(1, 1, CMD_FETCH_RO, lines[k], ST_GRANT_RO, 1'b1);
      fetch(0, 1, CMD_FETCH_RO, lines[k], ST_GRANT_RO, 1'b1);
    end
    open_slots = $countones(`CORU_HOME.co_hold_valid);
    checks++;
    if (open_slots != 0) begin
      failures++;
      $display("FAIL the home still holds %0d cast-out buffers", open_slots);
    end
  end

  // LOCAL TRACKER AT THE INSTALL PASS
  // The home changes a line and die 0 reads it, which moves the changed master to die 0 and
  // leaves the home a read-only copy, in a full set where it is the least recently used way. While die 0's cast-out of the line is held at the home, a miss
  // of the home into that set chooses the copy as its victim and waits 800 cycles for memory.
  // The install pass, let go meanwhile, meets the miss and is refused. The cast-out must be sent
  // again and end in memory once the miss has evicted the copy, and both dies must read the
  // stored bytes.
  if (part == 5) begin : local_tracker
    line_t other;
    line_t victim_line;
    bit read_done;
    apb_write(0, BL2_REG_TO_FRESP, 32'd3000);
    line = line_in_set(1, 0, 7, 990);
    mem_poke(line);
    fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(1, 0, line, 1'b1, 32'h00FF_FF00, {8{32'h1D1E_0005}});
    fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    for (int i = 0; i < WAYS - 1; i++) begin
      other = line_in_set(1, 0, 7, 991 + i);
      mem_poke(other);
      fetch(1, i % CORES, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
    end
    @(negedge clk);
    force `CORU_INSTALL = 1'b0;
    co_mark = co_sent;
    for (int way = 0; way < WAYS; way++) begin
      apb_write(0, BL2_REG_DEL_CTRL, (32'h1 << BL2_DEL_START_BIT) | (32'd7 << BL2_DEL_SET_LSB) | 32'(way));
      waited = 0;
      do begin
        repeat (10) @(posedge clk);
        waited += 10;
        apb_read(0, BL2_REG_STATUS, word);
      end while (!word[BL2_STATUS_DEL_DONE_BIT] && waited < 4000);
      if (co_sent != co_mark) break;
    end
    checks++;
    if (co_sent == co_mark) begin
      failures++;
      $display("FAIL no line delete on die 0 sent the cast-out of line 0x%0h", line);
    end
    victim_line = line_in_set(1, 0, 7, 1010);
    mem_poke(victim_line);
    g_die[1].u_mem.set_read_delay(victim_line, 800);
    read_done = 1'b0;
    fork
      begin
        fetch(1, 0, CMD_FETCH_RO, victim_line, ST_GRANT_RO, 1'b1);
        read_done = 1'b1;
      end
    join_none
    repeat (150) @(posedge clk);
    @(negedge clk);
    release `CORU_INSTALL;
    wait (read_done);
    waited = 0;
    while ((`CORU_SEND.co_busy != '0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    count_co = 1'b0;
    checks++;
    if (`CORU_SEND.co_busy != '0) begin
      failures++;
      $display("FAIL die 0 still has its cast-out open %0d cycles after the home's miss ended", waited);
    end
    checks++;
    if (co_refusals == 0) begin
      failures++;
      $display("FAIL the home did not refuse the cast-out whose install pass met its own miss");
    end
    $display("tb_fabric: %0d cast-outs sent, %0d refused, %0d answers", co_sent - co_mark, co_refusals, co_answers);
    fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    open_slots = $countones(`CORU_HOME.co_hold_valid);
    checks++;
    if (open_slots != 0) begin
      failures++;
      $display("FAIL the home still holds %0d cast-out buffers", open_slots);
    end
  end

  // SEND LIMIT
  // The home holds its install passes, so die 0's cast-out gets no answer. With TO_FRESP at 600
  // and LIMITS.REJECT at 2 it is sent three times, and at the next expiry die 0 gives it up: one
  // requester code 11 event, the link taken through init, both dies in the partition state, no
  // cast-out left open at either end, and the home's read of the line answered POISON. The
  // home's memory keeps the value from before die 0's store.
  if (part == 6) begin : send_limit
    int unsigned limit_events;
    ldata_t old_value;
    limit_events = 0;
    fork
      forever begin
        @(posedge clk);
        if (`CORU_SEND.freq_evt_valid && (`CORU_SEND.freq_evt_code == 8'd11)) limit_events++;
      end
    join_none
    line = line_in_set(1, 0, CO_SET, 906);
    mem_poke(line);
    old_value = image(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b0, 32'h0000_FFFF, {8{32'h1D1E_0006}});
    apb_write(0, BL2_REG_TO_FRESP, 32'd600);
    apb_write(0, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FFFF) | (32'd200 << BL2_LIMITS_BACKOFF_LSB) | 32'd2);
    @(negedge clk);
    force `CORU_INSTALL = 1'b0;
    co_mark = co_sent;
    for (int way = 0; way < WAYS; way++) begin
      apb_write(0, BL2_REG_DEL_CTRL, (32'h1 << BL2_DEL_START_BIT) | (32'(CO_SET) << BL2_DEL_SET_LSB) | 32'(way));
      waited = 0;
      do begin
        repeat (10) @(posedge clk);
        waited += 10;
        apb_read(0, BL2_REG_STATUS, word);
      end while (!word[BL2_STATUS_DEL_DONE_BIT] && waited < 4000);
      if (co_sent != co_mark) break;
    end
    waited = 0;
    while (limit_events == 0 && waited < 8000) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    @(negedge clk);
    release `CORU_INSTALL;
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
    repeat (1500) @(posedge clk);
    count_co = 1'b0;

    checks++;
    if (limit_events != 1 || co_sent - co_mark != 3) begin
      failures++;
      $display("FAIL die 0 sent the cast-out of line 0x%0h %0d times and logged %0d give-ups, expected 3 and 1",
               line, co_sent - co_mark, limit_events);
    end
    checks++;
    if (`CORU_SEND.co_busy != '0 || $countones(`CORU_HOME.co_hold_valid) != 0) begin
      failures++;
      $display("FAIL a cast-out is still open after the give-up (sender %b, home buffers %0d)", `CORU_SEND.co_busy,
               $countones(`CORU_HOME.co_hold_valid));
    end
    for (int d = 0; d < DIES; d++) begin
      apb_read(d, BL2_REG_STATUS, word);
      checks++;
      if (!word[BL2_STATUS_PARTITION_BIT] || !word[BL2_STATUS_LINK_UP_LSB + LINK_OF[d]]) begin
        failures++;
        $display("FAIL die %0d STATUS %h after the give-up, expected the partition state and the link up", d, word);
      end
    end
    fetch(1, 0, CMD_FETCH_RO, line, ST_POISON, 1'b0);
    checks++;
    if (g_die[1].u_mem.peek(line) != old_value) begin
      failures++;
      $display("FAIL die 1 memory holds %h for line 0x%0h after the give-up, expected the older %h",
               g_die[1].u_mem.peek(line)[63:0], line, old_value[63:0]);
    end
    apb_write(0, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FF00) | (32'd200 << BL2_LIMITS_BACKOFF_LSB));
    for (int d = 0; d < DIES; d++)
      apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
  end

`undef CORU_HOME
`undef CORU_SEND
`undef CORU_INSTALL

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
