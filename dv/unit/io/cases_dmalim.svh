  // LOCAL IM HIT FOR A DMA WRITE
  // The scripted pipe reports the directory state with every result. A write answered
  // RC_FABRIC on an IM_MC_RO or IM_MC_RO_CH line must offer its FC_IO_WRITE with Local IM Hit,
  // and one on an MC_RO line without it. Either keeps the way of its copy pinned, so that no
  // miss takes it as a victim before the owned pass.
  int n_local_im = 0;
  int n_entry_miss = 0;

  function automatic bit is_im_mc(bit [3:0] state);
    return (state == DS_IM_MC_RO) || (state == DS_IM_MC_RO_CH);
  endfunction

  function automatic bit [3:0] multicopy_state(int s, bit [41:0] line);
    return multicopy_kind[s].exists(line) ? multicopy_kind[s][line] : DS_MC_RO;
  endfunction

  task automatic check_local_im(int s, int trk);
    bit expected = fabric_local_im[s].exists(trk) && fabric_local_im[s][trk];
    if (io_fab_local_im[s] !== expected)
      fail($sformatf("FC_IO_WRITE of tracker %0d offered with Local IM Hit %b, expected %b", trk, io_fab_local_im[s],
                     expected));
    if (!io_pin_valid[s*8+trk] || io_pin_way[(s*8+trk)*4+:4] != fabric_way[s][trk])
      fail($sformatf("FC_IO_WRITE of tracker %0d offered with pin %b on way %0d, the copy is in way %0d", trk,
                     io_pin_valid[s*8+trk], io_pin_way[(s*8+trk)*4+:4], fabric_way[s][trk]));
    if (expected) n_local_im = n_local_im + 1;
    else n_entry_miss = n_entry_miss + 1;
  endtask

  task automatic local_im_write(string what, bit [41:0] line, bit [3:0] state, bit [CORES-1:0] vec, bit [63:0] strb,
                                bit [7:0] id);
    int local_before = n_local_im;
    int miss_before = n_entry_miss;
    multicopy_kind[int'(line[1:0])][line] = state;
    multicopy_write(what, line, vec, strb, id);
    if (n_local_im - local_before != int'(is_im_mc(state)) || n_entry_miss - miss_before != int'(!is_im_mc(state)))
      fail($sformatf("%s: %0d broadcasts with Local IM Hit and %0d without", what, n_local_im - local_before,
                     n_entry_miss - miss_before));
  endtask

  task automatic local_im_case();
    local_im_write("partial write of an IM_MC_RO line held by cores", clean_line(44), DS_IM_MC_RO, 4'b0011,
                   64'h0f0f_ffff_0000_ffff, 8'd1);
    local_im_write("whole-line write of an IM_MC_RO_CH line", clean_line(50), DS_IM_MC_RO_CH, 4'b1000, '1, 8'd2);
    local_im_write("partial write of an IM_MC_RO_CH line", clean_line(53), DS_IM_MC_RO_CH, 4'b0000,
                   64'hffff_ffff_ff00_0000, 8'd3);
    local_im_write("partial write of an MC_RO line after them", clean_line(56), DS_MC_RO, 4'b0100,
                   64'h00ff_ff00_00ff_ff00, 8'd1);
    $display("tb_io_path: %0d FC_IO_WRITE broadcasts with Local IM Hit, %0d without", n_local_im, n_entry_miss);
  endtask
