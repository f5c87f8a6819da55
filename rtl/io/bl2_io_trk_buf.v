// Line buffers of the I/O trackers with their write sources and read ports
module bl2_io_trk_buf #(
    parameter integer IO_TRK = 8,
    parameter integer STRB_W = 64
) (
    clk,
    rst_n,
    alloc_fire,
    alloc_write,
    alloc_idx,
    alloc_data,
    trk_write,
    trk_strb,
    dat_io,
    pipe_dat_trk,
    pipe_dat_beat,
    pipe_dat_data,
    pipe_dat_poison,
    rdat_io,
    home_rdat_trk,
    home_rdat_beat,
    home_rdat_data,
    home_rdat_poison,
    hq_pop,
    hq_trk,
    hq_beat,
    hq_poison,
    buf_free_now,
    tb_pipe_rd,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    drain_rd,
    drain_trk,
    drain_beat,
    buf_rdata,
    io_tb_rd_strb
);

`include "bl2_defs.vh"

  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer TRK_W = (IO_TRK > 1) ? $clog2(IO_TRK) : 1;
  localparam integer HQ_W = TRK_W + 1 + BEAT_W + 1;
  localparam integer LANES = BL2_BEAT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire alloc_fire;
  input wire alloc_write;
  input wire [TRK_W-1:0] alloc_idx;
  input wire [2*BEAT_W-1:0] alloc_data;
  input wire [IO_TRK-1:0] trk_write;
  input wire [IO_TRK*STRB_W-1:0] trk_strb;
  input wire dat_io;
  input wire [TRK_W-1:0] pipe_dat_trk;
  input wire pipe_dat_beat;
  input wire [BEAT_W-1:0] pipe_dat_data;
  input wire pipe_dat_poison;
  input wire rdat_io;
  input wire [TRK_W-1:0] home_rdat_trk;
  input wire home_rdat_beat;
  input wire [BEAT_W-1:0] home_rdat_data;
  input wire home_rdat_poison;
  output wire hq_pop;
  output wire [TRK_W-1:0] hq_trk;
  output wire hq_beat;
  output wire hq_poison;
  output wire buf_free_now;
  input wire tb_pipe_rd;
  input wire [TRK_W-1:0] pipe_tb_rd_trk;
  input wire pipe_tb_rd_beat;
  input wire drain_rd;
  input wire [TRK_W-1:0] drain_trk;
  input wire drain_beat;
  output wire [BEAT_W:0] buf_rdata;  // poison above the data
  output reg [LANES-1:0] io_tb_rd_strb;

  // MEMORY DATA QUEUE
  // P6 data has no backpressure and takes its beat buffer first; memory data queues behind it.
  wire [HQ_W-1:0] hq_head;
  wire hq_empty;

  assign hq_beat = hq_head[BEAT_W+1];
  assign hq_trk = hq_head[BEAT_W+2+:TRK_W];
  assign hq_poison = hq_head[BEAT_W];
  assign hq_pop = !hq_empty && !(dat_io && (pipe_dat_beat == hq_beat));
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
      .wdata({home_rdat_trk, home_rdat_beat, home_rdat_poison, home_rdat_data}),
      .pop(hq_pop),
      .rdata(hq_head),
      .full(hq_full_unused),
      .empty(hq_empty),
      .count(hq_count_unused)
  );

  // BUFFER WRITES
  // A write buffer holds the DMA bytes from allocation on. Memory data of a write that missed
  // fills only the bytes whose strobe is clear, and P6 data of a write only reports poison.
  wire hq_write = trk_write[hq_trk];
  wire dat_write = trk_write[pipe_dat_trk];
  wire [LANES-1:0] hq_keep = trk_strb[hq_trk*STRB_W+hq_beat*LANES+:LANES];
  reg [1:0] buf_we;
  reg [LANES-1:0] buf_lanes0;
  reg [LANES-1:0] buf_lanes1;
  reg [TRK_W-1:0] buf_waddr0;
  reg [TRK_W-1:0] buf_waddr1;
  reg [BEAT_W:0] buf_wdata0;
  reg [BEAT_W:0] buf_wdata1;
  reg [1:0] poison_we;

  always @* begin
    buf_we = 2'b00;
    buf_lanes0 = {LANES{1'b1}};
    buf_lanes1 = {LANES{1'b1}};
    buf_waddr0 = alloc_idx;
    buf_waddr1 = alloc_idx;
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
        buf_waddr1 = pipe_dat_trk;
        buf_wdata1 = {pipe_dat_poison, pipe_dat_data};
        buf_lanes1 = {LANES{1'b1}};
      end else begin
        buf_waddr0 = pipe_dat_trk;
        buf_wdata0 = {pipe_dat_poison, pipe_dat_data};
        buf_lanes0 = {LANES{1'b1}};
      end
    end

    // A write beat whose strobes are all set keeps none of the memory data, nor its poison.
    poison_we = buf_we;
    if (hq_pop && hq_write && (hq_keep == {LANES{1'b1}})) poison_we[hq_beat] = 1'b0;
  end

  // BUFFER READS
  // The pipe reads with a fixed one-cycle latency, so the drain reads only in other cycles.
  wire [TRK_W-1:0] buf_raddr = tb_pipe_rd ? pipe_tb_rd_trk : drain_trk;
  wire buf_rbeat = tb_pipe_rd ? pipe_tb_rd_beat : drain_beat;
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
      .we(poison_we[0]),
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
      .we(poison_we[1]),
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

  assign buf_rdata = rbeat_q ? buf_rdata1 : buf_rdata0;

endmodule
