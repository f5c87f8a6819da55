  // DMA WRITE TO A MULTICOPY LINE
  // The scripted pipe answers the first write pass of a multicopy line RC_FABRIC. The scripted
  // requester answers that tracker's FC_IO_WRITE with go and local data, and the write must then
  // pass again as the owner and finish as on an exclusive line.
  task automatic owned_pass(int s, int trk, bit [41:0] line, bit hit, bit merge);
    if (!fabric_line[s].exists(trk) || fabric_line[s][trk] != line)
      fail($sformatf("owned pass of tracker %0d for line %0h, which was never answered RC_FABRIC", trk, line));
    if (!hit) fail($sformatf("owned pass for line %0h, which has left", line));
    // only a write with strobe holes reads the array of a multicopy it keeps
    if (multicopy_holes.exists(line) && merge != multicopy_holes[line])
      fail($sformatf("owned pass for line %0h books the read slots %0d, strobe holes %0d", line, merge,
                     multicopy_holes[line]));
    if (multicopy[s].exists(line)) begin
      multicopy[s].delete(line);
      multicopy_kind[s].delete(line);
      n_owned = n_owned + 1;
    end
  endtask

  task automatic step_fabric(int s);
    int trk;
    fab_go_valid[s] <= 1'b0;
    if (io_fab_valid[s]) begin
      trk = int'(io_fab_trk[s*3+:3]);
      if (io_fab_cmd[s*3+:3] != FC_IO_WRITE)
        fail($sformatf("fabric command %0d from tracker %0d, expected FC_IO_WRITE", io_fab_cmd[s*3+:3], trk));
      if (!fabric_line[s].exists(trk))
        fail($sformatf("fabric request from tracker %0d, which was not answered RC_FABRIC", trk));
      check_local_im(s, trk);
      fabric_go_at[s][trk] = cycle + 12 + $urandom_range(20);
    end
    foreach (fabric_go_at[s][t]) begin
      if (fabric_go_at[s][t] <= cycle) begin
        fab_go_valid[s] <= 1'b1;
        fab_go_trk[s*3+:3] <= 3'(t);
        fabric_go_at[s].delete(t);
        n_fabric_go = n_fabric_go + 1;
        break;
      end
    end
  endtask

  task automatic post_write_strb(bit [41:0] line, bit [7:0] id, bit [63:0] strb);
    burst_t b;
    bit [511:0] d = {16{$urandom}};
    bit [511:0] merged = ref_line(line);
    b.id = id;
    b.line = line;
    b.lines = 1;
    b.beats.push_back(d[255:0]);
    b.beats.push_back(d[511:256]);
    b.strbs.push_back(strb[31:0]);
    b.strbs.push_back(strb[63:32]);
    b.exp_err = (strb != '1) && ref_p(line);
    for (int y = 0; y < 64; y++) if (strb[y]) merged[y*8+:8] = d[y*8+:8];
    ref_data[line] = merged;
    ref_poison[line] = (strb != '1) && ref_p(line);
    line_wr_busy[line] = line_wr_busy.exists(line) ? line_wr_busy[line] + 1 : 1;
    wr_all[h_next] = b;
    wr_acc[h_next] = 0;
    wr_data_q.push_back(h_next);
    wr_open.push_back(h_next);
    h_next = h_next + 1;
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awid = id;
    s_axi_awaddr = {line, 6'd0};
    s_axi_awlen = 8'd1;
    while (wr_open.size() > 0) @(posedge clk);
  endtask

  task automatic hold_multicopy(bit [41:0] line, bit [CORES-1:0] vec);
    int s = int'(line[1:0]);
    if (!cache[s].exists(line)) begin
      cache[s][line] = ref_line(line);
      cache_p[s][line] = ref_p(line);
    end
    cache_vec[s][line] = vec;
    multicopy[s][line] = 1'b1;
  endtask

  task automatic multicopy_write(string what, bit [41:0] line, bit [CORES-1:0] vec, bit [63:0] strb, bit [7:0] id);
    int s = int'(line[1:0]);
    int ev_start = ev_fail;
    int fabric_before = n_fabric;
    int go_before = n_fabric_go;
    int owned_before = n_owned;
    bit poisoned;
    hold_multicopy(line, vec);
    poisoned = ref_p(line) && (strb != '1);
    multicopy_holes[line] = (strb != '1);
    fab_on[s] = 1'b1;
    post_write_strb(line, id, strb);
    repeat (20) @(posedge clk);
    fab_on[s] = 1'b0;
    if (n_fabric != fabric_before + 1 || n_fabric_go != go_before + 1 || n_owned != owned_before + 1)
      fail($sformatf("%s: %0d RC_FABRIC answers, %0d go, %0d owned passes, expected one each", what,
                     n_fabric - fabric_before, n_fabric_go - go_before, n_owned - owned_before));
    // a partial write into a poisoned line is merged and fails, once
    if (ev_fail != ev_start + int'(poisoned))
      fail($sformatf("%s: %0d failed lines logged, poisoned %0d", what, ev_fail - ev_start, poisoned));
    if (!cache[s].exists(line) || cache[s][line] !== ref_line(line))
      fail($sformatf("%s: cached line differs from the model", what));
    if (cache_vec[s].exists(line) && cache_vec[s][line] != 0) fail($sformatf("%s: cores still hold the line", what));
  endtask

  // first pool line from k on that is neither poisoned nor busy, so the write must not fail
  function automatic bit [41:0] clean_line(int k);
    for (int n = k; n < POOL; n++)
      if (!ref_p(pool_line(n)) && !line_dma_busy(pool_line(n))) return pool_line(n);
    return pool_line(k);
  endfunction

  task automatic multicopy_case();
    bit [41:0] line;
    int ev_start;

    // MC_RO with cores holding it, strobe holes
    repeat (200) @(posedge clk);
    line = clean_line(21);
    multicopy_write("partial write of a multicopy held by cores", line, 4'b0101, 64'hff00_0fff_ffff_f0f0, 8'd1);

    // no core, whole line
    line = clean_line(40);
    multicopy_write("whole-line write of a multicopy", line, 4'b0000, '1, 8'd2);

    // with no live link the write fails and the line keeps its data
    line = pool_line(31);
    hold_multicopy(line, 4'b0010);
    ev_start = ev_fail;
    post_write(line, 8'd3, 1);
    expect_fail_event("write of a multicopy with no live link", ev_start, line, 8'd3);
    if (cache[int'(line[1:0])][line] !== ref_line(line)) fail("failed multicopy write changed the line");
    multicopy[int'(line[1:0])].delete(line);
    multicopy_kind[int'(line[1:0])].delete(line);
    cache_vec[int'(line[1:0])][line] = '0;
    $display("tb_io_path: %0d multicopy writes answered RC_FABRIC, %0d go, %0d owned passes", n_fabric, n_fabric_go, n_owned);
  endtask
