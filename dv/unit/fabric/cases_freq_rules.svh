// REQUESTER RULE CASES
// Run with +freqrules in place of the plain sequence. +freqrules_part=1 takes die 0's link to
// die 1 through the re-init after lost snoop credits, with a read posted on each die while the
// link is down. Expected values come from the bench's reading of the specification: both dies
// hold the reads until the link is up again, neither enters the partition state or counts a
// fatal event, each counts one link-down event, and every read is granted with memory data.
// +freqrules_part=2 holds die 1's end of the link in reset during the same re-init, so that die
// 0's re-init fails after four ack time-outs: die 0 then enters the partition state with one
// fatal event, and its held read is served from its memory as POISON.
// One read on core 1 of a die, with the cycle of its first beat. The tag counter is stepped in
// a statement of its own, because Verilator refuses the temporary of next_tag++ in a forked block.
`define FREQR_READ(DIE) \
      begin \
        logic [BL2_TAG_W-1:0] tag; \
        int beats; \
        int wait_cycles; \
        tag = BL2_TAG_W'(next_tag); \
        next_tag = next_tag + 1; \
        @(negedge clk); \
        req_valid[DIE][1] = 1'b1; \
        req_cmd[DIE][BL2_CMD_W+:BL2_CMD_W] = CMD_FETCH_RO; \
        req_tag[DIE][BL2_TAG_W+:BL2_TAG_W] = tag; \
        req_addr[DIE][BL2_PA_W+:BL2_PA_W] = {own[DIE], 6'd0}; \
        do @(posedge clk); while (!req_ready[DIE][1]); \
        posted[DIE] = cycle; \
        @(negedge clk); \
        req_valid[DIE][1] = 1'b0; \
        beats = 0; \
        wait_cycles = 0; \
        while (beats < 2 && wait_cycles < TIMEOUT) begin \
          @(posedge clk); \
          wait_cycles++; \
          if (rsp_valid[DIE][1] && (rsp_tag[DIE][BL2_TAG_W+:BL2_TAG_W] == tag)) begin \
            if (beats == 0) answered[DIE] = cycle; \
            read_status[DIE] = rsp_status[DIE][BL2_STAT_W+:BL2_STAT_W]; \
            read_data[DIE][rsp_beat[DIE][1]*256+:256] = rsp_data[DIE][256+:256]; \
            beats++; \
            if (!two_beats(read_status[DIE])) break; \
          end \
        end \
        read_done[DIE] = 1; \
      end

if ($test$plusargs("freqrules")) begin : freqrules
  localparam int CREDITS = 2;
  localparam int TO_FRESP = 600;
  int part;
  int unsigned downs[DIES];
  longint down_at[DIES];
  longint up_at[DIES];
  logic up_before[DIES];
  logic [31:0] word;
  logic [31:0] fatal_before[DIES];
  logic [31:0] link_before[DIES];
  int waited;
  line_t line;
  line_t own[DIES];
  logic [2:0] read_status[DIES];
  ldata_t read_data[DIES];
  longint answered[DIES];
  longint posted[DIES];
  bit read_done[DIES];

  part = 1;
  void'($value$plusargs("freqrules_part=%d", part));

  // LINK WATCH
  // The cycles at which each die's link to the other went down and came up.
  for (int d = 0; d < DIES; d++) begin
    downs[d] = 0;
    down_at[d] = 0;
    up_at[d] = 0;
    up_before[d] = 1'b1;
  end
  fork
    forever begin
      logic up_now[DIES];
      @(posedge clk);
      up_now[0] = g_die[0].u_dut.u_die.lnk_up[LINK_OF[0]];
      up_now[1] = g_die[1].u_dut.u_die.lnk_up[LINK_OF[1]];
      for (int d = 0; d < DIES; d++) begin
        if (up_before[d] && !up_now[d]) begin
          downs[d]++;
          down_at[d] = cycle;
        end
        if (!up_before[d] && up_now[d]) up_at[d] = cycle;
        up_before[d] = up_now[d];
      end
    end
  join_none

  if (part == 1 || part == 2) begin : reinit
    // RE-INIT AFTER LOST CREDITS
    // Die 0 gets two snoop credits per slice toward die 1 through a planned removal and
    // re-enable of the link, and two reads of lines homed on die 1 each lose die 1's final
    // response and both resends, so the second leaves slice 0 with no credit and takes the link
    // through the re-init. Once the link is down each die reads a line homed on itself. Both
    // reads must wait for the link and broadcast after it is up.
    apb_write(0, BL2_REG_LINK_CTRL, 32'h0);
    apb_write(1, BL2_REG_LINK_CTRL, 32'h0);
    repeat (100) @(posedge clk);
    apb_write(0, BL2_REG_SNP_CRD, CREDITS);
    apb_write(0, BL2_REG_TO_FRESP, TO_FRESP);
    apb_write(0, BL2_REG_LINK_CTRL, 32'h1 << LINK_OF[0]);
    apb_write(1, BL2_REG_LINK_CTRL, 32'h1 << LINK_OF[1]);
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, word);
    end while (!word[BL2_STATUS_LINK_UP_LSB + LINK_OF[0]] && waited < 20000);
    repeat (100) @(posedge clk);
    for (int d = 0; d < DIES; d++) begin
      apb_write(d, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
      apb_write(d, BL2_REG_INT_CLEAR, 32'h3);
      apb_read(d, BL2_REG_FATAL_CNT, fatal_before[d]);
      apb_read(d, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_LINK), link_before[d]);
      downs[d] = 0;
    end

    // the first read leaves one credit, the second none
    for (int loss = 1; loss <= CREDITS; loss++) begin
      line = line_at(1, 0, 170 + loss);
      mem_poke(line);
      drop_fresp = 3;
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      wait (drop_fresp == 0);
      if (loss < CREDITS) begin
        repeat (TO_FRESP + 300) @(posedge clk);
        checks++;
        if (downs[0] != 0) begin
          failures++;
          $display("FAIL die 0 link went down after %0d lost credit of %0d", loss, CREDITS);
        end
      end
    end
    waited = 0;
    while (downs[0] == 0 && waited < 4 * TO_FRESP) begin
      @(posedge clk);
      waited++;
    end
    dropped_fresp = 0;
    checks++;
    if (downs[0] == 0) begin
      failures++;
      $display("FAIL die 0 kept its link up with every credit toward die 1 lost");
    end

    if (part == 2) begin : failed
      // die 1's end held in reset, and one read on die 0 while the link is down
      apb_write(1, BL2_REG_LINK_CTRL, (32'h1 << LINK_OF[1]) | (32'h1 << (BL2_LINK_CTRL_RST_LSB + LINK_OF[1])));
      own[0] = line_at(0, 0, 190);
      mem_poke(own[0]);
      read_done[0] = 0;
      answered[0] = 0;
      read_status[0] = ST_ERROR;
      read_data[0] = '0;
      fork
        `FREQR_READ(0)
      join_none
      wait (read_done[0]);
      $display("tb_fabric: die 0 link down at cycle %0d, read posted at %0d and answered at %0d with status %0d",
               down_at[0], posted[0], answered[0], read_status[0]);
      checks++;
      if (read_status[0] != ST_POISON) begin
        failures++;
        $display("FAIL die 0 read of line 0x%0h after the failed re-init: status %0d, expected %0d", own[0],
                 read_status[0], ST_POISON);
      end
      checks++;
      if (answered[0] < down_at[0] + 4 * 256) begin
        failures++;
        $display("FAIL die 0 answered its read at cycle %0d, before four ack time-outs from the loss at %0d",
                 answered[0], down_at[0]);
      end
      for (int d = 0; d < DIES; d++) begin
        apb_read(d, BL2_REG_STATUS, word);
        checks++;
        if (!word[BL2_STATUS_PARTITION_BIT]) begin
          failures++;
          $display("FAIL die %0d not in the partition state after the failed re-init", d);
        end
        apb_read(d, BL2_REG_FATAL_CNT, word);
        checks++;
        if (word != fatal_before[d] + 1) begin
          failures++;
          $display("FAIL die %0d counted %0d fatal events for the failed re-init, expected 1", d,
                   word - fatal_before[d]);
        end
      end

      // link back, partition state cleared on both dies, reads across the link
      apb_write(1, BL2_REG_LINK_CTRL, 32'h1 << LINK_OF[1]);
      waited = 0;
      do begin
        repeat (20) @(posedge clk);
        waited += 20;
        apb_read(0, BL2_REG_STATUS, word);
      end while (!word[BL2_STATUS_LINK_UP_LSB + LINK_OF[0]] && waited < 20000);
      for (int d = 0; d < DIES; d++)
        apb_write(d, BL2_REG_CTRL, (32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT));
      line = line_at(1, 0, 191);
      mem_poke(line);
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // one read on each die while the link is down
    if (part == 1) begin : held
    for (int d = 0; d < DIES; d++) begin
      own[d] = line_at(d, 0, 180 + d);
      mem_poke(own[d]);
      read_done[d] = 0;
      answered[d] = 0;
      read_status[d] = ST_ERROR;
      read_data[d] = '0;
    end
    fork
      `FREQR_READ(0)
      `FREQR_READ(1)
    join_none
    wait (read_done[0] && read_done[1]);
    repeat (200) @(posedge clk);

    for (int d = 0; d < DIES; d++) begin
      checks++;
      if (read_status[d] != ST_GRANT_RO || read_data[d] != image(own[d])) begin
        failures++;
        $display("FAIL die %0d read of line 0x%0h during the re-init: status %0d, expected %0d, data %s", d,
                 own[d], read_status[d], ST_GRANT_RO, (read_data[d] == image(own[d])) ? "right" : "wrong");
      end
      checks++;
      if (downs[d] != 1 || up_at[d] <= down_at[d]) begin
        failures++;
        $display("FAIL die %0d link went down %0d times, last down at cycle %0d and up at %0d, expected one re-init",
                 d, downs[d], down_at[d], up_at[d]);
      end
      $display("tb_fabric: die %0d link down at cycle %0d and up at %0d, read posted at %0d and answered at %0d", d,
               down_at[d], up_at[d], posted[d], answered[d]);
      checks++;
      if (posted[d] >= up_at[d]) begin
        failures++;
        $display("FAIL die %0d posted its read at cycle %0d, after its link was up again", d, posted[d]);
      end
      checks++;
      if (answered[d] <= up_at[d]) begin
        failures++;
        $display("FAIL die %0d answered its read at cycle %0d, before its link was up again at cycle %0d", d,
                 answered[d], up_at[d]);
      end
      apb_read(d, BL2_REG_STATUS, word);
      checks++;
      if (word[BL2_STATUS_PARTITION_BIT]) begin
        failures++;
        $display("FAIL die %0d entered the partition state at the re-init after lost credits", d);
      end
      apb_read(d, BL2_REG_FATAL_CNT, word);
      checks++;
      if (word != fatal_before[d]) begin
        failures++;
        $display("FAIL die %0d counted %0d fatal events at the re-init, expected none", d, word - fatal_before[d]);
      end
      apb_read(d, BL2_REG_UNIT_CNT + 12'(4 * BL2_UNIT_LINK), word);
      checks++;
      if (word != link_before[d] + 1) begin
        failures++;
        $display("FAIL die %0d counted %0d link events at the re-init, expected its one link-down event", d,
                 word - link_before[d]);
      end
    end

    // reads across the link, with no clear of a partition state
    line = line_at(1, 0, 182);
    mem_poke(line);
    fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    line = line_at(0, 0, 183);
    mem_poke(line);
    fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end
  end

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requester rule checks)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requester rule checks)", failures, checks);
  $finish;
end

`undef FREQR_READ
