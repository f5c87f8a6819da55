// One address slice with its pipeline, trackers, XI engine and home agent
module bl2_slice #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SNP_TRK = 16,
    parameter integer SLICES = 4,
    parameter integer SLICE_ID = 0,
    parameter integer FABRIC = 1,
    parameter integer EGR_SLOTS = 2,
    parameter integer AXIS_PORTS = 1,
    parameter integer LINKS = 3
) (
    clk,
    rst_n,
    die_id,
    ras_home_shift,
    ras_home_map,
    ras_core_cap,
    ras_pf_thresh,
    ras_core_fence,
    ras_to_xi,
    ras_enable,
    ras_to_presp,
    ras_to_cresp,
    ras_to_fresp,
    ras_to_snp,
    ras_to_fv,
    ras_reject_limit,
    ras_backoff,
    ras_query_limit,
    ras_snp_credits,
    ras_link_en,
    ras_partition,
    ras_scrub_gap,
    ras_rsv_ways,
    ras_del_start,
    ras_del_set,
    ras_del_way,
    ras_rsv_start,
    ras_rsv_old,
    slc_del_done,
    slc_rsv_done,
    dir_init_done,
    cif_fch_valid,
    cif_fch_core,
    cif_fch_cmd,
    cif_fch_tag,
    cif_fch_line,
    lfc_fch_pop,
    lfc_fch_block,
    lfc_pf_ok,
    cif_st_valid,
    cif_st_core,
    cif_st_cmd,
    cif_st_tag,
    cif_st_line,
    cif_st_half,
    cif_st_mask,
    cif_st_data,
    pipe_st_pop,
    pipe_rsp_valid,
    pipe_rsp_core,
    pipe_rsp_tag,
    pipe_rsp_status,
    pipe_rsp_beat,
    pipe_rsp_last,
    pipe_rsp_data,
    pipe_rsp_line,
    cif_rsp_free,
    lfc_frsp_first,
    lfc_frsp_second,
    lfc_frsp_tag,
    lfc_frsp_status,
    lfc_frsp_data,
    lfc_frsp_line,
    lfc_frsp_open,
    lfc_fslot_open,
    lfc_fslot_drop,
    cif_frsp_free,
    xi_out_valid,
    xi_out_slot,
    xi_out_kind,
    xi_out_line,
    cif_xi_take,
    cif_xi_dlv,
    cif_xia_valid,
    cif_xia_slot,
    xi_timeout_valid,
    xi_timeout_core,
    home_mrd_valid,
    home_mrd_ready,
    home_mrd_id,
    home_mrd_line,
    home_mrd_blocked,
    home_mwr_valid,
    home_mwr_ready,
    home_mwr_id,
    home_mwr_line,
    home_mwr_beat,
    home_mwr_data,
    home_mwr_poison,
    home_mwr_done_valid,
    home_mwr_done_id,
    home_mret_valid,
    home_mret_id,
    home_mret_beat,
    home_mret_data,
    home_mret_poison,
    iof_req_valid,
    iot_req_ready,
    iof_req_write,
    iof_req_tag,
    iof_req_line,
    iof_req_data,
    iof_req_strb,
    iot_ret_valid,
    iof_ret_ready,
    iot_ret_write,
    iot_ret_tag,
    iot_ret_beat,
    iot_ret_data,
    iot_ret_poison,
    fab_r1_valid,
    fab_r1_type,
    fab_r1_data,
    lnk_r1_ready,
    fab_r2_valid,
    fab_r2_type,
    fab_r2_data,
    lnk_r2_ready,
    lnk_r1_dlv_valid,
    lnk_r1_dlv_type,
    lnk_r1_dlv_beat,
    lnk_r1_dlv_data,
    fab_r1_dlv_ready,
    lnk_r2_dlv_valid,
    lnk_r2_dlv_type,
    lnk_r2_dlv_data,
    fab_r2_dlv_ready,
    lnk_tag_drop,
    lnk_up,
    lnk_up_next,
    lnk_credit_hold,
    slice_evt_valid,
    slice_evt_unit,
    slice_evt_code,
    slice_evt_addr,
    slice_evt_syndrome,
    slice_evt_fatal,
    slice_evt_lost_n,
    iof_req_win,
    freq_reinit,
    freq_co_loss
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam integer CORE_W = 4;
  localparam integer WAY_W = 4;
  localparam integer LID_W = BL2_AXIM_ID_W - BL2_SLICE_IDX_W;
  localparam integer IO_W = (IO_TRK > 1) ? $clog2(IO_TRK) : 1;
  localparam integer IO_TAG_W = 5;
  localparam integer CO_W = (CO_TRK > 1) ? $clog2(CO_TRK) : 1;
  localparam integer PIPE_EVT = 3;
  localparam integer EVT_PORTS = PIPE_EVT + 5;  // pipe lanes, lfc, xi, home, freq, fsnp
  localparam integer LINKS_W = (LINKS > 0) ? LINKS : 1;
  localparam integer NREQ = LFC_TRK + IO_TRK;
  localparam integer CIN_SLOTS = 4;  // remote cast-out lines the snooper holds at this home

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  input wire [BL2_CORE_CAP_W-1:0] ras_core_cap;
  input wire [BL2_PF_THRESH_W-1:0] ras_pf_thresh;
  input wire [CORES-1:0] ras_core_fence;
  input wire [BL2_TO_W-1:0] ras_to_xi;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fabric time-outs and the query limit have no logic yet.
  input wire ras_enable;
  input wire [BL2_TO_W-1:0] ras_to_presp;
  input wire [BL2_TO_W-1:0] ras_to_cresp;
  input wire [BL2_TO_W-1:0] ras_to_fresp;
  input wire [BL2_TO_W-1:0] ras_to_snp;
  input wire [BL2_TO_W-1:0] ras_to_fv;
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  input wire ras_partition;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_reject_limit;
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_backoff;
  input wire [BL2_SNP_CRD_W-1:0] ras_snp_credits;
  input wire [LINKS_W-1:0] ras_link_en;
  input wire [15:0] ras_scrub_gap;
  input wire [15:0] ras_rsv_ways;
  input wire ras_del_start;  // delete of an entry of this slice
  input wire [11:0] ras_del_set;
  input wire [3:0] ras_del_way;
  input wire ras_rsv_start;
  input wire [15:0] ras_rsv_old;
  output wire slc_del_done;
  output wire slc_rsv_done;
  output wire dir_init_done;
  input wire cif_fch_valid;
  input wire [CORE_W-1:0] cif_fch_core;
  input wire [BL2_CMD_W-1:0] cif_fch_cmd;
  input wire [BL2_TAG_W-1:0] cif_fch_tag;
  input wire [BL2_LINE_W-1:0] cif_fch_line;
  output wire lfc_fch_pop;
  output wire [CORES-1:0] lfc_fch_block;
  output wire lfc_pf_ok;
  input wire cif_st_valid;
  input wire [CORE_W-1:0] cif_st_core;
  input wire [BL2_CMD_W-1:0] cif_st_cmd;
  input wire [BL2_TAG_W-1:0] cif_st_tag;
  input wire [BL2_LINE_W-1:0] cif_st_line;
  input wire cif_st_half;
  input wire [BL2_BEAT_BYTES-1:0] cif_st_mask;
  input wire [BL2_BEAT_W-1:0] cif_st_data;
  output wire pipe_st_pop;
  output wire pipe_rsp_valid;
  output wire [CORE_W-1:0] pipe_rsp_core;
  output wire [BL2_TAG_W-1:0] pipe_rsp_tag;
  output wire [BL2_STAT_W-1:0] pipe_rsp_status;
  output wire pipe_rsp_beat;
  output wire pipe_rsp_last;
  output wire [BL2_BEAT_W-1:0] pipe_rsp_data;
  output wire [BL2_LINE_W-1:0] pipe_rsp_line;
  input wire [CORES-1:0] cif_rsp_free;
  output wire [CORES-1:0] lfc_frsp_first;
  output wire [CORES-1:0] lfc_frsp_second;
  output wire [BL2_TAG_W-1:0] lfc_frsp_tag;
  output wire [BL2_STAT_W-1:0] lfc_frsp_status;
  output wire [BL2_BEAT_W-1:0] lfc_frsp_data;
  output wire [BL2_LINE_W-1:0] lfc_frsp_line;
  output wire lfc_frsp_open;
  output wire [CORES-1:0] lfc_fslot_open;
  output wire [CORES-1:0] lfc_fslot_drop;
  input wire [CORES-1:0] cif_frsp_free;
  output wire [CORES-1:0] xi_out_valid;
  output wire [BL2_XI_SLOT_W-1:0] xi_out_slot;
  output wire xi_out_kind;
  output wire [BL2_LINE_W-1:0] xi_out_line;
  input wire [CORES-1:0] cif_xi_take;
  input wire [CORES-1:0] cif_xi_dlv;
  input wire [CORES-1:0] cif_xia_valid;
  input wire [CORES*BL2_XI_SLOT_W-1:0] cif_xia_slot;
  output wire xi_timeout_valid;
  output wire [CORE_W-1:0] xi_timeout_core;
  output wire home_mrd_valid;
  input wire home_mrd_ready;
  output wire [LID_W-1:0] home_mrd_id;
  output wire [BL2_LINE_W-1:0] home_mrd_line;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [(1<<LID_W)-1:0] home_mrd_blocked;  // per ID of the slice, some IDs have no tracker
  /* verilator lint_on UNUSEDSIGNAL */
  output wire home_mwr_valid;
  input wire home_mwr_ready;
  output wire [LID_W-1:0] home_mwr_id;
  output wire [BL2_LINE_W-1:0] home_mwr_line;
  output wire home_mwr_beat;
  output wire [BL2_BEAT_W-1:0] home_mwr_data;
  output wire home_mwr_poison;
  input wire home_mwr_done_valid;
  input wire [LID_W-1:0] home_mwr_done_id;
  input wire home_mret_valid;
  input wire [LID_W-1:0] home_mret_id;
  input wire home_mret_beat;
  input wire [BL2_BEAT_W-1:0] home_mret_data;
  input wire home_mret_poison;
  input wire [AXIS_PORTS-1:0] iof_req_valid;
  output wire [AXIS_PORTS-1:0] iot_req_ready;
  input wire [AXIS_PORTS-1:0] iof_req_write;
  input wire [AXIS_PORTS*IO_TAG_W-1:0] iof_req_tag;
  input wire [AXIS_PORTS*BL2_LINE_W-1:0] iof_req_line;
  input wire [AXIS_PORTS*2*BL2_BEAT_W-1:0] iof_req_data;
  input wire [AXIS_PORTS*2*BL2_AXI_STRB_W-1:0] iof_req_strb;
  output wire [AXIS_PORTS-1:0] iot_ret_valid;
  input wire [AXIS_PORTS-1:0] iof_ret_ready;
  output wire iot_ret_write;
  output wire [IO_TAG_W-1:0] iot_ret_tag;
  output wire iot_ret_beat;
  output wire [BL2_BEAT_W-1:0] iot_ret_data;
  output wire iot_ret_poison;
  output wire [LINKS_W-1:0] fab_r1_valid;
  output wire [LINKS_W*3-1:0] fab_r1_type;
  output wire [LINKS_W*BL2_BEAT_W-1:0] fab_r1_data;
  input wire [LINKS_W-1:0] lnk_r1_ready;
  output wire [LINKS_W-1:0] fab_r2_valid;
  output wire [LINKS_W*3-1:0] fab_r2_type;
  output wire [LINKS_W*R2_PAY_W-1:0] fab_r2_data;
  input wire [LINKS_W-1:0] lnk_r2_ready;
  input wire [LINKS_W-1:0] lnk_r1_dlv_valid;
  input wire [LINKS_W*3-1:0] lnk_r1_dlv_type;
  input wire [LINKS_W-1:0] lnk_r1_dlv_beat;
  input wire [LINKS_W*BL2_BEAT_W-1:0] lnk_r1_dlv_data;
  output wire [LINKS_W-1:0] fab_r1_dlv_ready;
  input wire [LINKS_W-1:0] lnk_r2_dlv_valid;
  input wire [LINKS_W*3-1:0] lnk_r2_dlv_type;
  input wire [LINKS_W*R2_PAY_W-1:0] lnk_r2_dlv_data;
  output wire [LINKS_W-1:0] fab_r2_dlv_ready;
  input wire [LINKS_W-1:0] lnk_tag_drop;  // oldest data tag of the link dropped
  input wire [LINKS_W-1:0] lnk_up;
  input wire [LINKS_W-1:0] lnk_up_next;  // lnk_up of the next cycle
  input wire [LINKS_W-1:0] lnk_credit_hold;  // re-init after lost credits, broadcasts held
  output wire [EVT_PORTS-1:0] slice_evt_valid;
  output wire [EVT_PORTS*4-1:0] slice_evt_unit;
  output wire [EVT_PORTS*8-1:0] slice_evt_code;
  output wire [EVT_PORTS*BL2_PA_W-1:0] slice_evt_addr;
  output wire [EVT_PORTS*16-1:0] slice_evt_syndrome;
  output wire [EVT_PORTS-1:0] slice_evt_fatal;
  output wire [7:0] slice_evt_lost_n;  // events counted only: [3:0] freq, [7:4] fsnp
  input wire [AXIS_PORTS-1:0] iof_req_win;
  output wire [LINKS_W-1:0] freq_reinit;  // snoop credits toward the die lost
  output wire [LINKS_W-1:0] freq_co_loss;  // a remote cast-out given up on that link

  // PASS REQUESTS
  wire lfc_new_valid;
  wire [BL2_TRK_ID_W-1:0] lfc_new_trk;
  wire [BL2_CMD_W-1:0] lfc_new_cmd;
  wire [CORE_W-1:0] lfc_new_core;
  wire [BL2_TAG_W-1:0] lfc_new_tag;
  wire [BL2_LINE_W-1:0] lfc_new_line;
  wire pipe_new_ready;
  wire lfc_rep_valid;
  wire [BL2_TRK_ID_W-1:0] lfc_rep_trk;
  wire [3:0] lfc_rep_type;
  wire [BL2_CMD_W-1:0] lfc_rep_cmd;
  wire [CORE_W-1:0] lfc_rep_core;
  wire [BL2_TAG_W-1:0] lfc_rep_tag;
  wire [BL2_LINE_W-1:0] lfc_rep_line;
  wire [WAY_W-1:0] lfc_rep_way;
  wire [CORES-1:0] lfc_rep_xi_vec;
  wire lfc_rep_xi_kind;
  wire lfc_rep_poison;
  wire [BL2_STAT_W-1:0] lfc_rep_status;
  wire lfc_rep_vic_rd;
  wire lfc_rep_entry;
  wire pipe_rep_ready;
  wire io_pass_valid;
  wire [IO_W-1:0] io_pass_trk;
  wire [3:0] io_pass_type;
  wire [BL2_LINE_W-1:0] io_pass_line;
  wire [CORES-1:0] io_pass_xi_vec;
  wire [WAY_W-1:0] io_pass_way;
  wire io_pass_merge;
  wire pipe_io_ready;

  // DMA WINDOW JOBS AND START HOLD
  wire io_pass_win;
  wire io_pass_owned;
  wire [IO_TRK-1:0] io_claim_valid;

  // PASS RESULTS AND DATA
  wire pipe_res_valid;
  wire [2:0] pipe_res_class;
  wire [BL2_TRK_ID_W-1:0] pipe_res_trk;
  wire [3:0] pipe_res_code;
  wire [WAY_W-1:0] pipe_res_way;
  wire [BL2_STATE_W-1:0] pipe_res_state;
  wire [CORES-1:0] pipe_res_xi_vec;
  wire pipe_res_xi_kind;
  wire pipe_res_vic_valid;
  wire [BL2_LINE_W-1:0] pipe_res_vic_line;
  wire [WAY_W-1:0] pipe_res_vic_way;
  wire [BL2_STATE_W-1:0] pipe_res_vic_state;
  wire [CORES-1:0] pipe_res_vic_vec;
  wire pipe_dat_valid;
  wire [2:0] pipe_dat_class;
  wire [BL2_TRK_ID_W-1:0] pipe_dat_trk;
  wire pipe_dat_beat;
  wire [BL2_BEAT_W-1:0] pipe_dat_data;
  wire pipe_dat_poison;
  wire pipe_tb_rd_en;
  wire [2:0] pipe_tb_rd_class;
  wire [BL2_TRK_ID_W-1:0] pipe_tb_rd_trk;
  wire pipe_tb_rd_beat;
  wire [BL2_BEAT_W-1:0] tb_rd_data;
  wire tb_rd_poison;
  wire [BL2_BEAT_W-1:0] lfc_tb_rd_data;
  wire lfc_tb_rd_poison;
  wire [BL2_BEAT_W-1:0] io_tb_rd_data;
  wire io_tb_rd_poison;
  wire [BL2_BEAT_BYTES-1:0] io_tb_rd_strb;
  wire [BL2_BEAT_BYTES-1:0] tb_rd_strb;

  // CAST-OUT
  wire home_co_free;
  wire home_co_spare;
  wire pipe_co_take;
  wire pipe_co_alloc;
  wire pipe_co_release;
  wire pipe_co_valid;
  wire pipe_co_beat;
  wire [BL2_LINE_W-1:0] pipe_co_line;
  wire [BL2_BEAT_W-1:0] pipe_co_data;
  wire pipe_co_poison;

  // P1 COMPARE
  wire [LFC_TRK-1:0] lfc_act_valid;
  wire [LFC_TRK*BL2_LINE_W-1:0] lfc_act_line;
  wire [LFC_TRK*4-1:0] lfc_act_core;
  wire [CORES-1:0] lfc_fslot_valid;
  wire [CORES*42-1:0] lfc_fslot_line;
  wire [LFC_TRK-1:0] lfc_fill_hold;
  wire [LFC_TRK-1:0] lfc_vic_valid;
  wire [LFC_TRK-1:0] lfc_vic_lock;
  wire [LFC_TRK-1:0] freq_lfc_owned;  // combined non-reject, or about to combine
  wire [LFC_TRK-1:0] pipe_vic_lock = lfc_vic_lock | freq_lfc_owned;
  wire [LFC_TRK*BL2_LINE_W-1:0] lfc_vic_line;
  wire [LFC_TRK-1:0] lfc_pin_valid;
  wire [LFC_TRK*WAY_W-1:0] lfc_pin_way;
  wire [IO_TRK-1:0] io_act_valid;
  wire [IO_TRK*BL2_LINE_W-1:0] io_act_line;
  wire [IO_TRK-1:0] io_pin_valid;
  wire [IO_TRK-1:0] io_vic_valid;
  wire [IO_TRK*BL2_LINE_W-1:0] io_vic_line;
  wire [IO_TRK*WAY_W-1:0] io_pin_way;
  wire [CO_TRK-1:0] home_co_act_valid;
  wire [CO_TRK*BL2_LINE_W-1:0] home_co_act_line;
  wire [CO_TRK-1:0] home_co_pin_valid;
  wire [CO_TRK*WAY_W-1:0] home_co_pin_way;

  // XI JOBS
  wire lfc_xi_valid;
  wire [BL2_TRK_ID_W-1:0] lfc_xi_trk;
  wire [CORES-1:0] lfc_xi_vec;
  wire lfc_xi_kind;
  wire lfc_xi_ro;
  wire [BL2_LINE_W-1:0] lfc_xi_line;
  wire xi_job_ready_lfc;
  wire io_xi_valid;
  wire [IO_W-1:0] io_xi_trk;
  wire [CORES-1:0] io_xi_vec;
  wire io_xi_kind;
  wire [BL2_LINE_W-1:0] io_xi_line;
  // The snoop trackers share the I/O job port of the XI engine, above the I/O tracker numbers,
  // and go first.
  wire xi_job_ready_shared;
  wire fsnp_xi_valid;
  wire [BL2_TRK_ID_W-1:0] fsnp_xi_trk;
  wire [CORES-1:0] fsnp_xi_vec;
  wire fsnp_xi_kind;
  wire [BL2_LINE_W-1:0] fsnp_xi_line;
  wire xi_done_valid;
  wire [2:0] xi_done_class;
  wire [BL2_TRK_ID_W-1:0] xi_done_trk;
  wire xi_early_valid;
  wire [2:0] xi_early_class;
  wire [BL2_TRK_ID_W-1:0] xi_early_trk;

  // MEMORY
  wire home_rd_valid;
  wire [2:0] home_rd_class;
  wire [BL2_TRK_ID_W-1:0] home_rd_trk;
  wire [BL2_LINE_W-1:0] home_rd_line;
  wire io_rd_valid;
  wire [IO_W-1:0] io_rd_trk;
  wire [BL2_LINE_W-1:0] io_rd_line;
  wire home_io_rd_ready;
  wire home_rdat_valid;
  wire [2:0] home_rdat_class;
  wire [BL2_TRK_ID_W-1:0] home_rdat_trk;
  wire home_rdat_beat;
  wire [BL2_BEAT_W-1:0] home_rdat_data;
  wire home_rdat_poison;
  wire home_wr_valid;
  wire home_wr_ready;
  wire [IO_W-1:0] home_wr_trk;
  wire [BL2_LINE_W-1:0] home_wr_line;
  wire home_wr_beat;
  wire [BL2_BEAT_W-1:0] home_wr_data;
  wire home_wr_poison;
  wire home_wr_done_valid;
  wire [IO_W-1:0] home_wr_done_trk;
  wire fsnp_wb_valid;
  wire fsnp_wb_ready;
  wire [BL2_LINE_W-1:0] fsnp_wb_line;
  wire io_wb_valid;
  wire io_wb_ready;
  wire [BL2_LINE_W-1:0] io_wb_line;

  // EVENTS
  wire [PIPE_EVT-1:0] pipe_evt_valid;
  wire [PIPE_EVT*8-1:0] pipe_evt_code;
  wire [PIPE_EVT*BL2_PA_W-1:0] pipe_evt_addr;
  wire [PIPE_EVT*16-1:0] pipe_evt_syndrome;
  wire lfc_evt_valid;
  wire [7:0] lfc_evt_code;
  wire [BL2_PA_W-1:0] lfc_evt_addr;
  wire [15:0] lfc_evt_syndrome;
  wire xi_evt_valid;
  wire [7:0] xi_evt_code;
  wire [BL2_PA_W-1:0] xi_evt_addr;
  wire [15:0] xi_evt_syndrome;
  wire home_evt_valid;
  wire [7:0] home_evt_code;
  wire [BL2_PA_W-1:0] home_evt_addr;
  wire [15:0] home_evt_syndrome;

  // FABRIC UNITS TO THE SLICE
  wire freq_fab_on;
  wire [LFC_TRK-1:0] freq_busy;
  wire [LFC_TRK-1:0] freq_released;
  wire freq_admit_hold;
  wire lfc_fab_valid;
  wire [BL2_TRK_ID_W-1:0] lfc_fab_trk;
  wire [2:0] lfc_fab_cmd;
  wire [BL2_LINE_W-1:0] lfc_fab_line;
  wire lfc_fab_local_im;
  wire lfc_fab_upgrade;
  wire lfc_fab_first;
  wire lfc_fab_done_valid;
  wire [BL2_TRK_ID_W-1:0] lfc_fab_done_trk;
  wire lfc_nohome_valid;
  wire [BL2_LINE_W-1:0] lfc_nohome_line;
  wire freq_go_valid;
  wire [BL2_TRK_ID_W-1:0] freq_go_trk;
  wire [2:0] freq_go_fill;
  wire freq_rej_valid;
  wire [BL2_TRK_ID_W-1:0] freq_rej_trk;
  wire [1:0] freq_rej_kind;
  wire freq_dat_valid;
  wire [BL2_TRK_ID_W-1:0] freq_dat_trk;
  wire [LFC_TRK-1:0] freq_dat_pick;
  wire [(LINKS_W+1)*LFC_TRK-1:0] freq_dat_src_pick;
  wire [LINKS_W:0] freq_dat_src_sel;
  wire [LINKS_W:0] freq_dat_src_beat;
  wire freq_dat_beat;
  wire [BL2_BEAT_W-1:0] freq_dat_data;
  wire freq_dat_poison;
  wire fsnp_pass_valid;
  wire [BL2_TRK_ID_W-1:0] fsnp_pass_trk;
  wire [3:0] fsnp_pass_type;
  wire [BL2_LINE_W-1:0] fsnp_pass_line;
  wire [WAY_W-1:0] fsnp_pass_way;
  wire [CORES-1:0] fsnp_pass_xi_vec;
  wire fsnp_pass_xi_kind;
  wire [2:0] fsnp_pass_status;
  wire [SNP_TRK-1:0] fsnp_act_valid;
  wire [SNP_TRK*BL2_LINE_W-1:0] fsnp_act_line;
  wire [SNP_TRK-1:0] fsnp_pin_valid;
  wire [SNP_TRK*WAY_W-1:0] fsnp_pin_way;
  wire [CIN_SLOTS-1:0] fsnp_cin_hold_valid;
  wire [CIN_SLOTS*BL2_LINE_W-1:0] fsnp_cin_hold_line;
  wire [CIN_SLOTS-1:0] fsnp_co_busy_valid;
  wire fsnp_co_arrive_valid;
  wire [BL2_LINE_W-1:0] fsnp_co_arrive_line;
  wire freq_go_data;
  // The snooper's memory reads share the LFC read port with IDs 56 to 63, and go first.
  localparam [BL2_TRK_ID_W-1:0] SNP_RD_ID_BASE = 6'd56;
  wire home_rd_ready_shared;
  wire home_fsnp_rd_ready = home_rd_ready_shared;
  wire fsnp_rd_valid;
  wire [2:0] fsnp_rd_slot;
  wire [BL2_LINE_W-1:0] fsnp_rd_line;
  wire freq_evt_valid;
  wire [7:0] freq_evt_code;
  wire [BL2_PA_W-1:0] freq_evt_addr;
  wire [15:0] freq_evt_syndrome;
  wire fsnp_evt_valid;
  wire [7:0] fsnp_evt_code;
  wire [BL2_PA_W-1:0] fsnp_evt_addr;
  wire [15:0] fsnp_evt_syndrome;

  // DMA OVER THE FABRIC
  wire [IO_TRK-1:0] freq_io_busy;
  wire [IO_TRK-1:0] freq_io_released;
  wire io_fab_valid;
  wire [IO_W-1:0] io_fab_trk;
  wire [2:0] io_fab_cmd;
  wire [BL2_LINE_W-1:0] io_fab_line;
  wire io_fab_first;
  wire [IO_TRK-1:0] io_fab_done;
  wire io_fab_local_im;
  wire freq_io_go_valid;
  wire [IO_W-1:0] freq_io_go_trk;
  wire freq_io_go_data;
  wire freq_io_rej_valid;
  wire [IO_W-1:0] freq_io_rej_trk;
  wire [1:0] freq_io_rej_kind;
  wire freq_io_dat_valid;
  wire [IO_W-1:0] freq_io_dat_trk;
  // Fabric data for an I/O tracker shares the memory return bus, and memory returns go first.
  wire io_rdat_valid = home_rdat_valid || freq_io_dat_valid;
  wire [2:0] io_rdat_class = home_rdat_valid ? home_rdat_class : PC_IO;
  wire [BL2_TRK_ID_W-1:0] io_rdat_trk = home_rdat_valid ? home_rdat_trk :
      {{(BL2_TRK_ID_W - IO_W) {1'b0}}, freq_io_dat_trk};
  wire io_rdat_beat = home_rdat_valid ? home_rdat_beat : freq_dat_beat;
  wire [BL2_BEAT_W-1:0] io_rdat_data = home_rdat_valid ? home_rdat_data : freq_dat_data;
  wire io_rdat_poison = home_rdat_valid ? home_rdat_poison : freq_dat_poison;
  wire pipe_snp_ready;
  wire pipe_res_home_local;

  // INCOMING CAST-OUTS
  wire fsnp_cin_valid;
  wire [BL2_TRK_ID_W-1:0] fsnp_cin_trk;
  wire [BL2_LINE_W-1:0] fsnp_cin_line;
  wire fsnp_cin_writeback;
  wire [BL2_BEAT_W-1:0] co_tb_rd_data;
  wire co_tb_rd_poison;
  wire fsnp_cow_valid;
  wire fsnp_cow_beat;
  wire [BL2_LINE_W-1:0] fsnp_cow_line;
  wire [BL2_BEAT_W-1:0] fsnp_cow_data;
  wire fsnp_cow_poison;
  wire home_cow_ready;
  wire cow_valid;
  wire cow_ready;
  wire cow_beat;
  wire [BL2_LINE_W-1:0] cow_line;
  wire [BL2_BEAT_W-1:0] cow_data;
  wire cow_poison;
  wire cow_remote;

  // TIE-OFFS
  // MAINTENANCE
  wire ras_mnt_valid;
  wire [3:0] ras_mnt_type;
  wire [BL2_LINE_W-1:0] ras_mnt_line;
  wire [WAY_W-1:0] ras_mnt_way;
  wire [2:0] ras_mnt_status;
  wire [CORES-1:0] ras_mnt_xi_vec;
  wire ras_mnt_quiet;
  wire mnt_act_valid;
  wire [BL2_LINE_W-1:0] mnt_act_line;
  wire mnt_claim_valid;
  wire [BL2_LINE_W-1:0] mnt_claim_line;
  wire mnt_pin_valid;
  wire [BL2_LINE_W-1:0] mnt_pin_line;
  wire [WAY_W-1:0] mnt_pin_way;
  wire pipe_pwb_valid;
  wire [BL2_LINE_W-1:0] pipe_pwb_line;
  wire [WAY_W-1:0] pipe_pwb_way;
  wire mnt_xi_valid;
  wire [CORES-1:0] mnt_xi_vec;
  wire [BL2_LINE_W-1:0] mnt_xi_line;

  wire [CORES-1:0] pipe_res_vec;

  /* verilator lint_off UNUSEDSIGNAL */
  // Outputs toward the units that are not built yet
  wire pipe_cin_ready;  // unread in a build with no fabric
  /* verilator lint_on UNUSEDSIGNAL */
  wire pipe_mnt_ready;

  // REMOTE CAST-OUT HAND-OFF
  /* verilator lint_off UNUSEDSIGNAL */
  // A build with no fabric leaves the home's side of the hand-off unread
  wire home_fco_valid;
  wire [CO_W-1:0] home_fco_trk;
  wire [BL2_LINE_W-1:0] home_fco_line;
  wire home_fco_writeback;
  wire home_fco_rd_ready;
  wire [BL2_BEAT_W:0] home_fco_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire freq_fco_ready;
  wire freq_fco_done_valid;
  wire [CO_W-1:0] freq_fco_done_trk;
  wire freq_fco_rd_valid;
  wire [CO_W-1:0] freq_fco_rd_trk;
  wire freq_fco_rd_beat;

  // MAINTENANCE SEQUENCER
  bl2_pipe_mnt #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(SLICES),
      .SLICE_ID(SLICE_ID)
  ) u_mnt (
      .clk(clk),
      .rst_n(rst_n),
      .ras_del_start(ras_del_start),
      .ras_del_set(ras_del_set),
      .ras_del_way(ras_del_way),
      .ras_rsv_start(ras_rsv_start),
      .ras_rsv_old(ras_rsv_old),
      .ras_rsv_ways(ras_rsv_ways),
      .pipe_pwb_valid(pipe_pwb_valid),
      .pipe_pwb_line(pipe_pwb_line),
      .pipe_pwb_way(pipe_pwb_way),
      .pipe_mnt_ready(pipe_mnt_ready),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_xi_vec(pipe_res_xi_vec),
      .pipe_res_vic_line(pipe_res_vic_line),
      .mnt_valid(ras_mnt_valid),
      .mnt_type(ras_mnt_type),
      .mnt_line(ras_mnt_line),
      .mnt_way(ras_mnt_way),
      .mnt_status(ras_mnt_status),
      .mnt_xi_vec(ras_mnt_xi_vec),
      .mnt_quiet(ras_mnt_quiet),
      .mnt_act_valid(mnt_act_valid),
      .mnt_act_line(mnt_act_line),
      .mnt_claim_valid(mnt_claim_valid),
      .mnt_claim_line(mnt_claim_line),
      .mnt_pin_valid(mnt_pin_valid),
      .mnt_pin_line(mnt_pin_line),
      .mnt_pin_way(mnt_pin_way),
      .mnt_xi_valid(mnt_xi_valid),
      .mnt_xi_vec_out(mnt_xi_vec),
      .mnt_xi_line(mnt_xi_line),
      .xi_job_ready(xi_job_ready_shared && !fsnp_xi_valid && !io_xi_valid),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .mnt_del_done(slc_del_done),
      .mnt_rsv_done(slc_rsv_done)
  );

  // PIPELINE
  bl2_pipe #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SNP_TRK(SNP_TRK),
      .SLICES(SLICES),
      .SLICE_ID(SLICE_ID),
      .FABRIC(FABRIC),
      .EGR_SLOTS(EGR_SLOTS),
      .CIN_SLOTS(CIN_SLOTS)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .dir_init_done(dir_init_done),
      .lfc_new_valid(lfc_new_valid),
      .lfc_new_trk(lfc_new_trk),
      .lfc_new_cmd(lfc_new_cmd),
      .lfc_new_core(lfc_new_core),
      .lfc_new_tag(lfc_new_tag),
      .lfc_new_line(lfc_new_line),
      .pipe_new_ready(pipe_new_ready),
      .lfc_rep_valid(lfc_rep_valid),
      .lfc_rep_trk(lfc_rep_trk),
      .lfc_rep_type(lfc_rep_type),
      .lfc_rep_cmd(lfc_rep_cmd),
      .lfc_rep_core(lfc_rep_core),
      .lfc_rep_tag(lfc_rep_tag),
      .lfc_rep_line(lfc_rep_line),
      .lfc_rep_way(lfc_rep_way),
      .lfc_rep_xi_vec(lfc_rep_xi_vec),
      .lfc_rep_xi_kind(lfc_rep_xi_kind),
      .lfc_rep_poison(lfc_rep_poison),
      .lfc_rep_status(lfc_rep_status),
      .lfc_rep_vic_rd(lfc_rep_vic_rd),
      .lfc_rep_entry(lfc_rep_entry),
      .pipe_rep_ready(pipe_rep_ready),
      .cif_st_valid(cif_st_valid),
      .cif_st_core(cif_st_core),
      .cif_st_cmd(cif_st_cmd),
      .cif_st_tag(cif_st_tag),
      .cif_st_line(cif_st_line),
      .cif_st_half(cif_st_half),
      .cif_st_mask(cif_st_mask),
      .cif_st_data(cif_st_data),
      .pipe_st_pop(pipe_st_pop),
      .io_pass_valid(io_pass_valid),
      .io_pass_trk(io_pass_trk),
      .io_pass_type(io_pass_type),
      .io_pass_line(io_pass_line),
      .io_pass_xi_vec(io_pass_xi_vec),
      .io_pass_way(io_pass_way),
      .io_pass_merge(io_pass_merge),
      .io_pass_win(io_pass_win),
      .io_pass_owned(io_pass_owned),
      .pipe_io_ready(pipe_io_ready),
      .fsnp_pass_valid(fsnp_pass_valid),
      .fsnp_pass_trk(fsnp_pass_trk),
      .fsnp_pass_type(fsnp_pass_type),
      .fsnp_pass_line(fsnp_pass_line),
      .fsnp_pass_way(fsnp_pass_way),
      .fsnp_pass_xi_vec(fsnp_pass_xi_vec),
      .fsnp_pass_xi_kind(fsnp_pass_xi_kind),
      .fsnp_pass_status(fsnp_pass_status),
      .pipe_snp_ready(pipe_snp_ready),
      .fsnp_cin_valid(fsnp_cin_valid),
      .fsnp_cin_trk(fsnp_cin_trk),
      .fsnp_cin_line(fsnp_cin_line),
      .fsnp_cin_writeback(fsnp_cin_writeback),
      .pipe_cin_ready(pipe_cin_ready),
      .ras_mnt_valid(ras_mnt_valid),
      .ras_mnt_type(ras_mnt_type),
      .ras_mnt_line(ras_mnt_line),
      .ras_mnt_way(ras_mnt_way),
      .ras_mnt_status(ras_mnt_status),
      .ras_mnt_xi_vec(ras_mnt_xi_vec),
      .ras_mnt_quiet(ras_mnt_quiet),
      .ras_scrub_gap(ras_scrub_gap),
      .ras_rsv_ways(ras_rsv_ways),
      .mnt_act_valid(mnt_act_valid),
      .mnt_act_line(mnt_act_line),
      .mnt_claim_valid(mnt_claim_valid),
      .mnt_claim_line(mnt_claim_line),
      .mnt_pin_valid(mnt_pin_valid),
      .mnt_pin_line(mnt_pin_line),
      .mnt_pin_way(mnt_pin_way),
      .pipe_pwb_valid(pipe_pwb_valid),
      .pipe_pwb_line(pipe_pwb_line),
      .pipe_pwb_way(pipe_pwb_way),
      .pipe_mnt_ready(pipe_mnt_ready),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_way(pipe_res_way),
      .pipe_res_state(pipe_res_state),
      .pipe_res_vec(pipe_res_vec),
      .pipe_res_xi_vec(pipe_res_xi_vec),
      .pipe_res_xi_kind(pipe_res_xi_kind),
      .pipe_res_vic_valid(pipe_res_vic_valid),
      .pipe_res_vic_line(pipe_res_vic_line),
      .pipe_res_vic_way(pipe_res_vic_way),
      .pipe_res_vic_state(pipe_res_vic_state),
      .pipe_res_vic_vec(pipe_res_vic_vec),
      .pipe_res_home_local(pipe_res_home_local),
      .pipe_rsp_valid(pipe_rsp_valid),
      .pipe_rsp_core(pipe_rsp_core),
      .pipe_rsp_tag(pipe_rsp_tag),
      .pipe_rsp_status(pipe_rsp_status),
      .pipe_rsp_beat(pipe_rsp_beat),
      .pipe_rsp_last(pipe_rsp_last),
      .pipe_rsp_data(pipe_rsp_data),
      .pipe_rsp_line(pipe_rsp_line),
      .cif_rsp_free(cif_rsp_free),
      .pipe_dat_valid(pipe_dat_valid),
      .pipe_dat_class(pipe_dat_class),
      .pipe_dat_trk(pipe_dat_trk),
      .pipe_dat_beat(pipe_dat_beat),
      .pipe_dat_data(pipe_dat_data),
      .pipe_dat_poison(pipe_dat_poison),
      .home_co_free(home_co_free),
      .home_co_spare(home_co_spare),
      .pipe_co_take(pipe_co_take),
      .pipe_co_alloc(pipe_co_alloc),
      .pipe_co_release(pipe_co_release),
      .pipe_co_valid(pipe_co_valid),
      .pipe_co_beat(pipe_co_beat),
      .pipe_co_line(pipe_co_line),
      .pipe_co_data(pipe_co_data),
      .pipe_co_poison(pipe_co_poison),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .tb_rd_data(tb_rd_data),
      .tb_rd_poison(tb_rd_poison),
      .tb_rd_strb(tb_rd_strb),
      .lfc_act_valid(lfc_act_valid),
      .lfc_act_line(lfc_act_line),
      .lfc_act_core(lfc_act_core),
      .lfc_fslot_valid(lfc_fslot_valid),
      .lfc_fslot_line(lfc_fslot_line),
      .lfc_fill_hold(lfc_fill_hold),
      .freq_fab_on(freq_fab_on),
      .lfc_vic_valid(lfc_vic_valid),
      .lfc_vic_lock(pipe_vic_lock),
      .lfc_vic_line(lfc_vic_line),
      .lfc_pin_valid(lfc_pin_valid),
      .lfc_pin_way(lfc_pin_way),
      .io_act_valid(io_act_valid),
      .io_act_line(io_act_line),
      .io_vic_valid(io_vic_valid),
      .io_vic_line(io_vic_line),
      .io_pin_valid(io_pin_valid),
      .io_pin_way(io_pin_way),
      .home_co_act_valid(home_co_act_valid),
      .home_co_act_line(home_co_act_line),
      .home_co_pin_valid(home_co_pin_valid),
      .home_co_pin_way(home_co_pin_way),
      .fsnp_act_valid(fsnp_act_valid),
      .fsnp_act_line(fsnp_act_line),
      .fsnp_pin_valid(fsnp_pin_valid),
      .fsnp_pin_way(fsnp_pin_way),
      .fsnp_cin_hold_valid(fsnp_cin_hold_valid),
      .fsnp_cin_hold_line(fsnp_cin_hold_line),
      .pipe_evt_valid(pipe_evt_valid),
      .pipe_evt_code(pipe_evt_code),
      .pipe_evt_addr(pipe_evt_addr),
      .pipe_evt_syndrome(pipe_evt_syndrome),
      .io_claim_valid(io_claim_valid)
  );

  // LFC RETURN BUS
  // Fabric data for an LFC tracker shares the memory return bus, and memory returns go first.
  wire lfc_rdat_valid = home_rdat_valid || freq_dat_valid;
  wire [2:0] lfc_rdat_class = home_rdat_valid ? home_rdat_class : PC_REPASS;
  wire [BL2_TRK_ID_W-1:0] lfc_rdat_trk = home_rdat_valid ? home_rdat_trk : freq_dat_trk;
  wire lfc_rdat_beat = home_rdat_valid ? home_rdat_beat : freq_dat_beat;
  wire [BL2_BEAT_W-1:0] lfc_rdat_data = home_rdat_valid ? home_rdat_data : freq_dat_data;
  wire lfc_rdat_poison = home_rdat_valid ? home_rdat_poison : freq_dat_poison;

  // LOCAL FETCH TRACKERS
  bl2_lfc #(
      .CORES(CORES),
      .LFC_TRK(LFC_TRK),
      .EGR_SLOTS(EGR_SLOTS),
      .FABRIC(FABRIC),
      .FAB_SRC(LINKS_W + 1)
  ) u_lfc (
      .clk(clk),
      .rst_n(rst_n),
      .ras_core_cap(ras_core_cap),
      .ras_pf_thresh(ras_pf_thresh),
      .cif_fch_valid(cif_fch_valid && !freq_admit_hold),  // fairness interlock, admitted requests continue
      .cif_fch_core(cif_fch_core),
      .cif_fch_cmd(cif_fch_cmd),
      .cif_fch_tag(cif_fch_tag),
      .cif_fch_line(cif_fch_line),
      .lfc_fch_pop(lfc_fch_pop),
      .lfc_fch_block(lfc_fch_block),
      .lfc_pf_ok(lfc_pf_ok),
      .lfc_new_valid(lfc_new_valid),
      .lfc_new_trk(lfc_new_trk),
      .lfc_new_cmd(lfc_new_cmd),
      .lfc_new_core(lfc_new_core),
      .lfc_new_tag(lfc_new_tag),
      .lfc_new_line(lfc_new_line),
      .pipe_new_ready(pipe_new_ready),
      .lfc_rep_valid(lfc_rep_valid),
      .lfc_rep_trk(lfc_rep_trk),
      .lfc_rep_type(lfc_rep_type),
      .lfc_rep_cmd(lfc_rep_cmd),
      .lfc_rep_core(lfc_rep_core),
      .lfc_rep_tag(lfc_rep_tag),
      .lfc_rep_line(lfc_rep_line),
      .lfc_rep_way(lfc_rep_way),
      .lfc_rep_xi_vec(lfc_rep_xi_vec),
      .lfc_rep_xi_kind(lfc_rep_xi_kind),
      .lfc_rep_poison(lfc_rep_poison),
      .lfc_rep_status(lfc_rep_status),
      .lfc_rep_vic_rd(lfc_rep_vic_rd),
      .lfc_rep_entry(lfc_rep_entry),
      .pipe_rep_ready(pipe_rep_ready),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_way(pipe_res_way),
      .pipe_res_state(pipe_res_state),
      .pipe_res_xi_vec(pipe_res_xi_vec),
      .pipe_res_xi_kind(pipe_res_xi_kind),
      .pipe_res_vic_valid(pipe_res_vic_valid),
      .pipe_res_vic_line(pipe_res_vic_line),
      .pipe_res_vic_way(pipe_res_vic_way),
      .pipe_res_vic_state(pipe_res_vic_state),
      .pipe_res_vic_vec(pipe_res_vic_vec),
      .pipe_rsp_valid(pipe_rsp_valid),
      .pipe_rsp_core(pipe_rsp_core),
      .pipe_rsp_tag(pipe_rsp_tag),
      .pipe_rsp_last(pipe_rsp_last),
      .cif_rsp_free(cif_rsp_free),
      .lfc_frsp_first(lfc_frsp_first),
      .lfc_frsp_second(lfc_frsp_second),
      .lfc_frsp_tag(lfc_frsp_tag),
      .lfc_frsp_status(lfc_frsp_status),
      .lfc_frsp_data(lfc_frsp_data),
      .lfc_frsp_line(lfc_frsp_line),
      .lfc_frsp_open(lfc_frsp_open),
      .lfc_fslot_open(lfc_fslot_open),
      .lfc_fslot_drop(lfc_fslot_drop),
      .cif_frsp_free(cif_frsp_free),
      .lfc_fill_hold(lfc_fill_hold),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .lfc_tb_rd_data(lfc_tb_rd_data),
      .lfc_tb_rd_poison(lfc_tb_rd_poison),
      .lfc_xi_valid(lfc_xi_valid),
      .lfc_xi_trk(lfc_xi_trk),
      .lfc_xi_vec(lfc_xi_vec),
      .lfc_xi_kind(lfc_xi_kind),
      .lfc_xi_ro(lfc_xi_ro),
      .lfc_xi_line(lfc_xi_line),
      .xi_job_ready_lfc(xi_job_ready_lfc),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .xi_early_valid(xi_early_valid),
      .xi_early_class(xi_early_class),
      .xi_early_trk(xi_early_trk),
      .home_rd_valid(home_rd_valid),
      .home_rd_class(home_rd_class),
      .home_rd_trk(home_rd_trk),
      .home_rd_line(home_rd_line),
      .home_rd_ready(home_rd_ready_shared && !fsnp_rd_valid),
      .fsnp_co_arrive_valid(fsnp_co_arrive_valid),
      .fsnp_co_arrive_line(fsnp_co_arrive_line),
      .home_mrd_blocked(home_mrd_blocked[LFC_TRK-1:0]),
      .home_rdat_valid(lfc_rdat_valid),
      .home_rdat_class(lfc_rdat_class),
      .home_rdat_trk(lfc_rdat_trk),
      .home_mem_trk(home_rdat_trk),
      .home_rdat_beat(lfc_rdat_beat),
      .home_rdat_data(lfc_rdat_data),
      .home_rdat_poison(lfc_rdat_poison),
      .home_rdat_fab(!home_rdat_valid),
      .fab_rdat_pick(freq_dat_pick),
      .fab_src_pick(freq_dat_src_pick),
      .fab_src_sel(freq_dat_src_sel),
      .fab_src_beat(freq_dat_src_beat),
      .lfc_act_valid(lfc_act_valid),
      .lfc_act_line(lfc_act_line),
      .lfc_act_core(lfc_act_core),
      .lfc_fslot_valid(lfc_fslot_valid),
      .lfc_fslot_line(lfc_fslot_line),
      .lfc_vic_valid(lfc_vic_valid),
      .lfc_vic_lock(lfc_vic_lock),
      .lfc_vic_line(lfc_vic_line),
      .lfc_pin_valid(lfc_pin_valid),
      .lfc_pin_way(lfc_pin_way),
      .freq_fab_on(freq_fab_on),
      .freq_busy(freq_busy),
      .freq_released(freq_released),
      .pipe_res_home_local(pipe_res_home_local),
      .lfc_fab_valid(lfc_fab_valid),
      .lfc_fab_trk(lfc_fab_trk),
      .lfc_fab_cmd(lfc_fab_cmd),
      .lfc_fab_line(lfc_fab_line),
      .lfc_fab_local_im(lfc_fab_local_im),
      .lfc_fab_upgrade(lfc_fab_upgrade),
      .lfc_fab_first(lfc_fab_first),
      .lfc_fab_done_valid(lfc_fab_done_valid),
      .lfc_fab_done_trk(lfc_fab_done_trk),
      .freq_go_valid(freq_go_valid),
      .freq_go_trk(freq_go_trk),
      .freq_go_fill(freq_go_fill),
      .freq_go_data(freq_go_data),
      .freq_rej_valid(freq_rej_valid),
      .freq_rej_trk(freq_rej_trk),
      .freq_rej_kind(freq_rej_kind),
      .lfc_evt_valid(lfc_evt_valid),
      .lfc_evt_code(lfc_evt_code),
      .lfc_evt_addr(lfc_evt_addr),
      .lfc_evt_syndrome(lfc_evt_syndrome),
      .lfc_nohome_valid(lfc_nohome_valid),
      .lfc_nohome_line(lfc_nohome_line)
  );

  // XI ENGINE
  bl2_xi #(
      .CORES(CORES),
      .TRK_W(BL2_TRK_ID_W),
      .TO_W (BL2_TO_W)
  ) u_xi (
      .clk(clk),
      .rst_n(rst_n),
      .ras_core_fence(ras_core_fence),
      .ras_to_xi(ras_to_xi),
      .lfc_xi_valid(lfc_xi_valid),
      .lfc_xi_trk(lfc_xi_trk),
      .lfc_xi_vec(lfc_xi_vec),
      .lfc_xi_kind(lfc_xi_kind),
      .lfc_xi_ro(lfc_xi_ro),
      .lfc_xi_line(lfc_xi_line),
      .xi_job_ready_lfc(xi_job_ready_lfc),
      .io_xi_valid(io_xi_valid || fsnp_xi_valid || mnt_xi_valid),
      .io_xi_trk(fsnp_xi_valid ? fsnp_xi_trk :
                 (io_xi_valid ? {{(BL2_TRK_ID_W - IO_W) {1'b0}}, io_xi_trk} : 6'd32)),
      .io_xi_vec(fsnp_xi_valid ? fsnp_xi_vec : (io_xi_valid ? io_xi_vec : mnt_xi_vec)),
      .io_xi_kind(fsnp_xi_valid ? fsnp_xi_kind : (io_xi_valid ? io_xi_kind : XI_INV)),
      .io_xi_line(fsnp_xi_valid ? fsnp_xi_line : (io_xi_valid ? io_xi_line : mnt_xi_line)),
      .xi_job_ready_io(xi_job_ready_shared),
      .xi_out_valid(xi_out_valid),
      .xi_out_slot(xi_out_slot),
      .xi_out_kind(xi_out_kind),
      .xi_out_line(xi_out_line),
      .cif_xi_take(cif_xi_take),
      .cif_xi_dlv(cif_xi_dlv),
      .cif_xia_valid(cif_xia_valid),
      .cif_xia_slot(cif_xia_slot),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .xi_early_valid(xi_early_valid),
      .xi_early_class(xi_early_class),
      .xi_early_trk(xi_early_trk),
      .xi_timeout_valid(xi_timeout_valid),
      .xi_timeout_core(xi_timeout_core),
      .xi_evt_valid(xi_evt_valid),
      .xi_evt_code(xi_evt_code),
      .xi_evt_addr(xi_evt_addr),
      .xi_evt_syndrome(xi_evt_syndrome)
  );

  // HOME AGENT
  bl2_home_slice #(
      .SLICE_ID(SLICE_ID),
      .CO_TRK  (CO_TRK),
      .IO_TRK  (IO_TRK),
      .FABRIC  (FABRIC),
      .CIN_SLOTS(CIN_SLOTS)
  ) u_home (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .home_rd_valid(home_rd_valid || fsnp_rd_valid),
      .home_rd_ready(home_rd_ready_shared),
      .home_rd_class(home_rd_class),
      .home_rd_trk(fsnp_rd_valid ? (SNP_RD_ID_BASE | {3'd0, fsnp_rd_slot}) : home_rd_trk),
      .home_rd_line(fsnp_rd_valid ? fsnp_rd_line : home_rd_line),
      .io_rd_valid(io_rd_valid),
      .home_io_rd_ready(home_io_rd_ready),
      .io_rd_trk(io_rd_trk),
      .io_rd_line(io_rd_line),
      .home_rdat_valid(home_rdat_valid),
      .home_rdat_class(home_rdat_class),
      .home_rdat_trk(home_rdat_trk),
      .home_rdat_beat(home_rdat_beat),
      .home_rdat_data(home_rdat_data),
      .home_rdat_poison(home_rdat_poison),
      .home_wr_valid(home_wr_valid),
      .home_wr_ready(home_wr_ready),
      .home_wr_trk(home_wr_trk),
      .home_wr_line(home_wr_line),
      .home_wr_beat(home_wr_beat),
      .home_wr_data(home_wr_data),
      .home_wr_poison(home_wr_poison),
      .home_wr_done_valid(home_wr_done_valid),
      .home_wr_done_trk(home_wr_done_trk),
      .home_co_free(home_co_free),
      .home_co_spare(home_co_spare),
      .pipe_co_take(pipe_co_take),
      .pipe_co_alloc(pipe_co_alloc),
      .pipe_co_release(pipe_co_release),
      .pipe_co_valid(pipe_co_valid),
      .pipe_co_beat(pipe_co_beat),
      .pipe_co_line(pipe_co_line),
      .pipe_co_data(pipe_co_data),
      .pipe_co_poison(pipe_co_poison),
      .fsnp_cow_valid(cow_valid),
      .fsnp_cow_beat(cow_beat),
      .fsnp_cow_line(cow_line),
      .fsnp_cow_data(cow_data),
      .fsnp_cow_poison(cow_poison),
      .fsnp_cow_remote(cow_remote),
      .home_cow_ready(cow_ready),
      .fsnp_co_busy_valid(fsnp_co_busy_valid),
      .fsnp_co_busy_line(fsnp_cin_hold_line),
      .home_co_act_valid(home_co_act_valid),
      .home_co_act_line(home_co_act_line),
      .home_co_pin_valid(home_co_pin_valid),
      .home_co_pin_way(home_co_pin_way),
      .home_fco_valid(home_fco_valid),
      .freq_fco_ready(freq_fco_ready),
      .home_fco_trk(home_fco_trk),
      .home_fco_line(home_fco_line),
      .home_fco_writeback(home_fco_writeback),
      .freq_fco_done_valid(freq_fco_done_valid),
      .freq_fco_done_trk(freq_fco_done_trk),
      .freq_fco_rd_valid(freq_fco_rd_valid),
      .freq_fco_rd_trk(freq_fco_rd_trk),
      .freq_fco_rd_beat(freq_fco_rd_beat),
      .home_fco_rd_ready(home_fco_rd_ready),
      .home_fco_rdata(home_fco_rdata),
      .home_mrd_valid(home_mrd_valid),
      .home_mrd_ready(home_mrd_ready),
      .home_mrd_id(home_mrd_id),
      .home_mrd_line(home_mrd_line),
      .home_mwr_valid(home_mwr_valid),
      .home_mwr_ready(home_mwr_ready),
      .home_mwr_id(home_mwr_id),
      .home_mwr_line(home_mwr_line),
      .home_mwr_beat(home_mwr_beat),
      .home_mwr_data(home_mwr_data),
      .home_mwr_poison(home_mwr_poison),
      .home_mwr_done_valid(home_mwr_done_valid),
      .home_mwr_done_id(home_mwr_done_id),
      .home_mret_valid(home_mret_valid),
      .home_mret_id(home_mret_id),
      .home_mret_beat(home_mret_beat),
      .home_mret_data(home_mret_data),
      .home_mret_poison(home_mret_poison),
      .home_evt_valid(home_evt_valid),
      .home_evt_code(home_evt_code),
      .home_evt_addr(home_evt_addr),
      .home_evt_syndrome(home_evt_syndrome),
      .ras_partition(ras_partition)
  );

  // SNOOPER LINES INTO THE CAST-OUT TRACKERS
  bl2_fsnp_wb u_fsnp_wb (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .snp_wb_valid(fsnp_wb_valid),
      .snp_wb_ready(fsnp_wb_ready),
      .snp_wb_line(fsnp_wb_line),
      .io_wb_valid(io_wb_valid),
      .io_wb_ready(io_wb_ready),
      .io_wb_line(io_wb_line),
      .co_wr_valid(fsnp_cow_valid),
      .co_wr_ready(home_cow_ready),
      .co_wr_beat(fsnp_cow_beat),
      .co_wr_line(fsnp_cow_line),
      .co_wr_data(fsnp_cow_data),
      .co_wr_poison(fsnp_cow_poison),
      .home_cow_valid(cow_valid),
      .home_cow_ready(cow_ready),
      .home_cow_beat(cow_beat),
      .home_cow_line(cow_line),
      .home_cow_data(cow_data),
      .home_cow_poison(cow_poison),
      .home_cow_remote(cow_remote)
  );

  // I/O TRACKERS
  bl2_io_trk #(
      .SLICE_ID(SLICE_ID),
      .CORES(CORES),
      .IO_TRK(IO_TRK),
      .AXIS_PORTS(AXIS_PORTS),
      .FABRIC(FABRIC)
  ) u_io (
      .clk(clk),
      .rst_n(rst_n),
      .iof_req_valid(iof_req_valid),
      .iot_req_ready(iot_req_ready),
      .iof_req_write(iof_req_write),
      .iof_req_tag(iof_req_tag),
      .iof_req_line(iof_req_line),
      .iof_req_data(iof_req_data),
      .iof_req_strb(iof_req_strb),
      .iot_ret_valid(iot_ret_valid),
      .iof_ret_ready(iof_ret_ready),
      .iot_ret_write(iot_ret_write),
      .iot_ret_tag(iot_ret_tag),
      .iot_ret_beat(iot_ret_beat),
      .iot_ret_data(iot_ret_data),
      .iot_ret_poison(iot_ret_poison),
      .io_pass_valid(io_pass_valid),
      .pipe_io_ready(pipe_io_ready),
      .io_pass_trk(io_pass_trk),
      .io_pass_type(io_pass_type),
      .io_pass_line(io_pass_line),
      .io_pass_xi_vec(io_pass_xi_vec),
      .io_pass_way(io_pass_way),
      .io_pass_merge(io_pass_merge),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_way(pipe_res_way),
      .pipe_res_xi_vec(pipe_res_xi_vec),
      .pipe_res_xi_kind(pipe_res_xi_kind),
      .pipe_res_vic_valid(pipe_res_vic_valid),
      .pipe_res_vic_line(pipe_res_vic_line),
      .pipe_res_vic_vec(pipe_res_vic_vec),
      .pipe_dat_valid(pipe_dat_valid),
      .pipe_dat_class(pipe_dat_class),
      .pipe_dat_trk(pipe_dat_trk),
      .pipe_dat_beat(pipe_dat_beat),
      .pipe_dat_data(pipe_dat_data),
      .pipe_dat_poison(pipe_dat_poison),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .io_tb_rd_data(io_tb_rd_data),
      .io_tb_rd_poison(io_tb_rd_poison),
      .io_tb_rd_strb(io_tb_rd_strb),
      .io_rd_valid(io_rd_valid),
      .home_io_rd_ready(home_io_rd_ready),
      .io_rd_trk(io_rd_trk),
      .io_rd_line(io_rd_line),
      .home_mrd_blocked(home_mrd_blocked[BL2_IO_TRK_BASE+:IO_TRK]),
      .home_rdat_valid(io_rdat_valid),
      .home_rdat_class(io_rdat_class),
      .home_rdat_trk(io_rdat_trk),
      .home_rdat_beat(io_rdat_beat),
      .home_rdat_data(io_rdat_data),
      .home_rdat_poison(io_rdat_poison),
      .home_wr_valid(home_wr_valid),
      .home_wr_ready(home_wr_ready),
      .home_wr_trk(home_wr_trk),
      .home_wr_line(home_wr_line),
      .home_wr_beat(home_wr_beat),
      .home_wr_data(home_wr_data),
      .home_wr_poison(home_wr_poison),
      .home_wr_done_valid(home_wr_done_valid),
      .home_wr_done_trk(home_wr_done_trk),
      .io_xi_valid(io_xi_valid),
      .xi_job_ready_io(xi_job_ready_shared && !fsnp_xi_valid),
      .io_xi_trk(io_xi_trk),
      .io_xi_vec(io_xi_vec),
      .io_xi_kind(io_xi_kind),
      .io_xi_line(io_xi_line),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .io_act_valid(io_act_valid),
      .io_act_line(io_act_line),
      .io_vic_valid(io_vic_valid),
      .io_vic_line(io_vic_line),
      .io_pin_valid(io_pin_valid),
      .io_pin_way(io_pin_way),
      .freq_fab_on(freq_fab_on),
      .freq_io_busy(freq_io_busy),
      .freq_io_released(freq_io_released),
      .io_fab_valid(io_fab_valid),
      .io_fab_trk(io_fab_trk),
      .io_fab_cmd(io_fab_cmd),
      .io_fab_line(io_fab_line),
      .io_fab_first(io_fab_first),
      .io_fab_done(io_fab_done),
      .freq_io_go_valid(freq_io_go_valid),
      .freq_io_go_trk(freq_io_go_trk),
      .freq_io_go_data(freq_io_go_data),
      .freq_io_rej_valid(freq_io_rej_valid),
      .freq_io_rej_trk(freq_io_rej_trk),
      .freq_io_rej_kind(freq_io_rej_kind),
      .iof_req_win(iof_req_win),
      .io_pass_win(io_pass_win),
      .io_pass_owned(io_pass_owned),
      .io_claim_valid(io_claim_valid),
      .pipe_res_state(pipe_res_state),
      .io_fab_local_im(io_fab_local_im),
      .ras_reject_limit(ras_reject_limit),
      .io_wb_valid(io_wb_valid),
      .io_wb_ready(io_wb_ready),
      .io_wb_line(io_wb_line),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map)
  );

  // TRACKER BUFFER READ DATA
  // The LFC and I/O buffers answer one cycle after the read, and the class of the
  // read is kept for the return mux.
  reg tb_rd_io_q;
  reg tb_rd_co_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rd_io_q <= 1'b0;
      tb_rd_co_q <= 1'b0;
    end else if (pipe_tb_rd_en) begin
      tb_rd_io_q <= (pipe_tb_rd_class == PC_IO);
      tb_rd_co_q <= (pipe_tb_rd_class == PC_CO);
    end
  end

  assign tb_rd_data = tb_rd_co_q ? co_tb_rd_data : (tb_rd_io_q ? io_tb_rd_data : lfc_tb_rd_data);
  assign tb_rd_poison = tb_rd_co_q ? co_tb_rd_poison : (tb_rd_io_q ? io_tb_rd_poison : lfc_tb_rd_poison);
  assign tb_rd_strb = tb_rd_io_q ? io_tb_rd_strb : {BL2_BEAT_BYTES{1'b1}};

  // FABRIC REQUESTER, SNOOPER AND LINK MULTIPLEXERS
  generate
    if ((FABRIC != 0) && (LINKS > 0)) begin : g_fabric
      wire [NREQ-1:0] freq_hold_valid;
      wire [NREQ-1:0] freq_hold_open;
      wire [NREQ-1:0] freq_hold_reads;
      wire [NREQ*BL2_LINE_W-1:0] freq_hold_line;

      // A victim meets new snoops from its miss's combine on, which the requester shows a few
      // cycles before the LFC hears go.
      assign freq_lfc_owned = freq_hold_valid[LFC_TRK-1:0] & ~freq_hold_open[LFC_TRK-1:0];
      wire fsnp_lost_valid;
      wire [BL2_TRK_ID_W-1:0] fsnp_lost_trk;
      wire [NREQ-1:0] freq_hold_fv;
      wire fsnp_fv_valid;
      wire [1:0] fsnp_fv_link;
      wire [FB_RTAG_W-1:0] fsnp_fv_rtag;
      wire [BL2_LINE_W-1:0] fsnp_fv_line;
      wire fsnp_cr_valid;
      wire [1:0] fsnp_cr_link;
      wire [FB_RTAG_W-1:0] fsnp_cr_rtag;
      wire fsnp_cr_reject;
      wire [LINKS-1:0] frq_r1_valid;
      wire [LINKS*3-1:0] frq_r1_type;
      wire [LINKS*BL2_BEAT_W-1:0] frq_r1_data;
      wire [LINKS-1:0] mux_frq_r1_ready;
      wire [LINKS-1:0] frq_r2_valid;
      wire [LINKS*3-1:0] frq_r2_type;
      wire [LINKS*R2_PAY_W-1:0] frq_r2_data;
      wire [LINKS-1:0] mux_frq_r2_ready;
      wire [LINKS-1:0] snp_r1_valid;
      wire [LINKS*3-1:0] snp_r1_type;
      wire [LINKS*BL2_BEAT_W-1:0] snp_r1_data;
      wire [LINKS-1:0] mux_snp_r1_ready;
      wire [LINKS-1:0] snp_r2_valid;
      wire [LINKS*3-1:0] snp_r2_type;
      wire [LINKS*R2_PAY_W-1:0] snp_r2_data;
      wire [LINKS-1:0] mux_snp_r2_ready;
      wire [LINKS*3-1:0] mux_r1_dlv_type;
      wire [LINKS-1:0] mux_r1_dlv_beat;
      wire [LINKS*BL2_BEAT_W-1:0] mux_r1_dlv_data;
      wire [LINKS-1:0] mux_frq_r1_dlv_valid;
      wire [LINKS-1:0] frq_r1_dlv_ready;
      wire [LINKS-1:0] mux_snp_r1_dlv_valid;
      wire [LINKS-1:0] snp_r1_dlv_ready;
      wire [LINKS-1:0] mux_frq_tag_drop;
      wire [LINKS-1:0] mux_snp_tag_drop;
      wire [LINKS*3-1:0] mux_r2_dlv_type;
      wire [LINKS*R2_PAY_W-1:0] mux_r2_dlv_data;
      wire [LINKS-1:0] mux_frq_r2_dlv_valid;
      wire [LINKS-1:0] frq_r2_dlv_ready;
      wire [LINKS-1:0] mux_snp_r2_dlv_valid;
      wire [LINKS-1:0] snp_r2_dlv_ready;

      // STRAY QUERY EVENT
      wire freq_qry_evt_valid;
      wire [15:0] freq_qry_evt_syndrome;
      wire fsnp_qry_evt_take;
      wire [3:0] freq_evt_lost_n;
      wire [3:0] freq_qry_evt_lost_n;

      assign slice_evt_lost_n = {freq_qry_evt_lost_n, freq_evt_lost_n};

      bl2_freq #(
          .LINKS(LINKS),
          .LFC_TRK(LFC_TRK),
          .IO_TRK(IO_TRK),
          .CO_TRK(CO_TRK),
          .SLICE_ID(SLICE_ID)
      ) u_freq (
          .clk(clk),
          .rst_n(rst_n),
          .die_id(die_id),
          .ras_home_shift(ras_home_shift),
          .ras_home_map(ras_home_map),
          .ras_link_en(ras_link_en),
          .ras_snp_credits(ras_snp_credits),
          .ras_reject_limit(ras_reject_limit),
          .ras_backoff(ras_backoff),
          .ras_to_presp(ras_to_presp),
          .ras_to_fresp(ras_to_fresp),
          .ras_to_fv(ras_to_fv),
          .lnk_up(lnk_up),
          .lnk_credit_hold(lnk_credit_hold),
          .freq_fab_on(freq_fab_on),
          .freq_busy(freq_busy),
          .freq_released(freq_released),
          .freq_admit_hold(freq_admit_hold),
          .home_fco_valid(home_fco_valid),
          .freq_fco_ready(freq_fco_ready),
          .home_fco_trk(home_fco_trk),
          .home_fco_line(home_fco_line),
          .home_fco_writeback(home_fco_writeback),
          .freq_fco_done_valid(freq_fco_done_valid),
          .freq_fco_done_trk(freq_fco_done_trk),
          .freq_fco_rd_valid(freq_fco_rd_valid),
          .freq_fco_rd_trk(freq_fco_rd_trk),
          .freq_fco_rd_beat(freq_fco_rd_beat),
          .home_fco_rd_ready(home_fco_rd_ready),
          .home_fco_rdata(home_fco_rdata),
          .lfc_fab_valid(lfc_fab_valid),
          .lfc_fab_trk(lfc_fab_trk),
          .lfc_fab_cmd(lfc_fab_cmd),
          .lfc_fab_line(lfc_fab_line),
          .lfc_fab_local_im(lfc_fab_local_im),
          .lfc_fab_upgrade(lfc_fab_upgrade),
          .lfc_fab_first(lfc_fab_first),
          .lfc_fab_done_valid(lfc_fab_done_valid),
          .lfc_fab_done_trk(lfc_fab_done_trk),
          .lfc_nohome_valid(lfc_nohome_valid),
          .lfc_nohome_line(lfc_nohome_line),
          .freq_go_valid(freq_go_valid),
          .freq_go_trk(freq_go_trk),
          .freq_go_fill(freq_go_fill),
          .freq_go_data(freq_go_data),
          .freq_rej_valid(freq_rej_valid),
          .freq_rej_trk(freq_rej_trk),
          .freq_rej_kind(freq_rej_kind),
          .freq_dat_valid(freq_dat_valid),
          .freq_dat_ready(!home_rdat_valid),
          .freq_dat_trk(freq_dat_trk),
          .freq_dat_pick(freq_dat_pick),
          .freq_dat_src_pick(freq_dat_src_pick),
          .freq_dat_src_sel(freq_dat_src_sel),
          .freq_dat_src_beat(freq_dat_src_beat),
          .freq_dat_beat(freq_dat_beat),
          .freq_dat_data(freq_dat_data),
          .freq_dat_poison(freq_dat_poison),
          .freq_hold_valid(freq_hold_valid),
          .freq_hold_open(freq_hold_open),
          .freq_hold_reads(freq_hold_reads),
          .freq_hold_line(freq_hold_line),
          .fsnp_lost_valid(fsnp_lost_valid),
          .fsnp_lost_trk(fsnp_lost_trk),
          .freq_hold_fv(freq_hold_fv),
          .fsnp_fv_valid(fsnp_fv_valid),
          .fsnp_fv_link(fsnp_fv_link),
          .fsnp_fv_rtag(fsnp_fv_rtag),
          .fsnp_fv_line(fsnp_fv_line),
          .fsnp_cr_valid(fsnp_cr_valid),
          .fsnp_cr_link(fsnp_cr_link),
          .fsnp_cr_rtag(fsnp_cr_rtag),
          .fsnp_cr_reject(fsnp_cr_reject),
          .frq_r1_valid(frq_r1_valid),
          .frq_r1_type(frq_r1_type),
          .frq_r1_data(frq_r1_data),
          .mux_frq_r1_ready(mux_frq_r1_ready),
          .frq_r2_valid(frq_r2_valid),
          .frq_r2_type(frq_r2_type),
          .frq_r2_data(frq_r2_data),
          .mux_frq_r2_ready(mux_frq_r2_ready),
          .mux_r1_dlv_type(mux_r1_dlv_type),
          .mux_r1_dlv_beat(mux_r1_dlv_beat),
          .mux_r1_dlv_data(mux_r1_dlv_data),
          .mux_frq_r1_dlv_valid(mux_frq_r1_dlv_valid),
          .frq_r1_dlv_ready(frq_r1_dlv_ready),
          .mux_frq_tag_drop(mux_frq_tag_drop),
          .mux_r2_dlv_type(mux_r2_dlv_type),
          .mux_r2_dlv_data(mux_r2_dlv_data),
          .mux_frq_r2_dlv_valid(mux_frq_r2_dlv_valid),
          .frq_r2_dlv_ready(frq_r2_dlv_ready),
          .freq_evt_valid(freq_evt_valid),
          .freq_evt_code(freq_evt_code),
          .freq_evt_addr(freq_evt_addr),
          .freq_evt_syndrome(freq_evt_syndrome),
          .freq_evt_lost_n(freq_evt_lost_n),
          .io_fab_valid(io_fab_valid),
          .io_fab_trk(io_fab_trk),
          .io_fab_cmd(io_fab_cmd),
          .io_fab_line(io_fab_line),
          .io_fab_first(io_fab_first),
          .io_fab_done(io_fab_done),
          .freq_io_busy(freq_io_busy),
          .freq_io_released(freq_io_released),
          .freq_io_go_valid(freq_io_go_valid),
          .freq_io_go_trk(freq_io_go_trk),
          .freq_io_go_data(freq_io_go_data),
          .freq_io_rej_valid(freq_io_rej_valid),
          .freq_io_rej_trk(freq_io_rej_trk),
          .freq_io_rej_kind(freq_io_rej_kind),
          .freq_io_dat_valid(freq_io_dat_valid),
          .freq_io_dat_trk(freq_io_dat_trk),
          .ras_partition(ras_partition),
          .freq_qry_evt_valid(freq_qry_evt_valid),
          .freq_qry_evt_syndrome(freq_qry_evt_syndrome),
          .fsnp_qry_evt_take(fsnp_qry_evt_take),
          .freq_qry_evt_lost_n(freq_qry_evt_lost_n),
          .freq_reinit(freq_reinit),
          .freq_co_loss(freq_co_loss),
          .io_fab_local_im(io_fab_local_im)
      );

      bl2_fsnp #(
          .CORES(CORES),
          .LINKS(LINKS),
          .LFC_TRK(LFC_TRK),
          .IO_TRK(IO_TRK),
          .SNP_TRK(SNP_TRK)
      ) u_fsnp (
          .clk(clk),
          .rst_n(rst_n),
          .die_id(die_id),
          .fsnp_pass_valid(fsnp_pass_valid),
          .fsnp_pass_trk(fsnp_pass_trk),
          .fsnp_pass_type(fsnp_pass_type),
          .fsnp_pass_line(fsnp_pass_line),
          .fsnp_pass_way(fsnp_pass_way),
          .fsnp_pass_xi_vec(fsnp_pass_xi_vec),
          .fsnp_pass_xi_kind(fsnp_pass_xi_kind),
          .fsnp_pass_status(fsnp_pass_status),
          .pipe_snp_ready(pipe_snp_ready),
          .pipe_res_valid(pipe_res_valid),
          .pipe_res_class(pipe_res_class),
          .pipe_res_trk(pipe_res_trk),
          .pipe_res_code(pipe_res_code),
          .pipe_res_way(pipe_res_way),
          .pipe_res_state(pipe_res_state),
          .pipe_res_vec(pipe_res_vec),
          .pipe_res_home_local(pipe_res_home_local),
          .pipe_dat_valid(pipe_dat_valid),
          .pipe_dat_class(pipe_dat_class),
          .pipe_dat_trk(pipe_dat_trk),
          .pipe_dat_beat(pipe_dat_beat),
          .pipe_dat_data(pipe_dat_data),
          .pipe_dat_poison(pipe_dat_poison),
          .fsnp_act_valid(fsnp_act_valid),
          .fsnp_act_line(fsnp_act_line),
          .fsnp_pin_valid(fsnp_pin_valid),
          .fsnp_pin_way(fsnp_pin_way),
          .fsnp_cin_hold_valid(fsnp_cin_hold_valid),
          .fsnp_cin_hold_line(fsnp_cin_hold_line),
          .fsnp_co_busy_valid(fsnp_co_busy_valid),
          .fsnp_co_arrive_valid(fsnp_co_arrive_valid),
          .fsnp_co_arrive_line(fsnp_co_arrive_line),
          .fsnp_xi_valid(fsnp_xi_valid),
          .xi_job_ready_snp(xi_job_ready_shared),
          .fsnp_xi_trk(fsnp_xi_trk),
          .fsnp_xi_vec(fsnp_xi_vec),
          .fsnp_xi_kind(fsnp_xi_kind),
          .fsnp_xi_line(fsnp_xi_line),
          .xi_done_valid(xi_done_valid),
          .xi_done_class(xi_done_class),
          .xi_done_trk(xi_done_trk),
          .freq_hold_valid(freq_hold_valid),
          .freq_hold_open(freq_hold_open),
          .freq_hold_reads(freq_hold_reads),
          .freq_hold_line(freq_hold_line),
          .fsnp_lost_valid(fsnp_lost_valid),
          .fsnp_lost_trk(fsnp_lost_trk),
          .freq_hold_fv(freq_hold_fv),
          .fsnp_fv_valid(fsnp_fv_valid),
          .fsnp_fv_link(fsnp_fv_link),
          .fsnp_fv_rtag(fsnp_fv_rtag),
          .fsnp_fv_line(fsnp_fv_line),
          .fsnp_cr_valid(fsnp_cr_valid),
          .fsnp_cr_link(fsnp_cr_link),
          .fsnp_cr_rtag(fsnp_cr_rtag),
          .fsnp_cr_reject(fsnp_cr_reject),
          .fsnp_rd_valid(fsnp_rd_valid),
          .home_fsnp_rd_ready(home_fsnp_rd_ready),
          .fsnp_rd_slot(fsnp_rd_slot),
          .fsnp_rd_line(fsnp_rd_line),
          .home_mrd_blocked(home_mrd_blocked[SNP_RD_ID_BASE+:8]),
          .home_rdat_valid(home_rdat_valid),
          .home_rdat_class(home_rdat_class),
          .home_rdat_trk(home_rdat_trk),
          .home_rdat_beat(home_rdat_beat),
          .home_rdat_data(home_rdat_data),
          .home_rdat_poison(home_rdat_poison),
          .snp_r1_valid(snp_r1_valid),
          .snp_r1_type(snp_r1_type),
          .snp_r1_data(snp_r1_data),
          .mux_snp_r1_ready(mux_snp_r1_ready),
          .snp_r2_valid(snp_r2_valid),
          .snp_r2_type(snp_r2_type),
          .snp_r2_data(snp_r2_data),
          .mux_snp_r2_ready(mux_snp_r2_ready),
          .mux_r1_dlv_type(mux_r1_dlv_type),
          .mux_r1_dlv_beat(mux_r1_dlv_beat),
          .mux_r1_dlv_data(mux_r1_dlv_data),
          .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid),
          .mux_snp_tag_drop(mux_snp_tag_drop),
          .snp_r1_dlv_ready(snp_r1_dlv_ready),
          .mux_r2_dlv_type(mux_r2_dlv_type),
          .mux_r2_dlv_data(mux_r2_dlv_data),
          .mux_snp_r2_dlv_valid(mux_snp_r2_dlv_valid),
          .snp_r2_dlv_ready(snp_r2_dlv_ready),
          .fsnp_evt_valid(fsnp_evt_valid),
          .fsnp_evt_code(fsnp_evt_code),
          .fsnp_evt_addr(fsnp_evt_addr),
          .fsnp_evt_syndrome(fsnp_evt_syndrome),
          .lnk_up_next(lnk_up_next),
          .ras_to_cresp(ras_to_cresp),
          .ras_to_snp(ras_to_snp),
          .ras_query_limit(ras_query_limit),
          .fsnp_wb_valid(fsnp_wb_valid),
          .fsnp_wb_ready(fsnp_wb_ready),
          .fsnp_wb_line(fsnp_wb_line),
          .fsnp_cin_valid(fsnp_cin_valid),
          .fsnp_cin_trk(fsnp_cin_trk),
          .fsnp_cin_line(fsnp_cin_line),
          .fsnp_cin_writeback(fsnp_cin_writeback),
          .pipe_cin_ready(pipe_cin_ready),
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
          .freq_qry_evt_valid(freq_qry_evt_valid),
          .freq_qry_evt_syndrome(freq_qry_evt_syndrome),
          .fsnp_qry_evt_take(fsnp_qry_evt_take)
      );

      genvar l;
      for (l = 0; l < LINKS; l = l + 1) begin : g_mux
        bl2_fab_mux u_mux (
            .clk(clk),
            .rst_n(rst_n),
            .lnk_up(lnk_up[l]),
            .fab_r1_valid(fab_r1_valid[l]),
            .fab_r1_type(fab_r1_type[l*3+:3]),
            .fab_r1_data(fab_r1_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .lnk_r1_ready(lnk_r1_ready[l]),
            .fab_r2_valid(fab_r2_valid[l]),
            .fab_r2_type(fab_r2_type[l*3+:3]),
            .fab_r2_data(fab_r2_data[l*R2_PAY_W+:R2_PAY_W]),
            .lnk_r2_ready(lnk_r2_ready[l]),
            .lnk_r1_dlv_valid(lnk_r1_dlv_valid[l]),
            .lnk_r1_dlv_type(lnk_r1_dlv_type[l*3+:3]),
            .lnk_r1_dlv_beat(lnk_r1_dlv_beat[l]),
            .lnk_r1_dlv_data(lnk_r1_dlv_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .fab_r1_dlv_ready(fab_r1_dlv_ready[l]),
            .lnk_r2_dlv_valid(lnk_r2_dlv_valid[l]),
            .lnk_r2_dlv_type(lnk_r2_dlv_type[l*3+:3]),
            .lnk_r2_dlv_data(lnk_r2_dlv_data[l*R2_PAY_W+:R2_PAY_W]),
            .fab_r2_dlv_ready(fab_r2_dlv_ready[l]),
            .lnk_tag_drop(lnk_tag_drop[l]),
            .frq_r1_valid(frq_r1_valid[l]),
            .frq_r1_type(frq_r1_type[l*3+:3]),
            .frq_r1_data(frq_r1_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .mux_frq_r1_ready(mux_frq_r1_ready[l]),
            .frq_r2_valid(frq_r2_valid[l]),
            .frq_r2_type(frq_r2_type[l*3+:3]),
            .frq_r2_data(frq_r2_data[l*R2_PAY_W+:R2_PAY_W]),
            .mux_frq_r2_ready(mux_frq_r2_ready[l]),
            .snp_r1_valid(snp_r1_valid[l]),
            .snp_r1_type(snp_r1_type[l*3+:3]),
            .snp_r1_data(snp_r1_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .mux_snp_r1_ready(mux_snp_r1_ready[l]),
            .snp_r2_valid(snp_r2_valid[l]),
            .snp_r2_type(snp_r2_type[l*3+:3]),
            .snp_r2_data(snp_r2_data[l*R2_PAY_W+:R2_PAY_W]),
            .mux_snp_r2_ready(mux_snp_r2_ready[l]),
            .mux_r1_dlv_type(mux_r1_dlv_type[l*3+:3]),
            .mux_r1_dlv_beat(mux_r1_dlv_beat[l]),
            .mux_r1_dlv_data(mux_r1_dlv_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .mux_frq_r1_dlv_valid(mux_frq_r1_dlv_valid[l]),
            .frq_r1_dlv_ready(frq_r1_dlv_ready[l]),
            .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid[l]),
            .snp_r1_dlv_ready(snp_r1_dlv_ready[l]),
            .mux_r2_dlv_type(mux_r2_dlv_type[l*3+:3]),
            .mux_r2_dlv_data(mux_r2_dlv_data[l*R2_PAY_W+:R2_PAY_W]),
            .mux_frq_r2_dlv_valid(mux_frq_r2_dlv_valid[l]),
            .frq_r2_dlv_ready(frq_r2_dlv_ready[l]),
            .mux_snp_r2_dlv_valid(mux_snp_r2_dlv_valid[l]),
            .snp_r2_dlv_ready(snp_r2_dlv_ready[l]),
            .mux_frq_tag_drop(mux_frq_tag_drop[l]),
            .mux_snp_tag_drop(mux_snp_tag_drop[l])
        );
      end
    end else begin : g_no_fabric
      // With no fabric every miss is served from local memory, as with no enabled die.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_fabric = ^{
        lfc_fab_valid,
        lfc_fab_trk,
        lfc_fab_cmd,
        lfc_fab_line,
        lfc_fab_local_im,
        lfc_fab_upgrade,
        lfc_fab_first,
        lfc_fab_done_valid,
        lfc_fab_done_trk,
        lfc_nohome_valid,
        lfc_nohome_line,
        pipe_snp_ready,
        pipe_res_home_local,
        pipe_res_vec,
        home_fsnp_rd_ready,
        ras_backoff,
        ras_snp_credits,
        ras_link_en,
        lnk_r1_ready,
        lnk_r2_ready,
        lnk_r1_dlv_valid,
        lnk_r1_dlv_type,
        lnk_r1_dlv_beat,
        lnk_r1_dlv_data,
        lnk_r2_dlv_valid,
        lnk_r2_dlv_type,
        lnk_r2_dlv_data,
        lnk_tag_drop,
        lnk_up,
        lnk_up_next,
        lnk_credit_hold,
        fsnp_wb_ready,
        home_cow_ready,
        home_fco_writeback,
        io_fab_valid,
        io_fab_trk,
        io_fab_cmd,
        io_fab_line,
        io_fab_first,
        io_fab_done,
        io_fab_local_im
      };
      /* verilator lint_on UNUSEDSIGNAL */
      assign freq_fab_on = 1'b0;
      assign freq_reinit = {LINKS_W{1'b0}};
      assign freq_co_loss = {LINKS_W{1'b0}};
      assign slice_evt_lost_n = 8'd0;
      assign freq_busy = {LFC_TRK{1'b0}};
      assign freq_released = {LFC_TRK{1'b0}};
      assign freq_admit_hold = 1'b0;
      assign freq_fco_ready = 1'b0;
      assign freq_fco_done_valid = 1'b0;
      assign freq_fco_done_trk = {CO_W{1'b0}};
      assign freq_fco_rd_valid = 1'b0;
      assign freq_fco_rd_trk = {CO_W{1'b0}};
      assign freq_fco_rd_beat = 1'b0;
      assign freq_go_valid = 1'b0;
      assign freq_go_trk = {BL2_TRK_ID_W{1'b0}};
      assign freq_go_fill = FK_ALONE;
      assign freq_rej_valid = 1'b0;
      assign freq_rej_trk = {BL2_TRK_ID_W{1'b0}};
      assign freq_rej_kind = FJ_RETRY;
      assign freq_dat_valid = 1'b0;
      assign freq_dat_trk = {BL2_TRK_ID_W{1'b0}};
      assign freq_dat_pick = {LFC_TRK{1'b0}};
      assign freq_dat_src_pick = {((LINKS_W + 1) * LFC_TRK) {1'b0}};
      assign freq_dat_src_sel = {(LINKS_W + 1) {1'b0}};
      assign freq_dat_src_beat = {(LINKS_W + 1) {1'b0}};
      assign freq_dat_beat = 1'b0;
      assign freq_dat_data = {BL2_BEAT_W{1'b0}};
      assign freq_dat_poison = 1'b0;
      assign freq_io_busy = {IO_TRK{1'b0}};
      assign freq_io_released = {IO_TRK{1'b0}};
      assign freq_io_go_valid = 1'b0;
      assign freq_io_go_trk = {IO_W{1'b0}};
      assign freq_io_go_data = 1'b0;
      assign freq_io_rej_valid = 1'b0;
      assign freq_io_rej_trk = {IO_W{1'b0}};
      assign freq_io_rej_kind = FJ_RETRY;
      assign freq_io_dat_valid = 1'b0;
      assign freq_io_dat_trk = {IO_W{1'b0}};
      assign fsnp_pass_valid = 1'b0;
      assign fsnp_pass_trk = {BL2_TRK_ID_W{1'b0}};
      assign fsnp_pass_type = PT_SNOOP;
      assign fsnp_pass_line = {BL2_LINE_W{1'b0}};
      assign fsnp_pass_way = {WAY_W{1'b0}};
      assign fsnp_pass_xi_vec = {CORES{1'b0}};
      assign fsnp_pass_xi_kind = 1'b0;
      assign fsnp_pass_status = AK_KEEP;
      assign fsnp_act_valid = {SNP_TRK{1'b0}};
      assign fsnp_act_line = {SNP_TRK * BL2_LINE_W{1'b0}};
      assign fsnp_pin_valid = {SNP_TRK{1'b0}};
      assign fsnp_pin_way = {SNP_TRK * WAY_W{1'b0}};
      assign freq_lfc_owned = {LFC_TRK{1'b0}};
      assign fsnp_cin_hold_valid = {CIN_SLOTS{1'b0}};
      assign fsnp_cin_hold_line = {CIN_SLOTS * BL2_LINE_W{1'b0}};
      assign fsnp_co_busy_valid = {CIN_SLOTS{1'b0}};
      assign fsnp_co_arrive_valid = 1'b0;
      assign fsnp_co_arrive_line = {BL2_LINE_W{1'b0}};
      assign fsnp_xi_valid = 1'b0;
      assign fsnp_xi_trk = {BL2_TRK_ID_W{1'b0}};
      assign fsnp_xi_vec = {CORES{1'b0}};
      assign fsnp_xi_kind = 1'b0;
      assign fsnp_xi_line = {BL2_LINE_W{1'b0}};
      assign freq_go_data = 1'b0;
      assign fsnp_rd_valid = 1'b0;
      assign fsnp_rd_slot = 3'd0;
      assign fsnp_rd_line = {BL2_LINE_W{1'b0}};
      assign freq_evt_valid = 1'b0;
      assign freq_evt_code = 8'd0;
      assign freq_evt_addr = {BL2_PA_W{1'b0}};
      assign freq_evt_syndrome = 16'd0;
      assign fsnp_evt_valid = 1'b0;
      assign fsnp_evt_code = 8'd0;
      assign fsnp_evt_addr = {BL2_PA_W{1'b0}};
      assign fsnp_evt_syndrome = 16'd0;
      assign fsnp_wb_valid = 1'b0;
      assign fsnp_wb_line = {BL2_LINE_W{1'b0}};
      assign fsnp_cin_valid = 1'b0;
      assign fsnp_cin_trk = {BL2_TRK_ID_W{1'b0}};
      assign fsnp_cin_line = {BL2_LINE_W{1'b0}};
      assign fsnp_cin_writeback = 1'b0;
      assign co_tb_rd_data = {BL2_BEAT_W{1'b0}};
      assign co_tb_rd_poison = 1'b0;
      assign fsnp_cow_valid = 1'b0;
      assign fsnp_cow_beat = 1'b0;
      assign fsnp_cow_line = {BL2_LINE_W{1'b0}};
      assign fsnp_cow_data = {BL2_BEAT_W{1'b0}};
      assign fsnp_cow_poison = 1'b0;
      assign fab_r1_valid = {LINKS_W{1'b0}};
      assign fab_r1_type = {LINKS_W * 3{1'b0}};
      assign fab_r1_data = {LINKS_W * BL2_BEAT_W{1'b0}};
      assign fab_r2_valid = {LINKS_W{1'b0}};
      assign fab_r2_type = {LINKS_W * 3{1'b0}};
      assign fab_r2_data = {LINKS_W * R2_PAY_W{1'b0}};
      assign fab_r1_dlv_ready = {LINKS_W{1'b0}};
      assign fab_r2_dlv_ready = {LINKS_W{1'b0}};
    end
  endgenerate

  // EVENTS TO THE REGISTER BLOCK
  // Port order: pipe pass, pipe data lanes 0 and 1, LFC, XI, home, requester, snooper.
  wire [3:0] pass_unit = ((pipe_evt_code[7:0] == EV_DIR_CE) || (pipe_evt_code[7:0] == EV_DIR_UE)) ?
      BL2_UNIT_DIR : BL2_UNIT_PIPE;

  assign slice_evt_valid = {
    fsnp_evt_valid, freq_evt_valid, home_evt_valid, xi_evt_valid, lfc_evt_valid, pipe_evt_valid
  };
  assign slice_evt_unit = {
    BL2_UNIT_FSNP,
    BL2_UNIT_FREQ,
    BL2_UNIT_HOME,
    BL2_UNIT_XI,
    BL2_UNIT_LFC,
    BL2_UNIT_DATA,
    BL2_UNIT_DATA,
    pass_unit
  };
  assign slice_evt_code = {
    fsnp_evt_code, freq_evt_code, home_evt_code, xi_evt_code, lfc_evt_code, pipe_evt_code
  };
  assign slice_evt_addr = {
    fsnp_evt_addr, freq_evt_addr, home_evt_addr, xi_evt_addr, lfc_evt_addr, pipe_evt_addr
  };
  assign slice_evt_syndrome = {
    fsnp_evt_syndrome,
    freq_evt_syndrome,
    home_evt_syndrome,
    xi_evt_syndrome,
    lfc_evt_syndrome,
    pipe_evt_syndrome
  };
  assign slice_evt_fatal = {{(EVT_PORTS - 1) {1'b0}}, (pipe_evt_code[7:0] == EV_DIR_UE)};

endmodule
