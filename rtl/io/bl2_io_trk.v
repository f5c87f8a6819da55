// Per-slice I/O trackers that carry DMA line reads and writes through the pipe
module bl2_io_trk #(
    parameter integer SLICE_ID = 0,
    parameter integer CORES = 16,
    parameter integer IO_TRK = 8,
    parameter integer AXIS_PORTS = 1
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
    io_pin_way
);

`include "bl2_defs.vh"
`include "bl2_pass.vh"
`include "bl2_cmd.vh"

  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer TRK_W = $clog2(IO_TRK);
  localparam integer PORT_W = (AXIS_PORTS > 1) ? $clog2(AXIS_PORTS) : 1;
  localparam integer TAG_W = 5;  // front tag, read order slot or write burst
  localparam integer STRB_W = 2 * BL2_BEAT_BYTES;
  localparam integer HQ_W = TRK_W + 1 + BEAT_W + 1;
  localparam integer OQ_W = 1 + PORT_W + TAG_W + TRK_W + LINE_W + 1 + BEAT_W + 1;

  localparam [3:0] T_FREE = 4'd0;
  localparam [3:0] T_ORDER = 4'd1;  // waits for older trackers on the same line
  localparam [3:0] T_PASS = 4'd2;
  localparam [3:0] T_RESULT = 4'd3;
  localparam [3:0] T_DATA = 4'd4;  // hit data from P6 or memory data arriving
  localparam [3:0] T_MEMRD = 4'd5;
  localparam [3:0] T_XI = 4'd6;
  localparam [3:0] T_XIWAIT = 4'd7;
  localparam [3:0] T_MEMWR = 4'd8;
  localparam [3:0] T_DRAIN = 4'd9;  // buffer being read out
  localparam [3:0] T_WRWAIT = 4'd10;
  localparam [3:0] T_RET = 4'd11;  // read data or write done to return to the front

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
  output reg [BL2_BEAT_BYTES-1:0] io_tb_rd_strb;
  output wire io_rd_valid;
  input wire home_io_rd_ready;
  output wire [TRK_W-1:0] io_rd_trk;
  output wire [LINE_W-1:0] io_rd_line;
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

  integer i;
  genvar gi;

  // TRACKER VIEWS
  wire [IO_TRK*4-1:0] trk_state;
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

  always @* begin
    free_any = 1'b0;
    free_idx = {TRK_W{1'b0}};
    for (i = IO_TRK - 1; i >= 0; i = i - 1) begin
      if (!trk_busy[i]) begin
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
      alloc_dep[i] = trk_busy[i] && (trk_line[i*LINE_W+:LINE_W] == alloc_line);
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

  // PIPE DATA AND MEMORY DATA INTO THE BUFFERS
  // P6 data has no backpressure and takes its beat buffer first; memory data queues behind it.
  wire dat_io = pipe_dat_valid && (pipe_dat_class == PC_IO) && ((pipe_dat_trk >> TRK_W) == 0);
  wire rdat_io = home_rdat_valid && (home_rdat_class == PC_IO) && ((home_rdat_trk >> TRK_W) == 0);
  wire [HQ_W-1:0] hq_head;
  wire hq_empty;
  wire hq_beat = hq_head[BEAT_W+1];
  wire [TRK_W-1:0] hq_trk = hq_head[BEAT_W+2+:TRK_W];
  wire hq_pop = !hq_empty && !(dat_io && (pipe_dat_beat == hq_beat));

  assign buf_free_now = !dat_io && !hq_pop;

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire hq_full_unused;
  wire [2:0] hq_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(HQ_W)
  ) u_hq (
      .clk(clk),
      .rst_n(rst_n),
      .push(rdat_io),
      .wdata({home_rdat_trk[TRK_W-1:0], home_rdat_beat, home_rdat_poison, home_rdat_data}),
      .pop(hq_pop),
      .rdata(hq_head),
      .full(hq_full_unused),
      .empty(hq_empty),
      .count(hq_count_unused)
  );

  // A write buffer holds the DMA bytes from allocation on. Memory data of a write that missed
  // fills only the bytes whose strobe is clear, and P6 data of a write only reports poison.
  localparam integer LANES = BL2_BEAT_BYTES;

  wire hq_write = trk_write[hq_trk];
  wire dat_write = trk_write[pipe_dat_trk[TRK_W-1:0]];
  wire [LANES-1:0] hq_keep = trk_strb[hq_trk*STRB_W+hq_beat*LANES+:LANES];
  reg [1:0] buf_we;
  reg [LANES-1:0] buf_lanes0;
  reg [LANES-1:0] buf_lanes1;
  reg [TRK_W-1:0] buf_waddr0;
  reg [TRK_W-1:0] buf_waddr1;
  reg [BEAT_W:0] buf_wdata0;
  reg [BEAT_W:0] buf_wdata1;

  always @* begin
    buf_we = 2'b00;
    buf_lanes0 = {LANES{1'b1}};
    buf_lanes1 = {LANES{1'b1}};
    buf_waddr0 = free_idx;
    buf_waddr1 = free_idx;
    buf_wdata0 = {1'b0, alloc_data[BEAT_W-1:0]};
    buf_wdata1 = {1'b0, alloc_data[2*BEAT_W-1:BEAT_W]};
    if (alloc_fire && alloc_write) buf_we = 2'b11;
    if (hq_pop) begin
      buf_we[hq_beat] = 1'b1;
      if (hq_beat) begin
        buf_waddr1 = hq_trk;
        buf_wdata1 = hq_head[BEAT_W:0];
        if (hq_write) buf_lanes1 = ~hq_keep;
      end else begin
        buf_waddr0 = hq_trk;
        buf_wdata0 = hq_head[BEAT_W:0];
        if (hq_write) buf_lanes0 = ~hq_keep;
      end
    end
    if (dat_io && !dat_write) begin
      buf_we[pipe_dat_beat] = 1'b1;
      if (pipe_dat_beat) begin
        buf_waddr1 = pipe_dat_trk[TRK_W-1:0];
        buf_wdata1 = {pipe_dat_poison, pipe_dat_data};
        buf_lanes1 = {LANES{1'b1}};
      end else begin
        buf_waddr0 = pipe_dat_trk[TRK_W-1:0];
        buf_wdata0 = {pipe_dat_poison, pipe_dat_data};
        buf_lanes0 = {LANES{1'b1}};
      end
    end
  end

  // BUFFER READS
  // The pipe reads with a fixed one-cycle latency, so the drain reads only in other cycles.
  wire tb_pipe_rd = pipe_tb_rd_en && (pipe_tb_rd_class == PC_IO) && ((pipe_tb_rd_trk >> TRK_W) == 0);
  wire drain_rd;
  reg drain_beat_q;
  reg [TRK_W-1:0] drain_trk_q;
  wire [TRK_W-1:0] buf_raddr = tb_pipe_rd ? pipe_tb_rd_trk[TRK_W-1:0] : drain_trk_q;
  wire buf_rbeat = tb_pipe_rd ? pipe_tb_rd_beat : drain_beat_q;
  wire [BEAT_W:0] buf_rdata0;
  wire [BEAT_W:0] buf_rdata1;
  wire buf_re0 = (tb_pipe_rd || drain_rd) && !buf_rbeat;
  wire buf_re1 = (tb_pipe_rd || drain_rd) && buf_rbeat;
  reg rbeat_q;

  // One RAM per byte lane and beat gives the byte writes, and one more holds the poison bits.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bl2_ram_1r1w #(
          .DEPTH(IO_TRK),
          .WIDTH(8)
      ) u_buf0 (
          .clk(clk),
          .re(buf_re0),
          .raddr(buf_raddr),
          .rdata(buf_rdata0[lane*8+:8]),
          .we(buf_we[0] && buf_lanes0[lane]),
          .waddr(buf_waddr0),
          .wdata(buf_wdata0[lane*8+:8])
      );

      bl2_ram_1r1w #(
          .DEPTH(IO_TRK),
          .WIDTH(8)
      ) u_buf1 (
          .clk(clk),
          .re(buf_re1),
          .raddr(buf_raddr),
          .rdata(buf_rdata1[lane*8+:8]),
          .we(buf_we[1] && buf_lanes1[lane]),
          .waddr(buf_waddr1),
          .wdata(buf_wdata1[lane*8+:8])
      );
    end
  endgenerate

  bl2_ram_1r1w #(
      .DEPTH(IO_TRK),
      .WIDTH(1)
  ) u_poison0 (
      .clk(clk),
      .re(buf_re0),
      .raddr(buf_raddr),
      .rdata(buf_rdata0[BEAT_W]),
      .we(buf_we[0]),
      .waddr(buf_waddr0),
      .wdata(buf_wdata0[BEAT_W])
  );

  bl2_ram_1r1w #(
      .DEPTH(IO_TRK),
      .WIDTH(1)
  ) u_poison1 (
      .clk(clk),
      .re(buf_re1),
      .raddr(buf_raddr),
      .rdata(buf_rdata1[BEAT_W]),
      .we(buf_we[1]),
      .waddr(buf_waddr1),
      .wdata(buf_wdata1[BEAT_W])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbeat_q <= 1'b0;
      io_tb_rd_strb <= {LANES{1'b0}};
    end else begin
      rbeat_q <= buf_rbeat;
      if (tb_pipe_rd) io_tb_rd_strb <= trk_strb[buf_raddr*STRB_W+buf_rbeat*LANES+:LANES];
    end
  end

  wire [BEAT_W:0] buf_rdata = rbeat_q ? buf_rdata1 : buf_rdata0;

  assign io_tb_rd_data = buf_rdata[BEAT_W-1:0];
  assign io_tb_rd_poison = buf_rdata[BEAT_W];

  // PASS REQUESTS
  reg [IO_TRK-1:0] pass_req;
  wire [IO_TRK-1:0] pass_grant;
  reg [TRK_W-1:0] pass_idx;
  wire pass_fire = io_pass_valid && pipe_io_ready;

  always @* begin
    pass_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      pass_req[i] = (trk_state[i*4+:4] == T_PASS);
      if (pass_grant[i]) pass_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_pass_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pass_req),
      .adv(pass_fire),
      .grant(pass_grant)
  );

  assign io_pass_valid = (pass_req != {IO_TRK{1'b0}});
  assign io_pass_trk = pass_idx;
  assign io_pass_type = trk_ptype[pass_idx*4+:4];
  assign io_pass_line = trk_line[pass_idx*LINE_W+:LINE_W];
  assign io_pass_xi_vec = trk_xi_vec[pass_idx*CORES+:CORES];
  assign io_pass_way = trk_way[pass_idx*4+:4];
  assign io_pass_merge = trk_merge[pass_idx];

  // MEMORY READS
  reg [IO_TRK-1:0] mrd_req;
  wire [IO_TRK-1:0] mrd_grant;
  reg [TRK_W-1:0] mrd_idx;

  always @* begin
    mrd_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      mrd_req[i] = (trk_state[i*4+:4] == T_MEMRD);
      if (mrd_grant[i]) mrd_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_mrd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(mrd_req),
      .adv(io_rd_valid && home_io_rd_ready),
      .grant(mrd_grant)
  );

  assign io_rd_valid = (mrd_req != {IO_TRK{1'b0}});
  assign io_rd_trk = mrd_idx;
  assign io_rd_line = trk_line[mrd_idx*LINE_W+:LINE_W];

  // XI JOBS
  reg [IO_TRK-1:0] xi_req;
  wire [IO_TRK-1:0] xi_grant;
  reg [TRK_W-1:0] xi_idx;

  always @* begin
    xi_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      xi_req[i] = (trk_state[i*4+:4] == T_XI);
      if (xi_grant[i]) xi_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_xi_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(xi_req),
      .adv(io_xi_valid && xi_job_ready_io),
      .grant(xi_grant)
  );

  assign io_xi_valid = (xi_req != {IO_TRK{1'b0}});
  assign io_xi_trk = xi_idx;
  assign io_xi_vec = trk_xi_vec[xi_idx*CORES+:CORES];
  assign io_xi_kind = trk_xi_kind[xi_idx];
  assign io_xi_line = trk_vic_xi[xi_idx] ? trk_vic_line[xi_idx*LINE_W+:LINE_W] :
      trk_line[xi_idx*LINE_W+:LINE_W];

  // DRAIN TO MEMORY OR TO THE FRONT
  // One tracker at a time has its buffer read out, either as a memory write of a missed DMA
  // write or as read data for the front. A write done needs no data and takes one entry.
  reg [IO_TRK-1:0] drain_req;
  wire [IO_TRK-1:0] drain_grant;
  reg [TRK_W-1:0] drain_idx;
  reg drain_busy_q;
  reg drain_mem_q;  // memory write, else return to the front
  reg drain_nodata_q;
  wire [2:0] oq_count;
  wire oq_empty;
  wire [OQ_W-1:0] oq_head;
  reg drain_inflight_q;
  reg drain_inflight_beat_q;
  wire oq_room = (oq_count + {2'b00, drain_inflight_q}) < 3'd3;
  wire drain_start = !drain_busy_q && (drain_req != {IO_TRK{1'b0}});
  wire drain_nodata_push = drain_busy_q && drain_nodata_q && oq_room && !drain_inflight_q;

  assign drain_rd = drain_busy_q && !drain_nodata_q && oq_room && !tb_pipe_rd;

  always @* begin
    drain_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      drain_req[i] = (trk_state[i*4+:4] == T_MEMWR) || (trk_state[i*4+:4] == T_RET);
      if (drain_grant[i]) drain_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_drain_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(drain_req),
      .adv(drain_start),
      .grant(drain_grant)
  );

  wire drain_done = (drain_rd && drain_beat_q) || drain_nodata_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy_q <= 1'b0;
      drain_mem_q <= 1'b0;
      drain_nodata_q <= 1'b0;
      drain_trk_q <= {TRK_W{1'b0}};
      drain_beat_q <= 1'b0;
      drain_inflight_q <= 1'b0;
      drain_inflight_beat_q <= 1'b0;
    end else begin
      drain_inflight_q <= drain_rd;
      drain_inflight_beat_q <= drain_beat_q;
      if (drain_start) begin
        drain_busy_q <= 1'b1;
        drain_trk_q <= drain_idx;
        drain_beat_q <= 1'b0;
        drain_mem_q <= (trk_state[drain_idx*4+:4] == T_MEMWR);
        drain_nodata_q <= (trk_state[drain_idx*4+:4] == T_RET) && trk_write[drain_idx];
      end else if (drain_done) begin
        drain_busy_q <= 1'b0;
        drain_beat_q <= 1'b0;
      end else if (drain_rd) begin
        drain_beat_q <= 1'b1;
      end
    end
  end

  wire [OQ_W-1:0] oq_in = {
    drain_mem_q,
    trk_port[drain_trk_q*PORT_W+:PORT_W],
    trk_tag[drain_trk_q*TAG_W+:TAG_W],
    drain_trk_q,
    trk_line[drain_trk_q*LINE_W+:LINE_W],
    drain_nodata_push ? 1'b0 : drain_inflight_beat_q,
    drain_nodata_push ? {trk_err[drain_trk_q], {BEAT_W{1'b0}}} : buf_rdata
  };

  wire oq_mem = oq_head[OQ_W-1];
  wire [PORT_W-1:0] oq_port = oq_head[OQ_W-2-:PORT_W];
  reg oq_port_ready;

  always @* begin
    oq_port_ready = 1'b0;
    for (i = 0; i < AXIS_PORTS; i = i + 1) begin
      if (oq_port == i[PORT_W-1:0]) oq_port_ready = iof_ret_ready[i];
    end
  end

  wire oq_pop = !oq_empty && (oq_mem ? home_wr_ready : oq_port_ready);

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire oq_full_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(OQ_W)
  ) u_oq (
      .clk(clk),
      .rst_n(rst_n),
      .push(drain_inflight_q || drain_nodata_push),
      .wdata(oq_in),
      .pop(oq_pop),
      .rdata(oq_head),
      .full(oq_full_unused),
      .empty(oq_empty),
      .count(oq_count)
  );

  generate
    for (gi = 0; gi < AXIS_PORTS; gi = gi + 1) begin : g_ret
      assign iot_ret_valid[gi] = !oq_empty && !oq_mem && (oq_port == gi);
    end
  endgenerate

  assign iot_ret_write = trk_write[oq_head[BEAT_W+2+LINE_W+:TRK_W]];
  assign iot_ret_tag = oq_head[BEAT_W+2+LINE_W+TRK_W+:TAG_W];
  assign iot_ret_beat = oq_head[BEAT_W+1];
  assign iot_ret_poison = oq_head[BEAT_W];
  assign iot_ret_data = oq_head[BEAT_W-1:0];

  assign home_wr_valid = !oq_empty && oq_mem;
  assign home_wr_trk = oq_head[BEAT_W+2+LINE_W+:TRK_W];
  assign home_wr_line = oq_head[BEAT_W+2+:LINE_W];
  assign home_wr_beat = oq_head[BEAT_W+1];
  assign home_wr_poison = oq_head[BEAT_W];
  assign home_wr_data = oq_head[BEAT_W-1:0];

  wire ret_pop = oq_pop && !oq_mem;
  wire [TRK_W-1:0] ret_trk = oq_head[BEAT_W+2+LINE_W+:TRK_W];
  wire ret_last = ret_pop && (trk_write[ret_trk] || oq_head[BEAT_W+1]);

  // PASS RESULTS
  wire res_io = pipe_res_valid && (pipe_res_class == PC_IO) && ((pipe_res_trk >> TRK_W) == 0);
  wire xi_done_io = xi_done_valid && (xi_done_class == PC_IO) && ((xi_done_trk >> TRK_W) == 0);

  // TRACKERS
  generate
    for (gi = 0; gi < IO_TRK; gi = gi + 1) begin : g_trk
      reg [3:0] state_q;
      reg write_q;
      reg merge_q;  // write with strobe holes
      reg [STRB_W-1:0] strb_q;
      reg err_q;  // answered SLVERR
      reg [LINE_W-1:0] line_q;
      reg [3:0] ptype_q;
      reg [IO_TRK-1:0] dep_q;
      reg [1:0] beats_q;
      reg [CORES-1:0] xi_vec_q;
      reg xi_kind_q;
      reg vic_xi_q;  // XI job for the victim of a write that missed
      reg vic_q;
      reg [LINE_W-1:0] vic_line_q;
      reg [PORT_W-1:0] port_q;
      reg [TAG_W-1:0] tag_q;
      reg act_q;
      reg pin_q;
      reg [3:0] way_q;
      wire alloc_me = alloc_fire && (free_idx == gi);
      wire res_me = res_io && (pipe_res_trk[TRK_W-1:0] == gi);
      wire dat_me = dat_io && (pipe_dat_trk[TRK_W-1:0] == gi);
      wire hq_me = hq_pop && (hq_trk == gi);
      wire [1:0] beats_next = beats_q |
          ({1'b0, dat_me && !pipe_dat_beat} | {dat_me && pipe_dat_beat, 1'b0}) |
          ({1'b0, hq_me && !hq_beat} | {hq_me && hq_beat, 1'b0});
      wire last_ret = ret_last && (ret_trk == gi);
      wire vic_has_copies = pipe_res_vic_valid && (pipe_res_vic_vec != {CORES{1'b0}});
      wire lookup = (ptype_q == PT_IO_READ) || (ptype_q == PT_IO_WRITE);
      wire poison_in = (dat_me && pipe_dat_poison) || (hq_me && hq_head[BEAT_W]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= T_FREE;
          write_q <= 1'b0;
          merge_q <= 1'b0;
          strb_q <= {STRB_W{1'b0}};
          err_q <= 1'b0;
          line_q <= {LINE_W{1'b0}};
          ptype_q <= PT_IO_READ;
          dep_q <= {IO_TRK{1'b0}};
          beats_q <= 2'b00;
          xi_vec_q <= {CORES{1'b0}};
          xi_kind_q <= XI_INV;
          vic_xi_q <= 1'b0;
          vic_q <= 1'b0;
          vic_line_q <= {LINE_W{1'b0}};
          port_q <= {PORT_W{1'b0}};
          tag_q <= {TAG_W{1'b0}};
          act_q <= 1'b0;
          pin_q <= 1'b0;
          way_q <= 4'd0;
        end else begin
          dep_q <= dep_q & trk_busy;
          beats_q <= beats_next;
          if (write_q && poison_in) err_q <= 1'b1;

          case (state_q)
            T_FREE: begin
              if (alloc_me) begin
                state_q <= T_ORDER;
                write_q <= alloc_write;
                merge_q <= alloc_write && (alloc_strb != {STRB_W{1'b1}});
                strb_q <= alloc_write ? alloc_strb : {STRB_W{1'b0}};
                err_q <= 1'b0;
                line_q <= alloc_line;
                ptype_q <= alloc_write ? PT_IO_WRITE : PT_IO_READ;
                dep_q <= alloc_dep;
                beats_q <= 2'b00;
                xi_vec_q <= {CORES{1'b0}};
                vic_xi_q <= 1'b0;
                vic_q <= 1'b0;
                port_q <= port_sel;
                tag_q <= alloc_tag;
                act_q <= 1'b0;
                pin_q <= 1'b0;
              end
            end
            T_ORDER: begin
              if ((dep_q & trk_busy) == {IO_TRK{1'b0}}) state_q <= T_PASS;
            end
            T_PASS: begin
              if (pass_fire && (pass_idx == gi)) state_q <= T_RESULT;
            end
            T_RESULT: begin
              if (res_me) begin
                // A lookup that met another tracker holds nothing and claims nothing, so that
                // a tracker of another class that holds the line is not refused in turn. The
                // set hold at P0 makes a claim taken at the result visible to every later pass.
                act_q <= !((pipe_res_code == RC_CONFLICT) && lookup);
                case (pipe_res_code)
                  RC_DONE, RC_GRANT, RC_POISON: begin
                    // a merge reports the poison of both array beats on the data port
                    state_q <= (!write_q || merge_q) ? T_DATA : T_RET;
                  end
                  RC_FILLED: begin
                    state_q <= T_RET;
                  end
                  RC_MISS: begin
                    if (!write_q) begin
                      state_q <= T_MEMRD;
                    end else if (!merge_q) begin
                      state_q <= T_MEMWR;
                    end else begin
                      // allocate as a fetch miss does, with the victim protected until the fill
                      ptype_q <= PT_FILL;
                      pin_q <= 1'b1;
                      way_q <= pipe_res_way;
                      vic_q <= pipe_res_vic_valid;
                      vic_line_q <= pipe_res_vic_line;
                      xi_vec_q <= pipe_res_vic_vec;
                      xi_kind_q <= XI_INV;
                      vic_xi_q <= vic_has_copies;
                      state_q <= vic_has_copies ? T_XI : T_MEMRD;
                    end
                  end
                  RC_FABRIC: begin
                    // No fabric requester is built, so a partial write to a line that other
                    // dies may hold is refused rather than written over.
                    if (!write_q) begin
                      state_q <= T_MEMRD;
                    end else if (!merge_q) begin
                      state_q <= T_MEMWR;
                    end else begin
                      err_q <= 1'b1;
                      state_q <= T_RET;
                    end
                  end
                  RC_XI: begin
                    pin_q <= 1'b1;
                    way_q <= pipe_res_way;
                    xi_vec_q <= pipe_res_xi_vec;
                    xi_kind_q <= pipe_res_xi_kind;
                    vic_xi_q <= 1'b0;
                    state_q <= T_XI;
                  end
                  RC_NO_WAY, RC_TAG_ERROR: begin
                    // a victim way lost before the fill is given up, and the lookup is redone
                    if (ptype_q == PT_FILL) begin
                      ptype_q <= PT_IO_WRITE;
                      pin_q <= 1'b0;
                      vic_q <= 1'b0;
                    end
                    state_q <= T_PASS;
                  end
                  default: begin
                    state_q <= T_PASS;
                  end
                endcase
              end
            end
            T_XI: begin
              if (io_xi_valid && xi_job_ready_io && (xi_idx == gi)) state_q <= T_XIWAIT;
            end
            T_XIWAIT: begin
              if (xi_done_io && (xi_done_trk[TRK_W-1:0] == gi)) begin
                if (vic_xi_q) begin
                  vic_xi_q <= 1'b0;
                  state_q  <= T_MEMRD;
                end else begin
                  if (write_q) ptype_q <= PT_FINISH;
                  state_q <= T_PASS;
                end
              end
            end
            T_MEMRD: begin
              if (io_rd_valid && home_io_rd_ready && (mrd_idx == gi)) state_q <= T_DATA;
            end
            T_DATA: begin
              if (beats_next == 2'b11) state_q <= (write_q && (ptype_q == PT_FILL)) ? T_PASS : T_RET;
            end
            T_MEMWR, T_RET: begin
              if (drain_start && (drain_idx == gi)) state_q <= T_DRAIN;
            end
            T_DRAIN: begin
              if (last_ret) begin
                state_q <= T_FREE;
                act_q <= 1'b0;
                pin_q <= 1'b0;
                vic_q <= 1'b0;
              end else if (drain_mem_q && drain_done && (drain_trk_q == gi)) begin
                state_q <= T_WRWAIT;
              end
            end
            T_WRWAIT: begin
              if (home_wr_done_valid && (home_wr_done_trk == gi)) state_q <= T_RET;
            end
            default: begin
              state_q <= T_FREE;
            end
          endcase

          if ((state_q != T_DATA) && (state_q != T_MEMRD) && !(state_q == T_RESULT && res_me)) begin
            beats_q <= 2'b00;
          end
        end
      end

      assign trk_state[gi*4+:4] = state_q;
      assign trk_write[gi] = write_q;
      assign trk_busy[gi] = (state_q != T_FREE);
      assign trk_line[gi*LINE_W+:LINE_W] = line_q;
      assign trk_ptype[gi*4+:4] = ptype_q;
      assign trk_xi_vec[gi*CORES+:CORES] = xi_vec_q;
      assign trk_xi_kind[gi] = xi_kind_q;
      assign trk_port[gi*PORT_W+:PORT_W] = port_q;
      assign trk_tag[gi*TAG_W+:TAG_W] = tag_q;
      assign trk_strb[gi*STRB_W+:STRB_W] = strb_q;
      assign trk_merge[gi] = merge_q;
      assign trk_err[gi] = err_q;
      assign trk_way[gi*4+:4] = way_q;
      assign trk_vic_xi[gi] = vic_xi_q;
      assign trk_vic_line[gi*LINE_W+:LINE_W] = vic_line_q;
      assign io_act_valid[gi] = act_q;
      assign io_act_line[gi*LINE_W+:LINE_W] = line_q;
      assign io_vic_valid[gi] = vic_q;
      assign io_vic_line[gi*LINE_W+:LINE_W] = vic_line_q;
      assign io_pin_valid[gi] = pin_q;
      assign io_pin_way[gi*4+:4] = way_q;
    end
  endgenerate

endmodule
