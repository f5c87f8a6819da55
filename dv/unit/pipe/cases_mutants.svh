  // FIRST PASS GRANTS
  int new_grants[$];

  always @(posedge clk) begin
    if (lfc_new_valid && pipe_new_ready) new_grants.push_back(int'(cycle));
  end

  // DATA BANK SLOTS
  // A first pass reads its bank at P5 and P6. A second first pass to another set of the same
  // data bank, offered the cycle after the first is granted, overlaps at P6 and is held once, and
  // two cycles behind it nothing overlaps, so it must be granted then.
  task automatic bank_slot_case();
    line_t first_line = make_line(60, 2);
    line_t second_line = make_line(61, 2 + DATA_BANKS);

    op_fetch(3, 0, CMD_FETCH_RO, first_line, 0);
    op_fetch(4, 0, CMD_FETCH_RO, second_line, 0);
    repeat (10) @(posedge clk);
    new_grants.delete();
    fork
      op_fetch(3, 1, CMD_FETCH_RO, first_line, 0);
      op_fetch(4, 2, CMD_FETCH_RO, second_line, 0);
    join
    checks++;
    if (new_grants.size() != 2)
      fail($sformatf("bank slot case: %0d first passes granted, expected 2", new_grants.size()));
    else if (new_grants[1] - new_grants[0] != 2)
      fail($sformatf("bank slot case: second first pass granted %0d cycles after the first, expected 2",
                     new_grants[1] - new_grants[0]));
    $display("tb_pipe: bank slot case done at cycle %0d", cycle);
  endtask

  // POISONED WORD
  // Every check bit of one word is inverted in the array, which gives that word the stored poison
  // syndrome. The next fetch must end POISON on the beat that holds the word, whichever read
  // port reads that beat. The fill writes its second beat at P8, after the core has had its
  // response, so the array is changed only a few cycles later or the fill would overwrite it.
  task automatic poisoned_word_case(int beat, int word);
    line_t line = make_line(62 + beat, 3);

    op_fetch(5, 0, CMD_FETCH_RO, line, 0);
    repeat (4) @(posedge clk);
    for (int check_bit = 0; check_bit < 8; check_bit += 2) begin
      flip_data(line, beat, BL2_BEAT_W + word * 8 + check_bit, BL2_BEAT_W + word * 8 + check_bit + 1);
    end
    lines[line].poison[beat] = 1'b1;
    op_fetch(5, 1, CMD_FETCH_RO, line, 0);
    $display("tb_pipe: poisoned word %0d of beat %0d case done at cycle %0d", word, beat, cycle);
  endtask
