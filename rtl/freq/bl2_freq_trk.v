// Requester tracker array: state, credits, time-outs and holds for the snooper
module bl2_freq_trk #(
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SLICE_ID = 0
) (
    clk,
    rst_n,
    die_id,
    ras_link_en,
    ras_snp_credits,
    ras_reject_limit,
    ras_backoff,
    ras_to_presp,
    ras_to_fresp,
    lnk_up,
    lfc_fab_valid,
    lfc_fab_trk,
    lfc_fab_cmd,
    lfc_fab_line,
    lfc_fab_local_im,
    lfc_fab_upgrade,
    lfc_fab_first,
    lfc_fab_done_valid,
    lfc_fab_done_trk,
    fsnp_lost_valid,
    fsnp_lost_trk,
    io_fab_valid,
    io_fab_trk,
    io_fab_cmd,
    io_fab_line,
    io_fab_first,
    io_fab_done,
    io_fab_local_im,
    fv_token,
    fv_may_send,
    bcast_grant,
    co_start,
    bc_fire,
    co_st_all,
    co_link_all,
    co_pick,
    rx_pr,
    rx_fr,
    rx_late,
    rx_pr_cb,
    rx_co,
    rx_trk_all,
    rx_code_all,
    rx_flags_all,
    qry_answer,
    dat_busy,
    dat_trk,
    dat_beat,
    pz_fire,
    want_combine,
    cb,
    cb_grant,
    log_held,
    cb_fire,
    cb_code_all,
    cb_dsrc_all,
    cb_ddie_all,
    cb_flags_all,
    cb_reject_all,
    cb_ro_xi_all,
    cb_fill_all,
    cb_rej_link_all,
    go_pick,
    rej_pick,
    go_any,
    go_now,
    rej_any,
    cr_pick_all,
    cr_load,
    cb_direct,
    cb_send,
    freq_fab_on,
    freq_busy,
    freq_released,
    freq_hold_valid,
    freq_hold_open,
    freq_hold_reads,
    freq_hold_line,
    freq_hold_fv,
    freq_io_busy,
    freq_io_released,
    freq_reinit,
    live,
    credit_held,
    up_q,
    credit_ok,
    credit_flat,
    link_init,
    state_all,
    seq_all,
    cmd_all,
    line_all,
    local_im_all,
    lost_all,
    abort_all,
    dup_link_all,
    im_link_all,
    target_all,
    pr_valid_all,
    pr_code_all,
    pr_flag_all,
    cr_send_all,
    fr_wait_all,
    ro_xi_all,
    cr_code_all,
    cr_dsrc_all,
    cr_ddie_all,
    cr_flag_all,
    go_wait_all,
    data_wait_all,
    rej_kind_all,
    rej_link_all,
    rej_count_all,
    backoff_all,
    fill_all,
    fab_data_all,
    upgrade_all,
    presp_out_all,
    poison_fill_all,
    fv_all,
    notice_all,
    to_pick,
    to_link,
    to_give_up,
    presp_pick,
    data_pick,
    presp_take,
    data_take,
    presp_link,
    crd_evt_valid,
    crd_evt_link
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_freq.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [LW-1:0] ras_link_en;
  input wire [CRD_W-1:0] ras_snp_credits;
  input wire [LIM_W-1:0] ras_reject_limit;
  input wire [LIM_W-1:0] ras_backoff;
  input wire [BL2_TO_W-1:0] ras_to_presp;
  input wire [BL2_TO_W-1:0] ras_to_fresp;  // counted in quarters, so bits [1:0] are not used
  input wire [LW-1:0] lnk_up;
  input wire lfc_fab_valid;
  input wire [TRK_W-1:0] lfc_fab_trk;
  input wire [2:0] lfc_fab_cmd;
  input wire [BL2_LINE_W-1:0] lfc_fab_line;
  input wire lfc_fab_local_im;
  input wire lfc_fab_upgrade;  // exclusive request on a line kept in place
  input wire lfc_fab_first;  // first attempt of this request, the reject count starts again
  input wire lfc_fab_done_valid;
  input wire [TRK_W-1:0] lfc_fab_done_trk;
  input wire fsnp_lost_valid;
  input wire [TRK_W-1:0] fsnp_lost_trk;
  input wire io_fab_valid;
  input wire [IO_W-1:0] io_fab_trk;
  input wire [2:0] io_fab_cmd;
  input wire [BL2_LINE_W-1:0] io_fab_line;
  input wire io_fab_first;
  input wire [IO_TRK-1:0] io_fab_done;  // line operation ended, its place in the reject order too
  input wire io_fab_local_im;  // the I/O write holds its line IM_MC_RO*, taken with io_fab_valid
  input wire [NTRK-1:0] fv_token;  // one-hot holder
  input wire [NTRK-1:0] fv_may_send;
  input wire [NTRK-1:0] bcast_grant;  // one-hot
  input wire co_start;
  input wire bc_fire;
  input wire [CO_TRK*2-1:0] co_st_all;
  input wire [CO_TRK*2-1:0] co_link_all;
  input wire [CO_W-1:0] co_pick;
  input wire [LW-1:0] rx_pr;
  input wire [LW-1:0] rx_fr;
  input wire [LW-1:0] rx_late;
  output reg [LW-1:0] rx_pr_cb;  // partial response in the cycle its set combines, logged as a stray
  input wire [LW-1:0] rx_co;
  input wire [LW*TRK_W-1:0] rx_trk_all;
  input wire [LW*4-1:0] rx_code_all;
  input wire [LW*((RF_W)+1)-1:0] rx_flags_all;
  input wire [LW-1:0] qry_answer;
  input wire dat_busy;
  input wire [TRK_W-1:0] dat_trk;
  input wire dat_beat;
  input wire pz_fire;
  input wire [NTRK-1:0] want_combine;
  input wire [TRK_W-1:0] cb;
  input wire [NTRK-1:0] cb_grant;  // one-hot cb
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [9:0] log_held;  // only the kinds raised here are read
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cb_fire;
  input wire [NTRK*4-1:0] cb_code_all;  // every tracker's own combine decision
  input wire [NTRK*2-1:0] cb_dsrc_all;
  input wire [NTRK*2-1:0] cb_ddie_all;
  input wire [NTRK*RF_W-1:0] cb_flags_all;
  input wire [NTRK-1:0] cb_reject_all;
  input wire [NTRK*LW-1:0] cb_ro_xi_all;
  input wire [NTRK*3-1:0] cb_fill_all;
  input wire [NTRK*2-1:0] cb_rej_link_all;
  input wire [TRK_W-1:0] go_pick;
  input wire [TRK_W-1:0] rej_pick;
  input wire go_any;
  input wire go_now;
  input wire rej_any;
  input wire [LW*TRK_W-1:0] cr_pick_all;
  input wire [LW-1:0] cr_load;
  input wire [LW-1:0] cb_direct;  // combined response loaded for sending in its combine cycle
  output reg [LW-1:0] cb_send;  // dies owed the combined response of this cycle's combine
  output wire freq_fab_on;
  output wire [LFC_TRK-1:0] freq_busy;
  output wire [LFC_TRK-1:0] freq_released;  // rejected, so the tracker protects nothing
  output wire [NTRK-1:0] freq_hold_valid;
  output wire [NTRK-1:0] freq_hold_open;  // broadcast out and not yet combined
  output wire [NTRK-1:0] freq_hold_reads;  // combined with this die's memory as the source
  output wire [NTRK*BL2_LINE_W-1:0] freq_hold_line;
  output wire [NTRK-1:0] freq_hold_fv;  // the open broadcast carries FV
  output wire [IO_TRK-1:0] freq_io_busy;
  output wire [IO_TRK-1:0] freq_io_released;
  output wire [LW-1:0] freq_reinit;  // snoop credits lost, take the link through init
  output wire [LW-1:0] live;
  input wire [LW-1:0] credit_held;  // re-init after lost credits, the die still a target
  output reg [LW-1:0] up_q;
  output wire [LW-1:0] credit_ok;
  output wire [LW*CRD_W-1:0] credit_flat;
  output wire [LW-1:0] link_init;
  output wire [NTRK*3-1:0] state_all;
  output wire [NTRK*FB_SEQ_W-1:0] seq_all;
  output wire [NTRK*3-1:0] cmd_all;
  output wire [NTRK*BL2_LINE_W-1:0] line_all;
  output wire [NTRK-1:0] local_im_all;
  output wire [NTRK-1:0] lost_all;
  output wire [NTRK-1:0] abort_all;
  output wire [NTRK*2-1:0] dup_link_all;
  output wire [NTRK*2-1:0] im_link_all;
  output wire [NTRK*LW-1:0] target_all;
  output wire [NTRK*LW-1:0] pr_valid_all;
  output wire [NTRK*(3*LW)-1:0] pr_code_all;
  output wire [NTRK*(RF_W*LW)-1:0] pr_flag_all;
  output wire [NTRK*LW-1:0] cr_send_all;
  output wire [NTRK*LW-1:0] fr_wait_all;
  output wire [NTRK*LW-1:0] ro_xi_all;
  output wire [NTRK*4-1:0] cr_code_all;
  output wire [NTRK*2-1:0] cr_dsrc_all;
  output wire [NTRK*2-1:0] cr_ddie_all;
  output wire [NTRK*RF_W-1:0] cr_flag_all;
  output wire [NTRK-1:0] go_wait_all;
  output wire [NTRK-1:0] data_wait_all;
  output wire [NTRK*2-1:0] rej_kind_all;
  output wire [NTRK*2-1:0] rej_link_all;
  output wire [NTRK*LIM_W-1:0] rej_count_all;
  output wire [NTRK*LIM_W-1:0] backoff_all;
  output wire [NTRK*3-1:0] fill_all;
  output wire [NTRK-1:0] fab_data_all;
  output wire [NTRK-1:0] upgrade_all;
  output wire [NTRK-1:0] presp_out_all;
  output wire [NTRK-1:0] poison_fill_all;
  output wire [NTRK-1:0] fv_all;
  output wire [NTRK*LW-1:0] notice_all;
  output reg [TRK_W-1:0] to_pick;
  output reg [1:0] to_link;
  output wire to_give_up;
  output wire [TRK_W-1:0] presp_pick;
  output wire [TRK_W-1:0] data_pick;
  output wire presp_take;
  output wire data_take;
  output reg [1:0] presp_link;
  output wire crd_evt_valid;
  output wire [1:0] crd_evt_link;

  integer t;
  integer l;
  genvar gl;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [1:0] co_st_q[0:CO_TRK-1];
  wire [1:0] co_link_q[0:CO_TRK-1];
  wire [TRK_W-1:0] rx_trk[0:LW-1];
  wire [3:0] rx_code[0:LW-1];
  wire [RF_W:0] rx_flags[0:LW-1];
  wire [TRK_W-1:0] cr_pick[0:LW-1];
  wire [3:0] decided_code[0:NTRK-1];
  wire [1:0] decided_dsrc[0:NTRK-1];
  wire [1:0] decided_ddie[0:NTRK-1];
  wire [RF_W-1:0] decided_flags[0:NTRK-1];
  wire decided_reject[0:NTRK-1];
  wire [LW-1:0] decided_ro_xi[0:NTRK-1];
  wire [2:0] decided_fill[0:NTRK-1];
  wire [1:0] decided_rej_link[0:NTRK-1];

  // LINK STATE AND CREDITS
  // A die is a target while its link is enabled and up. Credits are reloaded whenever a link
  // comes up, which is the only other way they return besides final responses.
  assign live = ras_link_en & lnk_up;
  reg [CRD_W-1:0] credit_q[0:LW-1];
  reg [LW-1:0] credit_take;
  reg [LW-1:0] credit_give;

  assign freq_fab_on = ((live | credit_held) != {LW{1'b0}});

  assign link_init = lnk_up & ~up_q;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_credit
      assign credit_ok[gl] = !live[gl] || (credit_q[gl] != {CRD_W{1'b0}});
      assign credit_flat[gl*CRD_W+:CRD_W] = credit_q[gl];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q[gl] <= {CRD_W{1'b0}};
          up_q[gl] <= 1'b0;
        end else begin
          up_q[gl] <= lnk_up[gl];
          // Credits are dropped while the link is down, so that a lower SNP_CRD written then
          // holds from link init.
          if (lnk_up[gl] && !up_q[gl]) credit_q[gl] <= ras_snp_credits;
          else if (!lnk_up[gl]) credit_q[gl] <= {CRD_W{1'b0}};
          else credit_q[gl] <= credit_q[gl] - {{(CRD_W - 1) {1'b0}}, credit_take[gl]} +
              {{(CRD_W - 1) {1'b0}}, credit_give[gl]};
        end
      end
    end
  endgenerate

  // TRACKER STATE
  reg [2:0] state_q[0:NTRK-1];
  reg [FB_SEQ_W-1:0] seq_q[0:NTRK-1];
  reg [2:0] cmd_q[0:NTRK-1];
  reg [BL2_LINE_W-1:0] line_q[0:NTRK-1];
  reg local_im_q[0:NTRK-1];
  reg lost_q[0:NTRK-1];
  reg abort_q[0:NTRK-1];  // duplicate partial response seen
  reg [1:0] dup_link_q[0:NTRK-1];  // link that answered twice
  reg [1:0] im_link_q[0:NTRK-1];  // link of the latest IM Hit
  reg [LW-1:0] target_q[0:NTRK-1];
  reg [LW-1:0] pr_valid_q[0:NTRK-1];
  reg [LW-1:0] pr_final_q[0:NTRK-1];
  reg [3*LW-1:0] pr_code_q[0:NTRK-1];
  reg [RF_W*LW-1:0] pr_flag_q[0:NTRK-1];
  reg [LW-1:0] owed_q[0:NTRK-1];  // snoop credit not yet returned
  reg [LW-1:0] cr_send_q[0:NTRK-1];  // combined response still to send
  reg [LW-1:0] fr_wait_q[0:NTRK-1];  // final response still to come
  reg [LW-1:0] ro_xi_q[0:NTRK-1];  // answered RO Hit and XI Sent
  reg [3:0] cr_code_q[0:NTRK-1];
  reg [1:0] cr_dsrc_q[0:NTRK-1];
  reg [1:0] cr_ddie_q[0:NTRK-1];
  reg [RF_W-1:0] cr_flag_q[0:NTRK-1];
  reg go_wait_q[0:NTRK-1];  // LFC not yet told
  reg data_wait_q[0:NTRK-1];  // fabric data not yet in the LFC buffer
  reg fill_wait_q[0:NTRK-1];  // directory not yet written by the fill
  reg [1:0] rej_kind_q[0:NTRK-1];
  reg [1:0] rej_link_q[0:NTRK-1];  // link a reject-limit event names, 3 for this die
  reg [LIM_W-1:0] rej_count_q[0:NTRK-1];
  reg [LIM_W-1:0] backoff_q[0:NTRK-1];
  reg [2:0] fill_q[0:NTRK-1];  // fill kind after a non-reject combine
  reg fab_data_q[0:NTRK-1];  // the line comes over the fabric
  reg upgrade_q[0:NTRK-1];
  reg data_got_q[0:NTRK-1];  // both beats already in the LFC buffer
  reg [2:0] fr_quarter_q[0:NTRK-1];  // quarters of TO_FRESP spent waiting for final responses
  reg [1:0] fr_resend_q[0:NTRK-1];
  reg presp_out_q[0:NTRK-1];  // TO_PRESP expired, combines as ABORT
  reg poison_fill_q[0:NTRK-1];  // data time-out on an IM source, the fill is made poisoned
  reg fv_q[0:NTRK-1];  // this attempt was broadcast with FV
  reg [LW-1:0] notice_q[0:NTRK-1];  // NOTICE copy still to send
  // I/O tracker i is requester entry LFC_TRK + i
  wire [TRK_W-1:0] io_index = LFC_TRK[TRK_W-1:0] + {{(TRK_W - IO_W) {1'b0}}, io_fab_trk};

  // FINAL RESPONSE TIME-OUT
  // One prescaler ticks every quarter of TO_FRESP, so a wait expires after three to four
  // quarters. An expired wait resends the combined response to the dies still owing a final
  // response, at most twice, and then completes without them. Their credits stay owed.
  reg [BL2_TO_W-3:0] fr_tick_q;
  wire fr_tick = (fr_tick_q >= ras_to_fresp[BL2_TO_W-1:2]);
  reg [NTRK-1:0] fr_waiting;
  reg to_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fr_tick_q <= {(BL2_TO_W - 2) {1'b0}};
    else if (fr_tick) fr_tick_q <= {(BL2_TO_W - 2) {1'b0}};
    else fr_tick_q <= fr_tick_q + 1'b1;
  end

  always @* begin
    to_pick = {TRK_W{1'b0}};
    to_any = 1'b0;
    for (t = NTRK - 1; t >= 0; t = t - 1) begin
      fr_waiting[t] = ((state_q[t] == Q_OWNED) || (state_q[t] == Q_REJECT)) &&
          (fr_wait_q[t] != {LW{1'b0}}) && (cr_send_q[t] == {LW{1'b0}});
      if (fr_waiting[t] && (fr_quarter_q[t] == 3'd4)) begin
        to_pick = t[TRK_W-1:0];
        to_any = 1'b1;
      end
    end
    to_link = 2'd0;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (fr_wait_q[to_pick][l]) to_link = l[1:0];
    end
  end

  // An expiry waits while an earlier final-response event is still held for the log. Resending
  // is pointless when no die that owes a final response is reachable.
  wire to_fire = to_any && !log_held[4];
  assign to_give_up = to_fire &&
      ((fr_resend_q[to_pick] == 2'd2) || ((fr_wait_q[to_pick] & live) == {LW{1'b0}}));

  // PARTIAL-RESPONSE AND DATA TIME-OUTS
  // TO_PRESP makes the set combine as ABORT. A data wait that expires after a non-reject combine
  // is given up: an upgrade keeps its own copy, a memory source is reissued, and an IM source
  // gets a poisoned fill, because the old master has already given the line up.
  reg [NTRK-1:0] presp_waiting;
  reg [NTRK-1:0] data_waiting;
  wire presp_due;
  wire data_due;

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      presp_waiting[t] = (state_q[t] == Q_PRESP) && !presp_out_q[t];
      data_waiting[t] = (state_q[t] == Q_OWNED) && data_wait_q[t] && !poison_fill_q[t];
    end
  end

  assign presp_take = presp_due && !log_held[5] && !(cb_fire && (cb == presp_pick));
  // A data time-out waits for a cycle in which its tracker neither takes a beat nor is told go.
  assign data_take = data_due && !log_held[6] && !((dat_busy || pz_fire) && (dat_trk == data_pick)) &&
      !(go_any && (go_pick == data_pick));

  always @* begin
    presp_link = 2'd0;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (target_q[presp_pick][l] && !pr_valid_q[presp_pick][l]) presp_link = l[1:0];
    end
  end

  bl2_freq_to #(
      .NTRK(NTRK),
      .TRK_W(TRK_W)
  ) u_to (
      .clk(clk),
      .rst_n(rst_n),
      .ras_to_presp(ras_to_presp),
      .ras_to_fresp(ras_to_fresp),
      .presp_wait(presp_waiting),
      .presp_take(presp_take),
      .presp_due(presp_due),
      .presp_pick(presp_pick),
      .data_wait(data_waiting),
      .data_take(data_take),
      .data_due(data_due),
      .data_pick(data_pick)
  );

  // PARTIAL RESPONSE IN THE COMBINE CYCLE
  // The combine decides on the set as it stood before this cycle, so a copy that arrives with it
  // would be swallowed by the finished set. It is taken as one that came after the combine: not
  // recorded, logged as a stray, and its FINAL returns a credit still owed.
  always @* begin
    for (l = 0; l < LW; l = l + 1) rx_pr_cb[l] = rx_pr[l] && cb_fire && cb_grant[rx_trk[l]];
  end

  // TRACKER UPDATE
  reg [LW-1:0] give;

  always @* begin
    credit_take = bc_fire ? live : {LW{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      if (co_start && (co_link_q[co_pick] == l[1:0])) credit_take[l] = 1'b1;
    end
    give = {LW{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      if ((rx_pr[l] && rx_flags[l][3]) || rx_fr[l] || rx_late[l]) give[l] = owed_q[rx_trk[l]][l];
      if (rx_co[l]) give[l] = 1'b1;
    end
    credit_give = give;
  end

  // A target that never answered gets the ABORT too. Its final response, or the one a snooper
  // sends for a snoop it no longer tracks, brings back the credit.
  reg [LW-1:0] owed_send[0:NTRK-1];

  always @* begin
    cb_send = {LW{1'b0}};
    for (t = 0; t < NTRK; t = t + 1) begin
      owed_send[t] = target_q[t] & ~(pr_valid_q[t] & pr_final_q[t]) & live;
      cb_send = cb_send | ({LW{cb_grant[t]}} & owed_send[t]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < NTRK; t = t + 1) begin
        state_q[t] <= Q_IDLE;
        seq_q[t] <= {FB_SEQ_W{1'b0}};
        cmd_q[t] <= FC_READ_RO;
        line_q[t] <= {BL2_LINE_W{1'b0}};
        local_im_q[t] <= 1'b0;
        lost_q[t] <= 1'b0;
        abort_q[t] <= 1'b0;
        dup_link_q[t] <= 2'd0;
        im_link_q[t] <= 2'd0;
        target_q[t] <= {LW{1'b0}};
        pr_valid_q[t] <= {LW{1'b0}};
        pr_final_q[t] <= {LW{1'b0}};
        pr_code_q[t] <= {3 * LW{1'b0}};
        pr_flag_q[t] <= {RF_W * LW{1'b0}};
        owed_q[t] <= {LW{1'b0}};
        cr_send_q[t] <= {LW{1'b0}};
        fr_wait_q[t] <= {LW{1'b0}};
        ro_xi_q[t] <= {LW{1'b0}};
        cr_code_q[t] <= CR_MISS;
        cr_dsrc_q[t] <= DSRC_NONE;
        cr_ddie_q[t] <= 2'd0;
        cr_flag_q[t] <= {RF_W{1'b0}};
        go_wait_q[t] <= 1'b0;
        data_wait_q[t] <= 1'b0;
        fill_wait_q[t] <= 1'b0;
        fill_q[t] <= FK_ALONE;
        fab_data_q[t] <= 1'b0;
        data_got_q[t] <= 1'b0;
        fr_quarter_q[t] <= 3'd0;
        fr_resend_q[t] <= 2'd0;
        presp_out_q[t] <= 1'b0;
        poison_fill_q[t] <= 1'b0;
        upgrade_q[t] <= 1'b0;
        rej_kind_q[t] <= FJ_RETRY;
        rej_link_q[t] <= 2'd3;
        rej_count_q[t] <= {LIM_W{1'b0}};
        backoff_q[t] <= {LIM_W{1'b0}};
        fv_q[t] <= 1'b0;
        notice_q[t] <= {LW{1'b0}};
      end
    end else begin
      // new request from the LFC
      if (lfc_fab_valid) begin
        state_q[lfc_fab_trk] <= Q_BCAST;
        cmd_q[lfc_fab_trk] <= lfc_fab_cmd;
        line_q[lfc_fab_trk] <= lfc_fab_line;
        local_im_q[lfc_fab_trk] <= lfc_fab_local_im;
        upgrade_q[lfc_fab_trk] <= lfc_fab_upgrade;
        if (lfc_fab_first) rej_count_q[lfc_fab_trk] <= {LIM_W{1'b0}};
      end
      if (io_fab_valid) begin
        state_q[io_index] <= Q_BCAST;
        cmd_q[io_index] <= io_fab_cmd;
        line_q[io_index] <= io_fab_line;
        local_im_q[io_index] <= io_fab_local_im;
        upgrade_q[io_index] <= 1'b0;
        if (io_fab_first) rej_count_q[io_index] <= {LIM_W{1'b0}};
      end

      // broadcast
      // Each tracker updates from its own grant bit and its own registers, so that the
      // broadcast pick is not encoded and decoded again on its way here.
      for (t = 0; t < NTRK; t = t + 1) begin
        if (bc_fire && bcast_grant[t]) begin
          state_q[t] <= Q_PRESP;
          seq_q[t] <= seq_q[t] + 1'b1;
          target_q[t] <= live;
          owed_q[t] <= owed_q[t] | live;
          pr_valid_q[t] <= {LW{1'b0}};
          pr_final_q[t] <= {LW{1'b0}};
          lost_q[t] <= 1'b0;
          abort_q[t] <= 1'b0;
          ro_xi_q[t] <= {LW{1'b0}};
          data_got_q[t] <= 1'b0;
          fr_resend_q[t] <= 2'd0;
          presp_out_q[t] <= 1'b0;
          poison_fill_q[t] <= 1'b0;
          fv_q[t] <= fv_token[t];
          notice_q[t] <= {LW{1'b0}};
        end
      end

      // partial-response time-out
      if (presp_take) presp_out_q[presp_pick] <= 1'b1;

      // final response time-out
      for (t = 0; t < NTRK; t = t + 1) begin
        if (!fr_waiting[t]) fr_quarter_q[t] <= 3'd0;
        else if (fr_tick && (fr_quarter_q[t] != 3'd4)) fr_quarter_q[t] <= fr_quarter_q[t] + 3'd1;
      end
      if (to_fire) begin
        fr_quarter_q[to_pick] <= 3'd0;
        if (!to_give_up) fr_resend_q[to_pick] <= fr_resend_q[to_pick] + 2'd1;
      end

      // conflict rule 3 at this die's snooper
      if (fsnp_lost_valid && (state_q[fsnp_lost_trk] == Q_PRESP)) lost_q[fsnp_lost_trk] <= 1'b1;

      // partial and final responses
      for (l = 0; l < LW; l = l + 1) begin
        if (rx_pr[l] && !rx_pr_cb[l]) begin
          // The first repeat names its link, and the latest IM Hit wins, the higher link in a tie.
          if (pr_valid_q[rx_trk[l]][l] && !abort_q[rx_trk[l]]) dup_link_q[rx_trk[l]] <= l[1:0];
          if ((rx_code[l][2:0] == PR_IM_HIT_XI) || (rx_code[l][2:0] == PR_IM_HIT)) im_link_q[rx_trk[l]] <= l[1:0];
          if (pr_valid_q[rx_trk[l]][l]) abort_q[rx_trk[l]] <= 1'b1;
          pr_valid_q[rx_trk[l]][l] <= 1'b1;
          pr_final_q[rx_trk[l]][l] <= rx_flags[l][3];
          pr_code_q[rx_trk[l]][l*3+:3] <= rx_code[l][2:0];
          pr_flag_q[rx_trk[l]][l*RF_W+:RF_W] <= rx_flags[l][RF_W-1:0];
        end
        if ((rx_pr[l] && rx_flags[l][3]) || rx_fr[l] || rx_late[l]) owed_q[rx_trk[l]][l] <= 1'b0;
        if (rx_fr[l] || rx_late[l]) fr_wait_q[rx_trk[l]][l] <= 1'b0;
        // The combined response goes first and the NOTICE copy after it.
        if (cr_load[l] && !cb_direct[l]) begin
          if (cr_send_q[cr_pick[l]][l]) cr_send_q[cr_pick[l]][l] <= 1'b0;
          else notice_q[cr_pick[l]][l] <= 1'b0;
        end
        if (qry_answer[l]) cr_send_q[rx_trk[l]][l] <= 1'b1;
      end

      // combine, each tracker by its own grant bit and with its own decision
      for (t = 0; t < NTRK; t = t + 1) begin
        if (cb_fire && cb_grant[t]) begin
          cr_code_q[t] <= decided_code[t];
          cr_dsrc_q[t] <= decided_dsrc[t];
          cr_ddie_q[t] <= decided_ddie[t];
          cr_flag_q[t] <= decided_flags[t];
          fill_q[t] <= decided_fill[t];
          cr_send_q[t] <= owed_send[t] & ~cb_direct;
          fr_wait_q[t] <= owed_send[t];
          ro_xi_q[t] <= decided_ro_xi[t];
          go_wait_q[t] <= 1'b1;
          // The dies that get no combined response of an FV request learn the result by NOTICE.
          if (fv_q[t] && !decided_reject[t])
            notice_q[t] <= live & ~(target_q[t] & pr_valid_q[t] & ~pr_final_q[t]);
          // An FV request that fails here tells every die, the ones that get the reject included,
          // so that their FV entries do not wait for TO_FV.
          if (fv_q[t] && decided_reject[t] && (cmd_q[t] != FC_PREFETCH) &&
              (rej_count_q[t] >= ras_reject_limit))
            notice_q[t] <= live;
          if (decided_reject[t]) begin
            state_q[t] <= Q_REJECT;
            rej_count_q[t] <= rej_count_q[t] + 1'b1;
            rej_link_q[t] <= decided_rej_link[t];
            if (cmd_q[t] == FC_PREFETCH) rej_kind_q[t] <= FJ_DROP;
            else if (rej_count_q[t] >= ras_reject_limit) rej_kind_q[t] <= FJ_ERROR;
            else rej_kind_q[t] <= FJ_RETRY;
          end else begin
            state_q[t] <= Q_OWNED;
            // An upgrade does not use the data, but still waits for it, so that no late beat
            // lands in the buffer of the tracker's next request.
            fab_data_q[t] <= !upgrade_q[t] && ((decided_dsrc[t] == DSRC_IM_DIE) ||
                ((decided_dsrc[t] == DSRC_MEMORY) && (decided_ddie[t] != die_id)));
            data_wait_q[t] <= ((decided_dsrc[t] == DSRC_IM_DIE) && !data_got_q[t] &&
                !(dat_busy && dat_beat && (dat_trk == t[TRK_W-1:0]))) ||
                ((decided_dsrc[t] == DSRC_MEMORY) && (decided_ddie[t] != die_id));
            fill_wait_q[t] <= 1'b1;
          end
        end
      end

      // expired wait: resend, or give up on the missing final responses
      if (to_fire && to_give_up) fr_wait_q[to_pick] <= {LW{1'b0}};
      else if (to_fire) cr_send_q[to_pick] <= fr_wait_q[to_pick] & live;

      // data time-out
      if (data_take) begin
        if (upgrade_q[data_pick]) begin
          data_wait_q[data_pick] <= 1'b0;
        end else if (cr_dsrc_q[data_pick] == DSRC_IM_DIE) begin
          poison_fill_q[data_pick] <= 1'b1;
        end else begin
          state_q[data_pick] <= Q_REJECT;
          data_wait_q[data_pick] <= 1'b0;
          fill_wait_q[data_pick] <= 1'b0;
          go_wait_q[data_pick] <= 1'b1;
          rej_count_q[data_pick] <= rej_count_q[data_pick] + 1'b1;
          rej_link_q[data_pick] <= 2'd3;
          if (cmd_q[data_pick] == FC_PREFETCH) rej_kind_q[data_pick] <= FJ_DROP;
          else if (rej_count_q[data_pick] >= ras_reject_limit) rej_kind_q[data_pick] <= FJ_ERROR;
          else rej_kind_q[data_pick] <= FJ_RETRY;
        end
      end

      // data written into the LFC buffer
      if ((dat_busy || pz_fire) && dat_beat) begin
        data_wait_q[dat_trk] <= 1'b0;
        data_got_q[dat_trk] <= 1'b1;
        poison_fill_q[dat_trk] <= 1'b0;
      end

      // LFC told
      if (go_any) go_wait_q[go_pick] <= 1'b0;
      for (t = 0; t < NTRK; t = t + 1) begin
        if (go_now && cb_grant[t]) go_wait_q[t] <= 1'b0;
      end
      if (rej_any) begin
        go_wait_q[rej_pick] <= 1'b0;
        if (state_q[rej_pick] == Q_BACKOFF) state_q[rej_pick] <= Q_IDLE;
      end

      // fill written
      if (lfc_fab_done_valid) fill_wait_q[lfc_fab_done_trk] <= 1'b0;
      for (t = 0; t < IO_TRK; t = t + 1) begin
        if (io_fab_done[t]) fill_wait_q[LFC_TRK+t] <= 1'b0;
      end

      // completion, backoff and retry
      for (t = 0; t < NTRK; t = t + 1) begin
        if ((state_q[t] == Q_OWNED) && !go_wait_q[t] && !data_wait_q[t] && !fill_wait_q[t] &&
            (fr_wait_q[t] == {LW{1'b0}}) && (cr_send_q[t] == {LW{1'b0}}) &&
            (notice_q[t] == {LW{1'b0}}) && !(cb_fire && cb_grant[t]))
          state_q[t] <= Q_IDLE;
        if ((state_q[t] == Q_REJECT) && (fr_wait_q[t] == {LW{1'b0}}) &&
            (cr_send_q[t] == {LW{1'b0}}) && !(cb_fire && cb_grant[t])) begin
          if (rej_kind_q[t] == FJ_RETRY) begin
            state_q[t] <= Q_BACKOFF;
            backoff_q[t] <= ras_backoff;
          end else if (!go_wait_q[t] && !(rej_any && (rej_pick == t[TRK_W-1:0])) &&
                       (notice_q[t] == {LW{1'b0}})) begin
            state_q[t] <= Q_IDLE;
          end
        end
        if ((state_q[t] == Q_BACKOFF) && (backoff_q[t] != {LIM_W{1'b0}}))
          backoff_q[t] <= backoff_q[t] - 1'b1;

        // A held attempt goes back to the LFC as an uncounted retry, released meanwhile. So does
        // one that finds no target left, such as after a failed re-init of the last link, since
        // its fresh pass is then served locally.
        if ((state_q[t] == Q_BCAST) && (!fv_may_send[t] || !freq_fab_on)) begin
          state_q[t] <= Q_BACKOFF;
          backoff_q[t] <= {LIM_W{1'b0}};
          rej_kind_q[t] <= FJ_RETRY;
        end

        // Link init restores every credit of the link, so nothing stays owed on it. Nothing is
        // sent on a link that is not live.
        for (l = 0; l < LW; l = l + 1) begin
          if (lnk_up[l] && !up_q[l]) owed_q[t][l] <= 1'b0;
          if (!live[l]) cr_send_q[t][l] <= 1'b0;
        end
      end
    end
  end

  // HOLDS FOR THE SNOOPER
  // A request protects its line from its broadcast until it has combined as a reject, or after
  // a non-reject combine until every final response is in and its fill has been written.
  genvar gt;
  generate
    for (gt = 0; gt < NTRK; gt = gt + 1) begin : g_hold
      assign freq_hold_valid[gt] = (state_q[gt] == Q_PRESP) || (state_q[gt] == Q_OWNED);
      // A request that may combine in this cycle is no longer open to conflict rule 3, since a
      // lost mark made now would reach it too late. The snooper takes it as combined (rule 2).
      assign freq_hold_open[gt] = (state_q[gt] == Q_PRESP) && !want_combine[gt];
      assign freq_hold_reads[gt] = (state_q[gt] == Q_OWNED) && !upgrade_q[gt] &&
          (cr_dsrc_q[gt] == DSRC_MEMORY) && (cr_ddie_q[gt] == die_id);
      assign freq_hold_fv[gt] = fv_q[gt];
      assign freq_hold_line[gt*BL2_LINE_W+:BL2_LINE_W] = line_q[gt];
      if (gt < LFC_TRK) begin : g_busy
        assign freq_busy[gt] = (state_q[gt] != Q_IDLE);
        assign freq_released[gt] = (state_q[gt] == Q_REJECT) || (state_q[gt] == Q_BACKOFF);
      end else begin : g_io_busy
        assign freq_io_busy[gt-LFC_TRK] = (state_q[gt] != Q_IDLE);
        assign freq_io_released[gt-LFC_TRK] = (state_q[gt] == Q_REJECT) || (state_q[gt] == Q_BACKOFF);
      end
    end
  endgenerate

  // LOST CREDITS
  // Credits still owed by a request that completed never come back. When every credit toward a
  // die is owed and no open request or cast-out on the link can return one, the link is taken
  // through init, which reloads them. The check waits for the cycle after link init, when the
  // credits have been loaded.
  reg [LW-1:0] crd_empty;
  reg [LW-1:0] crd_busy;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      crd_empty[l] = (credit_q[l] == {CRD_W{1'b0}}) && (ras_snp_credits != {CRD_W{1'b0}});
      crd_busy[l] = credit_give[l];
      for (t = 0; t < NTRK; t = t + 1) begin
        if (((state_q[t] == Q_PRESP) || (state_q[t] == Q_OWNED) || (state_q[t] == Q_REJECT)) && owed_q[t][l])
          crd_busy[l] = 1'b1;
      end
      for (t = 0; t < CO_TRK; t = t + 1) begin
        if ((co_st_q[t] == C_WAIT) && (co_link_q[t] == l[1:0])) crd_busy[l] = 1'b1;
      end
    end
  end

  bl2_freq_credit #(
      .LINKS(LINKS)
  ) u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .lnk_up(lnk_up),
      .live(live & up_q),
      .credit_empty(crd_empty),
      .credit_busy(crd_busy),
      .evt_free(!log_held[8]),
      .reinit(freq_reinit),
      .evt_valid(crd_evt_valid),
      .evt_link(crd_evt_link)
  );

  // ARRAYS FOR THE OTHER PARTS
  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_flat_ntrk
      assign state_all[gf*3+:3] = state_q[gf];
      assign seq_all[gf*FB_SEQ_W+:FB_SEQ_W] = seq_q[gf];
      assign cmd_all[gf*3+:3] = cmd_q[gf];
      assign line_all[gf*BL2_LINE_W+:BL2_LINE_W] = line_q[gf];
      assign local_im_all[gf] = local_im_q[gf];
      assign lost_all[gf] = lost_q[gf];
      assign abort_all[gf] = abort_q[gf];
      assign dup_link_all[gf*2+:2] = dup_link_q[gf];
      assign im_link_all[gf*2+:2] = im_link_q[gf];
      assign target_all[gf*LW+:LW] = target_q[gf];
      assign pr_valid_all[gf*LW+:LW] = pr_valid_q[gf];
      assign pr_code_all[gf*(3*LW)+:3*LW] = pr_code_q[gf];
      assign pr_flag_all[gf*(RF_W*LW)+:RF_W*LW] = pr_flag_q[gf];
      assign cr_send_all[gf*LW+:LW] = cr_send_q[gf];
      assign fr_wait_all[gf*LW+:LW] = fr_wait_q[gf];
      assign ro_xi_all[gf*LW+:LW] = ro_xi_q[gf];
      assign cr_code_all[gf*4+:4] = cr_code_q[gf];
      assign cr_dsrc_all[gf*2+:2] = cr_dsrc_q[gf];
      assign cr_ddie_all[gf*2+:2] = cr_ddie_q[gf];
      assign cr_flag_all[gf*RF_W+:RF_W] = cr_flag_q[gf];
      assign go_wait_all[gf] = go_wait_q[gf];
      assign data_wait_all[gf] = data_wait_q[gf];
      assign rej_kind_all[gf*2+:2] = rej_kind_q[gf];
      assign rej_link_all[gf*2+:2] = rej_link_q[gf];
      assign rej_count_all[gf*LIM_W+:LIM_W] = rej_count_q[gf];
      assign backoff_all[gf*LIM_W+:LIM_W] = backoff_q[gf];
      assign fill_all[gf*3+:3] = fill_q[gf];
      assign fab_data_all[gf] = fab_data_q[gf];
      assign upgrade_all[gf] = upgrade_q[gf];
      assign presp_out_all[gf] = presp_out_q[gf];
      assign poison_fill_all[gf] = poison_fill_q[gf];
      assign fv_all[gf] = fv_q[gf];
      assign notice_all[gf*LW+:LW] = notice_q[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_flat_decided
      assign decided_code[gf] = cb_code_all[gf*4+:4];
      assign decided_dsrc[gf] = cb_dsrc_all[gf*2+:2];
      assign decided_ddie[gf] = cb_ddie_all[gf*2+:2];
      assign decided_flags[gf] = cb_flags_all[gf*RF_W+:RF_W];
      assign decided_reject[gf] = cb_reject_all[gf];
      assign decided_ro_xi[gf] = cb_ro_xi_all[gf*LW+:LW];
      assign decided_fill[gf] = cb_fill_all[gf*3+:3];
      assign decided_rej_link[gf] = cb_rej_link_all[gf*2+:2];
    end
  endgenerate

  generate
    for (gf = 0; gf < CO_TRK; gf = gf + 1) begin : g_flat_co_trk
      assign co_st_q[gf] = co_st_all[gf*2+:2];
      assign co_link_q[gf] = co_link_all[gf*2+:2];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign rx_trk[gf] = rx_trk_all[gf*TRK_W+:TRK_W];
      assign rx_code[gf] = rx_code_all[gf*4+:4];
      assign rx_flags[gf] = rx_flags_all[gf*((RF_W)+1)+:(RF_W)+1];
      assign cr_pick[gf] = cr_pick_all[gf*TRK_W+:TRK_W];
    end
  endgenerate

endmodule
