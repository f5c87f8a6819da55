// Requester remote cast-out: entries, send engine and answer time-out
module bl2_freq_co #(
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
    ras_backoff,
    ras_reject_limit,
    ras_to_fresp,
    lnk_up,
    link_en,
    home_fco_valid,
    home_fco_trk,
    home_fco_line,
    home_fco_writeback,
    home_fco_rd_ready,
    home_fco_rdata,
    mux_frq_r1_ready,
    mux_frq_r2_ready,
    live,
    up_q,
    credit_held,
    credit_ok,
    bc_pend_q,
    cr_out_valid_q,
    rx_co,
    rx_co_trk_all,
    rx_code_all,
    log_held,
    freq_fco_ready,
    freq_fco_done_valid,
    freq_fco_done_trk,
    freq_fco_rd_valid,
    freq_fco_rd_trk,
    freq_fco_rd_beat,
    co_start,
    co_r1_show,
    co_st_all,
    co_line_all,
    co_seq_all,
    co_link_all,
    co_busy,
    eng_q,
    eng_link_q,
    co_pick,
    co_r2_show,
    co_r1_data,
    co_r1_type,
    co_tag_payload,
    co_to_pick,
    co_to_take,
    co_gu_pick,
    co_gu_take,
    co_gu_removed,
    co_reinit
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
  input wire [LIM_W-1:0] ras_backoff;
  input wire [LIM_W-1:0] ras_reject_limit;
  input wire [BL2_TO_W-1:0] ras_to_fresp;  // counted in quarters, so bits [1:0] are not used
  input wire [LW-1:0] lnk_up;
  input wire [LW-1:0] link_en;
  input wire home_fco_valid;
  input wire [CO_W-1:0] home_fco_trk;
  input wire [BL2_LINE_W-1:0] home_fco_line;
  input wire home_fco_writeback;
  input wire home_fco_rd_ready;
  input wire [BL2_BEAT_W:0] home_fco_rdata;
  input wire [LW-1:0] mux_frq_r1_ready;
  input wire [LW-1:0] mux_frq_r2_ready;
  input wire [LW-1:0] live;
  input wire [LW-1:0] up_q;
  input wire [LW-1:0] credit_held;  // re-init after lost credits, not a loss
  input wire [LW-1:0] credit_ok;
  input wire [LW-1:0] bc_pend_q;
  input wire [LW-1:0] cr_out_valid_q;
  input wire [LW-1:0] rx_co;
  input wire [LW*CO_W-1:0] rx_co_trk_all;
  input wire [LW*4-1:0] rx_code_all;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [10:0] log_held;  // only the kinds raised here are read
  /* verilator lint_on UNUSEDSIGNAL */
  output wire freq_fco_ready;
  output reg freq_fco_done_valid;
  output reg [CO_W-1:0] freq_fco_done_trk;
  output wire freq_fco_rd_valid;
  output wire [CO_W-1:0] freq_fco_rd_trk;
  output wire freq_fco_rd_beat;
  output wire co_start;
  output reg [LW-1:0] co_r1_show;
  output wire [CO_TRK*2-1:0] co_st_all;
  output wire [CO_TRK*BL2_LINE_W-1:0] co_line_all;
  output wire [CO_TRK*FB_SEQ_W-1:0] co_seq_all;
  output wire [CO_TRK*2-1:0] co_link_all;
  output reg [CO_TRK-1:0] co_busy;
  output reg [2:0] eng_q;
  output reg [1:0] eng_link_q;
  output reg [CO_W-1:0] co_pick;
  output reg [LW-1:0] co_r2_show;
  output reg [BL2_BEAT_W-1:0] co_r1_data;
  output reg [2:0] co_r1_type;
  output reg [R2_PAY_W-1:0] co_tag_payload;
  output wire [CO_W-1:0] co_to_pick;
  output wire co_to_take;
  output reg [CO_W-1:0] co_gu_pick;
  output wire co_gu_take;
  output reg co_gu_removed;  // the give-up is for a home whose link enable is cleared
  output reg [LW-1:0] co_reinit;

  integer t;
  integer l;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [CO_W-1:0] rx_co_trk[0:LW-1];
  wire [3:0] rx_code[0:LW-1];

  // REMOTE CAST-OUT
  // A changed victim homed on another die is sent to the home alone, one cast-out at a time:
  // R1_CO, then its data tag (code 1) and the line. The entry waits for the home's answer and
  // the cast-out tracker keeps rejecting snoops of the line until then. The poisoned write-back
  // of a snoop tracker that gave up travels the same way, marked so that the home writes it to
  // memory and never installs it.

  reg [1:0] co_st_q[0:CO_TRK-1];
  reg [BL2_LINE_W-1:0] co_line_q[0:CO_TRK-1];
  reg [FB_SEQ_W-1:0] co_seq_q[0:CO_TRK-1];
  reg [1:0] co_link_q[0:CO_TRK-1];
  reg [LIM_W-1:0] co_backoff_q[0:CO_TRK-1];
  reg [LIM_W:0] co_sends_q[0:CO_TRK-1];
  reg [CO_TRK-1:0] co_writeback_q;  // a snooper's write-back, which the home never installs
  reg [CO_TRK-1:0] co_done_q;


  always @* begin
    for (t = 0; t < CO_TRK; t = t + 1) co_busy[t] = (co_st_q[t] != C_IDLE) || co_done_q[t];
  end

  reg [CO_W-1:0] eng_trk_q;
  reg eng_rd_beat_q;
  reg eng_rd_done_q;
  reg eng_rd_pend_q;
  reg eng_rd_pend_beat_q;
  reg [BL2_BEAT_W-1:0] eng_beat0_q;
  reg [BL2_BEAT_W-1:0] eng_beat1_q;
  reg eng_poison_q;

  // SEND LIMIT
  // An entry already sent LIMITS.REJECT times after its first send is given up rather than sent
  // again. Its link is taken through init, so both dies enter the partition state and the older
  // copy in the home's memory is served poisoned. A link that is down with its enable set and no
  // credit re-init under way has already been lost, and the die is in the partition state, so an
  // entry on it is given up at once and the link is left as it is.
  reg [CO_TRK-1:0] co_over;
  reg [CO_TRK-1:0] co_lost;  // its link is down with its enable set, outside a credit re-init
  reg [CO_TRK-1:0] co_stalled;  // waits to be sent on a lost link

  always @* begin
    for (t = 0; t < CO_TRK; t = t + 1) begin
      co_over[t] = (co_st_q[t] == C_SEND) && (co_sends_q[t] > {1'b0, ras_reject_limit});
      co_lost[t] = (co_link_q[t] < LW[1:0]) && link_en[co_link_q[t]] && !live[co_link_q[t]] &&
          !credit_held[co_link_q[t]];
      co_stalled[t] = (co_st_q[t] == C_SEND) && !co_over[t] && co_lost[t];
    end
  end

  // Entry choice, lowest first, among those whose home link is up and has a credit
  reg co_pick_any;

  always @* begin
    co_pick = {CO_W{1'b0}};
    co_pick_any = 1'b0;
    for (t = CO_TRK - 1; t >= 0; t = t - 1) begin
      if ((co_st_q[t] == C_SEND) && !co_over[t] && (co_link_q[t] < LW[1:0]) && live[co_link_q[t]] &&
          credit_ok[co_link_q[t]]) begin
        co_pick = t[CO_W-1:0];
        co_pick_any = 1'b1;
      end
    end
  end

  assign co_start = (eng_q == E_IDLE) && co_pick_any;

  wire [1:0] fco_home = home_of(home_fco_line, ras_home_shift, ras_home_map);
  wire [1:0] fco_link = link_of_die(fco_home, die_id);
  wire eng_link_live = live[eng_link_q];

  assign freq_fco_ready = 1'b1;
  assign freq_fco_rd_valid = (eng_q == E_READ) && !eng_rd_done_q;
  assign freq_fco_rd_trk = eng_trk_q;
  assign freq_fco_rd_beat = eng_rd_beat_q;

  // Region 1 and region 2 flits of the engine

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
        co_r1_data[B1_FLAG_LSB+RF_WRITEBACK] = co_writeback_q[eng_trk_q];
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

  // CAST-OUT ANSWER TIME-OUT
  // A cast-out whose answer has not come within TO_FRESP of its send is sent again with the next
  // sequence number. The line stays protected meanwhile, and an answer to the earlier send is a
  // stray. An entry held back by a lost link keeps its timer, and each expiry counts as a send.
  // A link held in reset would otherwise keep it, and requests of its line, waiting for good.
  reg [CO_TRK-1:0] co_waiting;
  reg [CO_TRK-1:0] co_answered;
  wire co_to_due;

  always @* begin
    co_answered = {CO_TRK{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      if (rx_co[l]) co_answered[rx_co_trk[l]] = 1'b1;
    end
    for (t = 0; t < CO_TRK; t = t + 1)
      co_waiting[t] = ((co_st_q[t] == C_WAIT) && !((eng_q != E_IDLE) && (eng_trk_q == t[CO_W-1:0]))) ||
          co_stalled[t];
  end

  assign co_to_take = co_to_due && !log_held[9] && !co_answered[co_to_pick];

  // GIVE-UP
  // An entry whose home has no enabled link (a planned removal of that die) is given up at
  // once, whether it waits to be sent, for its backoff or for an answer, because no link init
  // will come to send it again. Its line is dropped and logged, and the link is left alone. An
  // entry on the wire is first put back to be sent by the engine.
  reg [CO_TRK-1:0] co_removed;
  reg gu_any;

  always @* begin
    co_gu_pick = {CO_W{1'b0}};
    co_gu_removed = 1'b0;
    gu_any = 1'b0;
    for (t = CO_TRK - 1; t >= 0; t = t - 1) begin
      co_removed[t] = ((co_st_q[t] == C_SEND) || (co_st_q[t] == C_BACKOFF) ||
                       (co_waiting[t] && !co_answered[t] && !(co_to_due && (co_to_pick == t[CO_W-1:0])))) &&
          !((co_link_q[t] < LW[1:0]) && link_en[co_link_q[t]]);
      if ((co_over[t] && (((co_link_q[t] < LW[1:0]) && live[co_link_q[t]]) || co_lost[t])) ||
          co_removed[t]) begin
        co_gu_pick = t[CO_W-1:0];
        co_gu_removed = co_removed[t];
        gu_any = 1'b1;
      end
    end
  end

  assign co_gu_take = gu_any && !log_held[10];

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
        co_sends_q[t] <= {(LIM_W + 1) {1'b0}};
      end
      co_done_q <= {CO_TRK{1'b0}};
      co_writeback_q <= {CO_TRK{1'b0}};
      co_reinit <= {LW{1'b0}};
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
        co_writeback_q[home_fco_trk] <= home_fco_writeback;
        co_link_q[home_fco_trk] <= fco_link;
        co_sends_q[home_fco_trk] <= {(LIM_W + 1) {1'b0}};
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
      if (co_to_take && co_stalled[co_to_pick]) co_sends_q[co_to_pick] <= co_sends_q[co_to_pick] + 1'b1;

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

      // given up, the line dropped
      for (l = 0; l < LW; l = l + 1)
        co_reinit[l] <= co_gu_take && !co_gu_removed && (co_link_q[co_gu_pick] == l[1:0]);
      if (co_gu_take) begin
        co_st_q[co_gu_pick] <= C_IDLE;
        co_done_q[co_gu_pick] <= 1'b1;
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
        co_sends_q[co_pick] <= co_sends_q[co_pick] + 1'b1;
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

  // ARRAYS FOR THE OTHER PARTS
  generate
    for (gf = 0; gf < CO_TRK; gf = gf + 1) begin : g_flat_co_trk
      assign co_st_all[gf*2+:2] = co_st_q[gf];
      assign co_line_all[gf*BL2_LINE_W+:BL2_LINE_W] = co_line_q[gf];
      assign co_seq_all[gf*FB_SEQ_W+:FB_SEQ_W] = co_seq_q[gf];
      assign co_link_all[gf*2+:2] = co_link_q[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign rx_co_trk[gf] = rx_co_trk_all[gf*CO_W+:CO_W];
      assign rx_code[gf] = rx_code_all[gf*4+:4];
    end
  endgenerate

endmodule
