// Snooper sends: tracker messages and data
module bl2_fsnp_send #(
    parameter integer CORES = 16,
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer SNP_TRK = 16,
    parameter integer SNPQ_DEPTH = 24
) (
    clk,
    rst_n,
    die_id,
    pipe_dat_beat,
    pipe_dat_data,
    home_rdat_beat,
    home_rdat_data,
    mux_snp_r1_ready,
    lnk_up,
    out_room,
    res_queue,
    tst_all,
    t_link_all,
    t_rtag_all,
    t_seq_all,
    t_line_all,
    t_slot_all,
    dead_now,
    res_link,
    presp_payload,
    stray_q,
    stray_link_q,
    stray_q_payload,
    slot_poison_q,
    dat_mine,
    dat_slot,
    dat_last,
    dat_last_trk,
    dat_last_poison,
    rdat_mine,
    rdat_slot,
    query_want,
    co_ans_valid,
    co_ans_link,
    co_ans_payload,
    snp_r1_valid,
    snp_r1_type,
    snp_r1_data,
    out_push,
    out_wdata_all,
    msg_idx,
    msg_query,
    msg_send,
    stray_send,
    co_ans_send,
    tx_trk_all,
    tx_last,
    tx_owns
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_fsnp.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire pipe_dat_beat;
  input wire [BL2_BEAT_W-1:0] pipe_dat_data;
  input wire home_rdat_beat;
  input wire [BL2_BEAT_W-1:0] home_rdat_data;
  input wire [LW-1:0] mux_snp_r1_ready;
  input wire [LW-1:0] lnk_up;
  input wire [LW-1:0] out_room;
  input wire res_queue;
  input wire [SNP_TRK*4-1:0] tst_all;
  input wire [SNP_TRK*2-1:0] t_link_all;
  input wire [SNP_TRK*FB_RTAG_W-1:0] t_rtag_all;
  input wire [SNP_TRK*FB_SEQ_W-1:0] t_seq_all;
  input wire [SNP_TRK*BL2_LINE_W-1:0] t_line_all;
  input wire [SNP_TRK*RS_W-1:0] t_slot_all;
  input wire [SNP_TRK-1:0] dead_now;
  input wire [1:0] res_link;
  input wire [R2_PAY_W-1:0] presp_payload;
  input wire stray_q;
  input wire [1:0] stray_link_q;
  input wire [R2_PAY_W-1:0] stray_q_payload;
  input wire [READS-1:0] slot_poison_q;
  input wire dat_mine;
  input wire [RS_W-1:0] dat_slot;
  input wire dat_last;
  input wire [ST_W-1:0] dat_last_trk;
  input wire dat_last_poison;
  input wire rdat_mine;
  input wire [RS_W-1:0] rdat_slot;
  input wire [SNP_TRK-1:0] query_want;
  input wire co_ans_valid;
  input wire [1:0] co_ans_link;
  input wire [R2_PAY_W-1:0] co_ans_payload;
  output wire [LW-1:0] snp_r1_valid;
  output wire [LW*3-1:0] snp_r1_type;
  output wire [LW*BL2_BEAT_W-1:0] snp_r1_data;
  output reg [LW-1:0] out_push;
  output wire [LW*OUT_W-1:0] out_wdata_all;
  output reg [ST_W-1:0] msg_idx;
  output reg msg_query;
  output wire msg_send;
  output wire stray_send;
  output wire co_ans_send;
  output wire [LW*ST_W-1:0] tx_trk_all;
  output reg [LW-1:0] tx_last;
  output reg [SNP_TRK-1:0] tx_owns;

  integer i;
  integer l;
  genvar gl;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [3:0] tst_q[0:SNP_TRK-1];
  wire [1:0] t_link_q[0:SNP_TRK-1];
  wire [FB_RTAG_W-1:0] t_rtag_q[0:SNP_TRK-1];
  wire [FB_SEQ_W-1:0] t_seq_q[0:SNP_TRK-1];
  wire [BL2_LINE_W-1:0] t_line_q[0:SNP_TRK-1];
  wire [RS_W-1:0] t_slot_q[0:SNP_TRK-1];

  reg [OUT_W-1:0] out_wdata[0:LW-1];
  reg [BL2_BEAT_W-1:0] slot_data_q[0:READS*2-1];

  // Memory returns and direct reads never write one slot together, because a slot serves one
  // tracker at a time.
  always @(posedge clk) begin
    if (rdat_mine) slot_data_q[{rdat_slot, home_rdat_beat}] <= home_rdat_data;
    if (dat_mine) slot_data_q[{dat_slot, pipe_dat_beat}] <= pipe_dat_data;
  end

  // TRACKER MESSAGES
  // One tracker message (data tag, final response or query) or one repeated final response is
  // queued per cycle, on a link whose queue takes no partial response in that cycle. A tracker
  // whose link went down drops its messages as if they were sent.
  // A data tag waits while another tracker still owes its line on the same link, because the
  // data sender serves trackers by number and data messages must follow their tags in order.
  // The tag of a line read from the array may go in the cycle its last beat arrives.
  reg [LW-1:0] data_owed;

  always @* begin
    data_owed = {LW{1'b0}};
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if (tst_q[i] == T_DATA) data_owed[t_link_q[i]] = 1'b1;
    end
  end

  wire stray_up = link_live(lnk_up, stray_link_q);
  wire [LW-1:0] presp_link;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_presp
      assign presp_link[gl] = (res_link == gl) && lnk_up[gl];
    end
  endgenerate

  // The pass result's aborted check comes late, from the combined-response compare. The
  // message choice and the queue writes are therefore formed twice, once with the result's
  // partial response pushed (g_choice[1]) and once without it (g_choice[0]), and res_queue
  // picks one set at the end.
  // The last array beat of a line (dat_last) also comes late, from the pipeline's P6 and P7
  // valid bits, and can make its tracker's data tag due. Each set is therefore formed from the
  // registered states alone, and apart from it the tag of that tracker, which wins when no
  // tracker below it has a message. The late beat only picks between the two at the end.
  wire [ST_W-1:0] choice_idx[0:1];
  wire [1:0] choice_query;
  wire [1:0] choice_send;
  wire [1:0] choice_stray;
  wire [1:0] choice_co_ans;
  wire [LW-1:0] choice_push[0:1];
  wire [LW*OUT_W-1:0] choice_wdata[0:1];

  // tracker states, with no late beat
  reg [SNP_TRK-1:0] state_fresp;
  reg [SNP_TRK-1:0] state_dtag;
  reg [SNP_TRK-1:0] tag_ok;  // a due tag may go
  reg [SNP_TRK-1:0] tag_poison;
  reg [SNP_TRK-1:0] last_hot;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      state_fresp[i] = (tst_q[i] == T_FRESP);
      state_dtag[i] = (tst_q[i] == T_DTAG);
      tag_ok[i] = !data_owed[t_link_q[i]] || dead_now[i];
      tag_poison[i] = slot_poison_q[t_slot_q[i]];
      last_hot[i] = (dat_last_trk == i[ST_W-1:0]);
    end
  end

  // tag of the tracker whose last beat arrives
  reg [1:0] last_link;
  reg last_dead;
  reg last_state_dtag;
  reg last_tag_poison;
  reg [R2_PAY_W-1:0] last_payload;

  always @* begin
    last_link = 2'd0;
    last_dead = 1'b0;
    last_state_dtag = 1'b0;
    last_tag_poison = 1'b0;
    last_payload = {R2_PAY_W{1'b0}};
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if (last_hot[i]) begin
        last_link = last_link | t_link_q[i];
        last_dead = last_dead | dead_now[i];
        last_state_dtag = last_state_dtag | state_dtag[i];
        last_tag_poison = last_tag_poison | tag_poison[i];
        last_payload[B2_RTAG_LSB+:FB_RTAG_W] = last_payload[B2_RTAG_LSB+:FB_RTAG_W] | t_rtag_q[i];
        last_payload[B2_SEQ_LSB+:FB_SEQ_W] = last_payload[B2_SEQ_LSB+:FB_SEQ_W] | t_seq_q[i];
        last_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = last_payload[B2_ADR_LSB+:FB_LOW_ADR_W] |
            t_line_q[i][FB_LOW_ADR_W-1:0];
      end
    end
    last_payload[B2_SRC_LSB+:2] = die_id;
    last_payload[B2_CODE_LSB+:4] = {2'b00, FR_DONE};
    last_payload[B2_POISON] = last_state_dtag ? last_tag_poison : dat_last_poison;
  end

  genvar gh;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_choice
      wire [LW-1:0] presp = (gh != 0) ? presp_link : {LW{1'b0}};
      reg msg_any;
      reg [ST_W-1:0] msg_pick;
      reg msg_only_query;
      reg [ST_W-1:0] query_idx;
      reg query_any;
      reg [SNP_TRK-1:0] msg_room;
      reg [SNP_TRK-1:0] msg_ready;
      reg [SNP_TRK-1:0] last_wins;
      reg last_take;
      reg pick_last;
      reg [1:0] msg_link;
      reg [2:0] msg_type;
      reg [R2_PAY_W-1:0] msg_payload;
      reg send;
      reg stray;
      reg co_ans;
      reg [LW-1:0] push;
      reg [LW*OUT_W-1:0] wdata;
      reg [LW-1:0] last_push;
      reg [LW*OUT_W-1:0] last_wdata;
      integer t;
      integer k;

      // set from the registered states
      always @* begin
        msg_pick = {ST_W{1'b0}};
        msg_any = 1'b0;
        query_idx = {ST_W{1'b0}};
        query_any = 1'b0;
        for (t = SNP_TRK - 1; t >= 0; t = t - 1) begin
          msg_room[t] = dead_now[t] || (out_room[t_link_q[t]] && !presp[t_link_q[t]]);
          msg_ready[t] = (state_fresp[t] || (state_dtag[t] && tag_ok[t])) && msg_room[t];
          if (msg_ready[t]) begin
            msg_pick = t[ST_W-1:0];
            msg_any = 1'b1;
          end
          if (query_want[t] && msg_room[t]) begin
            query_idx = t[ST_W-1:0];
            query_any = 1'b1;
          end
        end
        for (t = 0; t < SNP_TRK; t = t + 1)
          last_wins[t] = tag_ok[t] && msg_room[t] &&
              ((msg_ready & ~({SNP_TRK{1'b1}} << t)) == {SNP_TRK{1'b0}});
        msg_only_query = !msg_any && query_any;
        if (msg_only_query) msg_pick = query_idx;
        pick_last = dat_last && (dat_last_trk == msg_pick);
        msg_link = t_link_q[msg_pick];
        msg_type = msg_only_query ? R2_QUERY : (state_dtag[msg_pick] || pick_last) ? R2_DTAG : R2_FRESP;
        msg_payload = {R2_PAY_W{1'b0}};
        msg_payload[B2_RTAG_LSB+:FB_RTAG_W] = t_rtag_q[msg_pick];
        msg_payload[B2_SEQ_LSB+:FB_SEQ_W] = t_seq_q[msg_pick];
        msg_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = t_line_q[msg_pick][FB_LOW_ADR_W-1:0];
        msg_payload[B2_SRC_LSB+:2] = die_id;
        msg_payload[B2_CODE_LSB+:4] = {2'b00, FR_DONE};
        msg_payload[B2_POISON] = !msg_only_query &&
            (state_dtag[msg_pick] ? tag_poison[msg_pick] : (pick_last && dat_last_poison));

        send = msg_any || msg_only_query;
        stray = stray_q && !send && (!stray_up || (out_room[stray_link_q] && !presp[stray_link_q]));
        co_ans = co_ans_valid && !send && !stray && out_room[co_ans_link] && !presp[co_ans_link];

        for (k = 0; k < LW; k = k + 1) begin
          push[k] = 1'b0;
          wdata[k*OUT_W+:OUT_W] = {R2_PRESP, presp_payload};
          if (presp[k]) begin
            push[k] = 1'b1;
          end else if (send && !dead_now[msg_pick] && (msg_link == k[1:0])) begin
            push[k] = 1'b1;
            wdata[k*OUT_W+:OUT_W] = {msg_type, msg_payload};
          end else if (stray && stray_up && (stray_link_q == k[1:0])) begin
            push[k] = 1'b1;
            wdata[k*OUT_W+:OUT_W] = {R2_FRESP, stray_q_payload};
          end else if (co_ans && (co_ans_link == k[1:0])) begin
            push[k] = 1'b1;
            wdata[k*OUT_W+:OUT_W] = {R2_FRESP, co_ans_payload};
          end
        end
      end

      // set with the tag of the last beat's tracker
      always @* begin
        last_take = dat_last && ((last_hot & last_wins) != {SNP_TRK{1'b0}});
        for (k = 0; k < LW; k = k + 1) begin
          last_push[k] = presp[k] || (!last_dead && (last_link == k[1:0]));
          last_wdata[k*OUT_W+:OUT_W] = {R2_PRESP, presp_payload};
          if (!presp[k] && last_push[k]) last_wdata[k*OUT_W+:OUT_W] = {R2_DTAG, last_payload};
        end
      end

      assign choice_idx[gh] = last_take ? dat_last_trk : msg_pick;
      assign choice_query[gh] = !last_take && msg_only_query;
      assign choice_send[gh] = last_take || send;
      assign choice_stray[gh] = !last_take && stray;
      assign choice_co_ans[gh] = !last_take && co_ans;
      assign choice_push[gh] = last_take ? last_push : push;
      assign choice_wdata[gh] = last_take ? last_wdata : wdata;
    end
  endgenerate

  wire choice = res_queue;

  always @* begin
    msg_idx = choice_idx[choice];
    msg_query = choice_query[choice];
    out_push = choice_push[choice];
    for (l = 0; l < LW; l = l + 1) out_wdata[l] = choice_wdata[choice][l*OUT_W+:OUT_W];
  end

  assign msg_send = choice_send[choice];
  assign stray_send = choice_stray[choice];
  assign co_ans_send = choice_co_ans[choice];

  // DATA SEND
  // A tracker holds its link's region 1 for both beats of its line.
  reg [LW-1:0] tx_busy_q;
  reg [ST_W-1:0] tx_trk_q[0:LW-1];
  reg [LW-1:0] tx_beat_q;
  reg [ST_W-1:0] tx_pick[0:LW-1];
  reg [LW-1:0] tx_any;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      tx_pick[l] = {ST_W{1'b0}};
      tx_any[l] = 1'b0;
      for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
        if ((tst_q[i] == T_DATA) && !dead_now[i] && (t_link_q[i] == l[1:0])) begin
          tx_pick[l] = i[ST_W-1:0];
          tx_any[l] = 1'b1;
        end
      end
      tx_last[l] = tx_busy_q[l] && tx_beat_q[l] && mux_snp_r1_ready[l];
    end
  end

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r1_tx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tx_busy_q[gl] <= 1'b0;
          tx_trk_q[gl] <= {ST_W{1'b0}};
          tx_beat_q[gl] <= 1'b0;
        end else if (!lnk_up[gl]) begin
          tx_busy_q[gl] <= 1'b0;
        end else if (!tx_busy_q[gl]) begin
          if (tx_any[gl]) begin
            tx_busy_q[gl] <= 1'b1;
            tx_trk_q[gl] <= tx_pick[gl];
            tx_beat_q[gl] <= 1'b0;
          end
        end else if (mux_snp_r1_ready[gl]) begin
          tx_beat_q[gl] <= 1'b1;
          if (tx_beat_q[gl]) tx_busy_q[gl] <= 1'b0;
        end
      end

      assign snp_r1_valid[gl] = tx_busy_q[gl];
      assign snp_r1_type[gl*3+:3] = R1_DATA;
      assign snp_r1_data[gl*BL2_BEAT_W+:BL2_BEAT_W] =
          slot_data_q[{t_slot_q[tx_trk_q[gl]], tx_beat_q[gl]}];
    end
  endgenerate

  always @* begin
    tx_owns = {SNP_TRK{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      if (tx_busy_q[l]) tx_owns[tx_trk_q[l]] = 1'b1;
    end
  end

  // ARRAYS FOR THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign out_wdata_all[gf*OUT_W+:OUT_W] = out_wdata[gf];
      assign tx_trk_all[gf*ST_W+:ST_W] = tx_trk_q[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < SNP_TRK; gf = gf + 1) begin : g_flat_snp_trk
      assign tst_q[gf] = tst_all[gf*4+:4];
      assign t_link_q[gf] = t_link_all[gf*2+:2];
      assign t_rtag_q[gf] = t_rtag_all[gf*FB_RTAG_W+:FB_RTAG_W];
      assign t_seq_q[gf] = t_seq_all[gf*FB_SEQ_W+:FB_SEQ_W];
      assign t_line_q[gf] = t_line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign t_slot_q[gf] = t_slot_all[gf*RS_W+:RS_W];
    end
  endgenerate

endmodule
