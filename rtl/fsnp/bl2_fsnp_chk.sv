// Assertions on the snooper, bound to every bl2_fsnp
module bl2_fsnp_chk #(
    parameter integer LW = 3,
    parameter integer SNP_TRK = 16,
    parameter integer LINE_W = 42,
    parameter integer OUT_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [LW-1:0] snp_r1_valid,
    input wire [LW*256-1:0] snp_r1_data,
    input wire [LW-1:0] mux_snp_r1_ready,
    input wire [LW-1:0] lnk_up,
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
    input wire [LW*67-1:0] out_wdata_all,  // region-2 type over the payload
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
    input wire pipe_dat_beat
);

  `include "bl2_pass.vh"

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
    wire [2:0] kind = out_wdata_all[l*67+64+:3];
    wire [17:0] seq_rtag = out_wdata_all[l*67+:18];

    a_dropped_no_presp :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_push[l] && (kind == 3'd1) && dropped_valid[l] |->
                     {seq_rtag[9:0], seq_rtag[17:10]} != dropped_key[l])
    else $error("bl2_fsnp: partial response on link %0d for a snoop dropped after its ABORT", l);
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

endmodule

bind bl2_fsnp bl2_fsnp_chk #(
    .LW(LW),
    .SNP_TRK(SNP_TRK),
    .LINE_W(BL2_LINE_W),
    .OUT_DEPTH(OUT_DEPTH)
) u_bl2_fsnp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .snp_r1_valid(snp_r1_valid),
    .snp_r1_data(snp_r1_data),
    .mux_snp_r1_ready(mux_snp_r1_ready),
    .lnk_up(lnk_up),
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
    .pipe_dat_beat(pipe_dat_beat)
);
