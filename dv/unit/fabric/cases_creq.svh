    // REQUESTER CONTAINMENT CASES
    // Run with +creq in place of the rest of the sequence, all cases or one half of them. Every case uses die 0's slice 0 as the
    // requester and disturbs what its requester is given by the link multiplexer (link 0, from
    // die 1): a response dropped, held and given late, given twice, or with its code changed. A
    // dropped data message loses its data tag and both beats, as a source that never sends them.
    if ($test$plusargs("creq")) begin : creq_cases
      // injector controls, read by the injector process below
      int r2_type;  // region-2 type to act on
      int r2_mode;  // 0 drop, 1 drop and keep for late delivery, 2 copy for a second delivery, 3 change the code
      int r2_left;  // messages still to act on
      int r2_done;
      int r2_code;  // new code for mode 3
      int r1_left;  // data beats still to drop
      bit late_go;
      bit dup_go;
      bit late_full;
      bit dup_full;
      logic [2:0] late_type;
      logic [63:0] late_data;
      logic [2:0] dup_type;
      logic [63:0] dup_data;
      int data_save;  // data messages still to copy for a later stray delivery
      bit stray_go;
      logic [63:0] stray_tag;
      logic [255:0] stray_beat[2];
      int stray_beats;
      int stray_send;  // copied beats still to give
      int stray_which;
      logic [63:0] changed;

      // expectations of the bench's own model
      int crd_expect;  // snoop credits of die 1 slice 0 held by die 0 slice 0
      logic [31:0] word;
      logic [31:0] count_before;
      logic [31:0] count_after;
      int unsigned bcast_before;
      int case_fail;
      int part;  // +creq_part=1 or 2 runs one half, so that each half is a shorter run
      int order[$];
      int kase;

`define CREQ_FREQ g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq

      r2_left = 0;
      r2_done = 0;
      r1_left = 0;
      late_go = 0;
      dup_go = 0;
      late_full = 0;
      dup_full = 0;
      data_save = 0;
      stray_go = 0;
      stray_beats = 2;
      stray_send = 0;

      // INJECTOR
      // Acts at the falling edge on what the requester samples at the next rising edge, and
      // releases at the next falling edge before it looks again. A copy is given only in a cycle
      // in which the multiplexer offers nothing to the requester.
      fork
        forever begin
          @(negedge clk);
          release `CREQ_FREQ.mux_frq_r2_dlv_valid;
          release `CREQ_FREQ.mux_r2_dlv_type;
          release `CREQ_FREQ.mux_r2_dlv_data;
          release `CREQ_FREQ.mux_frq_r1_dlv_valid;
          release `CREQ_FREQ.mux_r1_dlv_type;
          release `CREQ_FREQ.mux_r1_dlv_beat;
          release `CREQ_FREQ.mux_r1_dlv_data;
          release `CREQ_FREQ.frq_r1_dlv_ready;
          #0;
          if (stray_send == 3) stray_send = 2;

          // region 2: drop, keep, copy or change one message
          if ((r2_left > 0) && `CREQ_FREQ.mux_frq_r2_dlv_valid[0] &&
              (`CREQ_FREQ.mux_r2_dlv_type[2:0] == 3'(r2_type))) begin
            r2_left--;
            r2_done++;
            if ((r2_type == 4) && (r2_mode < 2)) r1_left += 2;
            case (r2_mode)
              0, 1: begin
                if (r2_mode == 1) begin
                  late_type = `CREQ_FREQ.mux_r2_dlv_type[2:0];
                  late_data = `CREQ_FREQ.mux_r2_dlv_data[63:0];
                  late_full = 1;
                end
                force `CREQ_FREQ.mux_frq_r2_dlv_valid = '0;
              end
              2: begin
                dup_type = `CREQ_FREQ.mux_r2_dlv_type[2:0];
                dup_data = `CREQ_FREQ.mux_r2_dlv_data[63:0];
                dup_full = 1;
              end
              default: begin
                changed = `CREQ_FREQ.mux_r2_dlv_data[63:0];
                changed[31:28] = 4'(r2_code);
                force `CREQ_FREQ.mux_r2_dlv_data = {128'd0, changed};
              end
            endcase
          end else if ((data_save > 0) && `CREQ_FREQ.mux_frq_r2_dlv_valid[0] &&
                       (`CREQ_FREQ.mux_r2_dlv_type[2:0] == 3'd4)) begin
            stray_tag = `CREQ_FREQ.mux_r2_dlv_data[63:0];
            data_save--;
          end else if (dup_go && dup_full && !`CREQ_FREQ.mux_frq_r2_dlv_valid[0]) begin
            dup_go = 0;
            dup_full = 0;
            force `CREQ_FREQ.mux_frq_r2_dlv_valid = 3'b001;
            force `CREQ_FREQ.mux_r2_dlv_type = {6'd0, dup_type};
            force `CREQ_FREQ.mux_r2_dlv_data = {128'd0, dup_data};
          end else if (late_go && late_full && !`CREQ_FREQ.mux_frq_r2_dlv_valid[0]) begin
            late_go = 0;
            late_full = 0;
            force `CREQ_FREQ.mux_frq_r2_dlv_valid = 3'b001;
            force `CREQ_FREQ.mux_r2_dlv_type = {6'd0, late_type};
            force `CREQ_FREQ.mux_r2_dlv_data = {128'd0, late_data};
          end else if (stray_go && !`CREQ_FREQ.mux_frq_r2_dlv_valid[0]) begin
            stray_go = 0;
            stray_send = 3;
            force `CREQ_FREQ.mux_frq_r2_dlv_valid = 3'b001;
            force `CREQ_FREQ.mux_r2_dlv_type = 9'd4;
            force `CREQ_FREQ.mux_r2_dlv_data = {128'd0, stray_tag};
          end

          // region 1: drop beats, copy beats, or give the copied beats again after their tag
          if ((r1_left > 0) && `CREQ_FREQ.mux_frq_r1_dlv_valid[0]) begin
            // the beat is taken from the multiplexer, and the requester never sees it
            r1_left--;
            force `CREQ_FREQ.mux_frq_r1_dlv_valid = '0;
            force `CREQ_FREQ.frq_r1_dlv_ready = 3'b001;
          end else if ((stray_beats < 2) && `CREQ_FREQ.mux_frq_r1_dlv_valid[0] &&
                       `CREQ_FREQ.frq_r1_dlv_ready[0]) begin
            stray_beat[`CREQ_FREQ.mux_r1_dlv_beat[0]] = `CREQ_FREQ.mux_r1_dlv_data[255:0];
            stray_beats++;
          end else if ((stray_send > 0) && (stray_send < 3) && !`CREQ_FREQ.mux_frq_r1_dlv_valid[0]) begin
            stray_which = 2 - stray_send;
            stray_send--;
            force `CREQ_FREQ.mux_frq_r1_dlv_valid = 3'b001;
            force `CREQ_FREQ.mux_r1_dlv_type = 9'd3;
            force `CREQ_FREQ.mux_r1_dlv_beat = 3'(stray_which);
            force `CREQ_FREQ.mux_r1_dlv_data = {512'd0, stray_beat[stray_which]};
          end
        end
      join_none

      // timers short enough for the bench, in the order the specification requires
      apb_write(0, BL2_REG_TO_PRESP, 32'd400);
      apb_write(0, BL2_REG_TO_FRESP, 32'd800);
      apb_read(0, BL2_REG_SNP_CRD, word);
      crd_expect = int'(word[BL2_SNP_CRD_W-1:0]);

      // The link case goes with the lost final response, whose credit its link init restores.
      part = 0;
      void'($value$plusargs("creq_part=%d", part));
      order = {};
      if (part != 2) order = {0, 1, 2, 3, 4, 5, 6, 13};
      if (part != 1) order = {order, 7, 8, 9, 10, 11, 12};

      for (int step = 0; step < order.size(); step++) begin
        line_t line;
        int want_bcast;
        int want_events[$];
        string name;
        kase = order[step];
        case_fail = 0;
        line = line_at(kase % 2, 0, 120 + 4 * kase);
        mem_poke(line);
        want_events = {};
        apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
        apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_before);
        bcast_before = n_bcast[0];
        r2_done = 0;

        case (kase)
          0, 1: begin
            // The partial response of die 1 (a final Miss, or the home's Miss) is lost. TO_PRESP
            // combines ABORT, die 1 answers the ABORT with a final response, and the reissue
            // with the next sequence number completes.
            name = "partial response lost";
            r2_type = 1;
            r2_mode = 0;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            want_bcast = 2;
            want_events = {1};
          end
          2: begin
            // The partial response comes after the reissue has completed, and is a stray.
            name = "partial response late";
            r2_type = 1;
            r2_mode = 1;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            late_go = 1;
            wait (!late_full);
            want_bcast = 2;
            want_events = {1, 5};
          end
          3, 4: begin
            // Die 1 is not the home, so an MM Reject from it is inconsistent, and so is a Local
            // IM Hit from another die.
            name = (kase == 3) ? "MM Reject from a die that is not the home" : "Local IM Hit from another die";
            line = line_at(0, 0, 120 + 4 * kase);
            mem_poke(line);
            r2_type = 1;
            r2_mode = 3;
            r2_code = (kase == 3) ? 3 : 6;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            want_bcast = 2;
            want_events = {2};
          end
          5, 6: begin
            // Die 1 reads the line and then die 0, which so becomes its master with a read-only
            // copy left on die 1, and upgrades on its own entry. Die 1's RO Hit and XI Sent is
            // turned into an IM Hit: two master hits in one set. In case 6 the final responses to the ABORT and both resends are lost as well,
            // so the attempt completes without them and die 1's credit stays owed.
            name = (kase == 5) ? "IM Hit beside Local IM Hit" : "two master hits, final response lost";
            line = line_at(0, 0, 120 + 4 * kase);
            mem_poke(line);
            fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
            apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_before);
            bcast_before = n_bcast[0];
            r2_type = 1;
            r2_mode = 3;
            r2_code = 1;
            r2_left = 1;
            fork
              fetch(0, 1, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
              if (kase == 6) begin
                wait (r2_left == 0);
                r2_type = 3;
                r2_mode = 0;
                r2_left = 3;
              end
            join
            want_bcast = 2;
            want_events = (kase == 5) ? '{2} : '{2, 3};
            if (kase == 6) crd_expect--;
          end
          7: begin
            // A second copy of die 1's partial response comes after the set has combined.
            name = "partial response twice";
            line = line_at(0, 0, 120 + 4 * kase);
            mem_poke(line);
            r2_type = 1;
            r2_mode = 2;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            dup_go = 1;
            wait (!dup_full);
            want_bcast = 1;
            want_events = {5};
          end
          8: begin
            // The home's memory data after a Miss combine is lost: data time-out and reissue.
            name = "memory data lost";
            line = line_at(1, 0, 120 + 4 * kase);
            mem_poke(line);
            r2_type = 4;
            r2_mode = 0;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            want_bcast = 2;
            want_events = {4};
          end
          9: begin
            // Die 1 masters the line and its IM data is lost: the fill is poisoned, and the line
            // stays poisoned for a later read.
            name = "IM data lost";
            line = line_at(1, 0, 120 + 4 * kase);
            mem_poke(line);
            fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
            apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_before);
            bcast_before = n_bcast[0];
            r2_type = 4;
            r2_mode = 0;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_POISON, 1'b0);
            want_bcast = 1;
            want_events = {4};
          end
          10: begin
            // The home's final response comes twice, and the second copy returns no credit.
            name = "final response twice";
            line = line_at(1, 0, 120 + 4 * kase);
            mem_poke(line);
            r2_type = 3;
            r2_mode = 2;
            r2_left = 1;
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            wait (r2_left == 0);
            repeat (100) @(posedge clk);
            dup_go = 1;
            wait (!dup_full);
            want_bcast = 1;
            want_events = {5};
          end
          11: begin
            // The data tag and both beats of a completed fill come again. The tag is a stray,
            // its beats are dropped, and a later fill pairs with its own tag.
            name = "data message twice";
            line = line_at(1, 0, 120 + 4 * kase);
            mem_poke(line);
            data_save = 1;
            stray_beats = 2;
      stray_send = 0;
            fork
              fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
              begin
                wait (data_save == 0);
                stray_beats = 0;
              end
            join
            wait (stray_beats == 2);
            repeat (100) @(posedge clk);
            stray_go = 1;
            wait (!stray_go && (stray_send == 0));
            repeat (20) @(posedge clk);
            line = line_at(1, 0, 121 + 4 * kase);
            mem_poke(line);
            fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
            want_bcast = 2;
            want_events = {5};
          end
          12: begin
            // Every partial response of die 1 is lost, and with LIMITS.REJECT at 2 the third
            // ABORT answers ERROR.
            name = "reissue limit";
            apb_write(0, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FFFF) | (32'd200 << BL2_LIMITS_BACKOFF_LSB) |
                      (32'd2 << BL2_LIMITS_REJECT_LSB));
            r2_type = 1;
            r2_mode = 0;
            r2_left = 3;
            fetch(0, 0, CMD_FETCH_RO, line, ST_ERROR, 1'b0);
            r2_left = 0;
            apb_write(0, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FF00) | (32'd200 << BL2_LIMITS_BACKOFF_LSB));
            want_bcast = 3;
            want_events = {1, 1, 1, 6};
          end
          default: begin
            // Die 1's answer is held while die 0 disables the link: the broadcast completes
            // with the answer counted as missing, and the reissue finds no die to broadcast to,
            // so the locally homed line is read from memory. Link init then restores every
            // credit, including the one left owed above.
            name = "die disabled while its answer is outstanding";
            line = line_at(0, 0, 120 + 4 * kase);
            mem_poke(line);
            r2_type = 1;
            r2_mode = 0;
            r2_left = 1;
            fork
              fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
              begin
                wait (r2_left == 0);
                apb_write(0, BL2_REG_LINK_CTRL, 32'h0);
              end
            join
            want_bcast = 1;
            want_events = {1};
          end
        endcase

        // let late copies and final responses settle
        repeat (1000) @(posedge clk);

        // outcome, log entry, counter and credits
        apb_read(0, BL2_REG_UNIT_CNT + 4 * BL2_UNIT_FREQ, count_after);
        checks++;
        if (count_after - count_before != want_events.size()) begin
          case_fail++;
          $display("FAIL creq case %0d (%s): %0d requester events counted, expected %0d", kase, name,
                   count_after - count_before, want_events.size());
        end
        // With the link disabled in the last case the log's first entry is the link's own.
        apb_read(0, BL2_REG_LOG_STATUS, word);
        if (kase != 13) checks++;
        if ((kase != 13) && (!word[BL2_LOG_VALID_BIT] || (word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FREQ) ||
                             (word[BL2_LOG_CODE_LSB+:8] != 8'(want_events[0])))) begin
          case_fail++;
          $display("FAIL creq case %0d (%s): log valid %0b unit %0d code %0d, expected unit %0d code %0d", kase,
                   name, word[BL2_LOG_VALID_BIT], word[BL2_LOG_UNIT_LSB+:4], word[BL2_LOG_CODE_LSB+:8],
                   BL2_UNIT_FREQ, want_events[0]);
        end
        // A stray names no line. Every event here names link 0 and die 1.
        apb_read(0, BL2_REG_LOG_SYND, word);
        if (kase != 13) checks++;
        if ((kase != 13) && (word[3:0] != 4'b0100)) begin
          case_fail++;
          $display("FAIL creq case %0d (%s): syndrome 0x%0h, expected link 0 and die 1 in [3:0]", kase, name,
                   word[15:0]);
        end
        if ((want_events[0] != 5) && (kase != 13)) begin
          apb_read(0, BL2_REG_LOG_ADDR_L, word);
          checks++;
          if (word != 32'({line_at(kase % 2, 0, 120 + 4 * kase), 6'd0}) && word != 32'({line, 6'd0})) begin
            case_fail++;
            $display("FAIL creq case %0d (%s): logged address 0x%0h, line 0x%0h", kase, name, word, line);
          end
        end
        checks++;
        if (n_bcast[0] - bcast_before != want_bcast) begin
          case_fail++;
          $display("FAIL creq case %0d (%s): %0d broadcasts, expected %0d", kase, name,
                   n_bcast[0] - bcast_before, want_bcast);
        end
        if (kase == 13) begin
          apb_write(0, BL2_REG_LINK_CTRL, 32'h1);
          do begin
            repeat (20) @(posedge clk);
            apb_read(0, BL2_REG_STATUS, word);
          end while (!word[BL2_STATUS_LINK_UP_LSB]);
          repeat (50) @(posedge clk);
          apb_read(0, BL2_REG_SNP_CRD, word);
          crd_expect = int'(word[BL2_SNP_CRD_W-1:0]);
        end
        checks++;
        if (int'(`CREQ_FREQ.credit_flat[BL2_SNP_CRD_W-1:0]) != crd_expect) begin
          case_fail++;
          $display("FAIL creq case %0d (%s): die 0 holds %0d credits of die 1, expected %0d", kase, name,
                   `CREQ_FREQ.credit_flat[BL2_SNP_CRD_W-1:0], crd_expect);
        end
        failures += case_fail;
        $display("tb_fabric: creq case %0d (%s) %s", kase, name, case_fail ? "FAIL" : "done");
      end

      // the poisoned line stays poisoned, and a request across the link completes
      if (part != 1) fetch(0, 1, CMD_FETCH_RO, line_at(1, 0, 120 + 4 * 9), ST_POISON, 1'b0);
      begin
        line_t line;
        line = line_at(1, 0, 200);
        mem_poke(line);
        fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      end

`undef CREQ_FREQ

      if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
      else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
      $finish;
    end
