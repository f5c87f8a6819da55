    // FAIRNESS CASES
    // Run alone with +fair. Broadcasts, partial and combined responses are read off the wires, and
    // the requests of one die on one line are told apart by their core responses, since a slice
    // serves them one after the other.
    if ($test$plusargs("fair")) begin : fair_cases
      localparam int FAIR_ITER = 6;
      localparam int REJECT_TARGET = 8;  // the fairness bound of the requirements
      line_t watch_line;
      int unsigned open_bcast[DIES];  // broadcasts of the request now served on each die
      int unsigned fv_bad;  // first attempts with FV and retries without it
      int unsigned fv_seen;
      int unsigned max_rejects;
      int unsigned requests_seen;
      int unsigned rejects_total;
      int unsigned xi_answers;  // XI Sent answers to die 1's requests on the watched line
      int unsigned reject_after_xi;
      logic [9:0] xi_rtag;
      logic [7:0] xi_seq;
      bit xi_armed;
      int unsigned fv_expiries;  // FV time-outs logged by die 0's slice 3
      longint fv_expiry_cycle;
      int workers_done;
      int unsigned reject_answers;  // IM or MM Reject from die 0 to die 1 on the watched line
      int unsigned reject_combines;  // reject combined responses sent by die 1 on the watched line
      logic [7:0] last_seq[DIES];  // sequence number of each die's last broadcast on the watched line
      logic [2:0] limit_status;
      logic [31:0] word;
      logic [31:0] count_before;
      logic [31:0] count_after;

      watch_line = '0;
      fv_bad = 0;
      fv_seen = 0;
      max_rejects = 0;
      requests_seen = 0;
      rejects_total = 0;
      xi_answers = 0;
      reject_after_xi = 0;
      xi_armed = 1'b0;
      fv_expiries = 0;
      fv_expiry_cycle = 0;
      reject_answers = 0;
      reject_combines = 0;
      for (int d = 0; d < DIES; d++) open_bcast[d] = 0;

      // wire monitor
      fork
        forever begin
          @(posedge clk);
          for (int d = 0; d < DIES; d++) begin
            logic [255:0] r1;
            logic [63:0] r2;
            // a first beat to a core closes the request served on that die
            for (int c = 0; c < CORES; c++) begin
              if (rsp_valid[d][c] && !rsp_beat[d][c] && (watch_line != '0) &&
                  (req_addr[d][c*BL2_PA_W+6+:BL2_LINE_W] == watch_line)) begin
                requests_seen++;
                if (open_bcast[d] > 0) begin
                  rejects_total += open_bcast[d] - 1;
                  if (open_bcast[d] - 1 > max_rejects) max_rejects = open_bcast[d] - 1;
                end
                open_bcast[d] = 0;
              end
            end
            r1 = tx_r1_data[d][LINK_OF[d]*256+:256];
            if (tx_r1_valid[d][LINK_OF[d]] && (tx_r1_hdr[d][LINK_OF[d]*FH+:3] == 3'd1) &&
                (r1[66:25] == watch_line)) begin
              if (r1[23]) fv_seen++;
              if (r1[23] != (open_bcast[d] != 0)) begin
                fv_bad++;
                $display("FAIL die %0d broadcast %0d of a request on line 0x%0h has FV %0b at cycle %0d",
                         d, open_bcast[d] + 1, watch_line, r1[23], cycle);
              end
              open_bcast[d]++;
              last_seq[d] = r1[17:10];
            end
            r2 = tx_r2_data[d][LINK_OF[d]*64+:64];
            // die 0 answers die 1's request with XI Sent (code 0 or 4)
            if ((d == 0) && tx_r2_valid[d][LINK_OF[d]] && (tx_r2_hdr[d][LINK_OF[d]*FH+:3] == 3'd1) &&
                (r2[9:8] == 2'd1) && ((r2[31:28] == 4'd0) || (r2[31:28] == 4'd4)) &&
                (r2[25:18] == watch_line[7:0])) begin
              xi_answers++;
              xi_armed = 1'b1;
              xi_rtag = r2[9:0];
              xi_seq = r2[17:10];
            end
            if ((d == 0) && tx_r2_valid[d][LINK_OF[d]] && (tx_r2_hdr[d][LINK_OF[d]*FH+:3] == 3'd1) &&
                (r2[9:8] == 2'd1) && ((r2[31:28] == 4'd2) || (r2[31:28] == 4'd3)) &&
                (r2[25:18] == watch_line[7:0]))
              reject_answers++;
            if ((d == 1) && tx_r2_valid[d][LINK_OF[d]] && (tx_r2_hdr[d][LINK_OF[d]*FH+:3] == 3'd2) &&
                ((r2[31:28] == 4'd2) || (r2[31:28] == 4'd3) || (r2[31:28] == 4'd8)) &&
                (r2[25:18] == watch_line[7:0]))
              reject_combines++;
            // die 1 then combines that attempt as a reject
            if ((d == 1) && xi_armed && tx_r2_valid[d][LINK_OF[d]] &&
                (tx_r2_hdr[d][LINK_OF[d]*FH+:3] == 3'd2) && (r2[9:0] == xi_rtag) &&
                (r2[17:10] == xi_seq)) begin
              if ((r2[31:28] == 4'd2) || (r2[31:28] == 4'd3) || (r2[31:28] == 4'd8)) reject_after_xi++;
              xi_armed = 1'b0;
            end
          end
          if (g_die[0].u_dut.u_die.g_slice[3].u_slice.g_fabric.u_freq.freq_evt_valid &&
              (g_die[0].u_dut.u_die.g_slice[3].u_slice.g_fabric.u_freq.freq_evt_code == 8'd7)) begin
            fv_expiries++;
            fv_expiry_cycle = cycle;
          end
        end
      join_none

      // CONTENTION ON ONE LINE
      // Every core of both dies takes one line exclusive, or reads it, again and again, with no
      // store in between so that every grant must carry the model's value.
      watch_line = line_at(0, 1, 120);
      mem_poke(watch_line);
      workers_done = 0;
      for (int w = 0; w < DIES * CORES; w++) begin
        automatic int d = w / CORES;
        automatic int c = w % CORES;
        automatic int unsigned local_rng = 32'hFA17_0000 ^ seed ^ (w * 32'h9E37_79B9);
        fork
          begin
            // each worker steps its own copy, since a forked process may not take a variable of
            // the loop by reference
            automatic int unsigned worker_rng = local_rng;
            for (int op = 0; op < FAIR_ITER; op++) begin
              if (xorshift(worker_rng) % 4 == 0) fetch(d, c, CMD_FETCH_RO, watch_line, ST_GRANT_RO, 1'b1);
              else fetch(d, c, CMD_FETCH_EX, watch_line, ST_GRANT_EX, 1'b1);
              if (op == FAIR_ITER - 1) workers_done++;
            end
          end
        join_none
      end
      // the wire monitor runs on, so the workers are counted rather than waited for
      wait (workers_done == DIES * CORES);
      repeat (100) @(posedge clk);
      $display("tb_fabric: contention on one line, %0d requests served, %0d rejects, most %0d, %0d FV broadcasts",
               requests_seen, rejects_total, max_rejects, fv_seen);
      $display("figure reject-bound-unit: measured %0d rejects, target %0d", max_rejects, REJECT_TARGET);
      checks++;
      if (requests_seen != DIES * CORES * FAIR_ITER) begin
        failures++;
        $display("FAIL %0d core responses seen on the contended line, expected %0d", requests_seen,
                 DIES * CORES * FAIR_ITER);
      end
      checks++;
      if (max_rejects > REJECT_TARGET) begin
        failures++;
        $display("FAIL a request was rejected %0d times, more than %0d", max_rejects, REJECT_TARGET);
      end
      checks++;
      if (rejects_total == 0 || fv_seen == 0) begin
        failures++;
        $display("FAIL the contention case made %0d rejects and %0d FV broadcasts, so it did not exercise the interlock",
                 rejects_total, fv_seen);
      end

      // REJECT AFTER LOCAL XIS
      // Die 0 owns a changed line in core 0. Die 1 takes it exclusive, and the bench marks die 1's
      // first attempt lost while it is open, as conflict rule 3 would, so die 0 has already
      // invalidated its owner when the reject comes. The retry must complete with the stored data,
      // and both dies must then read what a later store wrote.
      begin
        line_t line;
        int slice;
        bit injected;
        logic [5:0] lost_trk;
        line = line_at(0, 2, 124);
        slice = 2;
        watch_line = line;
        mem_poke(line);
        xi_answers = 0;
        reject_after_xi = 0;
        fetch(0, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
        store(0, 0, line, 1'b0, 32'h00FF_00FF, {8{32'hFA1E_0001}});
        injected = 1'b0;
        fork
          fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
          begin : inject
            int waited;
            waited = 0;
            while (!injected && waited < TIMEOUT) begin
              @(negedge clk);
              waited++;
              for (int t = 0; t < 48; t++) begin
                if (!injected && (g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.u_trk.state_q[t] == 3'd2) &&
                    (g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.u_trk.line_q[t] == line)) begin
                  lost_trk = 6'(t);
                  force g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.fsnp_lost_trk = lost_trk;
                  force g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.fsnp_lost_valid = 1'b1;
                  injected = 1'b1;
                end
              end
            end
            @(negedge clk);
            release g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.fsnp_lost_valid;
            release g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.fsnp_lost_trk;
          end
        join
        checks++;
        if (!injected || xi_answers == 0 || reject_after_xi != 1) begin
          failures++;
          $display("FAIL reject after XI: loss injected %0b, %0d XI Sent answers from die 0, %0d reject combines after one (1 expected), slice %0d",
                   injected, xi_answers, reject_after_xi, slice);
        end
        fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
        fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
        store(1, 0, line, 1'b1, 32'hF0F0_0F0F, {8{32'hFA1E_0002}});
        fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
        fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      end

      // FV ENTRY TIME-OUT
      // Both dies read a fresh line at once, so die 1 loses under rule 3 and comes back with FV.
      // The bench hides every combined response from the FV table of die 0's slice, so die 0's
      // entry for die 1 can only clear by TO_FV, which must log requester code 7 once.
      begin
        line_t line;
        bit got_fv;
        int tries;
        longint fv_cycle;
        longint expiry_cycle;
        apb_write(0, BL2_REG_TO_FV, 32'd400);
        apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
        apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_before);
        got_fv = 1'b0;
        tries = 0;
        fv_seen = 0;
        force g_die[0].u_dut.u_die.g_slice[3].u_slice.g_fabric.u_freq.fsnp_cr_valid = 1'b0;
        while (!got_fv && tries < 8) begin
          line = line_at(0, 3, 130 + tries);
          watch_line = line;
          mem_poke(line);
          fork
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
          join
          got_fv = (fv_seen != 0);
          tries++;
        end
        fv_cycle = cycle;

        // The entry holds admission on die 0's slice 3, so a read of the line that die 0 now
        // holds is taken only after the expiry.
        if (got_fv) begin
          fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
          checks++;
          if (!((fv_expiries != 0) && (fv_expiry_cycle > fv_cycle) && (fv_expiry_cycle < cycle))) begin
            failures++;
            $display("FAIL die 0 read issued at cycle %0d was answered at cycle %0d, FV expiry at cycle %0d (%0d expiries): not held by the FV entry",
                     fv_cycle, cycle, fv_expiry_cycle, fv_expiries);
          end
        end
        while (fv_expiries == 0 && cycle < fv_cycle + 2000) @(posedge clk);
        expiry_cycle = fv_expiry_cycle;
        release g_die[0].u_dut.u_die.g_slice[3].u_slice.g_fabric.u_freq.fsnp_cr_valid;
        repeat (50) @(posedge clk);
        apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_after);
        apb_read(0, BL2_REG_LOG_STATUS, word);
        checks++;
        if (!got_fv) begin
          failures++;
          $display("FAIL no FV broadcast from die 1 in %0d contended reads", tries);
        end else if (!word[BL2_LOG_VALID_BIT] || (word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FREQ) ||
                     (word[BL2_LOG_CODE_LSB+:8] != 8'd7)) begin
          failures++;
          $display("FAIL die 0 log after the hidden FV request: valid %0b unit %0d code %0d, expected unit 6 code 7",
                   word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8]);
        end else begin
          logic [31:0] addr_low;
          logic [31:0] syndrome;
          apb_read(0, BL2_REG_LOG_ADDR_L, addr_low);
          apb_read(0, BL2_REG_LOG_SYND, syndrome);
          // die 1 is on die 0's link 0
          if ((addr_low != 32'({line, 6'd0})) || (syndrome[15:0] != 16'h0004)) begin
            failures++;
            $display("FAIL FV time-out logged address 0x%0h syndrome 0x%0h, expected 0x%0h and 0x4", addr_low,
                     syndrome, 32'({line, 6'd0}));
          end
        end
        checks++;
        if (count_after != count_before + 1) begin
          failures++;
          $display("FAIL die 0 requester event counter went from %0d to %0d, expected one FV time-out",
                   count_before, count_after);
        end
        $display("tb_fabric: FV time-out logged at cycle %0d, the last contended read ended at cycle %0d (TO_FV 400)",
                 expiry_cycle, fv_cycle);
        apb_write(0, BL2_REG_TO_FV, BL2_TO_FV_RESET);
      end

      // REJECT LIMIT
      // With LIMITS.REJECT at 0 on die 1, a request of die 1 that is rejected once completes with
      // ERROR and logs requester code 6. The line is homed on die 0, so die 0 answers every snoop
      // of it with FINAL clear unless it rejects, and the wires show whether die 1 was rejected:
      // by an IM Reject answer, whose syndrome names die 0 on link 2, or by a reject combine of its
      // own (lost under rule 3 at die 1), whose syndrome names die 1 on link 3.
      begin
        line_t line;
        int tries;
        bit rejected;
        logic [31:0] addr_low;
        logic [31:0] syndrome;
        logic [15:0] want_syndrome;
        apb_write(1, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FFFF) | (32'd200 << BL2_LIMITS_BACKOFF_LSB));
        apb_write(1, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
        apb_read(1, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_before);
        rejected = 1'b0;
        tries = 0;
        while (!rejected && tries < 8) begin
          line = line_at(0, 0, 150 + tries);
          watch_line = line;
          mem_poke(line);
          reject_answers = 0;
          reject_combines = 0;
          limit_status = ST_DONE;
          fork
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            begin : limited
              logic [BL2_TAG_W-1:0] tag;
              int waited;
              tag = BL2_TAG_W'(next_tag++);
              @(negedge clk);
              req_valid[1][0] = 1'b1;
              req_cmd[1][0+:BL2_CMD_W] = CMD_FETCH_RO;
              req_tag[1][0+:BL2_TAG_W] = tag;
              req_addr[1][0+:BL2_PA_W] = {line, 6'd0};
              do @(posedge clk); while (!req_ready[1][0]);
              @(negedge clk);
              req_valid[1][0] = 1'b0;
              waited = 0;
              while (waited < TIMEOUT) begin
                @(posedge clk);
                waited++;
                if (rsp_valid[1][0] && (rsp_tag[1][0+:BL2_TAG_W] == tag)) begin
                  limit_status = rsp_status[1][0+:BL2_STAT_W];
                  break;
                end
              end
              repeat (4) @(posedge clk);
            end
          join
          rejected = (reject_answers != 0) || (reject_combines != 0);
          checks++;
          if (limit_status != (rejected ? ST_ERROR : ST_GRANT_RO)) begin
            failures++;
            $display("FAIL die 1 read of line 0x%0h with LIMITS.REJECT 0: status %0d, expected %0d (%0d reject answers, %0d reject combines)",
                     line, limit_status, rejected ? ST_ERROR : ST_GRANT_RO, reject_answers, reject_combines);
          end
          tries++;
        end
        want_syndrome = {last_seq[1], (reject_answers != 0) ? 8'h02 : 8'h07};
        apb_read(1, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_after);
        apb_read(1, BL2_REG_LOG_STATUS, word);
        apb_read(1, BL2_REG_LOG_ADDR_L, addr_low);
        apb_read(1, BL2_REG_LOG_SYND, syndrome);
        checks++;
        if (!rejected) begin
          failures++;
          $display("FAIL die 1 was not rejected in %0d contended reads, so the reject limit was not reached", tries);
        end else if (!word[BL2_LOG_VALID_BIT] || (word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FREQ) ||
                     (word[BL2_LOG_CODE_LSB+:8] != 8'd6) || (addr_low != 32'({line, 6'd0})) ||
                     (syndrome[15:0] != want_syndrome) || (count_after != count_before + 1)) begin
          failures++;
          $display("FAIL die 1 reject limit log: valid %0b unit %0d code %0d address 0x%0h syndrome 0x%0h, counter %0d to %0d; expected unit 6 code 6 address 0x%0h syndrome 0x%0h, one event",
                   word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8], addr_low,
                   syndrome[15:0], count_before, count_after, 32'({line, 6'd0}), want_syndrome);
        end
        $display("tb_fabric: reject limit reached after %0d contended reads, syndrome 0x%0h", tries, syndrome[15:0]);
        apb_write(1, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FF00) | (32'd200 << BL2_LIMITS_BACKOFF_LSB));
      end

      // ONE FV REQUEST PER SLICE
      // Both dies read two lines of one slice at once, so die 1 can be rejected on both. Its two
      // rejected requests must then take the FV token one after the other: the second line's
      // first FV broadcast comes only after die 1's core has its answer for the first line.
      begin
        line_t pair[2];
        int unsigned pair_bcast[2];
        longint first_fv[2];
        longint answered[2];
        int tries;
        bit both;
        both = 1'b0;
        tries = 0;
        while (!both && tries < 6) begin
          for (int k = 0; k < 2; k++) begin
            pair[k] = line_at(0, 1, 160 + 2 * tries + k);
            mem_poke(pair[k]);
            pair_bcast[k] = 0;
            first_fv[k] = 0;
            answered[k] = 0;
          end
          watch_line = pair[0];
          fork
            fetch(0, 0, CMD_FETCH_RO, pair[0], ST_GRANT_RO, 1'b1);
            fetch(0, 1, CMD_FETCH_RO, pair[1], ST_GRANT_RO, 1'b1);
            fetch(1, 0, CMD_FETCH_RO, pair[0], ST_GRANT_RO, 1'b1);
            fetch(1, 1, CMD_FETCH_RO, pair[1], ST_GRANT_RO, 1'b1);
            begin : pair_watch
              while (answered[0] == 0 || answered[1] == 0) begin
                logic [255:0] r1;
                @(posedge clk);
                r1 = tx_r1_data[1][LINK_OF[1]*256+:256];
                for (int k = 0; k < 2; k++) begin
                  if (tx_r1_valid[1][LINK_OF[1]] && (tx_r1_hdr[1][LINK_OF[1]*FH+:3] == 3'd1) &&
                      (r1[66:25] == pair[k])) begin
                    pair_bcast[k]++;
                    if (r1[23] && (first_fv[k] == 0)) first_fv[k] = cycle;
                  end
                  if (rsp_valid[1][k] && !rsp_beat[1][k] && (answered[k] == 0)) answered[k] = cycle;
                end
              end
            end
          join
          both = (pair_bcast[0] > 1) && (pair_bcast[1] > 1);
          tries++;
        end
        checks++;
        if (!both) begin
          failures++;
          $display("FAIL die 1 was not rejected on both lines of one slice in %0d tries", tries);
        end else begin
          int first;
          first = (first_fv[0] < first_fv[1]) ? 0 : 1;
          $display("tb_fabric: two rejected requests of one slice: FV broadcasts at cycles %0d and %0d, answers at %0d and %0d",
                   first_fv[0], first_fv[1], answered[0], answered[1]);
          if ((first_fv[0] == 0) || (first_fv[1] == 0) || (first_fv[1 - first] <= answered[first])) begin
            failures++;
            $display("FAIL die 1's second rejected request of slice 1 broadcast with FV at cycle %0d, before its first was answered at cycle %0d",
                     first_fv[1 - first], answered[first]);
          end
        end
      end

      // every first attempt without FV and every retry with it, over all five cases
      checks++;
      if (fv_bad != 0) begin
        failures++;
        $display("FAIL %0d broadcasts had the wrong FV flag", fv_bad);
      end

      if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
      else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
      $finish;
    end
