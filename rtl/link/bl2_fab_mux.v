// Joins a slice's fabric requester and snooper onto the slice port of one link
module bl2_fab_mux (
    clk,
    rst_n,
    lnk_up,
    fab_r1_valid,
    fab_r1_type,
    fab_r1_data,
    lnk_r1_ready,
    fab_r2_valid,
    fab_r2_type,
    fab_r2_data,
    lnk_r2_ready,
    lnk_r1_dlv_valid,
    lnk_r1_dlv_type,
    lnk_r1_dlv_beat,
    lnk_r1_dlv_data,
    fab_r1_dlv_ready,
    lnk_r2_dlv_valid,
    lnk_r2_dlv_type,
    lnk_r2_dlv_data,
    fab_r2_dlv_ready,
    lnk_tag_drop,
    frq_r1_valid,
    frq_r1_type,
    frq_r1_data,
    mux_frq_r1_ready,
    frq_r2_valid,
    frq_r2_type,
    frq_r2_data,
    mux_frq_r2_ready,
    snp_r1_valid,
    snp_r1_type,
    snp_r1_data,
    mux_snp_r1_ready,
    snp_r2_valid,
    snp_r2_type,
    snp_r2_data,
    mux_snp_r2_ready,
    mux_r1_dlv_type,
    mux_r1_dlv_beat,
    mux_r1_dlv_data,
    mux_frq_r1_dlv_valid,
    frq_r1_dlv_ready,
    mux_snp_r1_dlv_valid,
    snp_r1_dlv_ready,
    mux_r2_dlv_type,
    mux_r2_dlv_data,
    mux_frq_r2_dlv_valid,
    frq_r2_dlv_ready,
    mux_snp_r2_dlv_valid,
    snp_r2_dlv_ready,
    mux_frq_tag_drop,
    mux_snp_tag_drop
);

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  localparam integer ORDER_DEPTH = 16;  // same depth as the link's own tag order queues
  localparam integer UNIT_FRQ = 0;
  localparam integer UNIT_SNP = 1;

  input wire clk;
  input wire rst_n;
  input wire lnk_up;

  // LINK SIDE
  output wire fab_r1_valid;
  output wire [2:0] fab_r1_type;
  output wire [BL2_BEAT_W-1:0] fab_r1_data;
  input wire lnk_r1_ready;
  output wire fab_r2_valid;
  output wire [2:0] fab_r2_type;
  output wire [R2_PAY_W-1:0] fab_r2_data;
  input wire lnk_r2_ready;
  input wire lnk_r1_dlv_valid;
  input wire [2:0] lnk_r1_dlv_type;
  input wire lnk_r1_dlv_beat;
  input wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data;
  output wire fab_r1_dlv_ready;
  input wire lnk_r2_dlv_valid;
  input wire [2:0] lnk_r2_dlv_type;
  input wire [R2_PAY_W-1:0] lnk_r2_dlv_data;
  output wire fab_r2_dlv_ready;
  input wire lnk_tag_drop;

  // UNIT SIDE, TRANSMIT
  input wire frq_r1_valid;
  input wire [2:0] frq_r1_type;
  input wire [BL2_BEAT_W-1:0] frq_r1_data;
  output wire mux_frq_r1_ready;
  input wire frq_r2_valid;
  input wire [2:0] frq_r2_type;
  input wire [R2_PAY_W-1:0] frq_r2_data;
  output wire mux_frq_r2_ready;
  input wire snp_r1_valid;
  input wire [2:0] snp_r1_type;
  input wire [BL2_BEAT_W-1:0] snp_r1_data;
  output wire mux_snp_r1_ready;
  input wire snp_r2_valid;
  input wire [2:0] snp_r2_type;
  input wire [R2_PAY_W-1:0] snp_r2_data;
  output wire mux_snp_r2_ready;

  // UNIT SIDE, RECEIVE
  output wire [2:0] mux_r1_dlv_type;
  output wire mux_r1_dlv_beat;
  output wire [BL2_BEAT_W-1:0] mux_r1_dlv_data;
  output wire mux_frq_r1_dlv_valid;
  input wire frq_r1_dlv_ready;
  output wire mux_snp_r1_dlv_valid;
  input wire snp_r1_dlv_ready;
  output wire [2:0] mux_r2_dlv_type;
  output wire [R2_PAY_W-1:0] mux_r2_dlv_data;
  output wire mux_frq_r2_dlv_valid;
  input wire frq_r2_dlv_ready;
  output wire mux_snp_r2_dlv_valid;
  input wire snp_r2_dlv_ready;
  output wire mux_frq_tag_drop;  // the requester drops its oldest data tag of this link
  output wire mux_snp_tag_drop;  // and the cast-out intake its oldest

  // TRANSMIT TAG ORDER
  // One entry per data tag taken by the link, naming the unit that owes the data message.
  wire order_push;
  wire order_push_snp;
  wire order_pop;
  wire order_head_snp;
  wire order_full;
  wire order_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  wire [$clog2(ORDER_DEPTH+1)-1:0] code_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(1)
  ) u_tx_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(order_push),
      .wdata(order_push_snp),
      .pop(order_pop),
      .rdata(order_head_snp),
      .full(order_full),
      .empty(order_empty),
      .count(order_count)
  );

  // REGION 1 TRANSMIT
  reg lock_q;  // beat 1 of a data message is due
  reg lock_snp_q;

  wire frq_r1_is_data = (frq_r1_type == R1_DATA);
  wire snp_r1_is_data = (snp_r1_type == R1_DATA);
  wire frq_r1_eligible = frq_r1_valid & (~frq_r1_is_data | (~order_empty & ~order_head_snp));
  wire snp_r1_eligible = snp_r1_valid & (~snp_r1_is_data | (~order_empty & order_head_snp));

  wire [1:0] r1_grant;

  bl2_rr_arb #(
      .N(2)
  ) u_arb_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .req({snp_r1_eligible, frq_r1_eligible} & {2{~lock_q}}),
      .adv(lnk_r1_ready),
      .grant(r1_grant)
  );

  wire r1_sel_snp = lock_q ? lock_snp_q : r1_grant[UNIT_SNP];

  assign fab_r1_valid = lock_q ? (lock_snp_q ? snp_r1_valid : frq_r1_valid) : (|r1_grant);
  assign fab_r1_type = r1_sel_snp ? snp_r1_type : frq_r1_type;
  assign fab_r1_data = r1_sel_snp ? snp_r1_data : frq_r1_data;
  assign mux_frq_r1_ready = lnk_r1_ready & (lock_q ? ~lock_snp_q : r1_grant[UNIT_FRQ]);
  assign mux_snp_r1_ready = lnk_r1_ready & (lock_q ? lock_snp_q : r1_grant[UNIT_SNP]);

  wire r1_first_data = ~lock_q & lnk_r1_ready & fab_r1_valid & (fab_r1_type == R1_DATA);
  wire r1_second_taken = lock_q & lnk_r1_ready;

  // The link takes beat 1 in the cycle after beat 0 and offers nothing else between, so the
  // lock lasts exactly one cycle while the link stays up.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_snp_q <= 1'b0;
    end else if (!lnk_up) begin
      lock_q <= 1'b0;
    end else if (r1_first_data) begin
      lock_q <= 1'b1;
      lock_snp_q <= r1_grant[UNIT_SNP];
    end else if (r1_second_taken) begin
      lock_q <= 1'b0;
    end
  end

  // The link drops its own order queue while it is down, one entry a cycle, and so does the mux.
  assign order_pop = r1_second_taken | (~lnk_up & ~order_empty);

  // REGION 2 TRANSMIT
  wire frq_r2_eligible = frq_r2_valid & ((frq_r2_type != R2_DTAG) | ~order_full);
  wire snp_r2_eligible = snp_r2_valid & ((snp_r2_type != R2_DTAG) | ~order_full);
  wire [1:0] r2_grant;

  bl2_rr_arb #(
      .N(2)
  ) u_arb_r2 (
      .clk(clk),
      .rst_n(rst_n),
      .req({snp_r2_eligible, frq_r2_eligible}),
      .adv(lnk_r2_ready),
      .grant(r2_grant)
  );

  wire r2_sel_snp = r2_grant[UNIT_SNP];

  assign fab_r2_valid = |r2_grant;
  assign fab_r2_type = r2_sel_snp ? snp_r2_type : frq_r2_type;
  assign fab_r2_data = r2_sel_snp ? snp_r2_data : frq_r2_data;
  assign mux_frq_r2_ready = lnk_r2_ready & r2_grant[UNIT_FRQ];
  assign mux_snp_r2_ready = lnk_r2_ready & r2_grant[UNIT_SNP];

  assign order_push = lnk_r2_ready & fab_r2_valid & (fab_r2_type == R2_DTAG);
  assign order_push_snp = r2_sel_snp;

  // RECEIVE TAG CODES
  // Code 1 (cast-out data for the home) sends the next data message to the snooper, code 0 to
  // the requester.
  wire code_push;
  wire code_pop;
  wire code_head;
  wire code_full;
  wire code_empty;

  wire r2_is_tag = (lnk_r2_dlv_type == R2_DTAG);
  wire r2_tag_castout = (lnk_r2_dlv_data[B2_CODE_LSB+:4] == 4'd1);

  bl2_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(1)
  ) u_rx_codes (
      .clk(clk),
      .rst_n(rst_n),
      .push(code_push),
      .wdata(r2_tag_castout),
      .pop(code_pop),
      .rdata(code_head),
      .full(code_full),
      .empty(code_empty),
      .count(code_count)
  );

  // REGION 2 RECEIVE
  // The readies are gated with the link's valid, because the type and payload of an empty
  // delivery queue are unknown after reset.
  wire r2_to_snp = (lnk_r2_dlv_type == R2_CRESP) | (r2_is_tag & r2_tag_castout);
  wire r2_hold = r2_is_tag & code_full;

  assign mux_r2_dlv_type = lnk_r2_dlv_type;
  assign mux_r2_dlv_data = lnk_r2_dlv_data;
  assign mux_frq_r2_dlv_valid = lnk_r2_dlv_valid & ~r2_hold & ~r2_to_snp;
  assign mux_snp_r2_dlv_valid = lnk_r2_dlv_valid & ~r2_hold & r2_to_snp;
  assign fab_r2_dlv_ready = lnk_r2_dlv_valid & ~r2_hold & (r2_to_snp ? snp_r2_dlv_ready : frq_r2_dlv_ready);

  assign code_push = fab_r2_dlv_ready & r2_is_tag;

  // REGION 1 RECEIVE
  wire r1_is_data = (lnk_r1_dlv_type == R1_DATA);
  wire r1_to_snp = ~r1_is_data | code_head;
  wire r1_hold = r1_is_data & code_empty;

  assign mux_r1_dlv_type = lnk_r1_dlv_type;
  assign mux_r1_dlv_beat = lnk_r1_dlv_beat;
  assign mux_r1_dlv_data = lnk_r1_dlv_data;
  assign mux_frq_r1_dlv_valid = lnk_r1_dlv_valid & ~r1_hold & ~r1_to_snp;
  assign mux_snp_r1_dlv_valid = lnk_r1_dlv_valid & ~r1_hold & r1_to_snp;
  assign fab_r1_dlv_ready = lnk_r1_dlv_valid & ~r1_hold & (r1_to_snp ? snp_r1_dlv_ready : frq_r1_dlv_ready);

  // TAG DROP
  // The link drops a data tag whose data message was lost, and the unit that queued it drops it too.
  assign mux_frq_tag_drop = lnk_tag_drop & ~code_head;
  assign mux_snp_tag_drop = lnk_tag_drop & code_head;

  assign code_pop = (fab_r1_dlv_ready & r1_is_data & lnk_r1_dlv_beat) | lnk_tag_drop |
                    (~lnk_up & ~code_empty);

endmodule
