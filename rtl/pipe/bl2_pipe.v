// Slice pipeline from P0 arbitration to the P6 data outputs and the P8 merge write
module bl2_pipe #(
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
    parameter integer CIN_SLOTS = 4
) (
    clk,
    rst_n,
    die_id,
    ras_home_shift,
    ras_home_map,
    dir_init_done,
    lfc_new_valid,
    lfc_new_trk,
    lfc_new_cmd,
    lfc_new_core,
    lfc_new_tag,
    lfc_new_line,
    pipe_new_ready,
    lfc_rep_valid,
    lfc_rep_trk,
    lfc_rep_type,
    lfc_rep_cmd,
    lfc_rep_core,
    lfc_rep_tag,
    lfc_rep_line,
    lfc_rep_way,
    lfc_rep_xi_vec,
    lfc_rep_xi_kind,
    lfc_rep_poison,
    lfc_rep_status,
    lfc_rep_vic_rd,
    lfc_rep_entry,
    pipe_rep_ready,
    cif_st_valid,
    cif_st_core,
    cif_st_cmd,
    cif_st_tag,
    cif_st_line,
    cif_st_half,
    cif_st_mask,
    cif_st_data,
    pipe_st_pop,
    io_pass_valid,
    io_pass_trk,
    io_pass_type,
    io_pass_line,
    io_pass_xi_vec,
    io_pass_way,
    io_pass_merge,
    io_pass_win,
    io_pass_owned,
    pipe_io_ready,
    fsnp_pass_valid,
    fsnp_pass_trk,
    fsnp_pass_type,
    fsnp_pass_line,
    fsnp_pass_way,
    fsnp_pass_xi_vec,
    fsnp_pass_xi_kind,
    fsnp_pass_status,
    pipe_snp_ready,
    fsnp_cin_valid,
    fsnp_cin_trk,
    fsnp_cin_line,
    fsnp_cin_writeback,
    pipe_cin_ready,
    ras_mnt_valid,
    ras_mnt_type,
    ras_mnt_line,
    ras_mnt_way,
    ras_mnt_status,
    ras_mnt_xi_vec,
    ras_mnt_quiet,
    ras_scrub_gap,
    ras_rsv_ways,
    mnt_act_valid,
    mnt_act_line,
    mnt_claim_valid,
    mnt_claim_line,
    mnt_pin_valid,
    mnt_pin_line,
    mnt_pin_way,
    pipe_pwb_valid,
    pipe_pwb_line,
    pipe_pwb_way,
    pipe_mnt_ready,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_way,
    pipe_res_state,
    pipe_res_vec,
    pipe_res_xi_vec,
    pipe_res_xi_kind,
    pipe_res_vic_valid,
    pipe_res_vic_line,
    pipe_res_vic_way,
    pipe_res_vic_state,
    pipe_res_vic_vec,
    pipe_res_home_local,
    pipe_rsp_valid,
    pipe_rsp_core,
    pipe_rsp_tag,
    pipe_rsp_status,
    pipe_rsp_beat,
    pipe_rsp_last,
    pipe_rsp_data,
    pipe_rsp_line,
    cif_rsp_free,
    pipe_dat_valid,
    pipe_dat_class,
    pipe_dat_trk,
    pipe_dat_beat,
    pipe_dat_data,
    pipe_dat_poison,
    home_co_free,
    home_co_spare,
    pipe_co_take,
    pipe_co_alloc,
    pipe_co_release,
    pipe_co_valid,
    pipe_co_beat,
    pipe_co_line,
    pipe_co_data,
    pipe_co_poison,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    tb_rd_data,
    tb_rd_poison,
    tb_rd_strb,
    lfc_act_valid,
    lfc_act_line,
    lfc_act_core,
    lfc_fslot_valid,
    lfc_fslot_line,
    lfc_fill_hold,
    freq_fab_on,
    lfc_vic_valid,
    lfc_vic_lock,
    lfc_vic_line,
    lfc_pin_valid,
    lfc_pin_way,
    io_act_valid,
    io_act_line,
    io_vic_valid,
    io_vic_line,
    io_pin_valid,
    io_pin_way,
    home_co_act_valid,
    home_co_act_line,
    home_co_pin_valid,
    home_co_pin_way,
    fsnp_act_valid,
    fsnp_act_line,
    fsnp_pin_valid,
    fsnp_pin_way,
    fsnp_cin_hold_valid,
    fsnp_cin_hold_line,
    pipe_evt_valid,
    pipe_evt_code,
    pipe_evt_addr,
    pipe_evt_syndrome,
    io_claim_valid
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_pass.vh"
  `include "bl2_pipe_fields.vh"

  // SIZES
  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer TAG_W = BL2_LINE_W - SLICE_BITS - SET_BITS;
  localparam integer INFO_W = TAG_W + BL2_STATE_W + CORES;
  localparam integer ROW_INFO_W = WAYS * INFO_W;
  localparam integer TREE_W = WAYS - 1;
  localparam integer EVT_SRC = 3;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [1:0] die_id;
  input wire [5:0] ras_home_shift;
  input wire [7:0] ras_home_map;
  output wire dir_init_done;
  input wire lfc_new_valid;
  input wire [5:0] lfc_new_trk;
  input wire [3:0] lfc_new_cmd;
  input wire [3:0] lfc_new_core;
  input wire [5:0] lfc_new_tag;
  input wire [41:0] lfc_new_line;
  output wire pipe_new_ready;
  input wire lfc_rep_valid;
  input wire [5:0] lfc_rep_trk;
  input wire [3:0] lfc_rep_type;
  input wire [3:0] lfc_rep_cmd;
  input wire [3:0] lfc_rep_core;
  input wire [5:0] lfc_rep_tag;
  input wire [41:0] lfc_rep_line;
  input wire [3:0] lfc_rep_way;
  input wire [CORES-1:0] lfc_rep_xi_vec;
  input wire lfc_rep_xi_kind;
  input wire lfc_rep_poison;
  input wire [2:0] lfc_rep_status;
  input wire lfc_rep_vic_rd;
  input wire lfc_rep_entry;
  output wire pipe_rep_ready;
  input wire cif_st_valid;
  input wire [3:0] cif_st_core;
  input wire [3:0] cif_st_cmd;
  input wire [5:0] cif_st_tag;
  input wire [41:0] cif_st_line;
  input wire cif_st_half;
  input wire [31:0] cif_st_mask;
  input wire [255:0] cif_st_data;
  output wire pipe_st_pop;
  input wire io_pass_valid;
  input wire [2:0] io_pass_trk;
  input wire [3:0] io_pass_type;
  input wire [41:0] io_pass_line;
  input wire [CORES-1:0] io_pass_xi_vec;
  input wire [3:0] io_pass_way;  // fill victim way
  input wire io_pass_merge;  // write with strobe holes
  input wire io_pass_win;  // DMA buffer window access
  input wire io_pass_owned;  // write that owns the line after its combine
  output wire pipe_io_ready;
  input wire fsnp_pass_valid;
  input wire [5:0] fsnp_pass_trk;
  input wire [3:0] fsnp_pass_type;
  input wire [41:0] fsnp_pass_line;
  input wire [3:0] fsnp_pass_way;
  input wire [CORES-1:0] fsnp_pass_xi_vec;
  input wire fsnp_pass_xi_kind;
  input wire [2:0] fsnp_pass_status;
  output wire pipe_snp_ready;
  input wire fsnp_cin_valid;
  input wire [5:0] fsnp_cin_trk;
  input wire [41:0] fsnp_cin_line;
  input wire fsnp_cin_writeback;
  output wire pipe_cin_ready;
  input wire ras_mnt_valid;
  input wire [3:0] ras_mnt_type;
  input wire [41:0] ras_mnt_line;
  input wire [3:0] ras_mnt_way;
  input wire [2:0] ras_mnt_status;
  input wire [CORES-1:0] ras_mnt_xi_vec;
  input wire ras_mnt_quiet;
  input wire [15:0] ras_scrub_gap;
  input wire [15:0] ras_rsv_ways;
  input wire mnt_act_valid;  // line held by a delete or reserved-way walk
  input wire [41:0] mnt_act_line;
  input wire mnt_claim_valid;  // line start held by a waiting delete
  input wire [41:0] mnt_claim_line;
  input wire mnt_pin_valid;  // entry the delete or walk works on
  input wire [41:0] mnt_pin_line;
  input wire [3:0] mnt_pin_way;
  output wire pipe_pwb_valid;  // uncorrectable beat read, entry to write back poisoned
  output wire [41:0] pipe_pwb_line;
  output wire [3:0] pipe_pwb_way;
  output wire pipe_mnt_ready;
  output wire pipe_res_valid;
  output wire [2:0] pipe_res_class;
  output wire [5:0] pipe_res_trk;
  output wire [3:0] pipe_res_code;
  output wire [3:0] pipe_res_way;
  output wire [3:0] pipe_res_state;
  output wire [CORES-1:0] pipe_res_vec;
  output wire [CORES-1:0] pipe_res_xi_vec;
  output wire pipe_res_xi_kind;
  output wire pipe_res_vic_valid;
  output wire [41:0] pipe_res_vic_line;
  output wire [3:0] pipe_res_vic_way;
  output wire [3:0] pipe_res_vic_state;
  output wire [CORES-1:0] pipe_res_vic_vec;
  output wire pipe_res_home_local;
  output wire pipe_rsp_valid;
  output wire [3:0] pipe_rsp_core;
  output wire [5:0] pipe_rsp_tag;
  output wire [2:0] pipe_rsp_status;
  output wire pipe_rsp_beat;
  output wire pipe_rsp_last;
  output wire [255:0] pipe_rsp_data;
  output wire [41:0] pipe_rsp_line;
  input wire [CORES-1:0] cif_rsp_free;
  output wire pipe_dat_valid;
  output wire [2:0] pipe_dat_class;
  output wire [5:0] pipe_dat_trk;
  output wire pipe_dat_beat;
  output wire [255:0] pipe_dat_data;
  output wire pipe_dat_poison;
  input wire home_co_free;
  input wire home_co_spare;  // a lookup may take a cast-out tracker at P3
  output wire pipe_co_take;
  output wire pipe_co_alloc;
  output wire pipe_co_release;
  output wire pipe_co_valid;
  output wire pipe_co_beat;
  output wire [41:0] pipe_co_line;
  output wire [255:0] pipe_co_data;
  output wire pipe_co_poison;
  output wire pipe_tb_rd_en;
  output wire [2:0] pipe_tb_rd_class;
  output wire [5:0] pipe_tb_rd_trk;
  output wire pipe_tb_rd_beat;
  input wire [255:0] tb_rd_data;
  input wire tb_rd_poison;
  input wire [31:0] tb_rd_strb;  // bytes of an I/O write beat to merge
  input wire [LFC_TRK-1:0] lfc_act_valid;
  input wire [LFC_TRK*42-1:0] lfc_act_line;
  input wire [LFC_TRK*4-1:0] lfc_act_core;
  input wire [CORES-1:0] lfc_fslot_valid;
  input wire [CORES*42-1:0] lfc_fslot_line;
  input wire [LFC_TRK-1:0] lfc_fill_hold;  // store-class passes on these lines wait
  input wire freq_fab_on;  // some die is up, so misses broadcast
  input wire [LFC_TRK-1:0] lfc_vic_valid;
  input wire [LFC_TRK-1:0] lfc_vic_lock;
  input wire [LFC_TRK*42-1:0] lfc_vic_line;
  input wire [LFC_TRK-1:0] lfc_pin_valid;
  input wire [LFC_TRK*4-1:0] lfc_pin_way;
  input wire [IO_TRK-1:0] io_act_valid;
  input wire [IO_TRK*42-1:0] io_act_line;
  input wire [IO_TRK-1:0] io_vic_valid;
  input wire [IO_TRK*42-1:0] io_vic_line;
  input wire [IO_TRK-1:0] io_pin_valid;
  input wire [IO_TRK*4-1:0] io_pin_way;
  input wire [IO_TRK-1:0] io_claim_valid;  // line start held by a waiting DMA line operation
  input wire [CO_TRK-1:0] home_co_act_valid;
  input wire [CO_TRK*42-1:0] home_co_act_line;
  input wire [CO_TRK-1:0] home_co_pin_valid;
  input wire [CO_TRK*4-1:0] home_co_pin_way;
  input wire [SNP_TRK-1:0] fsnp_act_valid;
  input wire [SNP_TRK*42-1:0] fsnp_act_line;
  input wire [SNP_TRK-1:0] fsnp_pin_valid;
  input wire [SNP_TRK*4-1:0] fsnp_pin_way;
  input wire [CIN_SLOTS-1:0] fsnp_cin_hold_valid;  // remote cast-outs held at this home
  input wire [CIN_SLOTS*42-1:0] fsnp_cin_hold_line;
  output wire [EVT_SRC-1:0] pipe_evt_valid;
  output wire [EVT_SRC*8-1:0] pipe_evt_code;
  output wire [EVT_SRC*48-1:0] pipe_evt_addr;
  output wire [EVT_SRC*16-1:0] pipe_evt_syndrome;

  // ADDRESS HELPERS
  // This takes whole lines and keeps only their set bits, so unused-bit lint is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SET_W-1:0] set_of;
    input [41:0] line;
    begin
      set_of = (SETS > 1) ? line[SLICE_BITS+:SET_W] : {SET_W{1'b0}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // P0 ARBITRATION
  wire [8:1] stage_valid;
  wire [PASS_W-1:0] pass_p1;
  wire [PASS_W-1:0] pass_p2;
  wire [PASS_W-1:0] pass_p3;
  wire [PASS_W-1:0] pass_p4;
  wire [PASS_W-1:0] pass_p5;
  wire [PASS_W-1:0] pass_p6;
  wire [PASS_W-1:0] pass_p7;
  wire [PASS_W-1:0] pass_p8;
  wire grant_valid;
  wire [PASS_W-1:0] grant_pass;
  wire direct_valid;
  wire [PASS_W-1:0] direct_pass;
  wire direct_p4;  // the pass at P4 entered there as a direct read
  wire refund_valid;
  wire [3:0] refund_core;

  bl2_pipe_arb #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(SLICES),
      .EGR_SLOTS(EGR_SLOTS),
      .LFC_TRK(LFC_TRK)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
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
      .lfc_fill_hold(lfc_fill_hold),
      .lfc_fill_line(lfc_act_line),
      .install_ok(!freq_fab_on),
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
      .ras_rsv_ways(ras_rsv_ways),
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
      .pipe_mnt_ready(pipe_mnt_ready),
      .home_co_free(home_co_free),
      .stage_valid(stage_valid[4:1]),
      .stage_pass({pass_p4, pass_p3, pass_p2, pass_p1}),
      .late_valid(stage_valid[6:5]),
      .late_pass({pass_p6, pass_p5}),
      .refund_valid(refund_valid),
      .refund_core(refund_core),
      .cif_rsp_free(cif_rsp_free),
      .grant_valid(grant_valid),
      .grant_pass(grant_pass),
      .direct_valid(direct_valid),
      .direct_pass(direct_pass)
  );

  // STAGE REGISTERS
  wire [255:0] st_data_p6;
  wire [ 31:0] st_mask_p6;

  bl2_pipe_stage #(
      .CORES(CORES)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .grant_valid(grant_valid),
      .grant_pass(grant_pass),
      .direct_valid(direct_valid),
      .direct_pass(direct_pass),
      .cif_st_data(cif_st_data),
      .cif_st_mask(cif_st_mask),
      .stage_valid(stage_valid),
      .direct_p4(direct_p4),
      .pass_p1(pass_p1),
      .pass_p2(pass_p2),
      .pass_p3(pass_p3),
      .pass_p4(pass_p4),
      .pass_p5(pass_p5),
      .pass_p6(pass_p6),
      .pass_p7(pass_p7),
      .pass_p8(pass_p8),
      .st_data_p6(st_data_p6),
      .st_mask_p6(st_mask_p6)
  );

  // CAST-OUT TRACKER
  // The reservation is reported from P1, off the arbitration path. Fills use the tracker
  // buffer port in two cycles, so the next fill comes two cycles later at the earliest and sees
  // home_co_free updated.
  assign pipe_co_alloc = stage_valid[1] &&
      (((pass_p1[PF_TYPE+:4] == PT_FILL) &&
        (((pass_p1[PF_CLASS+:3] == PC_REPASS) && (pass_p1[PF_STATUS+:3] != FK_WRITE)) ||
         (pass_p1[PF_CLASS+:3] == PC_IO))) ||
       ((pass_p1[PF_TYPE+:4] == PT_DELETE) && (pass_p1[PF_CLASS+:3] == PC_MAINT)));

  // P1 DIRECTORY READ AND COMPARE
  wire [41:0] line_p1 = pass_p1[PF_LINE+:42];
  wire [ROW_INFO_W-1:0] dir_rd_info;
  wire [WAYS-1:0] dir_rd_sbe;
  wire [WAYS-1:0] dir_rd_dbe;
  wire [WAYS*8-1:0] dir_rd_syndrome;
  wire [TREE_W-1:0] plru_rd_bits;
  wire dir_wr_en;
  wire [SET_W-1:0] dir_wr_set;
  wire [ROW_INFO_W-1:0] row_p4;
  wire dir_we_p4;
  wire plru_we_p4;
  wire [TREE_W-1:0] plru_p4;

  bl2_dir #(
      .CORES (CORES),
      .SETS  (SETS),
      .WAYS  (WAYS),
      .SLICES(SLICES)
  ) u_dir (
      .clk(clk),
      .rst_n(rst_n),
      .dir_rd_en(stage_valid[1]),
      .dir_rd_set(set_of(line_p1)),
      .dir_rd_info(dir_rd_info),
      .dir_rd_sbe(dir_rd_sbe),
      .dir_rd_dbe(dir_rd_dbe),
      .dir_rd_syndrome(dir_rd_syndrome),
      .dir_wr_en(dir_wr_en),
      .dir_wr_set(dir_wr_set),
      .dir_wr_info(row_p4),
      .plru_rd_en(stage_valid[1]),
      .plru_rd_set(set_of(line_p1)),
      .plru_rd_bits(plru_rd_bits),
      .plru_wr_en(stage_valid[4] && plru_we_p4),
      .plru_wr_set(dir_wr_set),
      .plru_wr_bits(plru_p4),
      .dir_init_done(dir_init_done)
  );

  wire cmp_conflict_p2;
  wire cmp_own_fetch_p2;
  wire [WAYS-1:0] cmp_pinned_p2;
  wire [WAYS-1:0] cmp_snooped_p2;

  bl2_pipe_cmp #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(SLICES),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SNP_TRK(SNP_TRK),
      .CIN_SLOTS(CIN_SLOTS)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_valid_p1(stage_valid[1]),
      .cmp_class_p1(pass_p1[PF_CLASS+:3]),
      .cmp_trk_p1(pass_p1[PF_TRK+:6]),
      .cmp_line_p1(line_p1),
      .cmp_core_p1(pass_p1[PF_CORE+:4]),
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
      .mnt_act_valid(mnt_act_valid),
      .mnt_act_line(mnt_act_line),
      .mnt_claim_valid(mnt_claim_valid),
      .mnt_claim_line(mnt_claim_line),
      .mnt_pin_valid(mnt_pin_valid),
      .mnt_pin_line(mnt_pin_line),
      .mnt_pin_way(mnt_pin_way),
      .cmp_conflict_p2(cmp_conflict_p2),
      .cmp_own_fetch_p2(cmp_own_fetch_p2),
      .cmp_pinned_p2(cmp_pinned_p2),
      .cmp_snooped_p2(cmp_snooped_p2),
      .cmp_type_p1(pass_p1[PF_TYPE+:4]),
      .cmp_status_p1(pass_p1[PF_STATUS+:3]),
      .io_claim_valid(io_claim_valid)
  );

  // P2 TO P4 DIRECTORY STAGES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS-1:0] match;  // for the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] dec_way;
  wire [1:0] dec_rsp_beats;
  wire dec_rsp_tb;
  wire dec_rsp_late;
  wire [2:0] dec_rsp_status;
  wire dec_rd_line;
  wire dec_rd_half;
  wire dec_wr_tb;
  wire dec_wr_merge;
  wire dec_io_merge;
  wire dec_dat_out;
  wire dec_co_out;
  wire dec_scrub;
  wire [41:0] vic_line;
  wire booked6;
  wire booked7_p4;
  wire co_release_p4;
  wire evt_p4;
  wire [7:0] evt_code_p4;
  wire [15:0] evt_syndrome_p4;

  bl2_pipe_lookup #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(SLICES),
      .SLICE_ID(SLICE_ID),
      .FABRIC(FABRIC)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .ras_rsv_ways(ras_rsv_ways),
      .stage_valid(stage_valid[3:2]),
      .pass_p2(pass_p2),
      .pass_p3(pass_p3),
      .dir_rd_info(dir_rd_info),
      .dir_rd_sbe(dir_rd_sbe),
      .dir_rd_dbe(dir_rd_dbe),
      .dir_rd_syndrome(dir_rd_syndrome),
      .plru_rd_bits(plru_rd_bits),
      .cmp_conflict_p2(cmp_conflict_p2),
      .cmp_own_fetch_p2(cmp_own_fetch_p2),
      .cmp_pinned_p2(cmp_pinned_p2),
      .cmp_snooped_p2(cmp_snooped_p2),
      .booked6(booked6),
      .booked7_p4(booked7_p4),
      .install_ok(!freq_fab_on),
      .co_spare(home_co_spare),
      .co_take_p3(pipe_co_take),
      .match(match),
      .dec_way(dec_way),
      .dec_rsp_beats(dec_rsp_beats),
      .dec_rsp_tb(dec_rsp_tb),
      .dec_rsp_late(dec_rsp_late),
      .dec_rsp_status(dec_rsp_status),
      .dec_rd_line(dec_rd_line),
      .dec_rd_half(dec_rd_half),
      .dec_wr_tb(dec_wr_tb),
      .dec_wr_merge(dec_wr_merge),
      .dec_io_merge(dec_io_merge),
      .dec_dat_out(dec_dat_out),
      .dec_co_out(dec_co_out),
      .dec_scrub(dec_scrub),
      .vic_line(vic_line),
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
      .row_p4(row_p4),
      .dir_we_p4(dir_we_p4),
      .plru_we_p4(plru_we_p4),
      .plru_p4(plru_p4),
      .co_release_p4(co_release_p4),
      .evt_p4(evt_p4),
      .evt_code_p4(evt_code_p4),
      .evt_syndrome_p4(evt_syndrome_p4)
  );

  // P4 DIRECTORY WRITE AND RESULT
  wire [41:0] line_p4 = pass_p4[PF_LINE+:42];

  assign dir_wr_en = stage_valid[4] && dir_we_p4;
  assign dir_wr_set = set_of(line_p4);
  // A direct read has no lookup, so it gives no result.
  assign pipe_res_valid = stage_valid[4] && !direct_p4;
  assign pipe_res_class = pass_p4[PF_CLASS+:3];
  assign pipe_res_trk = pass_p4[PF_TRK+:6];
  assign refund_core = pass_p4[PF_CORE+:4];
  assign pipe_co_release = stage_valid[4] && !direct_p4 && co_release_p4;

  // DATA BANKS
  wire [41:0] line_p5 = pass_p5[PF_LINE+:42];
  wire [41:0] line_p6 = pass_p6[PF_LINE+:42];
  wire [41:0] line_p7 = pass_p7[PF_LINE+:42];
  wire rd0_en;
  wire [3:0] rd0_way;
  wire rd0_beat;
  wire rd1_en;
  wire [3:0] rd1_way;
  wire wr0_en;
  wire [3:0] wr0_way;
  wire wr0_beat;
  wire [255:0] wr0_data;
  wire wr0_poison;
  wire wr1_en;
  wire [3:0] wr1_way;
  wire [255:0] wr1_data;
  wire wr1_poison;
  wire [31:0] mrg_mask_p6;
  wire [255:0] mrg_data_p6;
  wire [255:0] dat_rd0_data;
  wire dat_rd0_sbe;
  wire dat_rd0_ue;
  wire dat_rd0_poison;
  wire [31:0] dat_rd0_syndrome;
  wire [255:0] dat_rd1_data;
  wire dat_rd1_sbe;
  wire dat_rd1_ue;
  wire dat_rd1_poison;
  wire [31:0] dat_rd1_syndrome;
  wire [255:0] dat_mrg_data;
  wire dat_mrg_poison;

  bl2_data #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .rd0_en(rd0_en),
      .rd0_set(set_of(line_p4)),
      .rd0_way(rd0_way),
      .rd0_beat(rd0_beat),
      .rd1_en(rd1_en),
      .rd1_set(set_of(line_p5)),
      .rd1_way(rd1_way),
      .rd1_beat(1'b1),
      .wr0_en(wr0_en),
      .wr0_set(set_of(line_p6)),
      .wr0_way(wr0_way),
      .wr0_beat(wr0_beat),
      .wr0_data(wr0_data),
      .wr0_poison(wr0_poison),
      .wr1_en(wr1_en),
      .wr1_set(set_of(line_p7)),
      .wr1_way(wr1_way),
      .wr1_beat(1'b1),
      .wr1_data(wr1_data),
      .wr1_poison(wr1_poison),
      .dat_rd0_data(dat_rd0_data),
      .dat_rd0_sbe(dat_rd0_sbe),
      .dat_rd0_ue(dat_rd0_ue),
      .dat_rd0_poison(dat_rd0_poison),
      .dat_rd0_syndrome(dat_rd0_syndrome),
      .dat_rd1_data(dat_rd1_data),
      .dat_rd1_sbe(dat_rd1_sbe),
      .dat_rd1_ue(dat_rd1_ue),
      .dat_rd1_poison(dat_rd1_poison),
      .dat_rd1_syndrome(dat_rd1_syndrome),
      .mrg_mask(mrg_mask_p6),
      .mrg_data(mrg_data_p6),
      .dat_mrg_data(dat_mrg_data),
      .dat_mrg_poison(dat_mrg_poison)
  );

  // P4 TO P8 DATA STAGES
  // These port strobes are read only by the bound pipeline checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rsp6;
  wire rsp7;
  wire rsp8;
  wire tb0;
  wire tb1;
  wire dat6;
  wire dat7;
  wire co6;
  wire co7;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_pipe_datapath #(
      .CORES(CORES)
  ) u_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .stage_valid(stage_valid[8:3]),
      .direct_valid(direct_valid),
      .direct_way(direct_pass[PF_WAY+:4]),
      .pass_p4(pass_p4),
      .pass_p5(pass_p5),
      .pass_p6(pass_p6),
      .pass_p7(pass_p7),
      .pass_p8(pass_p8),
      .st_data_p6(st_data_p6),
      .st_mask_p6(st_mask_p6),
      .dec_way(dec_way),
      .dec_rsp_beats(dec_rsp_beats),
      .dec_rsp_tb(dec_rsp_tb),
      .dec_rsp_late(dec_rsp_late),
      .dec_rsp_status(dec_rsp_status),
      .dec_rd_line(dec_rd_line),
      .dec_rd_half(dec_rd_half),
      .dec_wr_tb(dec_wr_tb),
      .dec_wr_merge(dec_wr_merge),
      .dec_io_merge(dec_io_merge),
      .dec_dat_out(dec_dat_out),
      .dec_co_out(dec_co_out),
      .dec_scrub(dec_scrub),
      .vic_line(vic_line),
      .booked6(booked6),
      .booked7_p4(booked7_p4),
      .refund_valid(refund_valid),
      .evt_p4(evt_p4),
      .evt_code_p4(evt_code_p4),
      .evt_syndrome_p4(evt_syndrome_p4),
      .rd0_en(rd0_en),
      .rd0_way(rd0_way),
      .rd0_beat(rd0_beat),
      .rd1_en(rd1_en),
      .rd1_way(rd1_way),
      .wr0_en(wr0_en),
      .wr0_way(wr0_way),
      .wr0_beat(wr0_beat),
      .wr0_data(wr0_data),
      .wr0_poison(wr0_poison),
      .wr1_en(wr1_en),
      .wr1_way(wr1_way),
      .wr1_data(wr1_data),
      .wr1_poison(wr1_poison),
      .mrg_mask_p6(mrg_mask_p6),
      .mrg_data_p6(mrg_data_p6),
      .dat_rd0_data(dat_rd0_data),
      .dat_rd0_sbe(dat_rd0_sbe),
      .dat_rd0_ue(dat_rd0_ue),
      .dat_rd0_poison(dat_rd0_poison),
      .dat_rd0_syndrome(dat_rd0_syndrome),
      .dat_rd1_data(dat_rd1_data),
      .dat_rd1_sbe(dat_rd1_sbe),
      .dat_rd1_ue(dat_rd1_ue),
      .dat_rd1_poison(dat_rd1_poison),
      .dat_rd1_syndrome(dat_rd1_syndrome),
      .dat_mrg_data(dat_mrg_data),
      .dat_mrg_poison(dat_mrg_poison),
      .tb_rd_data(tb_rd_data),
      .tb_rd_poison(tb_rd_poison),
      .tb_rd_strb(tb_rd_strb),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .pipe_rsp_valid(pipe_rsp_valid),
      .pipe_rsp_core(pipe_rsp_core),
      .pipe_rsp_tag(pipe_rsp_tag),
      .pipe_rsp_status(pipe_rsp_status),
      .pipe_rsp_beat(pipe_rsp_beat),
      .pipe_rsp_last(pipe_rsp_last),
      .pipe_rsp_data(pipe_rsp_data),
      .pipe_rsp_line(pipe_rsp_line),
      .pipe_dat_valid(pipe_dat_valid),
      .pipe_dat_class(pipe_dat_class),
      .pipe_dat_trk(pipe_dat_trk),
      .pipe_dat_beat(pipe_dat_beat),
      .pipe_dat_data(pipe_dat_data),
      .pipe_dat_poison(pipe_dat_poison),
      .pipe_co_valid(pipe_co_valid),
      .pipe_co_beat(pipe_co_beat),
      .pipe_co_line(pipe_co_line),
      .pipe_co_data(pipe_co_data),
      .pipe_co_poison(pipe_co_poison),
      .pipe_evt_valid(pipe_evt_valid),
      .pipe_evt_code(pipe_evt_code),
      .pipe_evt_addr(pipe_evt_addr),
      .pipe_evt_syndrome(pipe_evt_syndrome),
      .rsp6(rsp6),
      .rsp7(rsp7),
      .rsp8(rsp8),
      .tb0(tb0),
      .tb1(tb1),
      .dat6(dat6),
      .dat7(dat7),
      .co6(co6),
      .co7(co7),
      .pipe_pwb_valid(pipe_pwb_valid),
      .pipe_pwb_line(pipe_pwb_line),
      .pipe_pwb_way(pipe_pwb_way)
  );

endmodule
