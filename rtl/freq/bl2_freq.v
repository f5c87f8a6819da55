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
    freq_fab_on,
    freq_busy,
    freq_released,
    home_fco_valid,
    freq_fco_ready,
    home_fco_trk,
    home_fco_line,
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
    freq_dat_beat,
    freq_dat_data,
    freq_dat_poison,
    freq_hold_valid,
    freq_hold_open,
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
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_frq_r2_dlv_valid,
    frq_r2_dlv_ready,
    freq_evt_valid,
    freq_evt_code,
    freq_evt_addr,
    freq_evt_syndrome,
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
    freq_reinit,
    io_fab_local_im
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam integer NTRK = LFC_TRK + IO_TRK;
  localparam integer TRK_W = BL2_TRK_ID_W;
  localparam integer LW = (LINKS > 0) ? LINKS : 1;
  localparam integer CRD_W = BL2_SNP_CRD_W;
  localparam integer LIM_W = BL2_LIMITS_FIELD_W;
  // Data tags delivered ahead of their data, per link. The queue is as deep as the tag queue of
  // the link multiplexer, which holds region 2 before more tags than that run ahead, because the
  // requester must take every region-2 delivery at once.
  localparam integer DQ_DEPTH = 16;
  localparam [1:0] SLICE_NUM = SLICE_ID[1:0];
  localparam integer CO_W = $clog2(CO_TRK);
  localparam integer IO_W = $clog2(IO_TRK);

  // TRACKER STATES
  localparam [2:0] Q_IDLE = 3'd0;
  localparam [2:0] Q_BCAST = 3'd1;  // waiting for credits and the send stage
  localparam [2:0] Q_PRESP = 3'd2;  // broadcast out, partial responses arriving
  localparam [2:0] Q_OWNED = 3'd3;  // combined non-reject, finals, data and fill outstanding
  localparam [2:0] Q_REJECT = 3'd4;  // combined as reject, finals of the attempt outstanding
  localparam [2:0] Q_BACKOFF = 3'd5;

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
  output wire freq_fab_on;
  output wire [LFC_TRK-1:0] freq_busy;
  output wire [LFC_TRK-1:0] freq_released;  // rejected, so the tracker protects nothing
  input wire home_fco_valid;
  output wire freq_fco_ready;
  input wire [CO_W-1:0] home_fco_trk;
  input wire [BL2_LINE_W-1:0] home_fco_line;
  output reg freq_fco_done_valid;
  output reg [CO_W-1:0] freq_fco_done_trk;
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
  output reg freq_go_valid;
  output reg [TRK_W-1:0] freq_go_trk;
  output reg [2:0] freq_go_fill;
  output reg freq_go_data;
  output reg freq_rej_valid;
  output reg [TRK_W-1:0] freq_rej_trk;
  output reg [1:0] freq_rej_kind;
  output wire freq_dat_valid;
  input wire freq_dat_ready;
  output wire [TRK_W-1:0] freq_dat_trk;
  output wire freq_dat_beat;
  output wire [BL2_BEAT_W-1:0] freq_dat_data;
  output wire freq_dat_poison;
  output wire [NTRK-1:0] freq_hold_valid;
  output wire [NTRK-1:0] freq_hold_open;  // broadcast out and not yet combined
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
  input wire [LW*3-1:0] mux_r2_dlv_type;
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  input wire [LW-1:0] mux_frq_r2_dlv_valid;
  output wire [LW-1:0] frq_r2_dlv_ready;
  output wire freq_evt_valid;
  output wire [7:0] freq_evt_code;
  output wire [BL2_PA_W-1:0] freq_evt_addr;
  output wire [15:0] freq_evt_syndrome;
  input wire io_fab_valid;
  input wire [IO_W-1:0] io_fab_trk;
  input wire [2:0] io_fab_cmd;
  input wire [BL2_LINE_W-1:0] io_fab_line;
  input wire io_fab_first;
  input wire [IO_TRK-1:0] io_fab_done;  // line operation ended, its place in the reject order too
  output wire [IO_TRK-1:0] freq_io_busy;
  output wire [IO_TRK-1:0] freq_io_released;
  output reg freq_io_go_valid;
  output reg [IO_W-1:0] freq_io_go_trk;
  output reg freq_io_go_data;
  output reg freq_io_rej_valid;
  output reg [IO_W-1:0] freq_io_rej_trk;
  output reg [1:0] freq_io_rej_kind;
  output wire freq_io_dat_valid;
  output wire [IO_W-1:0] freq_io_dat_trk;
  input wire ras_partition;
  output wire freq_qry_evt_valid;  // query for a request not tracked, logged by the snooper
  output wire [15:0] freq_qry_evt_syndrome;
  input wire fsnp_qry_evt_take;
  output wire [LW-1:0] freq_reinit;  // snoop credits lost, take the link through init
  input wire io_fab_local_im;  // the I/O write holds its line IM_MC_RO*, taken with io_fab_valid

  integer t;
  integer l;
  genvar gl;

  // TRACKER NUMBERS IN FABRIC TAGS
  // LFC trackers keep their number, and I/O trackers start at the I/O base.
  function [TRK_W-1:0] tag_of_index;
    input [TRK_W-1:0] index;
    begin
      if (index < LFC_TRK[TRK_W-1:0]) tag_of_index = index;
      else tag_of_index = BL2_IO_TRK_BASE[TRK_W-1:0] + index - LFC_TRK[TRK_W-1:0];
    end
  endfunction

  // LINK STATE AND CREDITS
  // A die is a target while its link is enabled and up. Credits are reloaded whenever a link
  // comes up, which is the only other way they return besides final responses.
  wire [LW-1:0] live = ras_link_en & lnk_up;
  reg [LW-1:0] up_q;
  reg [CRD_W-1:0] credit_q[0:LW-1];
  wire [LW-1:0] credit_ok;
  reg [LW-1:0] credit_take;
  reg [LW-1:0] credit_give;

  assign freq_fab_on = (live != {LW{1'b0}});

  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [LW*CRD_W-1:0] credit_flat;
  wire [LW-1:0] link_init = lnk_up & ~up_q;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // HOME OF A LINE
  function [1:0] home_of;
    input [BL2_LINE_W-1:0] line;
    input [BL2_HOME_SHIFT_W-1:0] shift;
    input [BL2_HOME_MAP_W-1:0] map;
    reg [BL2_PA_W+17:0] wide;
    reg [1:0] index;
    begin
      wide = {18'd0, line, {BL2_LINE_OFF_W{1'b0}}};
      index = wide[{1'b0, shift}+:2];
      home_of = map[index*2+:2];
    end
  endfunction

  function [1:0] die_of_link;
    input [1:0] link;
    input [1:0] die;
    begin
      die_of_link = die + link + 2'd1;
    end
  endfunction

  function is_exclusive;
    input [2:0] cmd;
    begin
      is_exclusive = (cmd == FC_READ_EX) || (cmd == FC_IO_WRITE);
    end
  endfunction

  // FAIRNESS
  // Only the holder of the FV token may rebroadcast a rejected request, and no tracker on the
  // line of a valid FV entry may broadcast unless its own FV request ranks above the entry's.
  wire fv_token_valid;
  wire [TRK_W-1:0] fv_token_trk;
  wire [NTRK-1:0] fv_waiting;
  wire [NTRK-1:0] fv_block;
  wire fv_exp_valid;
  wire fv_exp_take;
  wire [1:0] fv_exp_link;
  wire [BL2_LINE_W-1:0] fv_exp_line;
  wire fv_rej_valid;
  wire [TRK_W-1:0] fv_rej_trk;
  reg [NTRK-1:0] fv_end;
  reg [NTRK-1:0] fv_may_send;
  reg [NTRK-1:0] io_end;

  // I/O TRACKER REQUESTS
  // I/O tracker i is requester entry LFC_TRK + i. Its place in the reject order ends when its
  // line operation ends or starts a new request.
  wire [TRK_W-1:0] io_index = LFC_TRK[TRK_W-1:0] + {{(TRK_W - IO_W) {1'b0}}, io_fab_trk};

  always @* begin
    io_end = {NTRK{1'b0}};
    for (t = 0; t < IO_TRK; t = t + 1) begin
      io_end[LFC_TRK+t] = io_fab_done[t] || (io_fab_valid && io_fab_first && (io_fab_trk == t[IO_W-1:0]));
    end
  end

  bl2_freq_fv #(
      .LINKS(LINKS),
      .NTRK(NTRK)
  ) u_fv (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_to_fv(ras_to_fv),
      .trk_line(freq_hold_line),
      .rej_valid(fv_rej_valid),
      .rej_trk(fv_rej_trk),
      .end_vec(fv_end),
      .snp_fv_valid(fsnp_fv_valid),
      .snp_fv_link(fsnp_fv_link),
      .snp_fv_rtag(fsnp_fv_rtag),
      .snp_fv_line(fsnp_fv_line),
      .snp_cr_valid(fsnp_cr_valid),
      .snp_cr_link(fsnp_cr_link),
      .snp_cr_rtag(fsnp_cr_rtag),
      .snp_cr_reject(fsnp_cr_reject),
      .fv_token_valid(fv_token_valid),
      .fv_token_trk(fv_token_trk),
      .fv_waiting(fv_waiting),
      .fv_block(fv_block),
      .fv_admit_hold(freq_admit_hold),
      .fv_exp_valid(fv_exp_valid),
      .fv_exp_take(fv_exp_take),
      .fv_exp_link(fv_exp_link),
      .fv_exp_line(fv_exp_line)
  );

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      fv_may_send[t] = !fv_block[t] &&
          (!fv_waiting[t] || (fv_token_valid && (fv_token_trk == t[TRK_W-1:0])));
      // With no live link a retry is served from local memory and never reports back here, so
      // every place in the reject order ends.
      fv_end[t] = !freq_fab_on || (lfc_fab_done_valid && (lfc_fab_done_trk == t[TRK_W-1:0])) ||
          (lfc_fab_valid && lfc_fab_first && (lfc_fab_trk == t[TRK_W-1:0])) || io_end[t];
    end
  end

  // BROADCAST SEND STAGE
  // One broadcast at a time is offered to every target link, and each link takes it on its own.
  reg [NTRK-1:0] want_bcast;
  wire [NTRK-1:0] bcast_grant;
  reg [TRK_W-1:0] bcast_pick;
  reg [LW-1:0] bc_pend_q;
  reg [BL2_BEAT_W-1:0] bc_data_q;
  wire bc_free = (bc_pend_q & ~mux_frq_r1_ready) == {LW{1'b0}};
  wire co_start;
  reg [LW-1:0] co_r1_show;
  reg [LW-1:0] cr_out_valid_q;
  // A broadcast waits while a cast-out flit is offered, because an offer is held until taken.
  wire bc_fire = bc_free && (want_bcast != {NTRK{1'b0}}) && (credit_ok == {LW{1'b1}}) &&
      freq_fab_on && !co_start && (co_r1_show == {LW{1'b0}});

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) want_bcast[t] = (state_q[t] == Q_BCAST) && fv_may_send[t];
    bcast_pick = {TRK_W{1'b0}};
    for (t = 0; t < NTRK; t = t + 1) begin
      if (bcast_grant[t]) bcast_pick = bcast_pick | t[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(NTRK)
  ) u_bcast_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_bcast),
      .adv(bc_fire),
      .grant(bcast_grant)
  );

  reg [BL2_BEAT_W-1:0] bc_payload;

  always @* begin
    bc_payload = {BL2_BEAT_W{1'b0}};
    bc_payload[B1_RTAG_LSB+:FB_RTAG_W] = {die_id, SLICE_NUM, tag_of_index(bcast_pick)};
    bc_payload[B1_SEQ_LSB+:FB_SEQ_W] = seq_q[bcast_pick] + 1'b1;
    bc_payload[B1_CMD_LSB+:3] = cmd_q[bcast_pick];
    bc_payload[B1_FLAG_LSB+RF_FV] = fv_token_valid && (fv_token_trk == bcast_pick);
    bc_payload[B1_LINE_LSB+:BL2_LINE_W] = line_q[bcast_pick];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_pend_q <= {LW{1'b0}};
      bc_data_q <= {BL2_BEAT_W{1'b0}};
    end else if (bc_fire) begin
      bc_pend_q <= live;
      bc_data_q <= bc_payload;
    end else begin
      bc_pend_q <= bc_pend_q & ~(mux_frq_r1_ready & ~co_r1_show) & live;
    end
  end

  // REMOTE CAST-OUT
  // A changed victim homed on another die is sent to the home alone, one cast-out at a time:
  // R1_CO, then its data tag (code 1) and the line. The entry waits for the home's answer and
  // the cast-out tracker keeps rejecting snoops of the line until then.
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_SEND = 2'd1;  // waiting for the send engine and a credit at the home
  localparam [1:0] C_WAIT = 2'd2;  // sent, answer outstanding
  localparam [1:0] C_BACKOFF = 2'd3;  // home rejected, retry after LIMITS.BACKOFF

  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_READ = 3'd1;  // both beats read from the cast-out buffer
  localparam [2:0] E_CMD = 3'd2;
  localparam [2:0] E_TAG = 3'd3;
  localparam [2:0] E_DAT0 = 3'd4;
  localparam [2:0] E_DAT1 = 3'd5;

  reg [1:0] co_st_q[0:CO_TRK-1];
  reg [BL2_LINE_W-1:0] co_line_q[0:CO_TRK-1];
  reg [FB_SEQ_W-1:0] co_seq_q[0:CO_TRK-1];
  reg [1:0] co_link_q[0:CO_TRK-1];
  reg [LIM_W-1:0] co_backoff_q[0:CO_TRK-1];
  reg [CO_TRK-1:0] co_done_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  reg [CO_TRK-1:0] co_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (t = 0; t < CO_TRK; t = t + 1) co_busy[t] = (co_st_q[t] != C_IDLE) || co_done_q[t];
  end

  reg [2:0] eng_q;
  reg [CO_W-1:0] eng_trk_q;
  reg [1:0] eng_link_q;
  reg eng_rd_beat_q;
  reg eng_rd_done_q;
  reg eng_rd_pend_q;
  reg eng_rd_pend_beat_q;
  reg [BL2_BEAT_W-1:0] eng_beat0_q;
  reg [BL2_BEAT_W-1:0] eng_beat1_q;
  reg eng_poison_q;

  // Entry choice, lowest first, among those whose home link is up and has a credit
  reg [CO_W-1:0] co_pick;
  reg co_pick_any;

  always @* begin
    co_pick = {CO_W{1'b0}};
    co_pick_any = 1'b0;
    for (t = CO_TRK - 1; t >= 0; t = t - 1) begin
      if ((co_st_q[t] == C_SEND) && (co_link_q[t] < LW[1:0]) && live[co_link_q[t]] &&
          credit_ok[co_link_q[t]]) begin
        co_pick = t[CO_W-1:0];
        co_pick_any = 1'b1;
      end
    end
  end

  assign co_start = (eng_q == E_IDLE) && co_pick_any;

  wire [1:0] fco_home = home_of(home_fco_line, ras_home_shift, ras_home_map);
  wire [1:0] fco_link = fco_home - die_id - 2'd1;
  wire eng_link_live = live[eng_link_q];

  assign freq_fco_ready = 1'b1;
  assign freq_fco_rd_valid = (eng_q == E_READ) && !eng_rd_done_q;
  assign freq_fco_rd_trk = eng_trk_q;
  assign freq_fco_rd_beat = eng_rd_beat_q;

  // Region 1 and region 2 flits of the engine
  reg [LW-1:0] co_r2_show;
  reg [BL2_BEAT_W-1:0] co_r1_data;
  reg [2:0] co_r1_type;
  reg [R2_PAY_W-1:0] co_tag_payload;

  always @* begin
    co_r1_data = {BL2_BEAT_W{1'b0}};
    co_r1_type = R1_CO;
    case (eng_q)
      E_DAT0: begin
        co_r1_type = R1_DATA;
        co_r1_data = eng_beat0_q;
      end
      E_DAT1: begin
        co_r1_type = R1_DATA;
        co_r1_data = eng_beat1_q;
      end
      default: begin
        co_r1_data[B1_RTAG_LSB+:FB_RTAG_W] = {die_id, SLICE_NUM, {(TRK_W - CO_W) {1'b0}}, eng_trk_q};
        co_r1_data[B1_SEQ_LSB+:FB_SEQ_W] = co_seq_q[eng_trk_q];
        co_r1_data[B1_CMD_LSB+:3] = FC_CASTOUT;
        co_r1_data[B1_LINE_LSB+:BL2_LINE_W] = co_line_q[eng_trk_q];
      end
    endcase

    co_tag_payload = {R2_PAY_W{1'b0}};
    co_tag_payload[B2_RTAG_LSB+:FB_RTAG_W] = {die_id, SLICE_NUM, {(TRK_W - CO_W) {1'b0}}, eng_trk_q};
    co_tag_payload[B2_SEQ_LSB+:FB_SEQ_W] = co_seq_q[eng_trk_q];
    co_tag_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = co_line_q[eng_trk_q][FB_LOW_ADR_W-1:0];
    co_tag_payload[B2_SRC_LSB+:2] = die_id;
    co_tag_payload[B2_CODE_LSB+:4] = 4'd1;
    co_tag_payload[B2_POISON] = eng_poison_q;

    // Beat 1 goes out in the cycle after beat 0, ahead of any broadcast.
    for (l = 0; l < LW; l = l + 1) begin
      co_r1_show[l] = (eng_link_q == l[1:0]) &&
          ((eng_q == E_DAT1) || (((eng_q == E_CMD) || (eng_q == E_DAT0)) && !bc_pend_q[l]));
      co_r2_show[l] = (eng_link_q == l[1:0]) && (eng_q == E_TAG) && !cr_out_valid_q[l];
    end
  end

  wire eng_r1_sent = co_r1_show[eng_link_q] && mux_frq_r1_ready[eng_link_q];
  wire eng_r2_sent = co_r2_show[eng_link_q] && mux_frq_r2_ready[eng_link_q];

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r1_tx
      assign frq_r1_valid[gl] = co_r1_show[gl] || bc_pend_q[gl];
      assign frq_r1_type[gl*3+:3] = co_r1_show[gl] ? co_r1_type : R1_BCAST;
      assign frq_r1_data[gl*BL2_BEAT_W+:BL2_BEAT_W] = co_r1_show[gl] ? co_r1_data : bc_data_q;
    end
  endgenerate

  // RECEIVE FIELDS PER LINK
  // Region 2 is always taken. A message for a tracker that is not waiting for it is discarded.
  reg [LW-1:0] rx_pr;
  reg [LW-1:0] rx_fr;
  reg [LW-1:0] rx_tag;
  reg [LW-1:0] rx_match;  // tag, sequence and line bits name an outstanding request
  reg [LW-1:0] rx_stray;
  reg [LW-1:0] rx_late;  // partial response with FINAL after its set was combined
  reg [LW-1:0] rx_tag_stray;
  reg [LW-1:0] rx_co;  // home's answer to one of this slice's cast-outs
  reg [CO_W-1:0] rx_co_trk[0:LW-1];
  reg [TRK_W-1:0] rx_trk[0:LW-1];
  reg [3:0] rx_code[0:LW-1];
  reg [RF_W:0] rx_flags[0:LW-1];
  reg [FB_SEQ_W-1:0] rx_seq_of[0:LW-1];
  reg rx_poison[0:LW-1];
  reg [TRK_W-1:0] rx_field;
  reg [BL2_DIE_W-1:0] rx_die;
  reg [1:0] rx_slice;
  reg [FB_SEQ_W-1:0] rx_seq;
  reg [FB_LOW_ADR_W-1:0] rx_adr;
  reg [2:0] rx_type;
  reg [TRK_W:0] rx_index;
  integer entry;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      rx_type = mux_r2_dlv_type[l*3+:3];
      rx_field = mux_r2_dlv_data[l*R2_PAY_W+B2_RTAG_LSB+:TRK_W];
      rx_slice = mux_r2_dlv_data[l*R2_PAY_W+B2_RTAG_LSB+TRK_W+:2];
      rx_die = mux_r2_dlv_data[l*R2_PAY_W+B2_RTAG_LSB+TRK_W+2+:2];
      rx_seq = mux_r2_dlv_data[l*R2_PAY_W+B2_SEQ_LSB+:FB_SEQ_W];
      rx_adr = mux_r2_dlv_data[l*R2_PAY_W+B2_ADR_LSB+:FB_LOW_ADR_W];
      rx_code[l] = mux_r2_dlv_data[l*R2_PAY_W+B2_CODE_LSB+:4];
      rx_flags[l] = mux_r2_dlv_data[l*R2_PAY_W+B2_FLAG_LSB+:RF_W+1];
      rx_poison[l] = mux_r2_dlv_data[l*R2_PAY_W+B2_POISON];
      rx_seq_of[l] = rx_seq;
      rx_index = {1'b1, {TRK_W{1'b0}}};
      for (entry = 0; entry < NTRK; entry = entry + 1) begin
        if (rx_field == tag_of_index(entry[TRK_W-1:0])) rx_index = {1'b0, entry[TRK_W-1:0]};
      end
      rx_trk[l] = rx_index[TRK_W-1:0];
      rx_match[l] = !rx_index[TRK_W] && (rx_die == die_id) && (rx_slice == SLICE_NUM) &&
          (state_q[rx_trk[l]] != Q_IDLE) && (state_q[rx_trk[l]] != Q_BCAST) &&
          (seq_q[rx_trk[l]] == rx_seq) && (line_q[rx_trk[l]][FB_LOW_ADR_W-1:0] == rx_adr) &&
          target_q[rx_trk[l]][l];
      rx_pr[l] = mux_frq_r2_dlv_valid[l] && (rx_type == R2_PRESP) && rx_match[l] &&
          (state_q[rx_trk[l]] == Q_PRESP);
      rx_fr[l] = mux_frq_r2_dlv_valid[l] && (rx_type == R2_FRESP) && rx_match[l] &&
          fr_wait_q[rx_trk[l]][l] && (rx_code[l] == {2'b00, FR_DONE});
      rx_co_trk[l] = rx_field[CO_W-1:0];
      rx_co[l] = mux_frq_r2_dlv_valid[l] && (rx_type == R2_FRESP) && (rx_code[l] != {2'b00, FR_DONE}) &&
          (rx_code[l][3:2] == 2'b00) && (rx_field < CO_TRK[TRK_W-1:0]) && (rx_die == die_id) &&
          (rx_slice == SLICE_NUM) && (co_st_q[rx_co_trk[l]] == C_WAIT) &&
          (co_link_q[rx_co_trk[l]] == l[1:0]) && (co_seq_q[rx_co_trk[l]] == rx_seq) &&
          (co_line_q[rx_co_trk[l]][FB_LOW_ADR_W-1:0] == rx_adr);
      rx_tag[l] = mux_frq_r2_dlv_valid[l] && (rx_type == R2_DTAG);
      rx_tag_stray[l] = rx_tag[l] && !rx_match[l];
      rx_stray[l] = mux_frq_r2_dlv_valid[l] && !rx_pr[l] && !rx_fr[l] && !rx_tag[l] && !rx_co[l] &&
          (rx_type != R2_QUERY);
      // A late partial response is still logged, but one with FINAL set stands for the final
      // response that the set's combined response was waiting for, and returns the credit.
      rx_late[l] = mux_frq_r2_dlv_valid[l] && (rx_type == R2_PRESP) && rx_match[l] &&
          (state_q[rx_trk[l]] != Q_PRESP) && fr_wait_q[rx_trk[l]][l] && rx_flags[l][3];
    end
  end

  assign frq_r2_dlv_ready = {LW{1'b1}};

  // QUERIES
  // A snooper that lost its combined response asks again. The response is resent while the set
  // has combined and still waits for that die's final response.
  reg [LW-1:0] qry_valid;
  reg [LW-1:0] qry_owed;
  reg [LW-1:0] qry_open;
  reg [LW*FB_SEQ_W-1:0] qry_seq;
  wire [LW-1:0] qry_answer;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      qry_valid[l] = mux_frq_r2_dlv_valid[l] && (mux_r2_dlv_type[l*3+:3] == R2_QUERY);
      qry_owed[l] = ((state_q[rx_trk[l]] == Q_OWNED) || (state_q[rx_trk[l]] == Q_REJECT)) &&
          fr_wait_q[rx_trk[l]][l];
      qry_open[l] = (state_q[rx_trk[l]] == Q_PRESP);
      qry_seq[l*FB_SEQ_W+:FB_SEQ_W] = rx_seq_of[l];
    end
  end

  bl2_freq_query #(
      .LINKS(LINKS),
      .SEQ_W(FB_SEQ_W)
  ) u_query (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .qry_valid(qry_valid),
      .qry_match(rx_match),
      .qry_owed(qry_owed),
      .qry_open(qry_open),
      .qry_seq(qry_seq),
      .qry_answer(qry_answer),
      .evt_valid(freq_qry_evt_valid),
      .evt_syndrome(freq_qry_evt_syndrome),
      .evt_take(fsnp_qry_evt_take)
  );

  // DATA TAGS AND DATA
  // Every code-0 data tag delivered on a link is queued, matched or not, so that the k-th data
  // message still pairs with the k-th tag. A data tag that matches is taken by its tracker only
  // while the combined response named a data source that sends one.
  wire [LW-1:0] dq_empty;
  localparam integer DQ_W = TRK_W + 2 + FB_SEQ_W;
  wire [LW*DQ_W-1:0] dq_head;
  reg [LW-1:0] dat_take;
  reg [LW-1:0] dat_sel;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_dtag
      /* verilator lint_off UNUSEDSIGNAL */
      wire dq_full;
      wire [$clog2(DQ_DEPTH+1)-1:0] dq_count;
      /* verilator lint_on UNUSEDSIGNAL */
      // An IM die sends its data ahead of the combined response, after its partial response on
      // the same link.
      wire [2:0] pr_here = pr_code_q[rx_trk[gl]][gl*3+:3];
      wire early_ok = (state_q[rx_trk[gl]] == Q_PRESP) && pr_valid_q[rx_trk[gl]][gl] &&
          ((pr_here == PR_IM_HIT_XI) || (pr_here == PR_IM_HIT));
      wire tag_ok = rx_match[gl] && (data_wait_q[rx_trk[gl]] || early_ok);

      bl2_fifo #(
          .DEPTH(DQ_DEPTH),
          .WIDTH(DQ_W)
      ) u_dq (
          .clk(clk),
          .rst_n(rst_n),
          .push(rx_tag[gl]),
          .wdata({rx_seq_of[gl], tag_ok, rx_poison[gl], rx_trk[gl]}),
          .pop(((dat_take[gl] && mux_r1_dlv_beat[gl]) || !lnk_up[gl]) && !dq_empty[gl]),
          .rdata(dq_head[gl*DQ_W+:DQ_W]),
          .full(dq_full),
          .empty(dq_empty[gl]),
          .count(dq_count)
      );
    end
  endgenerate

  // One link writes the LFC buffer per cycle, and the other links hold their beat. A beat whose
  // tag did not match is dropped without waiting for the buffer, and so is one whose request has
  // moved on since its tag (a reject, or the tracker's next attempt), because region 1 may bring
  // the data after the final responses on region 2.
  reg dat_busy;
  reg [LW-1:0] dat_live;
  reg [LW-1:0] dat_stray;  // data message with no data tag before it
  reg [TRK_W-1:0] dq_trk;

  always @* begin
    dat_sel = {LW{1'b0}};
    dat_take = {LW{1'b0}};
    dat_stray = {LW{1'b0}};
    dat_busy = 1'b0;
    for (l = 0; l < LW; l = l + 1) begin
      dq_trk = dq_head[l*DQ_W+:TRK_W];
      dat_live[l] = dq_head[l*DQ_W+TRK_W+1] &&
          (seq_q[dq_trk] == dq_head[l*DQ_W+TRK_W+2+:FB_SEQ_W]) && !poison_fill_q[dq_trk] &&
          ((state_q[dq_trk] == Q_PRESP) || ((state_q[dq_trk] == Q_OWNED) && data_wait_q[dq_trk]));
      if (mux_frq_r1_dlv_valid[l] && dq_empty[l]) begin
        dat_take[l] = 1'b1;
        dat_stray[l] = 1'b1;
      end
      if (mux_frq_r1_dlv_valid[l] && !dq_empty[l]) begin
        if (!dat_live[l]) begin
          dat_take[l] = 1'b1;
        end else if (!dat_busy && freq_dat_ready) begin
          dat_busy = 1'b1;
          dat_sel[l] = 1'b1;
          dat_take[l] = 1'b1;
        end
      end
    end
  end

  assign frq_r1_dlv_ready = dat_take;

  reg [TRK_W-1:0] dat_trk;
  reg dat_beat;
  reg [BL2_BEAT_W-1:0] dat_data;
  reg dat_poison;

  // UNREACHABLE HOME AND POISONED FILLS
  // A combine that names the memory of a die with no live link gets a poisoned line instead, made
  // here two beats at a time in cycles the links leave the buffer port free. So does an IM source
  // whose data timed out. Beat 1 goes to the tracker that took beat 0.
  reg [NTRK-1:0] want_poison;
  reg [TRK_W-1:0] pz_first;
  reg pz_first_any;
  reg pz_beat_q;
  reg [TRK_W-1:0] pz_trk_q;
  reg [1:0] pz_link;

  always @* begin
    pz_first = {TRK_W{1'b0}};
    pz_first_any = 1'b0;
    for (t = NTRK - 1; t >= 0; t = t - 1) begin
      pz_link = cr_ddie_q[t] - die_id - 2'd1;
      want_poison[t] = (state_q[t] == Q_OWNED) && data_wait_q[t] && (poison_fill_q[t] ||
          ((cr_dsrc_q[t] == DSRC_MEMORY) && ((pz_link >= LW[1:0]) || !live[pz_link])));
      if (want_poison[t]) begin
        pz_first = t[TRK_W-1:0];
        pz_first_any = 1'b1;
      end
    end
  end

  wire [TRK_W-1:0] pz_pick = pz_beat_q ? pz_trk_q : pz_first;
  wire pz_any = pz_beat_q ? want_poison[pz_trk_q] : pz_first_any;
  wire pz_fire = pz_any && !dat_busy && freq_dat_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pz_beat_q <= 1'b0;
      pz_trk_q <= {TRK_W{1'b0}};
    end else if (pz_fire) begin
      pz_beat_q <= !pz_beat_q;
      pz_trk_q <= pz_pick;
    end else if (pz_beat_q && !want_poison[pz_trk_q]) begin
      pz_beat_q <= 1'b0;
    end
  end

  always @* begin
    dat_trk = {TRK_W{1'b0}};
    dat_beat = 1'b0;
    dat_data = {BL2_BEAT_W{1'b0}};
    dat_poison = 1'b0;
    for (l = 0; l < LW; l = l + 1) begin
      if (dat_sel[l]) begin
        dat_trk = dq_head[l*DQ_W+:TRK_W];
        dat_beat = mux_r1_dlv_beat[l];
        dat_data = mux_r1_dlv_data[l*BL2_BEAT_W+:BL2_BEAT_W];
        dat_poison = dq_head[l*DQ_W+TRK_W];
      end
    end
    if (pz_fire) begin
      dat_trk = pz_pick;
      dat_beat = pz_beat_q;
      dat_poison = 1'b1;
    end
  end

  wire dat_io = (dat_trk >= LFC_TRK[TRK_W-1:0]);
  assign freq_dat_valid = (dat_busy || pz_fire) && !dat_io;
  assign freq_io_dat_valid = (dat_busy || pz_fire) && dat_io;
  assign freq_io_dat_trk = dat_trk[IO_W-1:0] - LFC_TRK[IO_W-1:0];
  assign freq_dat_trk = tag_of_index(dat_trk);
  assign freq_dat_beat = dat_beat;
  assign freq_dat_data = dat_data;
  // Memory data that arrives while the die is partitioned is poisoned and not logged, because
  // the fatal link-down event already stands for it.
  wire part_poison = ras_partition && dat_busy && (state_q[dat_trk] == Q_OWNED) &&
      (cr_dsrc_q[dat_trk] == DSRC_MEMORY);

  assign freq_dat_poison = dat_poison || part_poison;

  // COMBINE
  // A tracker whose every target has answered, whose missing target has gone down, or whose
  // TO_PRESP has expired, combines. One tracker combines per cycle.
  reg [NTRK-1:0] want_combine;
  wire [NTRK-1:0] combine_grant;
  reg [TRK_W-1:0] cb;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] log_held;  // the limit, poison and stray kinds cannot wait, so they are never checked
  /* verilator lint_on UNUSEDSIGNAL */
  wire cb_fire = (want_combine != {NTRK{1'b0}}) && !log_held[2];

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      want_combine[t] = (state_q[t] == Q_PRESP) &&
          (((target_q[t] & ~pr_valid_q[t] & live) == {LW{1'b0}}) || presp_out_q[t]);
    end
    cb = {TRK_W{1'b0}};
    for (t = 0; t < NTRK; t = t + 1) begin
      if (combine_grant[t]) cb = cb | t[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(NTRK)
  ) u_combine_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_combine),
      .adv(cb_fire),
      .grant(combine_grant)
  );

  // A lost mark from the snooper's pass of the cycle before takes effect in a combine of this
  // cycle, because lost_q is written only at its end.
  reg [NTRK-1:0] lost_now;

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) lost_now[t] = fsnp_lost_valid && (fsnp_lost_trk == t[TRK_W-1:0]);
  end

  reg [3:0] cb_code;
  reg [1:0] cb_dsrc;
  reg [1:0] cb_ddie;
  reg [RF_W-1:0] cb_flags;
  reg cb_reject;
  reg cb_bad;  // inconsistent set
  reg [2:0] cb_best;
  reg [1:0] cb_im_count;
  reg cb_im_rej;
  reg cb_mm_rej;
  reg cb_gone;  // a target went down before answering
  reg [LW-1:0] cb_ro_xi;
  reg [2:0] pr;
  reg [1:0] cb_home;
  reg [1:0] cb_link;  // first missing target, or else the first that answered
  reg [1:0] cb_bad_link;  // the die an inconsistent set names
  reg cb_bad_local;  // Local IM Hit from another die
  reg cb_bad_mm;  // MM Reject from a die that is not the home
  reg [1:0] cb_local_link;
  reg [1:0] cb_mm_link;
  reg [1:0] cb_im_link;

  always @* begin
    cb_home = home_of(line_q[cb], ras_home_shift, ras_home_map);
    cb_best = local_im_q[cb] ? PR_LOCAL_IM : PR_MISS;
    cb_im_count = 2'd0;
    cb_im_rej = 1'b0;
    cb_mm_rej = 1'b0;
    cb_bad = abort_q[cb];
    cb_gone = 1'b0;
    cb_link = 2'd0;
    cb_ro_xi = {LW{1'b0}};
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (target_q[cb][l] && pr_valid_q[cb][l]) cb_link = l[1:0];
    end
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (target_q[cb][l] && !pr_valid_q[cb][l]) cb_link = l[1:0];
    end
    cb_ddie = cb_home;
    cb_flags = {RF_W{1'b0}};
    cb_bad_local = 1'b0;
    cb_bad_mm = 1'b0;
    cb_local_link = 2'd0;
    cb_mm_link = 2'd0;
    cb_im_link = 2'd0;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      pr = pr_code_q[cb][l*3+:3];
      if (target_q[cb][l] && pr_valid_q[cb][l]) begin
        if (pr == PR_LOCAL_IM) begin
          cb_bad_local = 1'b1;
          cb_local_link = l[1:0];
        end
        if ((pr == PR_MM_REJ) && (die_of_link(l[1:0], die_id) != cb_home)) begin
          cb_bad_mm = 1'b1;
          cb_mm_link = l[1:0];
        end
        if ((pr == PR_IM_HIT_XI) || (pr == PR_IM_HIT)) cb_im_link = l[1:0];
      end
    end
    for (l = 0; l < LW; l = l + 1) begin
      pr = pr_code_q[cb][l*3+:3];
      if (target_q[cb][l] && !pr_valid_q[cb][l]) cb_gone = 1'b1;
      if (target_q[cb][l] && pr_valid_q[cb][l]) begin
        if ((pr == PR_IM_HIT_XI) || (pr == PR_IM_HIT)) begin
          cb_im_count = cb_im_count + 2'd1;
          cb_ddie = die_of_link(l[1:0], die_id);
          cb_flags = pr_flag_q[cb][l*RF_W+:RF_W];
        end
        if (pr == PR_IM_REJ) cb_im_rej = 1'b1;
        if (pr == PR_MM_REJ) begin
          cb_mm_rej = 1'b1;
          if (die_of_link(l[1:0], die_id) != cb_home) cb_bad = 1'b1;
        end
        if (pr == PR_LOCAL_IM) cb_bad = 1'b1;
        if (pr == PR_RO_HIT_XI) cb_ro_xi[l] = 1'b1;
        if (pr < cb_best) cb_best = pr;
      end
    end
    if (cb_im_count > 2'd1) cb_bad = 1'b1;
    if ((cb_im_count != 2'd0) && local_im_q[cb]) cb_bad = 1'b1;

    // The die whose answer made the set inconsistent, in the specification's order
    if (abort_q[cb]) cb_bad_link = dup_link_q[cb];
    else if (cb_bad_local) cb_bad_link = cb_local_link;
    else if (cb_bad_mm) cb_bad_link = cb_mm_link;
    else if (cb_im_count > 2'd1) cb_bad_link = im_link_q[cb];
    else cb_bad_link = cb_im_link;

    cb_flags[RF_FV] = fv_q[cb];
    if (cb_bad || cb_gone || presp_out_q[cb]) cb_code = CR_ABORT;
    else if (cb_im_rej || lost_q[cb] || lost_now[cb]) cb_code = CR_IM_REJ;
    else if (cb_mm_rej) cb_code = CR_MM_REJ;
    else cb_code = {1'b0, cb_best};
    cb_reject = (cb_code == CR_ABORT) || (cb_code == CR_IM_REJ) || (cb_code == CR_MM_REJ);

    // The requester's own Local IM Hit makes it the source even below an RO Hit.
    if (cb_reject) cb_dsrc = DSRC_NONE;
    else if ((cb_code == CR_IM_HIT_XI) || (cb_code == CR_IM_HIT)) cb_dsrc = DSRC_IM_DIE;
    else if (local_im_q[cb]) cb_dsrc = DSRC_REQUESTER;
    else cb_dsrc = DSRC_MEMORY;
    if (cb_dsrc == DSRC_REQUESTER) cb_ddie = die_id;
  end

  // Fill kind of the requester's directory entry after a non-reject combine.
  reg [2:0] cb_fill;

  always @* begin
    case (cb_code)
      CR_IM_HIT_XI, CR_IM_HIT: cb_fill = cb_flags[RF_CH] ? FK_MASTER_CH : FK_MASTER;
      CR_RO_HIT_XI, CR_RO_HIT: cb_fill = FK_SHARED;
      default: cb_fill = FK_ALONE;
    endcase
    if ((cmd_q[cb] == FC_READ_CEX) && cb_flags[RF_LC] && (cb_dsrc == DSRC_IM_DIE)) cb_fill = FK_CEX_LC;
    // An upgrade keeps its own data, since every read-only copy holds the same bytes, and takes
    // only CH from the old master.
    if (upgrade_q[cb]) cb_fill = cb_flags[RF_CH] ? FK_UPGRADE_CH : FK_UPGRADE;
  end

  // Lowest link that answered a reject, named by the reject limit event
  reg [1:0] cb_rej_link;

  always @* begin
    cb_rej_link = 2'd3;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (target_q[cb][l] && pr_valid_q[cb][l] &&
          ((pr_code_q[cb][l*3+:3] == PR_IM_REJ) || (pr_code_q[cb][l*3+:3] == PR_MM_REJ))) begin
        cb_rej_link = l[1:0];
      end
    end
  end

  assign fv_rej_valid = cb_fire && cb_reject && (cmd_q[cb] != FC_PREFETCH) &&
      (rej_count_q[cb] < ras_reject_limit);
  assign fv_rej_trk = cb;

  // GO AND REJECT TO THE LFC
  // The LFC hears at most one of each per cycle. An exclusive grant waits for the final
  // responses of the dies that answered RO Hit and XI Sent.
  reg [NTRK-1:0] want_go;
  reg [NTRK-1:0] want_rej;
  reg [TRK_W-1:0] go_pick;
  reg [TRK_W-1:0] rej_pick;
  reg go_any;
  reg rej_any;
  wire go_io = (go_pick >= LFC_TRK[TRK_W-1:0]);
  wire rej_io = (rej_pick >= LFC_TRK[TRK_W-1:0]);

  always @* begin
    go_pick = {TRK_W{1'b0}};
    rej_pick = {TRK_W{1'b0}};
    go_any = 1'b0;
    rej_any = 1'b0;
    for (t = NTRK - 1; t >= 0; t = t - 1) begin
      // An upgrade is told go only once the data of its combine is in or has timed out. An IM
      // die's data shows that its XIs are done, and memory data must leave the home before a
      // core here can store to the line.
      want_go[t] = (state_q[t] == Q_OWNED) && go_wait_q[t] && !(upgrade_q[t] && data_wait_q[t]) &&
          (!is_exclusive(cmd_q[t]) || ((fr_wait_q[t] & ro_xi_q[t]) == {LW{1'b0}}));
      want_rej[t] = ((state_q[t] == Q_BACKOFF) && (backoff_q[t] == {LIM_W{1'b0}}) && fv_may_send[t]) ||
          ((state_q[t] == Q_REJECT) && (rej_kind_q[t] != FJ_RETRY) && go_wait_q[t]);
      if (want_go[t]) begin
        go_pick = t[TRK_W-1:0];
        go_any = 1'b1;
      end
      if (want_rej[t]) begin
        rej_pick = t[TRK_W-1:0];
        rej_any = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_go_valid <= 1'b0;
      freq_go_trk <= {TRK_W{1'b0}};
      freq_go_fill <= FK_ALONE;
      freq_go_data <= 1'b0;
      freq_rej_valid <= 1'b0;
      freq_rej_trk <= {TRK_W{1'b0}};
      freq_rej_kind <= FJ_RETRY;
    end else begin
      freq_go_valid <= go_any && !go_io;
      freq_go_trk <= go_pick;
      freq_go_fill <= fill_q[go_pick];
      freq_go_data <= fab_data_q[go_pick];
      freq_rej_valid <= rej_any && !rej_io;
      freq_rej_trk <= rej_pick;
      freq_rej_kind <= rej_kind_q[rej_pick];
    end
  end

  // Go and reject of an I/O tracker take the same one-per-cycle slot, so the reject limit is
  // still logged once where its answer is sent.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_io_go_valid <= 1'b0;
      freq_io_go_trk <= {IO_W{1'b0}};
      freq_io_go_data <= 1'b0;
      freq_io_rej_valid <= 1'b0;
      freq_io_rej_trk <= {IO_W{1'b0}};
      freq_io_rej_kind <= FJ_RETRY;
    end else begin
      freq_io_go_valid <= go_any && go_io;
      freq_io_go_trk <= go_pick[IO_W-1:0] - LFC_TRK[IO_W-1:0];
      freq_io_go_data <= fab_data_q[go_pick];
      freq_io_rej_valid <= rej_any && rej_io;
      freq_io_rej_trk <= rej_pick[IO_W-1:0] - LFC_TRK[IO_W-1:0];
      freq_io_rej_kind <= rej_kind_q[rej_pick];
    end
  end

  // COMBINED RESPONSE SEND
  // Each link sends the combined responses owed to its die, lowest tracker first.
  reg [R2_PAY_W-1:0] cr_out_q[0:LW-1];
  reg [TRK_W-1:0] cr_pick[0:LW-1];
  reg [LW-1:0] cr_any;
  reg [LW-1:0] cr_load;
  reg [R2_PAY_W-1:0] cr_payload[0:LW-1];

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      cr_pick[l] = {TRK_W{1'b0}};
      cr_any[l] = 1'b0;
      for (t = NTRK - 1; t >= 0; t = t - 1) begin
        if (cr_send_q[t][l] || notice_q[t][l]) begin
          cr_pick[l] = t[TRK_W-1:0];
          cr_any[l] = 1'b1;
        end
      end
      // A data tag on offer keeps the link until taken, and goes next after the response in the
      // register.
      if (co_r2_show[l]) cr_load[l] = cr_any[l] && mux_frq_r2_ready[l];
      else cr_load[l] = cr_any[l] && (!cr_out_valid_q[l] ||
          (mux_frq_r2_ready[l] && !((eng_q == E_TAG) && (eng_link_q == l[1:0]))));
      cr_payload[l] = {R2_PAY_W{1'b0}};
      cr_payload[l][B2_RTAG_LSB+:FB_RTAG_W] = {die_id, SLICE_NUM, tag_of_index(cr_pick[l])};
      cr_payload[l][B2_SEQ_LSB+:FB_SEQ_W] = seq_q[cr_pick[l]];
      cr_payload[l][B2_ADR_LSB+:FB_LOW_ADR_W] = line_q[cr_pick[l]][FB_LOW_ADR_W-1:0];
      cr_payload[l][B2_SRC_LSB+:2] = die_id;
      cr_payload[l][B2_CODE_LSB+:4] = cr_code_q[cr_pick[l]];
      cr_payload[l][B2_FLAG_LSB+:RF_W] = cr_flag_q[cr_pick[l]];
      cr_payload[l][B2_FLAG_LSB+3] = !cr_send_q[cr_pick[l]][l];
      cr_payload[l][B2_DSRC_LSB+:2] = cr_dsrc_q[cr_pick[l]];
      cr_payload[l][B2_DDIE_LSB+:2] = cr_ddie_q[cr_pick[l]];
    end
  end

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r2_tx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cr_out_valid_q[gl] <= 1'b0;
          cr_out_q[gl] <= {R2_PAY_W{1'b0}};
        end else if (!live[gl]) begin
          cr_out_valid_q[gl] <= 1'b0;
        end else if (cr_load[gl]) begin
          cr_out_valid_q[gl] <= 1'b1;
          cr_out_q[gl] <= cr_payload[gl];
        end else if (mux_frq_r2_ready[gl] && !co_r2_show[gl]) begin
          cr_out_valid_q[gl] <= 1'b0;
        end
      end

      assign frq_r2_valid[gl] = cr_out_valid_q[gl] || co_r2_show[gl];
      assign frq_r2_type[gl*3+:3] = co_r2_show[gl] ? R2_DTAG : R2_CRESP;
      assign frq_r2_data[gl*R2_PAY_W+:R2_PAY_W] = co_r2_show[gl] ? co_tag_payload : cr_out_q[gl];
    end
  endgenerate

  // FINAL RESPONSE TIME-OUT
  // One prescaler ticks every quarter of TO_FRESP, so a wait expires after three to four
  // quarters. An expired wait resends the combined response to the dies still owing a final
  // response, at most twice, and then completes without them. Their credits stay owed.
  reg [BL2_TO_W-3:0] fr_tick_q;
  wire fr_tick = (fr_tick_q >= ras_to_fresp[BL2_TO_W-1:2]);
  reg [NTRK-1:0] fr_waiting;
  reg [TRK_W-1:0] to_pick;
  reg to_any;
  reg [1:0] to_link;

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
  wire to_give_up = to_fire &&
      ((fr_resend_q[to_pick] == 2'd2) || ((fr_wait_q[to_pick] & live) == {LW{1'b0}}));

  // PARTIAL-RESPONSE AND DATA TIME-OUTS
  // TO_PRESP makes the set combine as ABORT. A data wait that expires after a non-reject combine
  // is given up: an upgrade keeps its own copy, a memory source is reissued, and an IM source
  // gets a poisoned fill, because the old master has already given the line up.
  reg [NTRK-1:0] presp_waiting;
  reg [NTRK-1:0] data_waiting;
  wire presp_due;
  wire [TRK_W-1:0] presp_pick;
  wire data_due;
  wire [TRK_W-1:0] data_pick;

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      presp_waiting[t] = (state_q[t] == Q_PRESP) && !presp_out_q[t];
      data_waiting[t] = (state_q[t] == Q_OWNED) && data_wait_q[t] && !poison_fill_q[t];
    end
  end

  wire presp_take = presp_due && !log_held[5] && !(cb_fire && (cb == presp_pick));
  // A data time-out waits for a cycle in which its tracker neither takes a beat nor is told go.
  wire data_take = data_due && !log_held[6] && !((dat_busy || pz_fire) && (dat_trk == data_pick)) &&
      !(go_any && (go_pick == data_pick));
  reg [1:0] presp_link;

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
      if (bc_fire) begin
        state_q[bcast_pick] <= Q_PRESP;
        seq_q[bcast_pick] <= seq_q[bcast_pick] + 1'b1;
        target_q[bcast_pick] <= live;
        owed_q[bcast_pick] <= owed_q[bcast_pick] | live;
        pr_valid_q[bcast_pick] <= {LW{1'b0}};
        pr_final_q[bcast_pick] <= {LW{1'b0}};
        lost_q[bcast_pick] <= 1'b0;
        abort_q[bcast_pick] <= 1'b0;
        ro_xi_q[bcast_pick] <= {LW{1'b0}};
        data_got_q[bcast_pick] <= 1'b0;
        fr_resend_q[bcast_pick] <= 2'd0;
        presp_out_q[bcast_pick] <= 1'b0;
        poison_fill_q[bcast_pick] <= 1'b0;
        fv_q[bcast_pick] <= fv_token_valid && (fv_token_trk == bcast_pick);
        notice_q[bcast_pick] <= {LW{1'b0}};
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
        if (rx_pr[l]) begin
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
        if (cr_load[l]) begin
          cr_send_q[cr_pick[l]][l] <= 1'b0;
          notice_q[cr_pick[l]][l] <= 1'b0;
        end
        if (qry_answer[l]) cr_send_q[rx_trk[l]][l] <= 1'b1;
      end

      // combine
      if (cb_fire) begin
        cr_code_q[cb] <= cb_code;
        cr_dsrc_q[cb] <= cb_dsrc;
        cr_ddie_q[cb] <= cb_ddie;
        cr_flag_q[cb] <= cb_flags;
        fill_q[cb] <= cb_fill;
        // A target that never answered gets the ABORT too. Its final response, or the one a
        // snooper sends for a snoop it no longer tracks, brings back the credit.
        cr_send_q[cb] <= target_q[cb] & ~(pr_valid_q[cb] & pr_final_q[cb]) & live;
        fr_wait_q[cb] <= target_q[cb] & ~(pr_valid_q[cb] & pr_final_q[cb]) & live;
        ro_xi_q[cb] <= cb_ro_xi;
        go_wait_q[cb] <= 1'b1;
        // The dies that get no combined response of an FV request learn the result by NOTICE.
        if (fv_q[cb] && !cb_reject)
          notice_q[cb] <= live & ~(target_q[cb] & pr_valid_q[cb] & ~pr_final_q[cb]);
        if (cb_reject) begin
          state_q[cb] <= Q_REJECT;
          rej_count_q[cb] <= rej_count_q[cb] + 1'b1;
          rej_link_q[cb] <= cb_rej_link;
          if (cmd_q[cb] == FC_PREFETCH) rej_kind_q[cb] <= FJ_DROP;
          else if (rej_count_q[cb] >= ras_reject_limit) rej_kind_q[cb] <= FJ_ERROR;
          else rej_kind_q[cb] <= FJ_RETRY;
        end else begin
          state_q[cb] <= Q_OWNED;
          // An upgrade does not use the data, but still waits for it, so that no late beat
          // lands in the buffer of the tracker's next request.
          fab_data_q[cb] <= !upgrade_q[cb] &&
              ((cb_dsrc == DSRC_IM_DIE) || ((cb_dsrc == DSRC_MEMORY) && (cb_ddie != die_id)));
          data_wait_q[cb] <=
              ((cb_dsrc == DSRC_IM_DIE) && !data_got_q[cb] && !(dat_busy && dat_beat && (dat_trk == cb))) ||
              ((cb_dsrc == DSRC_MEMORY) && (cb_ddie != die_id));
          fill_wait_q[cb] <= 1'b1;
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
            (notice_q[t] == {LW{1'b0}}) && !(cb_fire && (cb == t[TRK_W-1:0])))
          state_q[t] <= Q_IDLE;
        if ((state_q[t] == Q_REJECT) && (fr_wait_q[t] == {LW{1'b0}}) &&
            (cr_send_q[t] == {LW{1'b0}}) && !(cb_fire && (cb == t[TRK_W-1:0]))) begin
          if (rej_kind_q[t] == FJ_RETRY) begin
            state_q[t] <= Q_BACKOFF;
            backoff_q[t] <= ras_backoff;
          end else if (!go_wait_q[t] && !(rej_any && (rej_pick == t[TRK_W-1:0]))) begin
            state_q[t] <= Q_IDLE;
          end
        end
        if ((state_q[t] == Q_BACKOFF) && (backoff_q[t] != {LIM_W{1'b0}}))
          backoff_q[t] <= backoff_q[t] - 1'b1;

        // A held attempt goes back to the LFC as an uncounted retry, released meanwhile.
        if ((state_q[t] == Q_BCAST) && !fv_may_send[t]) begin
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

  // CAST-OUT ANSWER TIME-OUT
  // A cast-out whose answer has not come within TO_FRESP of its send is sent again with the next
  // sequence number. The line stays protected meanwhile, and an answer to the earlier send is a
  // stray.
  reg [CO_TRK-1:0] co_waiting;
  reg [CO_TRK-1:0] co_answered;
  wire co_to_due;
  wire [CO_W-1:0] co_to_pick;

  always @* begin
    co_answered = {CO_TRK{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      if (rx_co[l]) co_answered[rx_co_trk[l]] = 1'b1;
    end
    for (t = 0; t < CO_TRK; t = t + 1)
      co_waiting[t] = (co_st_q[t] == C_WAIT) && !((eng_q != E_IDLE) && (eng_trk_q == t[CO_W-1:0]));
  end

  wire co_to_take = co_to_due && !log_held[9] && !co_answered[co_to_pick];

  bl2_freq_co_to #(
      .CO_TRK(CO_TRK),
      .CO_W  (CO_W)
  ) u_co_to (
      .clk(clk),
      .rst_n(rst_n),
      .ras_to_fresp(ras_to_fresp),
      .co_wait(co_waiting),
      .take(co_to_take),
      .due(co_to_due),
      .pick(co_to_pick)
  );

  // CAST-OUT ENTRIES AND ENGINE
  // A send cut short by its link going down, or an answer lost with it, is sent again after
  // link init, which also restores the credit.
  reg co_done_any;
  reg [CO_W-1:0] co_done_pick;

  always @* begin
    co_done_any = 1'b0;
    co_done_pick = {CO_W{1'b0}};
    for (t = CO_TRK - 1; t >= 0; t = t - 1) begin
      if (co_done_q[t]) begin
        co_done_any = 1'b1;
        co_done_pick = t[CO_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < CO_TRK; t = t + 1) begin
        co_st_q[t] <= C_IDLE;
        co_line_q[t] <= {BL2_LINE_W{1'b0}};
        co_seq_q[t] <= {FB_SEQ_W{1'b0}};
        co_link_q[t] <= 2'd0;
        co_backoff_q[t] <= {LIM_W{1'b0}};
      end
      co_done_q <= {CO_TRK{1'b0}};
      freq_fco_done_valid <= 1'b0;
      freq_fco_done_trk <= {CO_W{1'b0}};
      eng_q <= E_IDLE;
      eng_trk_q <= {CO_W{1'b0}};
      eng_link_q <= 2'd0;
      eng_rd_beat_q <= 1'b0;
      eng_rd_done_q <= 1'b0;
      eng_rd_pend_q <= 1'b0;
      eng_rd_pend_beat_q <= 1'b0;
      eng_beat0_q <= {BL2_BEAT_W{1'b0}};
      eng_beat1_q <= {BL2_BEAT_W{1'b0}};
      eng_poison_q <= 1'b0;
    end else begin
      // hand-off from the cast-out tracker
      if (home_fco_valid) begin
        co_st_q[home_fco_trk] <= C_SEND;
        co_line_q[home_fco_trk] <= home_fco_line;
        co_link_q[home_fco_trk] <= fco_link;
      end

      // backoff after a reject, and resend after link init
      for (t = 0; t < CO_TRK; t = t + 1) begin
        if (co_st_q[t] == C_BACKOFF) begin
          if (co_backoff_q[t] == {LIM_W{1'b0}}) co_st_q[t] <= C_SEND;
          else co_backoff_q[t] <= co_backoff_q[t] - 1'b1;
        end
        for (l = 0; l < LW; l = l + 1) begin
          if (lnk_up[l] && !up_q[l] && (co_st_q[t] == C_WAIT) && (co_link_q[t] == l[1:0]))
            co_st_q[t] <= C_SEND;
        end
      end

      if (co_to_take) co_st_q[co_to_pick] <= C_SEND;

      // answers from the home
      for (l = 0; l < LW; l = l + 1) begin
        if (rx_co[l]) begin
          if (rx_code[l][1:0] == FR_CO_REJECT) begin
            co_st_q[rx_co_trk[l]] <= C_BACKOFF;
            co_backoff_q[rx_co_trk[l]] <= ras_backoff;
          end else begin
            co_st_q[rx_co_trk[l]] <= C_IDLE;
            co_done_q[rx_co_trk[l]] <= 1'b1;
          end
        end
      end

      // tracker told, one per cycle
      freq_fco_done_valid <= co_done_any;
      freq_fco_done_trk <= co_done_pick;
      if (co_done_any) co_done_q[co_done_pick] <= 1'b0;

      // send engine
      if (eng_rd_pend_q) begin
        if (eng_rd_pend_beat_q) eng_beat1_q <= home_fco_rdata[BL2_BEAT_W-1:0];
        else eng_beat0_q <= home_fco_rdata[BL2_BEAT_W-1:0];
        eng_poison_q <= eng_poison_q || home_fco_rdata[BL2_BEAT_W];
      end
      eng_rd_pend_q <= freq_fco_rd_valid && home_fco_rd_ready;
      eng_rd_pend_beat_q <= eng_rd_beat_q;

      if (co_start) begin
        eng_q <= E_READ;
        eng_trk_q <= co_pick;
        eng_link_q <= co_link_q[co_pick];
        eng_rd_beat_q <= 1'b0;
        eng_rd_done_q <= 1'b0;
        eng_poison_q <= 1'b0;
        co_st_q[co_pick] <= C_WAIT;
        co_seq_q[co_pick] <= co_seq_q[co_pick] + 1'b1;
      end else if ((eng_q != E_IDLE) && !eng_link_live) begin
        eng_q <= E_IDLE;
        co_st_q[eng_trk_q] <= C_SEND;
      end else begin
        case (eng_q)
          E_READ: begin
            if (freq_fco_rd_valid && home_fco_rd_ready) begin
              if (eng_rd_beat_q) eng_rd_done_q <= 1'b1;
              eng_rd_beat_q <= 1'b1;
            end
            if (eng_rd_pend_q && eng_rd_pend_beat_q) eng_q <= E_CMD;
          end
          E_CMD: if (eng_r1_sent) eng_q <= E_TAG;
          E_TAG: if (eng_r2_sent) eng_q <= E_DAT0;
          E_DAT0: if (eng_r1_sent) eng_q <= E_DAT1;
          E_DAT1: if (eng_r1_sent) eng_q <= E_IDLE;
          default: eng_q <= E_IDLE;
        endcase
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
  wire crd_evt_valid;
  wire [1:0] crd_evt_link;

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

  // EVENTS
  // Each kind of event waits in its own register until the log takes it, lowest kind first.
  // Syndrome: [1:0] link, [3:2] remote die, [15:8] sequence number.
  localparam integer KINDS = 10;
  localparam integer EV_LIMIT = 0;
  localparam integer EV_POISON = 1;
  localparam integer EV_COMBINE = 2;  // inconsistent set, or a target gone down
  localparam integer EV_STRAY = 3;
  localparam integer EV_FRESP = 4;
  localparam integer EV_PRESP = 5;
  localparam integer EV_DATA = 6;
  localparam integer EV_FV = 7;
  localparam integer EV_CREDIT = 8;
  localparam integer EV_CO = 9;  // cast-out answer time-out

  reg [LW-1:0] stray_seen;
  reg [1:0] stray_link;
  reg [1:0] ev_link[0:KINDS-1];
  reg [FB_SEQ_W-1:0] ev_seq[0:KINDS-1];
  reg [KINDS-1:0] ev_set;
  reg [KINDS*8-1:0] ev_code;
  reg [KINDS*BL2_PA_W-1:0] ev_addr;
  reg [KINDS*16-1:0] ev_syndrome;
  reg [1:0] pz_home_link;

  always @* begin
    stray_seen = rx_stray | rx_tag_stray | dat_stray;
    stray_link = 2'd0;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (stray_seen[l]) stray_link = l[1:0];
    end
    pz_home_link = cr_ddie_q[dat_trk] - die_id - 2'd1;

    ev_set = {KINDS{1'b0}};
    ev_code = {KINDS * 8{1'b0}};
    ev_addr = {KINDS * BL2_PA_W{1'b0}};
    for (l = 0; l < KINDS; l = l + 1) begin
      ev_link[l] = 2'd0;
      ev_seq[l] = {FB_SEQ_W{1'b0}};
    end

    // The reject limit is logged where its ERROR is sent, whichever path reached it. It names
    // the lowest link that rejected, or link 3, and so this die, for any other reject.
    ev_set[EV_LIMIT] = rej_any && (rej_kind_q[rej_pick] == FJ_ERROR);
    ev_code[EV_LIMIT*8+:8] = FQ_EVT_REJECT_LIMIT;
    ev_addr[EV_LIMIT*BL2_PA_W+:BL2_PA_W] = {line_q[rej_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_LIMIT] = rej_link_q[rej_pick];
    ev_seq[EV_LIMIT] = seq_q[rej_pick];

    ev_set[EV_FV] = fv_exp_valid;
    ev_code[EV_FV*8+:8] = FQ_EVT_FV_TIMEOUT;
    ev_addr[EV_FV*BL2_PA_W+:BL2_PA_W] = {fv_exp_line, {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_FV] = fv_exp_link;

    // A poisoned fill made after a data time-out was logged by the time-out.
    ev_set[EV_POISON] = (dat_busy || pz_fire) && dat_poison && !dat_beat && !poison_fill_q[dat_trk];
    ev_code[EV_POISON*8+:8] = FQ_EVT_POISON;
    ev_addr[EV_POISON*BL2_PA_W+:BL2_PA_W] = {line_q[dat_trk], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_POISON] = pz_home_link;
    ev_seq[EV_POISON] = seq_q[dat_trk];
    for (l = 0; l < LW; l = l + 1) begin
      if (dat_sel[l]) ev_link[EV_POISON] = l[1:0];
    end

    ev_set[EV_COMBINE] = cb_fire && (cb_bad || (cb_gone && !presp_out_q[cb]));
    ev_code[EV_COMBINE*8+:8] = cb_bad ? FQ_EVT_INCONSISTENT : FQ_EVT_PRESP_TIMEOUT;
    ev_addr[EV_COMBINE*BL2_PA_W+:BL2_PA_W] = {line_q[cb], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_COMBINE] = cb_bad ? cb_bad_link : cb_link;
    ev_seq[EV_COMBINE] = seq_q[cb];

    ev_set[EV_STRAY] = (stray_seen != {LW{1'b0}});
    ev_code[EV_STRAY*8+:8] = FQ_EVT_STRAY;
    ev_link[EV_STRAY] = stray_link;
    ev_seq[EV_STRAY] = dat_stray[stray_link] ? {FB_SEQ_W{1'b0}} : rx_seq_of[stray_link];

    ev_set[EV_FRESP] = to_give_up;
    ev_code[EV_FRESP*8+:8] = FQ_EVT_FRESP_TIMEOUT;
    ev_addr[EV_FRESP*BL2_PA_W+:BL2_PA_W] = {line_q[to_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_FRESP] = to_link;
    ev_seq[EV_FRESP] = seq_q[to_pick];

    ev_set[EV_PRESP] = presp_take;
    ev_code[EV_PRESP*8+:8] = FQ_EVT_PRESP_TIMEOUT;
    ev_addr[EV_PRESP*BL2_PA_W+:BL2_PA_W] = {line_q[presp_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_PRESP] = presp_link;
    ev_seq[EV_PRESP] = seq_q[presp_pick];

    ev_set[EV_CREDIT] = crd_evt_valid;
    ev_code[EV_CREDIT*8+:8] = FQ_EVT_CREDITS_LOST;
    ev_link[EV_CREDIT] = crd_evt_link;

    ev_set[EV_CO] = co_to_take;
    ev_code[EV_CO*8+:8] = FQ_EVT_CO_TIMEOUT;
    ev_addr[EV_CO*BL2_PA_W+:BL2_PA_W] = {co_line_q[co_to_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_CO] = co_link_q[co_to_pick];
    ev_seq[EV_CO] = co_seq_q[co_to_pick];

    ev_set[EV_DATA] = data_take;
    ev_code[EV_DATA*8+:8] = FQ_EVT_DATA_TIMEOUT;
    ev_addr[EV_DATA*BL2_PA_W+:BL2_PA_W] = {line_q[data_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_DATA] = cr_ddie_q[data_pick] - die_id - 2'd1;
    ev_seq[EV_DATA] = seq_q[data_pick];

    for (l = 0; l < KINDS; l = l + 1) begin
      ev_syndrome[l*16+:16] = {ev_seq[l], 4'd0, die_of_link(ev_link[l], die_id), ev_link[l]};
    end
  end

  bl2_freq_tolog #(
      .KINDS(KINDS),
      .PA_W(BL2_PA_W)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .set_valid(ev_set),
      .set_code(ev_code),
      .set_addr(ev_addr),
      .set_syndrome(ev_syndrome),
      .held(log_held),
      .evt_valid(freq_evt_valid),
      .evt_code(freq_evt_code),
      .evt_addr(freq_evt_addr),
      .evt_syndrome(freq_evt_syndrome)
  );

  // An FV entry time-out waits in the FV table until its kind is free.
  assign fv_exp_take = fv_exp_valid && !log_held[EV_FV];

endmodule
