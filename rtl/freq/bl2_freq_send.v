// Requester send side: fairness, broadcast stage and combined-response send
module bl2_freq_send #(
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SLICE_ID = 0
) (
    clk,
    rst_n,
    die_id,
    ras_to_fv,
    freq_fab_on,
    lfc_fab_valid,
    lfc_fab_trk,
    lfc_fab_first,
    lfc_fab_done_valid,
    lfc_fab_done_trk,
    freq_hold_line,
    fsnp_fv_valid,
    fsnp_fv_link,
    fsnp_fv_rtag,
    fsnp_fv_line,
    fsnp_cr_valid,
    fsnp_cr_link,
    fsnp_cr_rtag,
    fsnp_cr_reject,
    mux_frq_r1_ready,
    mux_frq_r2_ready,
    io_fab_valid,
    io_fab_trk,
    io_fab_first,
    io_fab_done,
    live,
    credit_held,
    credit_ok,
    state_all,
    seq_all,
    cmd_all,
    line_all,
    cr_send_all,
    cr_code_all,
    cr_dsrc_all,
    cr_ddie_all,
    cr_flag_all,
    notice_all,
    fv_exp_take,
    fv_rej_valid,
    fv_rej_trk,
    co_start,
    co_r1_show,
    eng_q,
    eng_link_q,
    co_r2_show,
    co_r1_data,
    co_r1_type,
    co_tag_payload,
    freq_admit_hold,
    frq_r1_valid,
    frq_r1_type,
    frq_r1_data,
    frq_r2_valid,
    frq_r2_type,
    frq_r2_data,
    fv_token,
    fv_exp_valid,
    fv_exp_link,
    fv_exp_line,
    fv_may_send,
    bcast_grant,
    bc_pend_q,
    cr_out_valid_q,
    bc_fire,
    cr_pick_all,
    cr_load,
    cb_fire,
    cb,
    cb_code,
    cb_dsrc,
    cb_ddie,
    cb_flags,
    cb_send,
    cb_direct
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_freq.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_TO_W-1:0] ras_to_fv;
  input wire freq_fab_on;
  input wire lfc_fab_valid;
  input wire [TRK_W-1:0] lfc_fab_trk;
  input wire lfc_fab_first;  // first attempt of this request, the reject count starts again
  input wire lfc_fab_done_valid;
  input wire [TRK_W-1:0] lfc_fab_done_trk;
  input wire [NTRK*BL2_LINE_W-1:0] freq_hold_line;
  input wire fsnp_fv_valid;
  input wire [1:0] fsnp_fv_link;
  input wire [FB_RTAG_W-1:0] fsnp_fv_rtag;
  input wire [BL2_LINE_W-1:0] fsnp_fv_line;
  input wire fsnp_cr_valid;
  input wire [1:0] fsnp_cr_link;
  input wire [FB_RTAG_W-1:0] fsnp_cr_rtag;
  input wire fsnp_cr_reject;
  input wire [LW-1:0] mux_frq_r1_ready;
  input wire [LW-1:0] mux_frq_r2_ready;
  input wire io_fab_valid;
  input wire [IO_W-1:0] io_fab_trk;
  input wire io_fab_first;
  input wire [IO_TRK-1:0] io_fab_done;  // line operation ended, its place in the reject order too
  input wire [LW-1:0] live;
  input wire [LW-1:0] credit_held;  // re-init after lost credits, no broadcast meanwhile
  input wire [LW-1:0] credit_ok;
  input wire [NTRK*3-1:0] state_all;
  input wire [NTRK*FB_SEQ_W-1:0] seq_all;
  input wire [NTRK*3-1:0] cmd_all;
  input wire [NTRK*BL2_LINE_W-1:0] line_all;
  input wire [NTRK*LW-1:0] cr_send_all;
  input wire [NTRK*4-1:0] cr_code_all;
  input wire [NTRK*2-1:0] cr_dsrc_all;
  input wire [NTRK*2-1:0] cr_ddie_all;
  input wire [NTRK*RF_W-1:0] cr_flag_all;
  input wire [NTRK*LW-1:0] notice_all;
  input wire fv_exp_take;
  input wire fv_rej_valid;
  input wire [TRK_W-1:0] fv_rej_trk;
  input wire co_start;
  input wire [LW-1:0] co_r1_show;
  input wire [2:0] eng_q;
  input wire [1:0] eng_link_q;
  input wire [LW-1:0] co_r2_show;
  input wire [BL2_BEAT_W-1:0] co_r1_data;
  input wire [2:0] co_r1_type;
  input wire [R2_PAY_W-1:0] co_tag_payload;
  output wire freq_admit_hold;  // no new core request may take a tracker
  output wire [LW-1:0] frq_r1_valid;
  output wire [LW*3-1:0] frq_r1_type;
  output wire [LW*BL2_BEAT_W-1:0] frq_r1_data;
  output wire [LW-1:0] frq_r2_valid;
  output wire [LW*3-1:0] frq_r2_type;
  output wire [LW*R2_PAY_W-1:0] frq_r2_data;
  output wire [NTRK-1:0] fv_token;  // one-hot holder of the FV token
  output wire fv_exp_valid;
  output wire [1:0] fv_exp_link;
  output wire [BL2_LINE_W-1:0] fv_exp_line;
  output reg [NTRK-1:0] fv_may_send;
  output wire [NTRK-1:0] bcast_grant;
  output reg [LW-1:0] bc_pend_q;
  output reg [LW-1:0] cr_out_valid_q;
  output wire bc_fire;
  output wire [LW*TRK_W-1:0] cr_pick_all;
  output reg [LW-1:0] cr_load;
  input wire cb_fire;
  input wire [TRK_W-1:0] cb;
  input wire [3:0] cb_code;
  input wire [1:0] cb_dsrc;
  input wire [1:0] cb_ddie;
  input wire [RF_W-1:0] cb_flags;
  input wire [LW-1:0] cb_send;
  output reg [LW-1:0] cb_direct;

  integer t;
  integer l;
  genvar gl;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [2:0] state_q[0:NTRK-1];
  wire [FB_SEQ_W-1:0] seq_q[0:NTRK-1];
  wire [2:0] cmd_q[0:NTRK-1];
  wire [BL2_LINE_W-1:0] line_q[0:NTRK-1];
  wire [LW-1:0] cr_send_q[0:NTRK-1];
  wire [3:0] cr_code_q[0:NTRK-1];
  wire [1:0] cr_dsrc_q[0:NTRK-1];
  wire [1:0] cr_ddie_q[0:NTRK-1];
  wire [RF_W-1:0] cr_flag_q[0:NTRK-1];
  wire [LW-1:0] notice_q[0:NTRK-1];

  // FAIRNESS
  // Only the holder of the FV token may rebroadcast a rejected request, and no tracker on the
  // line of a valid FV entry may broadcast unless its own FV request ranks above the entry's.
  wire [NTRK-1:0] fv_waiting;
  wire [NTRK-1:0] fv_block;
  reg [NTRK-1:0] fv_end;
  reg [NTRK-1:0] io_end;

  // I/O TRACKER REQUESTS
  // The place of an I/O tracker in the reject order ends when its line operation ends or starts
  // a new request.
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
      .fv_token(fv_token),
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
      fv_may_send[t] = !fv_block[t] && (!fv_waiting[t] || fv_token[t]);
      // With no live link a retry is served from local memory and never reports back here, so
      // every place in the reject order ends.
      fv_end[t] = !freq_fab_on || (lfc_fab_done_valid && (lfc_fab_done_trk == t[TRK_W-1:0])) ||
          (lfc_fab_valid && lfc_fab_first && (lfc_fab_trk == t[TRK_W-1:0])) || io_end[t];
    end
  end

  // BROADCAST SEND STAGE
  // One broadcast at a time is offered to every target link, and each link takes it on its own.
  reg [NTRK-1:0] want_bcast;
  reg [TRK_W-1:0] bcast_pick;
  reg [BL2_BEAT_W-1:0] bc_data_q;
  wire bc_free = (bc_pend_q & ~mux_frq_r1_ready) == {LW{1'b0}};
  // A broadcast waits while a cast-out flit is offered, because an offer is held until taken.
  assign bc_fire = bc_free && (want_bcast != {NTRK{1'b0}}) && (credit_ok == {LW{1'b1}}) &&
      freq_fab_on && (credit_held == {LW{1'b0}}) && !co_start && (co_r1_show == {LW{1'b0}});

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

  // The fields are selected by the one-hot grant, in parallel with the encoded pick.
  reg [BL2_BEAT_W-1:0] bc_payload;
  reg [FB_SEQ_W-1:0] bc_seq;
  reg [2:0] bc_cmd;
  reg [BL2_LINE_W-1:0] bc_line;

  always @* begin
    bc_seq = {FB_SEQ_W{1'b0}};
    bc_cmd = 3'd0;
    bc_line = {BL2_LINE_W{1'b0}};
    for (t = 0; t < NTRK; t = t + 1) begin
      bc_seq = bc_seq | ({FB_SEQ_W{bcast_grant[t]}} & seq_q[t]);
      bc_cmd = bc_cmd | ({3{bcast_grant[t]}} & cmd_q[t]);
      bc_line = bc_line | ({BL2_LINE_W{bcast_grant[t]}} & line_q[t]);
    end
    bc_payload = {BL2_BEAT_W{1'b0}};
    bc_payload[B1_RTAG_LSB+:FB_RTAG_W] = {die_id, SLICE_NUM, tag_of_index(bcast_pick)};
    bc_payload[B1_SEQ_LSB+:FB_SEQ_W] = bc_seq + 1'b1;
    bc_payload[B1_CMD_LSB+:3] = bc_cmd;
    bc_payload[B1_FLAG_LSB+RF_FV] = ((fv_token & bcast_grant) != {NTRK{1'b0}});
    bc_payload[B1_LINE_LSB+:BL2_LINE_W] = bc_line;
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

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r1_tx
      assign frq_r1_valid[gl] = co_r1_show[gl] || bc_pend_q[gl];
      assign frq_r1_type[gl*3+:3] = co_r1_show[gl] ? co_r1_type : R1_BCAST;
      assign frq_r1_data[gl*BL2_BEAT_W+:BL2_BEAT_W] = co_r1_show[gl] ? co_r1_data : bc_data_q;
    end
  endgenerate

  // COMBINED RESPONSE SEND
  // Each link sends the combined responses owed to its die, lowest tracker first. A link that
  // owes nothing else takes the response of this cycle's combine straight into its register.
  reg [R2_PAY_W-1:0] cr_out_q[0:LW-1];
  reg [TRK_W-1:0] cr_pick[0:LW-1];
  reg [LW-1:0] cr_any;
  reg [R2_PAY_W-1:0] cr_payload[0:LW-1];
  reg [LW-1:0] cr_want;
  wire [LW-1:0] cb_want = {LW{cb_fire}} & cb_send;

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
      cr_want[l] = cr_any[l] || cb_want[l];
      if (co_r2_show[l]) cr_load[l] = cr_want[l] && mux_frq_r2_ready[l];
      else cr_load[l] = cr_want[l] && (!cr_out_valid_q[l] ||
          (mux_frq_r2_ready[l] && !((eng_q == E_TAG) && (eng_link_q == l[1:0]))));
      cb_direct[l] = cr_load[l] && !cr_any[l];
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
      if (!cr_any[l]) begin
        cr_payload[l][B2_RTAG_LSB+:FB_RTAG_W] = {die_id, SLICE_NUM, tag_of_index(cb)};
        cr_payload[l][B2_SEQ_LSB+:FB_SEQ_W] = seq_q[cb];
        cr_payload[l][B2_ADR_LSB+:FB_LOW_ADR_W] = line_q[cb][FB_LOW_ADR_W-1:0];
        cr_payload[l][B2_CODE_LSB+:4] = cb_code;
        cr_payload[l][B2_FLAG_LSB+:RF_W] = cb_flags;
        cr_payload[l][B2_FLAG_LSB+3] = 1'b0;
        cr_payload[l][B2_DSRC_LSB+:2] = cb_dsrc;
        cr_payload[l][B2_DDIE_LSB+:2] = cb_ddie;
      end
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

  // ARRAYS FOR THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign cr_pick_all[gf*TRK_W+:TRK_W] = cr_pick[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_flat_ntrk
      assign state_q[gf] = state_all[gf*3+:3];
      assign seq_q[gf] = seq_all[gf*FB_SEQ_W+:FB_SEQ_W];
      assign cmd_q[gf] = cmd_all[gf*3+:3];
      assign line_q[gf] = line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign cr_send_q[gf] = cr_send_all[gf*LW+:LW];
      assign cr_code_q[gf] = cr_code_all[gf*4+:4];
      assign cr_dsrc_q[gf] = cr_dsrc_all[gf*2+:2];
      assign cr_ddie_q[gf] = cr_ddie_all[gf*2+:2];
      assign cr_flag_q[gf] = cr_flag_all[gf*RF_W+:RF_W];
      assign notice_q[gf] = notice_all[gf*LW+:LW];
    end
  endgenerate

endmodule
