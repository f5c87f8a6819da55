// Assertions on the slice I/O trackers, bound to every bl2_io_trk
module bl2_io_trk_chk #(
    parameter integer IO_TRK = 8,
    parameter integer AXIS_PORTS = 1,
    parameter integer CORES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [IO_TRK-1:0] io_act_valid,
    input wire [IO_TRK*42-1:0] io_act_line,
    input wire [IO_TRK-1:0] io_pin_valid,
    input wire [AXIS_PORTS-1:0] iot_req_ready,
    input wire tb_pipe_rd,
    input wire drain_rd,
    input wire res_io,
    input wire [5:0] pipe_res_trk,
    input wire [IO_TRK*4-1:0] trk_state,
    input wire dat_io,
    input wire [5:0] pipe_dat_trk,
    input wire home_wr_valid,
    input wire home_wr_ready,
    input wire home_wr_beat,
    input wire [((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0] home_wr_trk,
    input wire [IO_TRK-1:0] io_claim_valid,
    input wire [IO_TRK-1:0] trk_win,
    input wire [IO_TRK-1:0] trk_busy,
    input wire [((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0] io_pass_trk,
    input wire [3:0] io_pass_type,
    input wire [41:0] io_pass_line,
    input wire [CORES-1:0] io_pass_xi_vec,
    input wire [3:0] io_pass_way,
    input wire io_pass_merge,
    input wire io_pass_win,
    input wire io_pass_owned,
    input wire [IO_TRK*4-1:0] trk_ptype,
    input wire [IO_TRK*42-1:0] trk_line,
    input wire [IO_TRK*CORES-1:0] trk_xi_vec,
    input wire [IO_TRK*4-1:0] trk_way,
    input wire [IO_TRK-1:0] trk_pass_merge,
    input wire [IO_TRK-1:0] trk_owned
);

  localparam [3:0] T_PASS = 4'd2;
  localparam [3:0] T_RESULT = 4'd3;
  localparam [3:0] T_DATA = 4'd4;
  localparam [3:0] T_WAIT = 4'd12;

  // ONE ACTIVE TRACKER PER LINE
  // Same-line operations wait in arrival order, so at most one of them protects the line.
  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < IO_TRK; gi = gi + 1) begin : g_i
      for (gj = gi + 1; gj < IO_TRK; gj = gj + 1) begin : g_j
        a_unique_line :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(io_act_valid[gi] && io_act_valid[gj] && io_act_line[gi*42+:42] == io_act_line[gj*42+:42]))
        else $error("bl2_io_trk: trackers %0d and %0d active on one line", gi, gj);
      end

      a_claim_coherent :
      assert property (@(posedge clk) disable iff (!rst_n) io_claim_valid[gi] |-> trk_busy[gi] && !trk_win[gi])
      else $error("bl2_io_trk: tracker %0d claims a line while free or on a window job", gi);

      // A pin only keeps its way from victim choice, scrubs and deletes, so a pin kept while the
      // line is unprotected cannot let the way be taken. It is kept across a rejected fabric
      // attempt until the next pass, which looks the line up again.
      a_pin_held :
      assert property (@(posedge clk) disable iff (!rst_n) io_pin_valid[gi] |-> trk_busy[gi] &&
          (io_act_valid[gi] || trk_win[gi] || (trk_state[gi*4+:4] == T_PASS) ||
           (trk_state[gi*4+:4] == T_RESULT) || (trk_state[gi*4+:4] == T_WAIT)))
      else $error("bl2_io_trk: tracker %0d pins a way unprotected outside its wait to pass again", gi);
    end
  endgenerate

  // PIPE PROTOCOL
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_io |-> trk_state[pipe_res_trk[((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0]*4+:4] == T_RESULT)
  else $error("bl2_io_trk: pass result for tracker %0d that has no pass in flight", pipe_res_trk);

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_io |-> trk_state[pipe_dat_trk[((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0]*4+:4] == T_DATA)
  else $error("bl2_io_trk: P6 data for tracker %0d that expects none", pipe_dat_trk);

  a_buffer_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(tb_pipe_rd && drain_rd))
  else $error("bl2_io_trk: pipe and drain read the buffers in one cycle");

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(iot_req_ready))
  else $error("bl2_io_trk: two ports accepted in one cycle");

  // PASS FIELDS
  // The one-hot pick of the pass fields gives those of the tracker that io_pass_trk names.
  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      {io_pass_type, io_pass_line, io_pass_xi_vec, io_pass_way, io_pass_merge, io_pass_win, io_pass_owned} ==
      {trk_ptype[io_pass_trk*4+:4], trk_line[io_pass_trk*42+:42], trk_xi_vec[io_pass_trk*CORES+:CORES],
       trk_way[io_pass_trk*4+:4], trk_pass_merge[io_pass_trk], trk_win[io_pass_trk], trk_owned[io_pass_trk]})
  else $error("bl2_io_trk: pass fields differ from those of tracker %0d", io_pass_trk);

  // MEMORY WRITES
  a_wr_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_wr_valid && home_wr_ready && !home_wr_beat |=>
      !home_wr_valid || (home_wr_beat && $stable(home_wr_trk)))
  else $error("bl2_io_trk: memory write beat 1 does not follow its beat 0");

endmodule

bind bl2_io_trk bl2_io_trk_chk #(
    .IO_TRK(IO_TRK),
    .AXIS_PORTS(AXIS_PORTS),
    .CORES(CORES)
) u_bl2_io_trk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .io_act_valid(io_act_valid),
    .io_act_line(io_act_line),
    .io_pin_valid(io_pin_valid),
    .iot_req_ready(iot_req_ready),
    .tb_pipe_rd(tb_pipe_rd),
    .drain_rd(drain_rd),
    .res_io(res_io),
    .pipe_res_trk(pipe_res_trk),
    .trk_state(trk_state),
    .dat_io(dat_io),
    .pipe_dat_trk(pipe_dat_trk),
    .home_wr_valid(home_wr_valid),
    .home_wr_ready(home_wr_ready),
    .home_wr_beat(home_wr_beat),
    .home_wr_trk(home_wr_trk),
    .io_claim_valid(io_claim_valid),
    .trk_win(trk_win),
    .trk_busy(trk_busy),
    .io_pass_trk(io_pass_trk),
    .io_pass_type(io_pass_type),
    .io_pass_line(io_pass_line),
    .io_pass_xi_vec(io_pass_xi_vec),
    .io_pass_way(io_pass_way),
    .io_pass_merge(io_pass_merge),
    .io_pass_win(io_pass_win),
    .io_pass_owned(io_pass_owned),
    .trk_ptype(trk_ptype),
    .trk_line(trk_line),
    .trk_xi_vec(trk_xi_vec),
    .trk_way(trk_way),
    .trk_pass_merge(trk_pass_merge),
    .trk_owned(trk_owned)
);
