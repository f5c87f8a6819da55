// One address slice with its pipeline, trackers, XI engine and home agent
module bl2_slice #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SLICES = 4,
    parameter integer SLICE_ID = 0,
    parameter integer FABRIC = 1,
    parameter integer EGR_SLOTS = 2,
    parameter integer AXIS_PORTS = 1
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
    slice_evt_valid,
    slice_evt_unit,
    slice_evt_code,
    slice_evt_addr,
    slice_evt_syndrome,
    slice_evt_fatal
);

  `include "bl2_defs.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam integer CORE_W = 4;
  localparam integer WAY_W = 4;
  localparam integer LID_W = BL2_AXIM_ID_W - BL2_SLICE_IDX_W;
  localparam integer IO_W = $clog2(IO_TRK);
  localparam integer IO_TAG_W = 5;
  localparam integer CO_W = $clog2(CO_TRK);
  localparam integer PIPE_EVT = 3;
  localparam integer EVT_PORTS = PIPE_EVT + 3;  // pipe lanes, lfc, xi, home

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  input wire [BL2_CORE_CAP_W-1:0] ras_core_cap;
  input wire [BL2_PF_THRESH_W-1:0] ras_pf_thresh;
  input wire [CORES-1:0] ras_core_fence;
  input wire [BL2_TO_W-1:0] ras_to_xi;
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
  output wire [EVT_PORTS-1:0] slice_evt_valid;
  output wire [EVT_PORTS*4-1:0] slice_evt_unit;
  output wire [EVT_PORTS*8-1:0] slice_evt_code;
  output wire [EVT_PORTS*BL2_PA_W-1:0] slice_evt_addr;
  output wire [EVT_PORTS*16-1:0] slice_evt_syndrome;
  output wire [EVT_PORTS-1:0] slice_evt_fatal;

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
  wire pipe_rep_ready;
  wire io_pass_valid;
  wire [IO_W-1:0] io_pass_trk;
  wire [3:0] io_pass_type;
  wire [BL2_LINE_W-1:0] io_pass_line;
  wire [CORES-1:0] io_pass_xi_vec;
  wire [WAY_W-1:0] io_pass_way;
  wire io_pass_merge;
  wire pipe_io_ready;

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
  wire [LFC_TRK-1:0] lfc_vic_valid;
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
  wire xi_job_ready_io;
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
  wire home_rd_ready;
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

  // FABRIC TIE-OFFS
  // The snoop, cast-out install and maintenance pass classes have no unit yet,
  // and a remote-homed victim never leaves its cast-out tracker.
  wire fsnp_pass_valid = 1'b0;
  wire [BL2_TRK_ID_W-1:0] fsnp_pass_trk = {BL2_TRK_ID_W{1'b0}};
  wire [3:0] fsnp_pass_type = PT_SNOOP;
  wire [BL2_LINE_W-1:0] fsnp_pass_line = {BL2_LINE_W{1'b0}};
  wire fsnp_cin_valid = 1'b0;
  wire [BL2_TRK_ID_W-1:0] fsnp_cin_trk = {BL2_TRK_ID_W{1'b0}};
  wire [BL2_LINE_W-1:0] fsnp_cin_line = {BL2_LINE_W{1'b0}};
  wire ras_mnt_valid = 1'b0;
  wire [3:0] ras_mnt_type = PT_DELETE;
  wire [BL2_LINE_W-1:0] ras_mnt_line = {BL2_LINE_W{1'b0}};
  wire [WAY_W-1:0] ras_mnt_way = {WAY_W{1'b0}};
  wire freq_fco_ready = 1'b0;
  wire freq_fco_done_valid = 1'b0;
  wire [CO_W-1:0] freq_fco_done_trk = {CO_W{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  // Outputs toward the units that are not built yet
  wire pipe_snp_ready;
  wire pipe_cin_ready;
  wire pipe_mnt_ready;
  wire [CORES-1:0] pipe_res_vec;
  wire pipe_res_home_local;
  wire home_fco_valid;
  wire [CO_W-1:0] home_fco_trk;
  wire [BL2_LINE_W-1:0] home_fco_line;
  /* verilator lint_on UNUSEDSIGNAL */

  // PIPELINE
  bl2_pipe #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICES(SLICES),
      .SLICE_ID(SLICE_ID),
      .FABRIC(FABRIC),
      .EGR_SLOTS(EGR_SLOTS)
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
      .pipe_io_ready(pipe_io_ready),
      .fsnp_pass_valid(fsnp_pass_valid),
      .fsnp_pass_trk(fsnp_pass_trk),
      .fsnp_pass_type(fsnp_pass_type),
      .fsnp_pass_line(fsnp_pass_line),
      .pipe_snp_ready(pipe_snp_ready),
      .fsnp_cin_valid(fsnp_cin_valid),
      .fsnp_cin_trk(fsnp_cin_trk),
      .fsnp_cin_line(fsnp_cin_line),
      .pipe_cin_ready(pipe_cin_ready),
      .ras_mnt_valid(ras_mnt_valid),
      .ras_mnt_type(ras_mnt_type),
      .ras_mnt_line(ras_mnt_line),
      .ras_mnt_way(ras_mnt_way),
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
      .lfc_vic_valid(lfc_vic_valid),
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
      .pipe_evt_valid(pipe_evt_valid),
      .pipe_evt_code(pipe_evt_code),
      .pipe_evt_addr(pipe_evt_addr),
      .pipe_evt_syndrome(pipe_evt_syndrome)
  );

  // LOCAL FETCH TRACKERS
  bl2_lfc #(
      .CORES(CORES),
      .LFC_TRK(LFC_TRK),
      .EGR_SLOTS(EGR_SLOTS)
  ) u_lfc (
      .clk(clk),
      .rst_n(rst_n),
      .ras_core_cap(ras_core_cap),
      .ras_pf_thresh(ras_pf_thresh),
      .cif_fch_valid(cif_fch_valid),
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
      .home_rd_ready(home_rd_ready),
      .home_rdat_valid(home_rdat_valid),
      .home_rdat_class(home_rdat_class),
      .home_rdat_trk(home_rdat_trk),
      .home_rdat_beat(home_rdat_beat),
      .home_rdat_data(home_rdat_data),
      .home_rdat_poison(home_rdat_poison),
      .lfc_act_valid(lfc_act_valid),
      .lfc_act_line(lfc_act_line),
      .lfc_vic_valid(lfc_vic_valid),
      .lfc_vic_line(lfc_vic_line),
      .lfc_pin_valid(lfc_pin_valid),
      .lfc_pin_way(lfc_pin_way),
      .lfc_evt_valid(lfc_evt_valid),
      .lfc_evt_code(lfc_evt_code),
      .lfc_evt_addr(lfc_evt_addr),
      .lfc_evt_syndrome(lfc_evt_syndrome)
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
      .io_xi_valid(io_xi_valid),
      .io_xi_trk({{(BL2_TRK_ID_W - IO_W) {1'b0}}, io_xi_trk}),
      .io_xi_vec(io_xi_vec),
      .io_xi_kind(io_xi_kind),
      .io_xi_line(io_xi_line),
      .xi_job_ready_io(xi_job_ready_io),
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
      .FABRIC  (FABRIC)
  ) u_home (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .home_rd_valid(home_rd_valid),
      .home_rd_ready(home_rd_ready),
      .home_rd_class(home_rd_class),
      .home_rd_trk(home_rd_trk),
      .home_rd_line(home_rd_line),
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
      .pipe_co_alloc(pipe_co_alloc),
      .pipe_co_release(pipe_co_release),
      .pipe_co_valid(pipe_co_valid),
      .pipe_co_beat(pipe_co_beat),
      .pipe_co_line(pipe_co_line),
      .pipe_co_data(pipe_co_data),
      .pipe_co_poison(pipe_co_poison),
      .home_co_act_valid(home_co_act_valid),
      .home_co_act_line(home_co_act_line),
      .home_co_pin_valid(home_co_pin_valid),
      .home_co_pin_way(home_co_pin_way),
      .home_fco_valid(home_fco_valid),
      .freq_fco_ready(freq_fco_ready),
      .home_fco_trk(home_fco_trk),
      .home_fco_line(home_fco_line),
      .freq_fco_done_valid(freq_fco_done_valid),
      .freq_fco_done_trk(freq_fco_done_trk),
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
      .home_evt_syndrome(home_evt_syndrome)
  );

  // I/O TRACKERS
  bl2_io_trk #(
      .SLICE_ID(SLICE_ID),
      .CORES(CORES),
      .IO_TRK(IO_TRK),
      .AXIS_PORTS(AXIS_PORTS)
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
      .io_xi_valid(io_xi_valid),
      .xi_job_ready_io(xi_job_ready_io),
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
      .io_pin_way(io_pin_way)
  );

  // TRACKER BUFFER READ DATA
  // The LFC and I/O buffers answer one cycle after the read, and the class of the
  // read is kept for the return mux.
  reg tb_rd_io_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_rd_io_q <= 1'b0;
    else if (pipe_tb_rd_en) tb_rd_io_q <= (pipe_tb_rd_class == PC_IO);
  end

  assign tb_rd_data = tb_rd_io_q ? io_tb_rd_data : lfc_tb_rd_data;
  assign tb_rd_poison = tb_rd_io_q ? io_tb_rd_poison : lfc_tb_rd_poison;
  assign tb_rd_strb = tb_rd_io_q ? io_tb_rd_strb : {BL2_BEAT_BYTES{1'b1}};

  // EVENTS TO THE REGISTER BLOCK
  // Port order: pipe pass, pipe data lanes 0 and 1, LFC, XI, home.
  wire [3:0] pass_unit = ((pipe_evt_code[7:0] == EV_DIR_CE) || (pipe_evt_code[7:0] == EV_DIR_UE)) ?
      BL2_UNIT_DIR : BL2_UNIT_PIPE;

  assign slice_evt_valid = {home_evt_valid, xi_evt_valid, lfc_evt_valid, pipe_evt_valid};
  assign slice_evt_unit = {BL2_UNIT_HOME, BL2_UNIT_XI, BL2_UNIT_LFC, BL2_UNIT_DATA, BL2_UNIT_DATA, pass_unit};
  assign slice_evt_code = {home_evt_code, xi_evt_code, lfc_evt_code, pipe_evt_code};
  assign slice_evt_addr = {home_evt_addr, xi_evt_addr, lfc_evt_addr, pipe_evt_addr};
  assign slice_evt_syndrome = {home_evt_syndrome, xi_evt_syndrome, lfc_evt_syndrome, pipe_evt_syndrome};
  assign slice_evt_fatal = {{(EVT_PORTS - 1) {1'b0}}, (pipe_evt_code[7:0] == EV_DIR_UE)};

endmodule
