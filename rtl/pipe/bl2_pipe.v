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
    parameter integer SCRUB_GAP = 4096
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
    pipe_cin_ready,
    ras_mnt_valid,
    ras_mnt_type,
    ras_mnt_line,
    ras_mnt_way,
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
    lfc_vic_valid,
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
    pipe_evt_valid,
    pipe_evt_code,
    pipe_evt_addr,
    pipe_evt_syndrome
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

  // DECISION RECORD FIELDS, P4 TO P8
  localparam integer DF_WAY = 0;  // 4
  localparam integer DF_RD_LINE = 4;
  localparam integer DF_RD_HALF = 5;
  localparam integer DF_WR_TB = 6;
  localparam integer DF_WR_MERGE = 7;
  localparam integer DF_DAT = 8;
  localparam integer DF_CO = 9;
  localparam integer DF_BEATS = 10;  // 2
  localparam integer DF_RSP_TB = 12;
  localparam integer DF_LATE = 13;
  localparam integer DF_STATUS = 14;  // 3
  localparam integer DF_USED = 17;  // 3, response port at offsets 6 to 8
  localparam integer DF_VIC_LINE = 20;  // 42
  localparam integer DF_SCRUB = 62;  // both beats written back from the read
  localparam integer DF_IO_MERGE = 63;  // both beats merged with an I/O write buffer
  localparam integer DEC_W = 64;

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
  output wire pipe_cin_ready;
  input wire ras_mnt_valid;
  input wire [3:0] ras_mnt_type;
  input wire [41:0] ras_mnt_line;
  input wire [3:0] ras_mnt_way;
  output wire pipe_mnt_ready;
  output wire pipe_res_valid;
  output wire [2:0] pipe_res_class;
  output wire [5:0] pipe_res_trk;
  output reg [3:0] pipe_res_code;
  output reg [3:0] pipe_res_way;
  output reg [3:0] pipe_res_state;
  output reg [CORES-1:0] pipe_res_vec;
  output reg [CORES-1:0] pipe_res_xi_vec;
  output reg pipe_res_xi_kind;
  output reg pipe_res_vic_valid;
  output reg [41:0] pipe_res_vic_line;
  output reg [3:0] pipe_res_vic_way;
  output reg [3:0] pipe_res_vic_state;
  output reg [CORES-1:0] pipe_res_vic_vec;
  output reg pipe_res_home_local;
  output reg pipe_rsp_valid;
  output reg [3:0] pipe_rsp_core;
  output reg [5:0] pipe_rsp_tag;
  output reg [2:0] pipe_rsp_status;
  output reg pipe_rsp_beat;
  output reg pipe_rsp_last;
  output reg [255:0] pipe_rsp_data;
  output reg [41:0] pipe_rsp_line;
  input wire [CORES-1:0] cif_rsp_free;
  output reg pipe_dat_valid;
  output reg [2:0] pipe_dat_class;
  output reg [5:0] pipe_dat_trk;
  output reg pipe_dat_beat;
  output reg [255:0] pipe_dat_data;
  output reg pipe_dat_poison;
  input wire home_co_free;
  output wire pipe_co_alloc;
  output wire pipe_co_release;
  output reg pipe_co_valid;
  output reg pipe_co_beat;
  output reg [41:0] pipe_co_line;
  output reg [255:0] pipe_co_data;
  output reg pipe_co_poison;
  output reg pipe_tb_rd_en;
  output reg [2:0] pipe_tb_rd_class;
  output reg [5:0] pipe_tb_rd_trk;
  output reg pipe_tb_rd_beat;
  input wire [255:0] tb_rd_data;
  input wire tb_rd_poison;
  input wire [31:0] tb_rd_strb;  // bytes of an I/O write beat to merge
  input wire [LFC_TRK-1:0] lfc_act_valid;
  input wire [LFC_TRK*42-1:0] lfc_act_line;
  input wire [LFC_TRK-1:0] lfc_vic_valid;
  input wire [LFC_TRK*42-1:0] lfc_vic_line;
  input wire [LFC_TRK-1:0] lfc_pin_valid;
  input wire [LFC_TRK*4-1:0] lfc_pin_way;
  input wire [IO_TRK-1:0] io_act_valid;
  input wire [IO_TRK*42-1:0] io_act_line;
  input wire [IO_TRK-1:0] io_vic_valid;
  input wire [IO_TRK*42-1:0] io_vic_line;
  input wire [IO_TRK-1:0] io_pin_valid;
  input wire [IO_TRK*4-1:0] io_pin_way;
  input wire [CO_TRK-1:0] home_co_act_valid;
  input wire [CO_TRK*42-1:0] home_co_act_line;
  input wire [CO_TRK-1:0] home_co_pin_valid;
  input wire [CO_TRK*4-1:0] home_co_pin_way;
  input wire [SNP_TRK-1:0] fsnp_act_valid;
  input wire [SNP_TRK*42-1:0] fsnp_act_line;
  input wire [SNP_TRK-1:0] fsnp_pin_valid;
  input wire [SNP_TRK*4-1:0] fsnp_pin_way;
  output reg [EVT_SRC-1:0] pipe_evt_valid;
  output reg [EVT_SRC*8-1:0] pipe_evt_code;
  output reg [EVT_SRC*48-1:0] pipe_evt_addr;
  output reg [EVT_SRC*16-1:0] pipe_evt_syndrome;

  // ADDRESS HELPERS
  // These take whole lines and keep only their set or tag bits, so unused-bit lint is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SET_W-1:0] set_of;
    input [41:0] line;
    begin
      set_of = (SETS > 1) ? line[SLICE_BITS+:SET_W] : {SET_W{1'b0}};
    end
  endfunction

  function [TAG_W-1:0] tag_of;
    input [41:0] line;
    begin
      tag_of = line[41-:TAG_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer SLICE_LOW = (SLICES > 1) ? (SLICE_ID % SLICES) : 0;
  localparam [41:0] SLICE_FIELD = {10'd0, SLICE_LOW[31:0]};

  function [41:0] line_of;
    input [TAG_W-1:0] tag;
    input [SET_W-1:0] set;
    reg [41:0] wide_set;
    begin
      wide_set = (SETS > 1) ? {{(42 - SET_W) {1'b0}}, set} : 42'd0;
      line_of = ({{(42 - TAG_W) {1'b0}}, tag} << (SLICE_BITS + SET_BITS)) | (wide_set << SLICE_BITS) |
                SLICE_FIELD;
    end
  endfunction

  // P0 ARBITRATION
  reg [8:1] stage_valid;
  reg [PASS_W-1:0] pass_p1;
  reg [PASS_W-1:0] pass_p2;
  reg [PASS_W-1:0] pass_p3;
  reg [PASS_W-1:0] pass_p4;
  reg [PASS_W-1:0] pass_p5;
  reg [PASS_W-1:0] pass_p6;
  reg [PASS_W-1:0] pass_p7;
  reg [PASS_W-1:0] pass_p8;
  wire grant_valid;
  wire [PASS_W-1:0] grant_pass;
  wire refund_valid;
  wire [3:0] refund_core;

  bl2_pipe_arb #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(SLICES),
      .EGR_SLOTS(EGR_SLOTS),
      .SCRUB_GAP(SCRUB_GAP)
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
      .pipe_rep_ready(pipe_rep_ready),
      .cif_st_valid(cif_st_valid),
      .cif_st_core(cif_st_core),
      .cif_st_cmd(cif_st_cmd),
      .cif_st_tag(cif_st_tag),
      .cif_st_line(cif_st_line),
      .cif_st_half(cif_st_half),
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
      .fsnp_pass_way(fsnp_pass_way),
      .fsnp_pass_xi_vec(fsnp_pass_xi_vec),
      .fsnp_pass_xi_kind(fsnp_pass_xi_kind),
      .fsnp_pass_status(fsnp_pass_status),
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
      .home_co_free(home_co_free),
      .stage_valid(stage_valid[4:1]),
      .stage_pass({pass_p4, pass_p3, pass_p2, pass_p1}),
      .refund_valid(refund_valid),
      .refund_core(refund_core),
      .cif_rsp_free(cif_rsp_free),
      .grant_valid(grant_valid),
      .grant_pass(grant_pass)
  );

  // STAGE REGISTERS
  reg [255:0] st_data_p1;
  reg [255:0] st_data_p2;
  reg [255:0] st_data_p3;
  reg [255:0] st_data_p4;
  reg [255:0] st_data_p5;
  reg [255:0] st_data_p6;
  reg [ 31:0] st_mask_p1;
  reg [ 31:0] st_mask_p2;
  reg [ 31:0] st_mask_p3;
  reg [ 31:0] st_mask_p4;
  reg [ 31:0] st_mask_p5;
  reg [ 31:0] st_mask_p6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 8'd0;
      pass_p1 <= {PASS_W{1'b0}};
      pass_p2 <= {PASS_W{1'b0}};
      pass_p3 <= {PASS_W{1'b0}};
      pass_p4 <= {PASS_W{1'b0}};
      pass_p5 <= {PASS_W{1'b0}};
      pass_p6 <= {PASS_W{1'b0}};
      pass_p7 <= {PASS_W{1'b0}};
      pass_p8 <= {PASS_W{1'b0}};
    end else begin
      stage_valid <= {stage_valid[7:1], grant_valid};
      pass_p1 <= grant_pass;
      pass_p2 <= pass_p1;
      pass_p3 <= pass_p2;
      pass_p4 <= pass_p3;
      pass_p5 <= pass_p4;
      pass_p6 <= pass_p5;
      pass_p7 <= pass_p6;
      pass_p8 <= pass_p7;
    end
  end

  // Store data is only used at the P6 merge, so it is carried without reset.
  always @(posedge clk) begin
    st_data_p1 <= cif_st_data;
    st_mask_p1 <= cif_st_mask;
    st_data_p2 <= st_data_p1;
    st_mask_p2 <= st_mask_p1;
    st_data_p3 <= st_data_p2;
    st_mask_p3 <= st_mask_p2;
    st_data_p4 <= st_data_p3;
    st_mask_p4 <= st_mask_p3;
    st_data_p5 <= st_data_p4;
    st_mask_p5 <= st_mask_p4;
    st_data_p6 <= st_data_p5;
    st_mask_p6 <= st_mask_p5;
  end

  // CAST-OUT TRACKER
  // The reservation is reported from P1, off the arbitration path. Fills use the tracker
  // buffer port in two cycles, so the next fill comes two cycles later at the earliest and sees
  // home_co_free updated.
  assign pipe_co_alloc = stage_valid[1] && (pass_p1[PF_TYPE+:4] == PT_FILL) &&
                         ((pass_p1[PF_CLASS+:3] == PC_REPASS) || (pass_p1[PF_CLASS+:3] == PC_IO));

  // P1 DIRECTORY READ AND COMPARE
  wire [41:0] line_p1 = pass_p1[PF_LINE+:42];
  wire [ROW_INFO_W-1:0] dir_rd_info;
  wire [WAYS-1:0] dir_rd_sbe;
  wire [WAYS-1:0] dir_rd_dbe;
  wire [WAYS*8-1:0] dir_rd_syndrome;
  wire [TREE_W-1:0] plru_rd_bits;
  wire dir_wr_en;
  wire [SET_W-1:0] dir_wr_set;
  reg [ROW_INFO_W-1:0] row_p4;
  reg dir_we_p4;
  reg plru_we_p4;
  reg [TREE_W-1:0] plru_p4;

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
  wire [WAYS-1:0] cmp_pinned_p2;

  bl2_pipe_cmp #(
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(SLICES),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SNP_TRK(SNP_TRK)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_valid_p1(stage_valid[1]),
      .cmp_class_p1(pass_p1[PF_CLASS+:3]),
      .cmp_trk_p1(pass_p1[PF_TRK+:6]),
      .cmp_line_p1(line_p1),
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
      .fsnp_act_valid(fsnp_act_valid),
      .fsnp_act_line(fsnp_act_line),
      .fsnp_pin_valid(fsnp_pin_valid),
      .fsnp_pin_way(fsnp_pin_way),
      .cmp_conflict_p2(cmp_conflict_p2),
      .cmp_pinned_p2(cmp_pinned_p2)
  );

  // P2 TAG MATCH
  // The tag compare and the way classes are done on the corrected row in P2 to keep them out of
  // the P3 decision path.
  wire [TAG_W-1:0] tag_p2 = tag_of(pass_p2[PF_LINE+:42]);
  wire [ WAYS-1:0] match_p2;
  wire [ WAYS-1:0] avail_p2;
  wire [ WAYS-1:0] invalid_p2;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [3:0] state = dir_rd_info[way*INFO_W+CORES+:4];
      wire live = (state != DS_INV) && (state != DS_DEL) && (state != DS_RSV) && !dir_rd_dbe[way];
      assign match_p2[way] = live && (dir_rd_info[way*INFO_W+CORES+4+:TAG_W] == tag_p2);
      assign avail_p2[way] = (state != DS_DEL) && (state != DS_RSV) && (state != DS_IOLOCK) &&
                             !dir_rd_dbe[way] && !cmp_pinned_p2[way];
      assign invalid_p2[way] = (state == DS_INV);
    end
  endgenerate

  // P2 CAPTURE
  // The directory read data is valid only in P2, so the corrected row is registered here.
  reg [ROW_INFO_W-1:0] row_p3;
  reg [WAYS-1:0] match;
  reg [WAYS-1:0] avail;
  reg [WAYS-1:0] invalid;
  reg [WAYS-1:0] sbe_p3;
  reg [WAYS-1:0] dbe_p3;
  reg [WAYS*8-1:0] syndrome_p3;
  reg [TREE_W-1:0] plru_p3;
  reg conflict_p3;
  reg [WAYS-1:0] pinned_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_p3 <= {WAYS{1'b0}};
      dbe_p3 <= {WAYS{1'b0}};
      syndrome_p3 <= {(WAYS * 8) {1'b0}};
      plru_p3 <= {TREE_W{1'b0}};
      conflict_p3 <= 1'b0;
      pinned_p3 <= {WAYS{1'b0}};
      match <= {WAYS{1'b0}};
      avail <= {WAYS{1'b0}};
      invalid <= {WAYS{1'b0}};
    end else if (stage_valid[2]) begin
      match <= match_p2;
      avail <= avail_p2;
      invalid <= invalid_p2;
      sbe_p3 <= dir_rd_sbe;
      dbe_p3 <= dir_rd_dbe;
      syndrome_p3 <= dir_rd_syndrome;
      plru_p3 <= plru_rd_bits;
      conflict_p3 <= cmp_conflict_p2;
      pinned_p3 <= cmp_pinned_p2;
    end
  end

  always @(posedge clk) begin
    if (stage_valid[2]) row_p3 <= dir_rd_info;
  end

  // P3 HIT
  // A line sits in at most one way, so the hit entry is an AND-OR over the match vector.
  wire [41:0] line_p3 = pass_p3[PF_LINE+:42];
  wire [SET_W-1:0] set_p3 = set_of(line_p3);
  wire [TAG_W-1:0] tag_p3 = tag_of(line_p3);
  wire [3:0] pass_way_p3 = pass_p3[PF_WAY+:4];
  wire hit = |match;
  reg [3:0] hit_way;
  reg [3:0] hit_state;
  reg [CORES-1:0] hit_vec;
  integer scan;

  always @* begin
    hit_way   = 4'd0;
    hit_state = 4'd0;
    hit_vec   = {CORES{1'b0}};
    for (scan = 0; scan < WAYS; scan = scan + 1) begin
      if (match[scan]) begin
        hit_way   = hit_way | scan[3:0];
        hit_state = hit_state | row_p3[scan*INFO_W+CORES+:4];
        hit_vec   = hit_vec | row_p3[scan*INFO_W+:CORES];
      end
    end
  end

  wire [INFO_W-1:0] way_info = row_p3[pass_way_p3*INFO_W+:INFO_W];
  wire pass_way_ok = ({28'd0, pass_way_p3} < WAYS);
  reg pass_way_dbe;
  reg pass_way_pinned;
  integer pick;

  always @* begin
    pass_way_dbe = 1'b0;
    pass_way_pinned = 1'b0;
    for (pick = 0; pick < WAYS; pick = pick + 1) begin
      if (pass_way_p3 == pick[3:0]) begin
        pass_way_dbe = dbe_p3[pick];
        pass_way_pinned = pinned_p3[pick];
      end
    end
  end

  // P3 VICTIM AND DECISION
  wire vic_found;
  wire [3:0] vic_way;
  wire [TREE_W-1:0] plru_next;
  wire [3:0] dec_code;
  wire dec_we;
  wire [3:0] dec_way;
  wire [3:0] dec_state;
  wire [CORES-1:0] dec_vec;
  wire dec_new_tag;
  wire [CORES-1:0] dec_xi_vec;
  wire dec_xi_kind;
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
  wire dec_co_release;
  wire dec_scrub;
  wire dec_vic_valid;
  wire dec_vic_from_way;
  wire dec_plru_touch;
  wire dec_illegal;
  reg [DEC_W-1:0] dec_p4;
  reg [DEC_W-1:0] dec_p5;
  reg [DEC_W-1:0] dec_p6;
  reg [DEC_W-1:0] dec_p7;
  reg [DEC_W-1:0] dec_p8;

  bl2_pipe_plru #(
      .WAYS(WAYS)
  ) u_plru (
      .plru_bits(plru_p3),
      .avail(avail),
      .invalid(invalid),
      .touch(dec_plru_touch),
      .touch_way(dec_way),
      .vic_found(vic_found),
      .vic_way(vic_way),
      .plru_next(plru_next)
  );

  // A first pass that hits needs the response port at offsets 6 and 7. Older passes that
  // decided at P3 and a younger pass that booked at P0 may already hold them.
  wire busy6 = (stage_valid[5] && dec_p5[DF_USED+2]) || (stage_valid[4] && dec_p4[DF_USED+1]);
  wire busy7 = (stage_valid[4] && dec_p4[DF_USED+2]) || (stage_valid[2] && pass_p2[PF_CLAIM]);

  bl2_pipe_decide #(
      .CORES (CORES),
      .FABRIC(FABRIC)
  ) u_decide (
      .pass_class(pass_p3[PF_CLASS+:3]),
      .pass_type(pass_p3[PF_TYPE+:4]),
      .pass_cmd(pass_p3[PF_CMD+:4]),
      .pass_core(pass_p3[PF_CORE+:4]),
      .pass_way(pass_way_p3),
      .pass_xi_vec(pass_p3[PF_XI_VEC+:CORES]),
      .pass_xi_kind(pass_p3[PF_XI_KIND]),
      .pass_status(pass_p3[PF_STATUS+:3]),
      .pass_poison(pass_p3[PF_POISON]),
      .pass_rd_booked(pass_p3[PF_BANK_MASK]),
      .conflict(conflict_p3),
      .hit(hit),
      .hit_way(hit_way),
      .hit_state(hit_state),
      .hit_vec(hit_vec),
      .way_state(pass_way_ok ? way_info[CORES+:4] : DS_DEL),
      .way_vec(way_info[0+:CORES]),
      .way_bad(!pass_way_ok || pass_way_dbe),
      .way_pinned(pass_way_pinned),
      .vic_found(vic_found),
      .vic_way(vic_way),
      .port_busy({busy7, busy6}),
      .dec_code(dec_code),
      .dec_we(dec_we),
      .dec_way(dec_way),
      .dec_state(dec_state),
      .dec_vec(dec_vec),
      .dec_new_tag(dec_new_tag),
      .dec_xi_vec(dec_xi_vec),
      .dec_xi_kind(dec_xi_kind),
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
      .dec_co_release(dec_co_release),
      .dec_scrub(dec_scrub),
      .dec_vic_valid(dec_vic_valid),
      .dec_vic_from_way(dec_vic_from_way),
      .dec_plru_touch(dec_plru_touch),
      .dec_illegal(dec_illegal)
  );

  // P3 DIRECTORY ROW
  // Uncorrectable ways are written back as DEL, and any corrected way is written back
  // with the row, since the macro has no write mask.
  reg [ROW_INFO_W-1:0] row_next;
  reg row_write;
  integer entry;

  always @* begin
    row_next = row_p3;
    for (entry = 0; entry < WAYS; entry = entry + 1) begin
      if (dbe_p3[entry]) row_next[entry*INFO_W+:INFO_W] = {{TAG_W{1'b0}}, DS_DEL, {CORES{1'b0}}};
    end
    if (dec_we) begin
      row_next[dec_way*INFO_W+CORES+:4] = dec_state;
      row_next[dec_way*INFO_W+:CORES]   = dec_vec;
      if (dec_new_tag) row_next[dec_way*INFO_W+CORES+4+:TAG_W] = tag_p3;
    end
    row_write = dec_we || (|sbe_p3) || (|dbe_p3);
  end

  // P3 RESULT FIELDS
  wire [INFO_W-1:0] vic_info = dec_vic_from_way ? way_info : row_p3[vic_way*INFO_W+:INFO_W];
  wire [41:0] vic_line = line_of(vic_info[CORES+4+:TAG_W], set_p3);
  wire [47:0] pa_p3 = {line_p3, 6'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] home_bits = pa_p3 >> ras_home_shift;  // low two bits pick the home map entry
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] home_die = ras_home_map[home_bits[1:0]*2+:2];
  wire home_local = (FABRIC == 0) || (home_die == die_id);

  reg [2:0] dec_used;

  always @* begin
    if (dec_rsp_beats == 2'd2) dec_used = 3'b011;
    else if ((dec_rsp_beats == 2'd1) && dec_rsp_late) dec_used = 3'b100;
    else if (dec_rsp_beats == 2'd1) dec_used = 3'b001;
    else dec_used = 3'b000;
  end

  reg [DEC_W-1:0] dec_next;

  always @* begin
    dec_next = {DEC_W{1'b0}};
    dec_next[DF_WAY+:4] = dec_way;
    dec_next[DF_RD_LINE] = dec_rd_line;
    dec_next[DF_RD_HALF] = dec_rd_half;
    dec_next[DF_WR_TB] = dec_wr_tb;
    dec_next[DF_WR_MERGE] = dec_wr_merge;
    dec_next[DF_DAT] = dec_dat_out;
    dec_next[DF_CO] = dec_co_out;
    dec_next[DF_BEATS+:2] = dec_rsp_beats;
    dec_next[DF_RSP_TB] = dec_rsp_tb;
    dec_next[DF_LATE] = dec_rsp_late;
    dec_next[DF_STATUS+:3] = dec_rsp_status;
    dec_next[DF_USED+:3] = dec_used;
    dec_next[DF_VIC_LINE+:42] = vic_line;
    dec_next[DF_SCRUB] = dec_scrub;
    dec_next[DF_IO_MERGE] = dec_io_merge;
  end

  // P3 PASS EVENT
  reg [7:0] evt_code_next;
  reg [15:0] evt_syndrome_next;
  reg evt_next;
  integer bad;

  always @* begin
    evt_next = 1'b0;
    evt_code_next = EV_DIR_CE;
    evt_syndrome_next = 16'd0;
    for (bad = WAYS - 1; bad >= 0; bad = bad - 1) begin
      if (sbe_p3[bad]) begin
        evt_next = 1'b1;
        evt_syndrome_next = {bad[3:0], 4'd0, syndrome_p3[bad*8+:8]};
      end
    end
    if (dec_illegal) begin
      evt_next = 1'b1;
      evt_code_next = EV_STORE_OWNER;
      evt_syndrome_next = 16'd0;
    end
    for (bad = WAYS - 1; bad >= 0; bad = bad - 1) begin
      if (dbe_p3[bad]) begin
        evt_next = 1'b1;
        evt_code_next = EV_DIR_UE;
        evt_syndrome_next = {bad[3:0], 4'd0, syndrome_p3[bad*8+:8]};
      end
    end
  end

  // P4 REGISTERS
  reg co_release_p4;
  reg evt_p4;
  reg [7:0] evt_code_p4;
  reg [15:0] evt_syndrome_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_res_code <= RC_DONE;
      pipe_res_way <= 4'd0;
      pipe_res_state <= DS_INV;
      pipe_res_vec <= {CORES{1'b0}};
      pipe_res_xi_vec <= {CORES{1'b0}};
      pipe_res_xi_kind <= 1'b0;
      pipe_res_vic_valid <= 1'b0;
      pipe_res_vic_line <= 42'd0;
      pipe_res_vic_way <= 4'd0;
      pipe_res_vic_state <= DS_INV;
      pipe_res_vic_vec <= {CORES{1'b0}};
      pipe_res_home_local <= 1'b0;
      dir_we_p4 <= 1'b0;
      plru_we_p4 <= 1'b0;
      plru_p4 <= {TREE_W{1'b0}};
      co_release_p4 <= 1'b0;
      evt_p4 <= 1'b0;
      evt_code_p4 <= 8'd0;
      evt_syndrome_p4 <= 16'd0;
      dec_p4 <= {DEC_W{1'b0}};
    end else if (stage_valid[3]) begin
      pipe_res_code <= dec_code;
      pipe_res_way <= dec_way;
      pipe_res_state <= dec_state;
      pipe_res_vec <= dec_vec;
      pipe_res_xi_vec <= dec_xi_vec;
      pipe_res_xi_kind <= dec_xi_kind;
      pipe_res_vic_valid <= dec_vic_valid && (vic_info[CORES+:4] != DS_INV);
      pipe_res_vic_line <= vic_line;
      pipe_res_vic_way <= dec_vic_from_way ? pass_way_p3 : vic_way;
      pipe_res_vic_state <= vic_info[CORES+:4];
      pipe_res_vic_vec <= vic_info[0+:CORES];
      pipe_res_home_local <= home_local;
      dir_we_p4 <= row_write;
      plru_we_p4 <= dec_plru_touch;
      plru_p4 <= plru_next;
      co_release_p4 <= dec_co_release;
      evt_p4 <= evt_next;
      evt_code_p4 <= evt_code_next;
      evt_syndrome_p4 <= evt_syndrome_next;
      dec_p4 <= dec_next;
    end else begin
      dir_we_p4 <= 1'b0;
      plru_we_p4 <= 1'b0;
      evt_p4 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stage_valid[3]) row_p4 <= row_next;
  end

  // P4 DIRECTORY WRITE AND RESULT
  wire [41:0] line_p4 = pass_p4[PF_LINE+:42];

  assign dir_wr_en = stage_valid[4] && dir_we_p4;
  assign dir_wr_set = set_of(line_p4);
  assign pipe_res_valid = stage_valid[4];
  assign pipe_res_class = pass_p4[PF_CLASS+:3];
  assign pipe_res_trk = pass_p4[PF_TRK+:6];
  assign refund_valid = stage_valid[4] && pass_p4[PF_SPENT] && (dec_p4[DF_BEATS+:2] == 2'd0);
  assign refund_core = pass_p4[PF_CORE+:4];
  assign pipe_co_release = stage_valid[4] && co_release_p4;

  // P5 TO P8 DATA SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_p5 <= {DEC_W{1'b0}};
      dec_p6 <= {DEC_W{1'b0}};
      dec_p7 <= {DEC_W{1'b0}};
      dec_p8 <= {DEC_W{1'b0}};
    end else begin
      dec_p5 <= dec_p4;
      dec_p6 <= dec_p5;
      dec_p7 <= dec_p6;
      dec_p8 <= dec_p7;
    end
  end

  wire [41:0] line_p5 = pass_p5[PF_LINE+:42];
  wire [41:0] line_p6 = pass_p6[PF_LINE+:42];
  wire [41:0] line_p7 = pass_p7[PF_LINE+:42];
  wire [41:0] line_p8 = pass_p8[PF_LINE+:42];
  // Bank commands are given one stage ahead of the macro access.
  wire rd0_en = stage_valid[4] && (dec_p4[DF_RD_LINE] || dec_p4[DF_RD_HALF]);
  wire rd1_en = stage_valid[5] && dec_p5[DF_RD_LINE];
  wire rd0_done = stage_valid[6] && (dec_p6[DF_RD_LINE] || dec_p6[DF_RD_HALF]);
  wire rd1_done = stage_valid[7] && dec_p7[DF_RD_LINE];
  wire wr0_en = stage_valid[6] && (dec_p6[DF_WR_TB] || dec_p6[DF_WR_MERGE] || dec_p6[DF_SCRUB]);
  wire wr1_en = stage_valid[7] && (dec_p7[DF_WR_TB] || dec_p7[DF_SCRUB]);
  wire from_read_p7 = dec_p7[DF_WR_MERGE] || dec_p7[DF_SCRUB] || dec_p7[DF_IO_MERGE];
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
  reg [255:0] merge_p7;
  reg merge_poison_p7;
  reg [255:0] fill0_p7;
  reg fill0_poison_p7;
  reg [255:0] fill1_p8;
  reg fill1_poison_p8;
  reg beat0_poison_p7;

  // An I/O write merges its buffer beats over the array beats read in the same pass, with the
  // strobes that come with the buffer data.
  wire io_merge_p6 = dec_p6[DF_IO_MERGE];
  wire [31:0] mrg_mask_p6 = io_merge_p6 ? tb_rd_strb :
                            ((pass_p6[PF_CLASS+:3] == PC_STORE) ? st_mask_p6 : 32'd0);
  wire [255:0] mrg_data_p6 = io_merge_p6 ? tb_rd_data : st_data_p6;
  reg [255:0] io_merge1;
  integer lane;

  always @* begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      io_merge1[lane*8+:8] = tb_rd_strb[lane] ? tb_rd_data[lane*8+:8] : dat_rd1_data[lane*8+:8];
    end
  end

  bl2_data #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .rd0_en(rd0_en),
      .rd0_set(set_of(line_p4)),
      .rd0_way(dec_p4[DF_WAY+:4]),
      .rd0_beat(dec_p4[DF_RD_HALF] && pass_p4[PF_HALF]),
      .rd1_en(rd1_en),
      .rd1_set(set_of(line_p5)),
      .rd1_way(dec_p5[DF_WAY+:4]),
      .rd1_beat(1'b1),
      .wr0_en(wr0_en),
      .wr0_set(set_of(line_p6)),
      .wr0_way(dec_p6[DF_WAY+:4]),
      .wr0_beat(dec_p6[DF_WR_MERGE] && pass_p6[PF_HALF]),
      .wr0_data(from_read_p7 ? merge_p7 : fill0_p7),
      .wr0_poison(from_read_p7 ? merge_poison_p7 : (fill0_poison_p7 || pass_p7[PF_POISON])),
      .wr1_en(wr1_en),
      .wr1_set(set_of(line_p7)),
      .wr1_way(dec_p7[DF_WAY+:4]),
      .wr1_beat(1'b1),
      .wr1_data(fill1_p8),
      .wr1_poison(fill1_poison_p8 || pass_p8[PF_POISON]),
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

  // TRACKER BUFFER READS
  wire tb0 = stage_valid[5] && (dec_p5[DF_WR_TB] || dec_p5[DF_RSP_TB]);
  wire tb1 = stage_valid[6] && (dec_p6[DF_WR_TB] || (dec_p6[DF_RSP_TB] && (dec_p6[DF_BEATS+:2] == 2'd2)));

  always @* begin
    pipe_tb_rd_en = tb0 || tb1;
    pipe_tb_rd_class = tb0 ? pass_p5[PF_CLASS+:3] : pass_p6[PF_CLASS+:3];
    pipe_tb_rd_trk = tb0 ? pass_p5[PF_TRK+:6] : pass_p6[PF_TRK+:6];
    pipe_tb_rd_beat = !tb0;
  end

  // P6 AND P7 CAPTURE
  wire beat0_poison = dec_p6[DF_RSP_TB] ? (tb_rd_poison || (dec_p6[DF_STATUS+:3] == ST_POISON)) :
                                          (dat_rd0_ue || dat_rd0_poison);
  wire beat1_poison = dec_p7[DF_RSP_TB] ? tb_rd_poison : (dat_rd1_ue || dat_rd1_poison);

  always @(posedge clk) begin
    if (stage_valid[6]) begin
      merge_p7 <= dat_mrg_data;
      merge_poison_p7 <= dat_mrg_poison;
      fill0_p7 <= tb_rd_data;
      fill0_poison_p7 <= tb_rd_poison;
      beat0_poison_p7 <= beat0_poison;
    end
    if (stage_valid[7]) begin
      if (dec_p7[DF_SCRUB]) begin
        fill1_p8 <= dat_rd1_data;
        fill1_poison_p8 <= dat_rd1_ue || dat_rd1_poison;
      end else if (dec_p7[DF_IO_MERGE]) begin
        fill1_p8 <= io_merge1;
        fill1_poison_p8 <= dat_rd1_ue || dat_rd1_poison || tb_rd_poison;
      end else begin
        fill1_p8 <= tb_rd_data;
        fill1_poison_p8 <= tb_rd_poison;
      end
    end
  end

  // CORE RESPONSE
  // At most one of P6 (first beat or one-beat answer), P7 (second beat) and P8 (store-class
  // answer) drives the port, because P0 and P3 booked each slot once.
  wire rsp6 = stage_valid[6] &&
              ((dec_p6[DF_BEATS+:2] == 2'd2) || ((dec_p6[DF_BEATS+:2] == 2'd1) && !dec_p6[DF_LATE]));
  wire rsp7 = stage_valid[7] && (dec_p7[DF_BEATS+:2] == 2'd2);
  wire rsp8 = stage_valid[8] && (dec_p8[DF_BEATS+:2] == 2'd1) && dec_p8[DF_LATE];

  always @* begin
    pipe_rsp_valid = rsp6 || rsp7 || rsp8;
    pipe_rsp_core = pass_p8[PF_CORE+:4];
    pipe_rsp_tag = pass_p8[PF_TAG+:6];
    pipe_rsp_status = dec_p8[DF_STATUS+:3];
    pipe_rsp_beat = 1'b0;
    pipe_rsp_last = 1'b1;
    pipe_rsp_data = 256'd0;
    pipe_rsp_line = line_p8;
    if (rsp6) begin
      pipe_rsp_core = pass_p6[PF_CORE+:4];
      pipe_rsp_tag = pass_p6[PF_TAG+:6];
      pipe_rsp_line = line_p6;
      pipe_rsp_status = dec_p6[DF_STATUS+:3];
      if (dec_p6[DF_BEATS+:2] == 2'd2) begin
        pipe_rsp_last = 1'b0;
        pipe_rsp_data = dec_p6[DF_RSP_TB] ? tb_rd_data : dat_rd0_data;
        if (beat0_poison) pipe_rsp_status = ST_POISON;
      end
    end else if (rsp7) begin
      pipe_rsp_core = pass_p7[PF_CORE+:4];
      pipe_rsp_tag = pass_p7[PF_TAG+:6];
      pipe_rsp_line = line_p7;
      pipe_rsp_status = dec_p7[DF_STATUS+:3];
      pipe_rsp_beat = 1'b1;
      pipe_rsp_data = dec_p7[DF_RSP_TB] ? tb_rd_data : dat_rd1_data;
      if (beat0_poison_p7 || beat1_poison) pipe_rsp_status = ST_POISON;
    end
  end

  // TRACKER DATA AND CAST-OUT DATA
  wire dat6 = stage_valid[6] && dec_p6[DF_DAT];
  wire dat7 = stage_valid[7] && dec_p7[DF_DAT];
  wire co6 = stage_valid[6] && dec_p6[DF_CO];
  wire co7 = stage_valid[7] && dec_p7[DF_CO];

  always @* begin
    pipe_dat_valid = dat6 || dat7;
    pipe_dat_class = dat6 ? pass_p6[PF_CLASS+:3] : pass_p7[PF_CLASS+:3];
    pipe_dat_trk = dat6 ? pass_p6[PF_TRK+:6] : pass_p7[PF_TRK+:6];
    pipe_dat_beat = !dat6;
    pipe_dat_data = dat6 ? dat_rd0_data : dat_rd1_data;
    pipe_dat_poison = dat6 ? (dat_rd0_ue || dat_rd0_poison) : (dat_rd1_ue || dat_rd1_poison);
    pipe_co_valid = co6 || co7;
    pipe_co_beat = !co6;
    pipe_co_line = co6 ? dec_p6[DF_VIC_LINE+:42] : dec_p7[DF_VIC_LINE+:42];
    pipe_co_data = co6 ? dat_rd0_data : dat_rd1_data;
    pipe_co_poison = co6 ? (dat_rd0_ue || dat_rd0_poison) : (dat_rd1_ue || dat_rd1_poison);
  end

  // EVENTS
  // Source 0 is the pass at P4, sources 1 and 2 the two data read lanes. A poisoned beat
  // was logged when it was poisoned, so only new errors are reported here.
  function [15:0] data_syndrome;
    input [31:0] syndrome;
    reg [3:0] failing;
    reg [7:0] first;
    integer word;
    begin
      failing = 4'd0;
      first   = 8'd0;
      for (word = 3; word >= 0; word = word - 1) begin
        if (syndrome[word*8+:8] != 8'd0) begin
          failing[word] = 1'b1;
          first = syndrome[word*8+:8];
        end
      end
      data_syndrome = {4'd0, failing, first};
    end
  endfunction

  always @* begin
    pipe_evt_valid = {
      (rd1_done && (dat_rd1_sbe || dat_rd1_ue)),
      (rd0_done && (dat_rd0_sbe || dat_rd0_ue)),
      (stage_valid[4] && evt_p4)
    };
    pipe_evt_code = {
      (dat_rd1_ue ? EV_DATA_UE : EV_DATA_CE), (dat_rd0_ue ? EV_DATA_UE : EV_DATA_CE), evt_code_p4
    };
    pipe_evt_addr = {
      {((dec_p7[DF_CO] || dec_p7[DF_SCRUB]) ? dec_p7[DF_VIC_LINE+:42] : line_p7), 1'b1, 5'd0},
      {
        ((dec_p6[DF_CO] || dec_p6[DF_SCRUB]) ? dec_p6[DF_VIC_LINE+:42] : line_p6),
        dec_p6[DF_RD_HALF] && pass_p6[PF_HALF],
        5'd0
      },
      {line_p4, 6'd0}
    };
    pipe_evt_syndrome = {
      data_syndrome(dat_rd1_syndrome), data_syndrome(dat_rd0_syndrome), evt_syndrome_p4
    };
  end

endmodule
