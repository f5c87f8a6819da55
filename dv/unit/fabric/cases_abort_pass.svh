// ABORT DURING THE SNOOP'S PASS
// Run with +abortpass in place of the plain sequence. Core 0 of die 0 owns a changed line of
// die 0's memory, and core 0 of die 1 fetches it exclusive. Die 1's partial-response time-out is
// held at 0 for that first attempt, so it combines as ABORT a few cycles after the broadcast.
// The ABORT is kept from die 0's snooper and handed to it again in a chosen cycle, counted from
// the cycle in which the snoop is taken from the snoop queue (-1 is the cycle in which it enters
// the queue). Whatever the cycle, die 0 must answer that attempt with exactly one final response,
// send no query for it and not give the line up. Die 1's retry must get the stored bytes, and
// die 0's memory must not hold the line poisoned.
if ($test$plusargs("abortpass")) begin : abort_pass
  localparam logic [2:0] R2_CRESP = 3'd2;
  localparam logic [2:0] R2_FRESP = 3'd3;
  localparam logic [2:0] R2_QUERY = 3'd5;
  localparam logic [3:0] CODE_ABORT = 4'd8;
  localparam int FIRST = -1;
  localparam int LAST = 10;
  line_t line;
  bit armed;
  bit have_key;
  bit injected;
  int offset;
  longint take_cycle;
  longint inject_cycle;
  logic [9:0] watch_rtag;
  logic [7:0] watch_seq;
  int unsigned finals;
  int unsigned queries;
  int unsigned hidden;
  int unsigned aborts_sent;
  int unsigned count_before;
  logic [31:0] word;

  // DIE 1 ABORTS ITS FIRST ATTEMPT
  // The time-out is released once die 1 has sent the ABORT, so the retry waits as usual.
  fork
    forever begin
      @(negedge clk);
      if (armed && (aborts_sent == 0) && tx_r2_valid[1][LINK_OF[1]] &&
          (tx_r2_hdr[1][LINK_OF[1]*FH+:3] == R2_CRESP) &&
          (tx_r2_data[1][LINK_OF[1]*64+28+:4] == CODE_ABORT) &&
          (tx_r2_data[1][LINK_OF[1]*64+18+:8] == line[7:0])) begin
        aborts_sent++;
        release g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.ras_to_presp;
      end
    end
  join_none

  // DIE 0'S ANSWERS FOR THE WATCHED ATTEMPT
  fork
    forever begin
      @(negedge clk);
      if (armed && have_key && tx_r2_valid[0][LINK_OF[0]] &&
          (tx_r2_data[0][LINK_OF[0]*64+:10] == watch_rtag) &&
          (tx_r2_data[0][LINK_OF[0]*64+10+:8] == watch_seq) &&
          (tx_r2_data[0][LINK_OF[0]*64+18+:8] == line[7:0])) begin
        case (tx_r2_hdr[0][LINK_OF[0]*FH+:3])
          R2_FRESP: finals++;
          R2_QUERY: queries++;
          default: ;
        endcase
      end
    end
  join_none

  // ABORT KEPT FROM DIE 0 AND HANDED OVER IN THE CHOSEN CYCLE
  // The bench's ABORT carries the fields of die 1's own, so die 1 sees a final response it is
  // waiting for. Die 1's ABORT is dropped at die 0's snooper whenever it arrives. Forces last
  // one cycle, from one falling edge to the next.
  fork
    forever begin
      bit push_now;
      bit take_now;
      bit real_now;
      @(negedge clk);
      release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid;
      release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_type;
      release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_data;
      release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready;
      push_now = g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.sq_push &&
          (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.r1_payload[25+:42] == line);
      if (armed && !have_key && push_now) begin
        watch_rtag = g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.r1_payload[0+:10];
        watch_seq = g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_intake.r1_payload[10+:8];
        have_key = 1'b1;
      end
      take_now = g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_pass.queue_grant &&
          (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.sq_head[41:0] == line);
      if (armed && have_key && take_now && (take_cycle < 0)) take_cycle = cycle;
      real_now = armed && have_key && (g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_valid[0] === 1'b1) &&
          (g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_type[2:0] == R2_CRESP) &&
          (g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[9:0] == watch_rtag) &&
          (g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[17:10] == watch_seq) &&
          (g_die[0].u_dut.u_die.g_slice[0].u_slice.lnk_r2_dlv_data[25:18] == line[7:0]);
      if (real_now) hidden++;
      if (armed && have_key && !injected &&
          (((offset < 0) && push_now) || ((offset >= 0) && (take_cycle >= 0) && (cycle == take_cycle + offset)))) begin
        // Die 1's ABORT, if it arrives now, is taken off the link by the snooper's ready.
        injected = 1'b1;
        inject_cycle = cycle;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid = 3'b001;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_type = {6'd0, R2_CRESP};
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_r2_dlv_data =
            {128'd0, 32'd0, CODE_ABORT, 2'd1, line[7:0], watch_seq, watch_rtag};
      end else if (real_now) begin
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.mux_snp_r2_dlv_valid = '0;
        force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.snp_r2_dlv_ready = '1;
      end
    end
  join_none

  armed = 1'b0;
  line = '0;
  for (int k = FIRST; k <= LAST; k++) begin
    line = line_at(0, 0, 150 + k - FIRST);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b0, 32'hF0F0_0FF0, {8{32'hAB00_0000 | 32'(k - FIRST)}});
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    count_before = word;
    offset = k;
    have_key = 1'b0;
    injected = 1'b0;
    take_cycle = -1;
    finals = 0;
    queries = 0;
    hidden = 0;
    aborts_sent = 0;
    force g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.ras_to_presp = '0;
    armed = 1'b1;

    fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    repeat (400) @(posedge clk);
    armed = 1'b0;
    release g_die[1].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.ras_to_presp;

    checks++;
    if (!injected || aborts_sent != 1 || hidden != 1) begin
      failures++;
      $display("FAIL offset %0d: ABORT handed over %0d, die 1 sent %0d ABORTs and %0d reached die 0, expected one of each",
               k, injected, aborts_sent, hidden);
    end
    checks++;
    if (finals != 1 || queries != 0) begin
      failures++;
      $display("FAIL offset %0d: die 0 sent %0d final responses and %0d queries for the aborted attempt, expected 1 and 0",
               k, finals, queries);
    end
    apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FSNP, word);
    // An ABORT answered with no tracker is logged as a stray combined response, and a give-up
    // would be a second event.
    checks++;
    if (word - count_before > 1) begin
      failures++;
      $display("FAIL offset %0d: die 0 counted %0d snooper events, expected at most the stray ABORT", k,
               word - count_before);
    end
    checks++;
    if (g_die[0].u_mem.poisoned.exists(line) && g_die[0].u_mem.poisoned[line]) begin
      failures++;
      $display("FAIL offset %0d: die 0 memory holds line 0x%0h poisoned", k, line);
    end
    $display("tb_fabric: offset %0d, first pass of the line at cycle %0d, ABORT handed over at cycle %0d, %0d events",
             k, take_cycle, inject_cycle, word - count_before);
  end

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
