// Snoop trackers: combined responses, reads, passes, XI jobs, time-outs and events
module bl2_fsnp_trk #(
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
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_way,
    pipe_res_vec,
    pipe_res_home_local,
    pipe_dat_valid,
    pipe_dat_class,
    pipe_dat_trk,
    xi_done_trk,
    pipe_dat_beat,
    pipe_dat_poison,
    xi_job_ready_snp,
    xi_done_valid,
    xi_done_class,
    freq_hold_valid,
    freq_hold_reads,
    freq_hold_line,
    home_fsnp_rd_ready,
    home_mrd_blocked,
    home_rdat_valid,
    home_rdat_class,
    home_rdat_trk,
    home_rdat_beat,
    home_rdat_poison,
    mux_r1_dlv_type,
    mux_r1_dlv_beat,
    mux_r1_dlv_data,
    mux_snp_r1_dlv_valid,
    mux_snp_tag_drop,
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_snp_r2_dlv_valid,
    lnk_up,
    ras_to_cresp,
    ras_to_snp,
    ras_query_limit,
    fsnp_wb_ready,
    pipe_cin_ready,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    home_cow_ready,
    freq_qry_evt_valid,
    freq_qry_evt_syndrome,
    sq_head,
    r1_bcast,
    trk_grant,
    res_trk,
    t_allowed,
    res_line,
    res_cmd,
    res_seq,
    res_rtag,
    res_link,
    role,
    xi_vec,
    xi_kind,
    found_flags,
    take_trk,
    msg_idx,
    msg_query,
    msg_send,
    stray_send,
    co_ans_send,
    tx_trk_all,
    tx_last,
    tx_owns,
    fsnp_pass_line,
    fsnp_pass_way,
    fsnp_pass_xi_vec,
    fsnp_pass_xi_kind,
    fsnp_pass_status,
    fsnp_act_valid,
    fsnp_act_line,
    fsnp_pin_valid,
    fsnp_pin_way,
    fsnp_xi_valid,
    fsnp_xi_trk,
    fsnp_xi_vec,
    fsnp_xi_kind,
    fsnp_xi_line,
    fsnp_cr_valid,
    fsnp_cr_link,
    fsnp_cr_rtag,
    fsnp_cr_reject,
    stray_abort,
    stray_abort_seq,
    fsnp_rd_valid,
    fsnp_rd_slot,
    fsnp_rd_line,
    snp_r2_dlv_ready,
    fsnp_evt_valid,
    fsnp_evt_code,
    fsnp_evt_addr,
    fsnp_evt_syndrome,
    fsnp_wb_valid,
    fsnp_wb_line,
    fsnp_cin_valid,
    fsnp_cin_trk,
    fsnp_cin_line,
    fsnp_cin_writeback,
    co_tb_rd_data,
    co_tb_rd_poison,
    fsnp_cow_valid,
    fsnp_cow_beat,
    fsnp_cow_line,
    fsnp_cow_data,
    fsnp_cow_poison,
    fsnp_qry_evt_take,
    co_r1_ready,
    trk_pass,
    tp_idx,
    tp_type,
    tst_all,
    t_role_all,
    t_link_all,
    t_rtag_all,
    t_seq_all,
    t_line_all,
    t_slot_all,
    dead_now,
    t_free,
    co_hold_valid,
    co_hold_line,
    co_busy_valid,
    co_arrive_valid,
    co_arrive_line,
    stray_q,
    stray_link_q,
    stray_q_payload,
    slot_poison_q,
    dat_mine,
    dat_slot,
    dat_last,
    dat_last_trk,
    dat_last_poison,
    pass_read_p6,
    rdat_mine,
    rdat_slot,
    query_want,
    co_ans_valid,
    co_ans_link,
    co_ans_payload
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
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_res_trk;  // queue passes carry their flight slot only
  input wire [3:0] pipe_res_code;
  input wire [3:0] pipe_res_way;
  input wire [CORES-1:0] pipe_res_vec;
  input wire pipe_res_home_local;
  input wire pipe_dat_valid;
  input wire [2:0] pipe_dat_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] pipe_dat_trk;  // a direct read uses its tracker's slot
  input wire [BL2_TRK_ID_W-1:0] xi_done_trk;  // snoop jobs are numbered from 16
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pipe_dat_beat;
  input wire pipe_dat_poison;
  input wire xi_job_ready_snp;
  input wire xi_done_valid;
  input wire [2:0] xi_done_class;
  input wire [NREQ-1:0] freq_hold_valid;
  input wire [NREQ-1:0] freq_hold_reads;
  input wire [NREQ*BL2_LINE_W-1:0] freq_hold_line;
  input wire home_fsnp_rd_ready;
  input wire [READS-1:0] home_mrd_blocked;  // per read slot
  input wire home_rdat_valid;
  input wire [2:0] home_rdat_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] home_rdat_trk;  // a read slot for this class
  /* verilator lint_on UNUSEDSIGNAL */
  input wire home_rdat_beat;
  input wire home_rdat_poison;
  input wire [LW*3-1:0] mux_r1_dlv_type;
  input wire [LW-1:0] mux_r1_dlv_beat;
  input wire [LW*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  input wire [LW-1:0] mux_snp_r1_dlv_valid;
  input wire [LW-1:0] mux_snp_tag_drop;
  input wire [LW*3-1:0] mux_r2_dlv_type;
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  input wire [LW-1:0] mux_snp_r2_dlv_valid;
  input wire [LW-1:0] lnk_up;
  input wire [BL2_TO_W-1:0] ras_to_cresp;
  input wire [BL2_TO_W-1:0] ras_to_snp;
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  input wire fsnp_wb_ready;
  input wire pipe_cin_ready;
  input wire pipe_tb_rd_en;
  input wire [2:0] pipe_tb_rd_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_tb_rd_trk;
  input wire pipe_tb_rd_beat;
  input wire home_cow_ready;
  input wire freq_qry_evt_valid;  // the requester's stray query, logged here as code 4
  input wire [15:0] freq_qry_evt_syndrome;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SQ_W-1:0] sq_head;  // only the line is read here
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LW-1:0] r1_bcast;
  input wire trk_grant;
  input wire res_trk;
  input wire [SNP_TRK-1:0] t_allowed;
  input wire [BL2_LINE_W-1:0] res_line;
  input wire [2:0] res_cmd;
  input wire [FB_SEQ_W-1:0] res_seq;
  input wire [FB_RTAG_W-1:0] res_rtag;
  input wire [1:0] res_link;
  input wire [1:0] role;
  input wire [CORES-1:0] xi_vec;
  input wire xi_kind;
  input wire [RF_W-1:0] found_flags;
  input wire take_trk;
  input wire [ST_W-1:0] msg_idx;
  input wire msg_query;
  input wire msg_send;
  input wire stray_send;
  input wire co_ans_send;
  input wire [LW*ST_W-1:0] tx_trk_all;
  input wire [LW-1:0] tx_last;
  input wire [SNP_TRK-1:0] tx_owns;
  output wire [BL2_LINE_W-1:0] fsnp_pass_line;
  output wire [3:0] fsnp_pass_way;
  output wire [CORES-1:0] fsnp_pass_xi_vec;
  output wire fsnp_pass_xi_kind;
  output wire [2:0] fsnp_pass_status;
  output wire [SNP_TRK-1:0] fsnp_act_valid;
  output wire [SNP_TRK*BL2_LINE_W-1:0] fsnp_act_line;
  output wire [SNP_TRK-1:0] fsnp_pin_valid;
  output wire [SNP_TRK*4-1:0] fsnp_pin_way;
  output wire fsnp_xi_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_xi_trk;
  output wire [CORES-1:0] fsnp_xi_vec;
  output wire fsnp_xi_kind;
  output wire [BL2_LINE_W-1:0] fsnp_xi_line;
  output wire fsnp_cr_valid;  // combined response or NOTICE copy taken
  output wire [1:0] fsnp_cr_link;
  output wire [FB_RTAG_W-1:0] fsnp_cr_rtag;
  output wire fsnp_cr_reject;
  output wire stray_abort;  // ABORT for a snoop not tracked, its link and rtag as fsnp_cr_*
  output wire [FB_SEQ_W-1:0] stray_abort_seq;
  output wire fsnp_rd_valid;
  output wire [RS_W-1:0] fsnp_rd_slot;
  output wire [BL2_LINE_W-1:0] fsnp_rd_line;
  output wire [LW-1:0] snp_r2_dlv_ready;
  output reg fsnp_evt_valid;
  output reg [7:0] fsnp_evt_code;
  output reg [BL2_PA_W-1:0] fsnp_evt_addr;
  output reg [15:0] fsnp_evt_syndrome;
  output wire fsnp_wb_valid;
  output wire [BL2_LINE_W-1:0] fsnp_wb_line;
  output wire fsnp_cin_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_cin_trk;
  output wire [BL2_LINE_W-1:0] fsnp_cin_line;
  output wire fsnp_cin_writeback;
  output wire [BL2_BEAT_W-1:0] co_tb_rd_data;
  output wire co_tb_rd_poison;
  output wire fsnp_cow_valid;
  output wire fsnp_cow_beat;
  output wire [BL2_LINE_W-1:0] fsnp_cow_line;
  output wire [BL2_BEAT_W-1:0] fsnp_cow_data;
  output wire fsnp_cow_poison;
  output wire fsnp_qry_evt_take;
  output wire [LW-1:0] co_r1_ready;
  output wire trk_pass;
  output wire [ST_W-1:0] tp_idx;
  output wire [3:0] tp_type;
  output wire [SNP_TRK*4-1:0] tst_all;
  output wire [SNP_TRK*2-1:0] t_role_all;
  output wire [SNP_TRK*2-1:0] t_link_all;
  output wire [SNP_TRK*FB_RTAG_W-1:0] t_rtag_all;
  output wire [SNP_TRK*FB_SEQ_W-1:0] t_seq_all;
  output wire [SNP_TRK*BL2_LINE_W-1:0] t_line_all;
  output wire [SNP_TRK*RS_W-1:0] t_slot_all;
  output reg [SNP_TRK-1:0] dead_now;
  output reg [SNP_TRK-1:0] t_free;
  output wire [CO_SLOTS-1:0] co_hold_valid;
  output wire [CO_SLOTS*BL2_LINE_W-1:0] co_hold_line;
  output wire [CO_SLOTS-1:0] co_busy_valid;
  output wire co_arrive_valid;
  output wire [BL2_LINE_W-1:0] co_arrive_line;
  output reg stray_q;
  output reg [1:0] stray_link_q;
  output reg [R2_PAY_W-1:0] stray_q_payload;
  output reg [READS-1:0] slot_poison_q;
  output wire dat_mine;
  output wire [RS_W-1:0] dat_slot;
  output wire dat_last;  // last array beat of a tracker's line, its data tag may go now
  output wire [ST_W-1:0] dat_last_trk;
  output wire dat_last_poison;
  output wire pass_read_p6;  // first beat of a kept snoop-pass read is due
  output wire rdat_mine;
  output wire [RS_W-1:0] rdat_slot;
  output wire [SNP_TRK-1:0] query_want;
  output wire co_ans_valid;
  output wire [1:0] co_ans_link;
  output wire [R2_PAY_W-1:0] co_ans_payload;

  integer i;
  integer l;
  genvar gl;
  genvar gf;
  genvar gt;

  // ARRAYS FROM THE OTHER PARTS
  wire [ST_W-1:0] tx_trk_q[0:LW-1];

  // SNOOP TRACKER STATE
  reg [3:0] tst_q[0:SNP_TRK-1];
  reg [1:0] t_role_q[0:SNP_TRK-1];
  reg [2:0] t_cmd_q[0:SNP_TRK-1];
  reg [3:0] t_way_q[0:SNP_TRK-1];
  reg [CORES-1:0] t_xi_vec_q[0:SNP_TRK-1];
  reg t_xi_kind_q[0:SNP_TRK-1];
  reg t_lc_q[0:SNP_TRK-1];  // CEX took the line from an LC owner
  reg [SNP_TRK-1:0] t_ch_q;  // the answer carried CH, so memory may be older than the line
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
  reg [SNP_TRK-1:0] t_mem_q;  // combine named this home's memory
  reg [SNP_TRK-1:0] t_stale_q;  // memory read issued before a cast-out of the line arrived

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) dead_now[i] = t_dead_q[i] || !link_live(lnk_up, t_link_q[i]);
  end

  // A new tracker is taken where its read slot is also free if it can be, so that the data of
  // its own pass can be kept. The lowest such tracker is picked one-hot.
  reg [SNP_TRK-1:0] slot_busy_trk;
  reg [READS-1:0] slot_busy_q;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      t_free[i] = (tst_q[i] == T_FREE) && !home_mrd_blocked[i%READS];
      slot_busy_trk[i] = slot_busy_q[i%READS];
    end
  end

  wire [SNP_TRK-1:0] free_fit = t_free & t_allowed;
  wire [SNP_TRK-1:0] free_fit_read = free_fit & ~slot_busy_trk;
  wire [SNP_TRK-1:0] free_pool = (free_fit_read != {SNP_TRK{1'b0}}) ? free_fit_read : free_fit;
  wire [SNP_TRK-1:0] free_hot = trk_first(free_pool);
  wire [ST_W-1:0] free_idx = trk_index(free_hot);
  wire [SNP_TRK-1:0] take_hot = free_hot & {SNP_TRK{take_trk}};
  wire [LW-1:0] co_r2_ready;

  // COMBINED RESPONSES
  // One combined response is taken per cycle. One for a snoop no longer tracked is answered with
  // a final response again.
  wire [LW-1:0] r2_cresp;
  wire [LW-1:0] r2_grant;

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
  reg [SNP_TRK-1:0] cr_tag_match;

  assign fsnp_cr_valid = cr_take;
  assign fsnp_cr_link = cr_link;
  assign fsnp_cr_rtag = cr_msg[B2_RTAG_LSB+:FB_RTAG_W];

  reg [SNP_TRK-1:0] cr_match;
  reg [SNP_TRK-1:0] cr_repeat;
  reg [ST_W-1:0] cr_idx;

  // Every link's delivery is compared with the trackers beside the arbiter, and the grant picks
  // one link's results. This keeps the payload multiplexer out of the compares and of the
  // decision to answer an ABORT for a snoop no longer tracked, which the snoop queues and the
  // pass result meet in the same cycle. A tracker that gave up or lost its link no longer
  // matches, so a late combined response is answered as a stray.
  wire [SNP_TRK-1:0] link_tag_match[0:LW-1];
  wire [SNP_TRK-1:0] link_match[0:LW-1];
  wire [SNP_TRK-1:0] link_repeat[0:LW-1];
  wire [LW-1:0] link_stray_abort;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_cr_cmp
      localparam [1:0] LINK = gl;
      wire [R2_PAY_W-1:0] msg = mux_r2_dlv_data[gl*R2_PAY_W+:R2_PAY_W];
      wire notice = msg[B2_FLAG_LSB+3];
      for (gt = 0; gt < SNP_TRK; gt = gt + 1) begin : g_trk
        wire key_match = (tst_q[gt] != T_FREE) && !t_dead_q[gt] && (t_link_q[gt] == LINK) &&
            (t_rtag_q[gt] == msg[B2_RTAG_LSB+:FB_RTAG_W]) && (t_seq_q[gt] == msg[B2_SEQ_LSB+:FB_SEQ_W]);
        wire adr_match = (t_line_q[gt][FB_LOW_ADR_W-1:0] == msg[B2_ADR_LSB+:FB_LOW_ADR_W]);
        assign link_tag_match[gl][gt] = key_match && !t_cr_q[gt] && !t_gu_q[gt];
        assign link_match[gl][gt] = link_tag_match[gl][gt] && adr_match;
        assign link_repeat[gl][gt] = key_match && t_cr_q[gt] && adr_match;
      end

      wire hit = (link_match[gl] != {SNP_TRK{1'b0}});
      wire dup = !hit && (link_repeat[gl] != {SNP_TRK{1'b0}}) && !notice;
      wire bad_adr = !hit && !dup && (link_tag_match[gl] != {SNP_TRK{1'b0}}) && !notice;
      assign link_stray_abort[gl] = !hit && !dup && !bad_adr && !notice &&
          (msg[B2_CODE_LSB+:4] == CR_ABORT);
    end
  endgenerate

  always @* begin
    cr_tag_match = {SNP_TRK{1'b0}};
    cr_match = {SNP_TRK{1'b0}};
    cr_repeat = {SNP_TRK{1'b0}};
    for (l = 0; l < LW; l = l + 1) begin
      cr_tag_match = cr_tag_match | ({SNP_TRK{r2_grant[l]}} & link_tag_match[l]);
      cr_match = cr_match | ({SNP_TRK{r2_grant[l]}} & link_match[l]);
      cr_repeat = cr_repeat | ({SNP_TRK{r2_grant[l]}} & link_repeat[l]);
    end
    cr_idx = {ST_W{1'b0}};
    for (i = 0; i < SNP_TRK; i = i + 1) begin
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
  // A NOTICE copy clears the FV entry whatever its code.
  assign fsnp_cr_reject = cr_reject && !cr_notice;
  assign stray_abort = (link_stray_abort & r2_grant) != {LW{1'b0}};
  assign stray_abort_seq = cr_msg[B2_SEQ_LSB+:FB_SEQ_W];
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
  reg [ST_W-1:0] slot_trk_q[0:READS-1];
  reg [1:0] slot_beats_q[0:READS-1];
  reg [ST_W-1:0] rd_idx;
  reg rd_any;

  // A tracker reads with the slot of its number modulo 8, once that slot is free. A slot whose
  // ID is blocked behind a timed-out read is not offered, so that it cannot stop the slice's
  // other memory reads, and trackers on that slot are given no new snoop.
  always @* begin
    rd_idx = {ST_W{1'b0}};
    rd_any = 1'b0;
    for (i = SNP_TRK - 1; i >= 0; i = i - 1) begin
      if ((tst_q[i] == T_READ) && !slot_busy_q[i%READS] && !home_mrd_blocked[i%READS]) begin
        rd_idx = i[ST_W-1:0];
        rd_any = 1'b1;
      end
    end
  end

  // Tracker numbers are widened before the slot bits are taken, so that a pool of fewer than
  // eight trackers still gives a whole slot number. At full size the top bit goes unused.
  localparam integer SLOT_PICK_W = (ST_W > RS_W) ? ST_W : RS_W;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_PICK_W-1:0] rd_wide = rd_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RS_W-1:0] free_slot = rd_wide[RS_W-1:0];

  wire xi_done_mine = xi_done_valid && (xi_done_class == PC_IO) && xi_done_trk[4];
  wire [ST_W-1:0] xi_done_idx = xi_done_trk[ST_W-1:0];

  // TRACKER PASSES
  // A direct read takes its slot like a memory read, in a cycle with no memory read issued. The
  // lowest tracker that asks is picked one-hot, and its fields go out through an AND-OR select.
  // With no tracker pass the select shows tracker 0, as a select by number did.
  reg [SNP_TRK-1:0] tp_req;
  reg [SNP_TRK-1:0] tp_apply;

  // An IM tracker whose XI job completes now offers its direct read in the same cycle.
  reg [SNP_TRK-1:0] direct_now;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      direct_now[i] = xi_done_mine && (xi_done_idx == i[ST_W-1:0]) && (tst_q[i] == T_XI_WAIT) &&
          !t_flush_q[i] && (t_role_q[i] == ROLE_IM);
      tp_apply[i] = (tst_q[i] == T_APPLY);
      tp_req[i] = (((tst_q[i] == T_DIRECT) || direct_now[i]) && !slot_busy_trk[i] && !rd_any) ||
          tp_apply[i];
    end
  end

  wire tp_any = (tp_req != {SNP_TRK{1'b0}});
  wire [SNP_TRK-1:0] tp_hot = trk_first(tp_req);
  wire [ST_W-1:0] tp_pick = trk_index(tp_hot);
  wire [SNP_TRK-1:0] tp_sel = tp_hot | {{(SNP_TRK - 1) {1'b0}}, !tp_any};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_PICK_W-1:0] tp_wide = tp_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RS_W-1:0] tp_slot = tp_wide[RS_W-1:0];
  reg [BL2_LINE_W-1:0] tp_line;
  reg [3:0] tp_way;
  reg [CORES-1:0] tp_xi_vec;
  reg tp_xi_kind;
  reg [2:0] tp_status;

  always @* begin
    tp_line = {BL2_LINE_W{1'b0}};
    tp_way = 4'd0;
    tp_xi_vec = {CORES{1'b0}};
    tp_xi_kind = 1'b0;
    tp_status = 3'd0;
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      tp_line = tp_line | ({BL2_LINE_W{tp_sel[i]}} & t_line_q[i]);
      tp_way = tp_way | ({4{tp_sel[i]}} & t_way_q[i]);
      tp_xi_vec = tp_xi_vec | ({CORES{tp_sel[i]}} & t_xi_vec_q[i]);
      tp_xi_kind = tp_xi_kind | (tp_sel[i] & t_xi_kind_q[i]);
      tp_status = tp_status | ({3{tp_sel[i]}} & t_apply_q[i]);
    end
  end

  assign trk_pass = tp_any;
  assign tp_idx = tp_pick;
  assign tp_type = ((tp_hot & tp_apply) != {SNP_TRK{1'b0}}) ? PT_SNP_APPLY : PT_DIRECT_RD;
  assign fsnp_pass_line = trk_pass ? tp_line : sq_head[BL2_LINE_W-1:0];
  assign fsnp_pass_way = tp_way;
  assign fsnp_pass_xi_vec = tp_xi_vec;
  assign fsnp_pass_xi_kind = tp_xi_kind;
  assign fsnp_pass_status = tp_status;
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

  // TRACKER LINES FOR THE PIPELINE COMPARE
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

  assign rdat_mine = home_rdat_valid && (home_rdat_class == PC_SNOOP);
  assign rdat_slot = home_rdat_trk[RS_W-1:0];
  wire [1:0] rdat_beats = slot_beats_q[rdat_slot] | (home_rdat_beat ? 2'b10 : 2'b01);

  // CAST-OUT ARRIVALS
  // A memory read already issued when a cast-out of the line arrives returns older data. Its
  // beats are dropped and the line read again, which the read port holds until the cast-out
  // is in the posted write buffer.
  reg [SNP_TRK-1:0] co_meet;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1)
      co_meet[i] = co_arrive_valid && t_mem_q[i] && (tst_q[i] == T_MEM) && (t_line_q[i] == co_arrive_line);
  end

  // READ IN THE SNOOP PASS
  // An IM hit that needs no XI keeps the two beats its own pass read, when a read slot is free
  // for its new tracker. Otherwise the beats are dropped and the tracker reads the line again
  // by a direct read. Queue passes carry only their flight slot, so the read slot follows the
  // pass from P4 to its beats at P6 and P7.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_PICK_W-1:0] take_wide = free_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RS_W-1:0] take_slot = take_wide[RS_W-1:0];
  wire take_slot_free = !slot_busy_q[take_slot] && !(rd_fire && (free_slot == take_slot)) &&
      !(direct_grant && (tp_slot == take_slot));
  wire take_read_ok = (role == ROLE_IM) && (xi_vec == {CORES{1'b0}}) && (pipe_res_code == RC_DONE) &&
      take_slot_free;
  wire take_read = take_trk && take_read_ok;
  wire [3:0] take_state = (xi_vec != {CORES{1'b0}}) ? T_XI : take_read_ok ? T_MEM :
      (role == ROLE_IM) ? T_DIRECT : T_WAIT;
  reg [2:0] pass_read_q;  // P5, P6 and P7
  reg [RS_W-1:0] pass_slot_q[0:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_read_q <= 3'b000;
      for (i = 0; i < 3; i = i + 1) pass_slot_q[i] <= {RS_W{1'b0}};
    end else begin
      pass_read_q <= {pass_read_q[1:0], take_read};
      pass_slot_q[0] <= take_slot;
      pass_slot_q[1] <= pass_slot_q[0];
      pass_slot_q[2] <= pass_slot_q[1];
    end
  end

  // ARRAY DATA
  wire dat_queue = pipe_dat_trk[5];
  assign dat_mine = pipe_dat_valid && (pipe_dat_class == PC_SNOOP) &&
      (!dat_queue || (pipe_dat_beat ? pass_read_q[2] : pass_read_q[1]));
  assign dat_slot = !dat_queue ? pipe_dat_trk[RS_W-1:0] :
      (pipe_dat_beat ? pass_slot_q[2] : pass_slot_q[1]);
  wire [1:0] dat_beats = slot_beats_q[dat_slot] | (pipe_dat_beat ? 2'b10 : 2'b01);
  assign dat_last = dat_mine && (dat_beats == 2'b11);
  assign dat_last_trk = slot_trk_q[dat_slot];
  assign dat_last_poison = slot_poison_q[dat_slot] || pipe_dat_poison;
  assign pass_read_p6 = pass_read_q[1];

  // POISONED WRITE-BACK
  // The line goes to a cast-out tracker of this slice, which writes it to memory when it is homed
  // here and sends it to its home as a marked remote cast-out otherwise.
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
  reg [SNP_TRK-1:0] trk_idle;
  reg [SNP_TRK-1:0] trk_waiting;
  reg [SNP_TRK-1:0] query_sent;
  wire to_expire;
  wire [ST_W-1:0] to_idx;
  wire evt_other = cr_stray || cr_bad_adr || cr_dup;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      trk_idle[i] = (tst_q[i] == T_FREE);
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
      .trk_idle(trk_idle),
      .trk_waiting(trk_waiting),
      .query_sent(query_sent),
      .expire_hold(evt_other || freq_qry_evt_valid),
      .query_want(query_want),
      .expire_valid(to_expire),
      .expire_idx(to_idx)
  );

  // SAME-CYCLE COMBINED RESPONSE
  // A combined response taken in the cycle in which the tracker leaves its XIs or data send
  // counts as kept for that move, because the register that keeps it is written only at the end
  // of the cycle.
  reg [SNP_TRK-1:0] cr_kept;
  reg [SNP_TRK-1:0] cr_kept_reads;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if (cr_hit && !cr_notice && (cr_idx == i[ST_W-1:0])) begin
        cr_kept[i] = 1'b1;
        cr_kept_reads[i] = cr_reads;
      end else begin
        cr_kept[i] = t_cr_q[i];
        cr_kept_reads[i] = t_mem_q[i];
      end
    end
  end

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
      t_ch_q <= {SNP_TRK{1'b0}};
      t_dead_q <= {SNP_TRK{1'b0}};
      t_flush_q <= {SNP_TRK{1'b0}};
      t_mem_q <= {SNP_TRK{1'b0}};
      t_stale_q <= {SNP_TRK{1'b0}};
    end else begin
      // Every free tracker loads the pass result, so that its fields need not wait for the take.
      // A free tracker's fields are read by nothing, and the one taken keeps what it loaded.
      for (i = 0; i < SNP_TRK; i = i + 1) begin
        if (tst_q[i] == T_FREE) begin
          t_link_q[i] <= res_link;
          t_rtag_q[i] <= res_rtag;
          t_seq_q[i] <= res_seq;
          t_line_q[i] <= res_line;
          t_home_q[i] <= pipe_res_home_local;
          t_role_q[i] <= role;
          t_cmd_q[i] <= res_cmd;
          t_way_q[i] <= pipe_res_way;
          t_xi_vec_q[i] <= xi_vec;
          t_xi_kind_q[i] <= xi_kind;
          t_lc_q[i] <= found_flags[RF_LC];
          t_ch_q[i] <= found_flags[RF_CH];
          t_cr_q[i] <= 1'b0;
          t_apply_q[i] <= AK_KEEP;
          t_vec_q[i] <= pipe_res_vec;
        end
        if (take_hot[i]) tst_q[i] <= take_state;
      end

      // A combined response may come while the tracker still sends XIs or data. It is kept and
      // acted on when the tracker is back to waiting.
      if (cr_hit && !cr_notice) begin
        t_cr_q[cr_idx] <= 1'b1;
        t_apply_q[cr_idx] <= cr_apply;
        t_mem_q[cr_idx] <= cr_reads;
        if (tst_q[cr_idx] == T_WAIT) begin
          if (cr_reads) tst_q[cr_idx] <= T_READ;
          else if (t_role_q[cr_idx] != ROLE_HOME) tst_q[cr_idx] <= T_APPLY;
          else tst_q[cr_idx] <= T_FRESP;
        end
      end

      // A combined response kept during the XIs may name this home's memory, and the read
      // then comes before the apply pass, as from the wait.
      if (xi_fire) tst_q[xi_pick] <= T_XI_WAIT;
      if (xi_done_mine && (tst_q[xi_done_idx] == T_XI_WAIT)) begin
        if (t_flush_q[xi_done_idx]) tst_q[xi_done_idx] <= T_APPLY;
        else if (t_role_q[xi_done_idx] == ROLE_IM) tst_q[xi_done_idx] <= T_DIRECT;
        else if (!cr_kept[xi_done_idx]) tst_q[xi_done_idx] <= T_WAIT;
        else if (cr_kept_reads[xi_done_idx]) tst_q[xi_done_idx] <= T_READ;
        else tst_q[xi_done_idx] <= T_APPLY;
      end

      if (direct_grant) begin
        tst_q[tp_pick] <= T_MEM;
        t_slot_q[tp_pick] <= tp_slot;
        slot_busy_q[tp_slot] <= 1'b1;
        slot_trk_q[tp_slot] <= tp_pick;
        slot_beats_q[tp_slot] <= 2'b00;
        slot_poison_q[tp_slot] <= 1'b0;
      end
      if (take_read) begin
        t_slot_q[free_idx] <= take_slot;
        slot_busy_q[take_slot] <= 1'b1;
        slot_trk_q[take_slot] <= free_idx;
        slot_beats_q[take_slot] <= 2'b00;
        slot_poison_q[take_slot] <= 1'b0;
      end
      if (apply_grant) tst_q[tp_pick] <= T_APPLY_WAIT;
      if (res_trk && (tst_q[res_idx] == T_APPLY_WAIT)) begin
        if (!t_gu_q[res_idx]) tst_q[res_idx] <= T_FRESP;
        else if ((t_role_q[res_idx] == ROLE_IM) && t_ch_q[res_idx]) tst_q[res_idx] <= T_WBACK;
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

      t_stale_q <= t_stale_q | co_meet;
      if (rdat_mine) begin
        slot_beats_q[rdat_slot] <= rdat_beats;
        if (home_rdat_poison) slot_poison_q[rdat_slot] <= 1'b1;
        if (rdat_beats == 2'b11) begin
          if (t_stale_q[slot_trk_q[rdat_slot]] || co_meet[slot_trk_q[rdat_slot]]) begin
            tst_q[slot_trk_q[rdat_slot]] <= T_READ;
            t_stale_q[slot_trk_q[rdat_slot]] <= 1'b0;
            slot_busy_q[rdat_slot] <= 1'b0;
          end else begin
            tst_q[slot_trk_q[rdat_slot]] <= T_DTAG;
          end
        end
      end

      if (msg_send && !msg_query) begin
        if ((tst_q[msg_idx] == T_DTAG) || (dat_last && (dat_last_trk == msg_idx))) tst_q[msg_idx] <= T_DATA;
        else tst_q[msg_idx] <= T_FREE;
      end

      for (l = 0; l < LW; l = l + 1) begin
        if (tx_last[l]) begin
          if (t_role_q[tx_trk_q[l]] == ROLE_HOME) tst_q[tx_trk_q[l]] <= T_FRESP;
          else if (cr_kept[tx_trk_q[l]]) tst_q[tx_trk_q[l]] <= T_APPLY;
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
          else if (cr_kept[i]) tst_q[i] <= T_APPLY;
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
      for (i = 0; i < SNP_TRK; i = i + 1) begin
        if (tst_q[i] == T_FREE) begin
          t_gu_q[i] <= 1'b0;
          t_dead_q[i] <= 1'b0;
          t_flush_q[i] <= 1'b0;
          t_mem_q[i] <= 1'b0;
          t_stale_q[i] <= 1'b0;
        end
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

  reg [SNP_TRK-1:0] snp_read_valid;

  always @* begin
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      snp_busy_valid[i] = (tst_q[i] != T_FREE);
      snp_read_valid[i] = (tst_q[i] != T_FREE) && t_mem_q[i];
    end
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
      .lnk_up(lnk_up),
      .co_r1_valid(mux_snp_r1_dlv_valid & ~r1_bcast),
      .mux_r1_dlv_type(mux_r1_dlv_type),
      .mux_r1_dlv_beat(mux_r1_dlv_beat),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .co_r1_ready(co_r1_ready),
      .co_r2_valid(r2_dtag),
      .mux_r2_dlv_data(mux_r2_dlv_data),
      .co_r2_ready(co_r2_ready),
      .co_tag_drop(mux_snp_tag_drop),
      .snp_busy_valid(snp_busy_valid),
      .snp_busy_line(snp_busy_line),
      .snp_read_valid(snp_read_valid),
      .freq_hold_valid(freq_hold_valid),
      .freq_hold_reads(freq_hold_reads),
      .freq_hold_line(freq_hold_line),
      .fsnp_cin_valid(fsnp_cin_valid),
      .fsnp_cin_trk(fsnp_cin_trk),
      .fsnp_cin_line(fsnp_cin_line),
      .fsnp_cin_writeback(fsnp_cin_writeback),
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
      .co_busy_valid(co_busy_valid),
      .co_arrive_valid(co_arrive_valid),
      .co_arrive_line(co_arrive_line),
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

  // ARRAYS FOR THE OTHER PARTS
  generate
    for (gf = 0; gf < SNP_TRK; gf = gf + 1) begin : g_flat_snp_trk
      assign tst_all[gf*4+:4] = tst_q[gf];
      assign t_role_all[gf*2+:2] = t_role_q[gf];
      assign t_link_all[gf*2+:2] = t_link_q[gf];
      assign t_rtag_all[gf*FB_RTAG_W+:FB_RTAG_W] = t_rtag_q[gf];
      assign t_seq_all[gf*FB_SEQ_W+:FB_SEQ_W] = t_seq_q[gf];
      assign t_line_all[gf*BL2_LINE_W+:BL2_LINE_W] = t_line_q[gf];
      assign t_slot_all[gf*RS_W+:RS_W] = t_slot_q[gf];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign tx_trk_q[gf] = tx_trk_all[gf*ST_W+:ST_W];
    end
  endgenerate

endmodule
