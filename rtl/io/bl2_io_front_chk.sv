// Assertions on the DMA slave handshakes and limits, bound to every bl2_io_front
module bl2_io_front_chk #(
    parameter integer SLICES = 4,
    parameter integer ROB_LINES = 32
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire s_axi_awvalid,
    input wire s_axi_awready,
    input wire s_axi_wready,
    input wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [7:0] s_axi_bid,
    input wire [1:0] s_axi_bresp,
    input wire s_axi_arvalid,
    input wire s_axi_arready,
    input wire s_axi_rvalid,
    input wire s_axi_rready,
    input wire [7:0] s_axi_rid,
    input wire [255:0] s_axi_rdata,
    input wire [1:0] s_axi_rresp,
    input wire s_axi_rlast,
    input wire [0:0] s_axi_ruser,
    input wire [SLICES-1:0] iof_req_valid,
    input wire [SLICES-1:0] iot_ret_valid,
    input wire [SLICES-1:0] iof_ret_ready,
    input wire [3:0] rb_cnt_q,
    input wire [3:0] wb_cnt_q,
    input wire [$clog2(ROB_LINES):0] rob_cnt_q
);

  // AXI SLAVE HANDSHAKES
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser}))
  else $error("bl2_io_front: R dropped or changed before ready");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable({s_axi_bid, s_axi_bresp}))
  else $error("bl2_io_front: B dropped or changed before ready");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axi_awready, s_axi_wready, s_axi_arready, s_axi_rvalid, s_axi_bvalid,
                   iof_req_valid, iof_ret_ready}))
  else $error("bl2_io_front: unknown handshake output");

  // A random start state can begin with the synchronized reset already low, so no reset edge
  // reaches the flops before the first clock; the first edge is not checked.
  bit first_edge_seen;                                // two-state, starts at 0

  always @(posedge clk) first_edge_seen <= 1'b1;

  // NOTHING ACCEPTED BEFORE THE INIT SWEEP ENDS
  a_closed_in_init :
  assert property (@(posedge clk) first_edge_seen && (!rst_n || !init_done) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("bl2_io_front: transfer accepted in reset or the init sweep");

  a_opens_with_core_ports :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(init_done) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("bl2_io_front: port open in the cycle the sweep ended, ahead of the core ports");

  // IN-FLIGHT LIMITS
  // The limits are also counted here from the handshakes alone.
  integer rd_open;
  integer wr_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= 0;
      wr_open <= 0;
    end else begin
      rd_open <= rd_open + (s_axi_arvalid && s_axi_arready) - (s_axi_rvalid && s_axi_rready && s_axi_rlast);
      wr_open <= wr_open + (s_axi_awvalid && s_axi_awready) - (s_axi_bvalid && s_axi_bready);
    end
  end

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_open <= 8 && rb_cnt_q <= 8)
  else $error("bl2_io_front: more than 8 read bursts in flight");

  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_open <= 8 && wb_cnt_q <= 8)
  else $error("bl2_io_front: more than 8 write bursts in flight");

  a_rob_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rob_cnt_q) <= ROB_LINES)
  else $error("bl2_io_front: read reorder buffer over %0d lines", ROB_LINES);

  a_no_rvalid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> rd_open > 0)
  else $error("bl2_io_front: read data with no read burst in flight");

  a_no_bvalid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> wr_open > 0)
  else $error("bl2_io_front: write response with no write burst in flight");

  // SLICE SIDE
  a_one_slice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(iof_req_valid))
  else $error("bl2_io_front: line sent to two slices");

  a_one_return :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(iof_ret_ready & iot_ret_valid))
  else $error("bl2_io_front: two slice returns taken in one cycle");

endmodule

bind bl2_io_front bl2_io_front_chk #(
    .SLICES(SLICES),
    .ROB_LINES(ROB_LINES)
) u_bl2_io_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready(s_axi_wready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_ruser(s_axi_ruser),
    .iof_req_valid(iof_req_valid),
    .iot_ret_valid(iot_ret_valid),
    .iof_ret_ready(iof_ret_ready),
    .rb_cnt_q(rb_cnt_q),
    .wb_cnt_q(wb_cnt_q),
    .rob_cnt_q(rob_cnt_q)
);
