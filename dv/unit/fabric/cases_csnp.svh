// SNOOPER CONTAINMENT
// Run with +csnp in place of the plain sequence. Die 0 is the snooper and die 1 the requester,
// except in the read-only case, where the roles swap. The bench's own model gives every expected value: the query limit, time-outs and
// credits it programs, the message fields of the specification and the stored line values.
if ($test$plusargs("csnp")) begin : csnp
  localparam logic [2:0] R2_FRESP = 3'd3;
  localparam logic [2:0] R2_QUERY = 3'd5;
  localparam logic [2:0] R2_CRESP = 3'd2;
  localparam logic [2:0] R2_PRESP = 3'd1;
  localparam int QUERIES = 3;
  localparam int TO_CRESP = 100;
  localparam int TO_SNP = 1000;
  localparam int SNP_CREDITS = 24;
  line_t line;
  int slice;
  int unsigned queries_seen;
  int unsigned fresp_seen;
  int unsigned presp_seen;
  int unsigned cresp_hidden;
  int unsigned count_before;
  int unsigned count_after;
  int unsigned bcast_before;
  int unsigned xi_seen;
  bit read_done;
  bit hide_cresp;
  int snooper;
  bit watch;
  bit watch_all;
  logic [7:0] watch_adr;
  logic [63:0] hidden_payload;
  logic [31:0] word;

  // WIRE WATCH
  // Queries, final and partial responses that the snooper die sends for the other die's
  // requests with the watched line bits, or for any line while watch_all is set.
  fork
    forever begin
      @(posedge clk);
      if (watch && tx_r2_valid[snooper][LINK_OF[snooper]] &&
          (tx_r2_data[snooper][LINK_OF[snooper]*64+8+:2] == 2'(1 - snooper)) &&
          (watch_all || (tx_r2_data[snooper][LINK_OF[snooper]*64+18+:8] == watch_adr))) begin
        case (tx_r2_hdr[snooper][LINK_OF[snooper]*FH+:3])
          R2_QUERY: queries_seen++;
          R2_FRESP: fresp_seen++;
          R2_PRESP: presp_seen++;
          default: ;
        endcase
      end
    end
  join_none

  // COMBINED RESPONSE HIDER
  // While hide_cresp is set, combined responses for the watched line bits are taken from the
  // snooper die's link in slice 0 and never reach its snooper.
  fork
    forever begin
      @(negedge clk);
      if (hide_cresp && snooper == 0 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_valid[0] === 1'b1 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_type[2:0] == R2_CRESP &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[9:8] == 2'd1 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[25:18] == watch_adr) begin
        hidden_payload = g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[63:0];
        cresp_hidden++;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid = '0;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready = '1;
        @(negedge clk);
        release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid;
        release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready;
      end
      if (hide_cresp && snooper == 1 &&
          g_die[1].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_valid[2] === 1'b1 &&
          g_die[1].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_type[8:6] == R2_CRESP &&
          g_die[1].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[128+8+:2] == 2'd0 &&
          g_die[1].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[128+18+:8] == watch_adr) begin
        cresp_hidden++;
        force g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid = '0;
        force g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready = '1;
        @(negedge clk);
        release g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid;
        release g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready;
      end
    end
  join_none

  // XIs offered to core 0 of die 1
  fork
    forever begin
      @(posedge clk);
      if (xi_valid[1][0]) xi_seen++;
    end
  join_none

  slice = 0;
  snooper = 0;
  watch = 1'b0;
  watch_all = 1'b0;
  hide_cresp = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    apb_write(d, BL2_REG_TO_CRESP, TO_CRESP);
    apb_write(d, BL2_REG_TO_SNP, TO_SNP);
    apb_write(d, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'hFF00_FF00) | (32'd200 << BL2_LIMITS_BACKOFF_LSB) |
                                 (32'(QUERIES) << 24));
  end

  // MISSING COMBINED RESPONSE AFTER IM DATA
  // Die 0 owns a changed line of its own memory. Die 1 reads it, die 0 demotes its owner and
  // sends the data, and the combined response is hidden from die 0. Die 0 must query exactly
  // QUERIES times, give up, invalidate its copy, write the line to memory poisoned and log fsnp
  // code 2 once. Die 1 has its data already.
  line = line_at(0, slice, 110);
  mem_poke(line);
  fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
  store(0, 0, line, 1'b0, 32'h00FF_00FF, {8{32'h5A0F_0001}});
  apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
  apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
  count_before = word;
  watch_adr = line[7:0];
  queries_seen = 0;
  fresp_seen = 0;
  cresp_hidden = 0;
  watch = 1'b1;
  hide_cresp = 1'b1;
  fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  repeat (TO_CRESP * (QUERIES + 2) + 200) @(posedge clk);
  hide_cresp = 1'b0;

  checks++;
  if (cresp_hidden == 0) begin
    failures++;
    $display("FAIL no combined response of die 1 for line 0x%0h reached die 0's link to be hidden", line);
  end
  checks++;
  if (queries_seen != QUERIES) begin
    failures++;
    $display("FAIL die 0 sent %0d queries for the hidden combined response, expected %0d", queries_seen, QUERIES);
  end
  checks++;
  if (fresp_seen != 0) begin
    failures++;
    $display("FAIL die 0 sent %0d final responses with no combined response", fresp_seen);
  end
  apb_read(0, BL2_REG_LOG_STATUS, word);
  checks++;
  if (!word[BL2_LOG_VALID_BIT] || word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FSNP || word[BL2_LOG_CODE_LSB+:8] != 8'd2) begin
    failures++;
    $display("FAIL die 0 log valid %0b unit %0d code %0d, expected a time-out after IM data (unit 7, code 2)",
             word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
  end
  apb_read(0, BL2_REG_LOG_ADDR_L, word);
  checks++;
  if (word != 32'({line, 6'd0})) begin
    failures++;
    $display("FAIL die 0 logged address %h, expected %h", word, 32'({line, 6'd0}));
  end
  apb_read(0, BL2_REG_LOG_SYND, word);
  checks++;
  if (word[3:0] != {2'd1, 2'(LINK_OF[0])}) begin
    failures++;
    $display("FAIL die 0 logged syndrome %h, expected link %0d and remote die 1", word[15:0], LINK_OF[0]);
  end
  apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
  count_after = word;
  checks++;
  if (count_after != count_before + 1) begin
    failures++;
    $display("FAIL die 0 counted %0d snooper events for the time-out, expected 1", count_after - count_before);
  end
  checks++;
  if (!(g_die[0].u_mem.poisoned.exists(line) && g_die[0].u_mem.poisoned[line])) begin
    failures++;
    $display("FAIL die 0 memory does not hold line 0x%0h poisoned after the snooper gave up", line);
  end

  // LATE COMBINED RESPONSE
  // Die 1 still waits for die 0's final response and resends the combined response after
  // TO_FRESP. The resend reaches a snooper that no longer tracks it, which answers with a final
  // response again and logs fsnp code 3.
  apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
  fresp_seen = 0;
  repeat (BL2_TO_FRESP_RESET + 400) @(posedge clk);
  checks++;
  if (fresp_seen != 1) begin
    failures++;
    $display("FAIL die 0 answered the late combined response with %0d final responses, expected 1", fresp_seen);
  end
  apb_read(0, BL2_REG_LOG_STATUS, word);
  checks++;
  if (!word[BL2_LOG_VALID_BIT] || word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FSNP || word[BL2_LOG_CODE_LSB+:8] != 8'd3) begin
    failures++;
    $display("FAIL die 0 log valid %0b unit %0d code %0d after the late combined response, expected unit 7 code 3",
             word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
  end

  // die 0 gave its copy up, so its own read broadcasts and takes the line from die 1
  bcast_before = n_bcast[0];
  fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  checks++;
  if (n_bcast[0] == bcast_before) begin
    failures++;
    $display("FAIL die 0 read line 0x%0h with no broadcast, so it kept its copy after giving up", line);
  end

  // STRAY AND DUPLICATE COMBINED RESPONSES
  // A copy of the hidden combined response is put on die 0's snooper input twice more, with its
  // own line bits and then with line bits of another line. Neither matches a tracker. The first
  // is answered with a final response again; each is logged.
  repeat (200) @(posedge clk);
  for (int copy = 0; copy < 2; copy++) begin
    logic [63:0] payload;
    payload = hidden_payload;
    if (copy == 1) payload[25:18] = payload[25:18] ^ 8'h40;
    watch_adr = payload[25:18];
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    count_before = word;
    fresp_seen = 0;
    @(negedge clk);
    force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid = 3'b001;
    force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_type = {3'd0, 3'd0, R2_CRESP};
    force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_data = {64'd0, 64'd0, payload};
    @(negedge clk);
    release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid;
    release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_type;
    release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_data;
    repeat (100) @(posedge clk);
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    checks++;
    if (word != count_before + 1) begin
      failures++;
      $display("FAIL die 0 counted %0d snooper events for stray combined response %0d, expected 1", word - count_before,
               copy);
    end
    checks++;
    if (fresp_seen != 1) begin
      failures++;
      $display("FAIL die 0 answered stray combined response %0d with %0d final responses, expected 1", copy,
               fresp_seen);
    end
  end
  watch = 1'b0;

  // MISSING COMBINED RESPONSE AFTER IM DATA OF A LINE HOMED ON THE REQUESTER
  // Die 0 owns a changed line homed on die 1, and die 1 reads it with the combined response
  // hidden from die 0. Die 0 gives up and sends die 1 its poisoned write-back as a cast-out
  // marked as such. Die 1 holds it until its own request has given up die 0's final response
  // (two resends of the combined response, each after TO_FRESP), and die 0 sends it again after
  // its own TO_FRESP meanwhile. Die 1 applied its combined response and is master of the line,
  // so it must answer FR_CO_INSTALL once and drop the write-back: its memory stays unpoisoned
  // and its copy keeps die 0's store.
  begin
    int unsigned writebacks_seen;
    int unsigned poisoned_tags_seen;
    int unsigned install_answers_seen;
    bit watch_co;
    line = line_at(1, slice, 112);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b1, 32'hFF00_00FF, {8{32'h3C5A_0002}});
    writebacks_seen = 0;
    poisoned_tags_seen = 0;
    install_answers_seen = 0;
    watch_co = 1'b1;
    fork
      while (watch_co) begin
        @(posedge clk);
        if (tx_r1_valid[0][LINK_OF[0]] && tx_r1_hdr[0][LINK_OF[0]*FH+:3] == 3'd2 &&
            tx_r1_data[0][LINK_OF[0]*256+25+:42] == line && tx_r1_data[0][LINK_OF[0]*256+21])
          writebacks_seen++;
        if (tx_r2_valid[0][LINK_OF[0]] && tx_r2_hdr[0][LINK_OF[0]*FH+:3] == 3'd4 &&
            tx_r2_data[0][LINK_OF[0]*64+28+:4] == 4'd1 && tx_r2_data[0][LINK_OF[0]*64+18+:8] == line[7:0] &&
            tx_r2_data[0][LINK_OF[0]*64+40])
          poisoned_tags_seen++;
        if (tx_r2_valid[1][LINK_OF[1]] && tx_r2_hdr[1][LINK_OF[1]*FH+:3] == R2_FRESP &&
            tx_r2_data[1][LINK_OF[1]*64+8+:2] == 2'd0 && tx_r2_data[1][LINK_OF[1]*64+18+:8] == line[7:0] &&
            tx_r2_data[1][LINK_OF[1]*64+28+:4] == 4'd1)
          install_answers_seen++;
      end
    join_none
    watch_adr = line[7:0];
    cresp_hidden = 0;
    hide_cresp = 1'b1;
    fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    repeat (TO_CRESP * (QUERIES + 2) + 600) @(posedge clk);
    hide_cresp = 1'b0;
    for (int waited = 0; waited < 4 * BL2_TO_FRESP_RESET && install_answers_seen == 0; waited++) @(posedge clk);
    repeat (100) @(posedge clk);
    watch_co = 1'b0;

    checks++;
    if (cresp_hidden == 0 || writebacks_seen == 0 || poisoned_tags_seen != writebacks_seen ||
        install_answers_seen != 1) begin
      failures++;
      $display("FAIL remote-home give-up: %0d combined responses hidden, %0d marked cast-outs from die 0 (expected 1 or more), %0d poisoned cast-out data tags (expected one each), %0d FR_CO_INSTALL answers from die 1 (expected 1)",
               cresp_hidden, writebacks_seen, poisoned_tags_seen, install_answers_seen);
    end
    checks++;
    if (g_die[1].u_mem.poisoned.exists(line) && g_die[1].u_mem.poisoned[line]) begin
      failures++;
      $display("FAIL die 1 memory holds line 0x%0h poisoned, although die 1 is master of it", line);
    end
    fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  end

  // READ-ONLY COPY AFTER AN EXCLUSIVE REQUEST
  // Die 1 reads a line of its own memory and die 0 then reads it, so die 0 is the master and
  // die 1 keeps MC_RO with core 0's copy. Die 0 upgrades, die 1 answers RO Hit and XI Sent, and
  // the combined response is hidden from die 1. Die 1 must XI its core, query, give up and
  // invalidate its copy, so that its own read then broadcasts. Die 0's exclusive grant waits
  // for die 1's final response, which comes only for the resent combined response.
  line = line_at(1, slice, 130);
  mem_poke(line);
  fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  repeat (100) @(posedge clk);
  apb_write(1, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
  snooper = 1;
  watch_adr = line[7:0];
  watch_all = 1'b0;
  queries_seen = 0;
  fresp_seen = 0;
  cresp_hidden = 0;
  xi_seen = 0;
  watch = 1'b1;
  hide_cresp = 1'b1;
  fork
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    begin
      repeat (TO_CRESP * (QUERIES + 2) + 400) @(posedge clk);
      hide_cresp = 1'b0;
      checks++;
      if (cresp_hidden == 0 || queries_seen != QUERIES || fresp_seen != 0) begin
        failures++;
        $display("FAIL die 1 as read-only snooper: %0d combined responses hidden, %0d queries (expected %0d), %0d final responses (expected 0)",
                 cresp_hidden, queries_seen, QUERIES, fresp_seen);
      end
      checks++;
      if (xi_seen == 0) begin
        failures++;
        $display("FAIL die 1 core 0 was not cross-interrogated for die 0's exclusive request");
      end
      apb_read(1, BL2_REG_LOG_STATUS, word);
      checks++;
      if (!word[BL2_LOG_VALID_BIT] || word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FSNP || word[BL2_LOG_CODE_LSB+:8] != 8'd1) begin
        failures++;
        $display("FAIL die 1 log valid %0b unit %0d code %0d, expected a released time-out (unit 7, code 1)",
                 word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
      end
      bcast_before = n_bcast[1];
      read_done = 1'b0;
      fork
        begin
          fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
          read_done = 1'b1;
        end
      join_none
      repeat (300) @(posedge clk);
      checks++;
      if (n_bcast[1] == bcast_before) begin
        failures++;
        $display("FAIL die 1 read line 0x%0h with no broadcast, so it kept its read-only copy after giving up", line);
      end
    end
  join
  wait (read_done);
  checks++;
  if (fresp_seen != 1) begin
    failures++;
    $display("FAIL die 1 answered the resent combined response with %0d final responses, expected 1", fresp_seen);
  end
  watch = 1'b0;
  snooper = 0;

  // DOWNED DIE WITH SNOOPS QUEUED
  // Die 0's snoop queue is held while both cores of die 1 miss on lines of its own memory, so
  // the two snoops wait in the queue. Die 0 then resets its link. The queue must empty, no
  // partial response for those broadcasts may cross the link once it is up again, die 1's
  // requests complete on their own, and link init gives die 1 its SNP_CRD credits back.
  begin
    line_t lines[2];
    bit up;
    int waited;
    for (int c = 0; c < CORES; c++) begin
      lines[c] = line_at(1, slice, 120 + c);
      mem_poke(lines[c]);
    end
    force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_pass.all_room = 1'b0;
    // The reset with the enable still set is an unplanned loss at both dies, so the two
    // fills from die 1's memory that complete after it are answered POISON.
    fork
      fetch(1, 0, CMD_FETCH_RO, lines[0], ST_POISON, 1'b0);
      fetch(1, 1, CMD_FETCH_RO, lines[1], ST_POISON, 1'b0);
      begin
        waited = 0;
        while (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.u_order.count < 2 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        checks++;
        if (waited >= 2000) begin
          failures++;
          $display("FAIL die 0 queued %0d snoops of die 1, expected 2",
                   g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.u_order.count);
        end
        watch_all = 1'b1;
        presp_seen = 0;
        apb_write(0, BL2_REG_LINK_CTRL, (32'h1 << 0) | (32'h1 << 8));
        repeat (20) @(posedge clk);
        checks++;
        if (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.u_order.count != 0) begin
          failures++;
          $display("FAIL die 0 still holds %0d snoops of its downed neighbour",
                   g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.u_order.count);
        end
        release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_pass.all_room;
        apb_write(0, BL2_REG_LINK_CTRL, 32'h1 << 0);
      end
    join
    watch = 1'b1;
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
    checks++;
    if (!word[BL2_STATUS_LINK_UP_LSB]) begin
      failures++;
      $display("FAIL link between die 0 and die 1 not up again after %0d cycles", waited);
    end
    repeat (500) @(posedge clk);
    watch = 1'b0;
    checks++;
    if (presp_seen != 0) begin
      failures++;
      $display("FAIL die 0 sent %0d partial responses for snoops queued before its link went down", presp_seen);
    end
    checks++;
    if (g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.u_trk.credit_q[LINK_OF[1]] != SNP_CREDITS) begin
      failures++;
      $display("FAIL die 1 holds %0d snoop credits toward die 0 after link init, expected %0d",
               g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.u_trk.credit_q[LINK_OF[1]], SNP_CREDITS);
    end

    // the fabric serves a read across the link again once software leaves the partition state
    for (int d = 0; d < 2; d++)
      apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    line = line_at(1, slice, 122);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  end

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
