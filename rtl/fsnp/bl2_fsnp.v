// Snooper of one slice: snoop queue, snoop trackers, partial and final responses, home data
module bl2_fsnp #(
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
    fsnp_pass_valid,
    fsnp_pass_trk,
    fsnp_pass_type,
    fsnp_pass_line,
    fsnp_pass_way,
    fsnp_pass_xi_vec,
    fsnp_pass_xi_kind,
    fsnp_pass_status,
    pipe_snp_ready,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_way,
    pipe_res_state,
    pipe_res_vec,
    pipe_res_home_local,
    pipe_dat_valid,
    pipe_dat_class,
    pipe_dat_trk,
    pipe_dat_beat,
    pipe_dat_data,
    pipe_dat_poison,
    fsnp_act_valid,
    fsnp_act_line,
    fsnp_pin_valid,
    fsnp_pin_way,
    fsnp_xi_valid,
    xi_job_ready_snp,
    fsnp_xi_trk,
    fsnp_xi_vec,
    fsnp_xi_kind,
    fsnp_xi_line,
    xi_done_valid,
    xi_done_class,
    xi_done_trk,
    freq_hold_valid,
    freq_hold_open,
    freq_hold_line,
    freq_hold_fv,
    fsnp_lost_valid,
    fsnp_lost_trk,
    fsnp_fv_valid,
    fsnp_fv_link,
    fsnp_fv_rtag,
    fsnp_fv_line,
    fsnp_cr_valid,
    fsnp_cr_link,
    fsnp_cr_rtag,
    fsnp_cr_reject,
    fsnp_rd_valid,
    home_fsnp_rd_ready,
    fsnp_rd_slot,
    fsnp_rd_line,
    home_rdat_valid,
    home_rdat_class,
    home_rdat_trk,
    home_rdat_beat,
    home_rdat_data,
    home_rdat_poison,
    snp_r1_valid,
    snp_r1_type,
    snp_r1_data,
    mux_snp_r1_ready,
    snp_r2_valid,
    snp_r2_type,
    snp_r2_data,
    mux_snp_r2_ready,
    mux_r1_dlv_type,
    mux_r1_dlv_beat,
    mux_r1_dlv_data,
    mux_snp_r1_dlv_valid,
    snp_r1_dlv_ready,
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_snp_r2_dlv_valid,
    snp_r2_dlv_ready,
    fsnp_evt_valid,
    fsnp_evt_code,
    fsnp_evt_addr,
    fsnp_evt_syndrome,
    lnk_up,
    ras_to_cresp,
    ras_to_snp,
    ras_query_limit,
    fsnp_wb_valid,
    fsnp_wb_ready,
    fsnp_wb_line,
    fsnp_cin_valid,
    fsnp_cin_trk,
    fsnp_cin_line,
    pipe_cin_ready,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    co_tb_rd_data,
    co_tb_rd_poison,
    fsnp_cow_valid,
    fsnp_cow_beat,
    fsnp_cow_line,
    fsnp_cow_data,
    fsnp_cow_poison,
    home_cow_ready,
    freq_qry_evt_valid,
    freq_qry_evt_syndrome,
    fsnp_qry_evt_take
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam integer NREQ = LFC_TRK + IO_TRK;
  localparam integer LW = (LINKS > 0) ? LINKS : 1;
  localparam integer ST_W = $clog2(SNP_TRK);
  localparam integer READS = 8;  // memory read slots, one AXI ID each
  localparam integer RS_W = 3;
  localparam integer FLIGHT = 8;  // snoop-queue passes between P0 and their result
  localparam integer FL_W = 3;
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer OUT_W = 3 + R2_PAY_W;
  // snoop queue entry: link, rtag, seq, cmd, flags, line
  localparam integer SQ_W = 2 + FB_RTAG_W + FB_SEQ_W + 3 + 4 + BL2_LINE_W;
  localparam [5:0] QUEUE_TRK_BASE = 6'd32;
  localparam [31:0] ROOM_MAX_WORD = OUT_DEPTH - 2;
  localparam [7:0] ROOM_MAX = ROOM_MAX_WORD[7:0];

  // SNOOP TRACKER STATES
  localparam [3:0] T_FREE = 4'd0;
  localparam [3:0] T_WAIT = 4'd1;  // combined response outstanding
  localparam [3:0] T_READ = 4'd2;  // memory read to issue
  localparam [3:0] T_MEM = 4'd3;  // memory or array beats arriving
  localparam [3:0] T_DTAG = 4'd4;
  localparam [3:0] T_DATA = 4'd5;
  localparam [3:0] T_FRESP = 4'd6;
  localparam [3:0] T_XI = 4'd7;  // XI job to post
  localparam [3:0] T_XI_WAIT = 4'd8;
  localparam [3:0] T_DIRECT = 4'd9;  // bank read of the IM line to issue
  localparam [3:0] T_APPLY = 4'd10;  // apply pass to issue
  localparam [3:0] T_APPLY_WAIT = 4'd11;
  localparam [3:0] T_WBACK = 4'd12;  // poisoned write-back to this die's memory after giving up

  // SNOOP TRACKER ROLES
  localparam [1:0] ROLE_HOME = 2'd0;  // owes memory data
  localparam [1:0] ROLE_IM = 2'd1;  // sources its IM line
  localparam [1:0] ROLE_RO = 2'd2;  // gives up a read-only copy to an exclusive request
  localparam [5:0] XI_TRK_BASE = 6'd16;  // XI jobs share the I/O job port above its trackers
  localparam integer CO_SLOTS = 4;  // incoming cast-out lines held at once

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  output wire fsnp_pass_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_pass_trk;
  output wire [3:0] fsnp_pass_type;
  output wire [BL2_LINE_W-1:0] fsnp_pass_line;
  output wire [3:0] fsnp_pass_way;
  output wire [CORES-1:0] fsnp_pass_xi_vec;
  output wire fsnp_pass_xi_kind;
  output wire [2:0] fsnp_pass_status;
  input wire pipe_snp_ready;
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] pipe_res_trk;  // queue passes carry their flight slot only
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] pipe_res_code;
  input wire [3:0] pipe_res_way;
  input wire [BL2_STATE_W-1:0] pipe_res_state;
  input wire [CORES-1:0] pipe_res_vec;
  input wire pipe_res_home_local;
  input wire pipe_dat_valid;
  input wire [2:0] pipe_dat_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] pipe_dat_trk;  // a direct read uses its tracker's slot
  input wire [BL2_TRK_ID_W-1:0] xi_done_trk;  // snoop jobs are numbered from 16
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pipe_dat_beat;
  input wire [BL2_BEAT_W-1:0] pipe_dat_data;
  input wire pipe_dat_poison;
  output wire [SNP_TRK-1:0] fsnp_act_valid;
  output wire [SNP_TRK*BL2_LINE_W-1:0] fsnp_act_line;
  output wire [SNP_TRK-1:0] fsnp_pin_valid;
  output wire [SNP_TRK*4-1:0] fsnp_pin_way;
  output wire fsnp_xi_valid;
  input wire xi_job_ready_snp;
  output wire [BL2_TRK_ID_W-1:0] fsnp_xi_trk;
  output wire [CORES-1:0] fsnp_xi_vec;
  output wire fsnp_xi_kind;
  output wire [BL2_LINE_W-1:0] fsnp_xi_line;
  input wire xi_done_valid;
  input wire [2:0] xi_done_class;
  input wire [NREQ-1:0] freq_hold_valid;
  input wire [NREQ-1:0] freq_hold_open;
  input wire [NREQ*BL2_LINE_W-1:0] freq_hold_line;
  input wire [NREQ-1:0] freq_hold_fv;
  output reg fsnp_lost_valid;
  output reg [BL2_TRK_ID_W-1:0] fsnp_lost_trk;
  output wire fsnp_fv_valid;  // FV broadcast taken into the snoop queue
  output wire [1:0] fsnp_fv_link;
  output wire [FB_RTAG_W-1:0] fsnp_fv_rtag;
  output wire [BL2_LINE_W-1:0] fsnp_fv_line;
  output wire fsnp_cr_valid;  // combined response or NOTICE copy taken
  output wire [1:0] fsnp_cr_link;
  output wire [FB_RTAG_W-1:0] fsnp_cr_rtag;
  output wire fsnp_cr_reject;
  output wire fsnp_rd_valid;
  input wire home_fsnp_rd_ready;
  output wire [RS_W-1:0] fsnp_rd_slot;
  output wire [BL2_LINE_W-1:0] fsnp_rd_line;
  input wire home_rdat_valid;
  input wire [2:0] home_rdat_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] home_rdat_trk;  // a read slot for this class
  /* verilator lint_on UNUSEDSIGNAL */
  input wire home_rdat_beat;
  input wire [BL2_BEAT_W-1:0] home_rdat_data;
  input wire home_rdat_poison;
  output wire [LW-1:0] snp_r1_valid;
  output wire [LW*3-1:0] snp_r1_type;
  output wire [LW*BL2_BEAT_W-1:0] snp_r1_data;
  input wire [LW-1:0] mux_snp_r1_ready;
  output wire [LW-1:0] snp_r2_valid;
  output wire [LW*3-1:0] snp_r2_type;
  output wire [LW*R2_PAY_W-1:0] snp_r2_data;
  input wire [LW-1:0] mux_snp_r2_ready;
  input wire [LW*3-1:0] mux_r1_dlv_type;
  input wire [LW-1:0] mux_r1_dlv_beat;
  input wire [LW*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  input wire [LW-1:0] mux_snp_r1_dlv_valid;
  output wire [LW-1:0] snp_r1_dlv_ready;
  input wire [LW*3-1:0] mux_r2_dlv_type;
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  input wire [LW-1:0] mux_snp_r2_dlv_valid;
  output wire [LW-1:0] snp_r2_dlv_ready;
  output reg fsnp_evt_valid;
  output reg [7:0] fsnp_evt_code;
  output reg [BL2_PA_W-1:0] fsnp_evt_addr;
  output reg [15:0] fsnp_evt_syndrome;
  input wire [LW-1:0] lnk_up;
  input wire [BL2_TO_W-1:0] ras_to_cresp;
  input wire [BL2_TO_W-1:0] ras_to_snp;
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  output wire fsnp_wb_valid;
  input wire fsnp_wb_ready;
  output wire [BL2_LINE_W-1:0] fsnp_wb_line;
  output wire fsnp_cin_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_cin_trk;
  output wire [BL2_LINE_W-1:0] fsnp_cin_line;
  input wire pipe_cin_ready;
  input wire pipe_tb_rd_en;
  input wire [2:0] pipe_tb_rd_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_tb_rd_trk;
  input wire pipe_tb_rd_beat;
  output wire [BL2_BEAT_W-1:0] co_tb_rd_data;
  output wire co_tb_rd_poison;
  output wire fsnp_cow_valid;
  output wire fsnp_cow_beat;
  output wire [BL2_LINE_W-1:0] fsnp_cow_line;
  output wire [BL2_BEAT_W-1:0] fsnp_cow_data;
  output wire fsnp_cow_poison;
  input wire home_cow_ready;
  input wire freq_qry_evt_valid;  // the requester's stray query, logged here as code 4
  input wire [15:0] freq_qry_evt_syndrome;
  output wire fsnp_qry_evt_take;

  integer i;
  integer l;
  genvar gl;

  function [1:0] link_index;
    input [LW-1:0] onehot;
    integer k;
    begin
      link_index = 2'd0;
      for (k = 0; k < LW; k = k + 1) begin
        if (onehot[k]) link_index = k[1:0];
      end
    end
  endfunction

  function link_live;
    input [LW-1:0] up;
    input [1:0] link;
    integer k;
    begin
      link_live = 1'b0;
      for (k = 0; k < LW; k = k + 1) begin
        if (link == k[1:0]) link_live = up[k];
      end
    end
  endfunction

  // SNOOP QUEUE INTAKE
  // One broadcast enters per cycle, round-robin over the links. Credits keep the queue from
  // overflowing, so a full queue only delays a link that sends without a credit.
  wire sq_full;
  wire sq_empty;
  wire sq_pop;
  wire [SQ_W-1:0] sq_head;
  wire [LW-1:0] r1_bcast;
  wire [LW-1:0] r1_grant;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r1_in
      assign r1_bcast[gl] = mux_snp_r1_dlv_valid[gl] && (mux_r1_dlv_type[gl*3+:3] == R1_BCAST);
    end
  endgenerate

  bl2_rr_arb #(
      .N(LW)
  ) u_r1_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(r1_bcast & {LW{!sq_full}}),
      .adv(1'b1),
      .grant(r1_grant)
  );

  wire [1:0] r1_link = link_index(r1_grant);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BL2_BEAT_W-1:0] r1_payload = mux_r1_dlv_data[r1_link*BL2_BEAT_W+:BL2_BEAT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire sq_push = (r1_grant != {LW{1'b0}});

  // FV broadcasts for the requester's FV table
  assign fsnp_fv_valid = sq_push && r1_payload[B1_FLAG_LSB+RF_FV];
  assign fsnp_fv_link = r1_link;
  assign fsnp_fv_rtag = r1_payload[B1_RTAG_LSB+:FB_RTAG_W];
  assign fsnp_fv_line = r1_payload[B1_LINE_LSB+:BL2_LINE_W];

  // Cast-out commands and their data go to the cast-out intake.
  wire [LW-1:0] co_r1_ready;
  wire [LW-1:0] co_r2_ready;
  assign snp_r1_dlv_ready = r1_grant | co_r1_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(SNPQ_DEPTH+1)-1:0] sq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(SNPQ_DEPTH),
      .WIDTH(SQ_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(sq_push),
      .wdata({
        r1_link,
        r1_payload[B1_RTAG_LSB+:FB_RTAG_W],
        r1_payload[B1_SEQ_LSB+:FB_SEQ_W],
        r1_payload[B1_CMD_LSB+:3],
        r1_payload[B1_FLAG_LSB+:4],
        r1_payload[B1_LINE_LSB+:BL2_LINE_W]
      }),
      .pop(sq_pop),
      .rdata(sq_head),
      .full(sq_full),
      .empty(sq_empty),
      .count(sq_count)
  );

  // RESPONSE OUTPUT QUEUES
  // Each link has a queue of region-2 messages. A snoop-queue pass is issued only while every
  // queue has room for the partial responses of all passes in flight plus one more message.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LW-1:0] out_full;  // the room count keeps every queue from filling
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LW-1:0] out_empty;
  wire [LW*OUT_CNT_W-1:0] out_count;
  wire [LW*OUT_W-1:0] out_head;
  reg [LW-1:0] out_push;
  reg [OUT_W-1:0] out_wdata[0:LW-1];
  reg [FL_W:0] inflight_q;
  wire [LW-1:0] out_room;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_out
      bl2_fifo #(
          .DEPTH(OUT_DEPTH),
          .WIDTH(OUT_W)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .push(out_push[gl]),
          .wdata(out_wdata[gl]),
          .pop(!out_empty[gl] && (mux_snp_r2_ready[gl] || !lnk_up[gl])),
          .rdata(out_head[gl*OUT_W+:OUT_W]),
          .full(out_full[gl]),
          .empty(out_empty[gl]),
          .count(out_count[gl*OUT_CNT_W+:OUT_CNT_W])
      );

      assign out_room[gl] = ({{(8 - OUT_CNT_W) {1'b0}}, out_count[gl*OUT_CNT_W+:OUT_CNT_W]} +
                             {{(7 - FL_W) {1'b0}}, inflight_q}) <= ROOM_MAX;
      assign snp_r2_valid[gl] = !out_empty[gl];
      assign snp_r2_type[gl*3+:3] = out_head[gl*OUT_W+R2_PAY_W+:3];
      assign snp_r2_data[gl*R2_PAY_W+:R2_PAY_W] = out_head[gl*OUT_W+:R2_PAY_W];
    end
  endgenerate

  // SNOOP-QUEUE PASSES
  reg [SQ_W-1:0] flight_q[0:FLIGHT-1];
  reg [FL_W-1:0] flight_ptr_q;
  wire all_room = (out_room == {LW{1'b1}});
  wire trk_pass;
  wire [ST_W-1:0] tp_idx;
  wire [3:0] tp_type;
  // A downed die's queued snoops are dropped from the head, one a cycle.
  wire sq_head_down = !sq_empty && !link_live(lnk_up, sq_head[SQ_W-1-:2]);
  wire queue_pass = !sq_empty && !sq_head_down && all_room && !trk_pass;
  wire queue_grant = queue_pass && pipe_snp_ready;
  wire trk_grant = trk_pass && pipe_snp_ready;
  wire res_queue = pipe_res_valid && (pipe_res_class == PC_SNOOP) && pipe_res_trk[5];
  wire res_trk = pipe_res_valid && (pipe_res_class == PC_SNOOP) && !pipe_res_trk[5];

  assign sq_pop = queue_grant || sq_head_down;
  assign fsnp_pass_valid = queue_pass || trk_pass;
  assign fsnp_pass_trk = trk_pass ? {{(BL2_TRK_ID_W - ST_W) {1'b0}}, tp_idx} :
      (QUEUE_TRK_BASE | {3'd0, flight_ptr_q});
  assign fsnp_pass_type = trk_pass ? tp_type : PT_SNOOP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_ptr_q <= {FL_W{1'b0}};
      inflight_q <= {(FL_W + 1) {1'b0}};
    end else begin
      if (queue_grant) flight_ptr_q <= flight_ptr_q + 1'b1;
      inflight_q <= inflight_q + {{FL_W{1'b0}}, queue_grant} - {{FL_W{1'b0}}, res_queue};
    end
  end

  always @(posedge clk) begin
    if (queue_grant) flight_q[flight_ptr_q] <= sq_head;
  end

  // SNOOP TRACKER STATE
  reg [3:0] tst_q[0:SNP_TRK-1];
  reg [1:0] t_role_q[0:SNP_TRK-1];
  reg [2:0] t_cmd_q[0:SNP_TRK-1];
  reg [3:0] t_way_q[0:SNP_TRK-1];
  reg [CORES-1:0] t_xi_vec_q[0:SNP_TRK-1];
  reg t_xi_kind_q[0:SNP_TRK-1];
  reg t_lc_q[0:SNP_TRK-1];  // CEX took the line from an LC owner
  reg t_cr_q[0:SNP_TRK-1];  // combined response received
  reg [2:0] t_apply_q[0:SNP_TRK-1];
  reg [1:0] t_link_q[0:SNP_TRK-1];
  reg [FB_RTAG_W-1:0] t_rtag_q[0:SNP_TRK-1];
  reg [FB_SEQ_W-1:0] t_seq_q[0:SNP_TRK-1];
  reg [BL2_LINE_W-1:0] t_line_q[0:SNP_TRK-1];
  reg t_home_q[0:SNP_TRK-1];
  reg [RS_W-1:0] t_slot_q[0:SNP_TRK-1];
  reg [SNP_TRK-1:0] t_gu_q;  // gave up waiting for the combined response
  reg [SNP_TRK-1:0] t_dead_q;  // its link went down, so it sends nothing more
  reg [CORES-1:0] t_vec_q[0:SNP_TRK-1];  // core vector seen by the snoop pass
  reg [SNP_TRK-1:0] t_flush_q;  // give-up XIs posted
  reg [SNP_TRK-1:0] dead_now;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) dead_now[i] = t_dead_q[i] || !link_live(lnk_up, t_link_q[i]);
  end

  reg [SNP_TRK-1:0] t_free;
  reg [ST_W-1:0] free_idx;
  wire [SNP_TRK-1:0] t_allowed;  // trackers this snoop may take

  always @* begin
    free_idx = {ST_W{1'b0}};
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      t_free[i] = (tst_q[i] == T_FREE);
      if (t_free[i] && t_allowed[i]) free_idx = i[ST_W-1:0];
    end
  end

  // PASS RESULT AND PARTIAL RESPONSE
  wire [FL_W-1:0] res_slot = pipe_res_trk[FL_W-1:0];
  wire [SQ_W-1:0] res_entry = flight_q[res_slot];
  wire [BL2_LINE_W-1:0] res_line = res_entry[BL2_LINE_W-1:0];
  wire [3:0] res_flags = res_entry[BL2_LINE_W+:4];
  wire [2:0] res_cmd = res_entry[BL2_LINE_W+4+:3];
  wire [FB_SEQ_W-1:0] res_seq = res_entry[BL2_LINE_W+7+:FB_SEQ_W];
  wire [FB_RTAG_W-1:0] res_rtag = res_entry[BL2_LINE_W+7+FB_SEQ_W+:FB_RTAG_W];
  wire [1:0] res_link = res_entry[SQ_W-1-:2];
  wire [1:0] res_die = res_rtag[FB_RTAG_W-1-:2];
  wire res_up = link_live(lnk_up, res_link);
  wire res_excl = (res_cmd == FC_READ_EX) || (res_cmd == FC_IO_WRITE);

  // Tracker n below LINKS is kept for the FV snoops of link n, so that the FV request of every
  // other die always finds a tracker here.
  genvar gr;
  generate
    for (gr = 0; gr < SNP_TRK; gr = gr + 1) begin : g_allowed
      if (gr < LW) begin : g_reserved
        assign t_allowed[gr] = res_flags[RF_FV] && (res_link == gr);
      end else begin : g_general
        assign t_allowed[gr] = 1'b1;
      end
    end
  endgenerate

  // Conflict rules 2 and 3 against this slice's own requests.
  reg hold_owned;
  reg hold_open;
  reg hold_fv;
  reg [BL2_TRK_ID_W-1:0] hold_trk;
  integer r;

  always @* begin
    hold_owned = 1'b0;
    hold_open = 1'b0;
    hold_fv = 1'b0;
    hold_trk = {BL2_TRK_ID_W{1'b0}};
    for (r = 0; r < NREQ; r = r + 1) begin
      if (freq_hold_valid[r] && (freq_hold_line[r*BL2_LINE_W+:BL2_LINE_W] == res_line)) begin
        if (freq_hold_open[r]) begin
          hold_open = 1'b1;
          hold_fv = freq_hold_fv[r];
          hold_trk = r[BL2_TRK_ID_W-1:0];
        end else begin
          hold_owned = 1'b1;
        end
      end
    end
  end

  // Conflict rule 4 at the home: memory data owed for the line. A tracker that sources or gives
  // up the line holds it under rule 1.
  reg home_owes;
  reg line_held;
  wire [CO_SLOTS-1:0] co_hold_valid;
  wire [CO_SLOTS*BL2_LINE_W-1:0] co_hold_line;

  always @* begin
    home_owes = 1'b0;
    line_held = 1'b0;
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if ((tst_q[i] != T_FREE) && (t_line_q[i] == res_line)) begin
        if (t_role_q[i] == ROLE_HOME) home_owes = 1'b1;
        else line_held = 1'b1;
      end
    end
    for (i = 0; i < CO_SLOTS; i = i + 1) begin
      if (co_hold_valid[i] && (co_hold_line[i*BL2_LINE_W+:BL2_LINE_W] == res_line)) home_owes = 1'b1;
    end
  end

  // Priority is FV first, then the lower die.
  wire mine_first = (hold_fv && !res_flags[RF_FV]) || ((hold_fv == res_flags[RF_FV]) && (die_id < res_die));

  reg [2:0] answer;
  reg need_trk;
  reg mark_lost;
  reg [1:0] role;
  reg [CORES-1:0] xi_vec;
  reg xi_kind;
  reg [RF_W-1:0] answer_flags;
  wire res_cx = (pipe_res_state == DS_IM_CX) || (pipe_res_state == DS_IM_CX_CH) ||
      (pipe_res_state == DS_IM_CX_LC);
  wire res_im = res_cx || (pipe_res_state == DS_IM_RO) || (pipe_res_state == DS_IM_RO_CH) ||
      (pipe_res_state == DS_IM_MC_RO) || (pipe_res_state == DS_IM_MC_RO_CH) ||
      (pipe_res_state == DS_IM_EX) || (pipe_res_state == DS_IM_EX_CH);
  wire res_ch = (pipe_res_state == DS_IM_RO_CH) || (pipe_res_state == DS_IM_MC_RO_CH) ||
      (pipe_res_state == DS_IM_EX_CH) || (pipe_res_state == DS_IM_CX_CH) ||
      (pipe_res_state == DS_IM_CX_LC);
  wire res_any_vec = (pipe_res_vec != {CORES{1'b0}});
  wire res_miss = (pipe_res_code == RC_MISS) ||
      ((pipe_res_code == RC_CONFLICT) && (pipe_res_state == DS_INV));

  always @* begin
    answer = PR_IM_REJ;
    need_trk = 1'b0;
    mark_lost = 1'b0;
    role = ROLE_HOME;
    xi_vec = {CORES{1'b0}};
    xi_kind = XI_INV;
    answer_flags = {RF_W{1'b0}};
    // A local requester in broadcast is active in the pipeline compare, so a conflict that comes
    // with an open hold on the line is taken to be that requester's, and rule 3 decides.
    if (line_held || hold_owned || (hold_open && mine_first) ||
        ((pipe_res_code == RC_CONFLICT) && !hold_open)) begin
      answer = PR_IM_REJ;
    end else if (pipe_res_home_local && home_owes && !hold_open) begin
      answer = PR_MM_REJ;
    end else begin
      mark_lost = hold_open;
      if (res_miss) begin
        answer = PR_MISS;
        need_trk = pipe_res_home_local;
      end else if ((pipe_res_state == DS_MC_RO) && !res_excl) begin
        answer = PR_RO_HIT;
        need_trk = pipe_res_home_local;
      end else if (pipe_res_state == DS_MC_RO) begin
        // An exclusive request takes every read-only copy away.
        answer = res_any_vec ? PR_RO_HIT_XI : PR_RO_HIT;
        need_trk = 1'b1;
        role = ROLE_RO;
        xi_vec = pipe_res_vec;
      end else if (res_im) begin
        need_trk = 1'b1;
        role = ROLE_IM;
        // An owner may store until it acknowledges the XI, so an IM_CX answer carries CH.
        answer_flags[RF_CH] = res_ch || res_cx;
        if (res_excl && res_any_vec) begin
          xi_vec = pipe_res_vec;
        end else if (res_cx && (res_cmd != FC_IO_READ)) begin
          // A CEX on an LC owner takes the line away, any other core read demotes the owner.
          // A DMA read allocates nothing, so it leaves the owner alone.
          xi_vec = pipe_res_vec;
          if ((res_cmd == FC_READ_CEX) && (pipe_res_state == DS_IM_CX_LC)) begin
            answer_flags[RF_LC] = 1'b1;
          end else begin
            xi_kind = XI_DEMOTE;
          end
        end
        answer = (xi_vec != {CORES{1'b0}}) ? PR_IM_HIT_XI : PR_IM_HIT;
      end else begin
        // an I/O lock
        answer = PR_IM_REJ;
      end
      if (need_trk && ((t_free & t_allowed) == {SNP_TRK{1'b0}})) begin
        answer = PR_IM_REJ;
        need_trk = 1'b0;
      end
    end
  end

  wire take_trk = res_queue && need_trk && res_up;

  reg [R2_PAY_W-1:0] presp_payload;

  always @* begin
    presp_payload = {R2_PAY_W{1'b0}};
    presp_payload[B2_RTAG_LSB+:FB_RTAG_W] = res_rtag;
    presp_payload[B2_SEQ_LSB+:FB_SEQ_W] = res_seq;
    presp_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = res_line[FB_LOW_ADR_W-1:0];
    presp_payload[B2_SRC_LSB+:2] = die_id;
    presp_payload[B2_CODE_LSB+:4] = {1'b0, answer};
    presp_payload[B2_FLAG_LSB+:RF_W] = answer_flags;
    presp_payload[B2_FLAG_LSB+3] = !need_trk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsnp_lost_valid <= 1'b0;
      fsnp_lost_trk <= {BL2_TRK_ID_W{1'b0}};
    end else begin
      fsnp_lost_valid <= res_queue && mark_lost && res_up;
      fsnp_lost_trk <= hold_trk;
    end
  end

  // COMBINED RESPONSES
  // One combined response is taken per cycle. One for a snoop no longer tracked is answered with
  // a final response again.
  wire [LW-1:0] r2_cresp;
  wire [LW-1:0] r2_grant;
  reg stray_q;
  reg [1:0] stray_link_q;
  reg [R2_PAY_W-1:0] stray_q_payload;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r2_in
      assign r2_cresp[gl] = mux_snp_r2_dlv_valid[gl] && (mux_r2_dlv_type[gl*3+:3] == R2_CRESP);
    end
  endgenerate

  bl2_rr_arb #(
      .N(LW)
  ) u_r2_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(r2_cresp & {LW{!stray_q}}),
      .adv(1'b1),
      .grant(r2_grant)
  );

  // Data tags of incoming cast-outs go to the cast-out intake, anything else is dropped.
  wire [LW-1:0] r2_dtag;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r2_tag
      assign r2_dtag[gl] = mux_snp_r2_dlv_valid[gl] && (mux_r2_dlv_type[gl*3+:3] == R2_DTAG);
    end
  endgenerate

  assign snp_r2_dlv_ready = r2_grant | co_r2_ready | (mux_snp_r2_dlv_valid & ~r2_cresp & ~r2_dtag);

  wire cr_take = (r2_grant != {LW{1'b0}});
  wire [1:0] cr_link = link_index(r2_grant);
  wire [R2_PAY_W-1:0] cr_msg = mux_r2_dlv_data[cr_link*R2_PAY_W+:R2_PAY_W];
  wire [3:0] cr_code = cr_msg[B2_CODE_LSB+:4];
  wire [1:0] cr_dsrc = cr_msg[B2_DSRC_LSB+:2];
  wire [1:0] cr_ddie = cr_msg[B2_DDIE_LSB+:2];
  wire cr_notice = cr_msg[B2_FLAG_LSB+3];
  wire [FB_LOW_ADR_W-1:0] cr_adr = cr_msg[B2_ADR_LSB+:FB_LOW_ADR_W];
  reg [SNP_TRK-1:0] cr_tag_match;

  assign fsnp_cr_valid = cr_take;
  assign fsnp_cr_link = cr_link;
  assign fsnp_cr_rtag = cr_msg[B2_RTAG_LSB+:FB_RTAG_W];

  reg [SNP_TRK-1:0] cr_match;
  reg [SNP_TRK-1:0] cr_repeat;
  reg [ST_W-1:0] cr_idx;

  // A tracker that gave up or lost its link no longer matches, so a late combined response is
  // answered as a stray.
  always @* begin
    cr_idx = {ST_W{1'b0}};
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      cr_tag_match[i] = cr_take && (tst_q[i] != T_FREE) && !t_cr_q[i] && !t_gu_q[i] && !t_dead_q[i] &&
          (t_link_q[i] == cr_link) && (t_rtag_q[i] == cr_msg[B2_RTAG_LSB+:FB_RTAG_W]) &&
          (t_seq_q[i] == cr_msg[B2_SEQ_LSB+:FB_SEQ_W]);
      cr_match[i] = cr_tag_match[i] && (t_line_q[i][FB_LOW_ADR_W-1:0] == cr_adr);
      cr_repeat[i] = cr_take && (tst_q[i] != T_FREE) && t_cr_q[i] && !t_dead_q[i] &&
          (t_link_q[i] == cr_link) && (t_rtag_q[i] == cr_msg[B2_RTAG_LSB+:FB_RTAG_W]) &&
          (t_seq_q[i] == cr_msg[B2_SEQ_LSB+:FB_SEQ_W]) && (t_line_q[i][FB_LOW_ADR_W-1:0] == cr_adr);
      if (cr_match[i]) cr_idx = i[ST_W-1:0];
    end
  end

  reg [R2_PAY_W-1:0] stray_payload;

  always @* begin
    stray_payload = {R2_PAY_W{1'b0}};
    stray_payload[B2_RTAG_LSB+:FB_RTAG_W+FB_SEQ_W+FB_LOW_ADR_W] =
        cr_msg[B2_RTAG_LSB+:FB_RTAG_W+FB_SEQ_W+FB_LOW_ADR_W];
    stray_payload[B2_SRC_LSB+:2] = die_id;
    stray_payload[B2_CODE_LSB+:4] = {2'b00, FR_DONE};
  end

  wire cr_hit = (cr_match != {SNP_TRK{1'b0}});
  // A repeat of a combined response that a tracker already holds is dropped, because the
  // tracker's own final response follows and an early one would release the requester.
  wire cr_dup = !cr_hit && (cr_repeat != {SNP_TRK{1'b0}}) && !cr_notice;
  wire cr_bad_adr = !cr_hit && !cr_dup && (cr_tag_match != {SNP_TRK{1'b0}}) && !cr_notice;
  wire cr_stray = cr_take && !cr_hit && !cr_dup && !cr_bad_adr && !cr_notice;
  wire cr_reject = (cr_code == CR_ABORT) || (cr_code == CR_IM_REJ) || (cr_code == CR_MM_REJ);
  assign fsnp_cr_reject = cr_reject;
  wire cr_reads = (cr_dsrc == DSRC_MEMORY) && (cr_ddie == die_id) && t_home_q[cr_idx] && !cr_reject;

  // What the apply pass writes, from the combined response and the snooped command.
  reg [2:0] cr_apply;

  always @* begin
    cr_apply = AK_KEEP;
    if (!cr_reject) begin
      if (t_cmd_q[cr_idx] == FC_IO_READ) cr_apply = AK_KEEP;
      else if (t_role_q[cr_idx] == ROLE_RO) cr_apply = AK_INV;
      else if ((t_cmd_q[cr_idx] == FC_READ_EX) || (t_cmd_q[cr_idx] == FC_IO_WRITE) || t_lc_q[cr_idx])
        cr_apply = AK_INV;
      else cr_apply = AK_SHARE;
    end
  end

  // MEMORY READS
  reg [READS-1:0] slot_busy_q;
  reg [ST_W-1:0] slot_trk_q[0:READS-1];
  reg [BL2_BEAT_W-1:0] slot_data_q[0:READS*2-1];
  reg [READS-1:0] slot_poison_q;
  reg [1:0] slot_beats_q[0:READS-1];
  reg [ST_W-1:0] rd_idx;
  reg rd_any;

  // A tracker reads with the slot of its number modulo 8, once that slot is free.
  always @* begin
    rd_idx = {ST_W{1'b0}};
    rd_any = 1'b0;
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      if ((tst_q[i] == T_READ) && !slot_busy_q[i%READS]) begin
        rd_idx = i[ST_W-1:0];
        rd_any = 1'b1;
      end
    end
  end

  wire [RS_W-1:0] free_slot = rd_idx[RS_W-1:0];

  // TRACKER PASSES
  // A direct read takes its slot like a memory read, in a cycle with no memory read issued.
  reg [ST_W-1:0] tp_pick;
  reg tp_any;

  always @* begin
    tp_pick = {ST_W{1'b0}};
    tp_any = 1'b0;
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      if (((tst_q[i] == T_DIRECT) && !slot_busy_q[i%READS] && !rd_any) || (tst_q[i] == T_APPLY)) begin
        tp_pick = i[ST_W-1:0];
        tp_any = 1'b1;
      end
    end
  end

  assign trk_pass = tp_any;
  assign tp_idx = tp_pick;
  assign tp_type = (tst_q[tp_pick] == T_APPLY) ? PT_SNP_APPLY : PT_DIRECT_RD;
  assign fsnp_pass_line = trk_pass ? t_line_q[tp_pick] : sq_head[BL2_LINE_W-1:0];
  assign fsnp_pass_way = t_way_q[tp_pick];
  assign fsnp_pass_xi_vec = t_xi_vec_q[tp_pick];
  assign fsnp_pass_xi_kind = t_xi_kind_q[tp_pick];
  assign fsnp_pass_status = t_apply_q[tp_pick];
  wire direct_grant = trk_grant && (tp_type == PT_DIRECT_RD);
  wire apply_grant = trk_grant && (tp_type == PT_SNP_APPLY);

  // XI JOBS
  reg [ST_W-1:0] xi_pick;
  reg xi_any;

  always @* begin
    xi_pick = {ST_W{1'b0}};
    xi_any = 1'b0;
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      if (tst_q[i] == T_XI) begin
        xi_pick = i[ST_W-1:0];
        xi_any = 1'b1;
      end
    end
  end

  assign fsnp_xi_valid = xi_any;
  assign fsnp_xi_trk = XI_TRK_BASE | {{(BL2_TRK_ID_W - ST_W) {1'b0}}, xi_pick};
  assign fsnp_xi_vec = t_xi_vec_q[xi_pick];
  assign fsnp_xi_kind = t_xi_kind_q[xi_pick];
  assign fsnp_xi_line = t_line_q[xi_pick];
  wire xi_fire = xi_any && xi_job_ready_snp;
  wire xi_done_mine = xi_done_valid && (xi_done_class == PC_IO) && xi_done_trk[4];
  wire [ST_W-1:0] xi_done_idx = xi_done_trk[ST_W-1:0];

  // ARRAY DATA OF A DIRECT READ
  wire dat_mine = pipe_dat_valid && (pipe_dat_class == PC_SNOOP);
  wire [RS_W-1:0] dat_slot = pipe_dat_trk[RS_W-1:0];
  wire [1:0] dat_beats = slot_beats_q[dat_slot] | (pipe_dat_beat ? 2'b10 : 2'b01);

  // TRACKER LINES FOR THE PIPELINE COMPARE
  genvar gt;
  generate
    for (gt = 0; gt < SNP_TRK; gt = gt + 1) begin : g_act
      assign fsnp_act_valid[gt] = (tst_q[gt] != T_FREE) && (t_role_q[gt] != ROLE_HOME);
      assign fsnp_act_line[gt*BL2_LINE_W+:BL2_LINE_W] = t_line_q[gt];
      assign fsnp_pin_valid[gt] = fsnp_act_valid[gt];
      assign fsnp_pin_way[gt*4+:4] = t_way_q[gt];
    end
  endgenerate

  assign fsnp_rd_valid = rd_any;
  assign fsnp_rd_slot = free_slot;
  assign fsnp_rd_line = t_line_q[rd_idx];
  wire rd_fire = fsnp_rd_valid && home_fsnp_rd_ready;

  wire rdat_mine = home_rdat_valid && (home_rdat_class == PC_SNOOP);
  wire [RS_W-1:0] rdat_slot = home_rdat_trk[RS_W-1:0];
  wire [1:0] rdat_beats = slot_beats_q[rdat_slot] | (home_rdat_beat ? 2'b10 : 2'b01);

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
  reg [LW-1:0] data_owed;

  always @* begin
    data_owed = {LW{1'b0}};
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if (tst_q[i] == T_DATA) data_owed[t_link_q[i]] = 1'b1;
    end
  end

  reg [ST_W-1:0] msg_idx;
  reg msg_any;
  reg msg_query;
  reg [ST_W-1:0] query_idx;
  reg query_any;
  reg [SNP_TRK-1:0] msg_room;
  wire [SNP_TRK-1:0] query_want;
  reg [1:0] msg_link;
  reg [2:0] msg_type;
  reg [R2_PAY_W-1:0] msg_payload;
  wire [LW-1:0] presp_push;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_presp
      assign presp_push[gl] = res_queue && (res_link == gl) && lnk_up[gl];
    end
  endgenerate

  always @* begin
    msg_idx = {ST_W{1'b0}};
    msg_any = 1'b0;
    query_idx = {ST_W{1'b0}};
    query_any = 1'b0;
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      msg_room[i] = dead_now[i] || (out_room[t_link_q[i]] && !presp_push[t_link_q[i]]);
      if (((tst_q[i] == T_FRESP) || ((tst_q[i] == T_DTAG) && (!data_owed[t_link_q[i]] || dead_now[i]))) &&
          msg_room[i]) begin
        msg_idx = i[ST_W-1:0];
        msg_any = 1'b1;
      end
      if (query_want[i] && msg_room[i]) begin
        query_idx = i[ST_W-1:0];
        query_any = 1'b1;
      end
    end
    msg_query = !msg_any && query_any;
    if (msg_query) msg_idx = query_idx;
    msg_link = t_link_q[msg_idx];
    msg_type = msg_query ? R2_QUERY : (tst_q[msg_idx] == T_DTAG) ? R2_DTAG : R2_FRESP;
    msg_payload = {R2_PAY_W{1'b0}};
    msg_payload[B2_RTAG_LSB+:FB_RTAG_W] = t_rtag_q[msg_idx];
    msg_payload[B2_SEQ_LSB+:FB_SEQ_W] = t_seq_q[msg_idx];
    msg_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = t_line_q[msg_idx][FB_LOW_ADR_W-1:0];
    msg_payload[B2_SRC_LSB+:2] = die_id;
    msg_payload[B2_CODE_LSB+:4] = {2'b00, FR_DONE};
    msg_payload[B2_POISON] = !msg_query && (tst_q[msg_idx] == T_DTAG) && slot_poison_q[t_slot_q[msg_idx]];
  end

  wire stray_up = link_live(lnk_up, stray_link_q);
  wire msg_send = msg_any || msg_query;
  wire msg_drop = dead_now[msg_idx];
  wire stray_send = stray_q && !msg_send &&
      (!stray_up || (out_room[stray_link_q] && !presp_push[stray_link_q]));
  wire co_ans_valid;
  wire [1:0] co_ans_link;
  wire [R2_PAY_W-1:0] co_ans_payload;
  wire co_ans_send = co_ans_valid && !msg_send && !stray_send && out_room[co_ans_link] &&
      !presp_push[co_ans_link];

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      out_push[l] = 1'b0;
      out_wdata[l] = {R2_PRESP, presp_payload};
      if (presp_push[l]) begin
        out_push[l] = 1'b1;
      end else if (msg_send && !msg_drop && (msg_link == l[1:0])) begin
        out_push[l] = 1'b1;
        out_wdata[l] = {msg_type, msg_payload};
      end else if (stray_send && stray_up && (stray_link_q == l[1:0])) begin
        out_push[l] = 1'b1;
        out_wdata[l] = {R2_FRESP, stray_q_payload};
      end else if (co_ans_send && (co_ans_link == l[1:0])) begin
        out_push[l] = 1'b1;
        out_wdata[l] = {R2_FRESP, co_ans_payload};
      end
    end
  end

  // DATA SEND
  // A tracker holds its link's region 1 for both beats of its line.
  reg [LW-1:0] tx_busy_q;
  reg [ST_W-1:0] tx_trk_q[0:LW-1];
  reg [LW-1:0] tx_beat_q;
  reg [ST_W-1:0] tx_pick[0:LW-1];
  reg [LW-1:0] tx_any;
  reg [LW-1:0] tx_last;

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

  reg [SNP_TRK-1:0] tx_owns;

  always @* begin
    tx_owns = {SNP_TRK{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      if (tx_busy_q[l]) tx_owns[tx_trk_q[l]] = 1'b1;
    end
  end

  // POISONED WRITE-BACK
  // A line homed here goes to the home's write port. A line homed on another die is only
  // invalidated, since the snooper has no path to a remote home's memory.
  wire [ST_W-1:0] res_idx = pipe_res_trk[ST_W-1:0];
  reg [ST_W-1:0] wb_idx;
  reg wb_any;

  always @* begin
    wb_idx = {ST_W{1'b0}};
    wb_any = 1'b0;
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      if (tst_q[i] == T_WBACK) begin
        wb_idx = i[ST_W-1:0];
        wb_any = 1'b1;
      end
    end
  end

  assign fsnp_wb_valid = wb_any;
  assign fsnp_wb_line = t_line_q[wb_idx];

  // COMBINED RESPONSE TIME-OUTS
  reg [SNP_TRK-1:0] trk_start;
  reg [SNP_TRK-1:0] trk_waiting;
  reg [SNP_TRK-1:0] query_sent;
  wire to_expire;
  wire [ST_W-1:0] to_idx;
  wire evt_other = cr_stray || cr_bad_adr || cr_dup;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      trk_start[i] = take_trk && (free_idx == i[ST_W-1:0]);
      trk_waiting[i] = (tst_q[i] != T_FREE) && !t_cr_q[i] && !t_gu_q[i] && !cr_match[i];
      query_sent[i] = msg_query && (msg_idx == i[ST_W-1:0]);
    end
  end

  bl2_fsnp_to #(
      .SNP_TRK(SNP_TRK)
  ) u_to (
      .clk(clk),
      .rst_n(rst_n),
      .ras_to_cresp(ras_to_cresp),
      .ras_to_snp(ras_to_snp),
      .ras_query_limit(ras_query_limit),
      .trk_start(trk_start),
      .trk_waiting(trk_waiting),
      .query_sent(query_sent),
      .expire_hold(evt_other || freq_qry_evt_valid),
      .query_want(query_want),
      .expire_valid(to_expire),
      .expire_idx(to_idx)
  );

  // GIVE-UP FLUSH
  // Cores left holding the line once the tracker's own XIs are done.
  reg [SNP_TRK*CORES-1:0] flush_vec;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      flush_vec[i*CORES+:CORES] = (t_xi_kind_q[i] == XI_INV) ? (t_vec_q[i] & ~t_xi_vec_q[i]) : t_vec_q[i];
    end
  end

  // TRACKER UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SNP_TRK; i = i + 1) begin
        tst_q[i] <= T_FREE;
        t_link_q[i] <= 2'd0;
        t_rtag_q[i] <= {FB_RTAG_W{1'b0}};
        t_seq_q[i] <= {FB_SEQ_W{1'b0}};
        t_line_q[i] <= {BL2_LINE_W{1'b0}};
        t_home_q[i] <= 1'b0;
        t_slot_q[i] <= {RS_W{1'b0}};
        t_role_q[i] <= ROLE_HOME;
        t_cmd_q[i] <= FC_READ_RO;
        t_way_q[i] <= 4'd0;
        t_xi_vec_q[i] <= {CORES{1'b0}};
        t_xi_kind_q[i] <= XI_INV;
        t_lc_q[i] <= 1'b0;
        t_cr_q[i] <= 1'b0;
        t_apply_q[i] <= AK_KEEP;
        t_vec_q[i] <= {CORES{1'b0}};
      end
      for (i = 0; i < READS; i = i + 1) begin
        slot_trk_q[i] <= {ST_W{1'b0}};
        slot_beats_q[i] <= 2'b00;
      end
      slot_busy_q <= {READS{1'b0}};
      slot_poison_q <= {READS{1'b0}};
      stray_q <= 1'b0;
      stray_link_q <= 2'd0;
      stray_q_payload <= {R2_PAY_W{1'b0}};
      t_gu_q <= {SNP_TRK{1'b0}};
      t_dead_q <= {SNP_TRK{1'b0}};
      t_flush_q <= {SNP_TRK{1'b0}};
    end else begin
      if (take_trk) begin
        if (xi_vec != {CORES{1'b0}}) tst_q[free_idx] <= T_XI;
        else if (role == ROLE_IM) tst_q[free_idx] <= T_DIRECT;
        else tst_q[free_idx] <= T_WAIT;
        t_link_q[free_idx] <= res_link;
        t_rtag_q[free_idx] <= res_rtag;
        t_seq_q[free_idx] <= res_seq;
        t_line_q[free_idx] <= res_line;
        t_home_q[free_idx] <= pipe_res_home_local;
        t_role_q[free_idx] <= role;
        t_cmd_q[free_idx] <= res_cmd;
        t_way_q[free_idx] <= pipe_res_way;
        t_xi_vec_q[free_idx] <= xi_vec;
        t_xi_kind_q[free_idx] <= xi_kind;
        t_lc_q[free_idx] <= answer_flags[RF_LC];
        t_cr_q[free_idx] <= 1'b0;
        t_apply_q[free_idx] <= AK_KEEP;
        t_vec_q[free_idx] <= pipe_res_vec;
      end

      // A combined response may come while the tracker still sends XIs or data. It is kept and
      // acted on when the tracker is back to waiting.
      if (cr_hit && !cr_notice) begin
        t_cr_q[cr_idx] <= 1'b1;
        t_apply_q[cr_idx] <= cr_apply;
        if (tst_q[cr_idx] == T_WAIT) begin
          if (cr_reads) tst_q[cr_idx] <= T_READ;
          else if (t_role_q[cr_idx] != ROLE_HOME) tst_q[cr_idx] <= T_APPLY;
          else tst_q[cr_idx] <= T_FRESP;
        end
      end

      if (xi_fire) tst_q[xi_pick] <= T_XI_WAIT;
      if (xi_done_mine && (tst_q[xi_done_idx] == T_XI_WAIT)) begin
        if (t_flush_q[xi_done_idx]) tst_q[xi_done_idx] <= T_APPLY;
        else if (t_role_q[xi_done_idx] == ROLE_IM) tst_q[xi_done_idx] <= T_DIRECT;
        else tst_q[xi_done_idx] <= t_cr_q[xi_done_idx] ? T_APPLY : T_WAIT;
      end

      if (direct_grant) begin
        tst_q[tp_pick] <= T_MEM;
        t_slot_q[tp_pick] <= tp_pick[RS_W-1:0];
        slot_busy_q[tp_pick[RS_W-1:0]] <= 1'b1;
        slot_trk_q[tp_pick[RS_W-1:0]] <= tp_pick;
        slot_beats_q[tp_pick[RS_W-1:0]] <= 2'b00;
        slot_poison_q[tp_pick[RS_W-1:0]] <= 1'b0;
      end
      if (apply_grant) tst_q[tp_pick] <= T_APPLY_WAIT;
      if (res_trk && (tst_q[res_idx] == T_APPLY_WAIT)) begin
        if (!t_gu_q[res_idx]) tst_q[res_idx] <= T_FRESP;
        else if ((t_role_q[res_idx] == ROLE_IM) && t_home_q[res_idx]) tst_q[res_idx] <= T_WBACK;
        else tst_q[res_idx] <= T_FREE;
      end
      if (wb_any && fsnp_wb_ready) tst_q[wb_idx] <= T_FREE;

      if (dat_mine) begin
        slot_beats_q[dat_slot] <= dat_beats;
        if (pipe_dat_poison) slot_poison_q[dat_slot] <= 1'b1;
        if (dat_beats == 2'b11) tst_q[slot_trk_q[dat_slot]] <= T_DTAG;
      end

      if (cr_stray) begin
        stray_q <= 1'b1;
        stray_link_q <= cr_link;
        stray_q_payload <= stray_payload;
      end else if (stray_send) begin
        stray_q <= 1'b0;
      end

      if (rd_fire) begin
        tst_q[rd_idx] <= T_MEM;
        t_slot_q[rd_idx] <= free_slot;
        slot_busy_q[free_slot] <= 1'b1;
        slot_trk_q[free_slot] <= rd_idx;
        slot_beats_q[free_slot] <= 2'b00;
        slot_poison_q[free_slot] <= 1'b0;
      end

      if (rdat_mine) begin
        slot_beats_q[rdat_slot] <= rdat_beats;
        if (home_rdat_poison) slot_poison_q[rdat_slot] <= 1'b1;
        if (rdat_beats == 2'b11) tst_q[slot_trk_q[rdat_slot]] <= T_DTAG;
      end

      if (msg_send && !msg_query) tst_q[msg_idx] <= (tst_q[msg_idx] == T_DTAG) ? T_DATA : T_FREE;

      for (l = 0; l < LW; l = l + 1) begin
        if (tx_last[l]) begin
          if (t_role_q[tx_trk_q[l]] == ROLE_HOME) tst_q[tx_trk_q[l]] <= T_FRESP;
          else if (t_cr_q[tx_trk_q[l]] || (cr_hit && !cr_notice && (cr_idx == tx_trk_q[l])))
            tst_q[tx_trk_q[l]] <= T_APPLY;
          else tst_q[tx_trk_q[l]] <= T_WAIT;
          slot_busy_q[t_slot_q[tx_trk_q[l]]] <= 1'b0;
        end
      end

      // CONTAINMENT
      // A tracker whose link is down skips its data send. One that gave up releases from the
      // wait: an IM or read-only copy is invalidated by an apply pass first, after the XIs the
      // tracker already started, and no final response is sent. Cores that still hold the line
      // after those XIs (a read left them a copy, or the owner was only demoted) are
      // invalidated by one more XI job before the apply pass, to keep inclusion.
      for (i = 0; i < SNP_TRK; i = i + 1) begin
        if ((tst_q[i] != T_FREE) && dead_now[i]) t_dead_q[i] <= 1'b1;
        if ((tst_q[i] == T_DATA) && dead_now[i] && !tx_owns[i]) begin
          if (t_role_q[i] == ROLE_HOME) tst_q[i] <= T_FRESP;
          else if (t_cr_q[i]) tst_q[i] <= T_APPLY;
          else tst_q[i] <= T_WAIT;
          slot_busy_q[t_slot_q[i]] <= 1'b0;
        end
        if ((tst_q[i] == T_WAIT) && t_gu_q[i]) begin
          if (t_role_q[i] == ROLE_HOME) begin
            tst_q[i] <= T_FREE;
          end else if (flush_vec[i*CORES+:CORES] != {CORES{1'b0}}) begin
            tst_q[i] <= T_XI;
            t_xi_vec_q[i] <= flush_vec[i*CORES+:CORES];
            t_xi_kind_q[i] <= XI_INV;
            t_flush_q[i] <= 1'b1;
            t_apply_q[i] <= AK_INV;
          end else begin
            tst_q[i] <= T_APPLY;
            t_apply_q[i] <= AK_INV;
          end
        end
      end
      if (to_expire) t_gu_q[to_idx] <= 1'b1;
      if (take_trk) begin
        t_gu_q[free_idx] <= 1'b0;
        t_dead_q[free_idx] <= 1'b0;
        t_flush_q[free_idx] <= 1'b0;
      end
    end
  end

  // INCOMING CAST-OUTS
  wire [SNP_TRK*BL2_LINE_W-1:0] snp_busy_line;
  reg [SNP_TRK-1:0] snp_busy_valid;

  generate
    for (gt = 0; gt < SNP_TRK; gt = gt + 1) begin : g_busy
      assign snp_busy_line[gt*BL2_LINE_W+:BL2_LINE_W] = t_line_q[gt];
    end
  endgenerate

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) snp_busy_valid[i] = (tst_q[i] != T_FREE);
  end

  bl2_fsnp_co #(
      .LINKS(LINKS),
      .NREQ(NREQ),
      .SNP_TRK(SNP_TRK),
      .SLOTS(CO_SLOTS)
  ) u_co (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .co_r1_valid(mux_snp_r1_dlv_valid & ~r1_bcast),
      .mux_r1_dlv_type(mux_r1_dlv_type),
      .mux_r1_dlv_beat(mux_r1_dlv_beat),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .co_r1_ready(co_r1_ready),
      .co_r2_valid(r2_dtag),
      .mux_r2_dlv_data(mux_r2_dlv_data),
      .co_r2_ready(co_r2_ready),
      .snp_busy_valid(snp_busy_valid),
      .snp_busy_line(snp_busy_line),
      .freq_hold_valid(freq_hold_valid),
      .freq_hold_line(freq_hold_line),
      .fsnp_cin_valid(fsnp_cin_valid),
      .fsnp_cin_trk(fsnp_cin_trk),
      .fsnp_cin_line(fsnp_cin_line),
      .pipe_cin_ready(pipe_cin_ready),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .co_tb_rd_data(co_tb_rd_data),
      .co_tb_rd_poison(co_tb_rd_poison),
      .fsnp_cow_valid(fsnp_cow_valid),
      .fsnp_cow_beat(fsnp_cow_beat),
      .fsnp_cow_line(fsnp_cow_line),
      .fsnp_cow_data(fsnp_cow_data),
      .fsnp_cow_poison(fsnp_cow_poison),
      .home_cow_ready(home_cow_ready),
      .co_hold_valid(co_hold_valid),
      .co_hold_line(co_hold_line),
      .co_ans_valid(co_ans_valid),
      .co_ans_link(co_ans_link),
      .co_ans_payload(co_ans_payload),
      .co_ans_ready(co_ans_send)
  );

  // EVENTS
  // A stray query from the requester goes after the combined-response events of the cycle and
  // ahead of the time-outs.
  assign fsnp_qry_evt_take = freq_qry_evt_valid && !evt_other;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsnp_evt_valid <= 1'b0;
      fsnp_evt_code <= 8'd0;
      fsnp_evt_addr <= {BL2_PA_W{1'b0}};
      fsnp_evt_syndrome <= 16'd0;
    end else begin
      fsnp_evt_valid <= evt_other || fsnp_qry_evt_take || to_expire;
      if (evt_other) begin
        fsnp_evt_code <= FS_EVT_CRESP_STRAY;
        fsnp_evt_addr <= {BL2_PA_W{1'b0}};
        fsnp_evt_syndrome <= {12'd0, cr_msg[B2_SRC_LSB+:2], cr_link};
      end else if (fsnp_qry_evt_take) begin
        fsnp_evt_code <= FS_EVT_QUERY_STRAY;
        fsnp_evt_addr <= {BL2_PA_W{1'b0}};
        fsnp_evt_syndrome <= freq_qry_evt_syndrome;
      end else if (to_expire) begin
        if ((tst_q[to_idx] == T_XI) || (tst_q[to_idx] == T_XI_WAIT) || (tst_q[to_idx] == T_DIRECT) ||
            (tst_q[to_idx] == T_MEM))
          fsnp_evt_code <= FS_EVT_OWN_TIMEOUT;
        else if (t_role_q[to_idx] == ROLE_IM) fsnp_evt_code <= FS_EVT_IM_TIMEOUT;
        else fsnp_evt_code <= FS_EVT_CRESP_TIMEOUT;
        fsnp_evt_addr <= {t_line_q[to_idx], 6'd0};
        fsnp_evt_syndrome <= {12'd0, t_rtag_q[to_idx][FB_RTAG_W-1-:2], t_link_q[to_idx]};
      end
    end
  end

endmodule
