// Fabric requester of one slice: broadcast, partial responses, combine, credits and retry
module bl2_freq #(
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SLICE_ID = 0
) (
    clk,
    rst_n,
    die_id,
    ras_home_shift,
    ras_home_map,
    ras_link_en,
    ras_snp_credits,
    ras_reject_limit,
    ras_backoff,
    ras_to_presp,
    ras_to_fresp,
    ras_to_fv,
    lnk_up,
    lnk_credit_hold,
    freq_fab_on,
    freq_busy,
    freq_released,
    home_fco_valid,
    freq_fco_ready,
    home_fco_trk,
    home_fco_line,
    home_fco_writeback,
    freq_fco_done_valid,
    freq_fco_done_trk,
    freq_fco_rd_valid,
    freq_fco_rd_trk,
    freq_fco_rd_beat,
    home_fco_rd_ready,
    home_fco_rdata,
    lfc_fab_valid,
    lfc_fab_trk,
    lfc_fab_cmd,
    lfc_fab_line,
    lfc_fab_local_im,
    lfc_fab_upgrade,
    lfc_fab_first,
    lfc_fab_done_valid,
    lfc_fab_done_trk,
    lfc_nohome_valid,
    lfc_nohome_line,
    freq_go_valid,
    freq_go_trk,
    freq_go_fill,
    freq_go_data,
    freq_rej_valid,
    freq_rej_trk,
    freq_rej_kind,
    freq_dat_valid,
    freq_dat_ready,
    freq_dat_trk,
    freq_dat_pick,
    freq_dat_src_pick,
    freq_dat_src_sel,
    freq_dat_src_beat,
    freq_dat_beat,
    freq_dat_data,
    freq_dat_poison,
    freq_hold_valid,
    freq_hold_open,
    freq_hold_reads,
    freq_hold_line,
    fsnp_lost_valid,
    fsnp_lost_trk,
    freq_hold_fv,
    freq_admit_hold,
    fsnp_fv_valid,
    fsnp_fv_link,
    fsnp_fv_rtag,
    fsnp_fv_line,
    fsnp_cr_valid,
    fsnp_cr_link,
    fsnp_cr_rtag,
    fsnp_cr_reject,
    frq_r1_valid,
    frq_r1_type,
    frq_r1_data,
    mux_frq_r1_ready,
    frq_r2_valid,
    frq_r2_type,
    frq_r2_data,
    mux_frq_r2_ready,
    mux_r1_dlv_type,
    mux_r1_dlv_beat,
    mux_r1_dlv_data,
    mux_frq_r1_dlv_valid,
    frq_r1_dlv_ready,
    mux_frq_tag_drop,
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_frq_r2_dlv_valid,
    frq_r2_dlv_ready,
    freq_evt_valid,
    freq_evt_code,
    freq_evt_addr,
    freq_evt_syndrome,
    freq_evt_lost_n,
    io_fab_valid,
    io_fab_trk,
    io_fab_cmd,
    io_fab_line,
    io_fab_first,
    io_fab_done,
    freq_io_busy,
    freq_io_released,
    freq_io_go_valid,
    freq_io_go_trk,
    freq_io_go_data,
    freq_io_rej_valid,
    freq_io_rej_trk,
    freq_io_rej_kind,
    freq_io_dat_valid,
    freq_io_dat_trk,
    ras_partition,
    freq_qry_evt_valid,
    freq_qry_evt_syndrome,
    fsnp_qry_evt_take,
    freq_qry_evt_lost_n,
    freq_reinit,
    freq_co_loss,
    io_fab_local_im
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_freq.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  input wire [LW-1:0] ras_link_en;
  input wire [CRD_W-1:0] ras_snp_credits;
  input wire [LIM_W-1:0] ras_reject_limit;
  input wire [LIM_W-1:0] ras_backoff;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TO_W-1:0] ras_to_presp;
  input wire [BL2_TO_W-1:0] ras_to_fresp;  // counted in quarters, so bits [1:0] are not used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BL2_TO_W-1:0] ras_to_fv;
  input wire [LW-1:0] lnk_up;
  input wire [LW-1:0] lnk_credit_hold;  // re-init after lost credits, broadcasts held
  output wire freq_fab_on;
  output wire [LFC_TRK-1:0] freq_busy;
  output wire [LFC_TRK-1:0] freq_released;  // rejected, so the tracker protects nothing
  input wire home_fco_valid;
  output wire freq_fco_ready;
  input wire [CO_W-1:0] home_fco_trk;
  input wire [BL2_LINE_W-1:0] home_fco_line;
  input wire home_fco_writeback;
  output wire freq_fco_done_valid;
  output wire [CO_W-1:0] freq_fco_done_trk;
  output wire freq_fco_rd_valid;
  output wire [CO_W-1:0] freq_fco_rd_trk;
  output wire freq_fco_rd_beat;
  input wire home_fco_rd_ready;
  input wire [BL2_BEAT_W:0] home_fco_rdata;
  input wire lfc_fab_valid;
  input wire [TRK_W-1:0] lfc_fab_trk;
  input wire [2:0] lfc_fab_cmd;
  input wire [BL2_LINE_W-1:0] lfc_fab_line;
  input wire lfc_fab_local_im;
  input wire lfc_fab_upgrade;  // exclusive request on a line kept in place
  input wire lfc_fab_first;  // first attempt of this request, the reject count starts again
  input wire lfc_fab_done_valid;
  input wire [TRK_W-1:0] lfc_fab_done_trk;
  input wire lfc_nohome_valid;  // a miss poisoned because no die is live to reach its home
  input wire [BL2_LINE_W-1:0] lfc_nohome_line;
  output wire freq_go_valid;
  output wire [TRK_W-1:0] freq_go_trk;
  output wire [2:0] freq_go_fill;
  output wire freq_go_data;
  output wire freq_rej_valid;
  output wire [TRK_W-1:0] freq_rej_trk;
  output wire [1:0] freq_rej_kind;
  output wire freq_dat_valid;
  input wire freq_dat_ready;
  output wire [TRK_W-1:0] freq_dat_trk;
  output wire [LFC_TRK-1:0] freq_dat_pick;  // its LFC tracker one-hot
  output wire [(LW+1)*LFC_TRK-1:0] freq_dat_src_pick;  // the same per source, links then poisoned fill
  output wire [LW:0] freq_dat_src_sel;
  output wire [LW:0] freq_dat_src_beat;
  output wire freq_dat_beat;
  output wire [BL2_BEAT_W-1:0] freq_dat_data;
  output wire freq_dat_poison;
  output wire [NTRK-1:0] freq_hold_valid;
  output wire [NTRK-1:0] freq_hold_open;  // broadcast out and not yet combined
  output wire [NTRK-1:0] freq_hold_reads;  // combined with this die's memory as the source
  output wire [NTRK*BL2_LINE_W-1:0] freq_hold_line;
  input wire fsnp_lost_valid;
  input wire [TRK_W-1:0] fsnp_lost_trk;
  output wire [NTRK-1:0] freq_hold_fv;  // the open broadcast carries FV
  output wire freq_admit_hold;  // no new core request may take a tracker
  input wire fsnp_fv_valid;
  input wire [1:0] fsnp_fv_link;
  input wire [FB_RTAG_W-1:0] fsnp_fv_rtag;
  input wire [BL2_LINE_W-1:0] fsnp_fv_line;
  input wire fsnp_cr_valid;
  input wire [1:0] fsnp_cr_link;
  input wire [FB_RTAG_W-1:0] fsnp_cr_rtag;
  input wire fsnp_cr_reject;
  output wire [LW-1:0] frq_r1_valid;
  output wire [LW*3-1:0] frq_r1_type;
  output wire [LW*BL2_BEAT_W-1:0] frq_r1_data;
  input wire [LW-1:0] mux_frq_r1_ready;
  output wire [LW-1:0] frq_r2_valid;
  output wire [LW*3-1:0] frq_r2_type;
  output wire [LW*R2_PAY_W-1:0] frq_r2_data;
  input wire [LW-1:0] mux_frq_r2_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LW*3-1:0] mux_r1_dlv_type;  // only R1_DATA is routed here
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LW-1:0] mux_r1_dlv_beat;
  input wire [LW*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  input wire [LW-1:0] mux_frq_r1_dlv_valid;
  output wire [LW-1:0] frq_r1_dlv_ready;
  input wire [LW-1:0] mux_frq_tag_drop;  // data tag whose data message was lost
  input wire [LW*3-1:0] mux_r2_dlv_type;
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  input wire [LW-1:0] mux_frq_r2_dlv_valid;
  output wire [LW-1:0] frq_r2_dlv_ready;
  output wire freq_evt_valid;
  output wire [7:0] freq_evt_code;
  output wire [BL2_PA_W-1:0] freq_evt_addr;
  output wire [15:0] freq_evt_syndrome;
  output wire [3:0] freq_evt_lost_n;  // events counted but not offered to the log
  input wire io_fab_valid;
  input wire [IO_W-1:0] io_fab_trk;
  input wire [2:0] io_fab_cmd;
  input wire [BL2_LINE_W-1:0] io_fab_line;
  input wire io_fab_first;
  input wire [IO_TRK-1:0] io_fab_done;  // line operation ended, its place in the reject order too
  output wire [IO_TRK-1:0] freq_io_busy;
  output wire [IO_TRK-1:0] freq_io_released;
  output wire freq_io_go_valid;
  output wire [IO_W-1:0] freq_io_go_trk;
  output wire freq_io_go_data;
  output wire freq_io_rej_valid;
  output wire [IO_W-1:0] freq_io_rej_trk;
  output wire [1:0] freq_io_rej_kind;
  output wire freq_io_dat_valid;
  output wire [IO_W-1:0] freq_io_dat_trk;
  input wire ras_partition;
  output wire freq_qry_evt_valid;  // query for a request not tracked, logged by the snooper
  output wire [15:0] freq_qry_evt_syndrome;
  input wire fsnp_qry_evt_take;
  output wire [3:0] freq_qry_evt_lost_n;
  output wire [LW-1:0] freq_reinit;  // snoop credits lost, take the link through init
  output wire [LW-1:0] freq_co_loss;  // a cast-out given up, take the link down unplanned
  input wire io_fab_local_im;  // the I/O write holds its line IM_MC_RO*, taken with io_fab_valid

  // LINK STATE
  // The link state and enables are registered on their way in, because they come from across
  // the die and feed the broadcast, combine and data paths of every tracker. The requester sees
  // a link come up or go down one cycle after the link does, and the hold after lost credits
  // with the same delay, so that the two never disagree.
  reg [LW-1:0] link_up_q;
  reg [LW-1:0] link_hold_q;
  reg [LW-1:0] link_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= {LW{1'b0}};
      link_hold_q <= {LW{1'b0}};
      link_en_q <= {LW{1'b0}};
    end else begin
      link_up_q <= lnk_up;
      link_hold_q <= lnk_credit_hold;
      link_en_q <= ras_link_en;
    end
  end

  // BETWEEN THE PARTS
  wire [LW-1:0] live;
  // While a link re-initialises after lost credits its die still counts as a target, so requests
  // wait for their broadcast rather than leave that die out.
  wire [LW-1:0] credit_held = link_en_q & link_hold_q;
  wire [LW-1:0] up_q;
  wire [LW-1:0] credit_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [LW*CRD_W-1:0] credit_flat;
  wire [LW-1:0] link_init;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NTRK*3-1:0] state_all;
  wire [NTRK*FB_SEQ_W-1:0] seq_all;
  wire [NTRK*3-1:0] cmd_all;
  wire [NTRK*BL2_LINE_W-1:0] line_all;
  wire [NTRK-1:0] local_im_all;
  wire [NTRK-1:0] lost_all;
  wire [NTRK-1:0] abort_all;
  wire [NTRK*2-1:0] dup_link_all;
  wire [NTRK*2-1:0] im_link_all;
  wire [NTRK*LW-1:0] target_all;
  wire [NTRK*LW-1:0] pr_valid_all;
  wire [NTRK*(3*LW)-1:0] pr_code_all;
  wire [NTRK*(RF_W*LW)-1:0] pr_flag_all;
  wire [NTRK*LW-1:0] cr_send_all;
  wire [NTRK*LW-1:0] fr_wait_all;
  wire [NTRK*LW-1:0] ro_xi_all;
  wire [NTRK*4-1:0] cr_code_all;
  wire [NTRK*2-1:0] cr_dsrc_all;
  wire [NTRK*2-1:0] cr_ddie_all;
  wire [NTRK*RF_W-1:0] cr_flag_all;
  wire [NTRK-1:0] go_wait_all;
  wire [NTRK-1:0] data_wait_all;
  wire [NTRK*2-1:0] rej_kind_all;
  wire [NTRK*2-1:0] rej_link_all;
  wire [NTRK*LIM_W-1:0] rej_count_all;
  wire [NTRK*LIM_W-1:0] backoff_all;
  wire [NTRK*3-1:0] fill_all;
  wire [NTRK-1:0] fab_data_all;
  wire [NTRK-1:0] upgrade_all;
  wire [NTRK-1:0] presp_out_all;
  wire [NTRK-1:0] poison_fill_all;
  wire [NTRK-1:0] fv_all;
  wire [NTRK*LW-1:0] notice_all;
  wire [TRK_W-1:0] to_pick;
  wire [1:0] to_link;
  wire to_give_up;
  wire [TRK_W-1:0] presp_pick;
  wire [TRK_W-1:0] data_pick;
  wire presp_take;
  wire data_take;
  wire [1:0] presp_link;
  wire crd_evt_valid;
  wire [1:0] crd_evt_link;
  wire [NTRK-1:0] fv_token;
  wire fv_exp_valid;
  wire [1:0] fv_exp_link;
  wire [BL2_LINE_W-1:0] fv_exp_line;
  wire [NTRK-1:0] fv_may_send;
  wire [NTRK-1:0] bcast_grant;
  wire [LW-1:0] bc_pend_q;
  wire [LW-1:0] cr_out_valid_q;
  wire bc_fire;
  wire [LW*TRK_W-1:0] cr_pick_all;
  wire [LW-1:0] cr_load;
  wire [LW-1:0] cb_direct;
  wire [LW-1:0] cb_send;
  wire [LW-1:0] rx_pr;
  wire [LW-1:0] rx_fr;
  wire [LW-1:0] rx_stray;
  wire [LW-1:0] rx_late;
  wire [LW-1:0] rx_pr_cb;
  wire [LW-1:0] rx_stray_any = rx_stray | rx_pr_cb;
  wire [LW-1:0] rx_tag_stray;
  wire [LW-1:0] rx_co;
  wire [LW*CO_W-1:0] rx_co_trk_all;
  wire [LW*TRK_W-1:0] rx_trk_all;
  wire [LW*4-1:0] rx_code_all;
  wire [LW*((RF_W)+1)-1:0] rx_flags_all;
  wire [LW*FB_SEQ_W-1:0] rx_seq_of_all;
  wire [LW-1:0] qry_answer;
  wire [LW-1:0] dat_sel;
  wire dat_busy;
  wire [LW-1:0] dat_stray;
  wire [TRK_W-1:0] dat_trk;
  wire dat_beat;
  wire dat_poison;
  wire pz_fire;
  wire fv_rej_valid;
  wire [TRK_W-1:0] fv_rej_trk;
  wire [NTRK-1:0] want_combine;
  wire [TRK_W-1:0] cb;
  wire [NTRK-1:0] cb_grant;
  wire cb_fire;
  wire cb_bad;
  wire cb_gone;
  wire [3:0] cb_code;
  wire [1:0] cb_dsrc;
  wire [1:0] cb_ddie;
  wire [RF_W-1:0] cb_flags;
  wire [1:0] cb_link;
  wire [1:0] cb_bad_link;
  wire [NTRK*4-1:0] cb_code_all;
  wire [NTRK*2-1:0] cb_dsrc_all;
  wire [NTRK*2-1:0] cb_ddie_all;
  wire [NTRK*RF_W-1:0] cb_flags_all;
  wire [NTRK-1:0] cb_reject_all;
  wire [NTRK*LW-1:0] cb_ro_xi_all;
  wire [NTRK*3-1:0] cb_fill_all;
  wire [NTRK*2-1:0] cb_rej_link_all;
  wire [TRK_W-1:0] go_pick;
  wire [TRK_W-1:0] rej_pick;
  wire go_any;
  wire go_now;
  wire rej_any;
  wire co_start;
  wire [LW-1:0] co_r1_show;
  wire [CO_TRK*2-1:0] co_st_all;
  wire [CO_TRK*BL2_LINE_W-1:0] co_line_all;
  wire [CO_TRK*FB_SEQ_W-1:0] co_seq_all;
  wire [CO_TRK*2-1:0] co_link_all;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [CO_TRK-1:0] co_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] eng_q;
  wire [1:0] eng_link_q;
  wire [CO_W-1:0] co_pick;
  wire [LW-1:0] co_r2_show;
  wire [BL2_BEAT_W-1:0] co_r1_data;
  wire [2:0] co_r1_type;
  wire [R2_PAY_W-1:0] co_tag_payload;
  wire [CO_W-1:0] co_to_pick;
  wire co_to_take;
  wire [CO_W-1:0] co_gu_pick;
  wire co_gu_take;
  wire co_gu_removed;
  wire [LW-1:0] co_reinit;
  wire [LW-1:0] trk_reinit;
  wire fv_exp_take;
  wire [10:0] log_held;

  // A link is re-initialised for lost credits or for a cast-out given up.
  // A cast-out given up has dropped its line, so its link goes down as an unplanned loss and
  // both dies enter the partition state, unlike the held re-init after lost credits.
  assign freq_reinit = trk_reinit;
  assign freq_co_loss = co_reinit;

  bl2_freq_trk #(
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICE_ID(SLICE_ID)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_link_en(link_en_q),
      .ras_snp_credits(ras_snp_credits),
      .ras_reject_limit(ras_reject_limit),
      .ras_backoff(ras_backoff),
      .ras_to_presp(ras_to_presp),
      .ras_to_fresp(ras_to_fresp),
      .lnk_up(link_up_q),
      .lfc_fab_valid(lfc_fab_valid),
      .lfc_fab_trk(lfc_fab_trk),
      .lfc_fab_cmd(lfc_fab_cmd),
      .lfc_fab_line(lfc_fab_line),
      .lfc_fab_local_im(lfc_fab_local_im),
      .lfc_fab_upgrade(lfc_fab_upgrade),
      .lfc_fab_first(lfc_fab_first),
      .lfc_fab_done_valid(lfc_fab_done_valid),
      .lfc_fab_done_trk(lfc_fab_done_trk),
      .fsnp_lost_valid(fsnp_lost_valid),
      .fsnp_lost_trk(fsnp_lost_trk),
      .io_fab_valid(io_fab_valid),
      .io_fab_trk(io_fab_trk),
      .io_fab_cmd(io_fab_cmd),
      .io_fab_line(io_fab_line),
      .io_fab_first(io_fab_first),
      .io_fab_done(io_fab_done),
      .io_fab_local_im(io_fab_local_im),
      .fv_token(fv_token),
      .fv_may_send(fv_may_send),
      .bcast_grant(bcast_grant),
      .co_start(co_start),
      .bc_fire(bc_fire),
      .co_st_all(co_st_all),
      .co_link_all(co_link_all),
      .co_pick(co_pick),
      .rx_pr(rx_pr),
      .rx_fr(rx_fr),
      .rx_late(rx_late),
      .rx_pr_cb(rx_pr_cb),
      .rx_co(rx_co),
      .rx_trk_all(rx_trk_all),
      .rx_code_all(rx_code_all),
      .rx_flags_all(rx_flags_all),
      .qry_answer(qry_answer),
      .dat_busy(dat_busy),
      .dat_trk(dat_trk),
      .dat_beat(dat_beat),
      .pz_fire(pz_fire),
      .want_combine(want_combine),
      .cb(cb),
      .cb_grant(cb_grant),
      .log_held(log_held[9:0]),
      .cb_fire(cb_fire),
      .cb_code_all(cb_code_all),
      .cb_dsrc_all(cb_dsrc_all),
      .cb_ddie_all(cb_ddie_all),
      .cb_flags_all(cb_flags_all),
      .cb_reject_all(cb_reject_all),
      .cb_ro_xi_all(cb_ro_xi_all),
      .cb_fill_all(cb_fill_all),
      .cb_rej_link_all(cb_rej_link_all),
      .go_pick(go_pick),
      .rej_pick(rej_pick),
      .go_any(go_any),
      .go_now(go_now),
      .rej_any(rej_any),
      .cr_pick_all(cr_pick_all),
      .cr_load(cr_load),
      .cb_direct(cb_direct),
      .cb_send(cb_send),
      .freq_fab_on(freq_fab_on),
      .freq_busy(freq_busy),
      .freq_released(freq_released),
      .freq_hold_valid(freq_hold_valid),
      .freq_hold_open(freq_hold_open),
      .freq_hold_reads(freq_hold_reads),
      .freq_hold_line(freq_hold_line),
      .freq_hold_fv(freq_hold_fv),
      .freq_io_busy(freq_io_busy),
      .freq_io_released(freq_io_released),
      .freq_reinit(trk_reinit),
      .live(live),
      .credit_held(credit_held),
      .up_q(up_q),
      .credit_ok(credit_ok),
      .credit_flat(credit_flat),
      .link_init(link_init),
      .state_all(state_all),
      .seq_all(seq_all),
      .cmd_all(cmd_all),
      .line_all(line_all),
      .local_im_all(local_im_all),
      .lost_all(lost_all),
      .abort_all(abort_all),
      .dup_link_all(dup_link_all),
      .im_link_all(im_link_all),
      .target_all(target_all),
      .pr_valid_all(pr_valid_all),
      .pr_code_all(pr_code_all),
      .pr_flag_all(pr_flag_all),
      .cr_send_all(cr_send_all),
      .fr_wait_all(fr_wait_all),
      .ro_xi_all(ro_xi_all),
      .cr_code_all(cr_code_all),
      .cr_dsrc_all(cr_dsrc_all),
      .cr_ddie_all(cr_ddie_all),
      .cr_flag_all(cr_flag_all),
      .go_wait_all(go_wait_all),
      .data_wait_all(data_wait_all),
      .rej_kind_all(rej_kind_all),
      .rej_link_all(rej_link_all),
      .rej_count_all(rej_count_all),
      .backoff_all(backoff_all),
      .fill_all(fill_all),
      .fab_data_all(fab_data_all),
      .upgrade_all(upgrade_all),
      .presp_out_all(presp_out_all),
      .poison_fill_all(poison_fill_all),
      .fv_all(fv_all),
      .notice_all(notice_all),
      .to_pick(to_pick),
      .to_link(to_link),
      .to_give_up(to_give_up),
      .presp_pick(presp_pick),
      .data_pick(data_pick),
      .presp_take(presp_take),
      .data_take(data_take),
      .presp_link(presp_link),
      .crd_evt_valid(crd_evt_valid),
      .crd_evt_link(crd_evt_link)
  );

  bl2_freq_send #(
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICE_ID(SLICE_ID)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_to_fv(ras_to_fv),
      .freq_fab_on(freq_fab_on),
      .lfc_fab_valid(lfc_fab_valid),
      .lfc_fab_trk(lfc_fab_trk),
      .lfc_fab_first(lfc_fab_first),
      .lfc_fab_done_valid(lfc_fab_done_valid),
      .lfc_fab_done_trk(lfc_fab_done_trk),
      .freq_hold_line(freq_hold_line),
      .fsnp_fv_valid(fsnp_fv_valid),
      .fsnp_fv_link(fsnp_fv_link),
      .fsnp_fv_rtag(fsnp_fv_rtag),
      .fsnp_fv_line(fsnp_fv_line),
      .fsnp_cr_valid(fsnp_cr_valid),
      .fsnp_cr_link(fsnp_cr_link),
      .fsnp_cr_rtag(fsnp_cr_rtag),
      .fsnp_cr_reject(fsnp_cr_reject),
      .mux_frq_r1_ready(mux_frq_r1_ready),
      .mux_frq_r2_ready(mux_frq_r2_ready),
      .io_fab_valid(io_fab_valid),
      .io_fab_trk(io_fab_trk),
      .io_fab_first(io_fab_first),
      .io_fab_done(io_fab_done),
      .live(live),
      .credit_held(credit_held),
      .credit_ok(credit_ok),
      .state_all(state_all),
      .seq_all(seq_all),
      .cmd_all(cmd_all),
      .line_all(line_all),
      .cr_send_all(cr_send_all),
      .cr_code_all(cr_code_all),
      .cr_dsrc_all(cr_dsrc_all),
      .cr_ddie_all(cr_ddie_all),
      .cr_flag_all(cr_flag_all),
      .notice_all(notice_all),
      .fv_exp_take(fv_exp_take),
      .fv_rej_valid(fv_rej_valid),
      .fv_rej_trk(fv_rej_trk),
      .co_start(co_start),
      .co_r1_show(co_r1_show),
      .eng_q(eng_q),
      .eng_link_q(eng_link_q),
      .co_r2_show(co_r2_show),
      .co_r1_data(co_r1_data),
      .co_r1_type(co_r1_type),
      .co_tag_payload(co_tag_payload),
      .freq_admit_hold(freq_admit_hold),
      .frq_r1_valid(frq_r1_valid),
      .frq_r1_type(frq_r1_type),
      .frq_r1_data(frq_r1_data),
      .frq_r2_valid(frq_r2_valid),
      .frq_r2_type(frq_r2_type),
      .frq_r2_data(frq_r2_data),
      .fv_token(fv_token),
      .fv_exp_valid(fv_exp_valid),
      .fv_exp_link(fv_exp_link),
      .fv_exp_line(fv_exp_line),
      .fv_may_send(fv_may_send),
      .bcast_grant(bcast_grant),
      .bc_pend_q(bc_pend_q),
      .cr_out_valid_q(cr_out_valid_q),
      .bc_fire(bc_fire),
      .cr_pick_all(cr_pick_all),
      .cr_load(cr_load),
      .cb_fire(cb_fire),
      .cb(cb),
      .cb_code(cb_code),
      .cb_dsrc(cb_dsrc),
      .cb_ddie(cb_ddie),
      .cb_flags(cb_flags),
      .cb_send(cb_send),
      .cb_direct(cb_direct)
  );

  bl2_freq_rx #(
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICE_ID(SLICE_ID)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .lnk_up(link_up_q),
      .freq_dat_ready(freq_dat_ready),
      .mux_r1_dlv_beat(mux_r1_dlv_beat),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .mux_frq_r1_dlv_valid(mux_frq_r1_dlv_valid),
      .mux_frq_tag_drop(mux_frq_tag_drop),
      .mux_r2_dlv_type(mux_r2_dlv_type),
      .mux_r2_dlv_data(mux_r2_dlv_data),
      .mux_frq_r2_dlv_valid(mux_frq_r2_dlv_valid),
      .ras_partition(ras_partition),
      .fsnp_qry_evt_take(fsnp_qry_evt_take),
      .freq_qry_evt_lost_n(freq_qry_evt_lost_n),
      .live(live),
      .credit_held(credit_held),
      .state_all(state_all),
      .seq_all(seq_all),
      .line_all(line_all),
      .target_all(target_all),
      .pr_valid_all(pr_valid_all),
      .pr_code_all(pr_code_all),
      .fr_wait_all(fr_wait_all),
      .cr_dsrc_all(cr_dsrc_all),
      .cr_ddie_all(cr_ddie_all),
      .data_wait_all(data_wait_all),
      .poison_fill_all(poison_fill_all),
      .co_st_all(co_st_all),
      .co_line_all(co_line_all),
      .co_seq_all(co_seq_all),
      .co_link_all(co_link_all),
      .freq_dat_valid(freq_dat_valid),
      .freq_dat_trk(freq_dat_trk),
      .freq_dat_pick(freq_dat_pick),
      .freq_dat_src_pick(freq_dat_src_pick),
      .freq_dat_src_sel(freq_dat_src_sel),
      .freq_dat_src_beat(freq_dat_src_beat),
      .freq_dat_beat(freq_dat_beat),
      .freq_dat_data(freq_dat_data),
      .freq_dat_poison(freq_dat_poison),
      .frq_r1_dlv_ready(frq_r1_dlv_ready),
      .frq_r2_dlv_ready(frq_r2_dlv_ready),
      .freq_io_dat_valid(freq_io_dat_valid),
      .freq_io_dat_trk(freq_io_dat_trk),
      .freq_qry_evt_valid(freq_qry_evt_valid),
      .freq_qry_evt_syndrome(freq_qry_evt_syndrome),
      .rx_pr(rx_pr),
      .rx_fr(rx_fr),
      .rx_stray(rx_stray),
      .rx_late(rx_late),
      .rx_tag_stray(rx_tag_stray),
      .rx_co(rx_co),
      .rx_co_trk_all(rx_co_trk_all),
      .rx_trk_all(rx_trk_all),
      .rx_code_all(rx_code_all),
      .rx_flags_all(rx_flags_all),
      .rx_seq_of_all(rx_seq_of_all),
      .qry_answer(qry_answer),
      .dat_sel(dat_sel),
      .dat_busy(dat_busy),
      .dat_stray(dat_stray),
      .dat_trk(dat_trk),
      .dat_beat(dat_beat),
      .dat_poison(dat_poison),
      .pz_fire(pz_fire)
  );

  bl2_freq_combine #(
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICE_ID(SLICE_ID)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .ras_reject_limit(ras_reject_limit),
      .fsnp_lost_valid(fsnp_lost_valid),
      .fsnp_lost_trk(fsnp_lost_trk),
      .live(live),
      .state_all(state_all),
      .cmd_all(cmd_all),
      .line_all(line_all),
      .local_im_all(local_im_all),
      .lost_all(lost_all),
      .abort_all(abort_all),
      .dup_link_all(dup_link_all),
      .im_link_all(im_link_all),
      .target_all(target_all),
      .pr_valid_all(pr_valid_all),
      .pr_code_all(pr_code_all),
      .pr_flag_all(pr_flag_all),
      .fr_wait_all(fr_wait_all),
      .ro_xi_all(ro_xi_all),
      .go_wait_all(go_wait_all),
      .data_wait_all(data_wait_all),
      .rej_kind_all(rej_kind_all),
      .rej_count_all(rej_count_all),
      .backoff_all(backoff_all),
      .fill_all(fill_all),
      .fab_data_all(fab_data_all),
      .upgrade_all(upgrade_all),
      .presp_out_all(presp_out_all),
      .fv_all(fv_all),
      .fv_may_send(fv_may_send),
      .log_held(log_held[9:0]),
      .freq_go_valid(freq_go_valid),
      .freq_go_trk(freq_go_trk),
      .freq_go_fill(freq_go_fill),
      .freq_go_data(freq_go_data),
      .freq_rej_valid(freq_rej_valid),
      .freq_rej_trk(freq_rej_trk),
      .freq_rej_kind(freq_rej_kind),
      .freq_io_go_valid(freq_io_go_valid),
      .freq_io_go_trk(freq_io_go_trk),
      .freq_io_go_data(freq_io_go_data),
      .freq_io_rej_valid(freq_io_rej_valid),
      .freq_io_rej_trk(freq_io_rej_trk),
      .freq_io_rej_kind(freq_io_rej_kind),
      .fv_rej_valid(fv_rej_valid),
      .fv_rej_trk(fv_rej_trk),
      .want_combine(want_combine),
      .cb(cb),
      .combine_grant(cb_grant),
      .cb_fire(cb_fire),
      .cb_bad(cb_bad),
      .cb_gone(cb_gone),
      .cb_link(cb_link),
      .cb_bad_link(cb_bad_link),
      .cb_code(cb_code),
      .cb_dsrc(cb_dsrc),
      .cb_ddie(cb_ddie),
      .cb_flags(cb_flags),
      .cb_code_all(cb_code_all),
      .cb_dsrc_all(cb_dsrc_all),
      .cb_ddie_all(cb_ddie_all),
      .cb_flags_all(cb_flags_all),
      .cb_reject_all(cb_reject_all),
      .cb_ro_xi_all(cb_ro_xi_all),
      .cb_fill_all(cb_fill_all),
      .cb_rej_link_all(cb_rej_link_all),
      .go_pick(go_pick),
      .rej_pick(rej_pick),
      .go_any(go_any),
      .go_now(go_now),
      .rej_any(rej_any)
  );

  bl2_freq_co #(
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICE_ID(SLICE_ID)
  ) u_co (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .ras_backoff(ras_backoff),
      .ras_reject_limit(ras_reject_limit),
      .ras_to_fresp(ras_to_fresp),
      .lnk_up(link_up_q),
      .link_en(link_en_q),
      .home_fco_valid(home_fco_valid),
      .home_fco_trk(home_fco_trk),
      .home_fco_line(home_fco_line),
      .home_fco_writeback(home_fco_writeback),
      .home_fco_rd_ready(home_fco_rd_ready),
      .home_fco_rdata(home_fco_rdata),
      .mux_frq_r1_ready(mux_frq_r1_ready),
      .mux_frq_r2_ready(mux_frq_r2_ready),
      .live(live),
      .up_q(up_q),
      .credit_held(credit_held),
      .credit_ok(credit_ok),
      .bc_pend_q(bc_pend_q),
      .cr_out_valid_q(cr_out_valid_q),
      .rx_co(rx_co),
      .rx_co_trk_all(rx_co_trk_all),
      .rx_code_all(rx_code_all),
      .log_held(log_held),
      .freq_fco_ready(freq_fco_ready),
      .freq_fco_done_valid(freq_fco_done_valid),
      .freq_fco_done_trk(freq_fco_done_trk),
      .freq_fco_rd_valid(freq_fco_rd_valid),
      .freq_fco_rd_trk(freq_fco_rd_trk),
      .freq_fco_rd_beat(freq_fco_rd_beat),
      .co_start(co_start),
      .co_r1_show(co_r1_show),
      .co_st_all(co_st_all),
      .co_line_all(co_line_all),
      .co_seq_all(co_seq_all),
      .co_link_all(co_link_all),
      .co_busy(co_busy),
      .eng_q(eng_q),
      .eng_link_q(eng_link_q),
      .co_pick(co_pick),
      .co_r2_show(co_r2_show),
      .co_r1_data(co_r1_data),
      .co_r1_type(co_r1_type),
      .co_tag_payload(co_tag_payload),
      .co_to_pick(co_to_pick),
      .co_to_take(co_to_take),
      .co_gu_pick(co_gu_pick),
      .co_gu_take(co_gu_take),
      .co_gu_removed(co_gu_removed),
      .co_reinit(co_reinit)
  );

  bl2_freq_evt #(
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICE_ID(SLICE_ID)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .seq_all(seq_all),
      .line_all(line_all),
      .cr_ddie_all(cr_ddie_all),
      .rej_kind_all(rej_kind_all),
      .rej_link_all(rej_link_all),
      .presp_out_all(presp_out_all),
      .poison_fill_all(poison_fill_all),
      .fv_exp_valid(fv_exp_valid),
      .fv_exp_link(fv_exp_link),
      .fv_exp_line(fv_exp_line),
      .co_line_all(co_line_all),
      .co_seq_all(co_seq_all),
      .co_link_all(co_link_all),
      .rx_stray(rx_stray_any),
      .rx_tag_stray(rx_tag_stray),
      .rx_seq_of_all(rx_seq_of_all),
      .dat_sel(dat_sel),
      .dat_busy(dat_busy),
      .dat_stray(dat_stray),
      .dat_trk(dat_trk),
      .dat_beat(dat_beat),
      .dat_poison(dat_poison),
      .pz_fire(pz_fire),
      .cb(cb),
      .cb_fire(cb_fire),
      .cb_bad(cb_bad),
      .cb_gone(cb_gone),
      .cb_link(cb_link),
      .cb_bad_link(cb_bad_link),
      .rej_pick(rej_pick),
      .rej_any(rej_any),
      .to_pick(to_pick),
      .to_link(to_link),
      .to_give_up(to_give_up),
      .presp_pick(presp_pick),
      .data_pick(data_pick),
      .presp_take(presp_take),
      .data_take(data_take),
      .presp_link(presp_link),
      .co_to_pick(co_to_pick),
      .co_to_take(co_to_take),
      .co_gu_pick(co_gu_pick),
      .co_gu_take(co_gu_take),
      .co_gu_removed(co_gu_removed),
      .crd_evt_valid(crd_evt_valid),
      .crd_evt_link(crd_evt_link),
      .lfc_nohome_valid(lfc_nohome_valid && !ras_partition),
      .lfc_nohome_line(lfc_nohome_line),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .freq_evt_valid(freq_evt_valid),
      .freq_evt_code(freq_evt_code),
      .freq_evt_addr(freq_evt_addr),
      .freq_evt_syndrome(freq_evt_syndrome),
      .freq_evt_lost_n(freq_evt_lost_n),
      .fv_exp_take(fv_exp_take),
      .log_held(log_held)
  );

endmodule
