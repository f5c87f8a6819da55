// Assertions on the maintenance sequencer's requests, bound to every bl2_pipe_mnt
module bl2_pipe_mnt_chk #(
    parameter integer CORES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] state_q,
    input wire mnt_valid,
    input wire [3:0] mnt_type,
    input wire [41:0] mnt_line,
    input wire [3:0] mnt_way,
    input wire pipe_mnt_ready,
    input wire mnt_xi_valid,
    input wire [CORES-1:0] mnt_xi_vec_out,
    input wire xi_job_ready,
    input wire mnt_act_valid,
    input wire mnt_pin_valid,
    input wire mnt_del_done,
    input wire mnt_rsv_done
);

  // HANDSHAKES
  a_pass_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mnt_valid && !pipe_mnt_ready) |=> mnt_valid)
  else $error("bl2_pipe_mnt: maintenance pass withdrawn before it was taken");

  // A write-back may give way to a delete pass, but a delete pass stays as offered.
  a_delete_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == 3'd1) && !pipe_mnt_ready) |=> ((state_q == 3'd1) && $stable(mnt_type) &&
                                                 $stable(mnt_line) && $stable(mnt_way)))
  else $error("bl2_pipe_mnt: delete pass changed before it was taken");

  a_xi_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mnt_xi_valid && !xi_job_ready) |=> (mnt_xi_valid && $stable(mnt_xi_vec_out)))
  else $error("bl2_pipe_mnt: XI job withdrawn or changed before it was taken");

  a_xi_has_cores :
  assert property (@(posedge clk) disable iff (!rst_n)
    mnt_xi_valid |-> (mnt_xi_vec_out != {CORES{1'b0}}))
  else $error("bl2_pipe_mnt: XI job with no core");

  // HOLDS
  a_hold_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_act_valid |-> mnt_pin_valid)
  else $error("bl2_pipe_mnt: line held without its way pinned");

  a_done_from_work :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_del_done |-> $past(state_q == 3'd2))
  else $error("bl2_pipe_mnt: delete reported done with no pass result");

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(mnt_del_done && mnt_rsv_done))
  else $error("bl2_pipe_mnt: delete and walk reported done together");

endmodule

bind bl2_pipe_mnt bl2_pipe_mnt_chk #(
    .CORES(CORES)
) u_mnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .mnt_valid(mnt_valid),
    .mnt_type(mnt_type),
    .mnt_line(mnt_line),
    .mnt_way(mnt_way),
    .pipe_mnt_ready(pipe_mnt_ready),
    .mnt_xi_valid(mnt_xi_valid),
    .mnt_xi_vec_out(mnt_xi_vec_out),
    .xi_job_ready(xi_job_ready),
    .mnt_act_valid(mnt_act_valid),
    .mnt_pin_valid(mnt_pin_valid),
    .mnt_del_done(mnt_del_done),
    .mnt_rsv_done(mnt_rsv_done)
);
