    // HOME DATA IN TAG ORDER
    // Die 1 misses on four lines homed on die 0, all in slice 0, so that four snoop trackers of
    // die 0 read memory for it. The memory holds its read data until all four reads are in and
    // then returns them back to back in its own order, so the trackers tag their lines in an
    // order that is not their number order. Every grant must carry its own line.
    if ($test$plusargs("sysdebug")) begin : sysdebug_cases
      int rounds_done;
      int granted;
      int reads_before;
      int waited;
      line_t lines[4];
      logic [BL2_TAG_W-1:0] tags[4];
      ldata_t got[4];
      logic [2:0] status[4];
      int beats[4];

      for (int round = 0; round < 6; round++) begin
        for (int k = 0; k < 4; k++) begin
          lines[k] = line_at(0, 0, 120 + 4 * round + k);
          mem_poke(lines[k]);
          tags[k] = BL2_TAG_W'(next_tag++);
          got[k] = '0;
          status[k] = ST_ERROR;
          beats[k] = 0;
        end
        reads_before = g_die[0].u_mem.n_reads;
        g_die[0].u_mem.r_valid_pct = 0;

        // two requests on each core of die 1, the second behind the first
        for (int c = 0; c < CORES; c++) begin
          automatic int core = c;
          fork
            begin
              for (int k = core; k < 4; k += CORES) begin
                @(negedge clk);
                req_valid[1][core] = 1'b1;
                req_cmd[1][core*BL2_CMD_W+:BL2_CMD_W] = CMD_FETCH_RO;
                req_tag[1][core*BL2_TAG_W+:BL2_TAG_W] = tags[k];
                req_addr[1][core*BL2_PA_W+:BL2_PA_W] = {lines[k], 6'd0};
                do @(posedge clk); while (!req_ready[1][core]);
              end
              @(negedge clk);
              req_valid[1][core] = 1'b0;
            end
          join_none
        end
        wait fork;

        // release the memory once every read is due
        waited = 0;
        while ((g_die[0].u_mem.n_reads - reads_before < 4) && (waited < TIMEOUT)) begin
          @(posedge clk);
          waited++;
        end
        checks++;
        if (waited >= TIMEOUT) begin
          failures++;
          $display("FAIL die 0 made %0d of 4 memory reads for die 1", g_die[0].u_mem.n_reads - reads_before);
        end
        repeat (g_die[0].u_mem.read_latency + 8) @(posedge clk);
        g_die[0].u_mem.r_valid_pct = 100;

        // collect the grants by tag
        granted = 0;
        waited = 0;
        while ((granted < 4) && (waited < TIMEOUT)) begin
          @(posedge clk);
          waited++;
          for (int c = 0; c < CORES; c++) begin
            if (rsp_valid[1][c]) begin
              for (int k = c; k < 4; k += CORES) begin
                if (rsp_tag[1][c*BL2_TAG_W+:BL2_TAG_W] == tags[k]) begin
                  status[k] = rsp_status[1][c*BL2_STAT_W+:BL2_STAT_W];
                  got[k][rsp_beat[1][c]*256+:256] = rsp_data[1][c*256+:256];
                  beats[k]++;
                  if (!two_beats(status[k]) || (beats[k] == 2)) granted++;
                end
              end
            end
          end
        end
        for (int k = 0; k < 4; k++) begin
          checks++;
          if (status[k] != ST_GRANT_RO) begin
            failures++;
            $display("FAIL round %0d die 1 line 0x%0h: status %0d, expected %0d", round, lines[k], status[k],
                     ST_GRANT_RO);
          end else if (got[k] != image(lines[k])) begin
            failures++;
            $display("FAIL round %0d die 1 line 0x%0h: data of another line (got %h, expected %h)", round,
                     lines[k], got[k][63:0], image(lines[k])[63:0]);
          end
        end
        rounds_done++;
        repeat (200) @(posedge clk);
      end

      if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked in %0d rounds)", checks, rounds_done);
      else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
      $finish;
    end
