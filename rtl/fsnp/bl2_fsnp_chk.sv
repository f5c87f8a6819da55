// Assertions on the snooper, bound to every bl2_fsnp
module bl2_fsnp_chk #(
    parameter integer LW = 3,
    parameter integer SNP_TRK = 16,
    parameter integer LINE_W = 42,
    parameter integer OUT_DEPTH = 8,
    parameter integer OUT_W = 67
) (
    input wire clk,
    input wire rst_n,
    input wire [LW-1:0] snp_r1_valid,
    input wire [LW*256-1:0] snp_r1_data,
    input wire [LW-1:0] mux_snp_r1_ready,
    input wire [LW-1:0] lnk_up,
    input wire [LW*3-1:0] lnk_up_copies,  // the other parts' copies of lnk_up
    input wire res_flight,  // a snoop-queue pass result
    input wire [2:0] res_flight_slot,
    input wire [2:0] res_slot_q,  // the oldest slot in flight
    input wire res_entry_same,  // the early read of the result's entry matches its slot
    input wire [LW-1:0] snp_r2_valid,
    input wire [LW-1:0] snp_r1_dlv_ready,
    input wire [LW-1:0] snp_r2_dlv_ready,
    input wire fsnp_pass_valid,
    input wire fsnp_rd_valid,
    input wire fsnp_xi_valid,
    input wire xi_job_ready_snp,
    input wire [5:0] fsnp_xi_trk,
    input wire fsnp_lost_valid,
    input wire [LW-1:0] out_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [LW*OUT_W-1:0] out_wdata_all,  // region-2 type over the payload
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [LW-1:0] out_full,
    input wire sq_pop,
    input wire sq_drop,
    input wire [1:0] sq_head_link,
    input wire [17:0] sq_head_key,  // rtag over seq
    input wire [3:0] inflight_q,
    input wire [SNP_TRK-1:0] fsnp_act_valid,
    input wire [SNP_TRK*LINE_W-1:0] fsnp_act_line,
    input wire pass_read_p6,
    input wire pipe_dat_valid,
    input wire [2:0] pipe_dat_class,
    input wire pipe_dat_queue,  // a snoop-queue pass, not a tracker's
    input wire pipe_dat_beat,
    input wire queue_grant,
    input wire stray_abort,
    input wire [1:0] abort_link,
    input wire [17:0] abort_key,  // rtag over seq
    input wire take_trk,
    input wire [1:0] res_link,
    input wire [17:0] res_key,
    input wire [SNP_TRK*4-1:0] tst_all,
    input wire [SNP_TRK*2-1:0] t_link_all,
    input wire [SNP_TRK*10-1:0] t_rtag_all,
    input wire [SNP_TRK*8-1:0] t_seq_all,
    input wire [$clog2(SNP_TRK)-1:0] take_idx,
    input wire take_found_same,  // the take's role, XIs and flags agree with the answer
    input wire [SNP_TRK-1:0] trk_idle
);

  `include "bl2_pass.vh"
  `include "bl2_fabric.vh"

  // PUSHED REGION-2 MESSAGES
  // Type and rtag over seq of the message each link's output queue takes, for the checks below
  localparam integer KEY_W = FB_RTAG_W + FB_SEQ_W;
  wire [2:0] push_kind[LW];
  wire [KEY_W-1:0] push_key[LW];

  for (genvar l = 0; l < LW; l++) begin : g_push
    assign push_kind[l] = out_wdata_all[l*OUT_W+R2_PAY_W+:3];
    assign push_key[l] = {out_wdata_all[l*OUT_W+B2_RTAG_LSB+:FB_RTAG_W], out_wdata_all[l*OUT_W+B2_SEQ_LSB+:FB_SEQ_W]};
  end

  // DEFINED HANDSHAKES
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({snp_r1_valid, snp_r2_valid, snp_r1_dlv_ready, snp_r2_dlv_ready,
                                fsnp_pass_valid, fsnp_rd_valid, fsnp_xi_valid, fsnp_lost_valid}))
  else $error("bl2_fsnp: unknown handshake output");

  // DATA AND RESPONSES
  for (genvar l = 0; l < LW; l++) begin : g_link
    // A link that goes down drops the beat.
    a_r1_held_up :
    assert property (@(posedge clk) disable iff (!rst_n)
                     snp_r1_valid[l] && !mux_snp_r1_ready[l] && lnk_up[l] |=> !lnk_up[l] ||
                     (snp_r1_valid[l] && $stable(snp_r1_data[l*256+:256])))
    else $error("bl2_fsnp: data beat on link %0d withdrawn or changed before it was taken", l);

    // The room count keeps a queue from taking a message it has no entry for.
    a_out_room :
    assert property (@(posedge clk) disable iff (!rst_n) out_push[l] |-> !out_full[l])
    else $error("bl2_fsnp: region-2 message queued on link %0d while its queue is full", l);
  end

  // Snoop-queue passes in flight never exceed P0 to P4.
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 4'd5)
  else $error("bl2_fsnp: %0d snoop-queue passes in flight", inflight_q);

  a_xi_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fsnp_xi_valid && !xi_job_ready_snp |=> fsnp_xi_valid && $stable(fsnp_xi_trk))
  else $error("bl2_fsnp: XI job withdrawn before it was taken");

  // A snoop-pass read that a tracker kept delivers both beats from that pass.
  a_pass_read_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_read_p6 |-> pipe_dat_valid && (pipe_dat_class == PC_SNOOP) && pipe_dat_queue &&
                   !pipe_dat_beat ##1 pipe_dat_valid && (pipe_dat_class == PC_SNOOP) && pipe_dat_queue &&
                   pipe_dat_beat)
  else $error("bl2_fsnp: a kept snoop-pass read did not deliver its two beats");

  // DROPPED SNOOPS
  // The last snoop dropped on each link is kept until a snoop of its rtag is next taken, and no
  // partial response may name it meanwhile.
  logic [LW-1:0] dropped_valid;
  logic [17:0] dropped_key[LW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_valid <= '0;
    end else begin
      for (int l = 0; l < LW; l++) begin
        if (sq_drop && (sq_head_link == 2'(l))) begin
          dropped_valid[l] <= 1'b1;
          dropped_key[l] <= sq_head_key;
        end else if (sq_pop && (sq_head_link == 2'(l)) && (sq_head_key[17:8] == dropped_key[l][17:8])) begin
          dropped_valid[l] <= 1'b0;
        end
      end
    end
  end

  for (genvar l = 0; l < LW; l++) begin : g_dropped
    a_dropped_no_presp :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_push[l] && (push_kind[l] == R2_PRESP) && dropped_valid[l] |->
                     push_key[l] != dropped_key[l])
    else $error("bl2_fsnp: partial response on link %0d for a snoop dropped after its ABORT", l);
  end

  // ABORTS ANSWERED UNTRACKED
  // An ABORT answered with a final response while no snoop tracker holds its snoop ends that
  // snoop here, whether it is queued, in its pass or already answered final. Its partial
  // response, data tag or tracker afterwards would follow the final response, so each link
  // keeps its last KEEP such ABORTs until a newer broadcast of the rtag is taken for a pass.
  localparam integer KEEP = 4;
  logic abort_held;
  logic [KEEP-1:0] kept_valid[LW];
  logic [17:0] kept_key[LW][KEEP];
  logic [$clog2(KEEP)-1:0] kept_next[LW];

  always_comb begin
    abort_held = 1'b0;
    for (int i = 0; i < SNP_TRK; i++) begin
      if ((tst_all[i*4+:4] != 4'd0) && (t_link_all[i*2+:2] == abort_link) &&
          ({t_rtag_all[i*10+:10], t_seq_all[i*8+:8]} == abort_key))
        abort_held = 1'b1;
    end
  end

  wire abort_untracked = stray_abort && !abort_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LW; l++) begin
        kept_valid[l] <= '0;
        kept_next[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LW; l++) begin
        for (int k = 0; k < KEEP; k++) begin
          if (!lnk_up[l]) kept_valid[l][k] <= 1'b0;
          else if (queue_grant && (sq_head_link == 2'(l)) && (sq_head_key[17:8] == kept_key[l][k][17:8]) &&
                   (sq_head_key[7:0] != kept_key[l][k][7:0]))
            kept_valid[l][k] <= 1'b0;
        end
        if (abort_untracked && (abort_link == 2'(l)) && lnk_up[l]) begin
          kept_valid[l][kept_next[l]] <= 1'b1;
          kept_key[l][kept_next[l]] <= abort_key;
          kept_next[l] <= kept_next[l] + 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < LW; l++) begin : g_aborted
    logic push_kept;
    logic take_kept;

    always_comb begin
      push_kept = abort_untracked && (abort_link == 2'(l)) && (push_key[l] == abort_key);
      take_kept = abort_untracked && (abort_link == 2'(l)) && (res_key == abort_key);
      for (int k = 0; k < KEEP; k++) begin
        if (kept_valid[l][k] && (kept_key[l][k] == push_key[l])) push_kept = 1'b1;
        if (kept_valid[l][k] && (kept_key[l][k] == res_key)) take_kept = 1'b1;
      end
    end

    a_aborted_no_presp :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_push[l] && ((push_kind[l] == R2_PRESP) || (push_kind[l] == R2_DTAG)) |-> !push_kept)
    else $error("bl2_fsnp: %s on link %0d for rtag %h seq %0d after its ABORT was answered untracked",
                (push_kind[l] == R2_PRESP) ? "partial response" : "data tag", l,
                push_key[l][KEY_W-1-:FB_RTAG_W], push_key[l][FB_SEQ_W-1:0]);

    a_aborted_no_tracker :
    assert property (@(posedge clk) disable iff (!rst_n)
                     take_trk && (res_link == 2'(l)) |-> !take_kept)
    else $error("bl2_fsnp: snoop tracker taken on link %0d for rtag %h seq %0d after its ABORT was answered untracked",
                l, res_key[17:8], res_key[7:0]);
  end

  // RULE 1: ONE SNOOP TRACKER HOLDS A LINE
  logic dup_line;
  always_comb begin
    dup_line = 1'b0;
    for (int i = 0; i < SNP_TRK; i++) begin
      for (int j = i + 1; j < SNP_TRK; j++) begin
        if (fsnp_act_valid[i] && fsnp_act_valid[j] &&
            (fsnp_act_line[i*LINE_W+:LINE_W] == fsnp_act_line[j*LINE_W+:LINE_W]))
          dup_line = 1'b1;
      end
    end
  end

  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_line)
  else $error("bl2_fsnp: two snoop trackers hold one line");

  // QUEUE RESULT ORDER
  // The pass issue reads a queue result's entry a cycle early from the oldest slot in flight.
  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) res_flight |-> res_flight_slot == res_slot_q)
  else $error("bl2_fsnp: queue result for flight slot %0d, oldest in flight is %0d", res_flight_slot,
              res_slot_q);

  a_result_entry :
  assert property (@(posedge clk) disable iff (!rst_n) res_flight |-> res_entry_same)
  else $error("bl2_fsnp: early read of flight slot %0d differs from the slot", res_flight_slot);

  // TRACKER TAKE
  // The fields that a take loads are formed apart from the conflict rules, and every free tracker
  // loads them. The tracker taken must be free, must agree with the partial response sent for
  // it, and must hold the result's link, tag and sequence number after the take.
  logic take_q;
  logic [$clog2(SNP_TRK)-1:0] take_idx_q;
  logic [1:0] take_link_q;
  logic [17:0] take_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_idx_q <= '0;
      take_link_q <= '0;
      take_key_q <= '0;
    end else begin
      take_q <= take_trk;
      take_idx_q <= take_idx;
      take_link_q <= res_link;
      take_key_q <= res_key;
    end
  end

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_trk |-> trk_idle[take_idx])
  else $error("bl2_fsnp: snoop tracker %0d taken while busy", take_idx);

  a_take_found :
  assert property (@(posedge clk) disable iff (!rst_n) take_trk |-> take_found_same)
  else $error("bl2_fsnp: snoop tracker %0d taken with fields that differ from its answer", take_idx);

  a_take_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_q |-> (tst_all[take_idx_q*4+:4] != 4'd0) &&
                              (t_link_all[take_idx_q*2+:2] == take_link_q) &&
                              ({t_rtag_all[take_idx_q*10+:10], t_seq_all[take_idx_q*8+:8]} == take_key_q))
  else $error("bl2_fsnp: snoop tracker %0d does not hold the result it was taken for", take_idx_q);

  // LINK UP COPIES
  a_up_copies :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_up_copies == {3{lnk_up}})
  else $error("bl2_fsnp: the parts' copies of link up differ");

endmodule

bind bl2_fsnp bl2_fsnp_chk #(
    .LW(LW),
    .SNP_TRK(SNP_TRK),
    .LINE_W(BL2_LINE_W),
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_W(OUT_W)
) u_bl2_fsnp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .snp_r1_valid(snp_r1_valid),
    .snp_r1_data(snp_r1_data),
    .mux_snp_r1_ready(mux_snp_r1_ready),
    .lnk_up(pass_up_q),
    .lnk_up_copies({intake_up_q, trk_up_q, send_up_q}),
    .res_flight(pipe_res_valid && (pipe_res_class == PC_SNOOP) && pipe_res_trk[5]),
    .res_flight_slot(pipe_res_trk[2:0]),
    .res_slot_q(u_pass.res_slot_q),
    .res_entry_same(u_pass.res_entry_q == u_pass.flight_q[pipe_res_trk[2:0]]),
    .snp_r2_valid(snp_r2_valid),
    .snp_r1_dlv_ready(snp_r1_dlv_ready),
    .snp_r2_dlv_ready(snp_r2_dlv_ready),
    .fsnp_pass_valid(fsnp_pass_valid),
    .fsnp_rd_valid(fsnp_rd_valid),
    .fsnp_xi_valid(fsnp_xi_valid),
    .xi_job_ready_snp(xi_job_ready_snp),
    .fsnp_xi_trk(fsnp_xi_trk),
    .fsnp_lost_valid(fsnp_lost_valid),
    .out_push(out_push),
    .out_wdata_all(out_wdata_all),
    .out_full(out_full),
    .sq_pop(sq_pop),
    .sq_drop(sq_drop),
    .sq_head_link(sq_head[SQ_W-1-:2]),
    .sq_head_key(sq_head[SQ_W-3-:18]),
    .inflight_q(inflight_q),
    .fsnp_act_valid(fsnp_act_valid),
    .fsnp_act_line(fsnp_act_line),
    .pass_read_p6(pass_read_p6),
    .pipe_dat_valid(pipe_dat_valid),
    .pipe_dat_class(pipe_dat_class),
    .pipe_dat_queue(pipe_dat_trk[5]),
    .pipe_dat_beat(pipe_dat_beat),
    .queue_grant(fsnp_pass_valid && fsnp_pass_trk[5] && pipe_snp_ready),
    .stray_abort(stray_abort),
    .abort_link(fsnp_cr_link),
    .abort_key({fsnp_cr_rtag, stray_abort_seq}),
    .take_trk(take_trk),
    .res_link(res_link),
    .res_key({res_rtag, res_seq}),
    .tst_all(tst_all),
    .t_link_all(t_link_all),
    .t_rtag_all(t_rtag_all),
    .t_seq_all(t_seq_all),
    .take_idx(u_trk.free_idx),
    .take_found_same(((u_pass.xi_vec != {CORES{1'b0}}) ==
                      ((u_pass.answer == PR_IM_HIT_XI) || (u_pass.answer == PR_RO_HIT_XI))) &&
                     ((u_pass.role == ROLE_IM) ==
                      ((u_pass.answer == PR_IM_HIT) || (u_pass.answer == PR_IM_HIT_XI))) &&
                     (u_pass.found_flags == u_pass.presp_flags)),
    .trk_idle(u_trk.trk_idle)
);
