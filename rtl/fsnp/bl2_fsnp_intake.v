// Snooper snoop-queue intake and region-2 output queues
module bl2_fsnp_intake #(
    parameter integer CORES = 16,
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer SNP_TRK = 16,
    parameter integer SNPQ_DEPTH = 24  // entries per link
) (
    clk,
    rst_n,
    mux_snp_r2_ready,
    mux_r1_dlv_type,
    mux_r1_dlv_data,
    mux_snp_r1_dlv_valid,
    lnk_up,
    sq_pop,
    co_r1_ready,
    out_push,
    out_wdata_all,
    inflight_q,
    abort_valid,
    abort_link,
    abort_rtag,
    abort_seq,
    fsnp_fv_valid,
    fsnp_fv_link,
    fsnp_fv_rtag,
    fsnp_fv_line,
    snp_r2_valid,
    snp_r2_type,
    snp_r2_data,
    snp_r1_dlv_ready,
    sq_empty,
    sq_head,
    sq_head_aborted,
    r1_bcast,
    out_full,
    out_room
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
  input wire [LW-1:0] mux_snp_r2_ready;
  input wire [LW*3-1:0] mux_r1_dlv_type;
  input wire [LW*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  input wire [LW-1:0] mux_snp_r1_dlv_valid;
  input wire [LW-1:0] lnk_up;
  input wire sq_pop;
  input wire [LW-1:0] co_r1_ready;
  input wire [LW-1:0] out_push;
  input wire [LW*OUT_W-1:0] out_wdata_all;
  input wire [FL_W:0] inflight_q;
  input wire abort_valid;  // ABORT answered for a broadcast that no tracker holds
  input wire [1:0] abort_link;
  input wire [FB_RTAG_W-1:0] abort_rtag;
  input wire [FB_SEQ_W-1:0] abort_seq;
  output wire fsnp_fv_valid;  // FV broadcast taken into the snoop queue
  output wire [1:0] fsnp_fv_link;
  output wire [FB_RTAG_W-1:0] fsnp_fv_rtag;
  output wire [BL2_LINE_W-1:0] fsnp_fv_line;
  output wire [LW-1:0] snp_r2_valid;
  output wire [LW*3-1:0] snp_r2_type;
  output wire [LW*R2_PAY_W-1:0] snp_r2_data;
  output wire [LW-1:0] snp_r1_dlv_ready;
  output wire sq_empty;
  output wire [SQ_W-1:0] sq_head;
  output wire sq_head_aborted;  // the head's ABORT was answered before it left the queue
  output wire [LW-1:0] r1_bcast;
  output wire [LW-1:0] out_full;  // the room count keeps every queue from filling
  output wire [LW-1:0] out_room;

  genvar gl;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [OUT_W-1:0] out_wdata[0:LW-1];

  // SNOOP QUEUE INTAKE
  // One broadcast enters per cycle, round-robin over the links. Each link has SNPQ_DEPTH entries
  // of its own, one per snoop credit that its die can hold toward this slice. A link's queue is
  // full only when its sender broadcasts without a credit, and only that link then waits.
  wire [LW-1:0] link_full;
  wire [LW-1:0] r1_grant;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_r1_in
      assign r1_bcast[gl] = mux_snp_r1_dlv_valid[gl] && (mux_r1_dlv_type[gl*3+:3] == R1_BCAST);
    end
  endgenerate

  bl2_rr_arb #(
      .N(LW)
  ) u_r1_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (r1_bcast & ~link_full),
      .adv  (1'b1),
      .grant(r1_grant)
  );

  wire [1:0] r1_link = link_index(r1_grant);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BL2_BEAT_W-1:0] r1_payload = mux_r1_dlv_data[r1_link*BL2_BEAT_W+:BL2_BEAT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire sq_push = (r1_grant != {LW{1'b0}});

  // FV broadcasts for the requester's FV table
  assign fsnp_fv_valid = sq_push && r1_payload[B1_FLAG_LSB+RF_FV];
  assign fsnp_fv_link = r1_link;
  assign fsnp_fv_rtag = r1_payload[B1_RTAG_LSB+:FB_RTAG_W];
  assign fsnp_fv_line = r1_payload[B1_LINE_LSB+:BL2_LINE_W];

  // Cast-out commands and their data go to the cast-out intake.
  assign snp_r1_dlv_ready = r1_grant | co_r1_ready;

  // ARRIVAL ORDER
  // The links' queues are served in arrival order, kept as one link number per queued broadcast.
  // The order head is registered so that the head multiplexer starts from a flop.
  wire [1:0] order_head;
  wire order_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  wire order_full;
  wire [$clog2(LW*SNPQ_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The order never fills before the link queues do, so a push need not wait for the pop.
  bl2_fifo #(
      .DEPTH(LW * SNPQ_DEPTH),
      .WIDTH(2),
      .HEAD_REG(1),
      .PUSH_ON_POP(0)
  ) u_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (sq_push),
      .wdata(r1_link),
      .pop  (sq_pop),
      .rdata(order_head),
      .full (order_full),
      .empty(order_empty),
      .count(order_count)
  );

  // LINK QUEUES
  wire [LW*SQ_ENTRY_W-1:0] link_head;
  wire [LW-1:0] link_aborted;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [LW-1:0] link_empty;
  wire [LW*$clog2(SNPQ_DEPTH+1)-1:0] link_count;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_link_queue
      localparam [1:0] LINK = gl;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BL2_BEAT_W-1:0] payload = mux_r1_dlv_data[gl*BL2_BEAT_W+:BL2_BEAT_W];
      /* verilator lint_on UNUSEDSIGNAL */

      bl2_fsnp_sq #(
          .LFC_TRK(LFC_TRK),
          .IO_TRK(IO_TRK),
          .DEPTH (SNPQ_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .link_up(lnk_up[gl]),
          .push(r1_grant[gl]),
          .wdata({
            payload[B1_RTAG_LSB+:FB_RTAG_W],
            payload[B1_SEQ_LSB+:FB_SEQ_W],
            payload[B1_CMD_LSB+:3],
            payload[B1_FLAG_LSB+:4],
            payload[B1_LINE_LSB+:BL2_LINE_W]
          }),
          .pop(sq_pop && (order_head == LINK)),
          .abort_valid(abort_valid && (abort_link == LINK)),
          .abort_rtag(abort_rtag),
          .abort_seq(abort_seq),
          .head(link_head[gl*SQ_ENTRY_W+:SQ_ENTRY_W]),
          .head_aborted(link_aborted[gl]),
          .full(link_full[gl]),
          .empty(link_empty[gl]),
          .count(link_count[gl*$clog2(SNPQ_DEPTH+1)+:$clog2(SNPQ_DEPTH+1)])
      );
    end
  endgenerate

  assign sq_empty = order_empty;
  assign sq_head  = {order_head, link_head[order_head*SQ_ENTRY_W+:SQ_ENTRY_W]};
  assign sq_head_aborted = link_aborted[order_head];

  // RESPONSE OUTPUT QUEUES
  // Each link has a queue of region-2 messages. A snoop-queue pass is issued only while every
  // queue has room for the partial responses of all passes in flight plus one more message.
  wire [LW-1:0] out_empty;
  wire [LW*OUT_CNT_W-1:0] out_count;
  wire [LW*OUT_W-1:0] out_head;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_out
      // The room count keeps the queue from filling, so the late push and pop stay off the
      // entries' write enables.
      bl2_fifo #(
          .DEPTH(OUT_DEPTH),
          .WIDTH(OUT_W),
          .PUSH_ON_POP(0),
          .TAIL_WRITE(1)
      ) u_out (
          .clk  (clk),
          .rst_n(rst_n),
          .push (out_push[gl]),
          .wdata(out_wdata[gl]),
          .pop  (!out_empty[gl] && (mux_snp_r2_ready[gl] || !lnk_up[gl])),
          .rdata(out_head[gl*OUT_W+:OUT_W]),
          .full (out_full[gl]),
          .empty(out_empty[gl]),
          .count(out_count[gl*OUT_CNT_W+:OUT_CNT_W])
      );

      assign out_room[gl] = ({{(8 - OUT_CNT_W) {1'b0}}, out_count[gl*OUT_CNT_W+:OUT_CNT_W]} +
                             {{(7 - FL_W) {1'b0}}, inflight_q}) <= ROOM_MAX;
      assign snp_r2_valid[gl] = !out_empty[gl];
      assign snp_r2_type[gl*3+:3] = out_head[gl*OUT_W+R2_PAY_W+:3];
      assign snp_r2_data[gl*R2_PAY_W+:R2_PAY_W] = out_head[gl*OUT_W+:R2_PAY_W];
    end
  endgenerate

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < LW; gf = gf + 1) begin : g_flat_lw
      assign out_wdata[gf] = out_wdata_all[gf*OUT_W+:OUT_W];
    end
  endgenerate

endmodule
