// Per-slice I/O trackers that carry DMA line reads and writes through the pipe
module bl2_io_trk #(
    parameter integer SLICE_ID = 0,
    parameter integer CORES = 16,
    parameter integer IO_TRK = 8,
    parameter integer AXIS_PORTS = 1,
    parameter integer FABRIC = 1
) (
    clk,
    rst_n,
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
    io_pass_valid,
    pipe_io_ready,
    io_pass_trk,
    io_pass_type,
    io_pass_line,
    io_pass_xi_vec,
    io_pass_way,
    io_pass_merge,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_way,
    pipe_res_xi_vec,
    pipe_res_xi_kind,
    pipe_res_vic_valid,
    pipe_res_vic_line,
    pipe_res_vic_vec,
    pipe_dat_valid,
    pipe_dat_class,
    pipe_dat_trk,
    pipe_dat_beat,
    pipe_dat_data,
    pipe_dat_poison,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    io_tb_rd_data,
    io_tb_rd_poison,
    io_tb_rd_strb,
    io_rd_valid,
    home_io_rd_ready,
    io_rd_trk,
    io_rd_line,
    home_mrd_blocked,
    home_rdat_valid,
    home_rdat_class,
    home_rdat_trk,
    home_rdat_beat,
    home_rdat_data,
    home_rdat_poison,
    home_wr_valid,
    home_wr_ready,
    home_wr_trk,
    home_wr_line,
    home_wr_beat,
    home_wr_data,
    home_wr_poison,
    home_wr_done_valid,
    home_wr_done_trk,
    io_xi_valid,
    xi_job_ready_io,
    io_xi_trk,
    io_xi_vec,
    io_xi_kind,
    io_xi_line,
    xi_done_valid,
    xi_done_class,
    xi_done_trk,
    io_act_valid,
    io_act_line,
    io_vic_valid,
    io_vic_line,
    io_pin_valid,
    io_pin_way,
    freq_fab_on,
    freq_io_busy,
    freq_io_released,
    io_fab_valid,
    io_fab_trk,
    io_fab_cmd,
    io_fab_line,
    io_fab_first,
    io_fab_done,
    freq_io_go_valid,
    freq_io_go_trk,
    freq_io_go_data,
    freq_io_rej_valid,
    freq_io_rej_trk,
    freq_io_rej_kind,
    iof_req_win,
    io_pass_win,
    io_pass_owned,
    io_claim_valid,
    pipe_res_state,
    io_fab_local_im,
    ras_reject_limit,
    io_wb_valid,
    io_wb_ready,
    io_wb_line,
    die_id,
    ras_home_shift,
    ras_home_map
);

`include "bl2_defs.vh"
`include "bl2_pass.vh"
`include "bl2_cmd.vh"
`include "bl2_dir_state.vh"
`include "bl2_regs.vh"

  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer TRK_W = (IO_TRK > 1) ? $clog2(IO_TRK) : 1;
  localparam integer PORT_W = (AXIS_PORTS > 1) ? $clog2(AXIS_PORTS) : 1;
  localparam integer TAG_W = 5;  // front tag, read order slot or write burst
  localparam integer STRB_W = 2 * BL2_BEAT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire [AXIS_PORTS-1:0] iof_req_valid;
  output wire [AXIS_PORTS-1:0] iot_req_ready;
  input wire [AXIS_PORTS-1:0] iof_req_write;
  input wire [AXIS_PORTS*TAG_W-1:0] iof_req_tag;
  input wire [AXIS_PORTS*LINE_W-1:0] iof_req_line;
  input wire [AXIS_PORTS*2*BEAT_W-1:0] iof_req_data;
  input wire [AXIS_PORTS*STRB_W-1:0] iof_req_strb;
  output wire [AXIS_PORTS-1:0] iot_ret_valid;
  input wire [AXIS_PORTS-1:0] iof_ret_ready;
  output wire iot_ret_write;
  output wire [TAG_W-1:0] iot_ret_tag;
  output wire iot_ret_beat;
  output wire [BEAT_W-1:0] iot_ret_data;
  output wire iot_ret_poison;
  output wire io_pass_valid;
  input wire pipe_io_ready;
  output wire [TRK_W-1:0] io_pass_trk;
  output wire [3:0] io_pass_type;
  output wire [LINE_W-1:0] io_pass_line;
  output wire [CORES-1:0] io_pass_xi_vec;
  output wire [3:0] io_pass_way;
  output wire io_pass_merge;
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_res_trk;
  input wire [3:0] pipe_res_code;
  input wire [3:0] pipe_res_way;
  input wire [CORES-1:0] pipe_res_xi_vec;
  input wire pipe_res_xi_kind;
  input wire pipe_res_vic_valid;
  input wire [LINE_W-1:0] pipe_res_vic_line;
  input wire [CORES-1:0] pipe_res_vic_vec;
  input wire pipe_dat_valid;
  input wire [2:0] pipe_dat_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_dat_trk;
  input wire pipe_dat_beat;
  input wire [BEAT_W-1:0] pipe_dat_data;
  input wire pipe_dat_poison;
  input wire pipe_tb_rd_en;
  input wire [2:0] pipe_tb_rd_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_tb_rd_trk;
  input wire pipe_tb_rd_beat;
  output wire [BEAT_W-1:0] io_tb_rd_data;
  output wire io_tb_rd_poison;
  output wire [BL2_BEAT_BYTES-1:0] io_tb_rd_strb;
  output wire io_rd_valid;
  input wire home_io_rd_ready;
  output wire [TRK_W-1:0] io_rd_trk;
  output wire [LINE_W-1:0] io_rd_line;
  input wire [IO_TRK-1:0] home_mrd_blocked;  // the tracker's read ID still owes late data
  input wire home_rdat_valid;
  input wire [2:0] home_rdat_class;
  input wire [BL2_TRK_ID_W-1:0] home_rdat_trk;
  input wire home_rdat_beat;
  input wire [BEAT_W-1:0] home_rdat_data;
  input wire home_rdat_poison;
  output wire home_wr_valid;
  input wire home_wr_ready;
  output wire [TRK_W-1:0] home_wr_trk;
  output wire [LINE_W-1:0] home_wr_line;
  output wire home_wr_beat;
  output wire [BEAT_W-1:0] home_wr_data;
  output wire home_wr_poison;
  input wire home_wr_done_valid;
  input wire [TRK_W-1:0] home_wr_done_trk;
  output wire io_xi_valid;
  input wire xi_job_ready_io;
  output wire [TRK_W-1:0] io_xi_trk;
  output wire [CORES-1:0] io_xi_vec;
  output wire io_xi_kind;
  output wire [LINE_W-1:0] io_xi_line;
  input wire xi_done_valid;
  input wire [2:0] xi_done_class;
  input wire [BL2_TRK_ID_W-1:0] xi_done_trk;
  output wire [IO_TRK-1:0] io_act_valid;
  output wire [IO_TRK*LINE_W-1:0] io_act_line;
  output wire [IO_TRK-1:0] io_vic_valid;
  output wire [IO_TRK*LINE_W-1:0] io_vic_line;
  output wire [IO_TRK-1:0] io_pin_valid;
  output wire [IO_TRK*4-1:0] io_pin_way;
  input wire freq_fab_on;
  input wire [IO_TRK-1:0] freq_io_busy;
  input wire [IO_TRK-1:0] freq_io_released;
  output wire io_fab_valid;
  output wire [TRK_W-1:0] io_fab_trk;
  output wire [2:0] io_fab_cmd;
  output wire [LINE_W-1:0] io_fab_line;
  output wire io_fab_first;
  output wire [IO_TRK-1:0] io_fab_done;
  input wire freq_io_go_valid;
  input wire [TRK_W-1:0] freq_io_go_trk;
  input wire freq_io_go_data;
  input wire freq_io_rej_valid;
  input wire [TRK_W-1:0] freq_io_rej_trk;
  input wire [1:0] freq_io_rej_kind;
  input wire [AXIS_PORTS-1:0] iof_req_win;
  output wire io_pass_win;
  output wire io_pass_owned;
  output wire [IO_TRK-1:0] io_claim_valid;
  input wire [BL2_STATE_W-1:0] pipe_res_state;
  output wire io_fab_local_im;  // the line is held here IM_MC_RO or IM_MC_RO_CH
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_reject_limit;
  output wire io_wb_valid;  // poisoned write-back of an owned write given up
  input wire io_wb_ready;
  output wire [LINE_W-1:0] io_wb_line;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;

  integer i;
  genvar gi;

  // TRACKER VIEWS
  // Only the bound checker reads the tracker states.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IO_TRK*4-1:0] trk_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IO_TRK-1:0] trk_want_pass;
  wire [IO_TRK-1:0] trk_want_mem_read;
  wire [IO_TRK-1:0] trk_want_xi;
  wire [IO_TRK-1:0] trk_want_drain;
  wire [IO_TRK-1:0] trk_want_mem_write;
  wire [IO_TRK-1:0] trk_write;
  wire [IO_TRK-1:0] trk_busy;
  wire [IO_TRK*LINE_W-1:0] trk_line;
  wire [IO_TRK*4-1:0] trk_ptype;
  wire [IO_TRK*CORES-1:0] trk_xi_vec;
  wire [IO_TRK-1:0] trk_xi_kind;
  wire [IO_TRK*PORT_W-1:0] trk_port;
  wire [IO_TRK*TAG_W-1:0] trk_tag;
  wire [IO_TRK*STRB_W-1:0] trk_strb;
  wire [IO_TRK-1:0] trk_merge;
  wire [IO_TRK-1:0] trk_err;
  wire [IO_TRK*4-1:0] trk_way;
  wire [IO_TRK-1:0] trk_vic_xi;
  wire [IO_TRK*LINE_W-1:0] trk_vic_line;
  wire [IO_TRK-1:0] trk_want_fab;
  wire [IO_TRK*3-1:0] trk_fab_cmd;
  wire [IO_TRK-1:0] trk_fab_first;
  wire [IO_TRK-1:0] trk_pass_merge;
  wire [IO_TRK-1:0] trk_win;
  wire [IO_TRK-1:0] trk_owned;
  wire [IO_TRK-1:0] trk_want_giveup;

  // ALLOCATION
  // A full-line write lands in the tracker buffer when it is accepted, so it waits for a cycle
  // in which neither P6 data nor memory data is written there.
  reg free_any;
  reg [TRK_W-1:0] free_idx;
  wire [AXIS_PORTS-1:0] port_grant;
  reg [PORT_W-1:0] port_sel;
  wire buf_free_now;
  wire alloc_fire;
  reg [LINE_W-1:0] alloc_line;
  reg alloc_write;
  reg [TAG_W-1:0] alloc_tag;
  reg [2*BEAT_W-1:0] alloc_data;
  reg [STRB_W-1:0] alloc_strb;
  reg [IO_TRK-1:0] alloc_dep;
  reg alloc_win;

  always @* begin
    free_any = 1'b0;
    free_idx = {TRK_W{1'b0}};
    for (i = IO_TRK - 1; i >= 0; i = i - 1) begin
      if (!trk_busy[i] && !home_mrd_blocked[i]) begin
        free_any = 1'b1;
        free_idx = i[TRK_W-1:0];
      end
    end
    port_sel = {PORT_W{1'b0}};
    alloc_line = iof_req_line[LINE_W-1:0];
    alloc_write = iof_req_write[0];
    alloc_tag = iof_req_tag[TAG_W-1:0];
    alloc_data = iof_req_data[2*BEAT_W-1:0];
    alloc_strb = iof_req_strb[STRB_W-1:0];
    for (i = 0; i < AXIS_PORTS; i = i + 1) begin
      if (port_grant[i]) begin
        port_sel = i[PORT_W-1:0];
        alloc_line = iof_req_line[i*LINE_W+:LINE_W];
        alloc_write = iof_req_write[i];
        alloc_tag = iof_req_tag[i*TAG_W+:TAG_W];
        alloc_data = iof_req_data[i*2*BEAT_W+:2*BEAT_W];
        alloc_strb = iof_req_strb[i*STRB_W+:STRB_W];
      end
    end
    for (i = 0; i < IO_TRK; i = i + 1) begin
      alloc_dep[i] = trk_busy[i] && (trk_line[i*LINE_W+:LINE_W] == alloc_line) &&
          (trk_win[i] == alloc_win);
    end
  end

  // WINDOW JOBS
  always @* begin
    alloc_win = iof_req_win[0];
    for (i = 0; i < AXIS_PORTS; i = i + 1) begin
      if (port_grant[i]) alloc_win = iof_req_win[i];
    end
  end

  bl2_rr_arb #(
      .N(AXIS_PORTS)
  ) u_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(iof_req_valid),
      .adv(alloc_fire),
      .grant(port_grant)
  );

  assign alloc_fire = free_any && (iof_req_valid != {AXIS_PORTS{1'b0}}) &&
      (!alloc_write || buf_free_now);
  assign iot_req_ready = port_grant & {AXIS_PORTS{alloc_fire}};

  // BUFFERS
  // Fabric data for the I/O trackers arrives on the memory return bus. A whole-line write
  // keeps none of its bytes, and its poison is dropped as well, because writing all 64 bytes
  // clears the poison of a line.
  wire dat_io = pipe_dat_valid && (pipe_dat_class == PC_IO) && ((pipe_dat_trk >> TRK_W) == 0);
  wire rdat_io = home_rdat_valid && (home_rdat_class == PC_IO) && ((home_rdat_trk >> TRK_W) == 0);
  wire [TRK_W-1:0] rdat_trk = home_rdat_trk[TRK_W-1:0];
  wire rdat_full = trk_write[rdat_trk] && !trk_merge[rdat_trk];
  wire tb_pipe_rd = pipe_tb_rd_en && (pipe_tb_rd_class == PC_IO) && ((pipe_tb_rd_trk >> TRK_W) == 0);
  wire hq_pop;
  wire [TRK_W-1:0] hq_trk;
  wire hq_beat;
  wire hq_poison;
  wire drain_rd;
  wire [TRK_W-1:0] drain_trk_q;
  wire drain_beat_q;
  wire [BEAT_W:0] buf_rdata;

  bl2_io_trk_buf #(
      .IO_TRK(IO_TRK),
      .STRB_W(STRB_W)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_fire(alloc_fire),
      .alloc_write(alloc_write),
      .alloc_idx(free_idx),
      .alloc_data(alloc_data),
      .trk_write(trk_write),
      .trk_strb(trk_strb),
      .dat_io(dat_io),
      .pipe_dat_trk(pipe_dat_trk[TRK_W-1:0]),
      .pipe_dat_beat(pipe_dat_beat),
      .pipe_dat_data(pipe_dat_data),
      .pipe_dat_poison(pipe_dat_poison),
      .rdat_io(rdat_io),
      .home_rdat_trk(rdat_trk),
      .home_rdat_beat(home_rdat_beat),
      .home_rdat_data(home_rdat_data),
      .home_rdat_poison(home_rdat_poison && !rdat_full),
      .hq_pop(hq_pop),
      .hq_trk(hq_trk),
      .hq_beat(hq_beat),
      .hq_poison(hq_poison),
      .buf_free_now(buf_free_now),
      .tb_pipe_rd(tb_pipe_rd),
      .pipe_tb_rd_trk(pipe_tb_rd_trk[TRK_W-1:0]),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .drain_rd(drain_rd),
      .drain_trk(drain_trk_q),
      .drain_beat(drain_beat_q),
      .buf_rdata(buf_rdata),
      .io_tb_rd_strb(io_tb_rd_strb)
  );

  assign io_tb_rd_data = buf_rdata[BEAT_W-1:0];
  assign io_tb_rd_poison = buf_rdata[BEAT_W];

  // A read that failed without data (meeting or reject limit) returns zero beats marked poisoned,
  // because its buffer may never have been written.
  reg drain_fail_q;
  wire [BEAT_W:0] drain_rdata = drain_fail_q ? {1'b1, {BEAT_W{1'b0}}} : buf_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_fail_q <= 1'b0;
    else drain_fail_q <= drain_rd && trk_err[drain_trk_q] && !trk_write[drain_trk_q];
  end

  // PASS REQUESTS
  wire [IO_TRK-1:0] pass_grant;
  reg [TRK_W-1:0] pass_idx;
  wire pass_fire = io_pass_valid && pipe_io_ready;

  always @* begin
    pass_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      if (pass_grant[i]) pass_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_pass_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(trk_want_pass),
      .adv(pass_fire),
      .grant(pass_grant)
  );

  // The fields are taken by an AND-OR over the one-hot grant, because the line goes on to every
  // hold compare of the pipeline arbiter. Tracker 0 is taken while none asks, as the encoded
  // index gives.
  wire [IO_TRK-1:0] pass_pick = pass_grant |
      {{(IO_TRK - 1) {1'b0}}, (trk_want_pass == {IO_TRK{1'b0}})};
  reg [3:0] pick_type;
  reg [LINE_W-1:0] pick_line;
  reg [CORES-1:0] pick_xi_vec;
  reg [3:0] pick_way;
  reg pick_merge;
  reg pick_win;
  reg pick_owned;

  always @* begin
    pick_type = 4'd0;
    pick_line = {LINE_W{1'b0}};
    pick_xi_vec = {CORES{1'b0}};
    pick_way = 4'd0;
    pick_merge = 1'b0;
    pick_win = 1'b0;
    pick_owned = 1'b0;
    for (i = 0; i < IO_TRK; i = i + 1) begin
      if (pass_pick[i]) begin
        pick_type = pick_type | trk_ptype[i*4+:4];
        pick_line = pick_line | trk_line[i*LINE_W+:LINE_W];
        pick_xi_vec = pick_xi_vec | trk_xi_vec[i*CORES+:CORES];
        pick_way = pick_way | trk_way[i*4+:4];
        pick_merge = pick_merge | trk_pass_merge[i];
        pick_win = pick_win | trk_win[i];
        pick_owned = pick_owned | trk_owned[i];
      end
    end
  end

  assign io_pass_valid = (trk_want_pass != {IO_TRK{1'b0}});
  assign io_pass_trk = pass_idx;
  assign io_pass_type = pick_type;
  assign io_pass_line = pick_line;
  assign io_pass_xi_vec = pick_xi_vec;
  assign io_pass_way = pick_way;
  assign io_pass_merge = pick_merge;
  assign io_pass_win = pick_win;
  assign io_pass_owned = pick_owned;

  // FABRIC REQUESTS
  wire [IO_TRK-1:0] fab_grant;
  reg [IO_TRK-1:0] fab_local_im_q;  // last result was RC_FABRIC on IM_MC_RO*
  reg [TRK_W-1:0] fab_idx;

  always @* begin
    fab_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      if (fab_grant[i]) fab_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_fab_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(trk_want_fab),
      .adv(io_fab_valid),
      .grant(fab_grant)
  );

  assign io_fab_valid = (trk_want_fab != {IO_TRK{1'b0}});
  assign io_fab_trk = fab_idx;
  assign io_fab_cmd = trk_fab_cmd[fab_idx*3+:3];
  assign io_fab_line = trk_line[fab_idx*LINE_W+:LINE_W];
  assign io_fab_first = trk_fab_first[fab_idx];
  assign io_fab_local_im = fab_local_im_q[fab_idx];

  // MEMORY READS
  wire [IO_TRK-1:0] mrd_grant;
  reg [TRK_W-1:0] mrd_idx;

  always @* begin
    mrd_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      if (mrd_grant[i]) mrd_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_mrd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(trk_want_mem_read),
      .adv(io_rd_valid && home_io_rd_ready),
      .grant(mrd_grant)
  );

  assign io_rd_valid = (trk_want_mem_read != {IO_TRK{1'b0}});
  assign io_rd_trk = mrd_idx;
  assign io_rd_line = trk_line[mrd_idx*LINE_W+:LINE_W];

  // XI JOBS
  wire [IO_TRK-1:0] xi_grant;
  reg [TRK_W-1:0] xi_idx;

  always @* begin
    xi_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      if (xi_grant[i]) xi_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_xi_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(trk_want_xi),
      .adv(io_xi_valid && xi_job_ready_io),
      .grant(xi_grant)
  );

  assign io_xi_valid = (trk_want_xi != {IO_TRK{1'b0}});
  assign io_xi_trk = xi_idx;
  assign io_xi_vec = trk_xi_vec[xi_idx*CORES+:CORES];
  assign io_xi_kind = trk_xi_kind[xi_idx];
  assign io_xi_line = trk_vic_xi[xi_idx] ? trk_vic_line[xi_idx*LINE_W+:LINE_W] :
      trk_line[xi_idx*LINE_W+:LINE_W];

  // DRAIN TO MEMORY OR TO THE FRONT
  wire drain_start;
  wire [TRK_W-1:0] drain_idx;
  wire drain_mem_q;
  wire drain_done;
  wire ret_last;
  wire [TRK_W-1:0] ret_trk;

  bl2_io_trk_drain #(
      .IO_TRK(IO_TRK),
      .AXIS_PORTS(AXIS_PORTS),
      .PORT_W(PORT_W),
      .TAG_W(TAG_W)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .trk_want_drain(trk_want_drain),
      .trk_want_mem_write(trk_want_mem_write),
      .trk_write(trk_write),
      .trk_err(trk_err),
      .trk_port(trk_port),
      .trk_tag(trk_tag),
      .trk_line(trk_line),
      .tb_pipe_rd(tb_pipe_rd),
      .buf_rdata(drain_rdata),
      .drain_rd(drain_rd),
      .drain_trk_q(drain_trk_q),
      .drain_beat_q(drain_beat_q),
      .drain_start(drain_start),
      .drain_idx(drain_idx),
      .drain_mem_q(drain_mem_q),
      .drain_done(drain_done),
      .iot_ret_valid(iot_ret_valid),
      .iof_ret_ready(iof_ret_ready),
      .iot_ret_write(iot_ret_write),
      .iot_ret_tag(iot_ret_tag),
      .iot_ret_beat(iot_ret_beat),
      .iot_ret_data(iot_ret_data),
      .iot_ret_poison(iot_ret_poison),
      .home_wr_valid(home_wr_valid),
      .home_wr_ready(home_wr_ready),
      .home_wr_trk(home_wr_trk),
      .home_wr_line(home_wr_line),
      .home_wr_beat(home_wr_beat),
      .home_wr_data(home_wr_data),
      .home_wr_poison(home_wr_poison),
      .ret_last(ret_last),
      .ret_trk(ret_trk)
  );

  // PASS RESULTS
  wire res_io = pipe_res_valid && (pipe_res_class == PC_IO) && ((pipe_res_trk >> TRK_W) == 0);
  wire xi_done_io = xi_done_valid && (xi_done_class == PC_IO) && ((xi_done_trk >> TRK_W) == 0);

  // LOCAL IM HIT
  // Every result of a tracker rewrites its flag, so that a broadcast after a miss, or after a
  // retry whose new lookup found the copy gone, enters as Miss.
  wire res_im_mc = (pipe_res_code == RC_FABRIC) &&
      ((pipe_res_state == DS_IM_MC_RO) || (pipe_res_state == DS_IM_MC_RO_CH));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_local_im_q <= {IO_TRK{1'b0}};
    end else if (res_io) begin
      fab_local_im_q[pipe_res_trk[TRK_W-1:0]] <= res_im_mc;
    end
  end

  // GIVE-UP WRITE-BACK
  reg [TRK_W-1:0] giveup_idx;

  always @* begin
    giveup_idx = {TRK_W{1'b0}};
    for (i = IO_TRK - 1; i >= 0; i = i - 1) begin
      if (trk_want_giveup[i]) giveup_idx = i[TRK_W-1:0];
    end
  end

  // HOME OF EACH LINE
  reg [IO_TRK-1:0] trk_home_local;
  reg [BL2_PA_W+17:0] home_pa;  // any shift stays inside
  reg [1:0] home_idx;

  always @* begin
    for (i = 0; i < IO_TRK; i = i + 1) begin
      home_pa = {18'd0, trk_line[i*LINE_W+:LINE_W], {BL2_LINE_OFF_W{1'b0}}};
      home_idx = home_pa[{1'b0, ras_home_shift}+:2];
      trk_home_local[i] = (FABRIC == 0) || (ras_home_map[home_idx*BL2_DIE_W+:BL2_DIE_W] == die_id);
    end
  end

  assign io_wb_valid = (trk_want_giveup != {IO_TRK{1'b0}});
  assign io_wb_line = trk_line[giveup_idx*LINE_W+:LINE_W];

  // TRACKERS
  generate
    for (gi = 0; gi < IO_TRK; gi = gi + 1) begin : g_trk
      bl2_io_trk_entry #(
          .CORES(CORES),
          .IO_TRK(IO_TRK),
          .PORT_W(PORT_W),
          .TAG_W(TAG_W),
          .STRB_W(STRB_W)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_me(alloc_fire && (free_idx == gi)),
          .alloc_write(alloc_write),
          .alloc_strb(alloc_strb),
          .alloc_line(alloc_line),
          .alloc_dep(alloc_dep),
          .alloc_port(port_sel),
          .alloc_tag(alloc_tag),
          .trk_busy(trk_busy),
          .res_me(res_io && (pipe_res_trk[TRK_W-1:0] == gi)),
          .res_code(pipe_res_code),
          .res_way(pipe_res_way),
          .res_xi_vec(pipe_res_xi_vec),
          .res_xi_kind(pipe_res_xi_kind),
          .res_vic_valid(pipe_res_vic_valid),
          .res_vic_line(pipe_res_vic_line),
          .res_vic_vec(pipe_res_vic_vec),
          .dat_me(dat_io && (pipe_dat_trk[TRK_W-1:0] == gi)),
          .dat_beat(pipe_dat_beat),
          .dat_poison(pipe_dat_poison),
          .hq_me(hq_pop && (hq_trk == gi)),
          .hq_beat(hq_beat),
          .hq_poison(hq_poison),
          .pass_me(pass_fire && (pass_idx == gi)),
          .xi_me(io_xi_valid && xi_job_ready_io && (xi_idx == gi)),
          .xi_done_me(xi_done_io && (xi_done_trk[TRK_W-1:0] == gi)),
          .mrd_me(io_rd_valid && home_io_rd_ready && (mrd_idx == gi)),
          .drain_me(drain_start && (drain_idx == gi)),
          .drain_mem_done_me(drain_mem_q && drain_done && (drain_trk_q == gi)),
          .ret_last_me(ret_last && (ret_trk == gi)),
          .wr_done_me(home_wr_done_valid && (home_wr_done_trk == gi)),
          .state(trk_state[gi*4+:4]),
          .want_pass(trk_want_pass[gi]),
          .want_mem_read(trk_want_mem_read[gi]),
          .want_xi(trk_want_xi[gi]),
          .want_drain(trk_want_drain[gi]),
          .want_mem_write(trk_want_mem_write[gi]),
          .write(trk_write[gi]),
          .busy(trk_busy[gi]),
          .line(trk_line[gi*LINE_W+:LINE_W]),
          .ptype(trk_ptype[gi*4+:4]),
          .xi_vec(trk_xi_vec[gi*CORES+:CORES]),
          .xi_kind(trk_xi_kind[gi]),
          .port(trk_port[gi*PORT_W+:PORT_W]),
          .tag(trk_tag[gi*TAG_W+:TAG_W]),
          .strb(trk_strb[gi*STRB_W+:STRB_W]),
          .merge(trk_merge[gi]),
          .err(trk_err[gi]),
          .way(trk_way[gi*4+:4]),
          .vic_xi(trk_vic_xi[gi]),
          .vic_line(trk_vic_line[gi*LINE_W+:LINE_W]),
          .act(io_act_valid[gi]),
          .vic(io_vic_valid[gi]),
          .pin(io_pin_valid[gi]),
          .fab_on(freq_fab_on),
          .fab_busy(freq_io_busy[gi]),
          .fab_released(freq_io_released[gi]),
          .fab_me(io_fab_valid && (fab_idx == gi)),
          .go_me(freq_io_go_valid && (freq_io_go_trk == gi)),
          .go_data(freq_io_go_data),
          .rej_me(freq_io_rej_valid && (freq_io_rej_trk == gi)),
          .rej_kind(freq_io_rej_kind),
          .want_fab(trk_want_fab[gi]),
          .fab_cmd(trk_fab_cmd[gi*3+:3]),
          .fab_first(trk_fab_first[gi]),
          .fab_done(io_fab_done[gi]),
          .pass_merge(trk_pass_merge[gi]),
          .alloc_win(alloc_win),
          .claim(io_claim_valid[gi]),
          .win(trk_win[gi]),
          .owned(trk_owned[gi]),
          .ras_reject_limit(ras_reject_limit),
          .want_giveup(trk_want_giveup[gi]),
          .giveup_me(io_wb_ready && (giveup_idx == gi)),
          .home_local(trk_home_local[gi])
      );

      assign io_act_line[gi*LINE_W+:LINE_W] = trk_line[gi*LINE_W+:LINE_W];
      assign io_vic_line[gi*LINE_W+:LINE_W] = trk_vic_line[gi*LINE_W+:LINE_W];
      assign io_pin_way[gi*4+:4] = trk_way[gi*4+:4];
    end
  endgenerate

endmodule
