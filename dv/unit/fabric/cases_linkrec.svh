// LINK RECOVERY AND REQUESTER QUERY CASES
// Run with +linkrec in place of the plain sequence, +linkrec_part=1 for the requester's answer to
// queries, +linkrec_part=2 for the lost-credit check, +linkrec_part=3 for a link lost with data
// owed and +linkrec_part=4 for a lost answer to a cast-out. Expected values come from the bench's
// own reading of the protocol: one hidden combined response costs the snooper exactly one query,
// the requester's resend completes the snoop, a credit is lost exactly when a request gives up on
// a final response, a fill whose source or home is cut off, or that is made in the partition
// state, is answered POISON, and one lost cast-out answer costs exactly one more send.
if ($test$plusargs("linkrec")) begin : linkrec
  localparam logic [2:0] R2_CRESP = 3'd2;
  localparam logic [2:0] R2_FRESP = 3'd3;
  localparam logic [2:0] R2_QUERY = 3'd5;
  localparam int TO_CRESP = 100;
  localparam int TO_SNP = 1000;
  localparam int QUERIES = 3;
  int part;
  line_t line;
  int hide_left;  // combined responses still to hide from die 0's snooper
  int unsigned hidden;
  int unsigned queries_seen;
  int unsigned fresp_seen;
  int unsigned bcast_before;
  int unsigned count_before;
  int unsigned count_after;
  bit watch;
  logic [7:0] watch_adr;
  logic [31:0] word;
  logic [63:0] query;

`define LREC_SLICE0(d) g_die[d].u_dut.u_die.g_slice[0].u_slice
`define LREC_FREQ0 g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq

  part = 1;
  void'($value$plusargs("linkrec_part=%d", part));
  hide_left = 0;
  hidden = 0;
  watch = 1'b0;
  watch_adr = '0;

  // WIRE WATCH
  // Queries and final responses that die 0 sends for die 1's requests with the watched line bits
  fork
    forever begin
      @(posedge clk);
      if (watch && tx_r2_valid[0][LINK_OF[0]] && (tx_r2_data[0][LINK_OF[0]*64+8+:2] == 2'd1) &&
          (tx_r2_data[0][LINK_OF[0]*64+18+:8] == watch_adr)) begin
        case (tx_r2_hdr[0][LINK_OF[0]*FH+:3])
          R2_QUERY: queries_seen++;
          R2_FRESP: fresp_seen++;
          default: ;
        endcase
      end
    end
  join_none

  // COMBINED RESPONSE HIDER
  // The next hide_left combined responses for the watched line bits are taken from die 0's
  // link in slice 0 and never reach its snooper.
  fork
    forever begin
      @(negedge clk);
      if ((hide_left > 0) && `LREC_SLICE0(0).lnk_r2_dlv_valid[0] === 1'b1 &&
          `LREC_SLICE0(0).lnk_r2_dlv_type[2:0] == R2_CRESP &&
          `LREC_SLICE0(0).lnk_r2_dlv_data[9:8] == 2'd1 &&
          `LREC_SLICE0(0).lnk_r2_dlv_data[25:18] == watch_adr) begin
        hide_left--;
        hidden++;
        force `LREC_SLICE0(0).g_fabric.u_fsnp.mux_snp_r2_dlv_valid = '0;
        force `LREC_SLICE0(0).g_fabric.snp_r2_dlv_ready = '1;
        @(negedge clk);
        release `LREC_SLICE0(0).g_fabric.u_fsnp.mux_snp_r2_dlv_valid;
        release `LREC_SLICE0(0).g_fabric.snp_r2_dlv_ready;
      end
    end
  join_none

  for (int d = 0; d < DIES; d++) begin
    apb_write(d, BL2_REG_TO_CRESP, TO_CRESP);
    apb_write(d, BL2_REG_TO_SNP, TO_SNP);
    apb_write(d, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'hFF00_FF00) | (32'd200 << BL2_LIMITS_BACKOFF_LSB) |
                                 (32'(QUERIES) << 24));
  end

  if (part == 1) begin : query_answer
    // QUERY ANSWERED WITH THE COMBINED RESPONSE
    // Die 0 owns a changed line of its own memory and die 1 reads it. Die 0 sends the data and
    // the first combined response is hidden from it. Die 0 queries once after TO_CRESP, die 1
    // resends the combined response, and die 0 applies it: it keeps the line read-only, logs
    // nothing, writes nothing poisoned and sends one final response.
    line = line_at(0, 0, 130);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b0, 32'h0F0F_00FF, {8{32'h0E11_0001}});
    for (int d = 0; d < DIES; d++) apb_write(d, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    watch_adr = line[7:0];
    queries_seen = 0;
    fresp_seen = 0;
    watch = 1'b1;
    hide_left = 1;
    fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    repeat (TO_SNP + 400) @(posedge clk);
    watch = 1'b0;

    checks++;
    if (hidden != 1) begin
      failures++;
      $display("FAIL %0d combined responses hidden from die 0, expected 1", hidden);
    end
    checks++;
    if (queries_seen != 1) begin
      failures++;
      $display("FAIL die 0 sent %0d queries for one hidden combined response, expected 1", queries_seen);
    end
    checks++;
    if (fresp_seen != 1) begin
      failures++;
      $display("FAIL die 0 sent %0d final responses after the resent combined response, expected 1", fresp_seen);
    end
    for (int d = 0; d < DIES; d++) begin
      apb_read(d, BL2_REG_LOG_STATUS, word);
      checks++;
      if (word[BL2_LOG_VALID_BIT]) begin
        failures++;
        $display("FAIL die %0d logged unit %0d code %0d while a query was answered", d,
                 word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
      end
    end
    checks++;
    if (g_die[0].u_mem.poisoned.exists(line) && g_die[0].u_mem.poisoned[line]) begin
      failures++;
      $display("FAIL die 0 memory holds line 0x%0h poisoned although its snoop was completed", line);
    end

    // die 0 applied the combined response and kept a read-only copy, so it reads with no broadcast
    bcast_before = n_bcast[0];
    fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    checks++;
    if (n_bcast[0] != bcast_before) begin
      failures++;
      $display("FAIL die 0 broadcast to read line 0x%0h, which it should still hold read-only", line);
    end

    // QUERY FOR A REQUEST NOT TRACKED
    // A query naming tracker 5 of die 0's slice 0, which is idle, is given to die 0's requester
    // as if from die 1. It is discarded and logged as fsnp code 4 with link 0, die 1 and its
    // sequence number.
    repeat (200) @(posedge clk);
    apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    count_before = word;
    query = '0;
    query[9:0] = {2'd0, 2'd0, 6'd5};
    query[17:10] = 8'h77;
    query[25:18] = 8'h3C;
    query[27:26] = 2'd1;
    @(negedge clk);
    while (`LREC_FREQ0.mux_frq_r2_dlv_valid[0]) @(negedge clk);
    force `LREC_FREQ0.mux_frq_r2_dlv_valid = 3'b001;
    force `LREC_FREQ0.mux_r2_dlv_type = {6'd0, R2_QUERY};
    force `LREC_FREQ0.mux_r2_dlv_data = {128'd0, query};
    @(negedge clk);
    release `LREC_FREQ0.mux_frq_r2_dlv_valid;
    release `LREC_FREQ0.mux_r2_dlv_type;
    release `LREC_FREQ0.mux_r2_dlv_data;
    repeat (50) @(posedge clk);
    apb_read(0, BL2_REG_LOG_STATUS, word);
    checks++;
    if (!word[BL2_LOG_VALID_BIT] || word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FSNP || word[BL2_LOG_CODE_LSB+:8] != 8'd4) begin
      failures++;
      $display("FAIL die 0 log valid %0b unit %0d code %0d after a stray query, expected unit 7 code 4",
               word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
    end
    apb_read(0, BL2_REG_LOG_SYND, word);
    checks++;
    if (word[15:0] != {8'h77, 4'd0, 2'd1, 2'(LINK_OF[0])}) begin
      failures++;
      $display("FAIL die 0 logged syndrome %h for the stray query, expected %h", word[15:0],
               {8'h77, 4'd0, 2'd1, 2'(LINK_OF[0])});
    end
    apb_read(0, BL2_REG_LOG_ADDR_L, word);
    checks++;
    if (word != 32'd0) begin
      failures++;
      $display("FAIL die 0 logged address %h for the stray query, expected 0", word);
    end
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    count_after = word;
    checks++;
    if (count_after != count_before + 1) begin
      failures++;
      $display("FAIL die 0 counted %0d snooper events for one stray query, expected 1", count_after - count_before);
    end
  end

  if (part == 2) begin : lost_credits
    // LOST SNOOP CREDITS
    // Die 0 is given two snoop credits per slice toward die 1 through a planned removal and
    // re-enable of the link on both dies. Two reads of lines homed on die 1 then each lose die 1's
    // final response and both resends, so each completes after TO_FRESP with its credit owed.
    // After the first, one credit is left and nothing is re-initialised. After the second, the
    // requester logs code 9 once and takes the link through init, which is an unplanned loss at
    // both ends. Both credits are back after init, and once software leaves the partition state
    // a read across the link is served again.
    localparam int CREDITS = 2;
    localparam int TO_FRESP = 600;
    int unsigned lost_events;
    int unsigned downs;
    logic [15:0] lost_syndrome;
    logic up_before;
    int waited;

    lost_events = 0;
    downs = 0;
    lost_syndrome = '0;
    up_before = 1'b1;
    fork
      forever begin
        @(posedge clk);
        if (`LREC_FREQ0.freq_evt_valid && (`LREC_FREQ0.freq_evt_code == 8'd9)) begin
          lost_events++;
          lost_syndrome = `LREC_FREQ0.freq_evt_syndrome;
        end
        if (up_before && !g_die[0].u_dut.u_die.lnk_up[0]) downs++;
        up_before = g_die[0].u_dut.u_die.lnk_up[0];
      end
    join_none

    // planned removal on both dies, then two credits at die 0
    apb_write(0, BL2_REG_LINK_CTRL, 32'h0);
    apb_write(1, BL2_REG_LINK_CTRL, 32'h0);
    repeat (100) @(posedge clk);
    apb_write(0, BL2_REG_SNP_CRD, CREDITS);
    apb_write(0, BL2_REG_TO_FRESP, TO_FRESP);
    apb_write(0, BL2_REG_LINK_CTRL, 32'h1 << 0);
    apb_write(1, BL2_REG_LINK_CTRL, 32'h1 << 2);
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
    repeat (100) @(posedge clk);
    downs = 0;
    for (int d = 0; d < DIES; d++) apb_write(d, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    apb_read(0, BL2_REG_FATAL_CNT, word);
    count_before = word;
    checks++;
    if (`LREC_FREQ0.u_trk.credit_q[0] != CREDITS) begin
      failures++;
      $display("FAIL die 0 slice 0 holds %0d credits toward die 1 after link init, expected %0d",
               `LREC_FREQ0.u_trk.credit_q[0], CREDITS);
    end

    for (int loss = 1; loss <= CREDITS; loss++) begin
      line = line_at(1, 0, 140 + loss);
      mem_poke(line);
      drop_fresp = 3;
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      wait (drop_fresp == 0);
      // the give-up follows the last resend by one TO_FRESP at most
      repeat (TO_FRESP + 300) @(posedge clk);
      dropped_fresp = 0;
      checks++;
      if (loss < CREDITS) begin
        if (lost_events != 0 || downs != 0) begin
          failures++;
          $display("FAIL after %0d lost credit of %0d: %0d code-9 events and %0d link downs, expected none",
                   loss, CREDITS, lost_events, downs);
        end
        checks++;
        if (`LREC_FREQ0.u_trk.credit_q[0] != CREDITS - loss) begin
          failures++;
          $display("FAIL die 0 slice 0 holds %0d credits after %0d lost, expected %0d", `LREC_FREQ0.u_trk.credit_q[0],
                   loss, CREDITS - loss);
        end
      end
    end

    // every credit lost: one event, one re-init, and the credits reloaded
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
    repeat (100) @(posedge clk);
    checks++;
    if (lost_events != 1 || lost_syndrome[3:0] != {2'd1, 2'(LINK_OF[0])}) begin
      failures++;
      $display("FAIL die 0 logged %0d code-9 events (syndrome %h) after losing all %0d credits, expected 1 naming link 0 and die 1",
               lost_events, lost_syndrome, CREDITS);
    end
    checks++;
    if (downs != 1 || !word[BL2_STATUS_LINK_UP_LSB]) begin
      failures++;
      $display("FAIL link 0 of die 0 went down %0d times and is %s, expected one re-init and up", downs,
               word[BL2_STATUS_LINK_UP_LSB] ? "up" : "down");
    end
    checks++;
    if (`LREC_FREQ0.u_trk.credit_q[0] != CREDITS) begin
      failures++;
      $display("FAIL die 0 slice 0 holds %0d credits after the re-init, expected %0d", `LREC_FREQ0.u_trk.credit_q[0],
               CREDITS);
    end

    // The re-init is an unplanned loss on both dies: partition state and one fatal event at die 0.
    for (int d = 0; d < DIES; d++) begin
      apb_read(d, BL2_REG_STATUS, word);
      checks++;
      if (!word[BL2_STATUS_PARTITION_BIT]) begin
        failures++;
        $display("FAIL die %0d not in the partition state after the re-init", d);
      end
    end
    apb_read(0, BL2_REG_FATAL_CNT, word);
    count_after = word;
    checks++;
    if (count_after != count_before + 1) begin
      failures++;
      $display("FAIL die 0 counted %0d fatal events for the re-init, expected 1", count_after - count_before);
    end

    // leave the partition state, and a read across the link takes a credit again
    for (int d = 0; d < DIES; d++)
      apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    line = line_at(1, 0, 150);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    repeat (200) @(posedge clk);
    checks++;
    if (`LREC_FREQ0.u_trk.credit_q[0] != CREDITS) begin
      failures++;
      $display("FAIL die 0 slice 0 holds %0d credits after a read that completed, expected %0d",
               `LREC_FREQ0.u_trk.credit_q[0], CREDITS);
    end
  end

  if (part == 3) begin : owed_data
    // LINK DOWN WITH DATA OWED
    // Die 1 reads a changed line that a core of die 0 owns. Die 0's snoop tracker sends its data
    // tag, and the bench holds back its data message at the link multiplexer until the link has
    // been reset with its enable set. The tracker must skip the owed data, the multiplexer and
    // the requester of die 1 must hold no tag left over from before the loss, and after the clear
    // of the partition state reads in both directions take the right data.
    line_t other;
    int waited;
    bit read_done;

    line = line_at(0, 0, 160);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b1, 32'h00F0_0F00, {8{32'h0E11_0003}});
    force `LREC_SLICE0(0).g_fabric.g_mux[0].u_mux.snp_r1_valid = 1'b0;
    read_done = 0;
    fork
      begin
        fetch(1, 0, CMD_FETCH_RO, line, ST_POISON, 1'b0);
        read_done = 1;
      end
    join_none
    waited = 0;
    while (!`LREC_SLICE0(0).g_fabric.u_fsnp.u_send.tx_busy_q[0] && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!`LREC_SLICE0(0).g_fabric.u_fsnp.u_send.tx_busy_q[0]) begin
      failures++;
      $display("FAIL die 0 never offered the data message of line 0x%0h", line);
    end
    waited = 0;
    while (`LREC_SLICE0(1).g_fabric.u_freq.u_rx.dq_empty[LINK_OF[1]] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (`LREC_SLICE0(1).g_fabric.u_freq.u_rx.dq_empty[LINK_OF[1]]) begin
      failures++;
      $display("FAIL the data tag of line 0x%0h never reached die 1's requester", line);
    end

    // unplanned loss while the data message is owed
    apb_write(0, BL2_REG_LINK_CTRL, 32'h101);
    repeat (100) @(posedge clk);
    release `LREC_SLICE0(0).g_fabric.g_mux[0].u_mux.snp_r1_valid;
    apb_write(0, BL2_REG_LINK_CTRL, 32'h1);
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
    checks++;
    if (!word[BL2_STATUS_LINK_UP_LSB]) begin
      failures++;
      $display("FAIL link 0 of die 0 not up again after its reset");
    end
    wait (read_done);
    repeat (TO_SNP + 200) @(posedge clk);

    checks++;
    if (`LREC_SLICE0(0).g_fabric.g_mux[0].u_mux.order_empty !== 1'b1 ||
        `LREC_SLICE0(0).g_fabric.g_mux[0].u_mux.lock_q !== 1'b0 ||
        `LREC_SLICE0(0).g_fabric.u_fsnp.u_send.tx_busy_q[0] !== 1'b0) begin
      failures++;
      $display("FAIL die 0 slice 0 still owes data on link 0 after link init (tag order empty %b, lock %b, sending %b)",
               `LREC_SLICE0(0).g_fabric.g_mux[0].u_mux.order_empty, `LREC_SLICE0(0).g_fabric.g_mux[0].u_mux.lock_q,
               `LREC_SLICE0(0).g_fabric.u_fsnp.u_send.tx_busy_q[0]);
    end
    checks++;
    if (`LREC_SLICE0(1).g_fabric.u_freq.u_rx.dq_empty[LINK_OF[1]] !== 1'b1) begin
      failures++;
      $display("FAIL die 1 slice 0 requester still holds a data tag from before the loss");
    end

    // leave the partition state on both dies, then read across the link both ways
    for (int d = 0; d < DIES; d++)
      apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    other = line_at(0, 0, 161);
    mem_poke(other);
    fetch(0, 1, CMD_FETCH_EX, other, ST_GRANT_EX, 1'b1);
    fetch(1, 1, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
    other = line_at(1, 0, 162);
    mem_poke(other);
    fetch(1, 0, CMD_FETCH_EX, other, ST_GRANT_EX, 1'b1);
    fetch(0, 0, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
  end

  if (part == 4) begin : castout_timeout
    // CAST-OUT ANSWER LOST
    // Die 0 changes a line homed on die 1 and pushes it out of its set with local misses, which
    // die 1 answers Miss with FINAL, so the first final response that reaches die 0's slice 0
    // requester is the home's answer to the cast-out. The bench hides it. With TO_FRESP at 600,
    // the requester sends the cast-out again, logs code 10 once, and the home's second answer
    // ends it. Die 1 then reads the line with no broadcast, and both dies read the stored bytes.
    localparam int TO_FRESP = 600;
    int unsigned co_sent;
    int unsigned co_mark;
    int waited;
    bit count_co;

    co_sent = 0;
    count_co = 1'b1;
    fork
      forever begin
        @(posedge clk);
        if (count_co && tx_r1_valid[0][LINK_OF[0]] && (tx_r1_hdr[0][LINK_OF[0]*FH+:3] == 3'd2)) co_sent++;
      end
    join_none

    line = line_in_set(1, 0, 12, 300);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b0, 32'hF00F_0FF0, {8{32'h0E11_0004}});
    apb_write(0, BL2_REG_TO_FRESP, TO_FRESP);
    apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    co_mark = co_sent;
    drop_fresp = 1;
    for (int i = 0; i < WAYS + 4; i++) begin
      line_t other;
      other = line_in_set(0, 0, 12, 400 + i);
      mem_poke(other);
      fetch(0, 1, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
    end
    waited = 0;
    while (drop_fresp != 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (TO_FRESP + 600) @(posedge clk);
    count_co = 1'b0;

    checks++;
    if (dropped_fresp != 1) begin
      failures++;
      $display("FAIL %0d answers to the cast-out of line 0x%0h hidden, expected 1", dropped_fresp, line);
    end
    dropped_fresp = 0;
    checks++;
    if (co_sent - co_mark != 2) begin
      failures++;
      $display("FAIL die 0 sent the cast-out of line 0x%0h %0d times, expected 2", line, co_sent - co_mark);
    end
    apb_read(0, BL2_REG_LOG_STATUS, word);
    checks++;
    if (!word[BL2_LOG_VALID_BIT] || word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FREQ || word[BL2_LOG_CODE_LSB+:8] != 8'd10) begin
      failures++;
      $display("FAIL die 0 log valid %0b unit %0d code %0d after a lost cast-out answer, expected unit 6 code 10",
               word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
    end
    apb_read(0, BL2_REG_LOG_ADDR_L, word);
    checks++;
    if (word != 32'({line, 6'd0})) begin
      failures++;
      $display("FAIL die 0 logged address %h for the cast-out time-out, expected %h", word, 32'({line, 6'd0}));
    end
    apb_read(0, BL2_REG_LOG_SYND, word);
    checks++;
    if (word[3:0] != {2'd1, 2'(LINK_OF[0])}) begin
      failures++;
      $display("FAIL die 0 logged syndrome %h for the cast-out time-out, expected link 0 and die 1", word[15:0]);
    end
    apb_write(0, BL2_REG_TO_FRESP, BL2_TO_FRESP_RESET);

    bcast_before = n_bcast[1];
    fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    checks++;
    if (n_bcast[1] != bcast_before) begin
      failures++;
      $display("FAIL die 1 broadcast to read line 0x%0h, which the cast-out should have installed", line);
    end
    fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  end

`undef LREC_SLICE0
`undef LREC_FREQ0

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
