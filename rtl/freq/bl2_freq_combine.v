// Requester combine of partial responses, and go and reject to the LFC
module bl2_freq_combine #(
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
    ras_reject_limit,
    fsnp_lost_valid,
    fsnp_lost_trk,
    live,
    state_all,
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
    fr_wait_all,
    ro_xi_all,
    go_wait_all,
    data_wait_all,
    rej_kind_all,
    rej_count_all,
    backoff_all,
    fill_all,
    fab_data_all,
    upgrade_all,
    presp_out_all,
    fv_all,
    fv_may_send,
    log_held,
    freq_go_valid,
    freq_go_trk,
    freq_go_fill,
    freq_go_data,
    freq_rej_valid,
    freq_rej_trk,
    freq_rej_kind,
    freq_io_go_valid,
    freq_io_go_trk,
    freq_io_go_data,
    freq_io_rej_valid,
    freq_io_rej_trk,
    freq_io_rej_kind,
    fv_rej_valid,
    fv_rej_trk,
    want_combine,
    cb,
    combine_grant,
    cb_fire,
    cb_bad,
    cb_gone,
    cb_link,
    cb_bad_link,
    cb_code,
    cb_dsrc,
    cb_ddie,
    cb_flags,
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
    rej_any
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
  input wire [LIM_W-1:0] ras_reject_limit;
  input wire fsnp_lost_valid;
  input wire [TRK_W-1:0] fsnp_lost_trk;
  input wire [LW-1:0] live;
  input wire [NTRK*3-1:0] state_all;
  input wire [NTRK*3-1:0] cmd_all;
  input wire [NTRK*BL2_LINE_W-1:0] line_all;
  input wire [NTRK-1:0] local_im_all;
  input wire [NTRK-1:0] lost_all;
  input wire [NTRK-1:0] abort_all;
  input wire [NTRK*2-1:0] dup_link_all;
  input wire [NTRK*2-1:0] im_link_all;
  input wire [NTRK*LW-1:0] target_all;
  input wire [NTRK*LW-1:0] pr_valid_all;
  input wire [NTRK*(3*LW)-1:0] pr_code_all;
  input wire [NTRK*(RF_W*LW)-1:0] pr_flag_all;
  input wire [NTRK*LW-1:0] fr_wait_all;
  input wire [NTRK*LW-1:0] ro_xi_all;
  input wire [NTRK-1:0] go_wait_all;
  input wire [NTRK-1:0] data_wait_all;
  input wire [NTRK*2-1:0] rej_kind_all;
  input wire [NTRK*LIM_W-1:0] rej_count_all;
  input wire [NTRK*LIM_W-1:0] backoff_all;
  input wire [NTRK*3-1:0] fill_all;
  input wire [NTRK-1:0] fab_data_all;
  input wire [NTRK-1:0] upgrade_all;
  input wire [NTRK-1:0] presp_out_all;
  input wire [NTRK-1:0] fv_all;
  input wire [NTRK-1:0] fv_may_send;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [9:0] log_held;  // only the kinds raised here are read
  /* verilator lint_on UNUSEDSIGNAL */
  output reg freq_go_valid;
  output reg [TRK_W-1:0] freq_go_trk;
  output reg [2:0] freq_go_fill;
  output reg freq_go_data;
  output reg freq_rej_valid;
  output reg [TRK_W-1:0] freq_rej_trk;
  output reg [1:0] freq_rej_kind;
  output reg freq_io_go_valid;
  output reg [IO_W-1:0] freq_io_go_trk;
  output reg freq_io_go_data;
  output reg freq_io_rej_valid;
  output reg [IO_W-1:0] freq_io_rej_trk;
  output reg [1:0] freq_io_rej_kind;
  output wire fv_rej_valid;
  output wire [TRK_W-1:0] fv_rej_trk;
  output reg [NTRK-1:0] want_combine;
  output reg [TRK_W-1:0] cb;
  output wire [NTRK-1:0] combine_grant;  // one-hot cb
  output wire cb_fire;
  output reg cb_bad;  // inconsistent set
  output reg cb_gone;  // a target went down before answering
  output reg [1:0] cb_link;  // first missing target, or else the first that answered
  output reg [1:0] cb_bad_link;  // the die an inconsistent set names
  output reg [3:0] cb_code;  // the combining tracker's own decision
  output reg [1:0] cb_dsrc;
  output reg [1:0] cb_ddie;
  output reg [RF_W-1:0] cb_flags;
  output wire [NTRK*4-1:0] cb_code_all;  // every tracker's own decision
  output wire [NTRK*2-1:0] cb_dsrc_all;
  output wire [NTRK*2-1:0] cb_ddie_all;
  output wire [NTRK*RF_W-1:0] cb_flags_all;
  output wire [NTRK-1:0] cb_reject_all;
  output wire [NTRK*LW-1:0] cb_ro_xi_all;
  output wire [NTRK*3-1:0] cb_fill_all;
  output wire [NTRK*2-1:0] cb_rej_link_all;
  output reg [TRK_W-1:0] go_pick;
  output reg [TRK_W-1:0] rej_pick;
  output reg go_any;
  output wire go_now;  // this cycle's combine is told go
  output reg rej_any;

  integer t;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [2:0] state_q[0:NTRK-1];
  wire [2:0] cmd_q[0:NTRK-1];
  wire [BL2_LINE_W-1:0] line_q[0:NTRK-1];
  wire local_im_q[0:NTRK-1];
  wire lost_q[0:NTRK-1];
  wire abort_q[0:NTRK-1];
  wire [1:0] dup_link_q[0:NTRK-1];
  wire [1:0] im_link_q[0:NTRK-1];
  wire [LW-1:0] target_q[0:NTRK-1];
  wire [LW-1:0] pr_valid_q[0:NTRK-1];
  wire [3*LW-1:0] pr_code_q[0:NTRK-1];
  wire [RF_W*LW-1:0] pr_flag_q[0:NTRK-1];
  wire [LW-1:0] fr_wait_q[0:NTRK-1];
  wire [LW-1:0] ro_xi_q[0:NTRK-1];
  wire go_wait_q[0:NTRK-1];
  wire data_wait_q[0:NTRK-1];
  wire [1:0] rej_kind_q[0:NTRK-1];
  wire [LIM_W-1:0] rej_count_q[0:NTRK-1];
  wire [LIM_W-1:0] backoff_q[0:NTRK-1];
  wire [2:0] fill_q[0:NTRK-1];
  wire fab_data_q[0:NTRK-1];
  wire upgrade_q[0:NTRK-1];
  wire presp_out_q[0:NTRK-1];
  wire fv_q[0:NTRK-1];

  // COMBINE
  // A tracker whose every target has answered, whose missing target has gone down, or whose
  // TO_PRESP has expired, combines. One tracker combines per cycle.
  assign cb_fire = (want_combine != {NTRK{1'b0}}) && !log_held[2];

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

  // DECISION OF EVERY TRACKER
  // Every tracker works out its own combined response from its own registers, in parallel with
  // the combine arbiter, and takes it by its own grant bit. A decision made after the pick put
  // the arbiter, the pick's multiplexers and the decision in series in front of the updates of
  // every tracker, which did not fit in the clock.
  wire [NTRK-1:0] bad_all;
  wire [NTRK-1:0] gone_all;
  wire [NTRK*2-1:0] link_all;
  wire [NTRK*2-1:0] bad_link_all;
  wire [NTRK-1:0] fv_rej_want;
  wire [NTRK-1:0] go_want;  // told go in the combine's own cycle
  wire [NTRK-1:0] fab_data_want;

  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_decide
      // A lost mark from the snooper's pass of the cycle before takes effect in a combine of
      // this cycle, because lost_q is written only at its end.
      wire lost_now = fsnp_lost_valid && (fsnp_lost_trk == gf[TRK_W-1:0]);
      reg [3:0] code;
      reg [1:0] dsrc;
      reg [1:0] ddie;
      reg [RF_W-1:0] flags;
      reg reject;
      reg bad;
      reg gone;
      reg [LW-1:0] ro_xi;
      reg [1:0] link;
      reg [1:0] bad_link;
      reg [2:0] fill;
      reg [1:0] rej_link;
      reg [2:0] best;
      reg [1:0] im_count;
      reg im_rej;
      reg mm_rej;
      reg [2:0] pr;
      reg [1:0] home;
      reg bad_local;  // Local IM Hit from another die
      reg bad_mm;  // MM Reject from a die that is not the home
      reg [1:0] local_link;
      reg [1:0] mm_link;
      reg [1:0] im_link;
      integer dl;

      always @* begin
        home = home_of(line_q[gf], ras_home_shift, ras_home_map);
        best = local_im_q[gf] ? PR_LOCAL_IM : PR_MISS;
        im_count = 2'd0;
        im_rej = 1'b0;
        mm_rej = 1'b0;
        bad = abort_q[gf];
        gone = 1'b0;
        link = 2'd0;
        ro_xi = {LW{1'b0}};
        for (dl = LW - 1; dl >= 0; dl = dl - 1) begin
          if (target_q[gf][dl] && pr_valid_q[gf][dl]) link = dl[1:0];
        end
        for (dl = LW - 1; dl >= 0; dl = dl - 1) begin
          if (target_q[gf][dl] && !pr_valid_q[gf][dl]) link = dl[1:0];
        end
        ddie = home;
        flags = {RF_W{1'b0}};
        bad_local = 1'b0;
        bad_mm = 1'b0;
        local_link = 2'd0;
        mm_link = 2'd0;
        im_link = 2'd0;
        for (dl = LW - 1; dl >= 0; dl = dl - 1) begin
          pr = pr_code_q[gf][dl*3+:3];
          if (target_q[gf][dl] && pr_valid_q[gf][dl]) begin
            if (pr == PR_LOCAL_IM) begin
              bad_local = 1'b1;
              local_link = dl[1:0];
            end
            if ((pr == PR_MM_REJ) && (die_of_link(dl[1:0], die_id) != home)) begin
              bad_mm = 1'b1;
              mm_link = dl[1:0];
            end
            if ((pr == PR_IM_HIT_XI) || (pr == PR_IM_HIT)) im_link = dl[1:0];
          end
        end
        for (dl = 0; dl < LW; dl = dl + 1) begin
          pr = pr_code_q[gf][dl*3+:3];
          if (target_q[gf][dl] && !pr_valid_q[gf][dl]) gone = 1'b1;
          if (target_q[gf][dl] && pr_valid_q[gf][dl]) begin
            if ((pr == PR_IM_HIT_XI) || (pr == PR_IM_HIT)) begin
              im_count = im_count + 2'd1;
              ddie = die_of_link(dl[1:0], die_id);
              flags = pr_flag_q[gf][dl*RF_W+:RF_W];
            end
            if (pr == PR_IM_REJ) im_rej = 1'b1;
            if (pr == PR_MM_REJ) begin
              mm_rej = 1'b1;
              if (die_of_link(dl[1:0], die_id) != home) bad = 1'b1;
            end
            if (pr == PR_LOCAL_IM) bad = 1'b1;
            if (pr == PR_RO_HIT_XI) ro_xi[dl] = 1'b1;
            if (pr < best) best = pr;
          end
        end
        if (im_count > 2'd1) bad = 1'b1;
        if ((im_count != 2'd0) && local_im_q[gf]) bad = 1'b1;

        // The die whose answer made the set inconsistent, in the specification's order
        if (abort_q[gf]) bad_link = dup_link_q[gf];
        else if (bad_local) bad_link = local_link;
        else if (bad_mm) bad_link = mm_link;
        else if (im_count > 2'd1) bad_link = im_link_q[gf];
        else bad_link = im_link;

        flags[RF_FV] = fv_q[gf];
        if (bad || gone || presp_out_q[gf]) code = CR_ABORT;
        else if (im_rej || lost_q[gf] || lost_now) code = CR_IM_REJ;
        else if (mm_rej) code = CR_MM_REJ;
        else code = {1'b0, best};
        reject = (code == CR_ABORT) || (code == CR_IM_REJ) || (code == CR_MM_REJ);

        // The requester's own Local IM Hit makes it the source even below an RO Hit.
        if (reject) dsrc = DSRC_NONE;
        else if ((code == CR_IM_HIT_XI) || (code == CR_IM_HIT)) dsrc = DSRC_IM_DIE;
        else if (local_im_q[gf]) dsrc = DSRC_REQUESTER;
        else dsrc = DSRC_MEMORY;
        if (dsrc == DSRC_REQUESTER) ddie = die_id;

        // fill kind of the requester's directory entry after a non-reject combine
        case (code)
          CR_IM_HIT_XI, CR_IM_HIT: fill = flags[RF_CH] ? FK_MASTER_CH : FK_MASTER;
          CR_RO_HIT_XI, CR_RO_HIT: fill = FK_SHARED;
          default: fill = FK_ALONE;
        endcase
        if ((cmd_q[gf] == FC_READ_CEX) && flags[RF_LC] && (dsrc == DSRC_IM_DIE)) fill = FK_CEX_LC;
        // An upgrade keeps its own data, since every read-only copy holds the same bytes, and
        // takes only CH from the old master.
        if (upgrade_q[gf]) fill = flags[RF_CH] ? FK_UPGRADE_CH : FK_UPGRADE;

        // lowest link that answered a reject, named by the reject limit event
        rej_link = 2'd3;
        for (dl = LW - 1; dl >= 0; dl = dl - 1) begin
          if (target_q[gf][dl] && pr_valid_q[gf][dl] &&
              ((pr_code_q[gf][dl*3+:3] == PR_IM_REJ) || (pr_code_q[gf][dl*3+:3] == PR_MM_REJ))) begin
            rej_link = dl[1:0];
          end
        end
      end

      assign cb_code_all[gf*4+:4] = code;
      assign cb_dsrc_all[gf*2+:2] = dsrc;
      assign cb_ddie_all[gf*2+:2] = ddie;
      assign cb_flags_all[gf*RF_W+:RF_W] = flags;
      assign cb_reject_all[gf] = reject;
      assign bad_all[gf] = bad;
      assign gone_all[gf] = gone;
      assign cb_ro_xi_all[gf*LW+:LW] = ro_xi;
      assign link_all[gf*2+:2] = link;
      assign bad_link_all[gf*2+:2] = bad_link;
      assign cb_fill_all[gf*3+:3] = fill;
      assign cb_rej_link_all[gf*2+:2] = rej_link;
      assign fv_rej_want[gf] = reject && (cmd_q[gf] != FC_PREFETCH) &&
          (rej_count_q[gf] < ras_reject_limit);
      assign go_want[gf] = !reject && !upgrade_q[gf] &&
          (!is_exclusive(cmd_q[gf]) || ((ro_xi & live) == {LW{1'b0}}));
      assign fab_data_want[gf] = (dsrc == DSRC_IM_DIE) || ((dsrc == DSRC_MEMORY) && (ddie != die_id));
    end
  endgenerate

  // The combining tracker's decision for the event log, the direct send and the go of the
  // combine's own cycle, selected by the one-hot grant
  reg [2:0] cb_fill;

  always @* begin
    cb_bad = 1'b0;
    cb_gone = 1'b0;
    cb_link = 2'd0;
    cb_bad_link = 2'd0;
    cb_code = 4'd0;
    cb_dsrc = 2'd0;
    cb_ddie = 2'd0;
    cb_flags = {RF_W{1'b0}};
    cb_fill = 3'd0;
    for (t = 0; t < NTRK; t = t + 1) begin
      cb_code = cb_code | ({4{combine_grant[t]}} & cb_code_all[t*4+:4]);
      cb_dsrc = cb_dsrc | ({2{combine_grant[t]}} & cb_dsrc_all[t*2+:2]);
      cb_ddie = cb_ddie | ({2{combine_grant[t]}} & cb_ddie_all[t*2+:2]);
      cb_flags = cb_flags | ({RF_W{combine_grant[t]}} & cb_flags_all[t*RF_W+:RF_W]);
      cb_fill = cb_fill | ({3{combine_grant[t]}} & cb_fill_all[t*3+:3]);
      cb_bad = cb_bad | (combine_grant[t] & bad_all[t]);
      cb_gone = cb_gone | (combine_grant[t] & gone_all[t]);
      cb_link = cb_link | ({2{combine_grant[t]}} & link_all[t*2+:2]);
      cb_bad_link = cb_bad_link | ({2{combine_grant[t]}} & bad_link_all[t*2+:2]);
    end
  end

  assign fv_rej_valid = cb_fire && ((combine_grant & fv_rej_want) != {NTRK{1'b0}});
  assign fv_rej_trk = cb;

  // GO AND REJECT TO THE LFC
  // The LFC hears at most one of each per cycle. An exclusive grant waits for the final
  // responses of the dies that answered RO Hit and XI Sent. A non-reject combine that waits for
  // none is told go in its own cycle when no older go is due. That go is kept apart from go_any,
  // which the data time-out reads, so that the combine does not lengthen the time-out's path.
  reg [NTRK-1:0] want_go;
  reg [NTRK-1:0] want_rej;
  wire cb_go = cb_fire && ((combine_grant & go_want) != {NTRK{1'b0}});
  wire cb_fab_data = ((combine_grant & fab_data_want) != {NTRK{1'b0}});
  assign go_now = !go_any && cb_go;
  wire [TRK_W-1:0] go_trk = go_now ? cb : go_pick;
  wire go_io = (go_trk >= LFC_TRK[TRK_W-1:0]);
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
      freq_go_valid <= (go_any || go_now) && !go_io;
      freq_go_trk <= go_trk;
      freq_go_fill <= go_now ? cb_fill : fill_q[go_pick];
      freq_go_data <= go_now ? cb_fab_data : fab_data_q[go_pick];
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
      freq_io_go_valid <= (go_any || go_now) && go_io;
      freq_io_go_trk <= go_trk[IO_W-1:0] - LFC_TRK[IO_W-1:0];
      freq_io_go_data <= go_now ? cb_fab_data : fab_data_q[go_pick];
      freq_io_rej_valid <= rej_any && rej_io;
      freq_io_rej_trk <= rej_pick[IO_W-1:0] - LFC_TRK[IO_W-1:0];
      freq_io_rej_kind <= rej_kind_q[rej_pick];
    end
  end

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < NTRK; gf = gf + 1) begin : g_flat_ntrk
      assign state_q[gf] = state_all[gf*3+:3];
      assign cmd_q[gf] = cmd_all[gf*3+:3];
      assign line_q[gf] = line_all[gf*BL2_LINE_W+:BL2_LINE_W];
      assign local_im_q[gf] = local_im_all[gf];
      assign lost_q[gf] = lost_all[gf];
      assign abort_q[gf] = abort_all[gf];
      assign dup_link_q[gf] = dup_link_all[gf*2+:2];
      assign im_link_q[gf] = im_link_all[gf*2+:2];
      assign target_q[gf] = target_all[gf*LW+:LW];
      assign pr_valid_q[gf] = pr_valid_all[gf*LW+:LW];
      assign pr_code_q[gf] = pr_code_all[gf*(3*LW)+:3*LW];
      assign pr_flag_q[gf] = pr_flag_all[gf*(RF_W*LW)+:RF_W*LW];
      assign fr_wait_q[gf] = fr_wait_all[gf*LW+:LW];
      assign ro_xi_q[gf] = ro_xi_all[gf*LW+:LW];
      assign go_wait_q[gf] = go_wait_all[gf];
      assign data_wait_q[gf] = data_wait_all[gf];
      assign rej_kind_q[gf] = rej_kind_all[gf*2+:2];
      assign rej_count_q[gf] = rej_count_all[gf*LIM_W+:LIM_W];
      assign backoff_q[gf] = backoff_all[gf*LIM_W+:LIM_W];
      assign fill_q[gf] = fill_all[gf*3+:3];
      assign fab_data_q[gf] = fab_data_all[gf];
      assign upgrade_q[gf] = upgrade_all[gf];
      assign presp_out_q[gf] = presp_out_all[gf];
      assign fv_q[gf] = fv_all[gf];
    end
  endgenerate

endmodule
