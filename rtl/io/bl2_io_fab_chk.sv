// Assertions on the fabric requests of the I/O trackers, bound to every bl2_io_trk
module bl2_io_fab_chk #(
    parameter integer IO_TRK = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [IO_TRK*4-1:0] trk_state,
    input wire [IO_TRK-1:0] freq_io_busy,
    input wire io_fab_valid,
    input wire [((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0] io_fab_trk,
    input wire freq_io_go_valid,
    input wire [((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0] freq_io_go_trk,
    input wire freq_io_rej_valid,
    input wire [((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0] freq_io_rej_trk,
    input wire [IO_TRK-1:0] io_fab_done,
    input wire io_pass_valid,
    input wire io_pass_owned,
    input wire [((IO_TRK > 1) ? $clog2(IO_TRK) : 1)-1:0] io_pass_trk,
    input wire [3:0] io_pass_type,
    input wire [IO_TRK-1:0] trk_write,
    input wire [IO_TRK-1:0] io_act_valid,
    input wire io_fab_local_im
);

  localparam [3:0] T_FREE = 4'd0;
  localparam [3:0] T_FAB = 4'd13;
  localparam [3:0] PT_IO_READ = 4'd8;

  // REQUESTS
  // A requester entry takes a new request only once it is idle, and only a tracker in its
  // fabric step asks.
  a_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n) io_fab_valid |-> !freq_io_busy[io_fab_trk])
  else $error("bl2_io_trk: tracker %0d asks the requester while its entry is busy", io_fab_trk);

  a_request_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_fab_valid |-> trk_state[io_fab_trk*4+:4] == T_FAB)
  else $error("bl2_io_trk: tracker %0d asks the requester outside its fabric step", io_fab_trk);

  // Only a write kept here as IM_MC_RO* offers Local IM Hit.
  a_local_im_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (io_fab_valid && io_fab_local_im) |-> trk_write[io_fab_trk])
  else $error("bl2_io_trk: tracker %0d offers Local IM Hit with a read", io_fab_trk);

  // ANSWERS
  a_go_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      freq_io_go_valid |-> trk_state[freq_io_go_trk*4+:4] == T_FAB)
  else $error("bl2_io_trk: go for tracker %0d that waits for no combine", freq_io_go_trk);

  a_reject_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      freq_io_rej_valid |-> trk_state[freq_io_rej_trk*4+:4] == T_FAB)
  else $error("bl2_io_trk: reject for tracker %0d that waits for no combine", freq_io_rej_trk);

  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(freq_io_go_valid && freq_io_rej_valid))
  else $error("bl2_io_trk: go and reject in one cycle");

  // OWNED PASSES
  // Only a write that took its line over the fabric, and still protects it, passes as the owner.
  a_owned_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (io_pass_valid && io_pass_owned) |->
      (trk_write[io_pass_trk] && io_act_valid[io_pass_trk] && (io_pass_type != PT_IO_READ)))
  else $error("bl2_io_trk: owned pass of tracker %0d that is not a write holding its line", io_pass_trk);

  // The end of a line operation is reported as its tracker frees.
  genvar gi;
  generate
    for (gi = 0; gi < IO_TRK; gi = gi + 1) begin : g_done
      a_done_frees :
      assert property (@(posedge clk) disable iff (!rst_n) io_fab_done[gi] |=> trk_state[gi*4+:4] == T_FREE)
      else $error("bl2_io_trk: tracker %0d reported its end and stays busy", gi);
    end
  endgenerate

endmodule

bind bl2_io_trk bl2_io_fab_chk #(
    .IO_TRK(IO_TRK)
) u_bl2_io_fab_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_state(trk_state),
    .freq_io_busy(freq_io_busy),
    .io_fab_valid(io_fab_valid),
    .io_fab_trk(io_fab_trk),
    .freq_io_go_valid(freq_io_go_valid),
    .freq_io_go_trk(freq_io_go_trk),
    .freq_io_rej_valid(freq_io_rej_valid),
    .freq_io_rej_trk(freq_io_rej_trk),
    .io_fab_done(io_fab_done),
    .io_pass_valid(io_pass_valid),
    .io_pass_owned(io_pass_owned),
    .io_pass_trk(io_pass_trk),
    .io_pass_type(io_pass_type),
    .trk_write(trk_write),
    .io_act_valid(io_act_valid),
    .io_fab_local_im(io_fab_local_im)
);
