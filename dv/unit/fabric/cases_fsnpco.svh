if ($test$plusargs("fsnpco")) begin : fsnpco_cases
  // MEMORY AFTER A FULL HOME SET
  // Round 1 of each cast-out case above went to memory, so the home's memory holds the stored
  // line.
  if (race_part == 0) for (int sender = 0; sender < DIES; sender++) begin
    automatic int home = 1 - sender;
    automatic line_t line = line_in_set(home, (2 * sender + 1) % SLICES, 5 + 2 * sender, 200);
    automatic ldata_t in_memory = (home == 0) ? g_die[0].u_mem.peek(line) : g_die[1].u_mem.peek(line);
    checks++;
    if (in_memory != image(line)) begin
      failures++;
      $display("FAIL die %0d memory holds %h for line 0x%0h after its cast-out, expected %h", home,
               in_memory[63:0], line, image(line)[63:0]);
    end
  end

  // CAST-OUT AGAINST A SNOOP
  // The home reads the line while the sender casts it out: the read starts 0, 20 or 80 cycles
  // after the sender's requester takes the cast-out, so that the home's broadcast meets the
  // cast-out at the sender, or the cast-out waits at the home for the broadcast. Case 3 does
  // the same into a full home set, and cases 4 and 5 cast out a poisoned line. Whatever the
  // order, both dies must then read one value, the home's memory must hold it when the line
  // went there, and no cast-out may be left open at either end. Every case runs in slice 2.
  // With race_part set, part 1 runs cases 0 to 2 and part 2 cases 3 to 5, without the cast-out
  // cases above.
  for (int k = 0; k < 6; k++) if (race_part == 0 || race_part == k / 3 + 1) begin
    automatic int sender = k % 2;
    automatic int home = 1 - sender;
    automatic int set = 8 + k;
    automatic int delay = (k < 3) ? 20 * k * k : 0;
    automatic bit full_set = (k == 3) || (k == 5);
    automatic bit poisoned = (k >= 4);
    automatic line_t line = line_in_set(home, 2, set, 500 + k);
    automatic int waited = 0;
    automatic int open_co = 0;

    mem_poke(line);
    if (poisoned) begin
      if (home == 0) g_die[0].u_mem.poisoned[line] = 1'b1;
      else g_die[1].u_mem.poisoned[line] = 1'b1;
      fetch(sender, 0, CMD_FETCH_EX, line, ST_POISON, 1'b0);
      if (home == 0) g_die[0].u_mem.poisoned[line] = 1'b0;
      else g_die[1].u_mem.poisoned[line] = 1'b0;
    end else begin
      fetch(sender, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    end
    store(sender, 0, line, 1'(k), 32'hF00F_0FF0, {8{32'hC0CA_0000 | 32'(k)}});

    if (full_set) begin
      for (int i = 0; i < WAYS; i++) begin
        automatic line_t other = line_in_set(home, 2, set, 700 + 20 * k + i);
        mem_poke(other);
        fetch(home, i % CORES, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
      end
    end

    fork
      for (int i = 0; i < WAYS + 4; i++) begin
        automatic line_t other = line_in_set(sender, 2, set, 600 + 30 * k + i);
        mem_poke(other);
        fetch(sender, 1, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
      end
      if (!poisoned) begin
        forever begin
          @(posedge clk);
          waited++;
          if ((sender == 0) && g_die[0].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.co_start) break;
          if ((sender == 1) && g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_freq.co_start) break;
          if (waited > 2 * TIMEOUT) break;
        end
        checks++;
        if (waited > 2 * TIMEOUT) begin
          failures++;
          $display("FAIL die %0d never cast out line 0x%0h", sender, line);
        end
        repeat (delay) @(posedge clk);
        fetch(home, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
        $display("tb_fabric: home die %0d read line 0x%0h %0d cycles after its cast-out started", home, line,
                 delay);
      end
    join
    repeat (2000) @(posedge clk);

    if (full_set) begin
      automatic ldata_t in_memory = (home == 0) ? g_die[0].u_mem.peek(line) : g_die[1].u_mem.peek(line);
      automatic bit memory_poison = (home == 0) ? (g_die[0].u_mem.poisoned.exists(line) && g_die[0].u_mem.poisoned[line]) :
          (g_die[1].u_mem.poisoned.exists(line) && g_die[1].u_mem.poisoned[line]);
      checks++;
      if (poisoned ? !memory_poison : (in_memory != image(line) || memory_poison)) begin
        failures++;
        $display("FAIL die %0d memory holds %h (poison %0b) for line 0x%0h after its cast-out, expected %h (poison %0b)",
                 home, in_memory[63:0], memory_poison, line, image(line)[63:0], poisoned);
      end
    end

    if (poisoned) begin
      fetch(home, 0, CMD_FETCH_RO, line, ST_POISON, 1'b0);
      fetch(sender, 0, CMD_FETCH_RO, line, ST_POISON, 1'b0);
    end else begin
      fetch(home, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      fetch(sender, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    open_co = $countones(g_die[0].u_dut.u_die.g_slice[2].u_slice.u_home.home_co_act_valid) +
              $countones(g_die[1].u_dut.u_die.g_slice[2].u_slice.u_home.home_co_act_valid) +
              $countones(g_die[0].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_fsnp.u_trk.u_co.co_hold_valid) +
              $countones(g_die[1].u_dut.u_die.g_slice[2].u_slice.g_fabric.u_fsnp.u_trk.u_co.co_hold_valid);
    checks++;
    if (open_co != 0) begin
      failures++;
      $display("FAIL %0d cast-outs still open in slice 2 after case %0d", open_co, k);
    end
  end
end
