// LINK RECOVERY AND REQUESTER QUERY CASES
// Run with +linkrec in place of the plain sequence, +linkrec_part=1 for the requester's answer to
// queries. Expected values come from the bench's own reading of the protocol: one hidden combined
// response costs the snooper exactly one query, and the requester's resend completes the snoop.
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

`undef LREC_SLICE0
`undef LREC_FREQ0

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
