  // DMA WRITE TO A MULTICOPY LINE
  // The first pass of the write is answered RC_FABRIC. Once its FC_IO_WRITE combine is in, the
  // tracker passes again as the owner, and the line takes the XI, lock and merge steps of an
  // exclusive line. Only a write with strobe holes books the read slots.
  task automatic op_io_write_owned(int trk, line_t line, logic [63:0] strb);
    int grant;
    result_t r;
    data_t value;
    bit finish = 0;
    bit merge = (strb != '1);
    logic [CORES-1:0] xi_vec = '0;
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
    tbuf_data[PC_IO][trk][0] = value[255:0];
    tbuf_data[PC_IO][trk][1] = value[511:256];
    tbuf_strb[PC_IO][trk][0] = strb[31:0];
    tbuf_strb[PC_IO][trk][1] = strb[63:32];
    tbuf_poison[PC_IO][trk] = 0;
    io_act_valid[trk] = 1'b1;
    io_act_line[trk*42+:42] = line;

    // before the combine
    pass_io_merge(trk, PT_IO_WRITE, line, '0, merge, 0, grant);
    wait_result(PC_IO * 64 + trk, grant, r);
    checks++;
    if (r.code !== RC_FABRIC) fail($sformatf("owned case %h: first pass code %0d", line, r.code));
    check_entry("owned case first pass", r, line);

    // after the combine
    io_pass_owned = 1'b1;
    forever begin
      pass_io_merge(trk, finish ? PT_FINISH : PT_IO_WRITE, line, xi_vec, merge, 0, grant);
      wait_result(PC_IO * 64 + trk, grant, r);
      checks++;
      if (finish) lines[line].vec = lines[line].vec & ~xi_vec;
      if (lines[line].vec != 0) begin
        if (r.code !== RC_XI || r.xi_vec !== lines[line].vec)
          fail($sformatf("owned write %h with copies %b: code %0d xi %b", line, lines[line].vec,
                         r.code, r.xi_vec));
        if (!st_cx(lines[line].state)) lines[line].vec = '0;
        lines[line].state = DS_IOLOCK;
        check_entry("owned write lock", r, line);
        xi_vec = r.xi_vec;
        finish = 1;
        repeat (3) @(posedge clk);
        continue;
      end
      if (r.code !== RC_DONE) fail($sformatf("owned write %h: code %0d", line, r.code));
      lines[line].state = DS_IM_EX_CH;
      lines[line].data = merge_line(lines[line].data, strb, value);
      if (strb == '1) lines[line].poison = 2'b00;
      check_entry("owned write", r, line);
      if (merge) begin
        int limit = cycle + 10;
        while (dat_beats[trk].size() < 2 && cycle < limit) @(posedge clk);
        #1;
        checks++;
        if (dat_beats[trk].size() < 2) begin
          fail($sformatf("array beats of the owned write into %h missing", line));
        end else begin
          xfer_t b0 = dat_beats[trk].pop_front();
          xfer_t b1 = dat_beats[trk].pop_front();
          if ({b1.poison, b0.poison} !== lines[line].poison)
            fail($sformatf("owned write into %h poison %b%b, model %b", line, b1.poison, b0.poison,
                           lines[line].poison));
        end
      end
      repeat (3) @(posedge clk);
      checks++;
      if (dat_beats[trk].size() != 0) fail($sformatf("owned write into %h sent array beats", line));
      break;
    end
    io_pass_owned = 1'b0;
    io_act_valid[trk] = 1'b0;
  endtask

  task automatic multicopy_write_case();
    line_t shared_line = make_line(80, 9);
    line_t master_line = make_line(81, 9);
    line_t clean_line = make_line(82, 9);
    line_t poisoned_line = make_line(83, 9);
    logic [63:0] holes = 64'h0f0f_ff00_00ff_f0f0;

    // MC_RO with local copies, another die IM
    op_fetch(3, 1, CMD_FETCH_RO, shared_line, 0);
    set_entry(shared_line, DS_MC_RO, 4'b0010);
    op_io_write_owned(2, shared_line, holes);
    op_io_read(2, shared_line);
    op_fetch(3, 0, CMD_FETCH_EX, shared_line, 0);

    // IM_MC_RO_CH, whole line
    op_fetch(3, 0, CMD_FETCH_RO, master_line, 0);
    set_entry(master_line, DS_IM_MC_RO_CH, 4'b0001);
    op_io_write_owned(4, master_line, '1);
    op_io_read(4, master_line);
    op_fetch(3, 2, CMD_FETCH_EX, master_line, 0);

    // IM_MC_RO with no local copy
    op_fetch(3, 1, CMD_FETCH_RO, clean_line, 0);
    set_entry(clean_line, DS_IM_MC_RO, 4'b0000);
    op_io_write_owned(5, clean_line, ~holes);
    op_io_read(5, clean_line);

    // poisoned multicopy, a partial write keeps the poison and a whole-line write clears it
    op_fetch(3, 2, CMD_FETCH_RO, poisoned_line, 1);
    set_entry(poisoned_line, DS_MC_RO, 4'b0100);
    op_io_write_owned(6, poisoned_line, holes);
    op_io_read(6, poisoned_line);
    op_fetch(3, 2, CMD_FETCH_RO, poisoned_line, 0);
    set_entry(poisoned_line, DS_MC_RO, 4'b0100);
    op_io_write_owned(6, poisoned_line, '1);
    op_io_read(6, poisoned_line);
    $display("tb_pipe: multicopy DMA write case done at cycle %0d", cycle);
  endtask
