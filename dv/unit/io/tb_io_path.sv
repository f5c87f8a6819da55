// Test of the DMA path from the AXI slave through the I/O trackers, the home agents and the
// memory master, with a scripted pipe that hits, misses, merges, allocates, sends XIs and casts
// lines out
`timescale 1ns / 1ps
module tb_io_path;

  localparam int SLICES = 4;
  localparam int CORES = 4;
  localparam int LINE_W = 42;
  localparam int POOL = 64;
  localparam int IDS = 4;
  localparam int WATCHDOG = 400000;
  localparam int MEET_BACKOFF = 16;  // cycles a lookup waits after meeting another tracker

`include "bl2_pass.vh"
`include "bl2_regs.vh"
`include "bl2_fabric.vh"
`include "bl2_dir_state.vh"

  reg clk = 1'b0;
  reg rst_n;
  reg init_done;

  always #1 clk = !clk;

  // AXI SLAVE
  reg s_axi_awvalid;
  wire s_axi_awready;
  reg [7:0] s_axi_awid;
  reg [47:0] s_axi_awaddr;
  reg [7:0] s_axi_awlen;
  reg s_axi_wvalid;
  wire s_axi_wready;
  reg [255:0] s_axi_wdata;
  reg [31:0] s_axi_wstrb;
  reg s_axi_wlast;
  wire s_axi_bvalid;
  reg s_axi_bready;
  wire [7:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  reg s_axi_arvalid;
  wire s_axi_arready;
  reg [7:0] s_axi_arid;
  reg [47:0] s_axi_araddr;
  reg [7:0] s_axi_arlen;
  wire s_axi_rvalid;
  reg s_axi_rready;
  wire [7:0] s_axi_rid;
  wire [255:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire [0:0] s_axi_ruser;

  // FRONT TO TRACKERS
  wire [SLICES-1:0] iof_req_valid;
  wire [SLICES-1:0] iot_req_ready;
  wire iof_req_write;
  wire [4:0] iof_req_tag;
  wire [LINE_W-1:0] iof_req_line;
  wire [511:0] iof_req_data;
  wire [63:0] iof_req_strb;
  wire [SLICES-1:0] iot_ret_valid;
  wire [SLICES-1:0] iof_ret_ready;
  wire [SLICES-1:0] iot_ret_write;
  wire [SLICES*5-1:0] iot_ret_tag;
  wire [SLICES-1:0] iot_ret_beat;
  wire [SLICES*256-1:0] iot_ret_data;
  wire [SLICES-1:0] iot_ret_poison;

  // PIPE AND XI MODELS, PER SLICE
  reg [SLICES-1:0] pipe_io_ready;
  wire [SLICES-1:0] io_pass_valid;
  wire [SLICES*3-1:0] io_pass_trk;
  wire [SLICES*4-1:0] io_pass_type;
  wire [SLICES*LINE_W-1:0] io_pass_line;
  wire [SLICES*CORES-1:0] io_pass_xi_vec;
  wire [SLICES*4-1:0] io_pass_way;
  wire [SLICES-1:0] io_pass_merge;
  wire [SLICES-1:0] io_pass_owned;
  reg [SLICES-1:0] fab_on = '0;
  wire [SLICES-1:0] io_fab_valid;
  wire [SLICES*3-1:0] io_fab_trk;
  wire [SLICES*3-1:0] io_fab_cmd;
  wire [SLICES-1:0] io_fab_local_im;
  reg [SLICES-1:0] fab_go_valid = '0;
  reg [SLICES*3-1:0] fab_go_trk = '0;
  reg [SLICES-1:0] pipe_res_valid;
  reg [SLICES*6-1:0] pipe_res_trk;
  reg [SLICES*4-1:0] pipe_res_code;
  reg [SLICES*4-1:0] pipe_res_state;
  reg [SLICES*4-1:0] pipe_res_way;
  reg [SLICES*CORES-1:0] pipe_res_xi_vec;
  reg [SLICES-1:0] pipe_res_vic_valid;
  reg [SLICES*LINE_W-1:0] pipe_res_vic_line;
  reg [SLICES*CORES-1:0] pipe_res_vic_vec;
  reg [SLICES-1:0] pipe_dat_valid;
  reg [SLICES-1:0] pipe_dat_poison;
  reg [SLICES*6-1:0] pipe_dat_trk;
  reg [SLICES-1:0] pipe_dat_beat;
  reg [SLICES*256-1:0] pipe_dat_data;
  reg [SLICES-1:0] pipe_tb_rd_en;
  reg [SLICES*6-1:0] pipe_tb_rd_trk;
  reg [SLICES-1:0] pipe_tb_rd_beat;
  wire [SLICES*256-1:0] io_tb_rd_data;
  wire [SLICES-1:0] io_tb_rd_poison;
  wire [SLICES*32-1:0] io_tb_rd_strb;
  wire [SLICES-1:0] io_xi_valid;
  reg [SLICES-1:0] xi_job_ready_io;
  wire [SLICES*3-1:0] io_xi_trk;
  wire [SLICES*CORES-1:0] io_xi_vec;
  wire [SLICES*LINE_W-1:0] io_xi_line;
  reg [SLICES-1:0] xi_done_valid;
  reg [SLICES*6-1:0] xi_done_trk;
  wire [SLICES*8-1:0] io_act_valid;
  wire [SLICES*8*LINE_W-1:0] io_act_line;
  wire [SLICES*8-1:0] io_vic_valid;
  wire [SLICES*8*LINE_W-1:0] io_vic_line;
  wire [SLICES*8-1:0] io_pin_valid;
  wire [SLICES*8*4-1:0] io_pin_way;
  wire [SLICES*8-1:0] io_claim_valid;
  wire iof_req_win;
  wire [SLICES-1:0] home_co_free;
  reg [SLICES-1:0] pipe_co_alloc;
  reg [SLICES-1:0] pipe_co_release;
  reg [SLICES-1:0] pipe_co_valid;
  reg [SLICES-1:0] pipe_co_beat;
  reg [SLICES*LINE_W-1:0] pipe_co_line;
  reg [SLICES*256-1:0] pipe_co_data;
  reg [SLICES-1:0] pipe_co_poison;
  wire [SLICES*16-1:0] home_co_act_valid;
  wire [SLICES*16*LINE_W-1:0] home_co_act_line;

  // DIE BUS
  wire [SLICES-1:0] home_mrd_valid;
  wire [SLICES-1:0] home_mrd_ready;
  wire [SLICES*6-1:0] home_mrd_id;
  wire [SLICES*LINE_W-1:0] home_mrd_line;
  wire [SLICES*64-1:0] home_mrd_blocked;
  wire [SLICES-1:0] home_mwr_valid;
  wire [SLICES-1:0] home_mwr_ready;
  wire [SLICES*6-1:0] home_mwr_id;
  wire [SLICES*LINE_W-1:0] home_mwr_line;
  wire [SLICES-1:0] home_mwr_beat;
  wire [SLICES*256-1:0] home_mwr_data;
  wire [SLICES-1:0] home_mwr_poison;
  wire [SLICES-1:0] home_mwr_done_valid;
  wire [SLICES*6-1:0] home_mwr_done_id;
  wire [SLICES-1:0] home_mret_valid;
  wire [SLICES*6-1:0] home_mret_id;
  wire [SLICES-1:0] home_mret_beat;
  wire [SLICES*256-1:0] home_mret_data;
  wire [SLICES-1:0] home_mret_poison;

  // AXI MASTER TO MEMORY
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [7:0] m_axi_awid;
  wire [47:0] m_axi_awaddr;
  wire m_axi_wvalid;
  reg m_axi_wready;
  wire [255:0] m_axi_wdata;
  wire m_axi_wlast;
  wire [0:0] m_axi_wuser;
  reg m_axi_bvalid;
  wire m_axi_bready;
  reg [7:0] m_axi_bid;
  wire m_axi_arvalid;
  reg m_axi_arready;
  wire [7:0] m_axi_arid;
  wire [47:0] m_axi_araddr;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg [7:0] m_axi_rid;
  reg [255:0] m_axi_rdata;
  reg m_axi_rlast;
  reg [0:0] m_axi_ruser;

  reg [41:0] rsv_base = 42'h0_8000;
  reg [42:0] rsv_size = 43'd0;
  wire io_evt_valid;
  wire [7:0] io_evt_code;
  wire [47:0] io_evt_addr;
  wire [15:0] io_evt_syndrome;

  // The scripted pipe serves no window passes, so the front is built without window jobs and
  // the bench checks that window bursts are refused.
  bl2_io_front #(
      .SLICES(SLICES),
      .WINDOW_JOBS(0)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .ras_addr_lo(42'd0),
      .ras_addr_hi(43'h400_0000_0000),
      .ras_rsv_base(rsv_base),
      .ras_rsv_size(rsv_size),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(3'd5),
      .s_axi_awburst(2'b01),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(3'd5),
      .s_axi_arburst(2'b01),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .iof_req_valid(iof_req_valid),
      .iot_req_ready(iot_req_ready),
      .iof_req_write(iof_req_write),
      .iof_req_tag(iof_req_tag),
      .iof_req_line(iof_req_line),
      .iof_req_win(iof_req_win),
      .iof_req_data(iof_req_data),
      .iof_req_strb(iof_req_strb),
      .iot_ret_valid(iot_ret_valid),
      .iof_ret_ready(iof_ret_ready),
      .iot_ret_write(iot_ret_write),
      .iot_ret_tag(iot_ret_tag),
      .iot_ret_beat(iot_ret_beat),
      .iot_ret_data(iot_ret_data),
      .iot_ret_poison(iot_ret_poison),
      .io_evt_valid(io_evt_valid),
      .io_evt_code(io_evt_code),
      .io_evt_addr(io_evt_addr),
      .io_evt_syndrome(io_evt_syndrome)
  );

  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_slice
      wire io_rd_valid;
      wire home_io_rd_ready;
      wire [2:0] io_rd_trk;
      wire [LINE_W-1:0] io_rd_line;
      wire home_rdat_valid;
      wire [2:0] home_rdat_class;
      wire [5:0] home_rdat_trk;
      wire home_rdat_beat;
      wire [255:0] home_rdat_data;
      wire home_rdat_poison;
      wire home_wr_valid;
      wire home_wr_ready;
      wire [2:0] home_wr_trk;
      wire [LINE_W-1:0] home_wr_line;
      wire home_wr_beat;
      wire [255:0] home_wr_data;
      wire home_wr_poison;
      wire home_wr_done_valid;
      wire [2:0] home_wr_done_trk;
      wire io_wb_valid;  // the scripted pipe never makes an owned write give up

      bl2_io_trk #(
          .SLICE_ID(gs),
          .CORES(CORES),
          .IO_TRK(8),
          .AXIS_PORTS(1)
      ) u_trk (
          .clk(clk),
          .rst_n(rst_n),
          .iof_req_valid(iof_req_valid[gs]),
          .iot_req_ready(iot_req_ready[gs]),
          .iof_req_write(iof_req_write),
          .iof_req_tag(iof_req_tag),
          .iof_req_line(iof_req_line),
          .iof_req_data(iof_req_data),
      .iof_req_strb(iof_req_strb),
          .iot_ret_valid(iot_ret_valid[gs]),
          .iof_ret_ready(iof_ret_ready[gs]),
          .iot_ret_write(iot_ret_write[gs]),
          .iot_ret_tag(iot_ret_tag[gs*5+:5]),
          .iot_ret_beat(iot_ret_beat[gs]),
          .iot_ret_data(iot_ret_data[gs*256+:256]),
          .iot_ret_poison(iot_ret_poison[gs]),
          .io_pass_valid(io_pass_valid[gs]),
          .pipe_io_ready(pipe_io_ready[gs]),
          .io_pass_trk(io_pass_trk[gs*3+:3]),
          .io_pass_type(io_pass_type[gs*4+:4]),
          .io_pass_line(io_pass_line[gs*LINE_W+:LINE_W]),
          .io_pass_xi_vec(io_pass_xi_vec[gs*CORES+:CORES]),
          .io_pass_way(io_pass_way[gs*4+:4]),
          .io_pass_merge(io_pass_merge[gs]),
          .pipe_res_valid(pipe_res_valid[gs]),
          .pipe_res_class(PC_IO),
          .pipe_res_trk(pipe_res_trk[gs*6+:6]),
          .pipe_res_code(pipe_res_code[gs*4+:4]),
          .pipe_res_state(pipe_res_state[gs*4+:4]),
          .pipe_res_way(pipe_res_way[gs*4+:4]),
          .pipe_res_xi_vec(pipe_res_xi_vec[gs*CORES+:CORES]),
          .pipe_res_xi_kind(1'b0),
          .pipe_res_vic_valid(pipe_res_vic_valid[gs]),
          .pipe_res_vic_line(pipe_res_vic_line[gs*LINE_W+:LINE_W]),
          .pipe_res_vic_vec(pipe_res_vic_vec[gs*CORES+:CORES]),
          .pipe_dat_valid(pipe_dat_valid[gs]),
          .pipe_dat_class(PC_IO),
          .pipe_dat_trk(pipe_dat_trk[gs*6+:6]),
          .pipe_dat_beat(pipe_dat_beat[gs]),
          .pipe_dat_data(pipe_dat_data[gs*256+:256]),
          .pipe_dat_poison(pipe_dat_poison[gs]),
          .pipe_tb_rd_en(pipe_tb_rd_en[gs]),
          .pipe_tb_rd_class(PC_IO),
          .pipe_tb_rd_trk(pipe_tb_rd_trk[gs*6+:6]),
          .pipe_tb_rd_beat(pipe_tb_rd_beat[gs]),
          .io_tb_rd_data(io_tb_rd_data[gs*256+:256]),
          .io_tb_rd_poison(io_tb_rd_poison[gs]),
          .io_tb_rd_strb(io_tb_rd_strb[gs*32+:32]),
          .io_rd_valid(io_rd_valid),
          .home_io_rd_ready(home_io_rd_ready),
          .io_rd_trk(io_rd_trk),
          .io_rd_line(io_rd_line),
          .home_mrd_blocked(home_mrd_blocked[gs*64+48+:8]),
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
          .io_xi_valid(io_xi_valid[gs]),
          .xi_job_ready_io(xi_job_ready_io[gs]),
          .io_xi_trk(io_xi_trk[gs*3+:3]),
          .io_xi_vec(io_xi_vec[gs*CORES+:CORES]),
          .io_xi_kind(),
          .io_xi_line(io_xi_line[gs*LINE_W+:LINE_W]),
          .xi_done_valid(xi_done_valid[gs]),
          .xi_done_class(PC_IO),
          .xi_done_trk(xi_done_trk[gs*6+:6]),
          .io_act_valid(io_act_valid[gs*8+:8]),
          .io_act_line(io_act_line[gs*8*LINE_W+:8*LINE_W]),
          .io_vic_valid(io_vic_valid[gs*8+:8]),
          .io_vic_line(io_vic_line[gs*8*LINE_W+:8*LINE_W]),
          .io_pin_valid(io_pin_valid[gs*8+:8]),
          .io_pin_way(io_pin_way[gs*8*4+:8*4]),
          .iof_req_win(iof_req_win),
          .io_pass_win(),
          .io_pass_owned(io_pass_owned[gs]),
          .io_claim_valid(io_claim_valid[gs*8+:8]),
          .freq_fab_on(fab_on[gs]),
          .freq_io_busy(8'h00),
          .freq_io_released(8'h00),
          .io_fab_valid(io_fab_valid[gs]),
          .io_fab_trk(io_fab_trk[gs*3+:3]),
          .io_fab_cmd(io_fab_cmd[gs*3+:3]),
          .io_fab_line(),
          .io_fab_first(),
          .io_fab_done(),
          .io_fab_local_im(io_fab_local_im[gs]),
          .freq_io_go_valid(fab_go_valid[gs]),
          .freq_io_go_trk(fab_go_trk[gs*3+:3]),
          .freq_io_go_data(1'b0),
          .freq_io_rej_valid(1'b0),
          .freq_io_rej_trk(3'd0),
          .freq_io_rej_kind(2'd0),
          .ras_reject_limit(8'd64),
          .io_wb_valid(io_wb_valid),
          .io_wb_ready(io_wb_valid),
          .io_wb_line(),
          .die_id(2'd0),
          .ras_home_shift(6'd14),
          .ras_home_map(8'b11_10_01_00)
      );

      bl2_home_slice #(
          .SLICE_ID(gs),
          .CO_TRK(16),
          .IO_TRK(8),
          .FABRIC(0)
      ) u_home (
          .clk(clk),
          .rst_n(rst_n),
          .die_id(2'd0),
          .ras_home_shift(6'd30),
          .ras_home_map(8'h00),
          .home_rd_valid(1'b0),
          .home_rd_ready(),
          .home_rd_class(PC_REPASS),
          .home_rd_trk(6'd0),
          .home_rd_line({LINE_W{1'b0}}),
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
          .home_co_free(home_co_free[gs]),
          .home_co_spare(),
          .pipe_co_take(1'b0),
          .pipe_co_alloc(pipe_co_alloc[gs]),
          .pipe_co_release(pipe_co_release[gs]),
          .pipe_co_valid(pipe_co_valid[gs]),
          .pipe_co_beat(pipe_co_beat[gs]),
          .pipe_co_line(pipe_co_line[gs*LINE_W+:LINE_W]),
          .pipe_co_data(pipe_co_data[gs*256+:256]),
          .pipe_co_poison(pipe_co_poison[gs]),
          .fsnp_cow_valid(1'b0),
          .fsnp_cow_beat(1'b0),
          .fsnp_cow_line('0),
          .fsnp_cow_data('0),
          .fsnp_cow_poison(1'b0),
          .fsnp_cow_remote(1'b0),
          .home_cow_ready(),
          .fsnp_co_busy_valid(4'b0000),
          .fsnp_co_busy_line({4 * LINE_W{1'b0}}),
          .home_co_act_valid(home_co_act_valid[gs*16+:16]),
          .home_co_act_line(home_co_act_line[gs*16*LINE_W+:16*LINE_W]),
          .home_co_pin_valid(),
          .home_co_pin_way(),
          .home_fco_valid(),
          .freq_fco_ready(1'b0),
          .home_fco_trk(),
          .home_fco_line(),
          .home_fco_writeback(),
          .freq_fco_done_valid(1'b0),
          .freq_fco_done_trk(4'd0),
          .freq_fco_rd_valid(1'b0),
          .freq_fco_rd_trk(4'd0),
          .freq_fco_rd_beat(1'b0),
          .home_fco_rd_ready(),
          .home_fco_rdata(),
          .home_mrd_valid(home_mrd_valid[gs]),
          .home_mrd_ready(home_mrd_ready[gs]),
          .home_mrd_id(home_mrd_id[gs*6+:6]),
          .home_mrd_line(home_mrd_line[gs*LINE_W+:LINE_W]),
          .home_mwr_valid(home_mwr_valid[gs]),
          .home_mwr_ready(home_mwr_ready[gs]),
          .home_mwr_id(home_mwr_id[gs*6+:6]),
          .home_mwr_line(home_mwr_line[gs*LINE_W+:LINE_W]),
          .home_mwr_beat(home_mwr_beat[gs]),
          .home_mwr_data(home_mwr_data[gs*256+:256]),
          .home_mwr_poison(home_mwr_poison[gs]),
          .home_mwr_done_valid(home_mwr_done_valid[gs]),
          .home_mwr_done_id(home_mwr_done_id[gs*6+:6]),
          .home_mret_valid(home_mret_valid[gs]),
          .home_mret_id(home_mret_id[gs*6+:6]),
          .home_mret_beat(home_mret_beat[gs]),
          .home_mret_data(home_mret_data[gs*256+:256]),
          .home_mret_poison(home_mret_poison[gs]),
          .home_evt_valid(),
          .home_evt_code(),
          .home_evt_addr(),
          .home_evt_syndrome(),
          .ras_partition(1'b0)
      );
    end
  endgenerate

  bl2_home_axi #(
      .SLICES(SLICES)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .ras_to_mem(16'd4096),
      .home_mrd_valid(home_mrd_valid),
      .home_mrd_ready(home_mrd_ready),
      .home_mrd_id(home_mrd_id),
      .home_mrd_line(home_mrd_line),
      .home_mrd_blocked(home_mrd_blocked),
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
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(2'b00),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .home_evt_valid(),
      .home_evt_code(),
      .home_evt_addr(),
      .home_evt_syndrome()
  );

  // KNOBS AND COUNTERS
  bit mode_traffic;
  int mode_rate;
  int mode_install_pct;
  int mode_evict_pct;
  bit mode_flush;
  int mode_partial_pct;
  int errors = 0;
  longint cycle = 0;
  int n_hits = 0;
  int n_misses = 0;
  int n_xi = 0;
  int n_castouts = 0;
  int n_releases = 0;
  int n_rd = 0;
  int n_wr = 0;
  int n_merge_hit = 0;
  int n_alloc = 0;
  int n_vic_xi = 0;
  int n_fill = 0;
  int n_poison_rd = 0;
  int n_poison_merge = 0;
  int n_skip = 0;

  // lines held by a modelled core request, until the cycle given
  longint core_hold[bit [41:0]];
  longint meet_last[bit [41:0]];
  int meet_count[bit [41:0]];
  int n_meet_gap_min = 1 << 30;
  int ev_fail = 0;
  bit [47:0] ev_fail_addr;
  bit [15:0] ev_fail_syn;

  task automatic fail(string msg);
    errors = errors + 1;
    $error("tb_io_path: %s (cycle %0d)", msg, cycle);
  endtask

  function automatic bit [41:0] pool_line(int k);
    return 42'h0_4000 + 42'(k);
  endfunction

  function automatic bit [511:0] init_line(bit [41:0] line);
    return {16{line[31:0] ^ 32'h9E37_0000}};
  endfunction

  // REFERENCE: NEWEST VALUE OF EVERY LINE, WHEREVER IT LIVES
  bit [511:0] ref_data[bit [41:0]];
  bit ref_poison[bit [41:0]];
  int line_rd_busy[bit [41:0]];
  int line_wr_busy[bit [41:0]];

  function automatic bit [511:0] ref_line(bit [41:0] line);
    return ref_data.exists(line) ? ref_data[line] : init_line(line);
  endfunction

  function automatic bit ref_p(bit [41:0] line);
    return ref_poison.exists(line) ? ref_poison[line] : 1'b0;
  endfunction

  function automatic bit line_dma_busy(bit [41:0] line);
    return (line_rd_busy.exists(line) && line_rd_busy[line] > 0) || (line_wr_busy.exists(line) && line_wr_busy[line] > 0);
  endfunction

  // MEMORY MODEL
  bit [511:0] mem[bit [41:0]];
  bit mem_p[bit [41:0]];
  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    longint ready_at;
    int beat;
  } rd_burst_t;
  rd_burst_t mrd_pend[$];
  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    bit [511:0] data;
    bit poison;
    longint ready_at;
  } wr_burst_t;
  wr_burst_t maw_pend[$];
  bit [255:0] mw_beat0;
  bit mw_half;
  bit [511:0] mw_lines[$];
  bit mw_poison[$];
  wr_burst_t mb_pend[$];

  function automatic bit [511:0] mem_line(bit [41:0] line);
    return mem.exists(line) ? mem[line] : init_line(line);
  endfunction

  task automatic step_memory();
    if (m_axi_arvalid && m_axi_arready) begin
      rd_burst_t b;
      b.id = m_axi_arid;
      b.line = m_axi_araddr[47:6];
      b.ready_at = cycle + 20 + $urandom_range(100);
      b.beat = 0;
      foreach (maw_pend[i]) if (maw_pend[i].line == b.line) fail("memory read during a write of the line");
      foreach (mb_pend[i]) if (mb_pend[i].line == b.line) fail("memory read during a write of the line");
      mrd_pend.push_back(b);
    end
    if (!m_axi_rvalid || m_axi_rready) begin
      int cand[$];
      m_axi_rvalid <= 1'b0;
      foreach (mrd_pend[i]) if (mrd_pend[i].ready_at <= cycle) cand.push_back(i);
      if (cand.size() > 0) begin
        int i = ($urandom_range(99) < 60) ? cand[0] : cand[$urandom_range(cand.size() - 1)];
        bit [511:0] d = mem_line(mrd_pend[i].line);
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= mrd_pend[i].id;
        m_axi_rdata <= mrd_pend[i].beat ? d[511:256] : d[255:0];
        m_axi_ruser <= mem_p.exists(mrd_pend[i].line) ? mem_p[mrd_pend[i].line] : 1'b0;
        m_axi_rlast <= mrd_pend[i].beat[0];
        if (mrd_pend[i].beat) mrd_pend.delete(i);
        else mrd_pend[i].beat = 1;
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      wr_burst_t w;
      w.id = m_axi_awid;
      w.line = m_axi_awaddr[47:6];
      maw_pend.push_back(w);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      if (!mw_half) begin
        mw_beat0 = m_axi_wdata;
        mw_half = 1;
      end else begin
        mw_lines.push_back({m_axi_wdata, mw_beat0});
        mw_poison.push_back(m_axi_wuser[0]);
        mw_half = 0;
      end
    end
    while (maw_pend.size() > 0 && mw_lines.size() > 0) begin
      wr_burst_t w = maw_pend.pop_front();
      w.data = mw_lines.pop_front();
      w.poison = mw_poison.pop_front();
      w.ready_at = cycle + 5 + $urandom_range(60);
      mb_pend.push_back(w);
    end
    if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
    if (!m_axi_bvalid || m_axi_bready) begin
      int cand[$];
      foreach (mb_pend[i]) if (mb_pend[i].ready_at <= cycle) cand.push_back(i);
      if (cand.size() > 0) begin
        int i = cand[$urandom_range(cand.size() - 1)];
        mem[mb_pend[i].line] = mb_pend[i].data;
        mem_p[mb_pend[i].line] = mb_pend[i].poison;
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= mb_pend[i].id;
        mb_pend.delete(i);
      end
    end
    m_axi_arready <= ($urandom_range(99) < 80);
    m_axi_awready <= ($urandom_range(99) < 80);
    m_axi_wready <= ($urandom_range(99) < 80);
  endtask

  // PIPE MODEL
  // Each slice keeps its own cache of lines. Installed lines are changed, so they always
  // leave through a cast-out. The fill that evicts a line protects it until the cast-out
  // tracker has taken it, as the miss tracker does in the slice. A write with strobe holes
  // merges into a hit, and on a miss allocates with a victim that the I/O tracker protects.
  bit [511:0] cache[SLICES][bit [41:0]];
  bit [CORES-1:0] cache_vec[SLICES][bit [41:0]];
  bit cache_p[SLICES][bit [41:0]];
  longint protect_until[SLICES][bit [41:0]];
  bit [41:0] vic_of[SLICES][int];  // victim chosen for an I/O tracker's fill
  bit multicopy[SLICES][bit [41:0]];  // held as a multicopy, a write first needs the fabric
  bit [3:0] multicopy_kind[SLICES][bit [41:0]];  // directory state of a multicopy, MC_RO if absent
  bit [41:0] fabric_line[SLICES][int];  // line of a tracker answered RC_FABRIC
  bit fabric_local_im[SLICES][int];  // its broadcast must enter with Local IM Hit
  bit [3:0] fabric_way[SLICES][int];  // way of the copy, pinned through the broadcast
  longint fabric_go_at[SLICES][int];
  int n_fabric = 0;
  int n_fabric_go = 0;
  int n_owned = 0;
  bit multicopy_holes[bit [41:0]];
  typedef struct {
    int trk;
    int kind;
    bit merge;
    bit owned;
    bit [3:0] way;
    bit [CORES-1:0] xi_vec;
    bit [41:0] line;
    longint due;
  } pass_t;
  pass_t passes[SLICES][$];
  typedef struct {
    // 0 data beat to the tracker, 1 buffer read, 2 buffer sample installing the line,
    // 3 cast-out beat, 4 buffer sample merged into the line by its strobes
    int kind;
    int trk;
    int beat;
    bit poison;
    bit [41:0] line;
    bit [255:0] data;
    longint due;
  } act_t;
  act_t acts[SLICES][$];
  typedef struct {
    int trk;
    bit [41:0] line;
    longint due;
  } xi_t;
  xi_t xis[SLICES][$];
  longint last_pass[SLICES];
  bit [511:0] tb_line[SLICES];
  bit tb_poison[SLICES];
  bit co_busy[SLICES];
  longint release_at[SLICES];

  function automatic bit is_victim(int s, bit [41:0] line);
    int t;
    if (vic_of[s].first(t)) begin
      do begin
        if (vic_of[s][t] == line) return 1;
      end while (vic_of[s].next(t));
    end
    return 0;
  endfunction

  function automatic bit line_protected(int s, bit [41:0] line);
    if (protect_until[s].exists(line) && protect_until[s][line] >= cycle) return 1;
    if (is_victim(s, line)) return 1;
    for (int t = 0; t < 16; t++) begin
      if (home_co_act_valid[s*16+t] && home_co_act_line[(s*16+t)*LINE_W+:LINE_W] == line) return 1;
    end
    for (int t = 0; t < 8; t++) begin
      if (io_vic_valid[s*8+t] && io_vic_line[(s*8+t)*LINE_W+:LINE_W] == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit line_claimed(int s, bit [41:0] line);
    for (int t = 0; t < 8; t++) begin
      if (io_claim_valid[s*8+t] && io_act_line[(s*8+t)*LINE_W+:LINE_W] == line) return 1;
    end
    return 0;
  endfunction

  // A tracker claims its line from its pass result on, and the set hold of the slice keeps other
  // passes off the line while the pass is in flight.
  function automatic bit line_io_active(int s, bit [41:0] line);
    for (int i = 0; i < passes[s].size(); i++) if (passes[s][i].line == line) return 1;
    for (int i = 0; i < acts[s].size(); i++) if (acts[s][i].kind != 3 && acts[s][i].line == line) return 1;
    for (int t = 0; t < 8; t++) begin
      if (io_act_valid[s*8+t] && io_act_line[(s*8+t)*LINE_W+:LINE_W] == line) return 1;
    end
    return 0;
  endfunction

  // A changed line leaves through a cast-out, from the cycle of the pass that evicts it.
  task automatic cast_out(int s, bit [41:0] victim, int delay);
    act_t a;
    bit [511:0] d = cache[s][victim];
    a.kind = 3;
    a.trk = 0;
    a.line = victim;
    a.poison = cache_p[s][victim];
    a.beat = 0;
    a.data = d[255:0];
    a.due = cycle + delay;
    acts[s].push_back(a);
    a.beat = 1;
    a.data = d[511:256];
    a.due = cycle + delay + 1;
    acts[s].push_back(a);
    cache[s].delete(victim);
    cache_vec[s].delete(victim);
    cache_p[s].delete(victim);
    protect_until[s][victim] = cycle + delay + 4;
    n_castouts = n_castouts + 1;
  endtask

  task automatic buffer_reads(int s, int trk, bit [41:0] line, int sample_kind);
    act_t a;
    a.trk = trk;
    a.line = line;
    a.poison = 0;
    for (int b = 0; b < 2; b++) begin
      a.kind = 1;
      a.beat = b;
      a.due = cycle + 1 + b;
      acts[s].push_back(a);
      a.kind = sample_kind;
      a.due = cycle + 3 + b;
      acts[s].push_back(a);
    end
  endtask

  task automatic step_pipe(int s);
    pipe_res_valid[s] <= 1'b0;
    pipe_res_vic_valid[s] <= 1'b0;
    pipe_dat_valid[s] <= 1'b0;
    pipe_tb_rd_en[s] <= 1'b0;
    pipe_co_alloc[s] <= 1'b0;
    pipe_co_release[s] <= 1'b0;
    pipe_co_valid[s] <= 1'b0;
    xi_done_valid[s] <= 1'b0;

    // pass accept
    if (io_pass_valid[s] && pipe_io_ready[s]) begin
      pass_t p;
      p.trk = io_pass_trk[s*3+:3];
      p.kind = io_pass_type[s*4+:4];
      p.merge = io_pass_merge[s];
      p.owned = io_pass_owned[s];
      p.way = io_pass_way[s*4+:4];
      p.xi_vec = io_pass_xi_vec[s*CORES+:CORES];
      p.line = io_pass_line[s*LINE_W+:LINE_W];
      if (rsv_size != 0 && p.line >= rsv_base && p.line < rsv_base + rsv_size)
        fail($sformatf("pass for line %0h of the window, which the slices do not serve yet", p.line));
      p.due = cycle + 3;
      passes[s].push_back(p);
      last_pass[s] = cycle;
    end
    pipe_io_ready[s] <= (cycle - last_pass[s] >= 2) && ($urandom_range(99) < 70) && !(io_pass_valid[s] && pipe_io_ready[s]);

    // pass results
    if (passes[s].size() > 0 && passes[s][0].due <= cycle) begin
      pass_t p = passes[s].pop_front();
      bit hit = cache[s].exists(p.line);
      int code;
      if (p.kind == PT_FILL) begin
        // The slice reserves a cast-out tracker for every fill, and a victim way can be
        // lost before its fill, which sends the tracker back to a lookup.
        if (hit) fail($sformatf("fill of line %0h, which is present", p.line));
        if (!vic_of[s].exists(p.trk)) fail($sformatf("fill from tracker %0d with no victim", p.trk));
        if (!p.merge) fail("fill of a write without strobe holes");
        if (co_busy[s] || !home_co_free[s] || ($urandom_range(99) < 4)) begin
          code = RC_HOLD;
        end else if ($urandom_range(99) < 5) begin
          code = RC_NO_WAY;
          vic_of[s].delete(p.trk);
        end else begin
          bit [41:0] victim;
          victim = vic_of[s][p.trk];
          code = RC_FILLED;
          n_fill = n_fill + 1;
          pipe_co_alloc[s] <= 1'b1;
          co_busy[s] = 1;
          if (cache[s].exists(victim)) begin
            if (cache_vec[s][victim] != 0) fail($sformatf("victim %0h filled over with cores holding it", victim));
            cast_out(s, victim, 6);
          end else begin
            n_releases = n_releases + 1;
            release_at[s] = cycle + 4;
          end
          vic_of[s].delete(p.trk);
          buffer_reads(s, p.trk, p.line, 2);
        end
      end else if ((p.kind == PT_IO_READ || p.kind == PT_IO_WRITE) && core_hold.exists(p.line) &&
                   core_hold[p.line] > cycle) begin
        code = RC_CONFLICT;
        if (meet_last.exists(p.line)) begin
          if (p.due - 3 - meet_last[p.line] < n_meet_gap_min) n_meet_gap_min = p.due - 3 - meet_last[p.line];
          if (p.due - 3 - meet_last[p.line] < MEET_BACKOFF)
            fail($sformatf("line %0h passed again %0d cycles after meeting a core request", p.line, p.due - 3 - meet_last[p.line]));
        end
        meet_last[p.line] = p.due - 3;
        meet_count[p.line] = meet_count.exists(p.line) ? meet_count[p.line] + 1 : 1;
        if (meet_count[p.line] > 1 && !line_claimed(s, p.line))
          fail($sformatf("line %0h met a core request again without holding its start", p.line));
      end else if (line_protected(s, p.line) || ($urandom_range(99) < 4)) begin
        code = RC_HOLD;
      end else if (p.kind == PT_IO_READ) begin
        if (hit) begin
          bit [511:0] d = cache[s][p.line];
          act_t a;
          code = RC_DONE;
          n_hits = n_hits + 1;
          if (cache_p[s][p.line]) n_poison_rd = n_poison_rd + 1;
          a.kind = 0;
          a.trk = p.trk;
          a.line = p.line;
          a.poison = cache_p[s][p.line];
          a.beat = 0;
          a.data = d[255:0];
          a.due = cycle + 2;
          acts[s].push_back(a);
          a.beat = 1;
          a.data = d[511:256];
          a.due = cycle + 3;
          acts[s].push_back(a);
        end else begin
          code = RC_MISS;
          n_misses = n_misses + 1;
        end
      end else begin
        if (hit && p.kind == PT_FINISH && (cache_vec[s][p.line] & ~p.xi_vec) != 0)
          fail($sformatf("line %0h finished with cores still holding it", p.line));
        if (p.owned) owned_pass(s, p.trk, p.line, hit, p.merge);
        if (hit && p.kind == PT_IO_WRITE && multicopy[s].exists(p.line) && !p.owned) begin
          code = RC_FABRIC;
          fabric_line[s][p.trk] = p.line;
          fabric_local_im[s][p.trk] = is_im_mc(multicopy_state(s, p.line));
          fabric_way[s][p.trk] = 4'($urandom_range(15));
          pipe_res_way[s*4+:4] <= fabric_way[s][p.trk];
          n_fabric = n_fabric + 1;
        end else if (hit && p.kind == PT_IO_WRITE && cache_vec[s][p.line] != 0) begin
          code = RC_XI;
          n_xi = n_xi + 1;
          pipe_res_xi_vec[s*CORES+:CORES] <= cache_vec[s][p.line];
        end else if (hit) begin
          code = RC_DONE;
          n_hits = n_hits + 1;
          if (p.merge) begin
            act_t a;
            n_merge_hit = n_merge_hit + 1;
            if (cache_p[s][p.line]) n_poison_merge = n_poison_merge + 1;
            buffer_reads(s, p.trk, p.line, 4);
            // the array beats read for the merge report their poison on the data port
            a.kind = 0;
            a.trk = p.trk;
            a.line = p.line;
            a.poison = cache_p[s][p.line];
            a.data = '0;
            a.beat = 0;
            a.due = cycle + 2;
            acts[s].push_back(a);
            a.beat = 1;
            a.due = cycle + 3;
            acts[s].push_back(a);
          end else begin
            buffer_reads(s, p.trk, p.line, 2);
          end
        end else begin
          code = RC_MISS;
          n_misses = n_misses + 1;
          if (p.merge) begin
            // allocate: an empty way, or a cached line of the set that nothing else uses
            bit [41:0] l;
            bit found = 0;
            n_alloc = n_alloc + 1;
            pipe_res_way[s*4+:4] <= 4'($urandom_range(15));
            if ($urandom_range(1) == 0 && cache[s].first(l)) begin
              do begin
                if (!found && !line_io_active(s, l) && !line_protected(s, l) && !line_dma_busy(l)) begin
                  vic_of[s][p.trk] = l;
                  found = 1;
                end
              end while (cache[s].next(l));
            end
            if (!found) vic_of[s][p.trk] = 42'h3FF_FFFF_FFFF;
            pipe_res_vic_valid[s] <= found;
            pipe_res_vic_line[s*LINE_W+:LINE_W] <= vic_of[s][p.trk];
            pipe_res_vic_vec[s*CORES+:CORES] <= found ? cache_vec[s][vic_of[s][p.trk]] : '0;
            if (found && cache_vec[s][vic_of[s][p.trk]] != 0) n_vic_xi = n_vic_xi + 1;
          end
        end
      end
      // the tracker's claim shows two cycles after the result
      if (!(protect_until[s].exists(p.line) && protect_until[s][p.line] > cycle + 3)) protect_until[s][p.line] = cycle + 3;
      pipe_res_valid[s] <= 1'b1;
      pipe_res_trk[s*6+:6] <= p.trk;
      pipe_res_code[s*4+:4] <= code;
      pipe_res_state[s*4+:4] <= !hit ? DS_INV : multicopy[s].exists(p.line) ? multicopy_state(s, p.line) : DS_IM_EX_CH;
    end

    // scheduled data, buffer reads and cast-out beats
    for (int i = 0; i < acts[s].size(); i++) begin
      if (acts[s][i].due == cycle) begin
        act_t a = acts[s][i];
        case (a.kind)
          0: begin
            pipe_dat_valid[s] <= 1'b1;
            pipe_dat_trk[s*6+:6] <= a.trk;
            pipe_dat_beat[s] <= a.beat[0];
            pipe_dat_data[s*256+:256] <= a.data;
            pipe_dat_poison[s] <= a.poison;
          end
          1: begin
            pipe_tb_rd_en[s] <= 1'b1;
            pipe_tb_rd_trk[s*6+:6] <= a.trk;
            pipe_tb_rd_beat[s] <= a.beat[0];
          end
          2: begin
            if (a.beat) begin
              tb_line[s][511:256] = io_tb_rd_data[s*256+:256];
              cache[s][a.line] = tb_line[s];
              cache_vec[s][a.line] = '0;
              cache_p[s][a.line] = tb_poison[s] || io_tb_rd_poison[s];
            end else begin
              tb_line[s][255:0] = io_tb_rd_data[s*256+:256];
              tb_poison[s] = io_tb_rd_poison[s];
            end
          end
          4: begin
            bit [511:0] d;
            if (!cache[s].exists(a.line)) fail($sformatf("merge into line %0h, which has left", a.line));
            d = cache[s][a.line];
            for (int y = 0; y < 32; y++)
              if (io_tb_rd_strb[s*32+y]) d[a.beat*256+y*8+:8] = io_tb_rd_data[s*256+y*8+:8];
            cache[s][a.line] = d;
            cache_vec[s][a.line] = '0;
          end
          default: begin
            pipe_co_valid[s] <= 1'b1;
            pipe_co_beat[s] <= a.beat[0];
            pipe_co_line[s*LINE_W+:LINE_W] <= a.line;
            pipe_co_data[s*256+:256] <= a.data;
            pipe_co_poison[s] <= a.poison;
            if (a.beat) co_busy[s] = 0;
          end
        endcase
      end
    end
    for (int i = acts[s].size() - 1; i >= 0; i--) if (acts[s][i].due <= cycle) acts[s].delete(i);

    // XI engine model
    if (io_xi_valid[s] && xi_job_ready_io[s]) begin
      xi_t x;
      x.trk = io_xi_trk[s*3+:3];
      x.line = io_xi_line[s*LINE_W+:LINE_W];
      x.due = cycle + 3 + $urandom_range(30);
      if (io_xi_vec[s*CORES+:CORES] == 0) fail("XI job with an empty vector");
      xis[s].push_back(x);
    end
    xi_job_ready_io[s] <= ($urandom_range(99) < 70);
    for (int i = 0; i < xis[s].size(); i++) begin
      if (xis[s][i].due <= cycle) begin
        xi_done_valid[s] <= 1'b1;
        xi_done_trk[s*6+:6] <= xis[s][i].trk;
        if (cache_vec[s].exists(xis[s][i].line)) cache_vec[s][xis[s][i].line] = '0;
        xis[s].delete(i);
        break;
      end
    end

    // fills that cast a changed line out, or release a clean victim
    if (!co_busy[s] && home_co_free[s] && (mode_flush || $urandom_range(99) < mode_evict_pct)) begin
      bit [41:0] victim;
      bit [41:0] l;
      bit found = 0;
      if (cache[s].first(l)) begin
        do begin
          if (!found && !line_io_active(s, l) && !line_protected(s, l) && !(mode_flush && line_dma_busy(l))) begin
            victim = l;
            found = 1;
          end
        end while (cache[s].next(l));
      end
      if (found) begin
        co_busy[s] = 1;
        pipe_co_alloc[s] <= 1'b1;
        cast_out(s, victim, 6);
      end else if (!mode_flush && $urandom_range(3) == 0) begin
        pipe_co_alloc[s] <= 1'b1;
        n_releases = n_releases + 1;
        co_busy[s] = 1;
        release_at[s] = cycle + 4;
      end
    end
    if (release_at[s] == cycle) begin
      pipe_co_release[s] <= 1'b1;
      co_busy[s] = 0;
    end

    // installs of lines that cores brought in and changed, some of them poisoned since
    if (!mode_flush && $urandom_range(99) < mode_install_pct) begin
      int k = $urandom_range(POOL - 1);
      bit [41:0] line = pool_line(k);
      if (line[1:0] == s[1:0] && !cache[s].exists(line) && !line_dma_busy(line) && !line_protected(s, line) &&
          !line_io_active(s, line)) begin
        cache[s][line] = ref_line(line);
        cache_vec[s][line] = ($urandom_range(1) == 0) ? '0 : CORES'($urandom_range(15) | 1);
        cache_p[s][line] = ref_p(line) || ($urandom_range(99) < 8);
        ref_poison[line] = cache_p[s][line];
      end
    end
  endtask

  // DMA MASTER
  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    int lines;
    bit [511:0] exp[$];
    bit exp_p[$];
    bit [255:0] beats[$];
    bit [31:0] strbs[$];
    bit exp_err;
  } burst_t;
  burst_t rd_all[int];
  bit rd_acc[int];
  int rd_open[$];
  int rd_seen[int];
  burst_t wr_all[int];
  bit wr_acc[int];
  int wr_open[$];
  int wr_data_q[$];
  int w_beat;
  int h_next = 0;

  task automatic step_dma();
    if (s_axi_arvalid && s_axi_arready) begin
      s_axi_arvalid <= 1'b0;
      rd_acc[rd_open[$]] = 1;
    end else if (!s_axi_arvalid && mode_traffic && $urandom_range(99) < mode_rate) begin
      burst_t b;
      int lines = 1 + $urandom_range(3);
      int k = $urandom_range(POOL - lines);
      bit ok = 1;
      b.id = $urandom_range(IDS - 1);
      b.line = pool_line(k);
      b.lines = lines;
      for (int l = 0; l < lines; l++) if (line_wr_busy.exists(b.line + l) && line_wr_busy[b.line + l] > 0) ok = 0;
      if (ok) begin
        for (int l = 0; l < lines; l++) begin
          b.exp.push_back(ref_line(b.line + l));
          b.exp_p.push_back(ref_p(b.line + l));
          line_rd_busy[b.line + l] = line_rd_busy.exists(b.line + l) ? line_rd_busy[b.line + l] + 1 : 1;
        end
        rd_all[h_next] = b;
        rd_acc[h_next] = 0;
        rd_open.push_back(h_next);
        h_next = h_next + 1;
        s_axi_arvalid <= 1'b1;
        s_axi_arid <= b.id;
        s_axi_araddr <= {b.line, 6'd0};
        s_axi_arlen <= 8'(2 * lines - 1);
        n_rd = n_rd + 1;
      end
    end

    if (s_axi_rvalid && s_axi_rready) begin
      int hit = -1;
      foreach (rd_open[i]) if (hit < 0 && rd_acc[rd_open[i]] && rd_all[rd_open[i]].id == s_axi_rid) hit = i;
      if (hit < 0) begin
        fail($sformatf("read data for ID %0d with nothing open", s_axi_rid));
      end else begin
        int h = rd_open[hit];
        int n = rd_seen.exists(h) ? rd_seen[h] : 0;
        bit [511:0] e = rd_all[h].exp[n / 2];
        bit p;
        p = rd_all[h].exp_p[n / 2];
        if (s_axi_rresp != (p ? 2'b10 : 2'b00) || s_axi_ruser[0] != p)
          fail($sformatf("read line %0h answered %0d with poison %0d, expected poison %0d",
                         rd_all[h].line + n / 2, s_axi_rresp, s_axi_ruser[0], p));
        if (!p && s_axi_rdata !== ((n % 2) ? e[511:256] : e[255:0]))
          fail($sformatf("read data ID %0d line %0h beat %0d", rd_all[h].id, rd_all[h].line + n / 2, n % 2));
        if (s_axi_rlast != (n == 2 * rd_all[h].lines - 1)) fail("RLAST misplaced");
        rd_seen[h] = n + 1;
        if (n == 2 * rd_all[h].lines - 1) begin
          for (int l = 0; l < rd_all[h].lines; l++) line_rd_busy[rd_all[h].line + l] = line_rd_busy[rd_all[h].line + l] - 1;
          rd_open.delete(hit);
          rd_all.delete(h);
        end
      end
    end
    s_axi_rready <= ($urandom_range(99) < 85);

    if (s_axi_awvalid && s_axi_awready) begin
      s_axi_awvalid <= 1'b0;
      wr_acc[wr_open[$]] = 1;
    end else if (!s_axi_awvalid && mode_traffic && $urandom_range(99) < mode_rate) begin
      burst_t b;
      int lines = 1 + $urandom_range(3);
      int k = $urandom_range(POOL - lines);
      bit ok = 1;
      b.id = $urandom_range(IDS - 1);
      b.line = pool_line(k);
      b.lines = lines;
      for (int l = 0; l < lines; l++) if (line_rd_busy.exists(b.line + l) && line_rd_busy[b.line + l] > 0) ok = 0;
      if (ok) begin
        b.exp_err = 0;
        for (int l = 0; l < lines; l++) begin
          bit [255:0] b0 = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          bit [255:0] b1 = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          bit [511:0] merged;
          bit [63:0] strb;
          merged = ref_line(b.line + l);
          strb = '1;
          if ($urandom_range(99) < mode_partial_pct) begin
            case ($urandom_range(4))
              0: strb = '0;
              1: strb = {32'hFFFF_FFFF, $urandom};
              2: strb = {$urandom, 32'h0000_0000};
              default: strb = {$urandom, $urandom};
            endcase
            if (strb != '0) strb[$urandom_range(63)] = 1'b0;
          end
          if (strb == '0) n_skip = n_skip + 1;
          b.beats.push_back(b0);
          b.beats.push_back(b1);
          b.strbs.push_back(strb[31:0]);
          b.strbs.push_back(strb[63:32]);
          if (strb != '0) begin
            for (int y = 0; y < 64; y++) if (strb[y]) merged[y*8+:8] = y < 32 ? b0[y*8+:8] : b1[(y-32)*8+:8];
            if (strb != '1 && ref_p(b.line + l)) b.exp_err = 1;
            ref_data[b.line + l] = merged;
            ref_poison[b.line + l] = (strb != '1) && ref_p(b.line + l);
          end
          line_wr_busy[b.line + l] = line_wr_busy.exists(b.line + l) ? line_wr_busy[b.line + l] + 1 : 1;
        end
        wr_all[h_next] = b;
        wr_acc[h_next] = 0;
        wr_data_q.push_back(h_next);
        wr_open.push_back(h_next);
        h_next = h_next + 1;
        s_axi_awvalid <= 1'b1;
        s_axi_awid <= b.id;
        s_axi_awaddr <= {b.line, 6'd0};
        s_axi_awlen <= 8'(2 * lines - 1);
        n_wr = n_wr + 1;
      end
    end

    if (s_axi_wvalid && s_axi_wready) begin
      s_axi_wvalid <= 1'b0;
      w_beat = w_beat + 1;
      if (w_beat == 2 * wr_all[wr_data_q[0]].lines) begin
        void'(wr_data_q.pop_front());
        w_beat = 0;
      end
    end else if (!s_axi_wvalid && wr_data_q.size() > 0 && $urandom_range(99) < 85) begin
      s_axi_wvalid <= 1'b1;
      s_axi_wdata <= wr_all[wr_data_q[0]].beats[w_beat];
      s_axi_wstrb <= wr_all[wr_data_q[0]].strbs[w_beat];
      s_axi_wlast <= (w_beat == 2 * wr_all[wr_data_q[0]].lines - 1);
    end

    if (s_axi_bvalid && s_axi_bready) begin
      int hit = -1;
      foreach (wr_open[i]) if (hit < 0 && wr_acc[wr_open[i]] && wr_all[wr_open[i]].id == s_axi_bid) hit = i;
      if (hit < 0) begin
        fail($sformatf("write response for ID %0d with nothing open", s_axi_bid));
      end else begin
        int h = wr_open[hit];
        if (s_axi_bresp != (wr_all[h].exp_err ? 2'b10 : 2'b00))
          fail($sformatf("write ID %0d line %0h answered %0d", wr_all[h].id, wr_all[h].line, s_axi_bresp));
        foreach (wr_data_q[i]) if (wr_data_q[i] == h) fail("write response before its data");
        for (int l = 0; l < wr_all[h].lines; l++) line_wr_busy[wr_all[h].line + l] = line_wr_busy[wr_all[h].line + l] - 1;
        wr_open.delete(hit);
        wr_all.delete(h);
      end
    end
    s_axi_bready <= ($urandom_range(99) < 85);
  endtask

  // DIRECTED BURSTS OF ONE LINE
  // A failed line reads as poisoned and a failed write leaves its line as it was.
  task automatic post_read(bit [41:0] line, bit [7:0] id, bit fails);
    burst_t b;
    b.id = id;
    b.line = line;
    b.lines = 1;
    b.exp.push_back(ref_line(line));
    b.exp_p.push_back(fails || ref_p(line));
    line_rd_busy[line] = line_rd_busy.exists(line) ? line_rd_busy[line] + 1 : 1;
    rd_all[h_next] = b;
    rd_acc[h_next] = 0;
    rd_open.push_back(h_next);
    h_next = h_next + 1;
    @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_arid = id;
    s_axi_araddr = {line, 6'd0};
    s_axi_arlen = 8'd1;
    while (rd_open.size() > 0) @(posedge clk);
  endtask

  task automatic post_write(bit [41:0] line, bit [7:0] id, bit fails);
    burst_t b;
    bit [511:0] d = {16{$urandom}};
    b.id = id;
    b.line = line;
    b.lines = 1;
    b.beats.push_back(d[255:0]);
    b.beats.push_back(d[511:256]);
    b.strbs.push_back('1);
    b.strbs.push_back('1);
    b.exp_err = fails;
    if (!fails) begin
      ref_data[line] = d;
      ref_poison[line] = 0;
    end
    line_wr_busy[line] = line_wr_busy.exists(line) ? line_wr_busy[line] + 1 : 1;
    wr_all[h_next] = b;
    wr_acc[h_next] = 0;
    wr_data_q.push_back(h_next);
    wr_open.push_back(h_next);
    h_next = h_next + 1;
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awid = id;
    s_axi_awaddr = {line, 6'd0};
    s_axi_awlen = 8'd1;
    while (wr_open.size() > 0) @(posedge clk);
  endtask

  task automatic expect_meets(string what, bit [41:0] line, int low, int high);
    int n = meet_count.exists(line) ? meet_count[line] : 0;
    if (n < low || n > high) fail($sformatf("%s: %0d meetings with the core request, expected %0d to %0d", what, n, low, high));
  endtask

  task automatic expect_fail_event(string what, int ev_start, bit [41:0] line, bit [7:0] id);
    repeat (20) @(posedge clk);
    if (ev_fail != ev_start + 1) fail($sformatf("%s: %0d failed-line events, expected 1", what, ev_fail - ev_start));
    else if (ev_fail_addr != {line, 6'd0} || ev_fail_syn != {8'd1, id})
      fail($sformatf("%s: failed-line event at %0h with syndrome %0h", what, ev_fail_addr, ev_fail_syn));
  endtask

`include "cases_dmalim.svh"
`include "cases_dmamc.svh"

  // ONE CYCLE
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      s_axi_arvalid <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
      pipe_res_valid <= '0;
      pipe_dat_valid <= '0;
      pipe_tb_rd_en <= '0;
      pipe_co_alloc <= '0;
      pipe_co_release <= '0;
      pipe_co_valid <= '0;
      pipe_res_vic_valid <= '0;
      xi_done_valid <= '0;
      pipe_io_ready <= '0;
      xi_job_ready_io <= '0;
      fab_go_valid <= '0;
    end else begin
      step_memory();
      for (int s = 0; s < SLICES; s++) step_pipe(s);
      for (int s = 0; s < SLICES; s++) step_fabric(s);
      step_dma();
      if (io_evt_valid && io_evt_code == BL2_IO_EVT_LINE_FAIL) begin
        ev_fail = ev_fail + 1;
        ev_fail_addr = io_evt_addr;
        ev_fail_syn = io_evt_syndrome;
      end
    end
    if (cycle > WATCHDOG) begin
      $display("tb_io_path: FAIL watchdog at cycle %0d, %0d reads and %0d writes open", cycle, rd_open.size(), wr_open.size());
      $fatal(1);
    end
  end

  function automatic int cached_lines();
    int n = 0;
    for (int s = 0; s < SLICES; s++) n += cache[s].size();
    return n;
  endfunction

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    s_axi_arvalid = 0;
    s_axi_awvalid = 0;
    s_axi_wvalid = 0;
    s_axi_rready = 0;
    s_axi_bready = 0;
    m_axi_rvalid = 0;
    m_axi_bvalid = 0;
    m_axi_arready = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    pipe_io_ready = '0;
    pipe_res_valid = '0;
    pipe_res_trk = '0;
    pipe_res_code = '0;
    pipe_res_state = '0;
    pipe_res_xi_vec = '0;
    pipe_res_way = '0;
    pipe_res_vic_valid = '0;
    pipe_res_vic_line = '0;
    pipe_res_vic_vec = '0;
    pipe_dat_poison = '0;
    pipe_co_poison = '0;
    m_axi_ruser = '0;
    s_axi_wstrb = '1;
    pipe_dat_valid = '0;
    pipe_tb_rd_en = '0;
    pipe_co_alloc = '0;
    pipe_co_release = '0;
    pipe_co_valid = '0;
    xi_done_valid = '0;
    xi_job_ready_io = '0;
    mw_half = 0;
    w_beat = 0;
    mode_flush = 0;
    for (int s = 0; s < SLICES; s++) begin
      last_pass[s] = 0;
      co_busy[s] = 0;
      release_at[s] = -1;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;

    mode_traffic = 1;
    mode_rate = 40;
    mode_install_pct = 10;
    mode_evict_pct = 1;
    mode_partial_pct = 0;
    repeat (8000) @(posedge clk);

    // writes with strobe holes, merged into hits and allocated on misses
    mode_partial_pct = 40;
    repeat (20000) @(posedge clk);

    // drain the DMA traffic
    mode_traffic = 0;
    while (rd_open.size() > 0 || wr_open.size() > 0) @(posedge clk);

    // DMA lines that meet a core request wait behind it, holding the line's start from the first
    // meeting, and are served once it ends, however long it stays
    begin
      int ev_start;
      bit [41:0] line;
      repeat (200) @(posedge clk);
      line = pool_line(5);
      core_hold[line] = cycle + 300;
      ev_start = ev_fail;
      post_read(line, 8'd1, 0);
      expect_meets("read behind a short core request", line, 2, 300 / MEET_BACKOFF + 1);
      repeat (20) @(posedge clk);
      if (ev_fail != ev_start) fail("a read that waited out a core request logged a failed line");
      if (line_claimed(int'(line[1:0]), line)) fail("a read that waited out a core request still holds its line");

      line = pool_line(9);
      core_hold[line] = cycle + 4000;
      ev_start = ev_fail;
      post_read(line, 8'd2, 0);
      expect_meets("read behind a long core request", line, 4000 / (MEET_BACKOFF + 16), 4000 / MEET_BACKOFF + 1);
      repeat (20) @(posedge clk);
      if (ev_fail != ev_start) fail("a read behind a long core request logged a failed line");

      line = pool_line(13);
      core_hold[line] = cycle + 4000;
      ev_start = ev_fail;
      post_write(line, 8'd3, 0);
      expect_meets("write behind a long core request", line, 4000 / (MEET_BACKOFF + 16), 4000 / MEET_BACKOFF + 1);
      repeat (20) @(posedge clk);
      if (ev_fail != ev_start) fail("a write behind a long core request logged a failed line");
      if (line_claimed(int'(line[1:0]), line)) fail("a write that waited out a core request still holds its line");
      core_hold.delete();
      $display("tb_io_path: DMA lines met core requests %0d times, passes at least %0d cycles apart",
               meet_count.sum(), n_meet_gap_min);

      // With window jobs off, a window burst fails with no access. The window registers change
      // only while no DMA burst is open.
      rsv_size = 43'd16;
      repeat (4) @(posedge clk);
      line = rsv_base + 42'd3;
      ev_start = ev_fail;
      post_read(line, 8'd1, 1);
      expect_fail_event("read in the window", ev_start, line, 8'd1);
      ev_start = ev_fail;
      post_write(line, 8'd2, 1);
      expect_fail_event("write in the window", ev_start, line, 8'd2);
      rsv_size = 43'd0;
    end

    multicopy_case();
    local_im_case();

    // flush every cached line out to memory
    mode_flush = 1;
    while (cached_lines() > 0) @(posedge clk);
    repeat (3000) @(posedge clk);

    begin
      int bad;
      bad = 0;
      for (int k = 0; k < POOL; k++) begin
        bit mp;
        mp = mem_p.exists(pool_line(k)) ? mem_p[pool_line(k)] : 1'b0;
        if (mem_line(pool_line(k)) !== ref_line(pool_line(k)) || mp != ref_p(pool_line(k))) bad = bad + 1;
      end
      if (bad != 0) fail($sformatf("%0d lines in memory differ from the model after the flush", bad));
    end
    $display("tb_io_path: %0d read and %0d write bursts, %0d hits, %0d misses, %0d XI jobs, %0d cast-outs, %0d released victims",
             n_rd, n_wr, n_hits, n_misses, n_xi, n_castouts, n_releases);
    $display("tb_io_path: %0d merges into hits (%0d poisoned), %0d allocations (%0d victim XIs), %0d fills, %0d poisoned reads, %0d skipped lines",
             n_merge_hit, n_poison_merge, n_alloc, n_vic_xi, n_fill, n_poison_rd, n_skip);
    if (n_hits == 0 || n_misses == 0 || n_xi == 0 || n_castouts == 0 || n_merge_hit == 0 || n_poison_merge == 0 ||
        n_alloc == 0 || n_vic_xi == 0 || n_fill == 0 || n_poison_rd == 0 || n_skip == 0)
      fail("a path was never taken");
    if (errors == 0) $display("tb_io_path: PASS");
    else $display("tb_io_path: FAIL with %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
