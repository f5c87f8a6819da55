// Read-out of I/O tracker buffers as memory writes or as returns to the DMA front end
module bl2_io_trk_drain #(
    parameter integer IO_TRK = 8,
    parameter integer AXIS_PORTS = 1,
    parameter integer PORT_W = 1,
    parameter integer TAG_W = 5
) (
    clk,
    rst_n,
    trk_want_drain,
    trk_want_mem_write,
    trk_write,
    trk_err,
    trk_port,
    trk_tag,
    trk_line,
    tb_pipe_rd,
    buf_rdata,
    drain_rd,
    drain_trk_q,
    drain_beat_q,
    drain_start,
    drain_idx,
    drain_mem_q,
    drain_done,
    iot_ret_valid,
    iof_ret_ready,
    iot_ret_write,
    iot_ret_tag,
    iot_ret_beat,
    iot_ret_data,
    iot_ret_poison,
    home_wr_valid,
    home_wr_ready,
    home_wr_trk,
    home_wr_line,
    home_wr_beat,
    home_wr_data,
    home_wr_poison,
    ret_last,
    ret_trk
);

`include "bl2_defs.vh"

  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer TRK_W = (IO_TRK > 1) ? $clog2(IO_TRK) : 1;
  localparam integer OQ_W = 1 + PORT_W + TAG_W + TRK_W + LINE_W + 1 + BEAT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [IO_TRK-1:0] trk_want_drain;
  input wire [IO_TRK-1:0] trk_want_mem_write;
  input wire [IO_TRK-1:0] trk_write;
  input wire [IO_TRK-1:0] trk_err;
  input wire [IO_TRK*PORT_W-1:0] trk_port;
  input wire [IO_TRK*TAG_W-1:0] trk_tag;
  input wire [IO_TRK*LINE_W-1:0] trk_line;
  input wire tb_pipe_rd;
  input wire [BEAT_W:0] buf_rdata;
  output wire drain_rd;
  output reg [TRK_W-1:0] drain_trk_q;
  output reg drain_beat_q;
  output wire drain_start;
  output reg [TRK_W-1:0] drain_idx;
  output reg drain_mem_q;  // memory write, else return to the front
  output wire drain_done;
  output wire [AXIS_PORTS-1:0] iot_ret_valid;
  input wire [AXIS_PORTS-1:0] iof_ret_ready;
  output wire iot_ret_write;
  output wire [TAG_W-1:0] iot_ret_tag;
  output wire iot_ret_beat;
  output wire [BEAT_W-1:0] iot_ret_data;
  output wire iot_ret_poison;
  output wire home_wr_valid;
  input wire home_wr_ready;
  output wire [TRK_W-1:0] home_wr_trk;
  output wire [LINE_W-1:0] home_wr_line;
  output wire home_wr_beat;
  output wire [BEAT_W-1:0] home_wr_data;
  output wire home_wr_poison;
  output wire ret_last;
  output wire [TRK_W-1:0] ret_trk;

  integer i;
  genvar gi;

  // DRAIN CHOICE
  // One tracker at a time has its buffer read out, either as a memory write of a missed DMA
  // write or as read data for the front. A write done needs no data and takes one entry.
  wire [IO_TRK-1:0] drain_grant;
  reg drain_busy_q;
  reg drain_nodata_q;
  wire [2:0] oq_count;
  wire oq_empty;
  wire [OQ_W-1:0] oq_head;
  reg drain_inflight_q;
  reg drain_inflight_beat_q;
  wire oq_room = (oq_count + {2'b00, drain_inflight_q}) < 3'd3;
  wire drain_nodata_push = drain_busy_q && drain_nodata_q && oq_room && !drain_inflight_q;

  assign drain_start = !drain_busy_q && (trk_want_drain != {IO_TRK{1'b0}});
  assign drain_rd = drain_busy_q && !drain_nodata_q && oq_room && !tb_pipe_rd;

  always @* begin
    drain_idx = {TRK_W{1'b0}};
    for (i = 0; i < IO_TRK; i = i + 1) begin
      if (drain_grant[i]) drain_idx = i[TRK_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(IO_TRK)
  ) u_drain_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(trk_want_drain),
      .adv(drain_start),
      .grant(drain_grant)
  );

  assign drain_done = (drain_rd && drain_beat_q) || drain_nodata_push;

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
        drain_mem_q <= trk_want_mem_write[drain_idx];
        drain_nodata_q <= trk_want_drain[drain_idx] && !trk_want_mem_write[drain_idx] &&
            trk_write[drain_idx];
      end else if (drain_done) begin
        drain_busy_q <= 1'b0;
        drain_beat_q <= 1'b0;
      end else if (drain_rd) begin
        drain_beat_q <= 1'b1;
      end
    end
  end

  // OUTPUT QUEUE
  wire [OQ_W-1:0] oq_in = {
    drain_mem_q,
    trk_port[drain_trk_q*PORT_W+:PORT_W],
    trk_tag[drain_trk_q*TAG_W+:TAG_W],
    drain_trk_q,
    trk_line[drain_trk_q*LINE_W+:LINE_W],
    drain_nodata_push ? 1'b0 : drain_inflight_beat_q,
    drain_nodata_push ? {trk_err[drain_trk_q], {BEAT_W{1'b0}}} :
        {buf_rdata[BEAT_W] || (trk_err[drain_trk_q] && !drain_mem_q), buf_rdata[BEAT_W-1:0]}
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

  // RETURNS AND MEMORY WRITES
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

  assign ret_trk = oq_head[BEAT_W+2+LINE_W+:TRK_W];
  assign ret_last = ret_pop && (trk_write[ret_trk] || oq_head[BEAT_W+1]);

endmodule
