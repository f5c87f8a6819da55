// SNOOP TRACKERS ACROSS A LINK LOSS
// Run with +fsnprules in place of the plain sequence. Die 0 owns a changed line of its own
// memory and die 1 reads it, so a snoop tracker of die 0 sources the data. The combined
// response is kept from die 0's snooper, and die 0's link is reset once while the tracker waits
// for it, and once after its first query. Each time the tracker must send nothing more on the
// link, before or after link init, give up by TO_SNP, invalidate its copy, write the line to
// memory poisoned and count one snooper event. Die 1 keeps the data it read, and die 0's next
// read of the line must broadcast and get that data once die 1 has given up the final response
// it waits for (TO_FRESP, shortened here).
if ($test$plusargs("fsnprules")) begin : fsnp_rules
  localparam logic [2:0] R2_PRESP = 3'd1;
  localparam logic [2:0] R2_CRESP = 3'd2;
  localparam logic [2:0] R2_FRESP = 3'd3;
  localparam logic [2:0] R2_DTAG = 3'd4;
  localparam logic [2:0] R2_QUERY = 3'd5;
  localparam int TO_CRESP = 200;
  localparam int TO_SNP = 1200;
  localparam int TO_FRESP = 2000;
  localparam int TO_MEM = 1024;
  localparam int QUERIES = 5;
  localparam int LINK_UP_WAIT = 20000;
  line_t line;
  bit hide;
  logic [7:0] watch_adr;
  int unsigned queries;
  int unsigned finals;
  int unsigned tags;
  int unsigned hidden;
  int unsigned count_before;
  int unsigned bcast_before;
  logic [31:0] word;

  // MESSAGES OF DIE 0 FOR THE WATCHED LINE
  fork
    forever begin
      @(posedge clk);
      if (tx_r2_valid[0][LINK_OF[0]] && (tx_r2_data[0][LINK_OF[0]*64+8+:2] == 2'd1) &&
          (tx_r2_data[0][LINK_OF[0]*64+18+:8] == watch_adr)) begin
        case (tx_r2_hdr[0][LINK_OF[0]*FH+:3])
          R2_QUERY: queries++;
          R2_FRESP: finals++;
          R2_DTAG: tags++;
          default: ;
        endcase
      end
    end
  join_none

  // COMBINED RESPONSES KEPT FROM DIE 0'S SNOOPER
  fork
    forever begin
      @(negedge clk);
      if (hide && g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_valid[0] === 1'b1 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_type[2:0] == R2_CRESP &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[9:8] == 2'd1 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[25:18] == watch_adr) begin
        hidden++;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid = '0;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready = '1;
        @(negedge clk);
        release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid;
        release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready;
      end
    end
  join_none

  hide = 1'b0;
  watch_adr = 8'hff;
  for (int d = 0; d < DIES; d++) begin
    apb_write(d, BL2_REG_TO_CRESP, TO_CRESP);
    apb_write(d, BL2_REG_TO_SNP, TO_SNP);
    apb_write(d, BL2_REG_TO_MEM, TO_MEM);
    apb_write(d, BL2_REG_TO_FRESP, TO_FRESP);
    apb_write(d, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'hFF00_0000) | (32'(QUERIES) << 24));
  end

  for (int round = 0; round < 2; round++) begin
    automatic bit after_query = (round == 1);
    automatic int waited;
    automatic int unsigned queries_at_loss;
    line = line_at(0, 0, 130 + round);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b0, 32'h0F0F_00FF, {8{32'hA11C_0000 | 32'(round)}});
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    count_before = word;
    watch_adr = line[7:0];
    queries = 0;
    finals = 0;
    tags = 0;
    hidden = 0;
    hide = 1'b1;

    // die 1 takes the data, the combined response never reaches die 0, and the link goes down
    fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    waited = 0;
    while ((tags == 0 || hidden == 0 || (after_query && queries == 0)) && waited < 4 * TO_CRESP) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (tags == 0 || hidden == 0 || (after_query && queries == 0)) begin
      failures++;
      $display("FAIL round %0d: %0d data tags, %0d hidden combined responses and %0d queries before the link loss",
               round, tags, hidden, queries);
    end
    checks++;
    if (!after_query && queries != 0) begin
      failures++;
      $display("FAIL round %0d: die 0 queried before the link loss, so the loss did not meet a waiting tracker", round);
    end
    queries_at_loss = queries;
    apb_write(0, BL2_REG_LINK_CTRL, (32'h1 << 0) | (32'h1 << 8));
    repeat (20) @(posedge clk);
    apb_write(0, BL2_REG_LINK_CTRL, 32'h1 << 0);
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB] && waited < LINK_UP_WAIT);
    checks++;
    if (!word[BL2_STATUS_LINK_UP_LSB]) begin
      failures++;
      $display("FAIL round %0d: link between die 0 and die 1 not up again after %0d cycles", round, waited);
    end

    // the tracker gives up by TO_SNP and sends nothing more
    repeat (TO_SNP + 200) @(posedge clk);
    hide = 1'b0;
    checks++;
    if (queries != queries_at_loss || finals != 0) begin
      failures++;
      $display("FAIL round %0d: die 0 sent %0d queries and %0d final responses for the line after its link went down",
               round, queries - queries_at_loss, finals);
    end
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    checks++;
    if (word != count_before + 1) begin
      failures++;
      $display("FAIL round %0d: die 0 counted %0d snooper events, expected the one give-up", round, word - count_before);
    end
    checks++;
    if (!(g_die[0].u_mem.poisoned.exists(line) && g_die[0].u_mem.poisoned[line])) begin
      failures++;
      $display("FAIL round %0d: die 0 memory does not hold line 0x%0h poisoned after the give-up", round, line);
    end

    // the loss was unplanned, so both dies leave the partition state before the next read
    for (int d = 0; d < DIES; d++)
      apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
    bcast_before = n_bcast[0];
    fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    checks++;
    if (n_bcast[0] == bcast_before) begin
      failures++;
      $display("FAIL round %0d: die 0 read line 0x%0h with no broadcast, so it kept its copy", round, line);
    end
  end

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
