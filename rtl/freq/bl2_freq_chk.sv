// Assertions on the fabric requester, bound to every bl2_freq
module bl2_freq_chk #(
    parameter integer LW = 3,
    parameter integer LFC_TRK = 48,
    parameter integer CRD_W = 6,
    parameter integer TRK_W = 6,
    parameter integer CO_TRK = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [LW-1:0] frq_r1_valid,
    input wire [LW*256-1:0] frq_r1_data,
    input wire [LW-1:0] mux_frq_r1_ready,
    input wire [LW-1:0] frq_r2_valid,
    input wire [LW*64-1:0] frq_r2_data,
    input wire [LW-1:0] mux_frq_r2_ready,
    input wire [LW-1:0] mux_frq_r2_dlv_valid,
    input wire [LW-1:0] frq_r2_dlv_ready,
    input wire [LW-1:0] frq_r1_dlv_ready,
    input wire freq_go_valid,
    input wire [TRK_W-1:0] freq_go_trk,
    input wire freq_rej_valid,
    input wire [TRK_W-1:0] freq_rej_trk,
    input wire freq_dat_valid,
    input wire freq_dat_ready,
    input wire [LFC_TRK-1:0] freq_busy,
    input wire bc_fire,
    input wire [LW-1:0] credit_ok,
    input wire [LW-1:0] live,
    input wire [LW*CRD_W-1:0] credit_flat,
    input wire [LW-1:0] link_init,
    input wire [CRD_W-1:0] ras_snp_credits,
    input wire home_fco_valid,
    input wire [((CO_TRK > 1) ? $clog2(CO_TRK) : 1)-1:0] home_fco_trk,
    input wire [CO_TRK-1:0] co_busy
);

  // DEFINED HANDSHAKES
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({frq_r1_valid, frq_r2_valid, frq_r1_dlv_ready, frq_r2_dlv_ready,
                                freq_go_valid, freq_rej_valid, freq_dat_valid, freq_busy}))
  else $error("bl2_freq: unknown handshake output");

  // OFFERS HELD UNTIL TAKEN
  // An offer on a link that is no longer live is dropped, since that die is out of the fabric.
  for (genvar l = 0; l < LW; l++) begin : g_link
    a_r1_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     frq_r1_valid[l] && !mux_frq_r1_ready[l] && live[l] |=>
                     !live[l] || (frq_r1_valid[l] && $stable(frq_r1_data[l*256+:256])))
    else $error("bl2_freq: broadcast on link %0d withdrawn or changed before it was taken", l);

    a_r2_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     frq_r2_valid[l] && !mux_frq_r2_ready[l] && live[l] |=>
                     !live[l] || (frq_r2_valid[l] && $stable(frq_r2_data[l*64+:64])))
    else $error("bl2_freq: combined response on link %0d withdrawn or changed before it was taken", l);

    a_r2_sunk :
    assert property (@(posedge clk) disable iff (!rst_n) mux_frq_r2_dlv_valid[l] |-> frq_r2_dlv_ready[l])
    else $error("bl2_freq: region-2 delivery on link %0d not taken at once", l);

    // Credits never exceed the configured count, since link init clears what was owed.
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !link_init[l] |-> credit_flat[l*CRD_W+:CRD_W] <= ras_snp_credits)
    else $error("bl2_freq: link %0d holds more snoop credits than configured", l);
  end

  // BROADCAST WITH A CREDIT AT EVERY TARGET
  a_bcast_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bc_fire |-> ((credit_ok & live) == live))
  else $error("bl2_freq: broadcast without a snoop credit");

  // ONE ANSWER PER TRACKER AND CYCLE
  a_go_or_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
                   freq_go_valid && freq_rej_valid |-> freq_go_trk != freq_rej_trk)
  else $error("bl2_freq: tracker %0d told go and reject together", freq_go_trk);

  a_data_ready :
  assert property (@(posedge clk) disable iff (!rst_n) freq_dat_valid |-> freq_dat_ready)
  else $error("bl2_freq: fabric data written while the return bus is taken");

  // A cast-out tracker is handed over only while the requester holds nothing for it
  a_castout_handover :
  assert property (@(posedge clk) disable iff (!rst_n) home_fco_valid |-> !co_busy[home_fco_trk])
  else $error("bl2_freq: cast-out tracker %0d handed over twice", home_fco_trk);

endmodule

bind bl2_freq bl2_freq_chk #(
    .LW(LW),
    .LFC_TRK(LFC_TRK),
    .CRD_W(CRD_W),
    .TRK_W(TRK_W),
    .CO_TRK(CO_TRK)
) u_bl2_freq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frq_r1_valid(frq_r1_valid),
    .frq_r1_data(frq_r1_data),
    .mux_frq_r1_ready(mux_frq_r1_ready),
    .frq_r2_valid(frq_r2_valid),
    .frq_r2_data(frq_r2_data),
    .mux_frq_r2_ready(mux_frq_r2_ready),
    .mux_frq_r2_dlv_valid(mux_frq_r2_dlv_valid),
    .frq_r2_dlv_ready(frq_r2_dlv_ready),
    .frq_r1_dlv_ready(frq_r1_dlv_ready),
    .freq_go_valid(freq_go_valid),
    .freq_go_trk(freq_go_trk),
    .freq_rej_valid(freq_rej_valid),
    .freq_rej_trk(freq_rej_trk),
    .freq_dat_valid(freq_dat_valid),
    .freq_dat_ready(freq_dat_ready),
    .freq_busy(freq_busy),
    .bc_fire(bc_fire),
    .credit_ok(credit_ok),
    .live(live),
    .credit_flat(credit_flat),
    .link_init(link_init),
    .ras_snp_credits(ras_snp_credits),
    .home_fco_valid(home_fco_valid),
    .home_fco_trk(home_fco_trk),
    .co_busy(co_busy)
);
