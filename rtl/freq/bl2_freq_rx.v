// Requester receive side: region-2 decode, queries, data tags and fabric data
module bl2_freq_rx #(
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SLICE_ID = 0
) (
    clk,
    rst_n,
    die_id,
    lnk_up,
    freq_dat_ready,
    mux_r1_dlv_beat,
    mux_r1_dlv_data,
    mux_frq_r1_dlv_valid,
    mux_frq_tag_drop,
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_frq_r2_dlv_valid,
    ras_partition,
    fsnp_qry_evt_take,
    live,
    credit_held,
    state_all,
    seq_all,
    line_all,
    target_all,
    pr_valid_all,
    pr_code_all,
    fr_wait_all,
    cr_dsrc_all,
    cr_ddie_all,
    data_wait_all,
    poison_fill_all,
    co_st_all,
    co_line_all,
    co_seq_all,
    co_link_all,
    freq_dat_valid,
    freq_dat_trk,
    freq_dat_pick,
    freq_dat_src_pick,
    freq_dat_src_sel,
    freq_dat_src_beat,
    freq_dat_beat,
    freq_dat_data,
    freq_dat_poison,
    frq_r1_dlv_ready,
    frq_r2_dlv_ready,
    freq_io_dat_valid,
    freq_io_dat_trk,
    freq_qry_evt_valid,
    freq_qry_evt_syndrome,
    freq_qry_evt_lost_n,
    rx_pr,
    rx_fr,
    rx_stray,
    rx_late,
    rx_tag_stray,
    rx_co,
    rx_co_trk_all,
    rx_trk_all,
    rx_code_all,
    rx_flags_all,
    rx_seq_of_all,
    qry_answer,
    dat_sel,
    dat_busy,
    dat_stray,
    dat_trk,
    dat_beat,
    dat_poison,
    pz_fire
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_freq.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [LW-1:0] lnk_up;
  input wire freq_dat_ready;
  input wire [LW-1:0] mux_r1_dlv_beat;
  input wire [LW*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  input wire [LW-1:0] mux_frq_r1_dlv_valid;
  input wire [LW-1:0] mux_frq_tag_drop;
  input wire [LW*3-1:0] mux_r2_dlv_type;
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  input wire [LW-1:0] mux_frq_r2_dlv_valid;
  input wire ras_partition;
  input wire fsnp_qry_evt_take;
  input wire [LW-1:0] live;
  input wire [LW-1:0] credit_held;  // re-init after lost credits, owed data waits for its time-out
  input wire [NTRK*3-1:0] state_all;
  input wire [NTRK*FB_SEQ_W-1:0] seq_all;
  input wire [NTRK*BL2_LINE_W-1:0] line_all;
  input wire [NTRK*LW-1:0] target_all;
  input wire [NTRK*LW-1:0] pr_valid_all;
  input wire [NTRK*(3*LW)-1:0] pr_code_all;
  input wire [NTRK*LW-1:0] fr_wait_all;
  input wire [NTRK*2-1:0] cr_dsrc_all;
  input wire [NTRK*2-1:0] cr_ddie_all;
  input wire [NTRK-1:0] data_wait_all;
  input wire [NTRK-1:0] poison_fill_all;
  input wire [CO_TRK*2-1:0] co_st_all;
  input wire [CO_TRK*BL2_LINE_W-1:0] co_line_all;
  input wire [CO_TRK*FB_SEQ_W-1:0] co_seq_all;
  input wire [CO_TRK*2-1:0] co_link_all;
  output wire freq_dat_valid;
  output wire [TRK_W-1:0] freq_dat_trk;
  output reg [LFC_TRK-1:0] freq_dat_pick;  // its LFC tracker one-hot
  output wire [(LW+1)*LFC_TRK-1:0] freq_dat_src_pick;  // the tracker of each source, links then poisoned fill
  output wire [LW:0] freq_dat_src_sel;  // the source that sends now, at most one
  output wire [LW:0] freq_dat_src_beat;
  output wire freq_dat_beat;
  output wire [BL2_BEAT_W-1:0] freq_dat_data;
  output wire freq_dat_poison;
  output wire [LW-1:0] frq_r1_dlv_ready;
  output wire [LW-1:0] frq_r2_dlv_ready;
  output wire freq_io_dat_valid;
  output wire [IO_W-1:0] freq_io_dat_trk;
  output wire freq_qry_evt_valid;  // query for a request not tracked, logged by the snooper
  output wire [15:0] freq_qry_evt_syndrome;
  output wire [3:0] freq_qry_evt_lost_n;
  output reg [LW-1:0] rx_pr;
  output reg [LW-1:0] rx_fr;
  output reg [LW-1:0] rx_stray;
  output reg [LW-1:0] rx_late;  // partial response with FINAL after its set was combined
  output reg [LW-1:0] rx_tag_stray;
  output reg [LW-1:0] rx_co;  // home's answer to one of this slice's cast-outs
  output wire [LW*CO_W-1:0] rx_co_trk_all;
  output wire [LW*TRK_W-1:0] rx_trk_all;
  output wire [LW*4-1:0] rx_code_all;
  output wire [LW*((RF_W)+1)-1:0] rx_flags_all;
  output wire [LW*FB_SEQ_W-1:0] rx_seq_of_all;
  output wire [LW-1:0] qry_answer;
  output reg [LW-1:0] dat_sel;
  output reg dat_busy;
  output reg [LW-1:0] dat_stray;  // data message with no data tag before it
  output reg [TRK_W-1:0] dat_trk;
  output reg dat_beat;
  output reg dat_poison;
  output wire pz_fire;

  integer t;
  integer l;
  genvar gl;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [2:0] state_q[0:NTRK-1];
  wire [FB_SEQ_W-1:0] seq_q[0:NTRK-1];
  wire [BL2_LINE_W-1:0] line_q[0:NTRK-1];
  wire [LW-1:0] target_q[0:NTRK-1];
  wire [LW-1:0] pr_valid_q[0:NTRK-1];
  wire [3*LW-1:0] pr_code_q[0:NTRK-1];
  wire [LW-1:0] fr_wait_q[0:NTRK-1];
  wire [1:0] cr_dsrc_q[0:NTRK-1];
  wire [1:0] cr_ddie_q[0:NTRK-1];
  wire data_wait_q[0:NTRK-1];
  wire poison_fill_q[0:NTRK-1];
  wire [1:0] co_st_q[0:CO_TRK-1];
  wire [BL2_LINE_W-1:0] co_line_q[0:CO_TRK-1];
  wire [FB_SEQ_W-1:0] co_seq_q[0:CO_TRK-1];
  wire [1:0] co_link_q[0:CO_TRK-1];

  // RECEIVE FIELDS PER LINK
  // Region 2 is always taken. A message for a tracker that is not waiting for it is discarded.
  reg [LW-1:0] rx_tag;
  reg [LW-1:0] rx_match;  // tag, sequence and line bits name an outstanding request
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
      .evt_take(fsnp_qry_evt_take),
      .evt_lost_n(freq_qry_evt_lost_n)
  );
  // Data tags delivered ahead of their data, per link. The queue is as deep as the tag queue of
  // the link multiplexer, which holds region 2 before more tags than that run ahead, because the
  // requester must take every region-2 delivery at once.
  localparam integer DQ_DEPTH = 16;

  // DATA TAGS AND DATA
  // Every code-0 data tag delivered on a link is queued, matched or not, so that the k-th data
  // message still pairs with the k-th tag. Whether the tracker takes the data is decided when the
  // data message arrives, because an IM die may send its tag and data ahead of its own partial
  // response.
  wire [LW-1:0] dq_empty;
  localparam integer DQ_W = TRK_W + 2 + FB_SEQ_W;
  wire [LW*DQ_W-1:0] dq_head;
  reg [LW-1:0] dat_take;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_dtag
      /* verilator lint_off UNUSEDSIGNAL */
      wire dq_full;
      wire [$clog2(DQ_DEPTH+1)-1:0] dq_count;
      /* verilator lint_on UNUSEDSIGNAL */

      bl2_fifo #(
          .DEPTH(DQ_DEPTH),
          .WIDTH(DQ_W),
          .HEAD_REG(1)
      ) u_dq (
          .clk(clk),
          .rst_n(rst_n),
          .push(rx_tag[gl]),
          .wdata({rx_seq_of[gl], rx_match[gl], rx_poison[gl], rx_trk[gl]}),
          .pop(((dat_take[gl] && mux_r1_dlv_beat[gl]) || mux_frq_tag_drop[gl] || !lnk_up[gl]) && !dq_empty[gl]),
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
  // the data after the final responses on region 2. Before the combine, the data of a link is
  // taken only after that link's IM Hit partial response, and waits for it while none has come.
  //
  // The decision is formed for every tracker from its own registers and the head's sequence
  // number, and the queue head then selects one bit of it. No tracker field passes through a
  // multiplexer on the head's tracker number, because the decision leads to the core XI ports.
  reg [LW*NTRK-1:0] dq_at;  // one-hot tracker of each link's queue head
  reg [LW*NTRK-1:0] trk_hold;
  reg [LW*NTRK-1:0] trk_live;
  reg [LW-1:0] dat_live;
  reg [LW-1:0] dat_hold;
  reg [TRK_W-1:0] dq_trk;
  reg trk_current;
  reg [2:0] trk_pr;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      dq_trk = dq_head[l*DQ_W+:TRK_W];
      for (t = 0; t < NTRK; t = t + 1) begin
        dq_at[l*NTRK+t] = (dq_trk == t[TRK_W-1:0]);
        trk_pr = pr_code_q[t][l*3+:3];
        trk_current = (seq_q[t] == dq_head[l*DQ_W+TRK_W+2+:FB_SEQ_W]) && !poison_fill_q[t];
        trk_hold[l*NTRK+t] = trk_current && (state_q[t] == Q_PRESP) && !pr_valid_q[t][l];
        trk_live[l*NTRK+t] = trk_current &&
            (((state_q[t] == Q_PRESP) && pr_valid_q[t][l] &&
              ((trk_pr == PR_IM_HIT_XI) || (trk_pr == PR_IM_HIT))) ||
             ((state_q[t] == Q_OWNED) && data_wait_q[t]));
      end
      dat_hold[l] = dq_head[l*DQ_W+TRK_W+1] && |(dq_at[l*NTRK+:NTRK] & trk_hold[l*NTRK+:NTRK]);
      dat_live[l] = dq_head[l*DQ_W+TRK_W+1] && |(dq_at[l*NTRK+:NTRK] & trk_live[l*NTRK+:NTRK]);
    end
  end

  always @* begin
    dat_sel = {LW{1'b0}};
    dat_take = {LW{1'b0}};
    dat_stray = {LW{1'b0}};
    dat_busy = 1'b0;
    for (l = 0; l < LW; l = l + 1) begin
      if (mux_frq_r1_dlv_valid[l] && dq_empty[l]) begin
        dat_take[l] = 1'b1;
        dat_stray[l] = 1'b1;
      end
      if (mux_frq_r1_dlv_valid[l] && !dq_empty[l] && !dat_hold[l]) begin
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

  // The beat takes a select of its own, without the port's ready, which picks the same link
  // whenever the data is used. The wide data mux then does not load dat_sel, which leads to the
  // LFC's fill slot.
  reg [LW-1:0] dat_data_sel;
  reg dat_data_busy;

  always @* begin
    dat_data_sel = {LW{1'b0}};
    dat_data_busy = 1'b0;
    for (l = 0; l < LW; l = l + 1) begin
      if (mux_frq_r1_dlv_valid[l] && !dq_empty[l] && !dat_hold[l] && dat_live[l] && !dat_data_busy) begin
        dat_data_busy = 1'b1;
        dat_data_sel[l] = 1'b1;
      end
    end
  end

  reg [BL2_BEAT_W-1:0] dat_data;

  // UNREACHABLE HOME AND POISONED FILLS
  // A combine that names the memory of a die with no live link gets a poisoned line instead, made
  // here two beats at a time in cycles the links leave the buffer port free. So does an IM source
  // whose data timed out. Beat 1 goes to the tracker that took beat 0.
  localparam integer PZ_LEVELS = (NTRK > 1) ? $clog2(NTRK) : 1;
  reg [NTRK-1:0] want_poison;
  reg [NTRK-1:0] pz_below;  // a lower tracker wants one
  reg [TRK_W-1:0] pz_first;
  reg [TRK_W-1:0] pz_first_tag;
  reg pz_first_io;
  reg pz_first_any;
  reg pz_beat_q;
  reg [TRK_W-1:0] pz_trk_q;
  reg [1:0] pz_link;
  integer level;

  // The lowest tracker that wants a poisoned line goes first. It is found by a prefix OR in
  // log2(NTRK) levels, because a priority chain through every tracker would lead to the fill
  // slot and the core XI ports.
  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      pz_link = link_of_die(cr_ddie_q[t], die_id);
      want_poison[t] = (state_q[t] == Q_OWNED) && data_wait_q[t] && (poison_fill_q[t] ||
          ((cr_dsrc_q[t] == DSRC_MEMORY) && ((pz_link >= LW[1:0]) || (!live[pz_link] && !credit_held[pz_link]))));
    end
    pz_below = want_poison << 1;
    for (level = 0; level < PZ_LEVELS; level = level + 1) begin
      for (t = NTRK - 1; t >= 0; t = t - 1) begin
        if (t >= (1 << level)) pz_below[t] = pz_below[t] | pz_below[t-(1<<level)];
      end
    end
    pz_first = {TRK_W{1'b0}};
    pz_first_tag = {TRK_W{1'b0}};
    pz_first_io = 1'b0;
    for (t = 0; t < NTRK; t = t + 1) begin
      if (want_poison[t] && !pz_below[t]) begin
        pz_first = pz_first | t[TRK_W-1:0];
        pz_first_tag = pz_first_tag | tag_of_index(t[TRK_W-1:0]);
        pz_first_io = pz_first_io || (t >= LFC_TRK);
      end
    end
    pz_first_any = |want_poison;
  end

  wire [TRK_W-1:0] pz_pick = pz_beat_q ? pz_trk_q : pz_first;
  wire [TRK_W-1:0] pz_tag = pz_beat_q ? tag_of_index(pz_trk_q) : pz_first_tag;
  wire pz_io = pz_beat_q ? (pz_trk_q >= LFC_TRK[TRK_W-1:0]) : pz_first_io;
  wire pz_any = pz_beat_q ? want_poison[pz_trk_q] : pz_first_any;
  assign pz_fire = pz_any && !dat_busy && freq_dat_ready;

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

  // Each head's port fields are formed from its register, ahead of the select.
  reg [LW*TRK_W-1:0] dq_tag;
  reg [LW-1:0] dq_io;
  reg [LW-1:0] dq_part;
  reg [NTRK-1:0] trk_part;
  reg [TRK_W-1:0] dat_tag;
  reg dat_io;
  reg dat_part;

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      trk_part[t] = (state_q[t] == Q_OWNED) && (cr_dsrc_q[t] == DSRC_MEMORY);
    end
    for (l = 0; l < LW; l = l + 1) begin
      dq_tag[l*TRK_W+:TRK_W] = tag_of_index(dq_head[l*DQ_W+:TRK_W]);
      dq_io[l] = (dq_head[l*DQ_W+:TRK_W] >= LFC_TRK[TRK_W-1:0]);
      dq_part[l] = |(dq_at[l*NTRK+:NTRK] & trk_part);
    end
  end

  // DATA SELECT
  // At most one of dat_sel and pz_fire is set, so the fields are ORed. The LFC tracker goes out
  // one-hot as well, from each head's decode and the poisoned fill's pick, so that the LFC's
  // return select does not wait for a decode of the number.
  reg [LFC_TRK-1:0] pz_hot;

  always @* begin
    for (t = 0; t < LFC_TRK; t = t + 1) begin
      pz_hot[t] = pz_beat_q ? (pz_trk_q == t[TRK_W-1:0]) : (want_poison[t] && !pz_below[t]);
    end
    freq_dat_pick = {LFC_TRK{pz_fire}} & pz_hot;
    for (l = 0; l < LW; l = l + 1) begin
      freq_dat_pick = freq_dat_pick | ({LFC_TRK{dat_sel[l]}} & dq_at[l*NTRK+:LFC_TRK]);
    end
  end

  // The same pick before its select, so that the LFC can form each source's fill slot takes
  // from the heads while the select is still on its way.
  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_src_pick
      assign freq_dat_src_pick[gl*LFC_TRK+:LFC_TRK] = dq_at[gl*NTRK+:LFC_TRK];
    end
  endgenerate
  assign freq_dat_src_pick[LW*LFC_TRK+:LFC_TRK] = pz_hot;
  assign freq_dat_src_sel = {pz_fire, dat_sel};
  assign freq_dat_src_beat = {pz_beat_q, mux_r1_dlv_beat};

  always @* begin
    dat_trk = {TRK_W{pz_fire}} & pz_pick;
    dat_tag = {TRK_W{pz_fire}} & pz_tag;
    dat_io = pz_fire && pz_io;
    dat_part = 1'b0;
    dat_beat = pz_fire && pz_beat_q;
    dat_data = {BL2_BEAT_W{1'b0}};
    dat_poison = pz_fire;
    for (l = 0; l < LW; l = l + 1) begin
      dat_trk = dat_trk | ({TRK_W{dat_sel[l]}} & dq_head[l*DQ_W+:TRK_W]);
      dat_tag = dat_tag | ({TRK_W{dat_sel[l]}} & dq_tag[l*TRK_W+:TRK_W]);
      dat_io = dat_io || (dat_sel[l] && dq_io[l]);
      dat_part = dat_part || (dat_sel[l] && dq_part[l]);
      dat_beat = dat_beat || (dat_sel[l] && mux_r1_dlv_beat[l]);
      dat_data = dat_data | ({BL2_BEAT_W{dat_data_sel[l]}} & mux_r1_dlv_data[l*BL2_BEAT_W+:BL2_BEAT_W]);
      dat_poison = dat_poison || (dat_sel[l] && dq_head[l*DQ_W+TRK_W]);
    end
  end

  assign freq_dat_valid = (dat_busy || pz_fire) && !dat_io;
  assign freq_io_dat_valid = (dat_busy || pz_fire) && dat_io;
  assign freq_io_dat_trk = dat_trk[IO_W-1:0] - LFC_TRK[IO_W-1:0];
  assign freq_dat_trk = dat_tag;
  assign freq_dat_beat = dat_beat;
  assign freq_dat_data = dat_data;
  // Memory data that arrives while the die is partitioned is poisoned and not logged, because
  // the fatal link-down event already stands for it.
  wire part_poison = ras_partition && dat_part;

  assign freq_dat_poison = dat_poison || part_poison;

  // ARRAYS FOR THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign rx_co_trk_all[gf*CO_W+:CO_W] = rx_co_trk[gf];
      assign rx_trk_all[gf*TRK_W+:TRK_W] = rx_trk[gf];
      assign rx_code_all[gf*4+:4] = rx_code[gf];
      assign rx_flags_all[gf*((RF_W)+1)+:(RF_W)+1] = rx_flags[gf];
      assign rx_seq_of_all[gf*FB_SEQ_W+:FB_SEQ_W] = rx_seq_of[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_flat_ntrk
      assign state_q[gf] = state_all[gf*3+:3];
      assign seq_q[gf] = seq_all[gf*FB_SEQ_W+:FB_SEQ_W];
      assign line_q[gf] = line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign target_q[gf] = target_all[gf*LW+:LW];
      assign pr_valid_q[gf] = pr_valid_all[gf*LW+:LW];
      assign pr_code_q[gf] = pr_code_all[gf*(3*LW)+:3*LW];
      assign fr_wait_q[gf] = fr_wait_all[gf*LW+:LW];
      assign cr_dsrc_q[gf] = cr_dsrc_all[gf*2+:2];
      assign cr_ddie_q[gf] = cr_ddie_all[gf*2+:2];
      assign data_wait_q[gf] = data_wait_all[gf];
      assign poison_fill_q[gf] = poison_fill_all[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < CO_TRK; gf = gf + 1) begin : g_flat_co_trk
      assign co_st_q[gf] = co_st_all[gf*2+:2];
      assign co_line_q[gf] = co_line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign co_seq_q[gf] = co_seq_all[gf*FB_SEQ_W+:FB_SEQ_W];
      assign co_link_q[gf] = co_link_all[gf*2+:2];
    end
  endgenerate

endmodule
