// Assertions on the slice home agent and its cast-out trackers, bound to every bl2_home_slice
module bl2_home_slice_chk #(
    parameter integer CO_TRK = 16,
    parameter integer CO_CNT_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire pipe_co_alloc,
    input wire pipe_co_take,
    input wire pipe_co_release,
    input wire co_start,
    input wire [CO_CNT_W-1:0] resv_q,
    input wire [CO_CNT_W-1:0] free_cnt,
    input wire [CO_TRK-1:0] home_co_act_valid,
    input wire [CO_TRK*42-1:0] home_co_act_line,
    input wire home_mrd_valid,
    input wire home_mrd_ready,
    input wire [5:0] home_mrd_id,
    input wire [41:0] home_mrd_line,
    input wire home_mwr_valid,
    input wire home_mwr_ready,
    input wire [5:0] home_mwr_id,
    input wire [41:0] home_mwr_line,
    input wire home_mwr_beat,
    input wire [255:0] home_mwr_data
);

  // RESERVATIONS
  a_resv_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (co_start || pipe_co_release) |-> (resv_q != 0) || pipe_co_alloc || pipe_co_take)
  else $error("bl2_home_slice: cast-out taken or released without a reservation");

  a_resv_covered :
  assert property (@(posedge clk) disable iff (!rst_n) resv_q <= free_cnt)
  else $error("bl2_home_slice: more reservations than free cast-out trackers");

  // POOL SIZE
  generate
    if (CO_TRK < 3) begin : g_pool_small
      $error("bl2_home_slice: CO_TRK is %0d, and an incoming cast-out needs three free trackers", CO_TRK);
    end
  endgenerate

  // ONE TRACKER PER LINE
  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < CO_TRK; gi = gi + 1) begin : g_i
      for (gj = gi + 1; gj < CO_TRK; gj = gj + 1) begin : g_j
        a_unique_line :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(home_co_act_valid[gi] && home_co_act_valid[gj] &&
              home_co_act_line[gi*42+:42] == home_co_act_line[gj*42+:42]))
        else $error("bl2_home_slice: cast-out trackers %0d and %0d hold one line", gi, gj);
      end
    end
  endgenerate

  // DIE BUS HANDSHAKES
  a_mrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_mrd_valid && !home_mrd_ready |=> home_mrd_valid && $stable({home_mrd_id, home_mrd_line}))
  else $error("bl2_home_slice: memory read dropped or changed before ready");

  a_mwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_mwr_valid && !home_mwr_ready |=> home_mwr_valid &&
      $stable({home_mwr_id, home_mwr_line, home_mwr_beat, home_mwr_data}))
  else $error("bl2_home_slice: memory write dropped or changed before ready");

  a_mwr_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_mwr_valid && home_mwr_ready && !home_mwr_beat |=>
      !home_mwr_valid || (home_mwr_beat && $stable({home_mwr_id, home_mwr_line})))
  else $error("bl2_home_slice: memory write beat 1 does not follow its beat 0");

endmodule

bind bl2_home_slice bl2_home_slice_chk #(
    .CO_TRK(CO_TRK),
    .CO_CNT_W(CO_CNT_W)
) u_bl2_home_slice_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_co_alloc(pipe_co_alloc),
    .pipe_co_take(pipe_co_take),
    .pipe_co_release(pipe_co_release),
    .co_start(co_start),
    .resv_q(resv_q),
    .free_cnt(free_cnt),
    .home_co_act_valid(home_co_act_valid),
    .home_co_act_line(home_co_act_line),
    .home_mrd_valid(home_mrd_valid),
    .home_mrd_ready(home_mrd_ready),
    .home_mrd_id(home_mrd_id),
    .home_mrd_line(home_mrd_line),
    .home_mwr_valid(home_mwr_valid),
    .home_mwr_ready(home_mwr_ready),
    .home_mwr_id(home_mwr_id),
    .home_mwr_line(home_mwr_line),
    .home_mwr_beat(home_mwr_beat),
    .home_mwr_data(home_mwr_data)
);
