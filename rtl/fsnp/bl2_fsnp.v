// Snooper of one slice: snoop queue, snoop trackers, partial and final responses, home data
module bl2_fsnp #(
    parameter integer CORES = 16,
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer SNP_TRK = 16,
    parameter integer SNPQ_DEPTH = 24  // entries per link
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
    fsnp_cin_hold_valid,
    fsnp_cin_hold_line,
    fsnp_co_busy_valid,
    fsnp_co_arrive_valid,
    fsnp_co_arrive_line,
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
    freq_hold_reads,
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
    home_mrd_blocked,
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
    mux_snp_tag_drop,
    snp_r1_dlv_ready,
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_snp_r2_dlv_valid,
    snp_r2_dlv_ready,
    fsnp_evt_valid,
    fsnp_evt_code,
    fsnp_evt_addr,
    fsnp_evt_syndrome,
    lnk_up_next,
    ras_to_cresp,
    ras_to_snp,
    ras_query_limit,
    fsnp_wb_valid,
    fsnp_wb_ready,
    fsnp_wb_line,
    fsnp_cin_valid,
    fsnp_cin_trk,
    fsnp_cin_line,
    fsnp_cin_writeback,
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
  `include "bl2_fsnp.vh"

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
  output wire [CO_SLOTS-1:0] fsnp_cin_hold_valid;  // remote cast-outs held, for the P1 compare
  output wire [CO_SLOTS*BL2_LINE_W-1:0] fsnp_cin_hold_line;
  output wire [CO_SLOTS-1:0] fsnp_co_busy_valid;  // same lines, until the home's cast-out path has them
  output wire fsnp_co_arrive_valid;  // a remote cast-out command taken, a cycle late
  output wire [BL2_LINE_W-1:0] fsnp_co_arrive_line;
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
  input wire [NREQ-1:0] freq_hold_reads;
  input wire [NREQ*BL2_LINE_W-1:0] freq_hold_line;
  input wire [NREQ-1:0] freq_hold_fv;
  output wire fsnp_lost_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_lost_trk;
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
  input wire [READS-1:0] home_mrd_blocked;  // per read slot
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
  input wire [LW-1:0] mux_snp_tag_drop;  // cast-out data tag whose data message was lost
  output wire [LW-1:0] snp_r1_dlv_ready;
  input wire [LW*3-1:0] mux_r2_dlv_type;
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  input wire [LW-1:0] mux_snp_r2_dlv_valid;
  output wire [LW-1:0] snp_r2_dlv_ready;
  output wire fsnp_evt_valid;
  output wire [7:0] fsnp_evt_code;
  output wire [BL2_PA_W-1:0] fsnp_evt_addr;
  output wire [15:0] fsnp_evt_syndrome;
  input wire [LW-1:0] lnk_up_next;  // link up in the next cycle
  input wire [BL2_TO_W-1:0] ras_to_cresp;
  input wire [BL2_TO_W-1:0] ras_to_snp;
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  output wire fsnp_wb_valid;
  input wire fsnp_wb_ready;
  output wire [BL2_LINE_W-1:0] fsnp_wb_line;
  output wire fsnp_cin_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_cin_trk;
  output wire [BL2_LINE_W-1:0] fsnp_cin_line;
  output wire fsnp_cin_writeback;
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

  // BETWEEN THE PARTS
  wire sq_empty;
  wire [SQ_W-1:0] sq_head;
  wire sq_head_aborted;
  /* verilator lint_off UNUSEDSIGNAL */
  wire sq_drop;  // read only by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire stray_abort;
  wire [FB_SEQ_W-1:0] stray_abort_seq;
  wire [LW-1:0] r1_bcast;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LW-1:0] out_full;  // read only by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LW-1:0] out_room;
  wire sq_pop;
  wire [FL_W:0] inflight_q;
  wire trk_grant;
  wire res_queue;
  wire res_trk;
  wire [SNP_TRK-1:0] t_allowed;
  wire [BL2_LINE_W-1:0] res_line;
  wire [2:0] res_cmd;
  wire [FB_SEQ_W-1:0] res_seq;
  wire [FB_RTAG_W-1:0] res_rtag;
  wire [1:0] res_link;
  wire [1:0] role;
  wire [CORES-1:0] xi_vec;
  wire xi_kind;
  wire [RF_W-1:0] found_flags;
  wire take_trk;
  wire [R2_PAY_W-1:0] presp_payload;
  wire [LW-1:0] co_r1_ready;
  wire trk_pass;
  wire [ST_W-1:0] tp_idx;
  wire [3:0] tp_type;
  wire [SNP_TRK*4-1:0] tst_all;
  wire [SNP_TRK*2-1:0] t_role_all;
  wire [SNP_TRK*2-1:0] t_link_all;
  wire [SNP_TRK*FB_RTAG_W-1:0] t_rtag_all;
  wire [SNP_TRK*FB_SEQ_W-1:0] t_seq_all;
  wire [SNP_TRK*BL2_LINE_W-1:0] t_line_all;
  wire [SNP_TRK*RS_W-1:0] t_slot_all;
  wire [SNP_TRK-1:0] dead_now;
  wire [SNP_TRK-1:0] t_free;
  wire [CO_SLOTS-1:0] co_hold_valid;
  wire [CO_SLOTS*BL2_LINE_W-1:0] co_hold_line;

  assign fsnp_cin_hold_valid = co_hold_valid;
  assign fsnp_cin_hold_line = co_hold_line;

  wire stray_q;
  wire [1:0] stray_link_q;
  wire [R2_PAY_W-1:0] stray_q_payload;
  wire [READS-1:0] slot_poison_q;
  wire dat_mine;
  wire [RS_W-1:0] dat_slot;
  wire dat_last;
  wire [ST_W-1:0] dat_last_trk;
  wire dat_last_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  wire pass_read_p6;  // read only by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire rdat_mine;
  wire [RS_W-1:0] rdat_slot;
  wire [SNP_TRK-1:0] query_want;
  wire co_ans_valid;
  wire [1:0] co_ans_link;
  wire [R2_PAY_W-1:0] co_ans_payload;
  wire [LW-1:0] out_push;
  wire [LW*OUT_W-1:0] out_wdata_all;
  wire [ST_W-1:0] msg_idx;
  wire msg_query;
  wire msg_send;
  wire stray_send;
  wire co_ans_send;
  wire [LW*ST_W-1:0] tx_trk_all;
  wire [LW-1:0] tx_last;
  wire [SNP_TRK-1:0] tx_owns;

  // LINK UP COPIES
  // Each part reads a copy of its own, loaded from the link's next state, so the copies equal
  // the link's up state in every cycle without its wide fan-out over the die. They are marked
  // keep because synthesis would otherwise join the equal copies of all slices into one.
  (* keep *) reg [LW-1:0] intake_up_q;
  (* keep *) reg [LW-1:0] pass_up_q;
  (* keep *) reg [LW-1:0] trk_up_q;
  (* keep *) reg [LW-1:0] send_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_up_q <= {LW{1'b0}};
      pass_up_q <= {LW{1'b0}};
      trk_up_q <= {LW{1'b0}};
      send_up_q <= {LW{1'b0}};
    end else begin
      intake_up_q <= lnk_up_next;
      pass_up_q <= lnk_up_next;
      trk_up_q <= lnk_up_next;
      send_up_q <= lnk_up_next;
    end
  end

  bl2_fsnp_intake #(
      .CORES(CORES),
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .SNP_TRK(SNP_TRK),
      .SNPQ_DEPTH(SNPQ_DEPTH)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .mux_snp_r2_ready(mux_snp_r2_ready),
      .mux_r1_dlv_type(mux_r1_dlv_type),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid),
      .lnk_up(intake_up_q),
      .sq_pop(sq_pop),
      .co_r1_ready(co_r1_ready),
      .out_push(out_push),
      .out_wdata_all(out_wdata_all),
      .inflight_q(inflight_q),
      .abort_valid(stray_abort),
      .abort_link(fsnp_cr_link),
      .abort_rtag(fsnp_cr_rtag),
      .abort_seq(stray_abort_seq),
      .fsnp_fv_valid(fsnp_fv_valid),
      .fsnp_fv_link(fsnp_fv_link),
      .fsnp_fv_rtag(fsnp_fv_rtag),
      .fsnp_fv_line(fsnp_fv_line),
      .snp_r2_valid(snp_r2_valid),
      .snp_r2_type(snp_r2_type),
      .snp_r2_data(snp_r2_data),
      .snp_r1_dlv_ready(snp_r1_dlv_ready),
      .sq_empty(sq_empty),
      .sq_head(sq_head),
      .sq_head_aborted(sq_head_aborted),
      .r1_bcast(r1_bcast),
      .out_full(out_full),
      .out_room(out_room)
  );

  bl2_fsnp_pass #(
      .CORES(CORES),
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .SNP_TRK(SNP_TRK),
      .SNPQ_DEPTH(SNPQ_DEPTH)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .pipe_snp_ready(pipe_snp_ready),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_state(pipe_res_state),
      .pipe_res_vec(pipe_res_vec),
      .pipe_res_home_local(pipe_res_home_local),
      .freq_hold_valid(freq_hold_valid),
      .freq_hold_open(freq_hold_open),
      .freq_hold_line(freq_hold_line),
      .freq_hold_fv(freq_hold_fv),
      .lnk_up(pass_up_q),
      .sq_empty(sq_empty),
      .sq_head(sq_head),
      .sq_head_aborted(sq_head_aborted),
      .abort_valid(stray_abort),
      .abort_link(fsnp_cr_link),
      .abort_rtag(fsnp_cr_rtag),
      .abort_seq(stray_abort_seq),
      .out_room(out_room),
      .trk_pass(trk_pass),
      .tp_idx(tp_idx),
      .tp_type(tp_type),
      .tst_all(tst_all),
      .t_role_all(t_role_all),
      .t_line_all(t_line_all),
      .t_free(t_free),
      .co_hold_valid(co_hold_valid),
      .co_hold_line(co_hold_line),
      .fsnp_pass_valid(fsnp_pass_valid),
      .fsnp_pass_trk(fsnp_pass_trk),
      .fsnp_pass_type(fsnp_pass_type),
      .fsnp_lost_valid(fsnp_lost_valid),
      .fsnp_lost_trk(fsnp_lost_trk),
      .sq_pop(sq_pop),
      .sq_drop(sq_drop),
      .inflight_q(inflight_q),
      .trk_grant(trk_grant),
      .res_queue(res_queue),
      .res_trk(res_trk),
      .t_allowed(t_allowed),
      .res_line(res_line),
      .res_cmd(res_cmd),
      .res_seq(res_seq),
      .res_rtag(res_rtag),
      .res_link(res_link),
      .role(role),
      .xi_vec(xi_vec),
      .xi_kind(xi_kind),
      .found_flags(found_flags),
      .take_trk(take_trk),
      .presp_payload(presp_payload)
  );

  bl2_fsnp_trk #(
      .CORES(CORES),
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .SNP_TRK(SNP_TRK),
      .SNPQ_DEPTH(SNPQ_DEPTH)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_way(pipe_res_way),
      .pipe_res_vec(pipe_res_vec),
      .pipe_res_home_local(pipe_res_home_local),
      .pipe_dat_valid(pipe_dat_valid),
      .pipe_dat_class(pipe_dat_class),
      .pipe_dat_trk(pipe_dat_trk),
      .xi_done_trk(xi_done_trk),
      .pipe_dat_beat(pipe_dat_beat),
      .pipe_dat_poison(pipe_dat_poison),
      .xi_job_ready_snp(xi_job_ready_snp),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .freq_hold_valid(freq_hold_valid),
      .freq_hold_reads(freq_hold_reads),
      .freq_hold_line(freq_hold_line),
      .home_fsnp_rd_ready(home_fsnp_rd_ready),
      .home_mrd_blocked(home_mrd_blocked),
      .home_rdat_valid(home_rdat_valid),
      .home_rdat_class(home_rdat_class),
      .home_rdat_trk(home_rdat_trk),
      .home_rdat_beat(home_rdat_beat),
      .home_rdat_poison(home_rdat_poison),
      .mux_r1_dlv_type(mux_r1_dlv_type),
      .mux_r1_dlv_beat(mux_r1_dlv_beat),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid),
      .mux_snp_tag_drop(mux_snp_tag_drop),
      .mux_r2_dlv_type(mux_r2_dlv_type),
      .mux_r2_dlv_data(mux_r2_dlv_data),
      .mux_snp_r2_dlv_valid(mux_snp_r2_dlv_valid),
      .lnk_up(trk_up_q),
      .ras_to_cresp(ras_to_cresp),
      .ras_to_snp(ras_to_snp),
      .ras_query_limit(ras_query_limit),
      .fsnp_wb_ready(fsnp_wb_ready),
      .pipe_cin_ready(pipe_cin_ready),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .home_cow_ready(home_cow_ready),
      .freq_qry_evt_valid(freq_qry_evt_valid),
      .freq_qry_evt_syndrome(freq_qry_evt_syndrome),
      .sq_head(sq_head),
      .r1_bcast(r1_bcast),
      .trk_grant(trk_grant),
      .res_trk(res_trk),
      .t_allowed(t_allowed),
      .res_line(res_line),
      .res_cmd(res_cmd),
      .res_seq(res_seq),
      .res_rtag(res_rtag),
      .res_link(res_link),
      .role(role),
      .xi_vec(xi_vec),
      .xi_kind(xi_kind),
      .found_flags(found_flags),
      .take_trk(take_trk),
      .msg_idx(msg_idx),
      .msg_query(msg_query),
      .msg_send(msg_send),
      .stray_send(stray_send),
      .co_ans_send(co_ans_send),
      .tx_trk_all(tx_trk_all),
      .tx_last(tx_last),
      .tx_owns(tx_owns),
      .fsnp_pass_line(fsnp_pass_line),
      .fsnp_pass_way(fsnp_pass_way),
      .fsnp_pass_xi_vec(fsnp_pass_xi_vec),
      .fsnp_pass_xi_kind(fsnp_pass_xi_kind),
      .fsnp_pass_status(fsnp_pass_status),
      .fsnp_act_valid(fsnp_act_valid),
      .fsnp_act_line(fsnp_act_line),
      .fsnp_pin_valid(fsnp_pin_valid),
      .fsnp_pin_way(fsnp_pin_way),
      .fsnp_xi_valid(fsnp_xi_valid),
      .fsnp_xi_trk(fsnp_xi_trk),
      .fsnp_xi_vec(fsnp_xi_vec),
      .fsnp_xi_kind(fsnp_xi_kind),
      .fsnp_xi_line(fsnp_xi_line),
      .fsnp_cr_valid(fsnp_cr_valid),
      .fsnp_cr_link(fsnp_cr_link),
      .fsnp_cr_rtag(fsnp_cr_rtag),
      .fsnp_cr_reject(fsnp_cr_reject),
      .stray_abort(stray_abort),
      .stray_abort_seq(stray_abort_seq),
      .fsnp_rd_valid(fsnp_rd_valid),
      .fsnp_rd_slot(fsnp_rd_slot),
      .fsnp_rd_line(fsnp_rd_line),
      .snp_r2_dlv_ready(snp_r2_dlv_ready),
      .fsnp_evt_valid(fsnp_evt_valid),
      .fsnp_evt_code(fsnp_evt_code),
      .fsnp_evt_addr(fsnp_evt_addr),
      .fsnp_evt_syndrome(fsnp_evt_syndrome),
      .fsnp_wb_valid(fsnp_wb_valid),
      .fsnp_wb_line(fsnp_wb_line),
      .fsnp_cin_valid(fsnp_cin_valid),
      .fsnp_cin_trk(fsnp_cin_trk),
      .fsnp_cin_line(fsnp_cin_line),
      .fsnp_cin_writeback(fsnp_cin_writeback),
      .co_tb_rd_data(co_tb_rd_data),
      .co_tb_rd_poison(co_tb_rd_poison),
      .fsnp_cow_valid(fsnp_cow_valid),
      .fsnp_cow_beat(fsnp_cow_beat),
      .fsnp_cow_line(fsnp_cow_line),
      .fsnp_cow_data(fsnp_cow_data),
      .fsnp_cow_poison(fsnp_cow_poison),
      .fsnp_qry_evt_take(fsnp_qry_evt_take),
      .co_r1_ready(co_r1_ready),
      .trk_pass(trk_pass),
      .tp_idx(tp_idx),
      .tp_type(tp_type),
      .tst_all(tst_all),
      .t_role_all(t_role_all),
      .t_link_all(t_link_all),
      .t_rtag_all(t_rtag_all),
      .t_seq_all(t_seq_all),
      .t_line_all(t_line_all),
      .t_slot_all(t_slot_all),
      .dead_now(dead_now),
      .t_free(t_free),
      .co_hold_valid(co_hold_valid),
      .co_hold_line(co_hold_line),
      .co_busy_valid(fsnp_co_busy_valid),
      .co_arrive_valid(fsnp_co_arrive_valid),
      .co_arrive_line(fsnp_co_arrive_line),
      .stray_q(stray_q),
      .stray_link_q(stray_link_q),
      .stray_q_payload(stray_q_payload),
      .slot_poison_q(slot_poison_q),
      .dat_mine(dat_mine),
      .dat_slot(dat_slot),
      .dat_last(dat_last),
      .dat_last_trk(dat_last_trk),
      .dat_last_poison(dat_last_poison),
      .pass_read_p6(pass_read_p6),
      .rdat_mine(rdat_mine),
      .rdat_slot(rdat_slot),
      .query_want(query_want),
      .co_ans_valid(co_ans_valid),
      .co_ans_link(co_ans_link),
      .co_ans_payload(co_ans_payload)
  );

  bl2_fsnp_send #(
      .CORES(CORES),
      .LINKS(LINKS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .SNP_TRK(SNP_TRK),
      .SNPQ_DEPTH(SNPQ_DEPTH)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .pipe_dat_beat(pipe_dat_beat),
      .pipe_dat_data(pipe_dat_data),
      .home_rdat_beat(home_rdat_beat),
      .home_rdat_data(home_rdat_data),
      .mux_snp_r1_ready(mux_snp_r1_ready),
      .lnk_up(send_up_q),
      .out_room(out_room),
      .res_queue(res_queue),
      .tst_all(tst_all),
      .t_link_all(t_link_all),
      .t_rtag_all(t_rtag_all),
      .t_seq_all(t_seq_all),
      .t_line_all(t_line_all),
      .t_slot_all(t_slot_all),
      .dead_now(dead_now),
      .res_link(res_link),
      .presp_payload(presp_payload),
      .stray_q(stray_q),
      .stray_link_q(stray_link_q),
      .stray_q_payload(stray_q_payload),
      .slot_poison_q(slot_poison_q),
      .dat_mine(dat_mine),
      .dat_slot(dat_slot),
      .dat_last(dat_last),
      .dat_last_trk(dat_last_trk),
      .dat_last_poison(dat_last_poison),
      .rdat_mine(rdat_mine),
      .rdat_slot(rdat_slot),
      .query_want(query_want),
      .co_ans_valid(co_ans_valid),
      .co_ans_link(co_ans_link),
      .co_ans_payload(co_ans_payload),
      .snp_r1_valid(snp_r1_valid),
      .snp_r1_type(snp_r1_type),
      .snp_r1_data(snp_r1_data),
      .out_push(out_push),
      .out_wdata_all(out_wdata_all),
      .msg_idx(msg_idx),
      .msg_query(msg_query),
      .msg_send(msg_send),
      .stray_send(stray_send),
      .co_ans_send(co_ans_send),
      .tx_trk_all(tx_trk_all),
      .tx_last(tx_last),
      .tx_owns(tx_owns)
  );

endmodule
