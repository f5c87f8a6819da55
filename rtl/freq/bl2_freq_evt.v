// Requester events toward the error log
module bl2_freq_evt #(
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SLICE_ID = 0
) (
    clk,
    rst_n,
    die_id,
    seq_all,
    line_all,
    cr_ddie_all,
    rej_kind_all,
    rej_link_all,
    presp_out_all,
    poison_fill_all,
    fv_exp_valid,
    fv_exp_link,
    fv_exp_line,
    co_line_all,
    co_seq_all,
    co_link_all,
    rx_stray,
    rx_tag_stray,
    rx_seq_of_all,
    dat_sel,
    dat_busy,
    dat_stray,
    dat_trk,
    dat_beat,
    dat_poison,
    pz_fire,
    cb,
    cb_fire,
    cb_bad,
    cb_gone,
    cb_link,
    cb_bad_link,
    rej_pick,
    rej_any,
    to_pick,
    to_link,
    to_give_up,
    presp_pick,
    data_pick,
    presp_take,
    data_take,
    presp_link,
    co_to_pick,
    co_to_take,
    co_gu_pick,
    co_gu_take,
    co_gu_removed,
    crd_evt_valid,
    crd_evt_link,
    lfc_nohome_valid,
    lfc_nohome_line,
    ras_home_shift,
    ras_home_map,
    freq_evt_valid,
    freq_evt_code,
    freq_evt_addr,
    freq_evt_syndrome,
    freq_evt_lost_n,
    fv_exp_take,
    log_held
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_freq.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [NTRK*FB_SEQ_W-1:0] seq_all;
  input wire [NTRK*BL2_LINE_W-1:0] line_all;
  input wire [NTRK*2-1:0] cr_ddie_all;
  input wire [NTRK*2-1:0] rej_kind_all;
  input wire [NTRK*2-1:0] rej_link_all;
  input wire [NTRK-1:0] presp_out_all;
  input wire [NTRK-1:0] poison_fill_all;
  input wire fv_exp_valid;
  input wire [1:0] fv_exp_link;
  input wire [BL2_LINE_W-1:0] fv_exp_line;
  input wire [CO_TRK*BL2_LINE_W-1:0] co_line_all;
  input wire [CO_TRK*FB_SEQ_W-1:0] co_seq_all;
  input wire [CO_TRK*2-1:0] co_link_all;
  input wire [LW-1:0] rx_stray;
  input wire [LW-1:0] rx_tag_stray;
  input wire [LW*FB_SEQ_W-1:0] rx_seq_of_all;
  input wire [LW-1:0] dat_sel;
  input wire dat_busy;
  input wire [LW-1:0] dat_stray;
  input wire [TRK_W-1:0] dat_trk;
  input wire dat_beat;
  input wire dat_poison;
  input wire pz_fire;
  input wire [TRK_W-1:0] cb;
  input wire cb_fire;
  input wire cb_bad;
  input wire cb_gone;
  input wire [1:0] cb_link;
  input wire [1:0] cb_bad_link;
  input wire [TRK_W-1:0] rej_pick;
  input wire rej_any;
  input wire [TRK_W-1:0] to_pick;
  input wire [1:0] to_link;
  input wire to_give_up;
  input wire [TRK_W-1:0] presp_pick;
  input wire [TRK_W-1:0] data_pick;
  input wire presp_take;
  input wire data_take;
  input wire [1:0] presp_link;
  input wire [CO_W-1:0] co_to_pick;
  input wire co_to_take;
  input wire [CO_W-1:0] co_gu_pick;
  input wire co_gu_take;
  input wire co_gu_removed;
  input wire crd_evt_valid;
  input wire [1:0] crd_evt_link;
  input wire lfc_nohome_valid;
  input wire [BL2_LINE_W-1:0] lfc_nohome_line;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  output wire freq_evt_valid;
  output wire [7:0] freq_evt_code;
  output wire [BL2_PA_W-1:0] freq_evt_addr;
  output wire [15:0] freq_evt_syndrome;
  output wire [3:0] freq_evt_lost_n;  // events counted but not offered to the log
  output wire fv_exp_take;
  output wire [10:0] log_held;  // the limit, poison and stray kinds cannot wait, so they are never checked

  integer l;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [FB_SEQ_W-1:0] seq_q[0:NTRK-1];
  wire [BL2_LINE_W-1:0] line_q[0:NTRK-1];
  wire [1:0] cr_ddie_q[0:NTRK-1];
  wire [1:0] rej_kind_q[0:NTRK-1];
  wire [1:0] rej_link_q[0:NTRK-1];
  wire presp_out_q[0:NTRK-1];
  wire poison_fill_q[0:NTRK-1];
  wire [BL2_LINE_W-1:0] co_line_q[0:CO_TRK-1];
  wire [FB_SEQ_W-1:0] co_seq_q[0:CO_TRK-1];
  wire [1:0] co_link_q[0:CO_TRK-1];
  wire [FB_SEQ_W-1:0] rx_seq_of[0:LW-1];


  // EVENTS
  // Each kind of event waits in its own register until the log takes it, lowest kind first.
  // Syndrome: [1:0] link, [3:2] remote die, [15:8] sequence number.
  localparam integer KINDS = 11;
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
  localparam integer EV_CO_LIMIT = 10;  // cast-out given up past the send limit

  reg [LW-1:0] stray_seen;
  reg [1:0] stray_link;
  reg [1:0] ev_link[0:KINDS-1];
  reg [FB_SEQ_W-1:0] ev_seq[0:KINDS-1];
  reg [KINDS-1:0] ev_set;
  reg [KINDS*3-1:0] ev_extra;
  reg [2:0] stray_n;
  reg [KINDS*8-1:0] ev_code;
  reg [KINDS*BL2_PA_W-1:0] ev_addr;
  reg [KINDS*16-1:0] ev_syndrome;
  reg [1:0] pz_home_link;
  wire pz_set = (dat_busy || pz_fire) && dat_poison && !dat_beat && !poison_fill_q[dat_trk];
  wire [1:0] nohome_link = link_of_die(home_of(lfc_nohome_line, ras_home_shift, ras_home_map), die_id);

  always @* begin
    stray_seen = rx_stray | rx_tag_stray | dat_stray;
    stray_link = 2'd0;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (stray_seen[l]) stray_link = l[1:0];
    end
    pz_home_link = link_of_die(cr_ddie_q[dat_trk], die_id);

    ev_set = {KINDS{1'b0}};
    ev_extra = {KINDS * 3{1'b0}};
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

    // A poisoned fill made after a data time-out was logged by the time-out. A miss that the
    // LFC poisoned with no die live shares the kind, and is counted as lost when a fabric
    // fill is logged in the same cycle.
    ev_set[EV_POISON] = pz_set || lfc_nohome_valid;
    ev_code[EV_POISON*8+:8] = FQ_EVT_POISON;
    if (pz_set) begin
      ev_addr[EV_POISON*BL2_PA_W+:BL2_PA_W] = {line_q[dat_trk], {BL2_LINE_OFF_W{1'b0}}};
      ev_link[EV_POISON] = pz_home_link;
      ev_seq[EV_POISON] = seq_q[dat_trk];
      for (l = 0; l < LW; l = l + 1) begin
        if (dat_sel[l]) ev_link[EV_POISON] = l[1:0];
      end
      if (lfc_nohome_valid) ev_extra[EV_POISON*3+:3] = 3'd1;
    end else begin
      ev_addr[EV_POISON*BL2_PA_W+:BL2_PA_W] = {lfc_nohome_line, {BL2_LINE_OFF_W{1'b0}}};
      ev_link[EV_POISON] = nohome_link;
    end

    ev_set[EV_COMBINE] = cb_fire && (cb_bad || (cb_gone && !presp_out_q[cb]));
    ev_code[EV_COMBINE*8+:8] = cb_bad ? FQ_EVT_INCONSISTENT : FQ_EVT_PRESP_TIMEOUT;
    ev_addr[EV_COMBINE*BL2_PA_W+:BL2_PA_W] = {line_q[cb], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_COMBINE] = cb_bad ? cb_bad_link : cb_link;
    ev_seq[EV_COMBINE] = seq_q[cb];

    ev_set[EV_STRAY] = (stray_seen != {LW{1'b0}});
    // Strays on several links, or on both regions of one, are one event each.
    stray_n = 3'd0;
    for (l = 0; l < LW; l = l + 1) stray_n = stray_n + {2'd0, rx_stray[l] | rx_tag_stray[l]} + {2'd0, dat_stray[l]};
    if (ev_set[EV_STRAY]) ev_extra[EV_STRAY*3+:3] = stray_n - 3'd1;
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

    ev_set[EV_CO_LIMIT] = co_gu_take;
    ev_code[EV_CO_LIMIT*8+:8] = co_gu_removed ? FQ_EVT_CO_REMOVED : FQ_EVT_CO_LIMIT;
    ev_addr[EV_CO_LIMIT*BL2_PA_W+:BL2_PA_W] = {co_line_q[co_gu_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_CO_LIMIT] = co_link_q[co_gu_pick];
    ev_seq[EV_CO_LIMIT] = co_seq_q[co_gu_pick];

    ev_set[EV_DATA] = data_take;
    ev_code[EV_DATA*8+:8] = FQ_EVT_DATA_TIMEOUT;
    ev_addr[EV_DATA*BL2_PA_W+:BL2_PA_W] = {line_q[data_pick], {BL2_LINE_OFF_W{1'b0}}};
    ev_link[EV_DATA] = link_of_die(cr_ddie_q[data_pick], die_id);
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
      .set_extra(ev_extra),
      .set_code(ev_code),
      .set_addr(ev_addr),
      .set_syndrome(ev_syndrome),
      .held(log_held),
      .evt_valid(freq_evt_valid),
      .evt_code(freq_evt_code),
      .evt_addr(freq_evt_addr),
      .evt_syndrome(freq_evt_syndrome),
      .evt_lost_n(freq_evt_lost_n)
  );

  // An FV entry time-out waits in the FV table until its kind is free.
  assign fv_exp_take = fv_exp_valid && !log_held[EV_FV];

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_flat_ntrk
      assign seq_q[gf] = seq_all[gf*FB_SEQ_W+:FB_SEQ_W];
      assign line_q[gf] = line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign cr_ddie_q[gf] = cr_ddie_all[gf*2+:2];
      assign rej_kind_q[gf] = rej_kind_all[gf*2+:2];
      assign rej_link_q[gf] = rej_link_all[gf*2+:2];
      assign presp_out_q[gf] = presp_out_all[gf];
      assign poison_fill_q[gf] = poison_fill_all[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < CO_TRK; gf = gf + 1) begin : g_flat_co_trk
      assign co_line_q[gf] = co_line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign co_seq_q[gf] = co_seq_all[gf*FB_SEQ_W+:FB_SEQ_W];
      assign co_link_q[gf] = co_link_all[gf*2+:2];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign rx_seq_of[gf] = rx_seq_of_all[gf*FB_SEQ_W+:FB_SEQ_W];
    end
  endgenerate

endmodule
