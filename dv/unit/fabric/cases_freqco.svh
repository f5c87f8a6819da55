// REQUESTER LINK RESET AND DUPLICATE PARTIAL RESPONSES
// Run with +freqco in place of the plain sequence and +freqco_part=N for one case. Case 1 holds
// die 0's link in reset, its enable left set, while die 0's cast-out of a changed line homed on
// die 1 waits for its answer. Cases 2 and 3 repeat one partial response of die 1 at die 0's
// requester in the next cycle, which in this bench is the cycle in which the set combines, for
// a line homed on die 0 (Miss with FINAL, case 2) or on die 1 (Miss without FINAL, case 3).
if ($test$plusargs("freqco")) begin : freqco
`define FQCO_SEND g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq
`define FQCO_INSTALL g_die[1].u_dut.u_die.g_slice[0].u_slice.u_pipe.u_arb.fsnp_cin_valid
  localparam logic [2:0] R1_CO_TYPE = 3'd2;
  localparam logic [2:0] R2_PRESP_TYPE = 3'd1;
  localparam int CO_SET = 11;
  int part;
  int unsigned co_sent;
  int unsigned co_mark;
  int unsigned timeout_events;
  int unsigned limit_events;
  int unsigned bad_set_events;
  int unsigned stray_events;
  int unsigned copies;
  bit dup_armed;
  line_t line;
  logic [31:0] word;
  logic [31:0] link_ctrl;
  int waited;

  part = 1;
  void'($value$plusargs("freqco_part=%d", part));
  co_sent = 0;
  timeout_events = 0;
  limit_events = 0;
  bad_set_events = 0;
  stray_events = 0;
  copies = 0;
  dup_armed = 1'b0;

  // SEND AND EVENT COUNTS
  fork
    forever begin
      @(posedge clk);
      if (tx_r1_valid[0][LINK_OF[0]] && (tx_r1_hdr[0][LINK_OF[0]*FH+:3] == R1_CO_TYPE)) co_sent++;
      if (`FQCO_SEND.freq_evt_valid) begin
        case (`FQCO_SEND.freq_evt_code)
          8'd2: bad_set_events++;
          8'd5: stray_events++;
          8'd10: timeout_events++;
          8'd11: limit_events++;
          default: ;
        endcase
      end
    end
  join_none

  // SECOND COPY
  // The first partial response delivered to die 0's requester while dup_armed is set is
  // delivered once more in the next cycle.
  fork
    forever begin
      logic [2:0] dup_type;
      logic [63:0] dup_data;
      @(negedge clk);
      if (dup_armed && `FQCO_SEND.mux_frq_r2_dlv_valid[0] &&
          (`FQCO_SEND.mux_r2_dlv_type[2:0] == R2_PRESP_TYPE)) begin
        dup_armed = 1'b0;
        dup_type = `FQCO_SEND.mux_r2_dlv_type[2:0];
        dup_data = `FQCO_SEND.mux_r2_dlv_data[63:0];
        @(negedge clk);
        force `FQCO_SEND.mux_frq_r2_dlv_valid = 3'b001;
        force `FQCO_SEND.mux_r2_dlv_type = {6'd0, dup_type};
        force `FQCO_SEND.mux_r2_dlv_data = {128'd0, dup_data};
        copies++;
        @(negedge clk);
        release `FQCO_SEND.mux_frq_r2_dlv_valid;
        release `FQCO_SEND.mux_r2_dlv_type;
        release `FQCO_SEND.mux_r2_dlv_data;
      end
    end
  join_none

  // CAST-OUT TO A HOME WHOSE LINK IS HELD IN RESET
  // The home holds its install passes, so the first send is never answered. Once it is sent,
  // die 0's link is put in reset and kept there. With TO_FRESP at 600 and LIMITS.REJECT at 2 the
  // cast-out must be given up by its third expiry: requester code 10 three times, code 11 once,
  // the line dropped and die 0 in the partition state. A FETCH_CEX of the line sent 40 cycles
  // after the reset is then filled from memory with no live link, so it is answered POISON.
  if (part == 1) begin : link_reset
    line = line_in_set(1, 0, CO_SET, 960);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(0, 0, line, 1'b0, 32'h0000_FFFF, {8{32'h1D1E_0061}});
    apb_write(0, BL2_REG_TO_FRESP, 32'd600);
    apb_write(0, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FFFF) | (32'd200 << BL2_LIMITS_BACKOFF_LSB) | 32'd2);
    @(negedge clk);
    force `FQCO_INSTALL = 1'b0;

    // the delete of the line's way starts the cast-out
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
    checks++;
    if (co_sent == co_mark) begin
      failures++;
      $display("FAIL no line delete of set %0d on die 0 sent the cast-out of line 0x%0h", CO_SET, line);
    end

    apb_read(0, BL2_REG_LINK_CTRL, link_ctrl);
    apb_write(0, BL2_REG_LINK_CTRL, link_ctrl | (32'h1 << (BL2_LINK_CTRL_RST_LSB + LINK_OF[0])));
    repeat (40) @(posedge clk);
    fetch(0, 1, CMD_FETCH_CEX, line, ST_POISON, 1'b0);

    waited = 0;
    while ((`FQCO_SEND.co_busy != '0) && waited < 10000) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (`FQCO_SEND.co_busy != '0 || limit_events != 1 || timeout_events != 3) begin
      failures++;
      $display("FAIL die 0 cast-out with its link in reset: open %b, %0d time-outs and %0d give-ups logged, expected 3 and 1",
               `FQCO_SEND.co_busy, timeout_events, limit_events);
    end
    checks++;
    if (co_sent - co_mark != 1) begin
      failures++;
      $display("FAIL die 0 sent the cast-out %0d times, expected once before the reset", co_sent - co_mark);
    end
    apb_read(0, BL2_REG_STATUS, word);
    checks++;
    if (!word[BL2_STATUS_PARTITION_BIT]) begin
      failures++;
      $display("FAIL die 0 STATUS %h with its link in reset, expected the partition state", word);
    end
    fetch(0, 0, CMD_FETCH_RO, line_in_set(1, 0, CO_SET, 961), ST_POISON, 1'b0);

    // link back up
    apb_write(0, BL2_REG_LINK_CTRL, link_ctrl);
    @(negedge clk);
    release `FQCO_INSTALL;
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB + LINK_OF[0]] && waited < 20000);
    checks++;
    if (!word[BL2_STATUS_LINK_UP_LSB + LINK_OF[0]]) begin
      failures++;
      $display("FAIL die 0 link %0d not up again after its reset was cleared", LINK_OF[0]);
    end
    $display("tb_fabric: %0d cast-out time-outs and %0d give-ups logged with the link in reset", timeout_events,
             limit_events);
  end

  // SECOND COPY OF A PARTIAL RESPONSE
  // Every second copy must make the set inconsistent (code 2) or be logged as coming after the
  // combine (code 5), and the request still completes.
  if (part == 2 || part == 3) begin : dup_presp
    int home;
    home = part - 2;
    line = line_at(home, 0, 970 + part);
    mem_poke(line);
    repeat (20) @(posedge clk);
    dup_armed = 1'b1;
    fetch_any(0, 0, CMD_FETCH_RO, line);
    repeat (200) @(posedge clk);
    checks++;
    if (copies != 1) begin
      failures++;
      $display("FAIL the bench repeated %0d partial responses, expected 1", copies);
    end
    checks++;
    if (bad_set_events + stray_events != copies) begin
      failures++;
      $display("FAIL die 0 logged %0d inconsistent sets and %0d strays for %0d second copies (home die %0d)",
               bad_set_events, stray_events, copies, home);
    end else begin
      $display("tb_fabric: second copy (home die %0d) logged as code %0d", home, (bad_set_events != 0) ? 2 : 5);
    end
  end

`undef FQCO_SEND
`undef FQCO_INSTALL

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
